// Table map, codes and depths of the interface specification
#pragma once

#include <cstdint>

namespace ar {

constexpr int kLanes = 2;
constexpr int kLatency = 72;
constexpr int kCredits = 128;
constexpr int kHeaderBytes = 40;
constexpr int kVrfs = 4096;
constexpr int kPorts = 256;
constexpr int kProfiles = 16;
constexpr int kColumns = 8;
constexpr int kBanks = 4;
constexpr int kMaxInPlace = 16;
constexpr int kCompFifoDepth = 16;

enum TableId : int {
  kTabVrfBind = 0,
  kTabPortBind = 1,
  kTabProfile = 2,
  kTabRoot4 = 3,
  kTabRoot6 = 4,
  kTabColumn1 = 5,
  kTabCarve = 13,
  kTabExact = 14,
  kTabAclRoot = 16,
  kTabAclRule = 17,
  kTabAclCount = 18,
  kTabResultCfg = 19,
  kTabPath = 20,
  kTabGroup = 21,
  kTabMember = 22,
  kTabPair = 23,
  kTabAdj = 24,
  kTabFrr = 25,
  kTabRpfRoot4 = 27,
  kTabRpfRoot6 = 28,
  kTabRpfMap = 29,
  kTabRpfSet = 30,
  kNumTables = 31
};

enum MsgKind : int {
  kMsgWrite = 0,
  kMsgBurst = 1,
  kMsgFill = 2,
  kMsgEmInsert = 3,
  kMsgEmDelete = 4,
  kMsgCommit = 5,
  kMsgEmRepair = 6
};

enum Status : int { kStForward = 0, kStDrop = 1, kStCpu = 2, kStPunt = 3 };

enum Reason : int {
  kRsNone = 0,
  kRsDefault = 1,
  kRsRouteDrop = 2,
  kRsReceive = 3,
  kRsAclDeny = 4,
  kRsAclCpu = 5,
  kRsBadPath = 6,
  kRsBadGroup = 7,
  kRsBadMember = 8,
  kRsBothDown = 9,
  kRsEccError = 10,
  kRsExactDrop = 11,
  kRsRpfDrop = 12,
  kRsRpfPunt = 13
};

enum Source : int { kSrcDefault = 0, kSrcLpm = 1, kSrcExact = 2, kSrcAcl = 3 };

enum ResultKind : int { kKindMiss = 0, kKindPath = 1, kKindDrop = 2, kKindReceive = 3 };

// Reverse-path check: profile modes and actions, verdicts, bank owners
enum RpfMode : int { kRpfOff = 0, kRpfLoose = 1, kRpfStrict = 2 };
enum RpfAction : int { kRpfDrop = 0, kRpfPunt = 1, kRpfMark = 2 };
enum RpfVerdict : int {
  kVerdictNone = 0,
  kVerdictPassed = 1,
  kVerdictFailed = 2,
  kVerdictError = 3
};
enum BankOwner : int { kOwnerLpm = 0, kOwnerAcl = 1, kOwnerRpf = 2, kOwnerNone = 3 };

// Carve word of one column: two bits per bank, bank 0 lowest
inline int carve_owner(uint32_t word, int bank) {
  return static_cast<int>((word >> (2 * bank)) & 3);
}
inline uint32_t carve_word(const int (&owners)[4]) {
  uint32_t word = 0;
  for (int bank = 0; bank < 4; bank++) word |= static_cast<uint32_t>(owners[bank] & 3) << (2 * bank);
  return word;
}
// Banks of `mask` to the ACL and the rest to the LPM
inline uint32_t acl_carve_word(int mask) {
  uint32_t word = 0;
  for (int bank = 0; bank < 4; bank++) {
    if ((mask >> bank) & 1) word |= static_cast<uint32_t>(kOwnerAcl) << (2 * bank);
  }
  return word;
}

enum UpdError : int {
  kErrKind = 1,
  kErrTable = 2,
  kErrAddress = 3,
  kErrLength = 4,
  kErrEarlyLast = 5,
  kErrMissingLast = 6,
  kErrCommitCount = 7,
  kErrCommitPart = 8
};

// Register offsets
enum Register : uint32_t {
  kRegId = 0x000,
  kRegVersion = 0x004,
  kRegCtrl = 0x008,
  kRegStatus = 0x00C,
  kRegIrqStatus = 0x010,
  kRegIrqEnable = 0x014,
  kRegCompCount = 0x020,
  kRegCompLo = 0x024,
  kRegCompHi = 0x028,
  kRegUpdErrCount = 0x030,
  kRegUpdErrCode = 0x034,
  kRegUpdErrHdrLo = 0x038,
  kRegUpdErrHdrHi = 0x03C,
  kRegEccSbeCount = 0x040,
  kRegEccDbeCount = 0x044,
  kRegEccLog = 0x048,
  kRegEccLost = 0x04C,
  kRegKickBound = 0x050,
  kRegScrubInterval = 0x054,
  kRegIndCtrl = 0x060,
  kRegIndStatus = 0x064,
  kRegIndData = 0x080,
  kRegLaneCounters = 0x100,
  kRegLaneErrors = 0x228,  // corrected, then uncorrectable at +8, lane l at +0x80 l
  kRegLaneCountersB = 0x200,
  kRegRpfChecked = 0x260,  // lane l at +0x80 l
  kRegRpfFailed = 0x268
};

constexpr uint32_t kIdValue = 0x41524642;
constexpr uint32_t kVersionValue = 0x00010100;

inline uint32_t make_result(int kind, uint32_t value) {
  return (static_cast<uint32_t>(kind & 3) << 16) | (value & 0xFFFF);
}
inline int result_kind(uint32_t result) {
  return (result >> 16) & 3;
}
inline uint32_t result_value(uint32_t result) {
  return result & 0xFFFF;
}

// Depths at a TABLE_SHIFT
struct Geometry {
  int shift = 4;

