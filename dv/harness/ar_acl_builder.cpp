// Control-plane ACL compiler: rule lists to instruction trees in the ACL banks

#include "ar_acl_builder.h"

#include <algorithm>
#include <bitset>
#include <cmath>
#include <functional>
#include <stdexcept>

#include "ar_model.h"

namespace ar {

std::vector<uint8_t> acl_field_bytes(const AclKey& key, FieldSel sel) {
  int length = sel.wide ? 16 : 4;
  std::vector<uint8_t> bytes(length, 0);
  for (int i = 0; i < length; i++) {
    int index = sel.offset + i;
    if (index < kAclKeyBytes) bytes[i] = key[index];
  }
  return bytes;
}

static u128 bytes_value(const std::vector<uint8_t>& bytes) {
  u128 value = 0;
  for (uint8_t byte : bytes) value = (value << 8) | byte;
  return value;
}

AclWalk acl_walk(const AclImage& image, const AclKey& key, const Geometry& geometry,
                 const std::vector<uint32_t>& carve) {
  AclWalk walk;
  Word word = image.root;
  FieldSel sel = FieldSel::of(static_cast<int>(word.get(504, 7)));
  int column = 0;
  for (;;) {
    int kind = static_cast<int>(word.get(0, 2));
    if (kind == 0) return walk;
    if (kind == 3) {
      walk.leaf = true;
      for (int j = 0; j < kAclCandidates; j++) {
        int candidate = static_cast<int>(word.get(32 + 14 * j, 14));
        walk.candidates.push_back({((candidate >> 13) & 1) != 0, candidate & 0x1FFF});
      }
      return walk;
    }

    int count = static_cast<int>(word.get(2, 3));
    std::vector<uint8_t> field = acl_field_bytes(key, sel);
    int index = 0;
    if (kind == 1) {
      u128 value = bytes_value(field);
      int used = sel.wide ? std::min(count, 3) : count;
      for (int j = 0; j < used; j++) {
        u128 bound = sel.wide ? word.get128(128 * j + 32) : word.get(32 * j + 32, 32);
        if (bound <= value) index++;
      }
    } else {
      uint16_t hash = crc16(kPolyAcl, field.data(), static_cast<int>(field.size()));
      index = hash & ((1 << count) - 1);
    }

    column += 1 + static_cast<int>(word.get(5, 3));
    if (column > kColumns) return walk;
    int addr = (static_cast<int>(word.get(8, 16)) | index) &
               (kBanks * geometry.column_rows(column) - 1);
    walk.reads.push_back({column, addr});
    int bank = addr >> geometry.column_row_bits(column);
    if (carve_owner(carve[column - 1], bank) != kOwnerAcl) {
      walk.carved = true;
      return walk;
    }
    sel = FieldSel::of(static_cast<int>(word.get(24, 7)));
    auto found = image.nodes.find({column, addr});
    word = found == image.nodes.end() ? Word() : found->second;
  }
}

// Column space

AclSpace::AclSpace(int rows_per_bank, int row_bits) : rows_(rows_per_bank), row_bits_(row_bits) {
  used_.assign(kBanks, std::vector<uint8_t>(rows_per_bank, 0));
  words_.assign(kBanks, 0);
  low_.assign(kBanks, 0);
}

// Rows below low_ are all in use, so the search starts there
int AclSpace::find(int bank, int size) const {
  const auto& used = used_[bank];
  for (int row = low_[bank] / size * size; row + size <= rows_; row += size) {
    bool free = true;
    for (int i = 0; i < size && free; i++) free = !used[row + i];
    if (free) return row;
  }
  return -1;
}

// The emptiest bank first, so a bank newly given to the ACL fills up
int AclSpace::allocate(int size) {
  std::vector<int> order;
  for (int bank = 0; bank < kBanks; bank++) {
    if ((banks_ >> bank) & 1) order.push_back(bank);
  }
  std::stable_sort(order.begin(), order.end(),
                   [this](int a, int b) { return words_[a] < words_[b]; });
  for (int bank : order) {
    int row = find(bank, size);
    if (row < 0) continue;
    for (int i = 0; i < size; i++) used_[bank][row + i] = 1;
    words_[bank] += size;
    while (low_[bank] < rows_ && used_[bank][low_[bank]]) low_[bank]++;
    return (bank << row_bits_) | row;
  }
  return -1;
}

void AclSpace::release(int addr, int size) {
  int bank = addr >> row_bits_;
  int row = addr & (rows_ - 1);
  for (int i = 0; i < size; i++) {
    if (!used_[bank][row + i]) throw std::runtime_error("ACL builder: block freed twice");
    used_[bank][row + i] = 0;
  }
  words_[bank] -= size;
  low_[bank] = std::min(low_[bank], row);
}

bool AclSpace::fits(std::vector<int> sizes) const {
  AclSpace trial = *this;
  std::sort(sizes.rbegin(), sizes.rend());
  for (int size : sizes) {
    if (trial.allocate(size) < 0) return false;
  }
  return true;
}

int AclSpace::bank_words(int bank) const { return words_[bank]; }

int AclSpace::used_words() const {
  int words = 0;
  for (int bank = 0; bank < kBanks; bank++) words += bank_words(bank);
  return words;
}

int AclSpace::capacity() const {
  int banks = 0;
  for (int bank = 0; bank < kBanks; bank++) banks += (banks_ >> bank) & 1;
  return banks * rows_;
}

// Compiler

namespace {

constexpr int kDims = 5;  // fields A to E
constexpr int kMaxHashLog2 = 7;
const u128 kAll = ~static_cast<u128>(0);

// A region of the key space, one closed interval per field
struct Box {
  std::array<u128, kDims> lo{};
  std::array<u128, kDims> hi{kAll, kAll, 0xFFFF, 0xFFFF, 0xFF};
};

struct Compiled {
  int number = 0;
  AclRule rule;
  std::array<u128, kDims - 1> lo{};
  std::array<u128, kDims - 1> hi{};
  std::array<int, 257> e_before{};  // matching E values below v
  std::bitset<256> e_match;
};

// Copies of rules over all children of a cut, per rule of the parent, above
// which the cut is a last resort. The banks have room for far more words than
// 8K rules need, so a cut may spend copies to leave smaller children.
constexpr double kSpread = 2.0;

// Penalties of a cut whose largest child is past what the levels below can
// still split, and of one past the copy bound
constexpr double kOverCap = 1000;
constexpr double kOverSpread = 1e6;

// Regions small enough to try other fields for their children when a
// subtree runs out of columns, and the tries allowed per compile
constexpr size_t kRetryRules = 16;
constexpr int kRetries = 20000;

struct Option {
  bool compare = true;
  int count = 0;             // boundaries, or log2 of the hash block
  std::vector<u128> bounds;  // field values of the boundaries
  std::vector<Box> boxes;    // per child
  std::vector<std::vector<int>> lists;
  int block = 1;
  size_t largest = 0;
  double copies = 0;

