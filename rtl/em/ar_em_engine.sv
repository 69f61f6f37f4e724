// Exact-match lookup of one lane
//
// A key with em_en reads its slot in each of the four tables at ST_EM and
// meets the stash at ST_STASH, the cycle its entries come back corrected. We
// register the entries first and compare them in stage 8, while the stash hits
// found in stage 7 are narrowed to the lowest one. Stage 9 pairs the halves of
// a double-width key, picks the lowest table and lets a table hit win over the
// stash, and the result then waits in a shift register for ST_SRC_RES.
module ar_em_engine
  import ar_pkg::*;
#(
    parameter int unsigned LANE        = 0,
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic clk,
    input logic rst_n,

    ar_kb_if.use_kb    kb,
    ar_rd_if.req       em_rd[NUM_EM_TABLES],
    ar_stash_if.lookup stash,
    ar_src_if.em_src   src,

    output logic em_hit,
    output logic stash_hit
);

  localparam int unsigned INDEX_W = scaled_log2(EM_LOG2, TABLE_SHIFT);
  localparam int unsigned ST_DATA = ST_EM + RAM_RD_LAT;
  localparam int unsigned ST_COMPARE = ST_DATA + 1;
  localparam int unsigned ST_PICK = ST_COMPARE + 1;
  localparam int unsigned OUT_DELAY = ST_SRC_RES - ST_PICK;
  localparam int unsigned LOW_W = EM_SINGLE_LSB;

  typedef logic [EM_TABLE_W-1:0] table_index_t;
  typedef logic [EM_LOG2-1:0] slot_index_t;

  typedef struct packed {
    logic                            valid;
    logic                            look;
    logic                            em_double;
    logic [EM_CLASS_W-1:0]           key_class;
    logic [KEY_W-1:0]                key;
    slot_index_t [NUM_EM_TABLES-1:0] index;
  } key_stage_t;

  typedef struct packed {
    logic valid;
    logic look;
    logic em_double;
    logic dbe;
  } pick_stage_t;

  typedef struct packed {
    logic stash;
    em_res_t res;
  } out_stage_t;

  key_stage_t key_ems;
  key_stage_t key_wait;
  key_stage_t key_data;
  key_stage_t key_compare;
  pick_stage_t pick;

  // Stage 7 to 8
  em_entry_t [NUM_EM_TABLES-1:0] entry_q;
  logic dbe_q;
  logic [STASH_DEPTH-1:0] stash_match_q;

  // Stage 8 to 9
  logic [NUM_EM_TABLES-1:0] single_q;
  logic [NUM_EM_TABLES-1:0] half0_q;
  logic [NUM_EM_TABLES-1:0] half1_q;
  logic [NUM_EM_TABLES-1:0] link_q;
  table_index_t [NUM_EM_TABLES-1:0] partner_q;
  leaf_res_t [NUM_EM_TABLES-1:0] result_q;
  logic stash_any_q;
  leaf_res_t stash_result_q;

  em_entry_t [NUM_EM_TABLES-1:0] entry_data;
  logic [NUM_EM_TABLES-1:0] entry_dbe;
  logic [NUM_EM_TABLES-1:0] single;
  logic [NUM_EM_TABLES-1:0] half0;
  logic [NUM_EM_TABLES-1:0] half1;
  logic [NUM_EM_TABLES-1:0] link;
  logic [STASH_DEPTH-1:0] stash_match;
  logic [STASH_DEPTH-1:0] stash_first;
  leaf_res_t stash_result;

  logic [NUM_EM_TABLES-1:0] table_hit;
  logic [NUM_EM_TABLES-1:0] table_first;
  leaf_res_t table_result;
  out_stage_t picked;
  out_stage_t out_stage[OUT_DELAY];

  // Table reads at ST_EM
  always_comb begin
    key_ems.valid     = kb.hash.valid;
    key_ems.look      = kb.hash.valid && kb.hash.em_en;
    key_ems.em_double = kb.hash.em_double;
    key_ems.key_class = kb.hash.em_class;
    key_ems.key       = kb.hash.em_key;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      key_ems.index[t] = slot_index_t'(kb.hash.em_hash[t][INDEX_W-1:0]);
    end
  end

  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_read
    assign em_rd[t].en   = key_ems.look;
    assign em_rd[t].addr = key_ems.index[t];
    assign entry_data[t] = em_entry_t'(em_rd[t].data);
    assign entry_dbe[t]  = em_rd[t].dbe;
  end

  always_ff @(posedge clk) begin
    key_wait    <= key_ems;
    key_data    <= key_wait;
    key_compare <= key_data;
    if (!rst_n) begin
      key_wait.valid    <= 1'b0;
      key_wait.look     <= 1'b0;
      key_data.valid    <= 1'b0;
      key_data.look     <= 1'b0;
      key_compare.valid <= 1'b0;
      key_compare.look  <= 1'b0;
    end
  end

  // Stash compare at ST_STASH
  always_comb begin
    for (int unsigned i = 0; i < STASH_DEPTH; i++) begin
      stash_match[i] = stash.valid[LANE][i] && stash.entry[i].wide == key_data.em_double &&
          stash.entry[i].key_class == key_data.key_class && stash.entry[i].key == key_data.key;
    end
  end

  // Entries registered as they arrive
  always_ff @(posedge clk) begin
    entry_q       <= entry_data;
    dbe_q         <= key_data.look && |entry_dbe;
    stash_match_q <= key_data.look ? stash_match : '0;
  end

  // Table compares in stage 8
  always_comb begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      logic wide;
      logic half;
      logic [EM_HALF_W-1:0] operand;
      logic usable;
      logic equal;
      wide = entry_q[t].side.wide;
      half = entry_q[t].side.half;
      if (wide && half) operand = EM_HALF_W'(key_compare.key[LOW_W-1:0]);
      else operand = key_compare.key[KEY_W-1-:EM_HALF_W];
      usable = entry_q[t].side.valid && entry_q[t].side.key_class == key_compare.key_class;
      equal = entry_q[t].key == operand;
      single[t] = usable && equal && !wide && !key_compare.em_double;
      half0[t] = usable && equal && wide && !half && key_compare.em_double;
      half1[t] = usable && equal && wide && half && key_compare.em_double;
      link[t] = entry_q[t].side.partner_index == key_compare.index[entry_q[t].side.partner_table];
    end
  end

  always_ff @(posedge clk) begin
    single_q <= single;
    half0_q  <= half0;
    half1_q  <= half1;
    link_q   <= link;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      partner_q[t] <= entry_q[t].side.partner_table;
      result_q[t]  <= entry_q[t].side.result;
    end
  end

  // Lowest stash hit in stage 8
  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int unsigned i = 0; i < STASH_DEPTH; i++) begin
      stash_first[i] = stash_match_q[i] && !lower;
      lower = lower || stash_match_q[i];
    end
  end

  // A hit entry cannot change before this read. Its data is written only once
  // both lanes have cleared its valid bit, and a clear in stage 7 lets the
  // write land at the end of stage 8 at the earliest.
  always_comb begin
    stash_result = '0;
    for (int unsigned i = 0; i < STASH_DEPTH; i++) begin
      if (stash_first[i]) stash_result = stash_result | stash.entry[i].result;
    end
  end

  always_ff @(posedge clk) begin
    stash_any_q    <= |stash_match_q;
    stash_result_q <= stash_result;
  end

  always_ff @(posedge clk) begin
    pick.valid     <= key_compare.valid;
    pick.look      <= key_compare.look;
    pick.em_double <= key_compare.em_double;
    pick.dbe       <= dbe_q;
    if (!rst_n) begin
      pick.valid <= 1'b0;
      pick.look  <= 1'b0;
    end
  end

  // Pairs and priority in stage 9
  always_comb begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      table_index_t partner;
      partner = partner_q[t];
      if (pick.em_double) begin
        table_hit[t] = half0_q[t] && link_q[t] && half1_q[partner] && link_q[partner] &&
            partner_q[partner] == table_index_t'(t);
      end else begin
        table_hit[t] = single_q[t];
      end
    end
  end

  always_comb begin
    logic lower;
    lower = 1'b0;
    table_result = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      table_first[t] = table_hit[t] && !lower;
      lower = lower || table_hit[t];
      if (table_first[t]) table_result = table_result | result_q[t];
    end
  end

  always_comb begin
    picked           = '0;
    picked.res.valid = pick.valid;
    picked.res.dbe   = pick.look && pick.dbe;
    if (pick.look && !pick.dbe) begin
      if (|table_hit) begin
        picked.res.hit = 1'b1;
        picked.res.res = table_result;
      end else if (stash_any_q) begin
        picked.stash   = 1'b1;
        picked.res.hit = 1'b1;
        picked.res.res = stash_result_q;
      end
    end
  end

  // Result delay to ST_SRC_RES
  always_ff @(posedge clk) begin
    out_stage[0] <= picked;
    for (int unsigned s = 1; s < OUT_DELAY; s++) out_stage[s] <= out_stage[s-1];
    if (!rst_n) begin
      for (int unsigned s = 0; s < OUT_DELAY; s++) out_stage[s] <= '0;
    end
  end

  assign src.em    = out_stage[OUT_DELAY-1].res;
  assign em_hit    = out_stage[OUT_DELAY-1].res.hit;
  assign stash_hit = out_stage[OUT_DELAY-1].stash;

endmodule
