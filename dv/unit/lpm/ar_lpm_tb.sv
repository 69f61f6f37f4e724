// Unit test of the key builder and the LPM pipelines, destination and reverse path
module ar_lpm_tb;
  import ar_pkg::*;
  import ar_lpm_tb_pkg::*;

  localparam int unsigned RUN_CYCLES = 6000;
  localparam int unsigned RESET_AT = RUN_CYCLES / 2;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned DRAIN_CYCLES = ST_SRC_RES + 4;
  localparam int unsigned WATCHDOG_CYCLES = RUN_CYCLES + DRAIN_CYCLES + 200;
  localparam int unsigned MIN_KEY_CHECKS = 3000;
  localparam int unsigned MIN_CASES = 20;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned NUM_ROUTED_VRFS = 10;
  localparam logic [VRF_W-1:0] ROUTED_VRFS[NUM_ROUTED_VRFS] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 4095};

  typedef struct {
    lane_slot_t  slot;
    bind_t       port_bind;
    bind_t       vrf_bind;
    bit          vrf_bad;
    int unsigned profile_index;
    profile_t    profile;
  } record_t;

  logic clk;
  logic rst_n;

  ar_slot_if slot ();
  ar_cfg_if cfg ();
  ar_kb_if kb ();
  ar_src_if src ();
  ar_src_if rpf_src ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(BIND_W)
  ) vrf_bind_rd ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) root4_rd ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) root6_rd ();
  ar_rd_if #(
      .ADDR_BITS(COL_ADDR_W),
      .DATA_BITS(NODE_W)
  ) lpm_col_rd[NUM_COLS] ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) rpf_root4_rd ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) rpf_root6_rd ();
  ar_rd_if #(
      .ADDR_BITS(COL_ADDR_W),
      .DATA_BITS(NODE_W)
  ) rpf_col_rd[NUM_COLS] ();

  route_table routes4[int unsigned];
  route_table routes6[int unsigned];
  record_t history[HISTORY];
  longint unsigned now;
  int unsigned reset_left;
  int unsigned errors;
  bit fail_printed;
  bit pending_vrf_change;
  int unsigned pending_vrf;
  logic [BIND_W-1:0] pending_vrf_bind;

  int unsigned key_checks;
  int unsigned hash_checks;
  int unsigned lpm_checks;
  int unsigned v4_hits;
  int unsigned v6_hits;
  int unsigned misses;
  int unsigned disabled;
  int unsigned dbe_keys;
  int unsigned rpf_checks;
  int unsigned rpf_v4_hits;
  int unsigned rpf_v6_hits;
  int unsigned rpf_misses;
  int unsigned rpf_disabled;
  int unsigned rpf_dbe_keys;
  int unsigned rpf_apart;
  int unsigned rpf_unbound;
  longint unsigned rpf_col_reads[NUM_COLS];
  int unsigned profile_straddles;
  int unsigned port_straddles;
  int unsigned vrf_changes;

  // Clock and units under test
  initial clk = 1'b0;
  always #5 clk = ~clk;

  ar_lpm_tb_dut u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .slot        (slot),
      .cfg         (cfg),
      .vrf_bind_rd (vrf_bind_rd),
      .root4_rd    (root4_rd),
      .root6_rd    (root6_rd),
      .lpm_col_rd  (lpm_col_rd),
      .rpf_root4_rd(rpf_root4_rd),
      .rpf_root6_rd(rpf_root6_rd),
      .rpf_col_rd  (rpf_col_rd),
      .kb          (kb),
      .src         (src),
      .rpf_src     (rpf_src)
  );

  assign src.em      = '0;
  assign src.acl     = '0;
  assign rpf_src.em  = '0;
  assign rpf_src.acl = '0;

  // Table stand-ins
  ar_lpm_tb_rd #(
      .TABLE_INDEX(TABLE_VRF_BIND),
      .DATA_BITS  (BIND_W)
  ) u_vrf_bind_mem (
      .clk(clk),
      .rd (vrf_bind_rd)
  );

  ar_lpm_tb_rd #(
      .TABLE_INDEX(TABLE_ROOT4),
      .DATA_BITS  (NODE_W)
  ) u_root4_mem (
      .clk(clk),
      .rd (root4_rd)
  );

  ar_lpm_tb_rd #(
      .TABLE_INDEX(TABLE_ROOT6),
      .DATA_BITS  (NODE_W)
  ) u_root6_mem (
      .clk(clk),
      .rd (root6_rd)
  );

  for (genvar c = 0; c < NUM_COLS; c++) begin : g_col_mem
    ar_lpm_tb_rd #(
        .TABLE_INDEX(TABLE_COL + c),
        .DATA_BITS  (NODE_W)
    ) u_col_mem (
        .clk(clk),
        .rd (lpm_col_rd[c])
    );
  end

  // The reverse-path walk reads the same tables through ports of its own
  ar_lpm_tb_rd #(
      .TABLE_INDEX(TABLE_ROOT4),
      .DATA_BITS  (NODE_W)
  ) u_rpf_root4_mem (
      .clk(clk),
      .rd (rpf_root4_rd)
  );

  ar_lpm_tb_rd #(
      .TABLE_INDEX(TABLE_ROOT6),
      .DATA_BITS  (NODE_W)
  ) u_rpf_root6_mem (
      .clk(clk),
      .rd (rpf_root6_rd)
  );

  for (genvar c = 0; c < NUM_COLS; c++) begin : g_rpf_col_mem
    ar_lpm_tb_rd #(
        .TABLE_INDEX(TABLE_COL + c),
        .DATA_BITS  (NODE_W)
    ) u_col_mem (
        .clk(clk),
        .rd (rpf_col_rd[c])
    );

    always @(posedge clk) if (rpf_col_rd[c].en === 1'b1) rpf_col_reads[c]++;
  end

  task automatic fail(string message);
    errors++;
    if (!fail_printed) $display("TEST FAILED");
    fail_printed = 1'b1;
    $error("%s", message);
  endtask

  // Route tables
  function automatic void add_random_routes(route_table routes, int unsigned count);
    address_t anchors[4];
    address_t addr;
    int unsigned width;
    int unsigned length;
    width = family_width(routes.v6);
    foreach (anchors[a]) anchors[a] = {$urandom, $urandom, $urandom, $urandom};
    if ($urandom_range(0, 2) != 0) routes.add('0, 0, random_result());
    for (int unsigned n = 0; n < count; n++) begin
      addr = $urandom_range(0, 3) == 0 ? {$urandom, $urandom, $urandom, $urandom} :
          anchors[$urandom_range(0, 3)];
      case ($urandom_range(
          0, 3
      ))
        0: length = width;
        1: length = $urandom_range(1, width);
        default: length = $urandom_range(width / 4, width * 3 / 4);
      endcase
      routes.add(addr, length, random_result());
    end
  endfunction

  function automatic leaf_res_t result_of(leaf_e kind, int unsigned value);
    return '{kind: kind, value: 16'(value)};
  endfunction

  function automatic void add_fixed_routes(route_table v4, route_table v6);
    v4.add(32'h0000_0000, 0, result_of(LEAF_PATH, 1));
    v4.add(32'h0a00_0000, 8, result_of(LEAF_PATH, 2));
    v4.add(32'h0a01_0000, 16, result_of(LEAF_DROP, 3));
    v4.add(32'h0a01_0200, 24, result_of(LEAF_PATH, 4));
    v4.add(32'h0a01_0203, 32, result_of(LEAF_RECEIVE, 5));
    v4.add(32'hffff_ffff, 32, result_of(LEAF_PATH, 6));
    v4.add(32'h0000_0000, 32, result_of(LEAF_PATH, 7));
    v4.add(32'hc0a8_0000, 16, result_of(LEAF_PATH, 8));
    v4.add(32'hc0a8_8000, 17, result_of(LEAF_DROP, 9));
    v6.add('0, 0, result_of(LEAF_PATH, 11));
    v6.add(128'h2001_0db8_0000_0000_0000_0000_0000_0000, 32, result_of(LEAF_PATH, 12));
    v6.add(128'h2001_0db8_0000_0000_0000_0000_0000_0001, 128, result_of(LEAF_RECEIVE, 13));
    v6.add({128{1'b1}}, 128, result_of(LEAF_PATH, 14));
    v6.add('0, 128, result_of(LEAF_DROP, 15));
    v6.add(128'hfe80_0000_0000_0000_0000_0000_0000_0000, 10, result_of(LEAF_PATH, 16));
  endfunction

  function automatic void build_tree(int unsigned vrf, route_table routes,
                                     int unsigned bad_percent);
    tree_builder builder;
    node_word_t  root;
    routes.make_intervals($urandom_range(0, 1));
    builder = new(routes, bad_percent);
    root = builder.build(0, routes.starts.size(), 0);
    table_words[routes.v6?TABLE_ROOT6 : TABLE_ROOT4][vrf] = root;
    $display(
        "vrf %0d %s: %0d prefixes, %0d intervals, %0d internal, %0d leaves, %0d empty, deepest column %0d, %0d bad",
        vrf, routes.v6 ? "IPv6" : "IPv4", routes.prefixes.size(), routes.starts.size(),
        builder.internals, builder.leaves, builder.empties, builder.deepest, builder.bad_nodes);
  endfunction

  // In VRF 7 the IPv4 root skips to column 8, where the upper half of the
  // space ends on an internal node and so runs out of columns
  function automatic void build_short_v4(int unsigned vrf);
    route_table  routes;
    node_word_t  word;
    int unsigned base;
    routes = new(1'b0);
    routes.add(32'h0000_0000, 2, result_of(LEAF_PATH, 71));
    routes.add(32'h4000_0000, 2, result_of(LEAF_DROP, 72));
    routes4[vrf] = routes;
    base = allocate_block(NUM_COLS - 1, V4_BOUNDS + 1);
    word = node_header(random_word(), NODE_INTERNAL, 1, NUM_COLS - 1, base);
    word = set_bound(word, 1'b0, 0, 32'h8000_0000);
    table_words[TABLE_ROOT4][vrf] = word;
    word = node_header(random_word(), NODE_LEAF, 1, 0, 0);
    word = set_bound(word, 1'b0, 0, 32'h4000_0000);
    word = set_result(word, 1'b0, 0, result_of(LEAF_PATH, 71));
    word = set_result(word, 1'b0, 1, result_of(LEAF_DROP, 72));
    write_column(NUM_COLS - 1, base, word);
    word = node_header(random_word(), NODE_INTERNAL, 0, 0, 0);
    write_column(NUM_COLS - 1, base + 1, word);
  endfunction

  // In VRF 8 the IPv6 root skips to column 5. Its first child goes on to a
  // leaf in column 8, its second points past column 8 and its third is a leaf.
  function automatic void build_short_v6(int unsigned vrf);
    route_table routes;
    node_word_t word;
    int unsigned base5;
    int unsigned base8;
    address_t quarter;
    quarter = 128'h4000_0000_0000_0000_0000_0000_0000_0000;
    routes  = new(1'b1);
    routes.add('0, 3, result_of(LEAF_PATH, 81));
    routes.add(128'h2000_0000_0000_0000_0000_0000_0000_0000, 3, result_of(LEAF_RECEIVE, 82));
    routes.add(quarter * 2, 1, result_of(LEAF_DROP, 83));
    routes6[vrf] = routes;
    base5 = allocate_block(4, V6_BOUNDS + 1);
    base8 = allocate_block(NUM_COLS - 1, V6_BOUNDS + 1);
    word = node_header(random_word(), NODE_INTERNAL, 2, 4, base5);
    word = set_bound(word, 1'b1, 0, quarter);
    word = set_bound(word, 1'b1, 1, quarter * 2);
    table_words[TABLE_ROOT6][vrf] = word;
    word = node_header(random_word(), NODE_INTERNAL, 0, 2, base8);
    write_column(4, base5, word);
    word = node_header(random_word(), NODE_INTERNAL, 0, 3, base8);
    write_column(4, base5 + 1, word);
    word = node_header(random_word(), NODE_LEAF, 0, 0, 0);
    word = set_result(word, 1'b1, 0, result_of(LEAF_DROP, 83));
    write_column(4, base5 + 2, word);
    word = node_header(random_word(), NODE_LEAF, 1, 0, 0);
    word = set_bound(word, 1'b1, 0, 128'h2000_0000_0000_0000_0000_0000_0000_0000);
    word = set_result(word, 1'b1, 0, result_of(LEAF_PATH, 81));
    word = set_result(word, 1'b1, 1, result_of(LEAF_RECEIVE, 82));
    write_column(NUM_COLS - 1, base8, word);
  endfunction

  function automatic void build_tables();
    foreach (column_free[c]) column_free[c] = $urandom_range(1, 64);
    foreach (ROUTED_VRFS[n]) begin
      int unsigned vrf;
      vrf = ROUTED_VRFS[n];
      if (vrf == 7) begin
        build_short_v4(vrf);
      end else if (vrf == 8) begin
        build_short_v6(vrf);
      end else begin
        routes4[vrf] = new(1'b0);
        routes6[vrf] = new(1'b1);
        if (vrf == 1) add_fixed_routes(routes4[vrf], routes6[vrf]);
        else begin
          add_random_routes(routes4[vrf], $urandom_range(4, 60));
          add_random_routes(routes6[vrf], $urandom_range(2, 30));
        end
        build_tree(vrf, routes4[vrf], vrf == 2 || vrf == 4 ? 3 : 0);
        build_tree(vrf, routes6[vrf], vrf == 2 || vrf == 5 ? 3 : 0);
      end
    end
    table_bad[TABLE_ROOT6][9] = 1'b1;
    table_bad[TABLE_VRF_BIND][6] = 1'b1;
  endfunction

  // Configuration
  function automatic profile_t random_profile();
    profile_t profile;
    logic [$bits(profile_t)-1:0] bits;
    for (int unsigned i = 0; i < $bits(profile_t); i += 32) bits[i+:32] = $urandom;
    profile = profile_t'(bits);
    profile.w0.lpm_en = $urandom_range(0, 9) != 0;
    case ($urandom_range(
        0, 3
    ))
      0, 1:
      profile.w0.lpm_offset = profile.w0.lpm_v6 ? $urandom_range(0, 24) : $urandom_range(0, 36);
      2:
      profile.w0.lpm_offset = profile.w0.lpm_v6 ? $urandom_range(25, 39) : $urandom_range(37, 39);
      default: profile.w0.lpm_offset = $urandom_range(0, 63);
    endcase
    case ($urandom_range(
        0, 3
    ))
      0, 1:
      profile.w0.rpf_offset = profile.w0.lpm_v6 ? $urandom_range(0, 24) : $urandom_range(0, 36);
      2:
      profile.w0.rpf_offset = profile.w0.lpm_v6 ? $urandom_range(25, 39) : $urandom_range(37, 39);
      default: profile.w0.rpf_offset = $urandom_range(0, 63);
    endcase
    return profile;
  endfunction

  // Modes 1 (loose) and 2 (strict) turn the check on, 3 reads as off. A key whose
  // binding read failed has the check off whatever its profile.
  function automatic bit rpf_on(profile_t profile);
    return profile.w0.rpf_mode == 2'd1 || profile.w0.rpf_mode == 2'd2;
  endfunction

  function automatic bind_t random_bind();
    bind_t bind_value;
    bind_value.valid   = $urandom_range(0, 2) == 0;
    bind_value.profile = $urandom;
    return bind_value;
  endfunction

  function automatic int unsigned pick_vrf();
    if ($urandom_range(0, 6) == 0) return $urandom_range(0, NUM_VRFS - 1);
    return ROUTED_VRFS[$urandom_range(0, NUM_ROUTED_VRFS-1)];
  endfunction

  function automatic int unsigned choose_profile(bind_t vrf_bind, bind_t port_bind,
                                                 logic [PROF_W-1:0] key_profile);
    if (vrf_bind.valid) return vrf_bind.profile;
    if (port_bind.valid) return port_bind.profile;
    return key_profile;
  endfunction

  // A new slot, with an address at the offset of the profile it should get
  function automatic lane_slot_t random_slot();
    lane_slot_t next;
    int unsigned profile_index;
    profile_t profile;
    address_t addr;
    route_table routes;
    int unsigned bytes;
    int unsigned roll;

    roll = $urandom_range(0, 9);
    next.kind = roll < 7 ? SLOT_KEY : (roll < 9 ? SLOT_IDLE : SLOT_WAVE);
    for (int unsigned i = 0; i < HDR_W; i += 32) next.hdr[i+:32] = $urandom;
    next.port = $urandom;
    next.vrf = VRF_W'(pick_vrf());
    next.profile = $urandom;

    profile_index = choose_profile(
        bind_t'(table_words[TABLE_VRF_BIND].exists(
            next.vrf
        ) ? table_words[TABLE_VRF_BIND][next.vrf][BIND_W-1:0] : '0),
        cfg.port_bind[next.port],
        next.profile
    );
    profile = cfg.profile[profile_index];
    if (profile.w0.lpm_v6) routes = routes6.exists(next.vrf) ? routes6[next.vrf] : null;
    else routes = routes4.exists(next.vrf) ? routes4[next.vrf] : null;
    if (routes != null) begin
      addr  = routes.pick_address();
      bytes = profile.w0.lpm_v6 ? 16 : 4;
      for (int unsigned k = 0; k < bytes; k++) begin
        if (profile.w0.lpm_offset + k < HDR_BYTES) begin
          next.hdr[HDR_W-1-8*(profile.w0.lpm_offset+k)-:8] = addr[8*(bytes-1-k)+:8];
        end
      end
      // The source address goes in after, and may overwrite part of the destination
      addr = routes.pick_address();
      for (int unsigned k = 0; k < bytes; k++) begin
        if (profile.w0.rpf_offset + k < HDR_BYTES) begin
          next.hdr[HDR_W-1-8*(profile.w0.rpf_offset+k)-:8] = addr[8*(bytes-1-k)+:8];
        end
      end
    end
    return next;
  endfunction

  function automatic lane_slot_t idle_slot();
    lane_slot_t next;
    next = '0;
    next.kind = SLOT_IDLE;
    return next;
  endfunction

  // Checks
  function automatic record_t record_at(int unsigned age);
    record_t none;
    if (now < age) begin
      none.slot = idle_slot();
      return none;
    end
    return history[(now-age)%HISTORY];
  endfunction

  task automatic check_keys();
    record_t  entry;
    kb_keys_t expected;
    entry = record_at(ST_KB_KEYS);
    expected = '0;
    expected.valid = entry.slot.kind == SLOT_KEY;
    if (kb.keys.valid !== expected.valid) begin
      fail($sformatf("cycle %0d: keys valid %b, expected %b", now, kb.keys.valid, expected.valid));
      return;
    end
    if (!expected.valid) return;
    expected.lpm_en = entry.profile.w0.lpm_en;
    expected.lpm_v6 = entry.profile.w0.lpm_v6;
    expected.lpm_key =
        lpm_address(entry.slot.hdr, entry.profile.w0.lpm_offset, entry.profile.w0.lpm_v6);
    expected.acl_en = entry.profile.w0.acl_en;
    expected.acl_set = entry.profile.w0.acl_set;
    expected.acl_key = select_key(entry.slot.hdr, entry.profile.w0.acl_sel) &
        entry.profile.w2.acl_mask;
    expected.rpf_en = rpf_on(entry.profile) && !entry.vrf_bad;
    expected.rpf_mode = expected.rpf_en ? entry.profile.w0.rpf_mode : RPF_OFF;
    expected.rpf_allow_default = entry.profile.w0.rpf_allow_default;
    expected.rpf_action = entry.profile.w0.rpf_action == 2'd3 ? RPF_DROP :
        entry.profile.w0.rpf_action;
    expected.rpf_queue = entry.profile.w0.rpf_queue;
    expected.rpf_port = entry.slot.port;
    expected.rpf_key =
        lpm_address(entry.slot.hdr, entry.profile.w0.rpf_offset, entry.profile.w0.lpm_v6);
    expected.dbe = entry.vrf_bad;
    key_checks++;
    if (kb.keys !== expected) begin
      fail($sformatf(
           "cycle %0d: keys of vrf %0d profile %0d\n got      %h\n expected %h",
           now,
           entry.slot.vrf,
           entry.profile_index,
           kb.keys,
           expected
           ));
    end
  endtask

  task automatic check_hash();
    record_t  entry;
    kb_hash_t expected;
    entry = record_at(ST_KB_HASH);
    expected = '0;
    expected.valid = entry.slot.kind == SLOT_KEY;
    if (kb.hash.valid !== expected.valid) begin
      fail($sformatf("cycle %0d: hash valid %b, expected %b", now, kb.hash.valid, expected.valid));
      return;
    end
    if (!expected.valid) return;
    expected.em_en = entry.profile.w0.em_en;
    expected.em_double = entry.profile.w0.em_double;
    expected.em_class = entry.profile.w0.em_class;
    expected.em_key = select_key(entry.slot.hdr, entry.profile.w0.em_sel) &
        entry.profile.w1.em_mask;
    // A single-width key keeps only its top 160 bits
    if (!entry.profile.w0.em_double) expected.em_key[EM_SINGLE_LSB-1:0] = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      expected.em_hash[t] = crc16(POLY_EM[t], HDR_W'(expected.em_key), KEY_W);
    end
    expected.ecmp_hash =
        crc16(POLY_ECMP, byte_mask(entry.slot.hdr, entry.profile.w1.ecmp_bytes), HDR_W);
    expected.cpu_hash =
        crc16(POLY_CPU, byte_mask(entry.slot.hdr, entry.profile.w1.cpu_bytes), HDR_W);
    expected.precedence = entry.profile.w0.precedence;
    expected.dbe = entry.vrf_bad;
    hash_checks++;
    if (kb.hash !== expected) begin
      fail($sformatf(
           "cycle %0d: hash of vrf %0d profile %0d\n got      %h\n expected %h",
           now,
           entry.slot.vrf,
           entry.profile_index,
           kb.hash,
           expected
           ));
    end
  endtask

  // Path of a walk through the stored words, printed when a result differs
  function automatic void trace_walk(int unsigned vrf, bit v6, address_t addr);
    node_word_t word;
    int unsigned position;
    int unsigned index;
    int unsigned count;
    bit bad;
    position = 0;
    word = table_words[v6?TABLE_ROOT6 : TABLE_ROOT4].exists(vrf) ?
        table_words[v6?TABLE_ROOT6 : TABLE_ROOT4][vrf] : '0;
    forever begin
      count = word[4:2];
      index = 0;
      for (int unsigned j = 0; j < (v6 ? V6_BOUNDS : V4_BOUNDS); j++) begin
        if (j < count && (v6 ? word[NODE_BOUNDS_LSB+128*j+:128] <= addr :
                          word[NODE_BOUNDS_LSB+32*j+:32] <= addr[31:0]))
          index++;
      end
      $display("  column %0d: kind %0d count %0d skip %0d base %0d index %0d", position, word[1:0],
               count, word[7:5], word[23:8], index);
      if (word[1:0] == NODE_LEAF) begin
        $display(
            "  leaf result %h",
            v6 ? word[V6_RES_LSB+LEAF_RES_W*index+:LEAF_RES_W] : word[V4_RES_LSB+LEAF_RES_W*index+:LEAF_RES_W]);
      end
      if (word[1:0] != NODE_INTERNAL || position + 1 + word[7:5] > NUM_COLS) break;
      position = position + 1 + word[7:5];
      table_read(TABLE_COL + position - 1, word[23:8] | index, word, bad);
    end
  endfunction

  task automatic check_lpm();
    record_t entry;
    lpm_res_t expected;
    route_table routes;
    address_t addr;
    bit v6;
    entry = record_at(ST_SRC_RES);
    expected = '0;
    expected.valid = entry.slot.kind == SLOT_KEY;
    if (src.lpm.valid !== expected.valid) begin
      fail($sformatf("cycle %0d: lpm valid %b, expected %b", now, src.lpm.valid, expected.valid));
      return;
    end
    if (!expected.valid) return;

    v6   = entry.profile.w0.lpm_v6;
    addr = lpm_address(entry.slot.hdr, entry.profile.w0.lpm_offset, v6);
    if (v6) routes = routes6.exists(entry.slot.vrf) ? routes6[entry.slot.vrf] : null;
    else routes = routes4.exists(entry.slot.vrf) ? routes4[entry.slot.vrf] : null;

    expected.res = '{kind: LEAF_MISS, value: '0};
    expected.dbe = table_bad[TABLE_ROOT4].exists(entry.slot.vrf) ||
        table_bad[TABLE_ROOT6].exists(entry.slot.vrf);
    if (entry.profile.w0.lpm_en && routes != null) begin
      expected.res = routes.lookup(addr);
      expected.dbe = expected.dbe || routes.on_bad_node(addr);
    end

    lpm_checks++;
    if (!entry.profile.w0.lpm_en) disabled++;
    else if (expected.dbe) dbe_keys++;
    else if (expected.res.kind == LEAF_MISS) misses++;
    else if (v6) v6_hits++;
    else v4_hits++;

    if (src.lpm.dbe !== expected.dbe || (!expected.dbe && src.lpm.res.kind !== expected.res.kind) ||
        (!expected.dbe && expected.res.kind != LEAF_MISS && src.lpm.res.value !== expected.res.value)) begin
      trace_walk(entry.slot.vrf, v6, addr);

      fail($sformatf(
           "cycle %0d: lpm of vrf %0d %s address %h lpm_en %b: got %h, expected %h",
           now,
           entry.slot.vrf,
           v6 ? "IPv6" : "IPv4",
           addr,
           entry.profile.w0.lpm_en,
           src.lpm,
           expected
           ));
    end
  endtask

  // Source address walk, handed over at the map read stage
  task automatic check_rpf();
    record_t entry;
    lpm_res_t expected;
    route_table routes;
    address_t addr;
    bit v6;
    bit enabled;
    entry = record_at(ST_RPF_MAP);
    expected = '0;
    expected.valid = entry.slot.kind == SLOT_KEY;
    if (rpf_src.lpm.valid !== expected.valid) begin
      fail($sformatf("cycle %0d: rpf valid %b, expected %b", now, rpf_src.lpm.valid, expected.valid
           ));
      return;
    end
    if (!expected.valid) return;

    v6 = entry.profile.w0.lpm_v6;
    enabled = rpf_on(entry.profile) && !entry.vrf_bad;
    addr = lpm_address(entry.slot.hdr, entry.profile.w0.rpf_offset, v6);
    if (v6) routes = routes6.exists(entry.slot.vrf) ? routes6[entry.slot.vrf] : null;
    else routes = routes4.exists(entry.slot.vrf) ? routes4[entry.slot.vrf] : null;

    expected.res = '{kind: LEAF_MISS, value: '0};
    expected.dbe = table_bad[TABLE_ROOT4].exists(entry.slot.vrf) ||
        table_bad[TABLE_ROOT6].exists(entry.slot.vrf);
    if (enabled && routes != null) begin
      expected.res = routes.lookup(addr);
      expected.dbe = expected.dbe || routes.on_bad_node(addr);
    end

    rpf_checks++;
    if (rpf_on(entry.profile) && entry.vrf_bad) rpf_unbound++;
    if (!enabled) rpf_disabled++;
    else if (expected.dbe) rpf_dbe_keys++;
    else if (expected.res.kind == LEAF_MISS) rpf_misses++;
    else if (v6) rpf_v6_hits++;
    else rpf_v4_hits++;
    if (enabled && entry.profile.w0.lpm_en && routes != null && !expected.dbe &&
        expected.res != routes.lookup(
            lpm_address(entry.slot.hdr, entry.profile.w0.lpm_offset, v6)
        ))
      rpf_apart++;

    if (rpf_src.lpm.dbe !== expected.dbe ||
        (!expected.dbe && rpf_src.lpm.res.kind !== expected.res.kind) ||
        (!expected.dbe && expected.res.kind != LEAF_MISS &&
         rpf_src.lpm.res.value !== expected.res.value)) begin
      trace_walk(entry.slot.vrf, v6, addr);
      fail($sformatf(
           "cycle %0d: rpf of vrf %0d %s address %h mode %0d: got %h, expected %h",
           now,
           entry.slot.vrf,
           v6 ? "IPv6" : "IPv4",
           addr,
           entry.profile.w0.rpf_mode,
           rpf_src.lpm,
           expected
           ));
    end
  endtask

  // Bindings and profile as seen at their sampling stages
  task automatic sample_bindings();
    record_t entry;
    entry = history[now%HISTORY];
    entry.port_bind = cfg.port_bind[entry.slot.port];
    entry.vrf_bind = bind_t'(table_words[TABLE_VRF_BIND].exists(entry.slot.vrf) ?
                             table_words[TABLE_VRF_BIND][entry.slot.vrf][BIND_W-1:0] : '0);
    entry.vrf_bad = entry.slot.kind == SLOT_KEY && table_bad[TABLE_VRF_BIND].exists(entry.slot.vrf);
    entry.profile_index = choose_profile(entry.vrf_bind, entry.port_bind, entry.slot.profile);
    history[now%HISTORY] = entry;
    if (now >= ST_PROFILE) begin
      history[(now-ST_PROFILE)%HISTORY].profile =
          cfg.profile[history[(now-ST_PROFILE)%HISTORY].profile_index];
    end
  endtask

  // Configuration writes that land between two keys' sampling cycles
  task automatic change_config(lane_slot_t next);
    record_t entry;
    if ($urandom_range(0, 39) == 0 && now >= 1) begin
      entry = history[(now-1)%HISTORY];
      cfg.profile[entry.profile_index] <= random_profile();
      if (entry.slot.kind == SLOT_KEY) profile_straddles++;
    end
    if ($urandom_range(0, 29) == 0) begin
      cfg.port_bind[next.port] <= random_bind();
      if (next.kind == SLOT_KEY) port_straddles++;
    end
    if ($urandom_range(0, 29) == 0) begin
      pending_vrf_change = 1'b1;
      pending_vrf = next.vrf;
      pending_vrf_bind = random_bind();
      vrf_changes++;
    end
  endtask

  always @(negedge clk) begin
    if (pending_vrf_change) begin
      table_words[TABLE_VRF_BIND][pending_vrf] = NODE_W'(pending_vrf_bind);
      pending_vrf_change = 1'b0;
    end
  end

  // One cycle of the test, run at the clock edge that ends cycle now
  task automatic step();
    lane_slot_t next;
    if (reset_left == 0) begin
      sample_bindings();
      check_keys();
      check_hash();
      check_lpm();
      check_rpf();
    end

    if (now == RESET_AT) begin
      reset_left = RESET_CYCLES;
      rst_n <= 1'b0;
    end

    if (reset_left > 0) begin
      next = idle_slot();
      reset_left--;
      if (reset_left == 0) rst_n <= 1'b1;
      foreach (history[n]) history[n].slot = idle_slot();
    end else if (now < RUN_CYCLES) begin
      next = random_slot();
      change_config(next);
    end else begin
      next = idle_slot();
    end

    slot.slot <= next;
    now++;
    history[now%HISTORY].slot = next;
  endtask

  // Watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    fail($sformatf("watchdog: no end after %0d cycles", WATCHDOG_CYCLES));
    $finish;
  end

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      process::self().srandom(seed);
      $display("seed %0d", seed);
    end else begin
      $display("seed taken from the simulator");
    end

    if (crc16(16'h8005, HDR_W'(8'h01), 8) !== 16'h8005) fail("reference CRC is wrong");

    build_tables();
    foreach (cfg.port_bind[p]) cfg.port_bind[p] = random_bind();
    foreach (cfg.profile[p]) cfg.profile[p] = random_profile();
    cfg.carve = '0;
    cfg.result_cfg = '0;
    cfg.both_down = BOTH_DROP;
    for (int unsigned vrf = 0; vrf < 64; vrf++)
    table_words[TABLE_VRF_BIND][vrf] = NODE_W'(random_bind());
    foreach (ROUTED_VRFS[n]) table_words[TABLE_VRF_BIND][ROUTED_VRFS[n]] = NODE_W'(random_bind());
    foreach (history[n]) history[n].slot = idle_slot();

    rst_n = 1'b0;
    slot.slot = idle_slot();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    now = 0;
    while (now < RUN_CYCLES + DRAIN_CYCLES) begin
      @(posedge clk);
      step();
    end

    $display("checks: %0d keys, %0d hashes, %0d LPM results", key_checks, hash_checks, lpm_checks);
    $display("LPM: %0d IPv4 hits, %0d IPv6 hits, %0d misses, %0d disabled, %0d with dbe", v4_hits,
             v6_hits, misses, disabled, dbe_keys);
    $display("RPF: %0d checks, %0d IPv4 hits, %0d IPv6 hits, %0d misses, %0d off, %0d with dbe",
             rpf_checks, rpf_v4_hits, rpf_v6_hits, rpf_misses, rpf_disabled, rpf_dbe_keys);
    $display("RPF results that differ from the destination's: %0d, off for a bad binding: %0d",
             rpf_apart, rpf_unbound);
    $display("writes between sampling cycles: %0d profile, %0d port binding, %0d VRF binding",
             profile_straddles, port_straddles, vrf_changes);
    for (int unsigned c = 0; c < NUM_COLS; c++) begin
      $display("column %0d: %0d reads", c + 1, table_reads[TABLE_COL+c]);
      if (table_reads[TABLE_COL+c] == 0) fail($sformatf("column %0d was never read", c + 1));
      if (rpf_col_reads[c] == 0) fail($sformatf("RPF column %0d was never read", c + 1));
    end
    if (key_checks < MIN_KEY_CHECKS || hash_checks < MIN_KEY_CHECKS || lpm_checks < MIN_KEY_CHECKS)
      fail($sformatf("fewer than %0d checks ran", MIN_KEY_CHECKS));
    if (v4_hits < MIN_CASES || v6_hits < MIN_CASES || misses < MIN_CASES ||
        disabled < MIN_CASES || dbe_keys < MIN_CASES || profile_straddles < MIN_CASES / 4)
      fail($sformatf("a case ran fewer than %0d times", MIN_CASES));
    if (rpf_checks < MIN_KEY_CHECKS || rpf_v4_hits < MIN_CASES || rpf_v6_hits < MIN_CASES ||
        rpf_misses < MIN_CASES || rpf_disabled < MIN_CASES || rpf_dbe_keys < MIN_CASES ||
        rpf_apart < MIN_CASES || rpf_unbound < MIN_CASES)
      fail($sformatf("an RPF case ran fewer than %0d times", MIN_CASES));

    if (errors == 0) $display("TEST PASSED");
    else if (!fail_printed) $display("TEST FAILED");
    $finish;
  end

endmodule
