// Control-plane ACL compiler: rule lists to instruction trees in the ACL banks
#pragma once

#include <array>
#include <cstdint>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "ar_builder.h"
#include "ar_model_acl.h"
#include "ar_spec.h"
#include "ar_word.h"

namespace ar {

// Field selector of an instruction: 32 or 128 bits from a first ACL-key byte
struct FieldSel {
  bool wide = false;
  int offset = 0;

  int code() const { return (wide ? 64 : 0) | (offset & 63); }
  static FieldSel of(int code) { return {((code >> 6) & 1) != 0, code & 63}; }
  bool operator==(const FieldSel& other) const {
    return wide == other.wide && offset == other.offset;
  }
};

// Field bytes in key order, bytes past the key reading as zero
std::vector<uint8_t> acl_field_bytes(const AclKey& key, FieldSel sel);

// Instruction words of one rule set as committed
struct AclImage {
  Word root;
  std::map<std::pair<int, int>, Word> nodes;  // column and column address
};

struct AclCandidate {
  bool valid = false;
  int rule = 0;
};

// The walk of one key, decoded from the image as the interface specifies
struct AclWalk {
  bool leaf = false;
  bool carved = false;  // a read fell in a bank the ACL does not own
  std::vector<NodeRead> reads;
  std::vector<AclCandidate> candidates;
};

AclWalk acl_walk(const AclImage& image, const AclKey& key, const Geometry& geometry,
                 const std::vector<uint32_t>& carve);

struct AclProgram {
  std::shared_ptr<const AclImage> image;
  std::vector<Block> blocks;
  int height = 0;
  int words = 0;
  int leaves = 0;
  int hashes = 0;
  long candidates = 0;  // rule slots over all leaves
};

// Aligned blocks in the banks of one column that the ACL owns
class AclSpace {
 public:
  AclSpace(int rows_per_bank, int row_bits);

  void set_banks(int banks) { banks_ = banks; }
  int banks() const { return banks_; }
  int allocate(int size);
  void release(int addr, int size);
  bool fits(std::vector<int> sizes) const;
  int used_words() const;
  int bank_words(int bank) const;
  int capacity() const;

 private:
  int find(int bank, int size) const;

  int rows_;
  int row_bits_;
  int banks_ = 0;
  std::vector<std::vector<uint8_t>> used_;
  std::vector<int> words_;
  std::vector<int> low_;
};

class AclBuilder {
 public:
  AclBuilder(const Geometry& geometry, uint64_t seed);

  void set_banks(int column, int banks) { spaces_[column - 1].set_banks(banks); }
  int banks(int column) const { return spaces_[column - 1].banks(); }
  const AclSpace& space(int column) const { return spaces_[column - 1]; }

  // Compiles a rule list and allocates its blocks. On failure nothing is
  // allocated and failure() says why.
  bool compile(const AclRuleList& rules, AclProgram& program);
  void release(const AclProgram& program);
  const std::string& failure() const { return failure_; }

 private:
  Geometry geometry_;
  std::mt19937_64 rng_;
  std::vector<AclSpace> spaces_;
  std::string failure_;
};

}  // namespace ar
