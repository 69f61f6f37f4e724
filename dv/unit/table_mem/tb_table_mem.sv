// Unit test of ar_table_mem against a per-word reference with the epoch rule
module tb_table_mem;
  import ar_pkg::*;
  import ar_tmem_pkg::TGT_EM_FIRST;
  import ar_tmem_pkg::carve_t;

  localparam int unsigned TABLE_SHIFT = 6;
  localparam int unsigned RING = 64;
  localparam longint unsigned WATCHDOG = 1_500_000;

  // Check counts that a pass needs
  localparam int unsigned MIN_KEY_CHECKS = 20000;
  localparam int unsigned MIN_EPOCH_CHECKS = 300;
  localparam int unsigned MIN_CFG_CHECKS = 5000;
  localparam int unsigned MIN_READ_CHECKS = 150;
`ifdef SYNTHESIS
  // Built from the macro models there is no flip task, so no error injection
  localparam int unsigned MIN_ECC_CHECKS = 0;
`else
  localparam int unsigned MIN_ECC_CHECKS = 40;
`endif
  localparam int unsigned MIN_WAVES = 150;
  localparam int unsigned MIN_RPF_KEY_CHECKS = 1000;
  localparam int unsigned MIN_RPF_EPOCH_CHECKS = 10;
  localparam int unsigned MIN_RPF_READ_CHECKS = 20;
  localparam int unsigned MIN_OWNER_CHECKS = 200;
  localparam int unsigned MIN_FILL_WORDS = 500;
  localparam int unsigned MIN_EM_KEY_CHECKS = 5000;
  localparam int unsigned MIN_QUAD_CHECKS = 100;
  localparam int unsigned MIN_COUNT_READS = 50;
  localparam int unsigned MIN_STASH_OPS = 100;
  localparam int unsigned MIN_BEYOND_READS = 80;
  localparam int unsigned MIN_BEYOND_WRITES = 40;
`ifdef SYNTHESIS
  // Only the clean scrub runs there
  localparam int unsigned MIN_SCRUB_PASSES = 2;
  localparam int unsigned CLEAN_PASSES = 2;
  localparam int unsigned MIN_RACE_HITS = 0;
  localparam int unsigned MIN_RACE_READS = 0;
  localparam int unsigned MIN_WRITE_BACK_WAITS = 0;
  localparam int unsigned MIN_MULTI_REPORTS = 0;
  localparam int unsigned MIN_FOREIGN_CHECKS = 0;
  localparam int unsigned MIN_ORDER_ROUNDS = 0;
