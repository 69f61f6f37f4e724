// Reference code and table images for the LPM unit test
package ar_lpm_tb_pkg;
  import ar_pkg::*;

  typedef logic [NODE_W-1:0] node_word_t;
  typedef logic [127:0] address_t;

  // Tables behind the read port stand-ins
  localparam int unsigned TABLE_VRF_BIND = 0;
  localparam int unsigned TABLE_ROOT4 = 1;
  localparam int unsigned TABLE_ROOT6 = 2;
  localparam int unsigned TABLE_COL = 3;
  localparam int unsigned NUM_TABLES = TABLE_COL + NUM_COLS;

  node_word_t table_words[NUM_TABLES][int unsigned];
  bit table_bad[NUM_TABLES][int unsigned];
  longint unsigned table_reads[NUM_TABLES];

  function automatic void table_read(int unsigned table_index, int unsigned addr,
                                     output node_word_t word, output bit bad);
    word = table_words[table_index].exists(addr) ? table_words[table_index][addr] : '0;
    bad  = table_bad[table_index].exists(addr) ? table_bad[table_index][addr] : 1'b0;
    table_reads[table_index]++;
  endfunction

  function automatic node_word_t random_word();
    for (int unsigned i = 0; i < NODE_W / 32; i++) random_word[32*i+:32] = $urandom;
  endfunction

  // Header bytes and keys
  function automatic logic [7:0] header_byte(logic [HDR_W-1:0] hdr, int unsigned index);
    return index < HDR_BYTES ? hdr[HDR_W-1-8*index-:8] : 8'h00;
  endfunction

  function automatic address_t lpm_address(logic [HDR_W-1:0] hdr, int unsigned offset, bit v6);
    int unsigned bytes;
    bytes = v6 ? 16 : 4;
    lpm_address = '0;
    for (int unsigned k = 0; k < bytes; k++) begin
      lpm_address = {lpm_address[119:0], header_byte(hdr, offset + k)};
    end
  endfunction

  function automatic logic [KEY_W-1:0] select_key(logic [HDR_W-1:0] hdr,
                                                  logic [KEY_BYTES-1:0][BYTE_SEL_W-1:0] sel);
    for (int unsigned j = 0; j < KEY_BYTES; j++) begin
      select_key[KEY_W-1-8*j-:8] = header_byte(hdr, int'(sel[j]));
    end
  endfunction

  function automatic logic [HDR_W-1:0] byte_mask(logic [HDR_W-1:0] hdr, logic [HDR_BYTES-1:0] keep);
    for (int unsigned i = 0; i < HDR_BYTES; i++) begin
      byte_mask[HDR_W-1-8*i-:8] = keep[i] ? hdr[HDR_W-1-8*i-:8] : 8'h00;
    end
  endfunction

  // Bit-serial CRC, starting from message[length-1]
  function automatic logic [HASH_W-1:0] crc16(logic [HASH_W-1:0] poly, logic [HDR_W-1:0] message,
                                              int unsigned length);
    logic feedback;
    crc16 = '0;
    for (int i = int'(length) - 1; i >= 0; i--) begin
      feedback = crc16[HASH_W-1] ^ message[i];
      crc16 = {crc16[HASH_W-2:0], 1'b0};
      if (feedback) crc16 ^= poly;
    end
  endfunction

  // Prefixes and the brute-force longest match
  typedef struct {
    address_t    addr;
    int unsigned length;
    leaf_res_t   res;
  } prefix_t;

  typedef struct {
    address_t low;
    address_t high;
  } range_t;

  function automatic int unsigned family_width(bit v6);
    return v6 ? 128 : 32;
  endfunction

  function automatic address_t prefix_mask(bit v6, int unsigned length);
    logic [128:0] all_ones;
    all_ones = (129'(1) << family_width(v6)) - 1;
    return address_t'(all_ones & ~((129'(1) << (family_width(v6) - length)) - 1));
  endfunction

  function automatic leaf_res_t random_result();
    random_result.kind  = leaf_e'($urandom_range(1, 3));
    random_result.value = 16'($urandom);
    if ($urandom_range(0, 19) == 0) random_result.kind = LEAF_MISS;
  endfunction

  class route_table;
    bit v6;
    prefix_t prefixes[$];
    address_t starts[$];
    leaf_res_t results[$];
    range_t bad_ranges[$];

    function new(bit family_v6);
      v6 = family_v6;
    endfunction

    // A second route for the same prefix replaces the first
    function void add(address_t addr, int unsigned length, leaf_res_t res);
      prefix_t p;
      p.addr = addr & prefix_mask(v6, length);
      p.length = length;
      p.res = res;
      foreach (prefixes[n]) begin
        if (prefixes[n].addr == p.addr && prefixes[n].length == length) begin
          prefixes[n].res = res;
          return;
        end
      end
      prefixes.push_back(p);
    endfunction

    function leaf_res_t lookup(address_t addr);
      int best;
      best   = -1;
      lookup = '{kind: LEAF_MISS, value: '0};
      foreach (prefixes[n]) begin
        if ((addr & prefix_mask(
                v6, prefixes[n].length
            )) == prefixes[n].addr && int'(prefixes[n].length) > best) begin
          best   = int'(prefixes[n].length);
          lookup = prefixes[n].res;
        end
      end
    endfunction

    function bit on_bad_node(address_t addr);
      foreach (bad_ranges[n]) begin
        if (addr >= bad_ranges[n].low && addr <= bad_ranges[n].high) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Elementary intervals start at 0, at every prefix and just past every
    // prefix. Each takes the result of the longest prefix over its start, found
    // by painting the prefixes from short to long.
    function void make_intervals(bit merge);
      logic [128:0] edges[$];
      logic [128:0] edge_value;
      logic [128:0] top;
      int unsigned order[$];
      leaf_res_t paint;

      top = 129'(1) << family_width(v6);
      edges.push_back('0);
      foreach (prefixes[n]) begin
        edges.push_back(129'(prefixes[n].addr));
        edge_value = 129'(prefixes[n].addr) + (129'(1) << (family_width(v6) - prefixes[n].length));
        if (edge_value < top) edges.push_back(edge_value);
      end
      for (int i = 1; i < edges.size(); i++) begin
        for (int j = i; j > 0 && edges[j-1] > edges[j]; j--) begin
          edge_value = edges[j];
          edges[j]   = edges[j-1];
          edges[j-1] = edge_value;
        end
      end

      foreach (prefixes[n]) order.push_back(n);
      for (int i = 1; i < order.size(); i++) begin
        for (int j = i; j > 0 && prefixes[order[j-1]].length > prefixes[order[j]].length; j--) begin
          int unsigned swap;
          swap = order[j];
          order[j] = order[j-1];
          order[j-1] = swap;
        end
      end

      starts.delete();
      results.delete();
      foreach (edges[e]) begin
        if (e > 0 && edges[e] == edges[e-1]) continue;
        paint = '{kind: LEAF_MISS, value: '0};
        foreach (order[k]) begin
          prefix_t p;
          p = prefixes[order[k]];
          if ((address_t'(edges[e]) & prefix_mask(v6, p.length)) == p.addr) paint = p.res;
        end
        if (merge && results.size() > 0 && results[$] == paint) continue;
        starts.push_back(address_t'(edges[e]));
        results.push_back(paint);
      end
    endfunction

    // An address near an interval edge, or anywhere
    function address_t pick_address();
      address_t noise;
      logic [128:0] top;
      int unsigned n;
      top   = 129'(1) << family_width(v6);
      noise = {$urandom, $urandom, $urandom, $urandom};
      if (starts.size() == 0 || $urandom_range(0, 4) == 0)
        return noise & prefix_mask(v6, family_width(v6));
      n = $urandom_range(0, starts.size() - 1);
      case ($urandom_range(
          0, 3
      ))
        0: return starts[n];
        1: return starts[n] - 1 & address_t'(top - 1);
        2: return starts[n] + 1 & address_t'(top - 1);
        default:
        return starts[n] + (noise & address_t'((129'(1) << $urandom_range(
            1, family_width(v6)
        )) - 1)) & address_t'(top - 1);
      endcase
    endfunction
  endclass

  // Node images
  function automatic node_word_t node_header(node_word_t word, node_e kind, int unsigned count,
                                             int unsigned skip, int unsigned base);
    node_header = word;
    node_header[1:0] = kind;
    node_header[4:2] = 3'(count);
    node_header[7:5] = 3'(skip);
    node_header[23:8] = COL_ADDR_W'(base);
  endfunction

  function automatic node_word_t set_bound(node_word_t word, bit v6, int unsigned j,
                                           address_t bound);
    set_bound = word;
    if (v6) set_bound[NODE_BOUNDS_LSB+128*j+:128] = bound;
    else set_bound[NODE_BOUNDS_LSB+32*j+:32] = bound[31:0];
  endfunction

  function automatic node_word_t set_result(node_word_t word, bit v6, int unsigned i,
                                            leaf_res_t res);
    set_result = word;
    if (v6) set_result[V6_RES_LSB+LEAF_RES_W*i+:LEAF_RES_W] = res;
    else set_result[V4_RES_LSB+LEAF_RES_W*i+:LEAF_RES_W] = res;
  endfunction

  // Column words are handed out in aligned blocks, separately per column
  int unsigned column_free[NUM_COLS];

  function automatic int unsigned allocate_block(int unsigned column, int unsigned size);
    column_free[column] = (column_free[column] + size - 1) / size * size;
    allocate_block = column_free[column];
    column_free[column] += size;
  endfunction

  function automatic void write_column(int unsigned column, int unsigned addr, node_word_t word);
    table_words[TABLE_COL+column][addr] = word;
  endfunction

  // Random tree over a table's intervals, position being the column of the
  // node (0 for the root). Unused boundaries, results and header fields get
  // random bits, which the pipeline must ignore.
  class tree_builder;
    route_table  routes;
    int unsigned fanout;
    int unsigned leaves;
    int unsigned internals;
    int unsigned empties;
    int unsigned deepest;
    int unsigned bad_nodes;
    int unsigned bad_percent;

    function new(route_table table_in, int unsigned bad_chance);
      routes = table_in;
      fanout = table_in.v6 ? V6_BOUNDS + 1 : V4_BOUNDS + 1;
      bad_percent = bad_chance;
    endfunction

    function longint unsigned reach(int unsigned position);
      reach = 1;
      for (int unsigned level = position; level <= NUM_COLS; level++) reach *= fanout;
    endfunction

    function node_word_t build(int unsigned first, int unsigned count, int unsigned position);
      node_word_t word;
      bit make_leaf;
      word = random_word();
      if (position > deepest) deepest = position;

      make_leaf = count <= fanout && (position == NUM_COLS || $urandom_range(0, 2) == 0);
      if (make_leaf) begin
        leaves++;
        word = node_header(word, NODE_LEAF, count - 1, $urandom_range(0, 7), $urandom);
        for (int unsigned j = 0; j + 1 < count; j++) begin
          word = set_bound(word, routes.v6, j, routes.starts[first+j+1]);
        end
        for (int unsigned i = 0; i < count; i++) begin
          word = set_result(word, routes.v6, i, routes.results[first+i]);
        end
        return word;
      end

      begin
        int unsigned skip_limit;
        int unsigned skip;
        int unsigned child;
        int unsigned ways;
        int unsigned base;
        int unsigned group_first;
        int unsigned group_size;
        int unsigned left;

        skip_limit = 0;
        while (position + 1 + skip_limit < NUM_COLS && reach(
            position + 2 + skip_limit
        ) * fanout >= count) begin
          skip_limit++;
        end
        skip  = $urandom_range(0, 1) == 0 ? 0 : $urandom_range(0, skip_limit);
        child = position + 1 + skip;
        ways  = count < fanout ? count : fanout;
        if (ways > 2) ways = $urandom_range(2, ways);
        while (longint'(ways) * reach(child) < count) ways++;

        internals++;
        base = allocate_block(child - 1, fanout);
        word = node_header(word, NODE_INTERNAL, ways - 1, skip, base);

        group_first = first;
        left = count;
        for (int unsigned g = 0; g < ways; g++) begin
          longint unsigned later;
          longint unsigned lower;
          longint unsigned upper;
          later = ways - g - 1;
          upper = left - later;
          if (upper > reach(child)) upper = reach(child);
          lower = left > later * reach(child) ? left - later * reach(child) : 1;
          group_size = left / (ways - g);
          if (group_size > 1 && $urandom_range(0, 1) == 0) group_size--;
          if (group_size < lower) group_size = int'(lower);
          if (group_size > upper) group_size = int'(upper);
          if (g > 0) word = set_bound(word, routes.v6, g - 1, routes.starts[group_first]);
          place(base + g, group_first, group_size, child);
          group_first += group_size;
          left -= group_size;
        end
      end
      return word;
    endfunction

    // A child block entry. An all-miss group may stay an empty word.
    function void place(int unsigned addr, int unsigned first, int unsigned count,
                        int unsigned position);
      bit all_miss;
      range_t span;
      all_miss = 1'b1;
      for (int unsigned i = 0; i < count; i++) begin
        if (routes.results[first+i].kind != LEAF_MISS) all_miss = 1'b0;
      end
      if (all_miss && $urandom_range(0, 1) == 0) begin
        empties++;
        return;
      end
      write_column(position - 1, addr, build(first, count, position));
      if ($urandom_range(0, 99) < bad_percent) begin
        bad_nodes++;
        table_bad[TABLE_COL+position-1][addr] = 1'b1;
        span.low = routes.starts[first];
        span.high = first + count < routes.starts.size() ? routes.starts[first+count] - 1 :
            address_t'((129'(1) << family_width(routes.v6)) - 1);
        routes.bad_ranges.push_back(span);
      end
    endfunction
  endclass

endpackage
