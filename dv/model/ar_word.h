// Table words and addresses shared by the model and the harness
#pragma once

#include <array>
#include <cstdint>
#include <string>

namespace ar {

using u128 = unsigned __int128;

// A table word of up to 512 bits, bit 0 in the low bit of part 0
struct Word {
  std::array<uint64_t, 8> part{};

  uint64_t get(int lo, int width) const {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      int bit = lo + i;
      value |= ((part[bit >> 6] >> (bit & 63)) & 1ULL) << i;
    }
    return value;
  }

  void set(int lo, int width, uint64_t value) {
    for (int i = 0; i < width; i++) {
      int bit = lo + i;
      uint64_t mask = 1ULL << (bit & 63);
      if ((value >> i) & 1ULL) {
        part[bit >> 6] |= mask;
      } else {
        part[bit >> 6] &= ~mask;
      }
    }
  }

  u128 get128(int lo) const { return (static_cast<u128>(get(lo + 64, 64)) << 64) | get(lo, 64); }

  void set128(int lo, u128 value) {
    set(lo, 64, static_cast<uint64_t>(value));
    set(lo + 64, 64, static_cast<uint64_t>(value >> 64));
  }

  // Number of 64-bit beats that cover every set bit, at least one
  int used_beats() const {
    for (int i = 7; i > 0; i--) {
      if (part[i] != 0) return i + 1;
    }
    return 1;
  }

  bool operator==(const Word& other) const { return part == other.part; }
  bool operator!=(const Word& other) const { return part != other.part; }
};

inline Word word_of(uint64_t value) {
  Word word;
  word.part[0] = value;
  return word;
}

std::string hex128(u128 value, int bits);

}  // namespace ar
