// Control-plane table builder: range trees in the search columns
#pragma once

#include <cstdint>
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

  int allocate(int size);
  int allocate_run(int bank, int words);
  void release(int addr, int size);
  int free_blocks(int size) const;
  void set_carved(int bank, bool carved) { carved_[bank] = carved; }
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
  bool carved_[kBanks] = {false, false, false, false};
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

class Builder {
 public:
  explicit Builder(const Geometry& geometry);

  void reset();

  void add_route(int vrf, bool v6, u128 addr, int len, uint32_t result);
  void delete_route(int vrf, bool v6, u128 addr, int len);
  bool has_route(int vrf, bool v6, u128 addr, int len) const;
  const PrefixMap* prefixes(int vrf, bool v6) const;

  // Rebuilds every tree changed since the last build. Node bursts go to
  // `shadow` and root words to `roots`. Replaced blocks are freed once the
  // completion record of `epoch` has been read.
  void build(uint64_t epoch, bool aborted, std::vector<Beat>& shadow,
             std::vector<WordWrite>& roots);
  void completed(uint64_t epoch);

  // A run of words in one bank, for fill measurements
  bool reserve_run(int column, int bank, int words, Block& block);
  void release_later(uint64_t epoch, const Block& block);

  int tree_height(int vrf, bool v6) const;
  uint64_t node_words_written() const { return node_words_; }

  // Column words that the walk for `addr` reads in the tree committed at
  // `epoch`, decoded from the node images as the interface specifies
  std::vector<NodeRead> walk(int vrf, bool v6, u128 addr, uint64_t epoch) const;
  std::shared_ptr<const TreeImage> image(int vrf, bool v6, uint64_t epoch) const;
  void release_images(uint64_t epoch);
  const ColumnSpace& column_space(int column) const { return columns_[column - 1]; }
  void set_carved(int column, int bank, bool carved) {
    columns_[column - 1].set_carved(bank, carved);
  }

 private:
  struct Tree {
    PrefixMap prefixes;
    std::vector<Block> blocks;
    int height = 0;
  };
  using TreeKey = std::pair<int, int>;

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
};

}  // namespace ar