  void rate() {
    largest = 0;
    copies = 0;
    for (const auto& child : lists) {
      largest = std::max(largest, child.size());
      copies += static_cast<double>(child.size());
    }
  }
};

// Cost of a cut of `count` rules: its largest child, with the penalties.
// `cap` is the largest child the levels below can still bring down to leaves.
double cost_of(size_t largest, double copies, int block, size_t count, double cap) {
  double cost = static_cast<double>(largest) + 0.001 * copies;
  if (static_cast<double>(largest) > cap) cost += kOverCap * (static_cast<double>(largest) - cap);
  if (copies > kSpread * static_cast<double>(count) + block) cost += kOverSpread + copies;
  return cost;
}

double cost_of(const Option& option, size_t count, double cap) {
  return cost_of(option.largest, option.copies, option.block, count, cap);
}

struct Node {
  int kind = 0;  // 0 empty, 1 compare, 2 hash, 3 leaf
  FieldSel own;
  FieldSel child_field;
  int count = 0;
  std::vector<u128> bounds;
  std::vector<int> candidates;
  std::vector<std::unique_ptr<Node>> children;  // one per block word, null is empty
  int height = 0;  // levels of blocks below this node
  int column = 0;  // own column, 0 for the root
  int below = 0;   // column of the block
  int base = 0;
};

class Compiler {
 public:
  explicit Compiler(const AclRuleList& rules) {
    for (const auto& [number, rule] : rules) {
      Compiled item;
      item.number = number;
      item.rule = rule;
      u128 a_mask = acl_prefix_mask(rule.a_len);
      u128 b_mask = acl_prefix_mask(rule.b_len);
      item.lo[0] = rule.a_value & a_mask;
      item.hi[0] = rule.a_value | ~a_mask;
      item.lo[1] = rule.b_value & b_mask;
      item.hi[1] = rule.b_value | ~b_mask;
      item.lo[2] = rule.c_low;
      item.hi[2] = rule.c_high;
      item.lo[3] = rule.d_low;
      item.hi[3] = rule.d_high;
      for (int v = 0; v < 256; v++) {
        bool match = (v & rule.e_mask) == (rule.e_value & rule.e_mask);
        item.e_before[v + 1] = item.e_before[v] + (match ? 1 : 0);
        item.e_match[v] = match;
      }
      rules_.push_back(item);
    }
    for (int offset = 0; offset <= 12; offset += 2) {
      selectors_.push_back({false, offset});
      selectors_.push_back({false, 16 + offset});
    }
    selectors_.push_back({true, 0});
    selectors_.push_back({true, 16});
    selectors_.push_back({false, 32});
    selectors_.push_back({false, 34});
    selectors_.push_back({false, 36});
  }

