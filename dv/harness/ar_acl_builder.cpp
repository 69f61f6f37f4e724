// Control-plane ACL compiler: rule lists to instruction trees in the ACL banks

#include "ar_acl_builder.h"

#include <algorithm>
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
    if (!((carve[column - 1] >> bank) & 1)) {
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
}

int AclSpace::find(int bank, int size) const {
  const auto& used = used_[bank];
  for (int row = 0; row + size <= rows_; row += size) {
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
                   [this](int a, int b) { return bank_words(a) < bank_words(b); });
  for (int bank : order) {
    int row = find(bank, size);
    if (row < 0) continue;
    for (int i = 0; i < size; i++) used_[bank][row + i] = 1;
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
}

bool AclSpace::fits(std::vector<int> sizes) const {
  AclSpace trial = *this;
  std::sort(sizes.rbegin(), sizes.rend());
  for (int size : sizes) {
    if (trial.allocate(size) < 0) return false;
  }
  return true;
}

int AclSpace::bank_words(int bank) const {
  int words = 0;
  for (uint8_t used : used_[bank]) words += used;
  return words;
}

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
constexpr int kMaxHashLog2 = 6;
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
};

struct Option {
  bool compare = true;
  int count = 0;                      // boundaries, or log2 of the hash block
  std::vector<u128> bounds;           // field values of the boundaries
  std::vector<Box> boxes;             // per child
  std::vector<std::vector<int>> lists;
  int worst = 0;
  long total = 0;
  int block = 1;

  bool better(const Option& other) const {
    int mine = std::max(worst, kAclCandidates);
    int theirs = std::max(other.worst, kAclCandidates);
    if (mine != theirs) return mine < theirs;
    if (total != other.total) return total < other.total;
    return block < other.block;
  }
};