`else
  localparam int unsigned MIN_SCRUB_PASSES = 5;
  localparam int unsigned CLEAN_PASSES = 1;
  localparam int unsigned MIN_RACE_HITS = 10;
  localparam int unsigned MIN_RACE_READS = 10;
  localparam int unsigned MIN_WRITE_BACK_WAITS = 5;
  localparam int unsigned MIN_MULTI_REPORTS = 8;
  localparam int unsigned MIN_FOREIGN_CHECKS = 20;
  localparam int unsigned MIN_ORDER_ROUNDS = 60;
`endif

  typedef logic [NODE_W-1:0] word_t;

  table_e rpf_tables[4] = '{TBL_RPF_ROOT4, TBL_RPF_ROOT6, TBL_RPF_MAP, TBL_RPF_SET};

  // Random numbers, the same sequence in every simulator

  logic [63:0] rng_state;

  function automatic logic [63:0] rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned rand_below(int unsigned limit);
    return int'(rand64() % 64'(limit));
  endfunction

  function automatic logic chance(int unsigned percent);
    return rand_below(100) < percent;
  endfunction

  // Profile word 3 and the addresses past a register's depth draw from a sequence of their
  // own, so that they leave the rest of a seed's stimulus unchanged. The scrub race phase
  // reaches its minimum of hits with little margin on some seeds.
  logic [63:0] alias_state;

  function automatic int unsigned alias_below(int unsigned limit);
    alias_state ^= alias_state << 13;
    alias_state ^= alias_state >> 7;
    alias_state ^= alias_state << 17;
    return int'(alias_state % 64'(limit));
  endfunction

  function automatic word_t rand_word();
    word_t value;
    for (int part = 0; part < NODE_W / 64; part++) value[part*64+:64] = rand64();
    return value;
  endfunction

  // Table geometry as the specification gives it

  function automatic int unsigned scaled(int unsigned full_log2);
    if (full_log2 < TABLE_SHIFT + 4) return 4;
    return full_log2 - TABLE_SHIFT;
  endfunction

  function automatic int unsigned col_rows(int unsigned col);
    int unsigned full[NUM_COLS] = '{9, 9, 10, 10, 11, 12, 14, 14};
    return scaled(full[col]);
  endfunction

  function automatic logic is_col(table_e table_id);
    return table_id >= TBL_COL1 && table_id <= TBL_COL8;
  endfunction

  function automatic int unsigned col_of(table_e table_id);
    return int'(table_id) - int'(TBL_COL1);
  endfunction

  function automatic int unsigned table_words(table_e table_id);
    if (is_col(table_id)) return 4 << col_rows(col_of(table_id));
    case (table_id)
      TBL_VRF_BIND, TBL_ROOT4, TBL_ROOT6, TBL_RPF_ROOT4, TBL_RPF_ROOT6: return 4096;
      TBL_PORT_BIND: return 256;
      TBL_PROFILE: return 64;
      TBL_CARVE: return 8;
      TBL_RESULT_CFG, TBL_FRR_CFG: return 1;
      TBL_PATH: return 1 << scaled(16);
      TBL_GROUP, TBL_MEMBER, TBL_PAIR, TBL_ADJ: return 1 << scaled(14);
      TBL_EM: return 1 << scaled(14);
      TBL_STASH: return 64;
      TBL_ACL_ROOT: return 16;
      TBL_ACL_RULE, TBL_ACL_COUNT: return 1 << scaled(13);
      TBL_RPF_MAP: return 1 << scaled(16);
      TBL_RPF_SET: return 1 << scaled(12);
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned table_bits(table_e table_id);
    case (table_id)
      TBL_VRF_BIND, TBL_PORT_BIND: return 5;
      TBL_CARVE: return 8;
      TBL_RESULT_CFG: return 29;
      TBL_PATH: return 15;
      TBL_GROUP: return 18;
      TBL_MEMBER: return 160;
      TBL_PAIR: return 28;
      TBL_ADJ: return 64;
      TBL_FRR_CFG: return 2;
      TBL_EM: return 199;
      TBL_STASH: return 1;
      TBL_ACL_RULE: return 371;
      TBL_ACL_COUNT: return 48;
      TBL_RPF_MAP: return 14;
      TBL_RPF_SET: return 256;
      default: return 512;
    endcase
  endfunction

  function automatic int unsigned table_stage(table_e table_id, int unsigned addr);
    if (is_col(table_id)) return 5 + 3 * col_of(table_id);
    case (table_id)
      TBL_PROFILE: return 2;
      TBL_CARVE: return 5 + 3 * (addr % 8);
      TBL_RESULT_CFG: return 34;
      TBL_PATH: return 35;
      TBL_GROUP: return 38;
      TBL_MEMBER: return 41;
      TBL_PAIR: return 45;
      TBL_FRR_CFG: return 44;
      TBL_ADJ: return 48;
      TBL_EM: return 5;
      TBL_STASH: return 7;
      TBL_ACL_ROOT: return 3;
      TBL_ACL_RULE: return 29;
      TBL_RPF_MAP: return 30;
      TBL_RPF_SET: return 33;
      default: return 0;
    endcase
  endfunction

  // Exact-match words are addressed {table, index}, the table in bits 15:14
  function automatic int unsigned em_addr(int unsigned table_index, int unsigned index);
    return (table_index << 14) | (index % table_words(TBL_EM));
  endfunction

  function automatic logic writable(table_e table_id);
    return table_words(table_id) > 0 && table_id != TBL_ACL_COUNT;
  endfunction

  // Register tables take only the address bits they need, so an address past the depth names
  // the word it wraps to. The single-word groups ignore the address.
  function automatic logic is_register(table_e table_id);
    return table_id inside {TBL_PORT_BIND, TBL_PROFILE, TBL_CARVE, TBL_STASH, TBL_ACL_ROOT,
                            TBL_RESULT_CFG, TBL_FRR_CFG};
  endfunction

  function automatic int unsigned stored_word(table_e table_id, int unsigned addr);
    return is_register(table_id) ? addr % table_words(table_id) : addr;
  endfunction

  // Profile word 3, or a register address past the depth
  function automatic logic beyond(table_e table_id, int unsigned addr);
    return stored_word(table_id, addr) != addr || (table_id == TBL_PROFILE && addr % 4 == 3);
  endfunction

  function automatic word_t width_mask(table_e table_id);
    word_t mask;
    mask = '0;
    for (int unsigned bit_index = 0; bit_index < table_bits(table_id); bit_index++)
    mask[bit_index] = 1'b1;
    return mask;
  endfunction

  // The reference keeps every write as a version in stream order, with the epoch from which
  // it is certainly seen. Wave writes are seen from exactly that epoch, ordinary ones possibly
  // earlier.

  typedef struct packed {
    int    prev;
    int    cert;
    logic  exact;
    word_t value;
  } version_t;

  version_t versions[      $];
  int       latest  [int];
  int       hot     [table_e] [$];

  function automatic int word_key(table_e table_id, int unsigned addr);
    return (int'(table_id) << 20) | int'(addr);
  endfunction

  function automatic void record(table_e table_id, int unsigned addr, word_t value, int cert,
                                 logic exact);
    version_t version;
    int key;
    if (table_id == TBL_PROFILE && addr % 4 == 3) return;
    key = word_key(table_id, addr);
    version.prev = latest.exists(key) ? latest[key] : -1;
    version.cert = cert;
    version.exact = exact;
    version.value = value & width_mask(table_id);
    versions.push_back(version);
    latest[key] = versions.size() - 1;
  endfunction

  function automatic word_t newest(table_e table_id, int unsigned addr);
    int key;
    key = word_key(table_id, addr);
    if (!latest.exists(key)) return '0;
    return versions[latest[key]].value;
  endfunction

  // Values a key of `epoch` may read. `sensitive` tells that a wave write decides it exactly.
  function automatic void possible(input table_e table_id, input int unsigned addr, input int epoch,
                                   output word_t list[$], output logic sensitive);
    int   chain [$];
    int   index;
    int   key;
    logic based;
    key = word_key(table_id, addr);
    list = {};
    sensitive = 1'b0;
    index = latest.exists(key) ? latest[key] : -1;
    based = 1'b0;
    while (index >= 0) begin
      chain.push_back(index);
      if (versions[index].cert <= epoch) begin
        based = 1'b1;
        break;
      end
      index = versions[index].prev;
    end
    if (based) begin
      list.push_back(versions[chain[chain.size()-1]].value);
      if (versions[chain[chain.size()-1]].exact && versions[chain[chain.size()-1]].cert == epoch)
        sensitive = 1'b1;
      void'(chain.pop_back());
    end else begin
      list.push_back('0);
    end
    for (int step = chain.size() - 1; step >= 0; step--) begin
      if (versions[chain[step]].exact) begin
        if (versions[chain[step]].cert == epoch + 1) sensitive = 1'b1;
        break;
      end
      list.push_back(versions[chain[step]].value);
    end
    if (list.size() > 1) sensitive = 1'b0;
  endfunction

  // Clock, reset and the unit

  logic clk;
  logic rst_n;
  logic init_done;
  logic [ECC_COUNT_W-1:0] ecc_sbe;
  logic [ECC_COUNT_W-1:0] ecc_dbe;
  table_e ecc_table;
  logic [ADDR_W-1:0] ecc_addr;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ar_slot_if lane_slot ();
  ar_op_if op_bus ();
  ar_rdret_if rdret ();
  ar_wave_if wave ();
  ar_cfg_if cfg ();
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
      .ADDR_BITS(COL_ADDR_W),
      .DATA_BITS(NODE_W)
  ) acl_col_rd[NUM_COLS] ();
  ar_rd_if #(
      .ADDR_BITS(COL_ADDR_W),
      .DATA_BITS(NODE_W)
  ) rpf_col_rd[NUM_COLS] ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) rpf_root4_rd ();
  ar_rd_if #(
      .ADDR_BITS(VRF_W),
      .DATA_BITS(NODE_W)
  ) rpf_root6_rd ();
  ar_rd_if #(
      .ADDR_BITS(RPF_MAP_LOG2),
      .DATA_BITS(RPF_MAP_W)
  ) rpf_map_rd ();
  ar_rd_if #(
      .ADDR_BITS(RPF_SET_LOG2),
      .DATA_BITS(RPF_SET_W)
  ) rpf_set_rd ();
  ar_rd_if #(
      .ADDR_BITS(PATH_LOG2),
      .DATA_BITS(PATH_W)
  ) path_rd ();
  ar_rd_if #(
      .ADDR_BITS(GROUP_LOG2),
      .DATA_BITS(GROUP_W)
  ) group_rd ();
  ar_rd_if #(
      .ADDR_BITS(MEMBER_LOG2),
      .DATA_BITS(MEMBER_W)
  ) member_rd[MEMBER_COPIES] ();
  ar_rd_if #(
      .ADDR_BITS(PAIR_LOG2),
      .DATA_BITS(PAIR_W)
  ) pair_rd[PAIR_COPIES] ();
  ar_rd_if #(
      .ADDR_BITS(ADJ_LOG2),
      .DATA_BITS(ADJ_DATA_W)
  ) adj_rd ();
  ar_rd_if #(
      .ADDR_BITS(EM_LOG2),
      .DATA_BITS(EM_ENTRY_W)
  ) em_rd[NUM_EM_TABLES] ();
  ar_rd_if #(
      .ADDR_BITS(ACL_RULE_LOG2),
      .DATA_BITS(ACL_RULE_W)
  ) acl_rule_rd[ACL_RULE_COPIES] ();
  ar_emq_if emq ();
  ar_stash_op_if stash_op ();
  ar_count_if count ();
  logic scrub_pass;
  logic [15:0] scrub_interval;

  ar_table_mem #(
      .LANE       (0),
      .TABLE_SHIFT(TABLE_SHIFT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_done     (init_done),
      .slot          (lane_slot),
      .op            (op_bus),
      .rdret         (rdret),
      .wave          (wave),
      .cfg           (cfg),
      .vrf_bind_rd   (vrf_bind_rd),
      .root4_rd      (root4_rd),
      .root6_rd      (root6_rd),
      .rpf_root4_rd  (rpf_root4_rd),
      .rpf_root6_rd  (rpf_root6_rd),
      .lpm_col_rd    (lpm_col_rd),
      .acl_col_rd    (acl_col_rd),
      .rpf_col_rd    (rpf_col_rd),
      .path_rd       (path_rd),
      .group_rd      (group_rd),
      .member_rd     (member_rd),
      .pair_rd       (pair_rd),
      .adj_rd        (adj_rd),
      .rpf_map_rd    (rpf_map_rd),
      .rpf_set_rd    (rpf_set_rd),
      .em_rd         (em_rd),
      .emq           (emq),
      .stash_op      (stash_op),
      .acl_rule_rd   (acl_rule_rd),
      .count         (count),
      .scrub_pass    (scrub_pass),
      .ecc_sbe       (ecc_sbe),
      .ecc_dbe       (ecc_dbe),
      .ecc_table     (ecc_table),
      .ecc_addr      (ecc_addr),
      .scrub_interval(scrub_interval)
  );

  // Read ports as one list

  localparam int unsigned P_VRF_BIND = 0;
  localparam int unsigned P_ROOT4 = 1;
  localparam int unsigned P_ROOT6 = 2;
  localparam int unsigned P_LPM = 3;
  localparam int unsigned P_ACL = P_LPM + NUM_COLS;
  localparam int unsigned P_PATH = P_ACL + NUM_COLS;
  localparam int unsigned P_GROUP = P_PATH + 1;
  localparam int unsigned P_MEMBER = P_GROUP + 1;
  localparam int unsigned P_PAIR = P_MEMBER + MEMBER_COPIES;
  localparam int unsigned P_ADJ = P_PAIR + PAIR_COPIES;
  localparam int unsigned P_EM = P_ADJ + 1;
  localparam int unsigned P_RULE = P_EM + NUM_EM_TABLES;
  localparam int unsigned P_RPF_ROOT4 = P_RULE + ACL_RULE_COPIES;
  localparam int unsigned P_RPF_ROOT6 = P_RPF_ROOT4 + 1;
  localparam int unsigned P_RPF = P_RPF_ROOT6 + 1;
  localparam int unsigned P_RPF_MAP = P_RPF + NUM_COLS;
  localparam int unsigned P_RPF_SET = P_RPF_MAP + 1;
  localparam int unsigned NUM_PORTS_TB = P_RPF_SET + 1;

  logic  [NUM_PORTS_TB-1:0]       port_en;
  logic  [NUM_PORTS_TB-1:0][15:0] port_addr;
  word_t                          port_data [NUM_PORTS_TB];
  logic  [NUM_PORTS_TB-1:0]       port_sbe;
  logic  [NUM_PORTS_TB-1:0]       port_dbe;

  function automatic table_e port_table(int unsigned port);
    if (port == P_VRF_BIND) return TBL_VRF_BIND;
    if (port == P_ROOT4) return TBL_ROOT4;
    if (port == P_ROOT6) return TBL_ROOT6;
    if (port >= P_LPM && port < P_ACL) return table_e'(int'(TBL_COL1) + port - P_LPM);
    if (port >= P_ACL && port < P_PATH) return table_e'(int'(TBL_COL1) + port - P_ACL);
    if (port == P_PATH) return TBL_PATH;
    if (port == P_GROUP) return TBL_GROUP;
    if (port >= P_MEMBER && port < P_PAIR) return TBL_MEMBER;
    if (port >= P_PAIR && port < P_ADJ) return TBL_PAIR;
    if (port == P_ADJ) return TBL_ADJ;
    if (port >= P_EM && port < P_RULE) return TBL_EM;
    if (port >= P_RULE && port < P_RPF_ROOT4) return TBL_ACL_RULE;
    if (port == P_RPF_ROOT4) return TBL_RPF_ROOT4;
    if (port == P_RPF_ROOT6) return TBL_RPF_ROOT6;
    if (port >= P_RPF && port < P_RPF_MAP) return table_e'(int'(TBL_COL1) + port - P_RPF);
    if (port == P_RPF_MAP) return TBL_RPF_MAP;
    return TBL_RPF_SET;
  endfunction

  // Carve owner code that a column port reads with: 0 LPM, 1 ACL, 2 RPF
  function automatic int unsigned port_owner(int unsigned port);
    if (port >= P_ACL && port < P_PATH) return 1;
    if (port >= P_RPF && port < P_RPF_MAP) return 2;
    return 0;
  endfunction

  function automatic logic is_col_port(int unsigned port);
    return (port >= P_LPM && port < P_PATH) || (port >= P_RPF && port < P_RPF_MAP);
  endfunction

  // Column port of an owner code
  function automatic int unsigned owner_port(int unsigned owner, int unsigned col);
    if (owner == 1) return P_ACL + col;
    if (owner == 2) return P_RPF + col;
    return P_LPM + col;
  endfunction

  assign vrf_bind_rd.en = port_en[P_VRF_BIND];
  assign vrf_bind_rd.addr = port_addr[P_VRF_BIND][VRF_W-1:0];
  assign port_data[P_VRF_BIND] = NODE_W'(vrf_bind_rd.data);
  assign port_sbe[P_VRF_BIND] = vrf_bind_rd.sbe;
  assign port_dbe[P_VRF_BIND] = vrf_bind_rd.dbe;
  assign root4_rd.en = port_en[P_ROOT4];
  assign root4_rd.addr = port_addr[P_ROOT4][VRF_W-1:0];
  assign port_data[P_ROOT4] = root4_rd.data;
  assign port_sbe[P_ROOT4] = root4_rd.sbe;
  assign port_dbe[P_ROOT4] = root4_rd.dbe;
  assign root6_rd.en = port_en[P_ROOT6];
  assign root6_rd.addr = port_addr[P_ROOT6][VRF_W-1:0];
  assign port_data[P_ROOT6] = root6_rd.data;
  assign port_sbe[P_ROOT6] = root6_rd.sbe;
  assign port_dbe[P_ROOT6] = root6_rd.dbe;
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_port
    assign lpm_col_rd[col].en   = port_en[P_LPM+col];
    assign lpm_col_rd[col].addr = port_addr[P_LPM+col];
    assign port_data[P_LPM+col] = lpm_col_rd[col].data;
    assign port_sbe[P_LPM+col]  = lpm_col_rd[col].sbe;
    assign port_dbe[P_LPM+col]  = lpm_col_rd[col].dbe;
    assign rpf_col_rd[col].en   = port_en[P_RPF+col];
    assign rpf_col_rd[col].addr = port_addr[P_RPF+col];
    assign port_data[P_RPF+col] = rpf_col_rd[col].data;
    assign port_sbe[P_RPF+col]  = rpf_col_rd[col].sbe;
    assign port_dbe[P_RPF+col]  = rpf_col_rd[col].dbe;
    assign acl_col_rd[col].en   = port_en[P_ACL+col];
    assign acl_col_rd[col].addr = port_addr[P_ACL+col];
    assign port_data[P_ACL+col] = acl_col_rd[col].data;
    assign port_sbe[P_ACL+col]  = acl_col_rd[col].sbe;
    assign port_dbe[P_ACL+col]  = acl_col_rd[col].dbe;
  end
  assign path_rd.en = port_en[P_PATH];
  assign path_rd.addr = port_addr[P_PATH][PATH_LOG2-1:0];
  assign port_data[P_PATH] = NODE_W'(path_rd.data);
  assign port_sbe[P_PATH] = path_rd.sbe;
  assign port_dbe[P_PATH] = path_rd.dbe;
  assign group_rd.en = port_en[P_GROUP];
  assign group_rd.addr = port_addr[P_GROUP][GROUP_LOG2-1:0];
  assign port_data[P_GROUP] = NODE_W'(group_rd.data);
  assign port_sbe[P_GROUP] = group_rd.sbe;
  assign port_dbe[P_GROUP] = group_rd.dbe;
  for (genvar copy = 0; copy < MEMBER_COPIES; copy++) begin : g_member_port
    assign member_rd[copy].en = port_en[P_MEMBER+copy];
    assign member_rd[copy].addr = port_addr[P_MEMBER+copy][MEMBER_LOG2-1:0];
    assign port_data[P_MEMBER+copy] = NODE_W'(member_rd[copy].data);
    assign port_sbe[P_MEMBER+copy] = member_rd[copy].sbe;
    assign port_dbe[P_MEMBER+copy] = member_rd[copy].dbe;
  end
  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em_port
    assign em_rd[table_index].en = port_en[P_EM+table_index];
    assign em_rd[table_index].addr = port_addr[P_EM+table_index][EM_LOG2-1:0];
    assign port_data[P_EM+table_index] = NODE_W'(em_rd[table_index].data);
    assign port_sbe[P_EM+table_index] = em_rd[table_index].sbe;
    assign port_dbe[P_EM+table_index] = em_rd[table_index].dbe;
  end
  for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule_port
    assign acl_rule_rd[copy].en   = port_en[P_RULE+copy];
    assign acl_rule_rd[copy].addr = port_addr[P_RULE+copy][ACL_RULE_LOG2-1:0];
    assign port_data[P_RULE+copy] = NODE_W'(acl_rule_rd[copy].data);
    assign port_sbe[P_RULE+copy]  = acl_rule_rd[copy].sbe;
    assign port_dbe[P_RULE+copy]  = acl_rule_rd[copy].dbe;
  end
  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair_port
    assign pair_rd[copy].en = port_en[P_PAIR+copy];
    assign pair_rd[copy].addr = port_addr[P_PAIR+copy][PAIR_LOG2-1:0];
    assign port_data[P_PAIR+copy] = NODE_W'(pair_rd[copy].data);
    assign port_sbe[P_PAIR+copy] = pair_rd[copy].sbe;
    assign port_dbe[P_PAIR+copy] = pair_rd[copy].dbe;
  end
  assign rpf_root4_rd.en = port_en[P_RPF_ROOT4];
  assign rpf_root4_rd.addr = port_addr[P_RPF_ROOT4][VRF_W-1:0];
  assign port_data[P_RPF_ROOT4] = rpf_root4_rd.data;
  assign port_sbe[P_RPF_ROOT4] = rpf_root4_rd.sbe;
  assign port_dbe[P_RPF_ROOT4] = rpf_root4_rd.dbe;
  assign rpf_root6_rd.en = port_en[P_RPF_ROOT6];
  assign rpf_root6_rd.addr = port_addr[P_RPF_ROOT6][VRF_W-1:0];
  assign port_data[P_RPF_ROOT6] = rpf_root6_rd.data;
  assign port_sbe[P_RPF_ROOT6] = rpf_root6_rd.sbe;
  assign port_dbe[P_RPF_ROOT6] = rpf_root6_rd.dbe;
  assign rpf_map_rd.en = port_en[P_RPF_MAP];
  assign rpf_map_rd.addr = port_addr[P_RPF_MAP][RPF_MAP_LOG2-1:0];
  assign port_data[P_RPF_MAP] = NODE_W'(rpf_map_rd.data);
  assign port_sbe[P_RPF_MAP] = rpf_map_rd.sbe;
  assign port_dbe[P_RPF_MAP] = rpf_map_rd.dbe;
  assign rpf_set_rd.en = port_en[P_RPF_SET];
  assign rpf_set_rd.addr = port_addr[P_RPF_SET][RPF_SET_LOG2-1:0];
  assign port_data[P_RPF_SET] = NODE_W'(rpf_set_rd.data);
  assign port_sbe[P_RPF_SET] = rpf_set_rd.sbe;
  assign port_dbe[P_RPF_SET] = rpf_set_rd.dbe;
  assign adj_rd.en = port_en[P_ADJ];
  assign adj_rd.addr = port_addr[P_ADJ][ADJ_LOG2-1:0];
  assign port_data[P_ADJ] = NODE_W'(adj_rd.data);
  assign port_sbe[P_ADJ] = adj_rd.sbe;
  assign port_dbe[P_ADJ] = adj_rd.dbe;

  // Test state

  longint unsigned        cycle;
  int unsigned            errors;
  int unsigned            key_checks;
  int unsigned            epoch_checks;
  int unsigned            cfg_checks;
  int unsigned            read_checks;
  int unsigned            ecc_checks;
  int unsigned            multi_reports;
  int unsigned            waves_done;
  int unsigned            fill_words;
  int unsigned            em_key_checks;
  int unsigned            beyond_reads;
  int unsigned            beyond_writes;

  // Reverse-path tables and column owners
  int unsigned            owner_checks  [3] [4];
  int unsigned            table_key_checks [32];
  int unsigned            table_epoch_checks [32];
  int unsigned            table_read_checks [32];
  int unsigned            foreign_checks;
  int unsigned            rpf_col_checks;
  int unsigned            rpf_col_epoch_checks;
  int unsigned            carve_epoch_checks;
  int unsigned            order_rounds;
  int unsigned            clear_checks;

  // Traffic knobs, set by the phases
  int unsigned            key_percent;
  int unsigned            port_percent;
  int unsigned            op_percent;
  logic                   traffic_on;
  logic                   waves_on;

  // Lane epochs and the key rings
  int                     epoch;
  int                     groups_sent;
  logic                   wave_issuing;
  int unsigned            wave_next;
  int unsigned            wave_total;
  logic                   wave_was_slot;

  logic                   key_ring_valid[        RING];
  int                     key_ring_epoch[        RING];
  int unsigned            key_ring_port [        RING];
  int unsigned            key_ring_prof [        RING];
  int unsigned            key_ring_set  [        RING];
  int unsigned            key_ring_stash[        RING];

  logic                   sched_valid   [NUM_PORTS_TB] [RING];
  logic            [15:0] sched_addr    [NUM_PORTS_TB] [RING];
  int                     sched_epoch   [NUM_PORTS_TB] [RING];
  logic                   sched_probe   [NUM_PORTS_TB] [RING];
  logic                   chk_valid     [NUM_PORTS_TB] [RING];
  logic                   chk_probe     [NUM_PORTS_TB] [RING];
  logic            [15:0] chk_addr      [NUM_PORTS_TB] [RING];
  int                     chk_epoch     [NUM_PORTS_TB] [RING];

  // Directed single reads, with the flags they must show
  logic                   probe_pending;
  int unsigned            probe_owner;
  int unsigned            probe_port;
  logic            [15:0] probe_addr;
  logic                   probe_sbe;
  logic                   probe_dbe;
  logic                   probe_zero;

  // Reads of several ports in one cycle, each with its own flags, for the report order
  logic                   group_sbe     [NUM_PORTS_TB];
  logic                   group_dbe     [NUM_PORTS_TB];
  logic                   group_zero    [NUM_PORTS_TB];
  logic                   group_probe   [NUM_PORTS_TB];

  // Operations
  op_t                    op_queue      [           $];
  logic                   op_valid_q;
  op_t                    op_data_q;

  typedef struct {
    logic [RTAG_W-1:0] rtag;
    word_t             value;
    logic              sbe;
    logic              dbe;
    longint unsigned   sent;
    table_e            table_id;
    int unsigned       addr;
    int unsigned       op_addr;
  } read_expect_t;
  read_expect_t read_expect    [$];
  logic         read_flags_sbe;
  logic         read_flags_dbe;

  typedef struct {
    logic dbe;
    table_e table_id;
    int unsigned addr;
  } ecc_expect_t;
  ecc_expect_t ecc_expect[$];

  typedef struct {
    word_t                    entry[NUM_EM_TABLES];
    int unsigned              addr[NUM_EM_TABLES];
    logic [NUM_EM_TABLES-1:0] sbe;
    logic [NUM_EM_TABLES-1:0] dbe;
    longint unsigned          sent;
  } quad_expect_t;
  quad_expect_t                        quad_expect       [$];
  logic            [NUM_EM_TABLES-1:0] quad_flags_sbe;
  logic            [NUM_EM_TABLES-1:0] quad_flags_dbe;
  int unsigned                         quad_checks;

  // Hit counters: the responder and the expectation keep their own copies of the same rule,
  // keyed by the rule each side sees, so a wrong rule or clear shows as a wrong value
  longint unsigned                     expect_counters   [int];
  longint unsigned                     answer_counters   [int];
  int unsigned                         count_reads;
  int unsigned                         count_reads_total;
  int unsigned                         stash_ops_total;
  int unsigned                         count_requests;
  int unsigned                         count_checks;

  function automatic longint unsigned counter_step(ref longint unsigned counters[int],
                                                   input int unsigned rule, input logic clear);
    longint unsigned value;
    if (!counters.exists(rule)) counters[rule] = 64'(rule) * 64'h9E37_79B9 + 64'h1234_5678;
    value = counters[rule] & 64'hFFFF_FFFF_FFFF;
    counters[rule] = clear ? 0 : counters[rule] + 3 + rule % 5;
    return value;
  endfunction

  // Stash valid bits as the shared stash would hold them, and the operations seen
  logic [STASH_DEPTH-1:0] stash_mirror;
  int unsigned stash_writes;
  int unsigned stash_ops;

  // Place of a reported word in the scrub walk, for tables whose copies are not both in play
  function automatic longint walk_rank(table_e table_id, int unsigned addr);
    table_e order[22] = '{
        TBL_VRF_BIND,
        TBL_ROOT4,
        TBL_ROOT6,
        TBL_COL1,
        TBL_COL2,
        TBL_COL3,
        TBL_COL4,
        TBL_COL5,
        TBL_COL6,
        TBL_COL7,
        TBL_COL8,
        TBL_PATH,
        TBL_GROUP,
        TBL_MEMBER,
        TBL_PAIR,
        TBL_ADJ,
        TBL_EM,
        TBL_ACL_RULE,
        TBL_RPF_ROOT4,
        TBL_RPF_ROOT6,
        TBL_RPF_MAP,
        TBL_RPF_SET
    };
    foreach (order[index])
      if (order[index] == table_id) return (longint'(index) << 20) | longint'(addr);
    return -1;
  endfunction

  longint scrub_log[$];

  // Scrub phases: error reports are matched against the injected words instead of the queue
  logic scrub_phase;
  int scrub_words[int];
  int unsigned scrub_reports;
  int unsigned scrub_passes;
  int unsigned race_hits;
  int unsigned race_reads;

  assign op_bus.valid = op_valid_q;
  assign op_bus.op    = op_data_q;

  // A run stops at its twentieth error, because the rest of it can only fail
  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors == 20) begin
      $display("TEST FAILED");
      $finish;
    end
  endfunction

  // Operation generation

  localparam int unsigned NUM_OP_TABLES = 28;

  table_e op_tables[NUM_OP_TABLES] = '{
      TBL_VRF_BIND,
      TBL_PORT_BIND,
      TBL_PROFILE,
      TBL_ROOT4,
      TBL_ROOT6,
      TBL_COL1,
      TBL_COL2,
      TBL_COL3,
      TBL_COL4,
      TBL_COL5,
      TBL_COL6,
      TBL_COL7,
      TBL_COL8,
      TBL_CARVE,
      TBL_RESULT_CFG,
      TBL_PATH,
      TBL_GROUP,
      TBL_MEMBER,
      TBL_PAIR,
      TBL_ADJ,
      TBL_EM,
      TBL_STASH,
      TBL_ACL_ROOT,
      TBL_ACL_RULE,
      TBL_RPF_ROOT4,
      TBL_RPF_ROOT6,
      TBL_RPF_MAP,
      TBL_RPF_SET
  };

  function automatic table_e pick_table();
    if (chance(3)) return TBL_FRR_CFG;
    return op_tables[rand_below(NUM_OP_TABLES)];
  endfunction

  function automatic int unsigned pick_addr(table_e table_id, int unsigned hot_percent);
    int unsigned words;
    words = table_words(table_id);
    if (hot.exists(table_id) && hot[table_id].size() > 0 && chance(hot_percent))
      return hot[table_id][rand_below(hot[table_id].size())];
    if (table_id == TBL_PROFILE) return rand_below(16) * 4 + rand_below(3);
    if (table_id == TBL_EM) return em_addr(rand_below(NUM_EM_TABLES), rand_below(words));
    return rand_below(words);
  endfunction

  // Another address of the same register word, past the depth and up to the top of the
  // address field
  function automatic int unsigned alias_addr(table_e table_id, int unsigned addr);
    int unsigned words;
    int unsigned copies;
    int unsigned copy;
    words = table_words(table_id);
    copies = (1 << ADDR_W) / words;
    copy = alias_below(100) < 20 ? copies - 1 : 1 + alias_below(copies - 1);
    return copy * words + addr % words;
  endfunction

  // Random data with bit 0 set, so that a write that lands always shows
  function automatic word_t marked_word();
    word_t value;
    value = rand_word();
    value[0] = 1'b1;
    return value;
  endfunction

  // Data above the word width is sent as noise, the unit must drop it
  function automatic word_t pick_data(table_e table_id);
    word_t value;
    value = rand_word();
    if (chance(50)) value &= width_mask(table_id);
    if (chance(5)) value = '0;
    return value;
  endfunction

  function automatic op_t make_op(op_e kind, table_e table_id, int unsigned addr, word_t data,
                                  int unsigned count_m1);
    op_t item;
    item = '0;
    item.kind = kind;
    item.table_id = table_id;
    item.addr = ADDR_W'(addr);
    item.count_m1 = COUNT_W'(count_m1);
    item.rtag = RTAG_W'(rand_below(16));
    item.data = data;
    return item;
  endfunction

  // Quad read of four slots, indices from the hot words and with noise above the depth
  function automatic op_t make_quad();
    word_t data;
    int unsigned index;
    data = '0;
    for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
      index = pick_addr(TBL_EM, 60) % table_words(TBL_EM);
      if (chance(20)) index |= rand_below(4) << scaled(14);
      data[16*table_index+:16] = 16'(index);
    end
    return make_op(OP_EMQUAD, TBL_EM, 0, data, 0);
  endfunction

  function automatic void queue_ordinary();
    table_e table_id;
    int unsigned addr;
    int unsigned room;
    int unsigned roll;
    table_id = pick_table();
    addr = pick_addr(table_id, 10);
    roll = rand_below(100);
    // Exact-match writes come one at a time from the insert engine, never as fills
    if (roll < 50 || (roll < 68 && table_id == TBL_EM)) begin
      if (table_id == TBL_PROFILE && alias_below(100) < 10) addr |= 3;
      if (table_words(table_id) == 1 && alias_below(100) < 50) addr = alias_addr(table_id, addr);
      op_queue.push_back(make_op(OP_WRITE, table_id, addr, pick_data(table_id), 0));
    end else if (roll < 68) begin
      room = table_words(table_id) - addr;
      op_queue.push_back(
          make_op(OP_FILL, table_id, addr, pick_data(table_id), rand_below(room < 40 ? room : 40)));
    end else if (roll < 88) begin
      if (table_id == TBL_PROFILE && alias_below(100) < 10) addr |= 3;
      if (is_register(table_id) && alias_below(100) < 30) addr = alias_addr(table_id, addr);
      op_queue.push_back(make_op(OP_READ, table_id, addr, '0, 0));
    end else if (roll < 93) begin
      op_queue.push_back(make_quad());
    end else if (roll < 98) begin
      op_queue.push_back(
          make_op(
          OP_READ, TBL_ACL_COUNT, rand_below(table_words(TBL_ACL_COUNT)), word_t'(chance(30)), 0));
    end else begin
      // Counters are not written on the operation path, such a write is dropped
      op_queue.push_back(make_op(OP_WRITE, TBL_ACL_COUNT, rand_below(64), rand_word(), 0));
    end
  endfunction

  // Stable sort by stage, as the update engine sends them, then the wave marks
  function automatic void push_wave(op_t writes[$]);
    op_t item;
    int unsigned size;
    size = writes.size();
    for (int unsigned pass = 0; pass < size; pass++) begin
      for (int unsigned index = 0; index + 1 < size; index++) begin
        if (table_stage(
                writes[index].table_id, writes[index].addr
            ) > table_stage(
                writes[index+1].table_id, writes[index+1].addr
            )) begin
          item = writes[index];
          writes[index] = writes[index+1];
          writes[index+1] = item;
        end
      end
    end
    foreach (writes[index]) begin
      writes[index].wave = 1'b1;
      writes[index].wave_last = index == writes.size() - 1;
      op_queue.push_back(writes[index]);
    end
  endfunction

  function automatic void queue_wave();
    op_t writes[$];
    op_t item;
    int unsigned size;
    int unsigned addr;
    table_e table_id;
    if (chance(10)) begin
      item = make_op(OP_NOP, TBL_VRF_BIND, 0, '0, 0);
      writes.push_back(item);
    end else begin
      size = 1 + rand_below(chance(30) ? MAX_WAVE : 4);
      for (int unsigned index = 0; index < size; index++) begin
        table_id = pick_table();
        while (!writable(table_id)) table_id = pick_table();
        addr = pick_addr(table_id, 85);
        if (table_id == TBL_PROFILE && alias_below(100) < 10) addr |= 3;
        if (table_words(table_id) == 1 && alias_below(100) < 50) addr = alias_addr(table_id, addr);
        item = make_op(OP_WRITE, table_id, addr, pick_data(table_id), 0);
        writes.push_back(item);
      end
    end
    push_wave(writes);
  endfunction

  // Reference update when the unit takes an operation
  function automatic void taken(op_t item);
    word_t value;
    int unsigned addr;
    int cert;
    cert = groups_sent + 1;
    addr = stored_word(item.table_id, int'(item.addr));
    if (item.kind == OP_WRITE && beyond(item.table_id, int'(item.addr))) beyond_writes++;
    if (item.table_id == TBL_STASH && item.kind == OP_WRITE) stash_writes++;
    if (item.table_id == TBL_STASH && item.kind == OP_FILL && !item.wave)
      stash_writes += int'(item.count_m1) + 1;
    if (item.wave) begin
      if (item.kind == OP_WRITE && writable(item.table_id))
        record(item.table_id, addr, item.data, cert, 1'b1);
      if (item.wave_last) groups_sent++;
    end else begin
      case (item.kind)
        OP_WRITE: if (writable(item.table_id)) record(item.table_id, addr, item.data, cert, 1'b0);
        OP_FILL: begin
          for (int unsigned word = 0; word <= int'(item.count_m1); word++) begin
            record(item.table_id, addr + word, item.data, cert, 1'b0);
            fill_words++;
          end
        end
        OP_READ: begin
          if (item.table_id == TBL_ACL_COUNT) begin
            value = word_t'(counter_step(expect_counters, addr, item.data[0]));
            count_reads++;
          end else if (item.table_id == TBL_PROFILE && addr % 4 == 3) begin
            value = '0;
          end else begin
            value = newest(item.table_id, addr);
          end
          read_expect.push_back('{item.rtag, value, read_flags_sbe, read_flags_dbe, cycle,
                                item.table_id, addr, int'(item.addr)});
        end
        OP_EMQUAD: begin
          quad_expect_t quad;
          for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
            quad.addr[table_index]  = em_addr(table_index, int'(item.data[16*table_index+:16]));
            quad.entry[table_index] = newest(TBL_EM, quad.addr[table_index]);
          end
          quad.sbe  = quad_flags_sbe;
          quad.dbe  = quad_flags_dbe;
          quad.sent = cycle;
          quad_expect.push_back(quad);
        end
        default:  ;
      endcase
    end
  endfunction

  // Driver of what the lane, the search units and the update engine present

  function automatic void schedule_read(int unsigned port, int unsigned at, logic [15:0] addr,
                                        int key_epoch, logic is_probe);
    sched_valid[port][at%RING] = 1'b1;
    sched_probe[port][at%RING] = is_probe;
    sched_addr[port][at%RING]  = addr;
    sched_epoch[port][at%RING] = key_epoch;
  endfunction

  function automatic logic [15:0] pick_port_addr(int unsigned port);
    table_e table_id;
    table_id = port_table(port);
    // An exact-match port reads its own table, so only the index of a hot word is taken
    if (table_id == TBL_EM) return 16'(pick_addr(table_id, 50) % table_words(TBL_EM));
    return 16'(pick_addr(table_id, 50));
  endfunction

  // Word an exact-match port address names
  function automatic int unsigned port_word(int unsigned port, logic [15:0] addr);
    table_e table_id;
    table_id = port_table(port);
    if (table_id == TBL_EM) return em_addr(port - P_EM, int'(addr));
    return int'(addr) % table_words(table_id);
  endfunction

  function automatic void issue_key(longint unsigned now);
    int unsigned at;
    int unsigned stage;
    logic [15:0] lpm_addr;
    logic [15:0] other_addr;
    int unsigned rows;
    at = int'(now % RING);
    key_ring_valid[at] = 1'b1;
    key_ring_epoch[at] = epoch;
    key_ring_port[at] = rand_below(NUM_PORTS);
    key_ring_prof[at] = rand_below(NUM_PROFILES);
    key_ring_set[at] = pick_addr(TBL_ACL_ROOT, 50);
    key_ring_stash[at] = pick_addr(TBL_STASH, 50);
    if (chance(30) && hot.exists(TBL_PORT_BIND)) key_ring_port[at] = hot[TBL_PORT_BIND][0];
    for (int unsigned port = 0; port < NUM_PORTS_TB; port++) begin
      if (is_col_port(port) && port_owner(port) != 0) continue;
      if (!chance(port_percent)) continue;
      stage = table_stage(port_table(port), 0);
      if (is_col_port(port)) begin
        // Column reads: the LPM port, then the ACL and RPF ports, sometimes on the same bank
        lpm_addr = pick_port_addr(port);
        schedule_read(port, int'(now) + stage, lpm_addr, epoch, 1'b0);
        rows = col_rows(port - P_LPM);
        for (int unsigned owner = 1; owner < 3; owner++) begin
          if (!chance(60)) continue;
          other_addr = pick_port_addr(owner_port(owner, port - P_LPM));
          if (chance(25))
            other_addr = (other_addr & ~(16'(3) << rows)) | (lpm_addr & (16'(3) << rows));
          schedule_read(owner_port(owner, port - P_LPM), int'(now) + stage, other_addr, epoch,
                        1'b0);
        end
      end else begin
        schedule_read(port, int'(now) + stage, pick_port_addr(port), epoch, 1'b0);
      end
    end
  endfunction

  function automatic void clear_rings();
    for (int unsigned at = 0; at < RING; at++) begin
      key_ring_valid[at] = 1'b0;
      for (int unsigned port = 0; port < NUM_PORTS_TB; port++) begin
        sched_valid[port][at] = 1'b0;
        chk_valid[port][at]   = 1'b0;
      end
    end
  endfunction

  // Commit hold case: a key that looks up one entry while it moves
  logic            hold_lookup;
  logic            hold_watch;
  int unsigned     hold_new_table;
  int unsigned     hold_new_index;
  int unsigned     hold_old_table;
  int unsigned     hold_old_index;
  word_t           hold_entry;
  logic            hold_ring[RING];
  int unsigned     hold_lookups;
  int unsigned     hold_misses;
  int unsigned     hold_order [int];
  longint unsigned hold_done [int];

  logic prev_init_done;

  always @(posedge clk) begin
    int unsigned at;
    slot_e kind;
    logic offer;
    cycle++;
    at = int'(cycle % RING);

    // The unit took the operation offered in the cycle that just ended
    offer = op_valid_q;
    if (rst_n && op_valid_q && op_bus.ready) begin
      taken(op_data_q);
      offer = 1'b0;
    end

    kind = SLOT_IDLE;
    key_ring_valid[at] = 1'b0;
    wave.slot <= 1'b0;
    wave.last <= 1'b0;
    if (!rst_n) begin
      wave_issuing  = 1'b0;
      wave_was_slot = 1'b0;
    end else if (init_done) begin
      // Lane: a wave once ready (never in the cycle after a wave slot), else a key or idle
      if (!wave_issuing && !wave_was_slot && wave.ready && waves_on && chance(40)) begin
        wave_issuing = 1'b1;
        wave_next = 0;
        wave_total = int'(wave.size);
      end
      if (wave_issuing) begin
        kind = SLOT_WAVE;
        wave.slot  <= 1'b1;
        wave.index <= (WAVE_CNT_W - 1)'(wave_next);
        wave.last  <= wave_next + 1 == wave_total;
        if (wave_next + 1 == wave_total) begin
          wave_issuing = 1'b0;
          epoch++;
          waves_done++;
        end
        wave_next++;
        wave_was_slot = 1'b1;
      end else begin
        wave_was_slot = 1'b0;
        if (probe_pending) begin
          kind = SLOT_KEY;
          key_ring_valid[at] = 1'b1;
          key_ring_epoch[at] = epoch;
          key_ring_port[at] = 0;
          key_ring_prof[at] = 0;
          key_ring_set[at] = 0;
          key_ring_stash[at] = 0;
          schedule_read(probe_port, int'(cycle) + table_stage(port_table(probe_port), 0),
                        probe_addr, epoch, 1'b1);
          probe_pending = 1'b0;
        end else if (hold_lookup && chance(50)) begin
          kind = SLOT_KEY;
          key_ring_valid[at] = 1'b1;
          key_ring_epoch[at] = epoch;
          key_ring_port[at] = 0;
          key_ring_prof[at] = 0;
          key_ring_set[at] = 0;
          key_ring_stash[at] = 0;
          schedule_read(P_EM + hold_new_table, int'(cycle) + table_stage(TBL_EM, 0),
                        16'(hold_new_index), epoch, 1'b0);
          schedule_read(P_EM + hold_old_table, int'(cycle) + table_stage(TBL_EM, 0),
                        16'(hold_old_index), epoch, 1'b0);
          hold_ring[(int'(cycle)+table_stage(TBL_EM, 0)+2)%RING] = 1'b1;
        end else if (traffic_on && chance(key_percent)) begin
          kind = SLOT_KEY;
          issue_key(cycle);
        end
      end
    end
    lane_slot.slot <= '{kind: kind, hdr: '0, port: '0, vrf: '0, profile: '0};

    // Search reads at their stage, and their check two cycles later
    for (int unsigned port = 0; port < NUM_PORTS_TB; port++) begin
      port_en[port]   <= rst_n && sched_valid[port][at];
      port_addr[port] <= sched_valid[port][at] ? sched_addr[port][at] : 16'(rand64());
      if (rst_n && sched_valid[port][at]) begin
        chk_valid[port][(at+2)%RING] = 1'b1;
        chk_addr[port][(at+2)%RING]  = sched_addr[port][at];
        chk_epoch[port][(at+2)%RING] = sched_epoch[port][at];
        chk_probe[port][(at+2)%RING] = sched_probe[port][at];
      end
      sched_valid[port][at] = 1'b0;
    end

    // Update engine
    if (!rst_n) begin
      offer = 1'b0;
    end else if (!offer && op_queue.size() > 0 && chance(op_percent)) begin
      op_data_q <= op_queue[0];
      offer = 1'b1;
      void'(op_queue.pop_front());
    end
    op_valid_q <= offer;
  end

  // Hit counters: each request is answered once, after a random delay
  typedef struct {
    longint unsigned due;
    longint unsigned value;
  } answer_t;
  answer_t answers[$];
  logic count_ret_q;
  logic [HIT_COUNT_W-1:0] count_value_q;

  assign count.ret   = count_ret_q;
  assign count.count = count_value_q;
  assign count.sbe   = 1'b0;
  assign count.dbe   = 1'b0;

  always @(posedge clk) begin
    count_ret_q <= 1'b0;
    if (!rst_n) begin
      answers = {};
    end else begin
      if (count.req) begin
        count_requests++;
        answers.push_back('{cycle + 1 + rand_below(chance(20) ? 40 : 4),
                          counter_step(answer_counters, int'(count.rule), count.clear)});
      end
      if (answers.size() > 0 && answers[0].due <= cycle) begin
        count_ret_q   <= 1'b1;
        count_value_q <= HIT_COUNT_W'(answers[0].value);
        void'(answers.pop_front());
      end
    end
  end

  // Monitor

  function automatic void check_port(int unsigned port, logic [15:0] addr, int key_epoch);
    table_e table_id;
    word_t words[$];
    word_t carves[$];
    logic sensitive;
    logic carve_sensitive;
    logic match;
    int unsigned word_addr;
    int unsigned rows;
    int unsigned bank;
    int unsigned col;
    word_t seen;
    word_t want;
    table_id = port_table(port);
    word_addr = port_word(port, addr);
    seen = port_data[port] & width_mask(table_id);
    possible(table_id, word_addr, key_epoch, words, sensitive);
    match = 1'b0;
    if (is_col(table_id)) begin
      col = col_of(table_id);
      rows = col_rows(col);
      bank = word_addr >> rows;
      possible(TBL_CARVE, col, key_epoch, carves, carve_sensitive);
      foreach (carves[carve_index]) begin
        foreach (words[word_index]) begin
          want = (int'(carves[carve_index][2*bank+:2]) == port_owner(port)) ? words[word_index] : '0;
          if (seen == want) match = 1'b1;
        end
      end
      if (carves.size() == 1) owner_checks[port_owner(port)][(carves[0] >> (2 * bank)) & 3]++;
      if (carve_sensitive && carves.size() == 1) carve_epoch_checks++;
      if (carves.size() > 1) sensitive = 1'b0;
    end else begin
      foreach (words[word_index]) if (seen == words[word_index]) match = 1'b1;
    end
    key_checks++;
    if (table_id == TBL_EM) em_key_checks++;
    if (sensitive) epoch_checks++;
    if (port_owner(port) == 2) begin
      rpf_col_checks++;
      if (sensitive) rpf_col_epoch_checks++;
    end
    if (table_id >= TBL_RPF_ROOT4) begin
      table_key_checks[table_id]++;
      if (sensitive) table_epoch_checks[table_id]++;
    end
    if (!match)
      fail($sformatf(
           "port %0d (table %0d) word %0d epoch %0d read %h, %0d candidates, first %h",
           port,
           table_id,
           word_addr,
           key_epoch,
           seen,
           words.size(),
           words[0]
           ));
    if (port_sbe[port] || port_dbe[port])
      fail(
          $sformatf(
          "port %0d word %0d flagged sbe %b dbe %b", port, word_addr, port_sbe[port], port_dbe[port]
          ));
  endfunction

  function automatic void check_cfg(table_e table_id, int unsigned addr, int key_epoch,
                                    word_t seen);
    word_t words[$];
    logic sensitive;
    logic match;
    possible(table_id, addr, key_epoch, words, sensitive);
    match = 1'b0;
    foreach (words[index]) if ((seen & width_mask(table_id)) == words[index]) match = 1'b1;
    cfg_checks++;
    if (sensitive) epoch_checks++;
    if (!match)
      fail($sformatf(
           "config table %0d word %0d epoch %0d is %h, %0d candidates, first %h",
           table_id,
           addr,
           key_epoch,
           seen,
           words.size(),
           words[0]
           ));
  endfunction

  // Rank of a search port in the error report order: bindings and roots, columns (LPM, ACL,
  // RPF in each), exact match and rule copies, FIB tables with the RPF map and sets last
  function automatic int unsigned report_rank(int unsigned port);
    if (port == P_VRF_BIND) return 0;
    if (port == P_ROOT4) return 1;
    if (port == P_ROOT6) return 2;
    if (port == P_RPF_ROOT4) return 3;
    if (port == P_RPF_ROOT6) return 4;
    if (is_col_port(port)) return 5 + 3 * col_of(port_table(port)) + port_owner(port);
    if (port >= P_EM && port < P_RULE) return 29 + port - P_EM;
    if (port >= P_RULE && port < P_RPF_ROOT4) return 33 + port - P_RULE;
    if (port == P_PATH) return 37;
    if (port == P_GROUP) return 38;
    if (port >= P_MEMBER && port < P_PAIR) return 39 + port - P_MEMBER;
    if (port >= P_PAIR && port < P_ADJ) return 39 + MEMBER_COPIES + port - P_PAIR;
    if (port == P_ADJ) return 39 + MEMBER_COPIES + PAIR_COPIES;
    if (port == P_RPF_MAP) return 40 + MEMBER_COPIES + PAIR_COPIES;
    return 41 + MEMBER_COPIES + PAIR_COPIES;
  endfunction

  typedef struct {
    int unsigned rank;
    ecc_expect_t report;
  } ranked_t;

  ranked_t cycle_reports[$];

  // Directed reads with injected errors. A read of a bank that the port does not own must give
  // zeros without flags, whatever the word holds.
  function automatic void check_probe(int unsigned port, logic [15:0] addr);
    check_probe_flags(port, addr, group_probe[port] ? group_sbe[port] : probe_sbe,
                      group_probe[port] ? group_dbe[port] : probe_dbe,
                      group_probe[port] ? group_zero[port] : probe_zero);
  endfunction

  function automatic void check_probe_flags(int unsigned port, logic [15:0] addr, logic want_sbe,
                                            logic want_dbe, logic want_zero);
    table_e table_id;
    word_t want;
    int unsigned word_addr;
    table_id = port_table(port);
    word_addr = port_word(port, addr);
    want = want_zero ? '0 : newest(table_id, word_addr);
    ecc_checks++;
    if (want_zero) foreign_checks++;
    if (port_sbe[port] !== want_sbe || port_dbe[port] !== want_dbe)
      fail($sformatf(
           "probe of port %0d table %0d word %0d: sbe %b dbe %b, want %b %b",
           port,
           table_id,
           word_addr,
           port_sbe[port],
           port_dbe[port],
           want_sbe,
           want_dbe
           ));
    if (!want_dbe && (port_data[port] & width_mask(table_id)) !== want)
      fail($sformatf(
           "probe of port %0d table %0d word %0d: data %h, want %h",
           port,
           table_id,
           word_addr,
           port_data[port],
           want
           ));
    if (want_sbe || want_dbe)
      cycle_reports.push_back('{report_rank(port), '{want_dbe, table_id, word_addr}});
  endfunction

  carve_t carve_seen;
  bind_t port_bind_seen[NUM_PORTS];
  profile_t profile_seen[NUM_PROFILES];
  result_cfg_t result_seen;
  both_down_e frr_seen;
  logic [NODE_W-1:0] acl_root_seen[NUM_RULE_SETS];

  always @(negedge clk) begin
    int unsigned  at;
    int unsigned  key_at;
    read_expect_t expect_read;
    ecc_expect_t  expect_ecc;
    quad_expect_t expect_quad;
    at = int'(cycle % RING);

    if (rst_n) begin
      // Search read data
      for (int unsigned port = 0; port < NUM_PORTS_TB; port++) begin
        if (chk_valid[port][at]) begin
          if (chk_probe[port][at]) check_probe(port, chk_addr[port][at]);
          else check_port(port, chk_addr[port][at], chk_epoch[port][at]);
          chk_valid[port][at] = 1'b0;
        end
      end

      // Errors of one cycle's reads queue in report order
      cycle_reports.sort(item) with (item.rank);
      foreach (cycle_reports[index]) ecc_expect.push_back(cycle_reports[index].report);
      cycle_reports = {};

      // Configuration at its stage
      if (key_ring_valid[at]) begin
        check_cfg(TBL_PORT_BIND, key_ring_port[at], key_ring_epoch[at],
                  NODE_W'(cfg.port_bind[key_ring_port[at]]));
      end
      key_at = int'((cycle - ST_PROFILE) % RING);
      if (cycle >= ST_PROFILE && key_ring_valid[key_at]) begin
        for (int unsigned word = 0; word < 3; word++)
        check_cfg(TBL_PROFILE, key_ring_prof[key_at] * 4 + word, key_ring_epoch[key_at],
                  cfg.profile[key_ring_prof[key_at]][word*NODE_W+:NODE_W]);
      end
      key_at = int'((cycle - ST_ACL_ROOT) % RING);
      if (cycle >= ST_ACL_ROOT && key_ring_valid[key_at])
        check_cfg(TBL_ACL_ROOT, key_ring_set[key_at], key_ring_epoch[key_at],
                  cfg.acl_root[key_ring_set[key_at]]);
      key_at = int'((cycle - ST_STASH) % RING);
      if (cycle >= ST_STASH && key_ring_valid[key_at])
        check_cfg(TBL_STASH, key_ring_stash[key_at], key_ring_epoch[key_at],
                  word_t'(stash_mirror[key_ring_stash[key_at]]));
      for (int unsigned col = 0; col < NUM_COLS; col++) begin
        key_at = int'((cycle - col_stage(col)) % RING);
        if (cycle >= col_stage(col) && key_ring_valid[key_at])
          check_cfg(TBL_CARVE, col, key_ring_epoch[key_at], NODE_W'(cfg.carve[col]));
      end
      key_at = int'((cycle - ST_RESULT_CFG) % RING);
      if (cycle >= ST_RESULT_CFG && key_ring_valid[key_at])
        check_cfg(TBL_RESULT_CFG, 0, key_ring_epoch[key_at], NODE_W'(cfg.result_cfg));
      key_at = int'((cycle - ST_FRR_CFG) % RING);
      if (cycle >= ST_FRR_CFG && key_ring_valid[key_at])
        check_cfg(TBL_FRR_CFG, 0, key_ring_epoch[key_at], NODE_W'(cfg.both_down));

      // Read returns
      if (rdret.valid) begin
        if (read_expect.size() == 0) begin
          fail("read data returned with no read sent");
        end else begin
          expect_read = read_expect.pop_front();
          read_checks++;
          table_read_checks[expect_read.table_id]++;
          if (beyond(expect_read.table_id, expect_read.op_addr)) beyond_reads++;
          if (rdret.ret.rtag !== expect_read.rtag || rdret.ret.sbe !== expect_read.sbe
              || rdret.ret.dbe !== expect_read.dbe
              || (!expect_read.dbe && rdret.ret.data !== expect_read.value))
            fail($sformatf(
                 {"read tag %0d of table %0d address %0d: got tag %0d sbe %b dbe %b data %h, ",
                  "want sbe %b dbe %b data %h"},
                 expect_read.rtag,
                 expect_read.table_id,
                 expect_read.op_addr,
                 rdret.ret.rtag,
                 rdret.ret.sbe,
                 rdret.ret.dbe,
                 rdret.ret.data,
                 expect_read.sbe,
                 expect_read.dbe,
                 expect_read.value
                 ));
          if (expect_read.sbe || expect_read.dbe)
            ecc_expect.push_back('{expect_read.dbe, expect_read.table_id, expect_read.addr});
        end
      end
      if (read_expect.size() > 0 && cycle - read_expect[0].sent > 3000)
        fail("read operation never returned");

      // Quad read results, in order
      if (emq.valid) begin
        if (quad_expect.size() == 0) begin
          fail("quad result with no quad read sent");
        end else begin
          expect_quad = quad_expect.pop_front();
          quad_checks++;
          for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
            if (emq.dbe[table_index] !== expect_quad.dbe[table_index])
              fail($sformatf(
                   "quad table %0d word %h: dbe %b, want %b",
                   table_index,
                   expect_quad.addr[table_index],
                   emq.dbe[table_index],
                   expect_quad.dbe[table_index]
                   ));
            if (!expect_quad.dbe[table_index]
                && NODE_W'(emq.entry[table_index]) !== expect_quad.entry[table_index])
              fail($sformatf(
                   "quad table %0d word %h: entry %h, want %h",
                   table_index,
                   expect_quad.addr[table_index],
                   emq.entry[table_index],
                   expect_quad.entry[table_index]
                   ));
            if (expect_quad.sbe[table_index] || expect_quad.dbe[table_index])
              ecc_expect.push_back('{expect_quad.dbe[table_index], TBL_EM,
                                   expect_quad.addr[table_index]});
          end
        end
      end
      if (quad_expect.size() > 0 && cycle - quad_expect[0].sent > 3000)
        fail("quad read never returned");

      // Error reports. While scrubbing, reports of injected words come in walk order, and the
      // word list says which flag each must carry.
      if (scrub_phase && (ecc_sbe != 0 || ecc_dbe != 0) && ecc_expect.size() == 0) begin
        int key;
        key = word_key(ecc_table, int'(ecc_addr));
        scrub_reports++;
        if (ecc_sbe + ecc_dbe != 1)
          fail($sformatf("scrub reports %0d and %0d errors in one cycle", ecc_sbe, ecc_dbe));
        if (!scrub_words.exists(key))
          fail($sformatf(
               "scrub report for a clean word: table %0d word %h dbe %0d",
               ecc_table,
               ecc_addr,
               ecc_dbe
               ));
        else if ((ecc_dbe != 0) !== (scrub_words[key] < 0))
          fail($sformatf("scrub report table %0d word %h: dbe %0d", ecc_table, ecc_addr, ecc_dbe));
        else scrub_words[key] += (scrub_words[key] < 0) ? -1 : 1;
        scrub_log.push_back(walk_rank(ecc_table, int'(ecc_addr)));
      end else if (ecc_sbe != 0 || ecc_dbe != 0) begin
        // Every error of the cycle is counted, and the first uncorrectable one is named, else
        // the first corrected one. The expectations of one cycle are queued in report order.
        int unsigned want_sbe;
        int unsigned want_dbe;
        int named;
        want_sbe = 0;
        want_dbe = 0;
        named = -1;
        if (ecc_expect.size() < int'(ecc_sbe + ecc_dbe)) begin
          fail($sformatf(
               "unexpected ECC report: %0d corrected, %0d uncorrectable, table %0d word %0d",
               ecc_sbe, ecc_dbe, ecc_table, ecc_addr));
          ecc_expect.delete();
        end else begin
          for (int index = 0; index < int'(ecc_sbe + ecc_dbe); index++) begin
            if (ecc_expect[index].dbe) want_dbe++;
            else want_sbe++;
            if (named < 0 && ecc_expect[index].dbe) named = index;
          end
          if (named < 0) named = 0;
          expect_ecc = ecc_expect[named];
          ecc_checks++;
          if (ecc_dbe != want_dbe || ecc_sbe != want_sbe)
            fail($sformatf("ECC report counts %0d and %0d, want %0d and %0d", ecc_sbe, ecc_dbe,
                           want_sbe, want_dbe));
          if (ecc_table != expect_ecc.table_id || int'(ecc_addr) != expect_ecc.addr)
            fail($sformatf(
                 "ECC report table %0d word %0d, want table %0d word %0d",
                 ecc_table,
                 ecc_addr,
                 expect_ecc.table_id,
                 expect_ecc.addr
                 ));
          if (ecc_sbe + ecc_dbe > 1) multi_reports++;
          for (int index = 0; index < int'(ecc_sbe + ecc_dbe); index++) void'(ecc_expect.pop_front());
        end
      end

      // Configuration changes only where no key is at the register's stage
      if (init_done && prev_init_done) begin
        key_at = int'((cycle - 1) % RING);
        if (cfg.carve != carve_seen) begin
          for (int unsigned col = 0; col < NUM_COLS; col++) begin
            if (cfg.carve[col] != carve_seen[col]
                && key_ring_valid[int'((cycle - 1 - col_stage(
                    col
                ))%RING)])
              fail($sformatf("carve word %0d changed under a key", col));
          end
        end
        if (key_ring_valid[int'((cycle-1-ST_ACL_ROOT)%RING)]) begin
          for (int set = 0; set < NUM_RULE_SETS; set++)
          if (cfg.acl_root[set] != acl_root_seen[set]) fail("rule-set root changed under a key");
        end
        if (cfg.result_cfg != result_seen && key_ring_valid[int'((cycle-1-ST_RESULT_CFG)%RING)])
          fail("result configuration changed under a key");
        if (cfg.both_down != frr_seen && key_ring_valid[int'((cycle-1-ST_FRR_CFG)%RING)])
          fail("both-down policy changed under a key");
        if (key_ring_valid[key_at]) begin
          for (int port = 0; port < NUM_PORTS; port++)
          if (cfg.port_bind[port] != port_bind_seen[port]) fail("port binding changed under a key");
        end
        if (key_ring_valid[int'((cycle-1-ST_PROFILE)%RING)]) begin
          for (int profile = 0; profile < NUM_PROFILES; profile++)
          if (cfg.profile[profile] != profile_seen[profile]) fail("profile changed under a key");
        end
      end
    end

    // A stash operation lands where the slot at its stage is no key, and keys from the next
    // cycle on see it
    if (rst_n && stash_op.en) begin
      stash_ops++;
      if (key_ring_valid[int'((cycle-ST_STASH)%RING)])
        fail($sformatf("stash operation on entry %0d beside a key", stash_op.index));
      stash_mirror[stash_op.index] = stash_op.valid;
    end
    if (!rst_n) stash_mirror = '0;
    if (rst_n && scrub_pass) scrub_passes++;

    for (int set = 0; set < NUM_RULE_SETS; set++) acl_root_seen[set] = cfg.acl_root[set];
    carve_seen = cfg.carve;
    result_seen = cfg.result_cfg;
    frr_seen = cfg.both_down;
    for (int port = 0; port < NUM_PORTS; port++) port_bind_seen[port] = cfg.port_bind[port];
    for (int profile = 0; profile < NUM_PROFILES; profile++)
    profile_seen[profile] = cfg.profile[profile];
    prev_init_done = init_done;

    if (cycle > WATCHDOG) begin
      fail("watchdog: the test ran too long");
      $display("TEST FAILED");
      $finish;
    end
  end

  // No RAM writes in a cycle in which this bench reads it
  function automatic logic bank_read(int unsigned col, int unsigned bank);
    int unsigned rows;
    rows = col_rows(col);
    return (port_en[P_LPM+col] && ((int'(port_addr[P_LPM+col]) >> rows) % 4) == bank)
        || (port_en[P_ACL+col] && ((int'(port_addr[P_ACL+col]) >> rows) % 4) == bank)
        || (port_en[P_RPF+col] && ((int'(port_addr[P_RPF+col]) >> rows) % 4) == bank);
  endfunction

  `define TB_FREE_CHECK(RAM, READ, NAME) \
    always @(negedge clk) if (rst_n && init_done && RAM.en && RAM.we && (READ)) \
      fail($sformatf("%s written in a cycle a key reads it", NAME));

  `TB_FREE_CHECK(dut.u_vrf_bind.u_ram.u_ram, port_en[P_VRF_BIND], "VRF binding")
  `TB_FREE_CHECK(dut.u_root4.u_ram.u_ram, port_en[P_ROOT4], "IPv4 root")
  `TB_FREE_CHECK(dut.u_root6.u_ram.u_ram, port_en[P_ROOT6], "IPv6 root")
  `TB_FREE_CHECK(dut.u_fib.u_path.u_ram.u_ram, port_en[P_PATH], "path list")
  `TB_FREE_CHECK(dut.u_fib.u_group.u_ram.u_ram, port_en[P_GROUP], "group")
  `TB_FREE_CHECK(dut.u_fib.u_member.g_copy[0].u_table.u_ram.u_ram, port_en[P_MEMBER], "member")
  `TB_FREE_CHECK(dut.u_fib.u_adj.u_ram.u_ram, port_en[P_ADJ], "adjacency")
  `TB_FREE_CHECK(dut.u_rpf.u_root4.u_ram.u_ram, port_en[P_RPF_ROOT4], "RPF IPv4 root")
  `TB_FREE_CHECK(dut.u_rpf.u_root6.u_ram.u_ram, port_en[P_RPF_ROOT6], "RPF IPv6 root")
  `TB_FREE_CHECK(dut.u_rpf.u_map.u_ram.u_ram, port_en[P_RPF_MAP], "RPF map")
  `TB_FREE_CHECK(dut.u_rpf.u_set.u_ram.u_ram, port_en[P_RPF_SET], "RPF set")
  for (genvar copy = 1; copy < MEMBER_COPIES; copy++) begin : g_member_free
    `TB_FREE_CHECK(dut.u_fib.u_member.g_copy[copy].u_table.u_ram.u_ram, port_en[P_MEMBER+copy],
                   "member copy")
  end
  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em_free
    `TB_FREE_CHECK(dut.u_em.g_copy[table_index].u_table.u_ram.u_ram, port_en[P_EM+table_index],
                   "exact-match table")
  end
  for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule_free
    `TB_FREE_CHECK(dut.u_rule.g_copy[copy].u_table.u_ram.u_ram, port_en[P_RULE+copy], "rule copy")
  end
  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair_free
    `TB_FREE_CHECK(dut.u_fib.u_pair.g_copy[copy].u_table.u_ram.u_ram, port_en[P_PAIR+copy],
                   "pair copy")
  end
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_free
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_free
      `TB_FREE_CHECK(dut.g_col[col].u_column.g_bank[bank].u_bank.u_ram, bank_read(col, bank),
                     "column bank")
    end
  end

  // Commit hold case: the moving entry is found in one of its two slots by every lookup,
  // and the RAM writes of the case are recorded with their cycle
  always @(negedge clk) begin
    int unsigned at;
    at = int'(cycle % RING);
    if (rst_n && hold_ring[at]) begin
      hold_lookups++;
      if (port_data[P_EM+hold_new_table] !== hold_entry &&
          port_data[P_EM+hold_old_table] !== hold_entry) begin
        // The first miss is shown, the count at the end of the case
        hold_misses++;
        if (hold_misses == 1)
          $display("cycle %0d: moving entry missed: table %0d slot %0d has %h, table %0d slot %0d has %h",
                   cycle, hold_new_table, hold_new_index, port_data[P_EM+hold_new_table],
                   hold_old_table, hold_old_index, port_data[P_EM+hold_old_table]);
      end
    end
    hold_ring[at] = 1'b0;
  end

  function automatic void hold_written(int unsigned table_index, int unsigned index);
    int key;
    key = int'(em_addr(table_index, index));
    if (!hold_order.exists(key)) return;
    if (hold_done.exists(hold_order[key]))
      fail($sformatf("table %0d slot %0d written twice", table_index, index));
    hold_done[hold_order[key]] = cycle;
  endfunction

  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_hold_watch
    always @(negedge clk)
      if (rst_n && hold_watch && dut.u_em.g_copy[table_index].u_table.u_ram.u_ram.en &&
          dut.u_em.g_copy[table_index].u_table.u_ram.u_ram.we)
        hold_written(table_index, int'(dut.u_em.g_copy[table_index].u_table.u_ram.u_ram.addr));
  end

  // Fault injection on the stored word

  event        flip_event;
  table_e      flip_table;
  int unsigned flip_copy;
  int unsigned flip_addr;
  int unsigned flip_bits  [$];

`ifndef SYNTHESIS
  `define TB_FLIP(RAM, MATCH) \
    always @(flip_event) if (MATCH) begin \
      RAM.flip(flip_addr_in_ram(), flip_mask()); \
    end

  function automatic logic [1023:0] flip_mask();
    logic [1023:0] mask;
    mask = '0;
    foreach (flip_bits[index]) mask[flip_bits[index]] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned flip_addr_in_ram();
    if (is_col(flip_table)) return flip_addr % (1 << col_rows(col_of(flip_table)));
    if (flip_table == TBL_EM) return flip_addr % table_words(TBL_EM);
    return flip_addr;
  endfunction

  `TB_FLIP(dut.u_vrf_bind.u_ram.u_ram, flip_table == TBL_VRF_BIND)
  `TB_FLIP(dut.u_root4.u_ram.u_ram, flip_table == TBL_ROOT4)
  `TB_FLIP(dut.u_root6.u_ram.u_ram, flip_table == TBL_ROOT6)
  `TB_FLIP(dut.u_fib.u_path.u_ram.u_ram, flip_table == TBL_PATH)
  `TB_FLIP(dut.u_fib.u_group.u_ram.u_ram, flip_table == TBL_GROUP)
  for (genvar copy = 0; copy < MEMBER_COPIES; copy++) begin : g_member_flip
    `TB_FLIP(dut.u_fib.u_member.g_copy[copy].u_table.u_ram.u_ram,
             flip_table == TBL_MEMBER && flip_copy == copy)
  end
  for (genvar table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin : g_em_flip
    `TB_FLIP(dut.u_em.g_copy[table_index].u_table.u_ram.u_ram,
             flip_table == TBL_EM && (flip_addr >> 14) == table_index)
  end
  for (genvar copy = 0; copy < ACL_RULE_COPIES; copy++) begin : g_rule_flip
    `TB_FLIP(dut.u_rule.g_copy[copy].u_table.u_ram.u_ram,
             flip_table == TBL_ACL_RULE && flip_copy == copy)
  end
  `TB_FLIP(dut.u_fib.u_adj.u_ram.u_ram, flip_table == TBL_ADJ)
  `TB_FLIP(dut.u_rpf.u_root4.u_ram.u_ram, flip_table == TBL_RPF_ROOT4)
  `TB_FLIP(dut.u_rpf.u_root6.u_ram.u_ram, flip_table == TBL_RPF_ROOT6)
  `TB_FLIP(dut.u_rpf.u_map.u_ram.u_ram, flip_table == TBL_RPF_MAP)
  `TB_FLIP(dut.u_rpf.u_set.u_ram.u_ram, flip_table == TBL_RPF_SET)
  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair_flip
    `TB_FLIP(dut.u_fib.u_pair.g_copy[copy].u_table.u_ram.u_ram,
             flip_table == TBL_PAIR && flip_copy == copy)
  end
  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_flip
    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_flip
      `TB_FLIP(dut.g_col[col].u_column.g_bank[bank].u_bank.u_ram,
               flip_table == table_e'(int'(TBL_COL1) + col) && (flip_addr >> col_rows(col)) == bank)
    end
  end
`endif

  // Phases

  // The sequence acts just after a rising edge, away from the driver and the monitor
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  task automatic feed(int unsigned count, int unsigned wave_percent);
    repeat (count) begin
      step();
      if (op_queue.size() < 8) begin
        if (waves_on && chance(wave_percent)) queue_wave();
        else queue_ordinary();
      end
    end
  endtask

  // Until every operation is taken and performed, with no keys in the way
  task automatic drain();
    traffic_on = 1'b0;
    while (op_queue.size() > 0 || op_valid_q || read_expect.size() > 0) step();
    run_cycles(300);
  endtask

  task automatic wait_init(longint unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!init_done) begin
      step();
      if (cycle - start > limit) begin
        fail("init done never rose");
        break;
      end
    end
  endtask

  // Every counter read sent once and every stash write performed, at a point with nothing in flight
  function automatic void check_counts();
    if (count_requests != count_reads)
      fail($sformatf("%0d counter requests for %0d counter reads", count_requests, count_reads));
    if (stash_ops != stash_writes)
      fail($sformatf("%0d stash operations performed for %0d taken", stash_ops, stash_writes));
  endfunction

  function automatic void reset_model();
    count_reads_total += count_reads;
    stash_ops_total += stash_ops;
    quad_expect = {};
    expect_counters.delete();
    answer_counters.delete();
    count_reads = 0;
    count_requests = 0;
    stash_writes = 0;
    stash_ops = 0;
    versions = {};
    latest.delete();
    op_queue = {};
    read_expect = {};
    ecc_expect = {};
    epoch = 0;
    groups_sent = 0;
    wave_issuing = 1'b0;
    clear_rings();
  endfunction

  task automatic probe(table_e table_id, int unsigned copy, int unsigned addr, logic sbe,
                       logic dbe);
    int unsigned port;
    case (table_id)
      TBL_VRF_BIND: port = P_VRF_BIND;
      TBL_ROOT4: port = P_ROOT4;
      TBL_ROOT6: port = P_ROOT6;
      TBL_PATH: port = P_PATH;
      TBL_GROUP: port = P_GROUP;
      TBL_MEMBER: port = P_MEMBER + copy;
      TBL_PAIR: port = P_PAIR + copy;
      TBL_ADJ: port = P_ADJ;
      TBL_EM: port = P_EM + addr / (1 << 14);
      TBL_ACL_RULE: port = P_RULE + copy;
      TBL_RPF_ROOT4: port = P_RPF_ROOT4;
      TBL_RPF_ROOT6: port = P_RPF_ROOT6;
      TBL_RPF_MAP: port = P_RPF_MAP;
      TBL_RPF_SET: port = P_RPF_SET;
      default: port = owner_port(probe_owner, col_of(table_id));
    endcase
    probe_port = port;
    probe_addr = 16'(table_id == TBL_EM ? addr % table_words(TBL_EM) : addr);
    probe_sbe = sbe;
    probe_dbe = dbe;
    probe_pending = 1'b1;
    run_cycles(60);
    probe_sbe = 1'b0;
    probe_dbe = 1'b0;
  endtask

  task automatic read_op(table_e table_id, int unsigned addr, logic sbe, logic dbe);
    read_flags_sbe = sbe;
    read_flags_dbe = dbe;
    op_queue.push_back(make_op(OP_READ, table_id, addr, '0, 0));
    while (op_queue.size() > 0 || op_valid_q) step();
    read_flags_sbe = 1'b0;
    read_flags_dbe = 1'b0;
    while (read_expect.size() > 0) step();
    run_cycles(8);
  endtask

  task automatic inject(table_e table_id, int unsigned copy, int unsigned addr,
                        int unsigned bits[$]);
    flip_table = table_id;
    flip_copy  = copy;
    flip_addr  = addr;
    flip_bits  = bits;
    ->flip_event;
    #1;
  endtask

  // One table word through a clean read, a single error in a data bit and in a check bit, and
  // a double error, each undone by flipping again, then an error cleared by a rewrite. Reads
  // of the pair table go to copy 0, so an error in another copy stays out of them.
  task automatic error_walk(table_e table_id, int unsigned copy, int unsigned addr);
    int unsigned width;
    int unsigned data_bit;
    logic own_copy;
    width = table_bits(table_id);
    data_bit = rand_below(width);
    own_copy = !(table_id inside {TBL_PAIR, TBL_MEMBER, TBL_ACL_RULE}) || copy == 0;
    op_queue.push_back(make_op(OP_WRITE, table_id, addr, rand_word() & width_mask(table_id), 0));
    drain();
    probe(table_id, copy, addr, 1'b0, 1'b0);

    inject(table_id, copy, addr, '{data_bit});
    probe(table_id, copy, addr, 1'b1, 1'b0);
    read_op(table_id, addr, own_copy, 1'b0);
    inject(table_id, copy, addr, '{data_bit});
    probe(table_id, copy, addr, 1'b0, 1'b0);

    inject(table_id, copy, addr, '{width});
    probe(table_id, copy, addr, 1'b1, 1'b0);
    read_op(table_id, addr, own_copy, 1'b0);
    inject(table_id, copy, addr, '{width});

    inject(table_id, copy, addr, '{0, 1});
    probe(table_id, copy, addr, 1'b0, 1'b1);
    read_op(table_id, addr, 1'b0, own_copy);
    inject(table_id, copy, addr, '{0, 1});
    probe(table_id, copy, addr, 1'b0, 1'b0);

    inject(table_id, copy, addr, '{data_bit});
    op_queue.push_back(make_op(OP_WRITE, table_id, addr, rand_word() & width_mask(table_id), 0));
    drain();
    probe(table_id, copy, addr, 1'b0, 1'b0);
    read_op(table_id, addr, 1'b0, 1'b0);
  endtask

  // Carve word of one column, the given bank to `owner` and the others at random
  function automatic word_t carve_with(int unsigned bank, int unsigned owner);
    word_t value;
    value = '0;
    for (int unsigned index = 0; index < NUM_BANKS; index++)
      value[2*index+:2] = 2'(index == bank ? owner : rand_below(4));
    return value;
  endfunction

  task automatic set_carve(int unsigned col, word_t value);
    op_queue.push_back(make_op(OP_WRITE, TBL_CARVE, col, value, 0));
    drain();
  endtask

  // Read of a word by a port that does not own its bank, which must see zeros without flags
  task automatic probe_foreign(table_e table_id, int unsigned owner, int unsigned addr);
    probe_owner = owner;
    probe_zero  = 1'b1;
    probe(table_id, 0, addr, 1'b0, 1'b0);
    probe_zero = 1'b0;
  endtask

  // Error walk of a column word through the port of `owner`, then the same word with a double
  // error read by the two other ports and with the bank given to none
  task automatic col_error_walk(table_e table_id, int unsigned owner, int unsigned addr);
    int unsigned col;
    int unsigned bank;
    col  = col_of(table_id);
    bank = addr >> col_rows(col);
    set_carve(col, carve_with(bank, owner));
    probe_owner = owner;
    error_walk(table_id, 0, addr);

    inject(table_id, 0, addr, '{2, 5});
    for (int unsigned other = 0; other < 3; other++)
      if (other != owner) probe_foreign(table_id, other, addr);
    set_carve(col, carve_with(bank, 3));
    for (int unsigned other = 0; other < 3; other++) probe_foreign(table_id, other, addr);
    set_carve(col, carve_with(bank, owner));
    probe_owner = owner;
    probe(table_id, 0, addr, 1'b0, 1'b1);
    inject(table_id, 0, addr, '{2, 5});
    probe(table_id, 0, addr, 1'b0, 1'b0);
    probe_owner = 0;
    set_carve(col, '0);
  endtask

  // Reads of several ports in one cycle with errors in some of them. The counts cover every
  // read and the report names the first uncorrectable one in the report order, else the first
  // corrected one. A port reading a bad word in a bank it does not own adds nothing.
  typedef struct {
    int unsigned port;
    table_e table_id;
    int unsigned copy;
    int unsigned word;
    logic [15:0] addr;
    int unsigned kind;
  } group_read_t;

  function automatic int unsigned port_copy(int unsigned port);
    if (port >= P_MEMBER && port < P_PAIR) return port - P_MEMBER;
    if (port >= P_PAIR && port < P_ADJ) return port - P_PAIR;
    if (port >= P_RULE && port < P_RPF_ROOT4) return port - P_RULE;
    return 0;
  endfunction

  task automatic group_flips(group_read_t reads[$]);
    foreach (reads[index]) begin
      if (reads[index].kind == 1)
        inject(reads[index].table_id, reads[index].copy, reads[index].word, '{7});
      if (reads[index].kind == 2)
        inject(reads[index].table_id, reads[index].copy, reads[index].word, '{0, 1});
    end
  endtask

  task automatic report_order_round();
    group_read_t reads[$];
    group_read_t item;
    int unsigned owners[NUM_COLS][4];
    int unsigned rpf_ports[$];
    int unsigned count;
    int unsigned port;
    int unsigned col;
    int unsigned rows;
    logic used[NUM_PORTS_TB];
    word_t value;

    // Every column gets one bank per owner
    for (col = 0; col < NUM_COLS; col++) begin
      int unsigned order[4] = '{0, 1, 2, 3};
      value = '0;
      for (int unsigned index = 3; index > 0; index--) begin
        int unsigned pick;
        int unsigned held;
        pick = rand_below(index + 1);
        held = order[index];
        order[index] = order[pick];
        order[pick] = held;
      end
      for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
        owners[col][order[bank]] = bank;
        value[2*bank+:2] = 2'(order[bank]);
      end
      op_queue.push_back(make_op(OP_WRITE, TBL_CARVE, col, value, 0));
    end

    // A reverse-path read in every round, and up to five others
    foreach (used[index]) used[index] = 1'b0;
    rpf_ports = '{P_RPF_ROOT4, P_RPF_ROOT6, P_RPF_MAP, P_RPF_SET};
    rpf_ports.push_back(P_RPF + rand_below(NUM_COLS));
    count = 2 + rand_below(5);
    while (reads.size() < count) begin
      port = reads.size() == 0 ? rpf_ports[rand_below(rpf_ports.size())] :
          rand_below(NUM_PORTS_TB);
      if (used[port]) continue;
      used[port] = 1'b1;
      item.port = port;
      item.table_id = port_table(port);
      item.copy = port_copy(port);
      if (is_col_port(port)) begin
        col = col_of(item.table_id);
        rows = col_rows(col);
        item.word = (owners[col][port_owner(port)] << rows) | rand_below(1 << rows);
        item.addr = 16'(item.word);
      end else if (item.table_id == TBL_EM) begin
        item.addr = 16'(rand_below(table_words(TBL_EM)));
        item.word = em_addr(port - P_EM, item.addr);
      end else begin
        item.word = rand_below(table_words(item.table_id));
        item.addr = 16'(item.word);
      end
      item.kind = (reads.size() == 0) ? 1 + rand_below(2) : rand_below(3);
      reads.push_back(item);
    end
    foreach (reads[index])
      op_queue.push_back(make_op(OP_WRITE, reads[index].table_id, reads[index].word,
                                 rand_word() & width_mask(reads[index].table_id), 0));
    drain();
    group_flips(reads);

    // Bad column words read again by a port that does not own their bank
    count = reads.size();
    for (int unsigned index = 0; index < count; index++) begin
      if (!is_col_port(reads[index].port) || reads[index].kind == 0 || !chance(60)) continue;
      col = col_of(reads[index].table_id);
      port = owner_port((port_owner(reads[index].port) + 1 + rand_below(2)) % 3, col);
      if (used[port]) continue;
      used[port] = 1'b1;
      item = reads[index];
      item.port = port;
      item.kind = 3;
      reads.push_back(item);
    end

    foreach (reads[index]) begin
      port = reads[index].port;
      group_probe[port] = 1'b1;
      group_sbe[port] = reads[index].kind == 1;
      group_dbe[port] = reads[index].kind == 2;
      group_zero[port] = reads[index].kind == 3;
      schedule_read(port, int'(cycle) + 3, reads[index].addr, epoch, 1'b1);
    end
    run_cycles(12);
    foreach (group_probe[index]) group_probe[index] = 1'b0;
    reads = reads[0:count-1];
    group_flips(reads);
    order_rounds++;
  endtask

  task automatic report_order();
    for (int unsigned round = 0; round < 60; round++) report_order_round();
    op_queue.push_back(make_op(OP_FILL, TBL_CARVE, 0, '0, NUM_COLS - 1));
    drain();
  endtask

  // Every RPF table reads zero after the clear, by key and indirectly
  task automatic rpf_clear_check();
    table_e tables[4] = '{TBL_RPF_ROOT4, TBL_RPF_ROOT6, TBL_RPF_MAP, TBL_RPF_SET};
    int unsigned ports[4] = '{P_RPF_ROOT4, P_RPF_ROOT6, P_RPF_MAP, P_RPF_SET};
    int unsigned keys_before[4];
    int unsigned reads_before[4];
    int unsigned addr;
    foreach (tables[index]) begin
      keys_before[index] = table_key_checks[tables[index]];
      reads_before[index] = table_read_checks[tables[index]];
      for (int unsigned count = 0; count < 8; count++) begin
        addr = count == 0 ? table_words(tables[index]) - 1 : rand_below(table_words(tables[index]));
        if (newest(tables[index], addr) != '0) fail("RPF clear check after writes");
        op_queue.push_back(make_op(OP_READ, tables[index], addr, '0, 0));
        schedule_read(ports[index], int'(cycle) + 2 + count, 16'(addr), epoch, 1'b0);
      end
    end
    drain();
    foreach (tables[index]) begin
      if (table_key_checks[tables[index]] != keys_before[index] + 8 ||
          table_read_checks[tables[index]] != reads_before[index] + 8)
        fail($sformatf("table %0d: clear not seen by every read", tables[index]));
      else clear_checks += 16;
    end
  endtask

  // Quad read of one word in table `table_index`, the other slots at random
  task automatic quad_read(int unsigned table_index, int unsigned addr, logic sbe, logic dbe);
    op_t item;
    item = make_quad();
    item.data[16*table_index+:16] = 16'(addr % table_words(TBL_EM));
    quad_flags_sbe = '0;
    quad_flags_dbe = '0;
    quad_flags_sbe[table_index] = sbe;
    quad_flags_dbe[table_index] = dbe;
    op_queue.push_back(item);
    while (op_queue.size() > 0 || op_valid_q) step();
    quad_flags_sbe = '0;
    quad_flags_dbe = '0;
    while (quad_expect.size() > 0) step();
    run_cycles(8);
  endtask

  // The quad path sees the same errors as the key and indirect reads
  task automatic quad_error_walk(int unsigned table_index);
    int unsigned addr;
    int unsigned data_bit;
    addr = em_addr(table_index, rand_below(table_words(TBL_EM)));
    data_bit = rand_below(EM_ENTRY_W);
    op_queue.push_back(make_op(OP_WRITE, TBL_EM, addr, rand_word() & width_mask(TBL_EM), 0));
    drain();
    quad_read(table_index, addr, 1'b0, 1'b0);
    inject(TBL_EM, 0, addr, '{data_bit});
    quad_read(table_index, addr, 1'b1, 1'b0);
    inject(TBL_EM, 0, addr, '{data_bit});
    inject(TBL_EM, 0, addr, '{3, 9});
    quad_read(table_index, addr, 1'b0, 1'b1);
    inject(TBL_EM, 0, addr, '{3, 9});
    quad_read(table_index, addr, 1'b0, 1'b0);
  endtask

  // Flips of the slots of a quad read, made and undone the same way
  task automatic quad_flips(int unsigned index[NUM_EM_TABLES],
                            int unsigned data_bit[NUM_EM_TABLES],
                            logic [NUM_EM_TABLES-1:0] sbe_flags,
                            logic [NUM_EM_TABLES-1:0] dbe_flags);
    for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
      if (sbe_flags[table_index])
        inject(TBL_EM, 0, em_addr(table_index, index[table_index]), '{data_bit[table_index]});
      if (dbe_flags[table_index])
        inject(TBL_EM, 0, em_addr(table_index, index[table_index]), '{3, 9});
    end
  endtask

  // Errors in several slots of one quad read are all counted in one cycle
  task automatic quad_multi_error();
    op_t item;
    int unsigned index[NUM_EM_TABLES];
    int unsigned data_bit[NUM_EM_TABLES];
    int unsigned errors_made;
    logic [NUM_EM_TABLES-1:0] sbe_flags;
    logic [NUM_EM_TABLES-1:0] dbe_flags;
    errors_made = 0;
    while (errors_made < 2) begin
      sbe_flags = '0;
      dbe_flags = '0;
      errors_made = 0;
      for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
        case (rand_below(3))
          0: ;
          1: sbe_flags[table_index] = 1'b1;
          default: dbe_flags[table_index] = 1'b1;
        endcase
        if (sbe_flags[table_index] || dbe_flags[table_index]) errors_made++;
      end
    end
    item = make_quad();
    for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
      index[table_index] = rand_below(table_words(TBL_EM));
      data_bit[table_index] = rand_below(EM_ENTRY_W);
      item.data[16*table_index+:16] = 16'(index[table_index]);
      op_queue.push_back(make_op(OP_WRITE, TBL_EM, em_addr(table_index, index[table_index]),
                                 rand_word() & width_mask(TBL_EM), 0));
    end
    drain();
    quad_flips(index, data_bit, sbe_flags, dbe_flags);
    quad_flags_sbe = sbe_flags;
    quad_flags_dbe = dbe_flags;
    op_queue.push_back(item);
    while (op_queue.size() > 0 || op_valid_q) step();
    quad_flags_sbe = '0;
    quad_flags_dbe = '0;
    while (quad_expect.size() > 0) step();
    run_cycles(8);
    quad_flips(index, data_bit, sbe_flags, dbe_flags);
  endtask

  // Profile word 3, the single-word groups at other addresses, and reads past the depth of
  // the register tables, all under keys
  task automatic register_aliases();
    op_t    writes[$];
    op_t    item;
    word_t  value;
    table_e table_id;
    int unsigned addr;
    table_e single[2] = '{TBL_RESULT_CFG, TBL_FRR_CFG};
    table_e wrapping[5] = '{TBL_PORT_BIND, TBL_PROFILE, TBL_CARVE, TBL_STASH, TBL_ACL_ROOT};

    drain();
    traffic_on = 1'b1;
    waves_on = 1'b1;
    key_percent = 70;
    port_percent = 30;
    op_percent = 70;

    // Every profile gets words 0 to 2, then its word 3 is written, wave-written and read
    for (int unsigned word = 0; word < NUM_PROFILES * 4; word++)
      if (word % 4 != 3) op_queue.push_back(make_op(OP_WRITE, TBL_PROFILE, word, marked_word(), 0));
    for (int unsigned profile = 0; profile < NUM_PROFILES; profile++) begin
      addr = profile * 4 + 3;
      op_queue.push_back(make_op(OP_WRITE, TBL_PROFILE, addr, marked_word(), 0));
      writes = {};
      writes.push_back(make_op(OP_WRITE, TBL_PROFILE, addr, marked_word(), 0));
      push_wave(writes);
      op_queue.push_back(make_op(OP_READ, TBL_PROFILE, addr, '0, 0));
      op_queue.push_back(make_op(OP_READ, TBL_PROFILE, alias_addr(TBL_PROFILE, addr), '0, 0));
    end
    for (int unsigned word = 0; word < NUM_PROFILES * 4; word++)
      op_queue.push_back(make_op(OP_READ, TBL_PROFILE, word, '0, 0));
    while (op_queue.size() > 0 || op_valid_q || read_expect.size() > 0) step();

    // Single-word groups at address 1 and beyond, each write changing the word
    foreach (single[index]) begin
      table_id = single[index];
      value = newest(table_id, 0);
      for (int unsigned round = 0; round < 4; round++) begin
        value ^= word_t'(1 + rand_below((1 << table_bits(table_id)) - 1));
        addr = round == 0 ? 1 : alias_addr(table_id, 0);
        item = make_op(OP_WRITE, table_id, addr, value, 0);
        if (round % 2 == 1) begin
          writes = {};
          writes.push_back(item);
          push_wave(writes);
        end else begin
          op_queue.push_back(item);
        end
        op_queue.push_back(make_op(OP_READ, table_id, 0, '0, 0));
        op_queue.push_back(make_op(OP_READ, table_id, 1, '0, 0));
        op_queue.push_back(make_op(OP_READ, table_id, alias_addr(table_id, 0), '0, 0));
      end
    end

    // Reads past the depth of words just written, the top of the address field among them
    foreach (wrapping[index]) begin
      table_id = wrapping[index];
      for (int unsigned count = 0; count < 4; count++) begin
        addr = pick_addr(table_id, 50);
        op_queue.push_back(make_op(OP_WRITE, table_id, addr, marked_word(), 0));
        op_queue.push_back(make_op(OP_READ, table_id, alias_addr(table_id, addr), '0, 0));
      end
      op_queue.push_back(make_op(OP_READ, table_id, (1 << ADDR_W) - 1, '0, 0));
    end
    op_queue.push_back(make_op(OP_WRITE, TBL_PORT_BIND, 44, marked_word(), 0));
    op_queue.push_back(make_op(OP_READ, TBL_PORT_BIND, 300, '0, 0));
    op_queue.push_back(make_op(OP_WRITE, TBL_ACL_ROOT, 1, marked_word(), 0));
    op_queue.push_back(make_op(OP_READ, TBL_ACL_ROOT, 17, '0, 0));
    drain();
  endtask

  task automatic wait_passes(int unsigned count, longint unsigned limit);
    int unsigned target;
    longint unsigned start;
    target = scrub_passes + count;
    start  = cycle;
    while (scrub_passes < target) begin
      step();
      if (cycle - start > limit) begin
        fail("scrub pass never completed");
        break;
      end
    end
  endtask

  // Scrubbing under keys, waves and operations, with no errors to find. The walk takes at least
  // five cycles a word, so the build with error phases runs one pass here.
  task automatic scrub_clean();
    longint unsigned start;
    int unsigned target;
    scrub_interval = 16'd1;
    traffic_on = 1'b1;
    waves_on = 1'b1;
    key_percent = 60;
    port_percent = 50;
    op_percent = 70;
    target = scrub_passes + CLEAN_PASSES;
    start = cycle;
    while (scrub_passes < target && cycle - start < CLEAN_PASSES * 11 * longint'(pass_length())) feed(100, 25);
    if (scrub_passes < target) fail("scrub passes under traffic never completed");
    scrub_interval = '0;
    drain();
  endtask

  typedef struct {
    table_e      table_id;
    int unsigned copy;
    int unsigned addr;
  } scrub_word_t;

  // Single errors in words of several RAMs and a double error in one. Each single error is
  // reported once and repaired, the double error is reported on every pass and stays.
  task automatic scrub_errors();
    scrub_word_t words[$];
    scrub_word_t bad;
    traffic_on = 1'b0;
    waves_on   = 1'b0;
    words.push_back('{TBL_VRF_BIND, 0, rand_below(4096)});
    words.push_back('{TBL_COL5, 0, rand_below(table_words(TBL_COL5))});
    words.push_back('{TBL_MEMBER, MEMBER_COPIES - 1, rand_below(table_words(TBL_MEMBER))});
    words.push_back('{TBL_PAIR, PAIR_COPIES - 1, rand_below(table_words(TBL_PAIR))});
    words.push_back('{TBL_EM, 0, em_addr(rand_below(NUM_EM_TABLES), rand_below(256))});
    words.push_back('{TBL_ACL_RULE, ACL_RULE_COPIES - 1, rand_below(table_words(TBL_ACL_RULE))});
    words.push_back('{TBL_RPF_ROOT4, 0, rand_below(4096)});
    words.push_back('{TBL_RPF_ROOT6, 0, rand_below(4096)});
    words.push_back('{TBL_RPF_MAP, 0, rand_below(table_words(TBL_RPF_MAP))});
    words.push_back('{TBL_RPF_SET, 0, rand_below(table_words(TBL_RPF_SET))});
    bad = '{TBL_PATH, 0, rand_below(table_words(TBL_PATH))};
    foreach (words[index])
      op_queue.push_back(make_op(
                         OP_WRITE,
                         words[index].table_id,
                         words[index].addr,
                         rand_word() & width_mask(
                             words[index].table_id
                         ),
                         0
                         ));
    op_queue.push_back(
        make_op(OP_WRITE, bad.table_id, bad.addr, rand_word() & width_mask(bad.table_id), 0));
    drain();
    scrub_words.delete();
    foreach (words[index]) begin
      inject(words[index].table_id, words[index].copy, words[index].addr,
             '{rand_below(table_bits(words[index].table_id))});
      scrub_words[word_key(words[index].table_id, words[index].addr)] = 0;
    end
    inject(bad.table_id, bad.copy, bad.addr, '{0, 9});
    scrub_words[word_key(bad.table_id, bad.addr)] = -1;

    scrub_phase = 1'b1;
    scrub_interval = 16'd2;
    wait_passes(2, 11 * longint'(pass_length()));
    scrub_interval = '0;
    run_cycles(20);
    scrub_phase = 1'b0;

    foreach (words[index]) begin
      if (scrub_words[word_key(words[index].table_id, words[index].addr)] != 1)
        fail($sformatf(
             "single error in table %0d word %h reported %0d times, want once",
             words[index].table_id,
             words[index].addr,
             scrub_words[word_key(
                 words[index].table_id, words[index].addr
             )]
             ));
      probe(words[index].table_id, words[index].copy, words[index].addr, 1'b0, 1'b0);
    end
    if (scrub_words[word_key(bad.table_id, bad.addr)] != -3)
      fail($sformatf(
           "double error reported %0d times in two passes",
           -1 - scrub_words[word_key(
               bad.table_id, bad.addr
           )]
           ));
    probe(bad.table_id, bad.copy, bad.addr, 1'b0, 1'b1);
    read_op(bad.table_id, bad.addr, 1'b0, 1'b1);

    // Software repairs it
    op_queue.push_back(
        make_op(OP_WRITE, bad.table_id, bad.addr, rand_word() & width_mask(bad.table_id), 0));
    drain();
    probe(bad.table_id, bad.copy, bad.addr, 1'b0, 1'b0);
  endtask

  // Writes to words with a single error that land between their scrub read and the write-back,
  // and writes to clean words of the same RAM that keep its pending register busy when a
  // write-back is due. The newer writes must survive, and one pass must leave every bad word
  // clean. Reads of clean words in the same window leave other data on the RAM's output, which
  // the write-back must not take.
  localparam int unsigned RACE_TABLE = 2;
  localparam int unsigned RACE_SPACING = 3;

  int unsigned write_back_waits;
  logic        write_back_waited;

  always @(negedge clk) begin
    int unsigned word;
    if (rst_n && dut.op_write[TGT_EM_FIRST+RACE_TABLE] && dut.u_scrub.busy_q
        && int'(dut.u_scrub.target_q) == TGT_EM_FIRST + RACE_TABLE) begin
      word = int'(dut.u_em.g_copy[RACE_TABLE].u_table.u_ram.ram_addr);
      if (word == int'(dut.u_scrub.word_q) && word % RACE_SPACING == 0) race_hits++;
    end
    if (rst_n && dut.op_read[TGT_EM_FIRST+RACE_TABLE] && dut.u_scrub.busy_q
        && int'(dut.u_scrub.target_q) == TGT_EM_FIRST + RACE_TABLE
        && int'(dut.u_scrub.word_q) % RACE_SPACING == 0) begin
      word = int'(dut.u_em.g_copy[RACE_TABLE].u_table.u_ram.ram_addr);
      if (word != int'(dut.u_scrub.word_q)) race_reads++;
    end
    if (rst_n && dut.u_scrub.held_q && !dut.u_scrub.offer && !write_back_waited)
      write_back_waits++;
    write_back_waited = rst_n && dut.u_scrub.held_q;
  end

  task automatic scrub_race();
    int unsigned words;
    int unsigned clean;
    longint unsigned start;
    int key;
    words = table_words(TBL_EM);
    traffic_on = 1'b0;
    waves_on = 1'b0;
    op_percent = 100;
    for (int unsigned index = 0; index < words; index++)
      op_queue.push_back(
          make_op(OP_WRITE, TBL_EM, em_addr(RACE_TABLE, index), rand_word() & width_mask(TBL_EM), 0
          ));
    drain();
    scrub_words.delete();
    for (int unsigned index = 0; index < words; index += RACE_SPACING) begin
      inject(TBL_EM, 0, em_addr(RACE_TABLE, index), '{rand_below(EM_ENTRY_W)});
      scrub_words[word_key(TBL_EM, em_addr(RACE_TABLE, index))] = 0;
    end

    scrub_phase = 1'b1;
    scrub_interval = 16'd1;
    start = cycle;
    while (int'(dut.u_scrub.target_q) != TGT_EM_FIRST + RACE_TABLE && cycle - start < 100_000)
      step();
    while (int'(dut.u_scrub.target_q) == TGT_EM_FIRST + RACE_TABLE) begin
      if (op_queue.size() == 0 && !op_valid_q) begin
        if (dut.u_scrub.busy_q && int'(dut.u_scrub.word_q) % RACE_SPACING == 0 && chance(40)) begin
          op_queue.push_back(make_op(OP_WRITE, TBL_EM, em_addr(RACE_TABLE, int'(dut.u_scrub.word_q)),
                                     rand_word() & width_mask(TBL_EM), 0));
        end else if (chance(60)) begin
          clean = rand_below(words);
          if (clean % RACE_SPACING == 0) clean = (clean == 0) ? 1 : clean - 1;
          if (chance(50))
            op_queue.push_back(make_op(OP_READ, TBL_EM, em_addr(RACE_TABLE, clean), '0, 0));
          else
            op_queue.push_back(make_op(OP_WRITE, TBL_EM, em_addr(RACE_TABLE, clean),
                                       rand_word() & width_mask(TBL_EM), 0));
        end
      end
      step();
    end
    // The rest of this pass and one more find none of the bad words again
    wait_passes(2, 22 * longint'(pass_length()));
    scrub_interval = '0;
    drain();
    scrub_phase = 1'b0;

    for (int unsigned index = 0; index < words; index += RACE_SPACING) begin
      key = word_key(TBL_EM, em_addr(RACE_TABLE, index));
      if (scrub_words[key] > 1)
        fail($sformatf("race word %0d reported %0d times, want at most once", index,
                       scrub_words[key]));
    end
    for (int unsigned index = 0; index < words; index++)
      read_op(TBL_EM, em_addr(RACE_TABLE, index), 1'b0, 1'b0);
  endtask

  // Wave writes to exact-match words with a single error, each queued when the scrubber reads
  // its word. A wave that lands before the check must cancel the write-back, and one that is
  // held behind the write-back overwrites it, so the wave's data must survive either way.
  localparam int unsigned WAVE_RACE_WORDS = 48;

  int unsigned wave_race_cancels;

  always @(negedge clk) begin
    if (rst_n && dut.u_em.g_copy[RACE_TABLE].u_table.u_ram.scrub_load
        && dut.u_em.g_copy[RACE_TABLE].u_table.u_ram.scrub_stale_q)
      wave_race_cancels++;
  end

  task automatic case_scrub_wave();
    longint unsigned start;
    int last;
    traffic_on = 1'b0;
    waves_on = 1'b0;
    op_percent = 100;
    wave_race_cancels = 0;
    for (int unsigned index = 0; index < WAVE_RACE_WORDS; index++)
      op_queue.push_back(
          make_op(OP_WRITE, TBL_EM, em_addr(RACE_TABLE, index), rand_word() & width_mask(TBL_EM), 0
          ));
    drain();
    scrub_words.delete();
    for (int unsigned index = 0; index < WAVE_RACE_WORDS; index++) begin
      inject(TBL_EM, 0, em_addr(RACE_TABLE, index), '{rand_below(EM_ENTRY_W)});
      scrub_words[word_key(TBL_EM, em_addr(RACE_TABLE, index))] = 0;
    end

    scrub_phase = 1'b1;
    scrub_interval = 16'd1;
    waves_on = 1'b1;
    start = cycle;
    while (int'(dut.u_scrub.target_q) != TGT_EM_FIRST + RACE_TABLE && cycle - start < 200_000)
      step();
    last = -1;
    while (int'(dut.u_scrub.target_q) == TGT_EM_FIRST + RACE_TABLE &&
           int'(dut.u_scrub.word_q) < WAVE_RACE_WORDS) begin
      if (dut.u_scrub.busy_q && int'(dut.u_scrub.word_q) != last) begin
        op_t writes[$];
        last = int'(dut.u_scrub.word_q);
        writes.push_back(make_op(OP_WRITE, TBL_EM, em_addr(RACE_TABLE, last),
                                 rand_word() & width_mask(TBL_EM), 0));
        push_wave(writes);
      end
      step();
    end
    scrub_interval = '0;
    drain();
    scrub_phase = 1'b0;
    waves_on = 1'b0;

    if (last != WAVE_RACE_WORDS - 1) fail("the scrub walk never reached the wave race words");
    $display("table_mem: %0d write-backs cancelled by a wave write", wave_race_cancels);
    if (wave_race_cancels == 0) fail("no wave write landed between a scrub read and its check");
    for (int unsigned index = 0; index < WAVE_RACE_WORDS; index++)
      read_op(TBL_EM, em_addr(RACE_TABLE, index), 1'b0, 1'b0);
  endtask

  // Scrub reads since the last pass pulse, and the count of each finished pass
  int unsigned scrub_reads;
  int unsigned pass_reads[$];

  // The walk starts over in the cycle of the pass pulse, so a read made then opens the next pass
  always @(negedge clk) begin
    if (!rst_n) begin
      scrub_reads = 0;
    end else if (scrub_pass) begin
      pass_reads.push_back(scrub_reads);
      scrub_reads = dut.u_scrub.started ? 1 : 0;
    end else if (dut.u_scrub.started) begin
      scrub_reads++;
    end
  end

  // Words of one pass over every scrubbed RAM
  function automatic int unsigned pass_length();
    int unsigned total;
    total = table_words(TBL_VRF_BIND) + table_words(TBL_ROOT4) + table_words(TBL_ROOT6);
    for (int unsigned col = 0; col < NUM_COLS; col++)
      total += table_words(table_e'(int'(TBL_COL1) + col));
    total += table_words(TBL_PATH) + table_words(TBL_GROUP);
    total += MEMBER_COPIES * table_words(TBL_MEMBER) + PAIR_COPIES * table_words(TBL_PAIR);
    total += table_words(TBL_ADJ) + NUM_EM_TABLES * table_words(TBL_EM);
    total += ACL_RULE_COPIES * table_words(TBL_ACL_RULE);
    total += table_words(TBL_RPF_ROOT4) + table_words(TBL_RPF_ROOT6);
    total += table_words(TBL_RPF_MAP) + table_words(TBL_RPF_SET);
    return total;
  endfunction

  // One whole pass at the shortest interval and the start of the next, with single errors up to
  // the last word of the walk and a double error near its first. The pass is stopped halfway
  // for longer than the largest interval, and must go on from the same word.
  localparam int unsigned SCRUB_PAUSE = 70_000;

  task automatic case_scrub_pass();
    scrub_word_t words[$];
    scrub_word_t bad;
    int unsigned length;
    int unsigned reads_at_stop;
    longint unsigned start;

    traffic_on = 1'b0;
    waves_on = 1'b0;
    length = pass_length();
    words.push_back('{TBL_ROOT6, 0, rand_below(4096)});
    words.push_back('{TBL_COL8, 0, table_words(TBL_COL8) - 1});
    words.push_back('{TBL_MEMBER, MEMBER_COPIES - 1, rand_below(table_words(TBL_MEMBER))});
    words.push_back('{TBL_EM, 0, em_addr(NUM_EM_TABLES - 1, rand_below(table_words(TBL_EM)))});
    words.push_back('{TBL_ACL_RULE, ACL_RULE_COPIES - 1, table_words(TBL_ACL_RULE) - 1});
    words.push_back('{TBL_RPF_ROOT4, 0, 0});
    words.push_back('{TBL_RPF_ROOT6, 0, rand_below(4096)});
    words.push_back('{TBL_RPF_MAP, 0, rand_below(table_words(TBL_RPF_MAP))});
    words.push_back('{TBL_RPF_SET, 0, table_words(TBL_RPF_SET) - 1});
    bad = '{TBL_VRF_BIND, 0, 1 + rand_below(8)};

    // Known data, then the flips
    foreach (words[index])
      op_queue.push_back(make_op(OP_WRITE, words[index].table_id, words[index].addr,
                                 rand_word() & width_mask(words[index].table_id), 0));
    op_queue.push_back(
        make_op(OP_WRITE, bad.table_id, bad.addr, rand_word() & width_mask(bad.table_id), 0));
    drain();
    scrub_words.delete();
    scrub_log = {};
    foreach (words[index]) begin
      inject(words[index].table_id, words[index].copy, words[index].addr,
             '{rand_below(table_bits(words[index].table_id))});
      scrub_words[word_key(words[index].table_id, words[index].addr)] = 0;
    end
    inject(bad.table_id, bad.copy, bad.addr, '{2, 7});
    scrub_words[word_key(bad.table_id, bad.addr)] = -1;
    if (scrub_reads != 0 || pass_reads.size() != 0) fail("scrub reads before the interval was set");

    // First half of the pass. The interval is set just after a clock edge, so the monitor sees
    // the first read.
    step();
    scrub_phase = 1'b1;
    scrub_interval = 16'd1;
    start = cycle;
    while (scrub_reads < length / 2 && cycle - start < 10 * longint'(length)) step();

    // Pause
    scrub_interval = '0;
    step();
    reads_at_stop = scrub_reads;
    run_cycles(SCRUB_PAUSE);
    if (scrub_reads != reads_at_stop)
      fail($sformatf("%0d scrub reads while the interval was 0", scrub_reads - reads_at_stop));

    // Rest of the pass. The last read is more than the largest interval ago, so the next one is
    // due at once even at that interval.
    scrub_interval = 16'hFFFF;
    run_cycles(3);
    if (scrub_reads == reads_at_stop) fail("scrub walk did not resume at once");
    scrub_interval = 16'd1;
    wait_passes(1, 10 * longint'(length));
    if (pass_reads.size() != 1 || pass_reads[0] != length)
      fail($sformatf("scrub pass of %0d reads, want %0d", pass_reads.size() ? pass_reads[0] : 0,
                     length));

    // The walk starts over and finds the double error again
    start = cycle;
    while (scrub_words[word_key(bad.table_id, bad.addr)] != -3 && cycle - start < 1000) step();
    scrub_interval = '0;
    run_cycles(20);
    scrub_phase = 1'b0;

    // Corrected words rewritten, the uncorrectable one left
    foreach (words[index]) begin
      if (scrub_words[word_key(words[index].table_id, words[index].addr)] != 1)
        fail($sformatf("single error in table %0d word %h reported %0d times, want once",
                       words[index].table_id, words[index].addr,
                       scrub_words[word_key(words[index].table_id, words[index].addr)]));
      probe(words[index].table_id, words[index].copy, words[index].addr, 1'b0, 1'b0);
    end
    if (scrub_words[word_key(bad.table_id, bad.addr)] != -3)
      fail($sformatf("double error reported %0d times, want once in each pass",
                     -1 - scrub_words[word_key(bad.table_id, bad.addr)]));
    if (scrub_passes != 1) fail($sformatf("%0d scrub passes, want 1", scrub_passes));

    // Reports of the first pass in walk order, then the double error again
    if (scrub_log.size() != words.size() + 2) begin
      fail($sformatf("%0d scrub reports, want %0d", scrub_log.size(), words.size() + 2));
    end else begin
      for (int index = 1; index <= words.size(); index++)
        if (scrub_log[index] <= scrub_log[index-1])
          fail($sformatf("scrub report %0d out of walk order", index));
      if (scrub_log[words.size()+1] != walk_rank(bad.table_id, bad.addr))
        fail("second pass did not begin with the double error");
    end
    probe(bad.table_id, bad.copy, bad.addr, 1'b0, 1'b1);
    read_op(bad.table_id, bad.addr, 1'b0, 1'b1);

    // Software repairs it
    op_queue.push_back(
        make_op(OP_WRITE, bad.table_id, bad.addr, rand_word() & width_mask(bad.table_id), 0));
    drain();
    probe(bad.table_id, bad.copy, bad.addr, 1'b0, 1'b0);
    $display("table_mem: scrub pass of %0d reads, %0d scrub reports", pass_reads[0], scrub_reports);
  endtask

  // A commit write waits for its slot in one exact-match table while moves into that table and
  // into the others are queued behind it. Entry A moves from the old table into the held table,
  // and the next move overwrites A's old slot. Nothing behind the commit write may be performed
  // before it, and a key that looks up A must find it in every cycle.
  task automatic case_em_hold();
    int unsigned other_table;
    int unsigned wave_index;
    int unsigned other_index;
    int unsigned depth;
    op_t         commit_write;
    op_t         moves[$];
    longint unsigned held_from;

    depth = table_words(TBL_EM);
    traffic_on = 1'b0;
    waves_on = 1'b0;
    drain();

    hold_new_table = rand_below(NUM_EM_TABLES);
    hold_old_table = (hold_new_table + 1 + rand_below(NUM_EM_TABLES - 1)) % NUM_EM_TABLES;
    other_table = hold_new_table;
    while (other_table == hold_new_table || other_table == hold_old_table)
      other_table = rand_below(NUM_EM_TABLES);
    hold_new_index = rand_below(depth);
    hold_old_index = rand_below(depth);
    other_index = rand_below(depth);
    wave_index = (hold_new_index + 1 + rand_below(depth - 1)) % depth;
    hold_entry = rand_word() & width_mask(TBL_EM);

    // A in its old slot
    op_queue.push_back(make_op(OP_WRITE, TBL_EM, em_addr(hold_old_table, hold_old_index),
                               hold_entry, 0));
    drain();

    // The commit write, then the moves
    commit_write = make_op(OP_WRITE, TBL_EM, em_addr(hold_new_table, wave_index),
                           rand_word() & width_mask(TBL_EM), 0);
    commit_write.wave = 1'b1;
    commit_write.wave_last = 1'b1;
    moves.push_back(make_op(OP_WRITE, TBL_EM, em_addr(hold_new_table, hold_new_index),
                            hold_entry, 0));
    moves.push_back(make_op(OP_WRITE, TBL_EM, em_addr(hold_old_table, hold_old_index),
                            rand_word() & width_mask(TBL_EM), 0));
    moves.push_back(make_op(OP_WRITE, TBL_EM, em_addr(other_table, other_index),
                            rand_word() & width_mask(TBL_EM), 0));
    hold_order.delete();
    hold_done.delete();
    hold_order[int'(commit_write.addr)] = 0;
    foreach (moves[index]) hold_order[int'(moves[index].addr)] = index + 1;
    $display("table_mem: commit write held in table %0d, A moves from table %0d to table %0d",
             hold_new_table, hold_old_table, hold_new_table);

    hold_lookups = 0;
    hold_misses = 0;
    hold_watch = 1'b1;
    hold_lookup = 1'b1;
    run_cycles(20);
    op_queue.push_back(commit_write);
    foreach (moves[index]) op_queue.push_back(moves[index]);

    // The lane gives the wave no slot for a while
    held_from = cycle;
    while (cycle - held_from < 400) step();
    for (int order = 1; order <= moves.size(); order++) begin
      if (hold_done.exists(order))
        fail($sformatf("move %0d performed in cycle %0d while the commit write waited for its slot",
                       order, hold_done[order]));
    end
    if (!dut.u_em.wave_hold[hold_new_table])
      fail("the commit write was not waiting for its slot during the hold");

    waves_on = 1'b1;
    run_cycles(400);
    hold_lookup = 1'b0;
    drain();
    hold_watch = 1'b0;

    // Queue order from the bench's own list
    for (int order = 0; order <= moves.size(); order++) begin
      if (!hold_done.exists(order)) fail($sformatf("write %0d of the case never performed", order));
    end
    for (int order = 1; order <= moves.size(); order++) begin
      if (hold_done.exists(order) && hold_done.exists(order - 1) &&
          hold_done[order] < hold_done[order-1])
        fail($sformatf("write %0d performed before write %0d, queued ahead of it", order,
                       order - 1));
    end
    $display("table_mem: %0d lookups of the moving entry, %0d misses", hold_lookups, hold_misses);
    if (hold_misses != 0) fail($sformatf("%0d lookups missed the moving entry", hold_misses));
    if (hold_lookups < 200) fail("too few lookups of the moving entry");
  endtask

  initial begin
    int unsigned seed;
    longint unsigned reset_at;
    op_t first_op;

    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    rng_state = {32'h7AB1_E3E3, seed} ^ 64'h9E37_79B9_7F4A_7C15;
    alias_state = {seed, 32'h5BD1_E995} ^ 64'hD1B5_4A32_D192_ED03;
    $display("table_mem: seed %0d, TABLE_SHIFT %0d", seed, TABLE_SHIFT);

    cycle = 0;
    errors = 0;
    key_checks = 0;
    epoch_checks = 0;
    cfg_checks = 0;
    read_checks = 0;
    ecc_checks = 0;
    multi_reports = 0;
    waves_done = 0;
    fill_words = 0;
    em_key_checks = 0;
    beyond_reads = 0;
    beyond_writes = 0;
    foreach (owner_checks[port, owner]) owner_checks[port][owner] = 0;
    foreach (table_key_checks[index]) begin
      table_key_checks[index] = 0;
      table_epoch_checks[index] = 0;
      table_read_checks[index] = 0;
    end
    foreign_checks = 0;
    rpf_col_checks = 0;
    rpf_col_epoch_checks = 0;
    carve_epoch_checks = 0;
    order_rounds = 0;
    clear_checks = 0;
    quad_checks = 0;
    count_reads_total = 0;
    stash_ops_total = 0;
    quad_flags_sbe = '0;
    quad_flags_dbe = '0;
    scrub_phase = 1'b0;
    scrub_reports = 0;
    scrub_passes = 0;
    race_hits = 0;
    race_reads = 0;
    write_back_waits = 0;
    write_back_waited = 1'b0;
    stash_mirror = '0;
    traffic_on = 1'b0;
    waves_on = 1'b0;
    key_percent = 0;
    port_percent = 0;
    op_percent = 100;
    probe_pending = 1'b0;
    probe_owner = 0;
    probe_port = 0;
    probe_addr = '0;
    probe_sbe = 1'b0;
    probe_dbe = 1'b0;
    probe_zero = 1'b0;
    foreach (group_probe[index]) group_probe[index] = 1'b0;
    read_flags_sbe = 1'b0;
    read_flags_dbe = 1'b0;
    op_valid_q = 1'b0;
    op_data_q = '0;
    port_en = '0;
    port_addr = '0;
    prev_init_done = 1'b0;
    wave.slot = 1'b0;
    wave.index = '0;
    wave.last = 1'b0;
    wave.retire = 1'b0;
    wave.epoch = '0;
    lane_slot.slot = '0;
    scrub_interval = '0;
    hold_lookup = 1'b0;
    hold_watch = 1'b0;
    hold_new_table = 0;
    hold_new_index = 0;
    hold_old_table = 1;
    hold_old_index = 0;
    hold_entry = '0;
    foreach (hold_ring[index]) hold_ring[index] = 1'b0;
    reset_model();

    // Hot words that waves and keys favour
    foreach (op_tables[index]) begin
      for (int unsigned count = 0; count < 4; count++) begin
        if (op_tables[index] == TBL_PROFILE)
          hot[op_tables[index]].push_back(rand_below(16) * 4 + rand_below(3));
        else hot[op_tables[index]].push_back(pick_addr(op_tables[index], 0));
      end
    end
    hot[TBL_FRR_CFG].push_back(0);

    // Reset from a random state
    rst_n = 1'b0;
    run_cycles(5);
    rst_n = 1'b1;
    wait_init(4096 + 16 + 4);

    // Directed cases on their own
    if ($test$plusargs("case=em_hold")) begin
      case_em_hold();
      check_counts();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
    if ($test$plusargs("case=scrub_wave")) begin
      case_scrub_wave();
      check_counts();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
`ifndef SYNTHESIS
    if ($test$plusargs("case=scrub_pass")) begin
      case_scrub_pass();
      check_counts();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
      $finish;
    end
`endif

    // Clear after reset: every sampled word reads zero
    rpf_clear_check();
    traffic_on   = 1'b1;
    key_percent  = 90;
    port_percent = 80;
    run_cycles(600);
    for (int unsigned count = 0; count < 20; count++) begin
      table_e table_id;
      table_id = pick_table();
      op_queue.push_back(make_op(OP_READ, table_id, pick_addr(table_id, 0), '0, 0));
    end
    run_cycles(400);

    // Random traffic: shadow operations and waves under keys
    waves_on = 1'b1;
    key_percent = 70;
    port_percent = 60;
    op_percent = 70;
    feed(15000, 25);
    key_percent  = 95;
    port_percent = 90;
    feed(10000, 35);
    key_percent = 30;
    feed(5000, 20);

    // Errors, one word at a time
    drain();
`ifndef SYNTHESIS
    waves_on = 1'b0;
    op_queue.push_back(make_op(OP_FILL, TBL_CARVE, 0, '0, NUM_COLS - 1));
    drain();
    error_walk(TBL_VRF_BIND, 0, rand_below(4096));
    error_walk(TBL_ROOT4, 0, rand_below(4096));
    error_walk(TBL_ROOT6, 0, rand_below(4096));
    error_walk(TBL_COL3, 0, rand_below(table_words(TBL_COL3)));
    error_walk(TBL_COL8, 0, rand_below(table_words(TBL_COL8)));
    error_walk(TBL_PATH, 0, rand_below(table_words(TBL_PATH)));
    error_walk(TBL_GROUP, 0, rand_below(table_words(TBL_GROUP)));
    error_walk(TBL_MEMBER, 0, rand_below(table_words(TBL_MEMBER)));
    error_walk(TBL_PAIR, PAIR_COPIES - 1, rand_below(table_words(TBL_PAIR)));
    error_walk(TBL_ADJ, 0, rand_below(table_words(TBL_ADJ)));
    error_walk(TBL_MEMBER, 1, rand_below(table_words(TBL_MEMBER)));
    error_walk(TBL_ACL_RULE, 0, rand_below(table_words(TBL_ACL_RULE)));
    error_walk(TBL_ACL_RULE, 3, rand_below(table_words(TBL_ACL_RULE)));
    error_walk(TBL_RPF_ROOT4, 0, rand_below(4096));
    error_walk(TBL_RPF_ROOT6, 0, rand_below(4096));
    error_walk(TBL_RPF_MAP, 0, rand_below(table_words(TBL_RPF_MAP)));
    error_walk(TBL_RPF_SET, 0, rand_below(table_words(TBL_RPF_SET)));
    col_error_walk(TBL_COL2, 2, rand_below(table_words(TBL_COL2)));
    col_error_walk(TBL_COL7, 2, rand_below(table_words(TBL_COL7)));
    col_error_walk(TBL_COL4, 1, rand_below(table_words(TBL_COL4)));
    report_order();
    for (int unsigned table_index = 0; table_index < NUM_EM_TABLES; table_index++) begin
      error_walk(TBL_EM, 0, em_addr(table_index, rand_below(table_words(TBL_EM))));
      quad_error_walk(table_index);
    end
    for (int unsigned round = 0; round < 8; round++) quad_multi_error();
    scrub_errors();
    scrub_race();
`else
    $display("table_mem: RAMs built from macro models, error injection left out");
`endif

    // Scrubbing alongside keys, waves and operations
    scrub_clean();
    check_counts();

    // Reset in mid-traffic, then an operation in the first cycle after init
    waves_on = 1'b1;
    traffic_on = 1'b1;
    key_percent = 80;
    port_percent = 70;
    feed(2000 + rand_below(500), 30);
    rst_n = 1'b0;
    reset_model();
    traffic_on = 1'b0;
    run_cycles(3);
    rst_n = 1'b1;
    first_op = make_op(OP_WRITE, TBL_ADJ, rand_below(table_words(TBL_ADJ)), rand_word(), 0);
    op_queue.push_back(first_op);
    op_percent = 100;
    reset_at   = cycle;
    step();
    step();
    while (!init_done) begin
      if (!op_valid_q) fail("first operation not offered during init");
      if (cycle - reset_at > 4096 + 16 + 4) begin
        fail("init done never rose after the reset");
        break;
      end
      step();
    end
    @(negedge clk);
    if (!(op_bus.valid && op_bus.ready))
      fail("first operation not taken in the first cycle of init done");
    step();
    rpf_clear_check();
    traffic_on = 1'b1;
    run_cycles(300);
    read_op(TBL_ADJ, int'(first_op.addr), 1'b0, 1'b0);
    op_percent = 70;
    feed(8000, 25);
    register_aliases();

    // Verdict
    $display("table_mem: %0d key reads (%0d decided by a wave), %0d config samples, %0d reads,",
             key_checks, epoch_checks, cfg_checks, read_checks);
    $display("table_mem: %0d error checks, %0d waves, %0d fill words, %0d errors", ecc_checks,
             waves_done, fill_words, errors);
    $display("table_mem: %0d exact-match key reads, %0d quads, %0d counter reads, %0d stash ops,",
             em_key_checks, quad_checks, count_reads_total + count_reads,
             stash_ops_total + stash_ops);
    $display("table_mem: %0d scrub passes, %0d scrub reports, %0d writes inside a scrub window,",
             scrub_passes, scrub_reports, race_hits);
    $display("table_mem: %0d write-backs that waited, %0d reports of several errors,",
             write_back_waits, multi_reports);
    $display("table_mem: %0d reads of other words inside a scrub window", race_reads);
    $display("table_mem: %0d reads and %0d writes of profile word 3 or past a register's depth",
             beyond_reads, beyond_writes);
    $display("table_mem: RPF key reads root4 %0d root6 %0d map %0d set %0d column %0d,",
             table_key_checks[TBL_RPF_ROOT4], table_key_checks[TBL_RPF_ROOT6],
             table_key_checks[TBL_RPF_MAP], table_key_checks[TBL_RPF_SET], rpf_col_checks);
    $display("table_mem: decided by a wave root4 %0d root6 %0d map %0d set %0d column %0d,",
             table_epoch_checks[TBL_RPF_ROOT4], table_epoch_checks[TBL_RPF_ROOT6],
             table_epoch_checks[TBL_RPF_MAP], table_epoch_checks[TBL_RPF_SET],
             rpf_col_epoch_checks);
    $display("table_mem: indirect reads root4 %0d root6 %0d map %0d set %0d,",
             table_read_checks[TBL_RPF_ROOT4], table_read_checks[TBL_RPF_ROOT6],
             table_read_checks[TBL_RPF_MAP], table_read_checks[TBL_RPF_SET]);
    $display("table_mem: %0d cleared words read, %0d column reads decided by a carve wave,",
             clear_checks, carve_epoch_checks);
    $display("table_mem: %0d reads of banks owned by another port or none, %0d report order rounds",
             foreign_checks, order_rounds);
    for (int unsigned owner = 0; owner < 4; owner++)
      $display("table_mem: bank owner %0d read by LPM %0d, ACL %0d, RPF %0d times", owner,
               owner_checks[0][owner], owner_checks[1][owner], owner_checks[2][owner]);
    if (ecc_expect.size() != 0) fail($sformatf("%0d ECC reports never came", ecc_expect.size()));
    if (key_checks < MIN_KEY_CHECKS) fail("too few key reads checked");
    if (epoch_checks < MIN_EPOCH_CHECKS) fail("too few reads decided by a wave");
    if (cfg_checks < MIN_CFG_CHECKS) fail("too few configuration samples");
    if (read_checks < MIN_READ_CHECKS) fail("too few read operations");
    if (ecc_checks < MIN_ECC_CHECKS) fail("too few error checks");
    if (waves_done < MIN_WAVES) fail("too few waves");
    if (fill_words < MIN_FILL_WORDS) fail("too few fill words");
    if (em_key_checks < MIN_EM_KEY_CHECKS) fail("too few exact-match key reads");
    if (quad_checks < MIN_QUAD_CHECKS) fail("too few quad reads");
    if (beyond_reads < MIN_BEYOND_READS) fail("too few reads of word 3 or past the depth");
    if (beyond_writes < MIN_BEYOND_WRITES) fail("too few writes of word 3 or past the depth");
    check_counts();
    count_reads_total += count_reads;
    stash_ops_total += stash_ops;
    if (count_reads_total < MIN_COUNT_READS) fail("too few counter reads");
    if (stash_ops_total < MIN_STASH_OPS) fail("too few stash operations");
    if (scrub_passes < MIN_SCRUB_PASSES) fail("too few scrub passes");
    if (race_hits < MIN_RACE_HITS) fail("too few writes between a scrub read and its write-back");
    if (race_reads < MIN_RACE_READS) fail("too few reads between a scrub read and its write-back");
    if (write_back_waits < MIN_WRITE_BACK_WAITS) fail("too few write-backs that waited");
    if (multi_reports < MIN_MULTI_REPORTS) fail("too few reports of several errors in a cycle");
    foreach (rpf_tables[index]) begin
      if (table_key_checks[rpf_tables[index]] < MIN_RPF_KEY_CHECKS)
        fail($sformatf("too few key reads of table %0d", rpf_tables[index]));
      if (table_epoch_checks[rpf_tables[index]] < MIN_RPF_EPOCH_CHECKS)
        fail($sformatf("too few reads of table %0d decided by a wave", rpf_tables[index]));
      if (table_read_checks[rpf_tables[index]] < MIN_RPF_READ_CHECKS)
        fail($sformatf("too few indirect reads of table %0d", rpf_tables[index]));
    end
    if (rpf_col_checks < MIN_RPF_KEY_CHECKS) fail("too few RPF column reads");
    if (rpf_col_epoch_checks < MIN_RPF_EPOCH_CHECKS)
      fail("too few RPF column reads decided by a wave");
    if (carve_epoch_checks < MIN_RPF_EPOCH_CHECKS)
      fail("too few column reads decided by a carve wave");
    for (int unsigned port = 0; port < 3; port++)
      for (int unsigned owner = 0; owner < 4; owner++)
        if (owner_checks[port][owner] < MIN_OWNER_CHECKS)
          fail($sformatf("too few reads by port %0d of banks owned by %0d", port, owner));
    if (clear_checks < 2 * 4 * 16) fail("too few reads of cleared RPF words");
    if (foreign_checks < MIN_FOREIGN_CHECKS) fail("too few error reads by a port without the bank");
    if (order_rounds < MIN_ORDER_ROUNDS) fail("too few report order rounds");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