  std::unique_ptr<Node> compile(std::string& failure) {
    Box box;
    std::vector<int> all(rules_.size());
    for (size_t i = 0; i < rules_.size(); i++) all[i] = static_cast<int>(i);
    std::vector<int> list = relevant(box, all);
    std::vector<Option> options;
    FieldSel root = choose_field({box}, {list}, kColumns, options);
    return build(box, list, root, options[0], 0, failure);
  }

 private:
  bool overlaps(const Compiled& item, const Box& box) const {
    for (int d = 0; d < kDims - 1; d++) {
      if (item.lo[d] > item.hi[d]) return false;
      if (item.hi[d] < box.lo[d] || item.lo[d] > box.hi[d]) return false;
    }
    int lo = static_cast<int>(box.lo[4]);
    int hi = static_cast<int>(box.hi[4]);
    return item.e_before[hi + 1] - item.e_before[lo] > 0;
  }

  bool covers(const Compiled& item, const Box& box) const {
    if (!item.rule.valid) return false;
    for (int d = 0; d < kDims - 1; d++) {
      if (item.lo[d] > box.lo[d] || item.hi[d] < box.hi[d]) return false;
    }
    int lo = static_cast<int>(box.lo[4]);
    int hi = static_cast<int>(box.hi[4]);
    return item.e_before[hi + 1] - item.e_before[lo] == hi - lo + 1;
  }

  // Rules that can match in the box, up to the first that matches all of it.
  // Invalid rules stay in when their fields overlap, so the leaves name them.
  std::vector<int> relevant(const Box& box, const std::vector<int>& list) const {
    std::vector<int> result;
    for (int index : list) {
      const Compiled& item = rules_[index];
      if (!overlaps(item, box)) continue;
      result.push_back(index);
      if (covers(item, box)) break;
    }
    if (result.size() > static_cast<size_t>(kAclCandidates) && result.size() <= 64) {
      result = unshadowed(box, result);
    }
    return result;
  }

