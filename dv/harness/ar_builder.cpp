// Control-plane table builder: range trees in the search columns

#include "ar_builder.h"

#include <algorithm>
#include <functional>
#include <stdexcept>
#include <string>

namespace ar {

// Column space

ColumnSpace::ColumnSpace(int column, int rows_per_bank, int row_bits)
    : column_(column), rows_(rows_per_bank), row_bits_(row_bits) {
  used_.assign(kBanks, std::vector<uint8_t>(rows_per_bank / 4, 0));
  cursor_.assign(kBanks, 0);
}

int ColumnSpace::find_in_bank(int bank, int units, int align) {
  auto& used = used_[bank];
  int total = static_cast<int>(used.size());
  int positions = total / align;
  int first = (cursor_[bank] / align) % positions;
  for (int k = 0; k < positions; k++) {
    int unit = ((first + k) % positions) * align;
    if (unit + units > total) continue;
    bool free = true;
    for (int i = 0; i < units && free; i++) free = !used[unit + i];
    if (!free) continue;
    for (int i = 0; i < units; i++) used[unit + i] = 1;
    cursor_[bank] = (unit + units) % total;
    used_units_ += units;
    peak_units_ = std::max(peak_units_, used_units_);
    return unit;
  }
  return -1;
}

int ColumnSpace::allocate(int size, int owner) {
  int units = size / 4;
  for (int tries = 0; tries < kBanks; tries++) {
    int bank = next_bank_;
    next_bank_ = (next_bank_ + 1) % kBanks;
    if (owner_[bank] != owner) continue;
    int unit = find_in_bank(bank, units, units);
    if (unit >= 0) return (bank << row_bits_) | (unit * 4);
  }
  return -1;
}

int ColumnSpace::allocate_run(int bank, int words, int owner) {
  if (owner_[bank] != owner) return -1;
  int unit = find_in_bank(bank, (words + 3) / 4, 1);
  return unit < 0 ? -1 : ((bank << row_bits_) | (unit * 4));
}

void ColumnSpace::release(int addr, int size) {
  int bank = addr >> row_bits_;
  int unit = (addr & (rows_ - 1)) / 4;
  for (int i = 0; i < (size + 3) / 4; i++) {
    if (!used_[bank][unit + i]) throw std::runtime_error("builder: block freed twice");
    used_[bank][unit + i] = 0;
    used_units_--;
  }
}

int ColumnSpace::bank_words(int bank) const {
  int units = 0;
  for (uint8_t used : used_[bank]) units += used;
  return 4 * units;
}

int ColumnSpace::free_blocks(int size, int owner) const {
  int units = size / 4;
  int count = 0;
  for (int bank = 0; bank < kBanks; bank++) {
    if (owner_[bank] != owner) continue;
    const auto& used = used_[bank];
    for (size_t unit = 0; unit + units <= used.size(); unit += units) {
      bool free = true;
      for (int i = 0; i < units && free; i++) free = !used[unit + i];
      if (free) count++;
    }
  }
  return count;
}

// Intervals of a prefix set, from a sweep over the nested prefixes

Intervals make_intervals(const PrefixMap& prefixes, int width) {
  u128 top = width == 128 ? ~static_cast<u128>(0) : ((static_cast<u128>(1) << width) - 1);
  std::vector<std::pair<u128, uint32_t>> segments = {{0, 0}};
  auto set = [&](u128 start, uint32_t result) {
    if (segments.back().first == start) {
      segments.back().second = result;
      if (segments.size() > 1 && segments[segments.size() - 2].second == result) {
        segments.pop_back();
      }
    } else if (segments.back().second != result) {
      segments.push_back({start, result});
    }
  };

  std::vector<std::pair<u128, uint32_t>> open;  // end and result
  auto close = [&]() {
    u128 end = open.back().first;
    open.pop_back();
    if (end != top) set(end + 1, open.empty() ? 0 : open.back().second);
  };

  for (const auto& [key, result] : prefixes) {
    u128 low = key.first;
    int len = key.second;
    u128 span = len == 0 ? top : ((static_cast<u128>(1) << (width - len)) - 1);
    while (!open.empty() && open.back().first < low) close();
    set(low, result);
    open.push_back({low | span, result});
  }
  while (!open.empty()) close();

  Intervals intervals;
  for (size_t i = 0; i < segments.size(); i++) {
    if (i > 0) intervals.bounds.push_back(segments[i].first);
    intervals.results.push_back(segments[i].second);
  }
  return intervals;
}

// Builder

Builder::Builder(const Geometry& geometry) : geometry_(geometry) {
  reset();
}

void Builder::reset() {
  columns_.clear();
  for (int column = 1; column <= kColumns; column++) {
    columns_.emplace_back(column, geometry_.column_rows(column), geometry_.column_row_bits(column));
  }
  trees_.clear();
  saved_.clear();
  pending_free_.clear();
  images_.clear();
}

void Builder::touch(const TreeKey& key) {
  if (!saved_.count(key)) saved_[key] = trees_[key].prefixes;
}

static u128 prefix_mask(int width, int len) {
  if (len == 0) return 0;
  u128 all = width == 128 ? ~static_cast<u128>(0) : ((static_cast<u128>(1) << width) - 1);
  return all & ~((static_cast<u128>(1) << (width - len)) - 1);
}

void Builder::add_route(int vrf, bool v6, u128 addr, int len, uint32_t result, bool rpf) {
  TreeKey key = tree_key(vrf, v6, rpf);
  touch(key);
  trees_[key].prefixes[{addr & prefix_mask(v6 ? 128 : 32, len), len}] = result;
}

void Builder::delete_route(int vrf, bool v6, u128 addr, int len, bool rpf) {
  TreeKey key = tree_key(vrf, v6, rpf);
  touch(key);
  if (!trees_[key].prefixes.erase({addr & prefix_mask(v6 ? 128 : 32, len), len})) {
    throw std::runtime_error("builder: delete of a prefix that is not present");
  }
}

void Builder::rebuild(int vrf, bool v6, bool rpf) {
  touch(tree_key(vrf, v6, rpf));
}

bool Builder::has_route(int vrf, bool v6, u128 addr, int len, bool rpf) const {
  auto found = trees_.find(tree_key(vrf, v6, rpf));
  return found != trees_.end() &&
         found->second.prefixes.count({addr & prefix_mask(v6 ? 128 : 32, len), len});
}

const PrefixMap* Builder::prefixes(int vrf, bool v6, bool rpf) const {
  auto found = trees_.find(tree_key(vrf, v6, rpf));
  return found == trees_.end() ? nullptr : &found->second.prefixes;
}

int Builder::tree_height(int vrf, bool v6, bool rpf) const {
  auto found = trees_.find(tree_key(vrf, v6, rpf));
  return found == trees_.end() ? 0 : found->second.height;
}

uint32_t Builder::carve_word(int column) const {
  int owners[kBanks];
  for (int bank = 0; bank < kBanks; bank++) owners[bank] = columns_[column - 1].owner(bank);
  return ar::carve_word(owners);
}

namespace {

struct Node {
  bool leaf = true;
  std::vector<u128> bounds;
  std::vector<uint32_t> results;
  std::vector<int> children;  // indices into the level below
  int first = 0;              // first interval covered
  int addr = 0;               // column address once placed
  int base = 0;
  int skip = 0;
};

Word encode(const Node& node, bool v6) {
  Word word;
  word.set(0, 2, node.leaf ? 2 : 1);
  word.set(2, 3, node.bounds.size());
  if (!node.leaf) {
    word.set(5, 3, node.skip);
    word.set(8, 16, node.base);
  }
  for (size_t j = 0; j < node.bounds.size(); j++) {
    if (v6) {
      word.set128(128 * j + 32, node.bounds[j]);
    } else {
      word.set(32 * j + 32, 32, static_cast<uint64_t>(node.bounds[j]));
    }
  }
  if (node.leaf) {
    for (size_t i = 0; i < node.results.size(); i++) {
      word.set((v6 ? 416 : 256) + 18 * i, 18, node.results[i]);
    }
  }
  return word;
}

int node_beats(bool leaf, bool v6) {
  if (v6) return leaf ? 8 : 7;
  return leaf ? 7 : 4;
}

}  // namespace

void Builder::build_tree(const TreeKey& key, Tree& tree, std::vector<Beat>& shadow,
                         std::vector<WordWrite>& roots, std::vector<Block>& made,
                         TreeImage& image) {
  bool v6 = (key.second & 1) != 0;
  bool rpf = (key.second & 2) != 0;
  int width = v6 ? 128 : 32;
  int fanout = v6 ? 4 : 8;
  int root_table = rpf ? (v6 ? kTabRpfRoot6 : kTabRpfRoot4) : (v6 ? kTabRoot6 : kTabRoot4);
  int owner = rpf ? kOwnerRpf : kOwnerLpm;

  if (tree.prefixes.empty()) {
    tree.height = 0;
    roots.push_back({root_table, key.first, Word(), 1});
    return;
  }

  // Leaves share the intervals evenly, internal nodes are full but the last
  Intervals intervals = make_intervals(tree.prefixes, width);
  if (rpf && rpf_merge_) {
    Intervals merged;
    merged.results.push_back(intervals.results[0]);
    for (size_t i = 1; i < intervals.results.size(); i++) {
      if (rpf_merge_(intervals.results[i]) == rpf_merge_(merged.results.back())) {
        merged_++;
        continue;
      }
      merged.bounds.push_back(intervals.bounds[i - 1]);
      merged.results.push_back(intervals.results[i]);
    }
    intervals = merged;
  }
  int total = static_cast<int>(intervals.results.size());
  std::vector<std::vector<Node>> levels(1);
  int leaves = (total + fanout - 1) / fanout;
  for (int j = 0; j < leaves; j++) {
    int first = static_cast<int>(static_cast<int64_t>(j) * total / leaves);
    int end = static_cast<int>(static_cast<int64_t>(j + 1) * total / leaves);
    Node leaf;
    leaf.first = first;
    for (int i = first; i < end; i++) {
      leaf.results.push_back(intervals.results[i]);
      if (i > first) leaf.bounds.push_back(intervals.bounds[i - 1]);
    }
    levels[0].push_back(leaf);
  }
  while (levels.back().size() > 1) {
    const auto& below = levels.back();
    std::vector<Node> above;
    for (size_t start = 0; start < below.size(); start += fanout) {
      Node parent;
      parent.leaf = false;
      parent.first = below[start].first;
      for (size_t child = start; child < std::min(below.size(), start + fanout); child++) {
        parent.children.push_back(static_cast<int>(child));
        if (child > start) parent.bounds.push_back(intervals.bounds[below[child].first - 1]);
      }
      above.push_back(parent);
    }
    levels.push_back(above);
  }
  std::reverse(levels.begin(), levels.end());
  int height = static_cast<int>(levels.size()) - 1;
  if (height > kColumns) throw std::runtime_error("builder: tree deeper than the columns");

  // Columns for depths 1..height, deepest levels in the largest columns
  std::vector<int> need(height + 1, 0);
  std::vector<int> room(kColumns + 1, 0);
  for (int depth = 1; depth <= height; depth++) {
    need[depth] = static_cast<int>(levels[depth - 1].size());
  }
  for (int column = 1; column <= kColumns && height > 0; column++) {
    room[column] = columns_[column - 1].free_blocks(fanout, owner);
  }
  std::vector<int> column_of(height + 1, 0);
  std::function<bool(int, int)> place = [&](int depth, int below) -> bool {
    if (depth == 0) return true;
    for (int column = below - 1; column >= depth; column--) {
      if (room[column] < need[depth]) continue;
      column_of[depth] = column;
      if (place(depth - 1, column)) return true;
    }
    return false;
  };
  if (!place(height, kColumns + 1)) {
    throw std::runtime_error("builder: no column space for a tree of " + std::to_string(total) +
                             " intervals");
  }

  // Child blocks
  for (int depth = 0; depth < height; depth++) {
    int column = column_of[depth + 1];
    for (auto& node : levels[depth]) {
      int base = columns_[column - 1].allocate(fanout, owner);
      if (base < 0) throw std::runtime_error("builder: column space ran out");
      Block block{column, base, fanout};
      tree.blocks.push_back(block);
      made.push_back(block);
      node.base = base;
      node.skip = column - column_of[depth] - 1;
      for (size_t i = 0; i < node.children.size(); i++) {
        levels[depth + 1][node.children[i]].addr = base | static_cast<int>(i);
      }
    }
  }

  // Node bursts, one per run of adjacent blocks
  for (int depth = 1; depth <= height; depth++) {
    int column = column_of[depth];
    bool leaf = depth == height;
    std::map<int, Word> words;
    for (const auto& node : levels[depth]) {
      words[node.addr] = encode(node, v6);
      image.nodes[{column, node.addr}] = words[node.addr];
    }
    std::vector<Word> run;
    int run_start = -1;
    int next = -1;
    auto flush = [&]() {
      if (run.empty()) return;
      msg_burst(shadow, kTabColumn1 + column - 1, run_start, run, node_beats(leaf, v6));
      node_words_ += run.size();
      run.clear();
    };
    for (const auto& [addr, word] : words) {
      int block = addr & ~(fanout - 1);
      if (run.empty() || block > next || run.size() >= 4096) {
        flush();
        run_start = block;
        next = block;
      }
      while (next < addr) {
        run.push_back(Word());
        next++;
      }
      run.push_back(word);
      next = addr + 1;
    }
    flush();
  }

  tree.height = height;
  const Node& root = levels[0][0];
  image.root = encode(root, v6);
  roots.push_back({root_table, key.first, image.root, node_beats(root.leaf, v6)});
}

void Builder::build(uint64_t epoch, bool aborted, std::vector<Beat>& shadow,
                    std::vector<WordWrite>& roots) {
  for (auto& [key, old_prefixes] : saved_) {
    Tree& tree = trees_[key];
    std::vector<Block> old_blocks = tree.blocks;
    tree.blocks.clear();
    std::vector<Block> made;
    int old_height = tree.height;
    auto image = std::make_shared<TreeImage>();
    build_tree(key, tree, shadow, roots, made, *image);
    if (!aborted) images_[key][epoch] = image;
    if (aborted) {
      for (const auto& block : made) pending_free_.insert({epoch, block});
      tree.blocks = old_blocks;
      tree.height = old_height;
      tree.prefixes = old_prefixes;
    } else {
      for (const auto& block : old_blocks) pending_free_.insert({epoch, block});
    }
  }
  saved_.clear();
}

std::shared_ptr<const TreeImage> Builder::image(int vrf, bool v6, uint64_t epoch,
                                                bool rpf) const {
  auto tree = images_.find(tree_key(vrf, v6, rpf));
  if (tree == images_.end()) return nullptr;
  auto found = tree->second.upper_bound(epoch);
  if (found == tree->second.begin()) return nullptr;
  return std::prev(found)->second;
}

std::vector<NodeRead> Builder::walk(int vrf, bool v6, u128 addr, uint64_t epoch, bool rpf,
                                    uint32_t* result) const {
  std::vector<NodeRead> reads;
  if (result) *result = 0;
  auto tree = image(vrf, v6, epoch, rpf);
  if (!tree) return reads;
  Word node = tree->root;
  int column = 0;
  for (;;) {
    int kind = static_cast<int>(node.get(0, 2));
    if (kind != 1 && kind != 2) break;
    int count = static_cast<int>(node.get(2, 3));
    if (v6) count = std::min(count, 3);
    int index = 0;
    for (int j = 0; j < count; j++) {
      u128 bound = v6 ? node.get128(128 * j + 32) : node.get(32 * j + 32, 32);
      if (bound <= addr) index++;
    }
    if (kind == 2) {
      if (result) *result = static_cast<uint32_t>(node.get((v6 ? 416 : 256) + 18 * index, 18));
      break;
    }
    column += 1 + static_cast<int>(node.get(5, 3));
    if (column > kColumns) break;
    int next = (static_cast<int>(node.get(8, 16)) | index) &
               (kBanks * geometry_.column_rows(column) - 1);
    reads.push_back({column, next});
    auto found = tree->nodes.find({column, next});
    node = found == tree->nodes.end() ? Word() : found->second;
  }
  return reads;
}

// Keeps the newest image at or below `epoch`, which keys may still read
void Builder::release_images(uint64_t epoch) {
  for (auto& [key, history] : images_) {
    auto keep = history.upper_bound(epoch);
    if (keep == history.begin()) continue;
    history.erase(history.begin(), std::prev(keep));
  }
}

void Builder::completed(uint64_t epoch) {
  while (!pending_free_.empty() && pending_free_.begin()->first <= epoch) {
    const Block& block = pending_free_.begin()->second;
    columns_[block.column - 1].release(block.addr, block.size);
    pending_free_.erase(pending_free_.begin());
  }
}

bool Builder::reserve_run(int column, int bank, int words, Block& block) {
  int addr = columns_[column - 1].allocate_run(bank, words);
  if (addr < 0) return false;
  block = {column, addr, words};
  return true;
}

void Builder::release_later(uint64_t epoch, const Block& block) {
  pending_free_.insert({epoch, block});
}

}  // namespace ar