struct Node {
  int kind = 0;  // 0 empty, 1 compare, 2 hash, 3 leaf
  FieldSel own;
  FieldSel child_field;
  int count = 0;
  std::vector<u128> bounds;
  std::vector<int> candidates;
  std::vector<std::unique_ptr<Node>> children;  // one per block word, null is empty
  int depth = 0;
  int base = 0;
  int skip = 0;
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
      }
      rules_.push_back(item);
    }
    for (int offset : {0, 4, 8, 12}) {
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
    FieldSel root = choose_field({box}, {list});
    return build(box, list, root, 0, failure);
  }

  int number(int index) const { return rules_[index].number; }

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
    return result;
  }

  // The field a selector cuts, and where a boundary sits in the selected bits
  struct Cut {
    int dim = -1;
    int low_bits = 0;  // field bits below the window, or the shift up into it when negative
    int limit = 0;     // boundaries per instruction
    bool wide = false;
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
    if (sel.offset == 32) return {2, -16, 7, false};
    if (sel.offset == 34) return {3, -16, 7, false};
    if (sel.offset == 36) return {4, -24, 7, false};
    return cut;
  }

  // Field value of a boundary at `x` of the cut's field
  static u128 field_value(const Cut& cut, u128 x) {
    if (cut.wide) return x;
    if (cut.low_bits >= 0) return (x >> cut.low_bits) & 0xFFFFFFFFULL;
    return x << -cut.low_bits;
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

  static void score(Option& option) {
    option.worst = 0;
    option.total = 0;
    for (const auto& child : option.lists) {
      option.worst = std::max(option.worst, static_cast<int>(child.size()));
      option.total += static_cast<long>(child.size());
    }
  }

  bool compare_option(const Box& box, const std::vector<int>& list, FieldSel sel,
                      Option& option) const {
    Cut cut = cut_of(sel, box);
    if (cut.dim < 0) return false;
    int dim = cut.dim;
    u128 align = cut.low_bits > 0 ? ((static_cast<u128>(1) << cut.low_bits) - 1) : 0;

    // Where a rule's range starts or ends inside the box
    std::vector<u128> marks;
    auto add = [&](u128 x) {
      x &= ~align;
      if (x > box.lo[dim] && x <= box.hi[dim]) marks.push_back(x);
    };
    for (int index : list) {
      const Compiled& item = rules_[index];
      if (dim < 4) {
        add(item.lo[dim]);
        if (item.hi[dim] < box.hi[dim]) add(item.hi[dim] + 1);
      } else {
        int lo = static_cast<int>(box.lo[4]);
        int hi = static_cast<int>(box.hi[4]);
        for (int v = lo + 1; v <= hi; v++) {
          bool now = item.e_before[v + 1] - item.e_before[v] > 0;
          bool before = item.e_before[v] - item.e_before[v - 1] > 0;
          if (now != before) add(static_cast<u128>(v));
        }
      }
    }
    std::sort(marks.begin(), marks.end());
    marks.erase(std::unique(marks.begin(), marks.end()), marks.end());
    if (marks.empty()) return false;

    // The fewest boundaries that leave only leaves, or else all of them
    int most = std::min(cut.limit, static_cast<int>(marks.size()));
    for (int wanted = 1; wanted <= most; wanted++) {
      std::vector<u128> chosen;
      for (int i = 0; i < wanted; i++) {
        chosen.push_back(marks[(static_cast<size_t>(i) + 1) * marks.size() / (wanted + 1)]);
      }
      chosen.erase(std::unique(chosen.begin(), chosen.end()), chosen.end());
      split(box, list, cut, chosen, option);
      if (option.worst <= kAclCandidates) break;
    }
    return true;
  }

  void split(const Box& box, const std::vector<int>& list, const Cut& cut,
             const std::vector<u128>& chosen, Option& option) const {
    int dim = cut.dim;

    // Neighbours with the same rules share one child
    std::vector<u128> kept;
    std::vector<int> previous;
    u128 start = box.lo[dim];
    for (size_t i = 0; i <= chosen.size(); i++) {
      Box child = box;
      child.lo[dim] = start;
      child.hi[dim] = i < chosen.size() ? chosen[i] - 1 : box.hi[dim];
      std::vector<int> rules = relevant(child, list);
      if (i > 0 && rules != previous) kept.push_back(start);
      previous = rules;
      if (i < chosen.size()) start = chosen[i];
    }

    option = Option();
    option.compare = true;
    option.count = static_cast<int>(kept.size());
    start = box.lo[dim];
    for (size_t i = 0; i <= kept.size(); i++) {
      Box child = box;
      child.lo[dim] = start;
      child.hi[dim] = i < kept.size() ? kept[i] - 1 : box.hi[dim];
      if (i < kept.size()) {
        option.bounds.push_back(field_value(cut, kept[i]));
        start = kept[i];
      }
      option.boxes.push_back(child);
      option.lists.push_back(relevant(child, list));
    }
    while (option.block < option.count + 1) option.block *= 2;
    score(option);
  }

  bool hash_option(const Box& box, const std::vector<int>& list, FieldSel sel,
                   Option& option) const {
    std::vector<std::pair<int, uint16_t>> fixed;
    std::vector<uint8_t> bytes;
    for (int index : list) {
      if (fixed_bytes(rules_[index], sel, bytes)) {
        fixed.push_back({index, crc16(kPolyAcl, bytes.data(), static_cast<int>(bytes.size()))});
      }
    }
    if (fixed.size() < 6) return false;
    int log2 = 1;
    while (log2 < kMaxHashLog2 && (1 << log2) < static_cast<int>(fixed.size()) / 2) log2++;

    option = Option();
    option.compare = false;
    option.count = log2;
    option.block = 1 << log2;
    option.lists.assign(option.block, {});
    size_t next = 0;
    for (int index : list) {
      if (next < fixed.size() && fixed[next].first == index) {
        option.lists[fixed[next].second & (option.block - 1)].push_back(index);
        next++;
      } else {
        for (auto& child : option.lists) child.push_back(index);
      }
    }
    for (auto& child : option.lists) {
      child = relevant(box, child);
      option.boxes.push_back(box);
    }
    score(option);
    return true;
  }

  bool best_option(const Box& box, const std::vector<int>& list, FieldSel sel,
                   Option& best) const {
    bool found = false;
    Option option;
    if (compare_option(box, list, sel, option)) {
      best = option;
      found = true;
    }
    if (hash_option(box, list, sel, option) && (!found || option.better(best))) {
      best = option;
      found = true;
    }
    if (!found) return false;

    // A hash keeps the box, so it helps only when every child loses a rule
    if (!best.compare) return best.worst < static_cast<int>(list.size());
    for (const auto& child : best.lists) {
      if (child.size() < list.size()) return true;
    }
    return false;
  }

  // One field for every child that still needs cutting
  FieldSel choose_field(const std::vector<Box>& boxes,
                        const std::vector<std::vector<int>>& lists) const {
    FieldSel best = selectors_[0];
    long best_score = -1;
    long best_total = 0;
    for (FieldSel sel : selectors_) {
      long score = 0;
      long total = 0;
      for (size_t i = 0; i < boxes.size(); i++) {
        if (static_cast<int>(lists[i].size()) <= kAclCandidates) continue;
        Option option;
        if (best_option(boxes[i], lists[i], sel, option)) {
          score += std::max(option.worst, kAclCandidates);
          total += option.total;
        } else {
          score += static_cast<long>(lists[i].size()) + 1;
          total += static_cast<long>(lists[i].size()) * 8;
        }
      }
      if (best_score < 0 || score < best_score || (score == best_score && total < best_total)) {
        best = sel;
        best_score = score;
        best_total = total;
      }
    }
    return best;
  }

  std::unique_ptr<Node> build(const Box& box, const std::vector<int>& list, FieldSel own,
                              int depth, std::string& failure) {
    auto node = std::make_unique<Node>();
    node->own = own;
    node->depth = depth;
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
    Option option;
    if (!best_option(box, list, own, option)) {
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
    node->child_field = choose_field(option.boxes, option.lists);
    node->children.resize(option.block);
    for (size_t i = 0; i < option.lists.size(); i++) {
      node->children[i] = build(option.boxes[i], option.lists[i], node->child_field, depth + 1,
                                failure);
      if (!node->children[i]) return nullptr;
    }
    return node;
  }

  std::vector<Compiled> rules_;
  std::vector<FieldSel> selectors_;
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

  // Nodes by depth, and the blocks each depth needs
  std::vector<std::vector<Node*>> levels(1, {root.get()});
  while (true) {
    std::vector<Node*> next;
    for (Node* node : levels.back()) {
      for (auto& child : node->children) {
        if (child) next.push_back(child.get());
      }
    }
    if (next.empty()) break;
    levels.push_back(next);
  }
  int height = static_cast<int>(levels.size()) - 1;
  std::vector<std::vector<int>> sizes(height + 1);
  for (int depth = 0; depth < height; depth++) {
    for (Node* node : levels[depth]) {
      if (!node->children.empty()) {
        sizes[depth + 1].push_back(static_cast<int>(node->children.size()));
      }
    }
  }

  // Columns for depths 1..height, the deepest levels in the largest columns
  std::vector<int> column_of(height + 1, 0);
  std::function<bool(int, int)> place = [&](int depth, int below) -> bool {
    if (depth == 0) return true;
    for (int column = below - 1; column >= depth; column--) {
      if (!spaces_[column - 1].fits(sizes[depth])) continue;
      column_of[depth] = column;
      if (place(depth - 1, column)) return true;
    }
    return false;
  };
  if (!place(height, kColumns + 1)) {
    failure_ = "no room for a tree of height " + std::to_string(height) + " in the ACL banks";
    return false;
  }

  // Blocks, the largest first
  program = AclProgram();
  program.height = height;
  for (int depth = 0; depth < height; depth++) {
    std::vector<Node*> parents;
    for (Node* node : levels[depth]) {
      if (!node->children.empty()) parents.push_back(node);
    }
    std::stable_sort(parents.begin(), parents.end(), [](const Node* a, const Node* b) {
      return a->children.size() > b->children.size();
    });
    int column = column_of[depth + 1];
    for (Node* node : parents) {
      int size = static_cast<int>(node->children.size());
      int base = spaces_[column - 1].allocate(size);
      if (base < 0) throw std::runtime_error("ACL builder: column space ran out after a fit");
      program.blocks.push_back({column, base, size});
      node->base = base;
      node->skip = column - column_of[depth] - 1;
    }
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
      word.set(5, 3, node.skip);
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

  for (int depth = 0; depth < height; depth++) {
    for (Node* node : levels[depth]) {
      if (node->children.empty()) continue;
      int column = column_of[depth + 1];
      for (size_t i = 0; i < node->children.size(); i++) {
        const Node* child = node->children[i].get();
        Word word = child ? encode(*child) : Word();
        image->nodes[{column, node->base | static_cast<int>(i)}] = word;
        program.words++;
        if (child && child->kind == 3) program.leaves++;
        if (child && child->kind == 2) program.hashes++;
      }
    }
  }
  image->root = encode(*root);
  image->root.set(504, 7, root->own.code());
  if (root->kind == 3) program.leaves++;
  if (root->kind == 2) program.hashes++;
  program.image = image;
  return true;
}

}  // namespace ar