  // Drops a rule that an earlier valid rule matches wherever it matches in
  // the box, because no key of the box can have it as first match
  std::vector<int> unshadowed(const Box& box, const std::vector<int>& list) const {
    std::bitset<256> in_box;
    for (int v = static_cast<int>(box.lo[4]); v <= static_cast<int>(box.hi[4]); v++) in_box[v] = true;
    std::vector<int> kept;
    for (int index : list) {
      const Compiled& item = rules_[index];
      bool shadowed = false;
      for (int earlier : kept) {
        const Compiled& other = rules_[earlier];
        if (!other.rule.valid) continue;
        bool inside = ((item.e_match & in_box) & ~other.e_match).none();
        for (int d = 0; d < kDims - 1 && inside; d++) {
          inside = other.lo[d] <= std::max(item.lo[d], box.lo[d]) &&
                   other.hi[d] >= std::min(item.hi[d], box.hi[d]);
        }
        if (inside) {
          shadowed = true;
          break;
        }
      }
      if (!shadowed) kept.push_back(index);
    }
    return kept;
  }

  // The field a selector cuts, and where a boundary sits in the selected bits
  struct Cut {
    int dim = -1;
    int low_bits = 0;  // field bits below the window, or the shift up into it when negative
    int limit = 0;     // boundaries per instruction
    bool wide = false;
    u128 high = 0;     // window bits above the field, constant in the box
  };

  Cut cut_of(FieldSel sel, const Box& box) const {
    Cut cut;
    if (sel.wide) {
      if (sel.offset == 0 || sel.offset == 16) cut = {sel.offset / 16, 0, 3, true};
      return cut;
    }
    if (sel.offset <= 28 && sel.offset % 16 <= 12) {
      int dim = sel.offset / 16;
      int k = sel.offset % 16;
      if (k > 0 && (box.lo[dim] >> (128 - 8 * k)) != (box.hi[dim] >> (128 - 8 * k))) return cut;
      return {dim, 8 * (12 - k), 7, false};
    }
    // A window over two fields cuts the lower one once the upper one is fixed
    if (sel.offset == 32) {
      if (box.lo[2] == box.hi[2]) return {3, 0, 7, false, box.lo[2] << 16};
      return {2, -16, 7, false};
    }
    if (sel.offset == 34) {
      if (box.lo[3] == box.hi[3]) return {4, -8, 7, false, box.lo[3] << 16};
      return {3, -16, 7, false};
    }
    if (sel.offset == 36) return {4, -24, 7, false};
    return cut;
  }

  // Field value of a boundary at `x` of the cut's field
  static u128 field_value(const Cut& cut, u128 x) {
    if (cut.wide) return x;
    if (cut.low_bits >= 0) return ((x >> cut.low_bits) & 0xFFFFFFFFULL) | cut.high;
    return (x << -cut.low_bits) | cut.high;
  }

  // Fixed field bytes of a rule, when every key it matches has the same field
  bool fixed_bytes(const Compiled& item, FieldSel sel, std::vector<uint8_t>& bytes) const {
    const AclRule& rule = item.rule;
    AclKey key{};
    int first = sel.offset;
    int last = sel.offset + (sel.wide ? 16 : 4) - 1;
    auto covered = [&](int lo_byte, int hi_byte) { return first <= hi_byte && last >= lo_byte; };
    if (covered(0, 15) && std::min(rule.a_len, 128) < 8 * (std::min(last, 15) + 1)) return false;
    if (covered(16, 31) && std::min(rule.b_len, 128) < 8 * (std::min(last, 31) - 15)) return false;
    if (covered(32, 33) && rule.c_low != rule.c_high) return false;
    if (covered(34, 35) && rule.d_low != rule.d_high) return false;
    if (covered(36, 36) && rule.e_mask != 0xFF) return false;
    for (int i = 0; i < 16; i++) {
      key[i] = static_cast<uint8_t>(rule.a_value >> (120 - 8 * i));
      key[16 + i] = static_cast<uint8_t>(rule.b_value >> (120 - 8 * i));
    }
    key[32] = static_cast<uint8_t>(rule.c_low >> 8);
    key[33] = static_cast<uint8_t>(rule.c_low);
    key[34] = static_cast<uint8_t>(rule.d_low >> 8);
    key[35] = static_cast<uint8_t>(rule.d_low);
    key[36] = static_cast<uint8_t>(rule.e_value);
    bytes = acl_field_bytes(key, sel);
    return true;
  }

