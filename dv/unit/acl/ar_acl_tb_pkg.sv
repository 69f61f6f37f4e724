// Reference code, program builder and table images for the ACL unit test
package ar_acl_tb_pkg;
  import ar_pkg::*;

  typedef logic [NODE_W-1:0] word_t;
  typedef logic [KEY_W-1:0] key_t;

  // Column addresses in the testbench: bank in bits 11:10, row in bits 9:0
  localparam int unsigned ROW_BITS = 10;
  localparam int unsigned ROWS = 1 << ROW_BITS;
  localparam int unsigned NUM_RULES = 1 << ACL_RULE_LOG2;
  localparam int unsigned ACL_BANK = 3;
  localparam int unsigned LPM_BANK = 0;
  localparam int unsigned MAX_SET_INSTRUCTIONS = 300;

  // Tables behind the read port stand-ins
  word_t column_words[NUM_COLS][int unsigned];
  bit column_bad[NUM_COLS][int unsigned];
  bit [NUM_COLS-1:0][NUM_BANKS-1:0] carve;
  acl_rule_t rules[NUM_RULES];
  bit rule_bad[int unsigned];
  word_t roots[NUM_RULE_SETS];
  int unsigned set_rules[NUM_RULE_SETS][$];

  function automatic int unsigned bank_of(int unsigned addr);
    return (addr >> ROW_BITS) % NUM_BANKS;
  endfunction

  function automatic word_t column_read(int unsigned col, int unsigned addr);
    addr = addr % (NUM_BANKS * ROWS);
    if (!carve[col][bank_of(addr)]) return '0;
    return column_words[col].exists(addr) ? column_words[col][addr] : '0;
  endfunction

  function automatic bit column_read_bad(int unsigned col, int unsigned addr);
    addr = addr % (NUM_BANKS * ROWS);
    return column_bad[col].exists(addr) ? column_bad[col][addr] : 1'b0;
  endfunction

  function automatic word_t random_word();
    for (int unsigned i = 0; i < NODE_W / 32; i++) random_word[32*i+:32] = $urandom;
  endfunction

  // Key bytes, byte 0 most significant, zero past the key
  function automatic logic [7:0] key_byte(key_t key, int unsigned index);
    return index < KEY_BYTES ? key[KEY_W-1-8*index-:8] : 8'h00;
  endfunction

  function automatic logic [127:0] key_field(key_t key, int unsigned offset, int unsigned bytes);
    key_field = '0;
    for (int unsigned k = 0; k < bytes; k++)
    key_field = {key_field[119:0], key_byte(key, offset + k)};
  endfunction

  // Bit-serial CRC from message[length-1] down
  function automatic logic [HASH_W-1:0] crc16(logic [127:0] message, int unsigned length);
    logic feedback;
    crc16 = '0;
    for (int i = int'(length) - 1; i >= 0; i--) begin
      feedback = crc16[HASH_W-1] ^ message[i];
      crc16 = {crc16[HASH_W-2:0], 1'b0};
      if (feedback) crc16 ^= POLY_ACL;
    end
  endfunction

  // Rule match, written field by field from the key bytes
  function automatic bit prefix_equal(logic [127:0] field, logic [127:0] value, int unsigned len);
    int unsigned used;
    used = len > 128 ? 128 : len;
    if (used == 0) return 1'b1;
    return (field >> (128 - used)) == (value >> (128 - used));
  endfunction

  function automatic bit rule_matches(acl_rule_t rule, key_t key);
    logic [15:0] c;
    logic [15:0] d;
    logic [ 7:0] e;
    if (!rule.valid) return 1'b0;
    if (!prefix_equal(key_field(key, 0, 16), rule.a_value, rule.a_len)) return 1'b0;
    if (!prefix_equal(key_field(key, 16, 16), rule.b_value, rule.b_len)) return 1'b0;
    c = 16'(key_field(key, 32, 2));
    d = 16'(key_field(key, 34, 2));
    e = key_byte(key, 36);
    if (c < rule.c_low || c > rule.c_high) return 1'b0;
    if (d < rule.d_low || d > rule.d_high) return 1'b0;
    return (e & rule.e_mask) == (rule.e_value & rule.e_mask);
  endfunction

  // Sequential first match over the set's list
  function automatic int sequential_match(int unsigned rule_set, key_t key);
    foreach (set_rules[rule_set][i]) begin
      if (rule_matches(rules[set_rules[rule_set][i]], key)) return int'(set_rules[rule_set][i]);
    end
    return -1;
  endfunction

  // Walk of the program as the interface describes it
  typedef struct {
    int unsigned    reads;
    bit             bad;
    bit             carved;
    bit             overrun;
    bit             leaf;
    acl_candidate_t candidates[ACL_CANDIDATES];
    int unsigned    deepest;
  } walk_t;

  function automatic walk_t walk(int unsigned rule_set, key_t key);
    word_t word;
    field_sel_t field;
    int unsigned col;
    int unsigned index;
    int unsigned count;
    int unsigned addr;
    logic [127:0] value;
    walk  = '{default: 0};
    word  = roots[rule_set];
    field = field_sel_t'(word[INSN_ROOT_FIELD_LSB+:7]);
    col   = 0;
    forever begin
      count = word[4:2];
      value = key_field(key, field.offset, field.wide ? 16 : 4);
      case (insn_e'(word[1:0]))
        INSN_LEAF: begin
          walk.leaf = 1'b1;
          for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
            walk.candidates[j] = word[32+14*j+:14];
            if (walk.candidates[j].valid && rule_bad.exists(walk.candidates[j].rule)) walk.bad = 1;
          end
          return walk;
        end
        INSN_EMPTY: return walk;
        INSN_COMPARE: begin
          index = 0;
          for (int unsigned j = 0; j < (field.wide ? 3 : 7); j++) begin
            if (j < count) begin
              if (field.wide && word[32+128*j+:128] <= value) index++;
              if (!field.wide && word[32+32*j+:32] <= value[31:0]) index++;
            end
          end
        end
        default: index = crc16(value, field.wide ? 128 : 32) & ((1 << count) - 1);
      endcase
      addr = word[23:8] | index;
      col  = col + 1 + word[7:5];
      if (col > NUM_COLS) begin
        walk.overrun = 1'b1;
        return walk;
      end
      field = field_sel_t'(word[30:24]);
      walk.reads++;
      walk.deepest = col;
      if (column_read_bad(col - 1, addr)) walk.bad = 1;
      if (!carve[col-1][bank_of(addr%(NUM_BANKS*ROWS))]) walk.carved = 1;
      word = column_read(col - 1, addr);
    end
  endfunction

  // Lowest-numbered matching candidate of a leaf
  function automatic int leaf_match(walk_t state, key_t key);
    int best;
    best = -1;
    if (!state.leaf) return -1;
    for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
      if (state.candidates[j].valid && rule_matches(rules[state.candidates[j].rule], key)) begin
        if (best < 0 || int'(state.candidates[j].rule) < best)
          best = int'(state.candidates[j].rule);
      end
    end
    return best;
  endfunction

  // Program builder
  //
  // A region is the set of keys that reach an instruction: an interval on each
  // of four windows and the hash buckets taken on the way. A rule can be the
  // first match in a region unless it is shown to miss the region, and a leaf
  // holds the possible rules up to the first one that covers the whole region.
  typedef enum int unsigned {
    WIN_A32  = 0,
    WIN_A128 = 1,
    WIN_B32  = 2,
    WIN_CD32 = 3
  } window_e;

  localparam int unsigned NUM_WINDOWS = 4;
  localparam int unsigned WINDOW_OFFSET[NUM_WINDOWS] = '{0, 0, 16, 32};
  localparam bit WINDOW_WIDE[NUM_WINDOWS] = '{0, 1, 0, 0};

  typedef struct {
    logic [127:0] low[NUM_WINDOWS];
    logic [127:0] high[NUM_WINDOWS];
    bit           hashed[NUM_WINDOWS];
    int unsigned  hash_mask[NUM_WINDOWS];
    int unsigned  hash_bucket[NUM_WINDOWS];
  } region_t;

  function automatic logic [127:0] window_max(window_e window);
    return WINDOW_WIDE[window] ? {128{1'b1}} : 128'(32'hFFFF_FFFF);
  endfunction

  function automatic void prefix_span(logic [127:0] value, int unsigned len, int unsigned bits,
                                      output logic [127:0] low, output logic [127:0] high);
    logic [127:0] top;
    int unsigned used;
    top  = value >> (128 - bits);
    used = len > bits ? bits : len;
    low  = used == 0 ? '0 : (top >> (bits - used)) << (bits - used);
    high = low | ((128'(1) << (bits - used)) - 1);
  endfunction

  // The values a rule allows on a window, as one interval that contains them
  function automatic void rule_span(acl_rule_t rule, window_e window, output logic [127:0] low,
                                    output logic [127:0] high);
    case (window)
      WIN_A32:  prefix_span(rule.a_value, rule.a_len, 32, low, high);
      WIN_A128: prefix_span(rule.a_value, rule.a_len, 128, low, high);
      WIN_B32:  prefix_span(rule.b_value, rule.b_len, 32, low, high);
      default: begin
        low  = {rule.c_low, rule.d_low};
        high = {rule.c_high, rule.d_high};
      end
    endcase
  endfunction

  function automatic bit rule_exact(acl_rule_t rule, window_e window, output logic [127:0] value);
    logic [127:0] high;
    rule_span(rule, window, value, high);
    return value == high;
  endfunction

  function automatic bit rule_possible(acl_rule_t rule, region_t region);
    logic [127:0] low;
    logic [127:0] high;
    logic [127:0] exact;
    if (!rule.valid || rule.c_low > rule.c_high || rule.d_low > rule.d_high) return 1'b0;
    for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
      rule_span(rule, window_e'(w), low, high);
      if (high < region.low[w] || low > region.high[w]) return 1'b0;
      if (region.hashed[w] && rule_exact(rule, window_e'(w), exact)) begin
        if ((crc16(
                exact, WINDOW_WIDE[w] ? 128 : 32
            ) & region.hash_mask[w]) != region.hash_bucket[w])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit rule_covers(acl_rule_t rule, region_t region);
    logic [127:0] low;
    logic [127:0] high;
    if (!rule.valid || rule.a_len > 32 || rule.b_len != 0 || rule.e_mask != 0) return 1'b0;
    if (rule.c_low != 0 || rule.c_high != 16'hFFFF || rule.d_low != 0 || rule.d_high != 16'hFFFF)
      return 1'b0;
    rule_span(rule, WIN_A32, low, high);
    return low <= region.low[WIN_A32] && region.high[WIN_A32] <= high;
  endfunction

  class program_builder;
    int unsigned next_row[NUM_COLS][NUM_BANKS];
    int unsigned instructions;
    int unsigned leaves;
    int unsigned empties;
    int unsigned compares_narrow;
    int unsigned compares_wide;
    int unsigned hashes;
    int unsigned skips;
    int unsigned leaf_columns[NUM_COLS+1];
    int unsigned failures;
    int unsigned force_depth;
    int unsigned set_instructions;
    bit overrun_leaves;
    int unsigned overruns;

    // Child block of 2^log2 words, aligned, in the given bank of a column
    function automatic bit allocate(int unsigned col, int unsigned bank, int unsigned log2,
                                    output int unsigned base);
      int unsigned row;
      row = ((next_row[col][bank] + (1 << log2) - 1) >> log2) << log2;
      if (row + (1 << log2) > ROWS) return 1'b0;
      next_row[col][bank] = row + (1 << log2);
      base = (bank << ROW_BITS) | row;
      return 1'b1;
    endfunction

    function automatic void candidates_of(int unsigned rule_set, region_t region,
                                          ref int unsigned list[$]);
      list.delete();
      foreach (set_rules[rule_set][i]) begin
        if (rule_possible(rules[set_rules[rule_set][i]], region)) begin
          list.push_back(set_rules[rule_set][i]);
          if (rule_covers(rules[set_rules[rule_set][i]], region)) break;
        end
      end
    endfunction

    function automatic word_t leaf_word(int unsigned list[$]);
      acl_candidate_t candidate;
      leaf_word = random_word();
      leaf_word[31:0] = '0;
      leaf_word[1:0] = INSN_LEAF;
      leaf_word[31] = 1'($urandom);
      // Candidates in random order, since the lowest rule number wins anyway
      list.shuffle();
      for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
        candidate.valid = j < list.size();
        candidate.rule = j < list.size() ? RULE_W'(list[j]) : RULE_W'($urandom);
        leaf_word[32+14*j+:14] = candidate;
      end
    endfunction

    // Boundaries strictly inside the region's interval, from the rules' edges
    function automatic void edges_of(int unsigned list[$], window_e window, region_t region,
                                     ref logic [127:0] edges[$]);
      logic [127:0] low;
      logic [127:0] high;
      logic [127:0] found[$];
      edges.delete();
      foreach (list[i]) begin
        rule_span(rules[list[i]], window, low, high);
        if (low > region.low[window] && low <= region.high[window]) found.push_back(low);
        if (high < region.high[window] && high >= region.low[window]) found.push_back(high + 1);
      end
      found.sort();
      foreach (found[i]) if (i == 0 || found[i] != found[i-1]) edges.push_back(found[i]);
    endfunction

    // Builds the instruction for a region, its own field given, and returns its word
    function automatic word_t build(int unsigned rule_set, region_t region, int unsigned col,
                                    field_sel_t own_field, window_e own_window, int unsigned bank);
      int unsigned list[$];
      int unsigned all[$];
      logic [127:0] edges[$];
      logic [127:0] bounds[$];
      logic [127:0] exact;
      int unsigned exact_rules;
      int unsigned children;
      int unsigned count_field;
      int unsigned skip;
      int unsigned child_col;
      int unsigned base;
      int unsigned log2;
      window_e child_window;
      field_sel_t child_field;
      insn_e kind;
      word_t word;
      region_t child_region;
      word_t child_word;

      instructions++;
      set_instructions++;
      candidates_of(rule_set, region, list);
      // A set whose program grows too large is drawn again
      if (set_instructions > MAX_SET_INSTRUCTIONS) begin
        failures++;
        return '0;
      end
      // An instruction in the last column whose children would lie past it
      if (overrun_leaves && col == NUM_COLS) begin
        overruns++;
        word = random_word();
        word[31:0] = '0;
        word[1:0] = $urandom_range(0, 1) == 0 ? INSN_COMPARE : INSN_HASH;
        word[7:5] = 3'($urandom);
        return word;
      end
      if (list.size() == 0 && col >= force_depth && $urandom_range(0, 1) == 0) begin
        empties++;
        leaf_columns[col]++;
        word = random_word();
        word[31:0] = '0;
        word[1:0] = INSN_EMPTY;
        return word;
      end
      if ((list.size() <= ACL_CANDIDATES && col >= force_depth) || col >= NUM_COLS) begin
        if (list.size() > ACL_CANDIDATES) failures++;
        leaves++;
        leaf_columns[col]++;
        return leaf_word(list);
      end

      // Split on the instruction's own window: a compare on the rules' edges, or a hash when
      // enough rules fix the whole window
      all = list;
      edges_of(all, own_window, region, edges);
      exact_rules = 0;
      foreach (all[i]) if (rule_exact(rules[all[i]], own_window, exact)) exact_rules++;
      kind = INSN_COMPARE;
      if (list.size() > ACL_CANDIDATES && (own_window == WIN_A32 || own_window == WIN_A128) &&
          !region.hashed[own_window] &&
          exact_rules * 2 >= all.size() && $urandom_range(
              0, 2
          ) != 0)
        kind = INSN_HASH;
      // Above the forced depth a short list passes through to one child
      if (kind == INSN_COMPARE && (edges.size() == 0 || list.size() <= ACL_CANDIDATES)) begin
        // Nothing separates the rules here: an empty compare passes every key to one child
        bounds.delete();
      end else if (kind == INSN_COMPARE) begin
        int unsigned most;
        // Fewer boundaries than allowed at times, so that walks go deeper
        most = $urandom_range(1, own_field.wide ? V6_BOUNDS : V4_BOUNDS);
        if (edges.size() <= most) bounds = edges;
        else for (int unsigned j = 0; j < most; j++) bounds.push_back(edges[(j*edges.size())/most]);
      end

      if (kind == INSN_HASH) begin
        count_field = $urandom_range(1, 3);
        children = 1 << count_field;
      end else begin
        count_field = bounds.size();
        children = bounds.size() + 1;
      end
      log2 = $clog2(children);

      // Skip when the columns left allow it
      skip = 0;
      if (col + 2 < NUM_COLS && $urandom_range(0, 2) == 0) begin
        skip = $urandom_range(1, NUM_COLS - col - 2 > 2 ? 2 : NUM_COLS - col - 2);
        skips++;
      end
      child_col = col + 1 + skip;
      if (!allocate(child_col - 1, bank, log2, base)) begin
        failures++;
        leaves++;
        leaf_columns[col]++;
        list = list[0:ACL_CANDIDATES-1];
        return leaf_word(list);
      end

      child_window = window_e'($urandom_range(0, NUM_WINDOWS - 1));
      child_field.wide = WINDOW_WIDE[child_window];
      child_field.offset = BYTE_SEL_W'(WINDOW_OFFSET[child_window]);

      word = random_word();
      word[31:0] = '0;
      word[1:0] = kind;
      word[4:2] = count_field;
      word[7:5] = skip;
      word[23:8] = base;
      word[30:24] = child_field;
      word[31] = 1'($urandom);
      if (kind == INSN_HASH) begin
        hashes++;
      end else if (own_field.wide) begin
        compares_wide++;
        foreach (bounds[j]) word[32+128*j+:128] = bounds[j];
      end else begin
        compares_narrow++;
        foreach (bounds[j]) word[32+32*j+:32] = bounds[j][31:0];
      end

      for (int unsigned i = 0; i < (1 << log2); i++) begin
        child_region = region;
        if (i >= children) begin
          // Unreachable padding of the block
          continue;
        end
        if (kind == INSN_HASH) begin
          child_region.hashed[own_window] = 1'b1;
          child_region.hash_mask[own_window] = children - 1;
          child_region.hash_bucket[own_window] = i;
        end else begin
          if (i > 0) child_region.low[own_window] = bounds[i-1];
          if (i < bounds.size()) child_region.high[own_window] = bounds[i] - 1;
        end
        child_word = build(rule_set, child_region, child_col, child_field, child_window, bank);
        column_words[child_col-1][base|i] = child_word;
      end
      return word;
    endfunction

    function automatic void build_set(int unsigned rule_set, int unsigned bank);
      region_t region;
      window_e window;
      field_sel_t field;
      for (int unsigned w = 0; w < NUM_WINDOWS; w++) begin
        region.low[w] = '0;
        region.high[w] = window_max(window_e'(w));
        region.hashed[w] = 1'b0;
        region.hash_mask[w] = 0;
        region.hash_bucket[w] = 0;
      end
      set_instructions = 0;
      window = window_e'($urandom_range(0, NUM_WINDOWS - 1));
      field.wide = WINDOW_WIDE[window];
      field.offset = BYTE_SEL_W'(WINDOW_OFFSET[window]);
      roots[rule_set] = build(rule_set, region, 0, field, window, bank);
      roots[rule_set][INSN_ROOT_FIELD_LSB+:7] = field;
    endfunction
  endclass

endpackage