  static int scaled(int full, int shift) {
    int depth = full >> shift;
    return depth < 16 ? 16 : depth;
  }

  // Rows per bank of search column 1..8
  int column_rows(int column) const {
    static const int kFull[kColumns] = {512, 512, 1024, 1024, 2048, 4096, 16384, 16384};
    return scaled(kFull[column - 1], shift);
  }

  int column_row_bits(int column) const {
    int bits = 0;
    while ((1 << bits) < column_rows(column)) bits++;
    return bits;
  }

  int depth(int table) const {
    switch (table) {
      case kTabVrfBind: return 4096;
      case kTabPortBind: return 256;
      case kTabProfile: return 64;
      case kTabRoot4:
      case kTabRoot6: return 4096;
      case kTabCarve: return 8;
      case kTabAclRoot: return 16;
      case kTabAclRule: return scaled(8192, shift);
      case kTabResultCfg: return 1;
      case kTabPath: return scaled(65536, shift);
      case kTabGroup:
      case kTabMember:
      case kTabPair:
      case kTabAdj: return scaled(16384, shift);
      case kTabFrr: return 1;
      case kTabRpfRoot4:
      case kTabRpfRoot6: return 4096;
      case kTabRpfMap: return scaled(65536, shift);
      case kTabRpfSet: return scaled(4096, shift);
      default:
        if (table >= kTabColumn1 && table < kTabColumn1 + kColumns) {
          return kBanks * column_rows(table - kTabColumn1 + 1);
        }
        return 0;
    }
  }

  int bits(int table) const {
    switch (table) {
      case kTabVrfBind:
      case kTabPortBind: return 5;
      case kTabCarve: return 8;
      case kTabAclRoot: return 512;
      case kTabAclRule: return 371;
      case kTabResultCfg: return 29;
      case kTabPath: return 15;
      case kTabGroup: return 18;
      case kTabMember: return 160;
      case kTabPair: return 28;
      case kTabAdj: return 64;
      case kTabFrr: return 2;
      case kTabRpfRoot4:
      case kTabRpfRoot6: return 512;
      case kTabRpfMap: return 14;
      case kTabRpfSet: return 256;
      default:
        if (table == kTabProfile || table == kTabRoot4 || table == kTabRoot6) return 512;
        if (table >= kTabColumn1 && table < kTabColumn1 + kColumns) return 512;
        return 0;
    }
  }

  // log2 of the deepest table, which bounds initialisation
  int deepest_log2() const {
    int deepest = 0;
    for (int table = 0; table < kNumTables; table++) {
      if (depth(table) > deepest) deepest = depth(table);
    }
    int bits = 0;
    while ((1 << bits) < deepest) bits++;
    return bits;
  }
};

}  // namespace ar