  // Compare cuts: boundaries where rule ranges start or end inside the box,
  // spread evenly by position and by the rules each piece holds
  bool compare_option(const Box& box, const std::vector<int>& list, FieldSel sel, double cap,
                      Option& best) const {
    Cut cut = cut_of(sel, box);
    if (cut.dim < 0) return false;
    int dim = cut.dim;
    u128 align = cut.low_bits > 0 ? ((static_cast<u128>(1) << cut.low_bits) - 1) : 0;

    std::vector<std::pair<u128, int>> events;  // rules entering (+1) and leaving (-1)
    auto add = [&](u128 x, int step) {
      x &= ~align;
      if (x > box.lo[dim] && x <= box.hi[dim]) events.push_back({x, step});
    };
    int open = 0;
    for (int index : list) {
      const Compiled& item = rules_[index];
      if (dim < 4) {
        u128 first = item.lo[dim] & ~align;
        if (first <= box.lo[dim]) {
          open++;
        } else {
          add(first, 1);
        }
        if (item.hi[dim] < box.hi[dim]) add((item.hi[dim] | align) + 1, -1);
      } else {
        int lo = static_cast<int>(box.lo[4]);
        int hi = static_cast<int>(box.hi[4]);
        if (item.e_before[lo + 1] - item.e_before[lo] > 0) open++;
        for (int v = lo + 1; v <= hi; v++) {
          bool now = item.e_before[v + 1] - item.e_before[v] > 0;
          bool before = item.e_before[v] - item.e_before[v - 1] > 0;
          if (now != before) add(static_cast<u128>(v), now ? 1 : -1);
        }
      }
    }
    if (events.empty()) return false;
    std::sort(events.begin(), events.end());

    // Pieces between marks: the rules open in each and the rules starting at
    // its mark. Piece 0 starts at the box's own low end.
    std::vector<u128> marks = {box.lo[dim]};
    std::vector<int> opened = {open};
    std::vector<int> starts = {0};
    for (size_t i = 0; i < events.size(); i++) {
      if (events[i].first != marks.back()) {
        marks.push_back(events[i].first);
        opened.push_back(opened.back());
        starts.push_back(0);
      }
      opened.back() += events[i].second;
      if (events[i].second > 0) starts.back()++;
    }
    int pieces = static_cast<int>(marks.size());

    std::vector<u128> chosen;
    bool found = false;

    // Fewer boundaries, spread evenly over the marks, copy fewer rules
    for (int wanted = 1; wanted <= std::min(cut.limit, pieces - 1); wanted++) {
      chosen.clear();
      for (int i = 0; i < wanted; i++) chosen.push_back(marks[1 + i * (pieces - 1) / wanted]);
      chosen.erase(std::unique(chosen.begin(), chosen.end()), chosen.end());
      Option option;
      split(box, list, cut, chosen, option);
      if (!found || cost_of(option, list.size(), cap) < cost_of(best, list.size(), cap)) {
        best = std::move(option);
        found = true;
      }
    }
    return found;
  }

  void split(const Box& box, const std::vector<int>& list, const Cut& cut,
             const std::vector<u128>& chosen, Option& option) const {
    int dim = cut.dim;

    // Neighbours with the same rules share one child
    std::vector<u128> kept;
    std::vector<std::vector<int>> lists;
    std::vector<Box> boxes;
    u128 start = box.lo[dim];
    for (size_t i = 0; i <= chosen.size(); i++) {
      Box child = box;
      child.lo[dim] = start;
      child.hi[dim] = i < chosen.size() ? chosen[i] - 1 : box.hi[dim];
      std::vector<int> rules = relevant(child, list);
      if (i > 0 && rules == lists.back()) {
        boxes.back().hi[dim] = child.hi[dim];
      } else {
        if (i > 0) kept.push_back(start);
        lists.push_back(std::move(rules));
        boxes.push_back(child);
      }
      if (i < chosen.size()) start = chosen[i];
    }

    option = Option();
    option.compare = true;
    option.count = static_cast<int>(kept.size());
    for (u128 bound : kept) option.bounds.push_back(field_value(cut, bound));
    option.boxes = std::move(boxes);
    option.lists = std::move(lists);
    while (option.block < option.count + 1) option.block *= 2;
    option.rate();
  }

