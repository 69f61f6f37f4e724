// Control-plane table builder: range trees in the search columns
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <utility>
#include <vector>

#include "ar_msg.h"
#include "ar_spec.h"
#include "ar_word.h"

namespace ar {

struct Block {
  int column = 0;  // 1..8
  int addr = 0;    // column address
  int size = 0;    // words
};

// Aligned blocks of one search column, kept per bank in units of four rows
class ColumnSpace {
 public:
  ColumnSpace(int column, int rows_per_bank, int row_bits);

  int allocate(int size, int owner = kOwnerLpm);
  int allocate_run(int bank, int words, int owner = kOwnerLpm);
  void release(int addr, int size);
  int free_blocks(int size, int owner = kOwnerLpm) const;
  void set_owner(int bank, int owner) { owner_[bank] = owner; }
  int owner(int bank) const { return owner_[bank]; }
  // Takes a bank from the LPM for the ACL, or gives it back
  void set_carved(int bank, bool carved) { owner_[bank] = carved ? kOwnerAcl : kOwnerLpm; }
  int column() const { return column_; }
  int used_words() const { return 4 * used_units_; }
  int peak_words() const { return 4 * peak_units_; }
  int bank_words(int bank) const;

 private:
  int find_in_bank(int bank, int units, int align);

  int column_;
  int rows_;
  int row_bits_;
  std::vector<std::vector<uint8_t>> used_;
  std::vector<int> cursor_;
  int owner_[kBanks] = {kOwnerLpm, kOwnerLpm, kOwnerLpm, kOwnerLpm};
  int next_bank_ = 0;
  int used_units_ = 0;
  int peak_units_ = 0;
};

using PrefixMap = std::map<std::pair<u128, int>, uint32_t>;

struct Intervals {
  std::vector<u128> bounds;       // start of interval i + 1
  std::vector<uint32_t> results;  // one more than bounds
};

Intervals make_intervals(const PrefixMap& prefixes, int width);

// Node words of one tree as committed: the root word and every column word
struct TreeImage {
  Word root;
  std::map<std::pair<int, int>, Word> nodes;  // column and column address
};

// A column word a walk reads: column 1..8 and column address
struct NodeRead {
  int column = 0;
  int addr = 0;
};

// RPF trees are built like the destination's, from prefixes of their own,
// into the banks that the builder gives to RPF, with roots in tables 27 and
// 28. A test sets up the check like this:
//
//   bench.builder().set_owner(column, bank, kOwnerRpf);
//   bench.word(kTabCarve, column - 1, word_of(bench.builder().carve_word(column)), in_place);
//   bench.rpf_route_add(vrf, v6, addr, len, result);  // or bench.set_rpf_mirror(true)
//   bench.word(kTabRpfMap, path, word_of(rpf_map_entry(valid, is_default, set)), in_place);
//   bench.word(kTabRpfSet, set, rpf_set_word({port, ...}), in_place);
//   ProfileSpec spec;  spec.rpf = {offset, kRpfStrict, allow_default, kRpfPunt, queue};
//
// With the mirror on, every route_add and route_delete also goes to the RPF
// view, so the RPF trees replicate the destination's. With set_rpf_merge,
// adjacent intervals of an RPF tree whose results fall in one class become
// one interval, which answers the first one's result. A merged tree is right
// only while its classes hold, so a test that changes a map entry rebuilds
// the merged trees in the same commit.
class Builder {
 public:
  explicit Builder(const Geometry& geometry);

  void reset();

  void add_route(int vrf, bool v6, u128 addr, int len, uint32_t result, bool rpf = false);
  void delete_route(int vrf, bool v6, u128 addr, int len, bool rpf = false);
  bool has_route(int vrf, bool v6, u128 addr, int len, bool rpf = false) const;
  const PrefixMap* prefixes(int vrf, bool v6, bool rpf = false) const;
  // Builds the tree again at the next commit, with its prefixes unchanged
  void rebuild(int vrf, bool v6, bool rpf = false);
  // Merge classes of RPF results, equal for results the check cannot tell
  // apart, or nullptr for no merging
  void set_rpf_merge(std::function<uint64_t(uint32_t)> merge_class) {
    rpf_merge_ = std::move(merge_class);
  }
  uint64_t rpf_intervals_merged() const { return merged_; }

  // Rebuilds every tree changed since the last build. Node bursts go to
  // `shadow` and root words to `roots`. Replaced blocks are freed once the
  // completion record of `epoch` has been read.
  void build(uint64_t epoch, bool aborted, std::vector<Beat>& shadow,
             std::vector<WordWrite>& roots);
  void completed(uint64_t epoch);

  // A run of words in one bank, for fill measurements
  bool reserve_run(int column, int bank, int words, Block& block);
  void release_later(uint64_t epoch, const Block& block);

  int tree_height(int vrf, bool v6, bool rpf = false) const;
  uint64_t node_words_written() const { return node_words_; }

  // Column words that the walk for `addr` reads in the tree committed at
  // `epoch`, decoded from the node images as the interface specifies
  // of the destination or the RPF tree, and the leaf's result (0, a miss, when
  // the walk ends without a leaf)
  std::vector<NodeRead> walk(int vrf, bool v6, u128 addr, uint64_t epoch, bool rpf = false,
                             uint32_t* result = nullptr) const;
  std::shared_ptr<const TreeImage> image(int vrf, bool v6, uint64_t epoch, bool rpf = false) const;
  void release_images(uint64_t epoch);
  const ColumnSpace& column_space(int column) const { return columns_[column - 1]; }
  void set_carved(int column, int bank, bool carved) {
    columns_[column - 1].set_carved(bank, carved);
  }
  // Bank owners for new blocks. The carve word itself is written by the test.
  void set_owner(int column, int bank, int owner) { columns_[column - 1].set_owner(bank, owner); }
  int owner(int column, int bank) const { return columns_[column - 1].owner(bank); }
  uint32_t carve_word(int column) const;

 private:
  struct Tree {
    PrefixMap prefixes;
    std::vector<Block> blocks;
    int height = 0;
  };
  // VRF, and the family in bit 0 with bit 1 set for an RPF tree
  using TreeKey = std::pair<int, int>;
  static TreeKey tree_key(int vrf, bool v6, bool rpf) {
    return TreeKey(vrf, (v6 ? 1 : 0) | (rpf ? 2 : 0));
  }

  void touch(const TreeKey& key);
  void build_tree(const TreeKey& key, Tree& tree, std::vector<Beat>& shadow,
                  std::vector<WordWrite>& roots, std::vector<Block>& made, TreeImage& image);

  Geometry geometry_;
  std::vector<ColumnSpace> columns_;
  std::map<TreeKey, Tree> trees_;
  std::map<TreeKey, PrefixMap> saved_;
  std::multimap<uint64_t, Block> pending_free_;
  std::map<TreeKey, std::map<uint64_t, std::shared_ptr<const TreeImage>>> images_;
  uint64_t node_words_ = 0;
  std::function<uint64_t(uint32_t)> rpf_merge_;
  uint64_t merged_ = 0;
};

}  // namespace ar