  // Hash cuts: a rule that fixes the field goes to its own child, any other to all
  bool hash_option(const Box& box, const std::vector<int>& list, FieldSel sel, double cap,
                   Option& best) const {
    std::vector<int> hashes(list.size(), -1);
    std::vector<uint8_t> bytes;
    int fixed = 0;
    for (size_t i = 0; i < list.size(); i++) {
      if (fixed_bytes(rules_[list[i]], sel, bytes)) {
        hashes[i] = crc16(kPolyAcl, bytes.data(), static_cast<int>(bytes.size()));
        fixed++;
      }
    }
    if (fixed < kAclCandidates) return false;
    int loose = static_cast<int>(list.size()) - fixed;

    // Child sizes by count, then the lists for the best count
    int best_log2 = 0;
    double best_score = 0;
    for (int log2 = 1; log2 <= kMaxHashLog2; log2++) {
      std::vector<int> sizes(1 << log2, loose);
      for (int hash : hashes) {
        if (hash >= 0) sizes[hash & ((1 << log2) - 1)]++;
      }
      double copies = 0;
      size_t largest = 0;
      for (int size : sizes) {
        copies += size;
        largest = std::max(largest, static_cast<size_t>(size));
      }
      double score = cost_of(largest, copies, 1 << log2, list.size(), cap);
      if (best_log2 == 0 || score < best_score) {
        best_log2 = log2;
        best_score = score;
      }
    }

    Option option;
    option.compare = false;
    option.count = best_log2;
    option.block = 1 << best_log2;
    option.lists.assign(option.block, {});
    for (size_t i = 0; i < list.size(); i++) {
      if (hashes[i] >= 0) {
        option.lists[hashes[i] & (option.block - 1)].push_back(list[i]);
      } else {
        for (auto& child : option.lists) child.push_back(list[i]);
      }
    }
    for (auto& child : option.lists) {
      child = relevant(box, child);
      option.boxes.push_back(box);
    }
    option.rate();
    best = std::move(option);
    return true;
  }

  // The better cut on a field, if it does better than the list as it is
  bool best_option(const Box& box, const std::vector<int>& list, FieldSel sel, double cap,
                   Option& best) const {
    bool found = compare_option(box, list, sel, cap, best);
    Option option;
    if (hash_option(box, list, sel, cap, option) &&
        (!found || cost_of(option, list.size(), cap) < cost_of(best, list.size(), cap))) {
      best = std::move(option);
      found = true;
    }
    if (!found) return false;
    size_t largest = 0;
    for (const auto& child : best.lists) largest = std::max(largest, child.size());
    return largest < list.size();
  }

  // One field for every child of a block, and each child's cut on it
  // Each child's cut on one field, or none where the field does not help
  std::vector<Option> options_on(const std::vector<Box>& boxes,
                                 const std::vector<std::vector<int>>& lists, int levels,
                                 FieldSel sel) const {
    std::vector<Option> found(boxes.size());
    double cap = kAclCandidates * std::pow(3.0, levels - 1);
    for (size_t i = 0; i < boxes.size(); i++) {
      if (lists[i].size() <= static_cast<size_t>(kAclCandidates) || levels <= 0 ||
          !best_option(boxes[i], lists[i], sel, cap, found[i])) {
        found[i] = Option();
      }
    }
    return found;
  }

  // Fields for the block in order of preference, when `ranked` is given
  FieldSel choose_field(const std::vector<Box>& boxes, const std::vector<std::vector<int>>& lists,
                        int levels, std::vector<Option>& options,
                        std::vector<FieldSel>* ranked = nullptr) const {
    FieldSel best = selectors_[0];
    double best_score = -1;
    std::vector<std::pair<double, int>> scores;
    for (size_t choice = 0; choice < selectors_.size(); choice++) {
      FieldSel sel = selectors_[choice];
      double score = 0;
      std::vector<Option> found(boxes.size());
      for (size_t i = 0; i < boxes.size(); i++) {
        if (lists[i].size() <= static_cast<size_t>(kAclCandidates)) continue;
        double cap = kAclCandidates * std::pow(3.0, levels - 1);
        if (levels > 0 && best_option(boxes[i], lists[i], sel, cap, found[i])) {
          score += cost_of(found[i], lists[i].size(), cap);
        } else {
          // A child that passes the key on keeps all its rules for a level
          found[i] = Option();
          double count = static_cast<double>(lists[i].size());
          score += cost_of(lists[i].size(), count, 1, lists[i].size(), cap) + 0.5 * count;
        }
        if (!ranked && best_score >= 0 && score >= best_score) break;
      }
      scores.push_back({score, static_cast<int>(choice)});
      if (best_score < 0 || score < best_score) {
        best = sel;
        best_score = score;
        options = std::move(found);
      }
    }
    if (ranked) {
      std::stable_sort(scores.begin(), scores.end());
      ranked->clear();
      for (const auto& entry : scores) ranked->push_back(selectors_[entry.second]);
    }
    return best;
  }

  std::unique_ptr<Node> build(const Box& box, const std::vector<int>& list, FieldSel own,
                              Option& option, int depth, std::string& failure) {
    auto node = std::make_unique<Node>();
    node->own = own;
    if (list.empty()) {
      node->kind = 0;
      return node;
    }
    if (static_cast<int>(list.size()) <= kAclCandidates) {
      node->kind = 3;
      for (int index : list) node->candidates.push_back(rules_[index].number);
      return node;
    }
    if (depth == kColumns) {
      failure = "a region still holds " + std::to_string(list.size()) + " rules after " +
                std::to_string(kColumns) + " columns";
      return nullptr;
    }

    // A node with no useful cut on its field passes the key on unchanged
    if (option.lists.empty()) {
      option = Option();
      option.compare = true;
      option.count = 0;
      option.boxes = {box};
      option.lists = {list};
      option.block = 1;
    }
    node->kind = option.compare ? 1 : 2;
    node->count = option.count;
    node->bounds = option.bounds;

    // Children on the best field for the block. A small region whose
    // subtree does not fit in the columns left tries the other fields.
    int levels = kColumns - depth - 1;
    bool retry = list.size() <= kRetryRules;
    std::vector<FieldSel> ranked;
    std::vector<Option> options;
    node->child_field = choose_field(option.boxes, option.lists, levels, options,
                                     retry ? &ranked : nullptr);
    for (size_t attempt = 1;; attempt++) {
      node->children.clear();
      node->children.resize(option.block);
      node->height = 0;
      bool built = true;
      for (size_t i = 0; i < option.lists.size() && built; i++) {
        node->children[i] = build(option.boxes[i], option.lists[i], node->child_field, options[i],
                                  depth + 1, failure);
        built = node->children[i] != nullptr;
        if (built) node->height = std::max(node->height, node->children[i]->height + 1);
      }
      if (built) return node;
      if (!retry || attempt >= ranked.size() || retries_ <= 0) return nullptr;
      retries_--;
      node->child_field = ranked[attempt];
      options = options_on(option.boxes, option.lists, levels, node->child_field);
    }
  }

  std::vector<Compiled> rules_;
  std::vector<FieldSel> selectors_;
  int retries_ = kRetries;
};

}  // namespace

AclBuilder::AclBuilder(const Geometry& geometry, uint64_t seed) : geometry_(geometry), rng_(seed) {
  for (int column = 1; column <= kColumns; column++) {
    spaces_.emplace_back(geometry_.column_rows(column), geometry_.column_row_bits(column));
  }
}

void AclBuilder::release(const AclProgram& program) {
  for (const auto& block : program.blocks) {
    spaces_[block.column - 1].release(block.addr, block.size);
  }
}

bool AclBuilder::compile(const AclRuleList& rules, AclProgram& program) {
  failure_.clear();
  Compiler compiler(rules);
  std::unique_ptr<Node> root = compiler.compile(failure_);
  if (!root) return false;

  // Nodes with a block, parents before children
  std::vector<Node*> parents;
  std::vector<Node*> queue = {root.get()};
  for (size_t i = 0; i < queue.size(); i++) {
    Node* node = queue[i];
    if (node->children.empty()) continue;
    parents.push_back(node);
    for (auto& child : node->children) {
      if (child) queue.push_back(child.get());
    }
  }
  std::stable_sort(parents.begin(), parents.end(),
                   [](const Node* a, const Node* b) { return a->height > b->height; });

  // Each block in the deepest column that leaves room for the levels below
  // it, so that the small columns hold only the top of the tree. When the
  // deep columns are full, the inner blocks move up a column or two, so
  // that the leaves below them can take the columns they leave.
  for (int slack = 0; slack < 3; slack++) {
    failure_.clear();
    program = AclProgram();
    program.height = root->height;
    bool placed = true;
    for (Node* node : parents) {
      int size = static_cast<int>(node->children.size());
      int base = -1;
      int column = kColumns + 1 - node->height - (node->height > 1 ? slack : 0);
      for (; column > node->column && base < 0; column--) {
        base = spaces_[column - 1].allocate(size);
      }
      if (base < 0) {
        release(program);
        failure_ = "no room for a block of " + std::to_string(size) + " words below column " +
                   std::to_string(node->column) + " in the ACL banks";
        placed = false;
        break;
      }
      column++;
      program.blocks.push_back({column, base, size});
      node->base = base;
      node->below = column;
      for (auto& child : node->children) {
        if (child) child->column = column;
      }
    }
    if (placed) break;
  }
  if (!failure_.empty()) {
    program = AclProgram();
    return false;
  }

  // Instruction words
  auto image = std::make_shared<AclImage>();
  auto encode = [this](const Node& node) {
    Word word;
    word.set(0, 2, node.kind);
    if (node.kind == 3) {
      // Header fields and free candidate slots carry noise, which a leaf ignores
      word.set(2, 30, rng_());
      std::vector<int> rules = node.candidates;
      std::shuffle(rules.begin(), rules.end(), rng_);
      std::vector<int> slots = {0, 1, 2, 3};
      std::shuffle(slots.begin(), slots.end(), rng_);
      for (int j = 0; j < kAclCandidates; j++) {
        int candidate = j < static_cast<int>(rules.size()) ? ((1 << 13) | rules[j])
                                                            : static_cast<int>(rng_() & 0x1FFF);
        word.set(32 + 14 * slots[j], 14, candidate);
      }
    } else if (node.kind == 1 || node.kind == 2) {
      word.set(2, 3, node.count);
      word.set(5, 3, node.below - node.column - 1);
      word.set(8, 16, node.base);
      word.set(24, 7, node.child_field.code());
      if (node.kind == 1) {
        for (size_t j = 0; j < node.bounds.size(); j++) {
          if (node.own.wide) {
            word.set128(128 * static_cast<int>(j) + 32, node.bounds[j]);
          } else {
            word.set(32 * static_cast<int>(j) + 32, 32, static_cast<uint64_t>(node.bounds[j]));
          }
        }
        // Unused 32-bit boundaries hold noise
        if (!node.own.wide) {
          for (int j = node.count; j < 7; j++) word.set(32 * j + 32, 32, rng_());
        }
      }
    }
    return word;
  };

  for (Node* node : parents) {
    for (size_t i = 0; i < node->children.size(); i++) {
      const Node* child = node->children[i].get();
      Word word = child ? encode(*child) : Word();
      image->nodes[{node->below, node->base | static_cast<int>(i)}] = word;
      program.words++;
      if (child && child->kind == 3) {
        program.leaves++;
        program.candidates += static_cast<long>(child->candidates.size());
      }
      if (child && child->kind == 2) program.hashes++;
    }
  }
  image->root = encode(*root);
  image->root.set(504, 7, root->own.code());
  if (root->kind == 3) {
    program.leaves++;
    program.candidates += static_cast<long>(root->candidates.size());
  }
  if (root->kind == 2) program.hashes++;
  program.image = image;
  return true;
}

}  // namespace ar
