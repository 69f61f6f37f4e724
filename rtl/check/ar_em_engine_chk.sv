// Bound checker of the exact-match engine
module ar_em_engine_chk
  import ar_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     key_valid,
    input logic                                     em_en,
    input logic    [NUM_EM_TABLES-1:0][ HASH_W-1:0] em_hash,
    input logic    [NUM_EM_TABLES-1:0]              read_en,
    input logic    [NUM_EM_TABLES-1:0][EM_LOG2-1:0] read_addr,
    input logic    [NUM_EM_TABLES-1:0]              read_dbe,
    input logic                                     table_hit,
    input logic                                     stash_found,
    input em_res_t                                  res,
    input logic                                     em_hit,
    input logic                                     stash_hit
);

  // We follow each key from ST_EM to ST_SRC_RES apart from the engine's own
  // pipeline, with what it read and what stage 9 found.
  typedef struct packed {
    logic key;
    logic look;
    logic dbe;
    logic table_hit;
    logic stash_found;
  } shadow_t;

  localparam int unsigned INDEX_W = scaled_log2(EM_LOG2, TABLE_SHIFT);
  localparam int unsigned ST_DATA = ST_EM + RAM_RD_LAT;
  localparam int unsigned ST_PICK = ST_DATA + 2;

  shadow_t shadow[  ST_EM:ST_SRC_RES];
  shadow_t aged  [ST_EM+1:ST_SRC_RES];
  shadow_t last;

  always_comb begin
    shadow[ST_EM] = '0;
    shadow[ST_EM].key = key_valid;
    shadow[ST_EM].look = key_valid && em_en;
    for (int unsigned s = ST_EM + 1; s <= ST_SRC_RES; s++) shadow[s] = aged[s];
  end

  always_ff @(posedge clk) begin
    for (int unsigned s = ST_EM + 1; s <= ST_SRC_RES; s++) aged[s] <= shadow[s-1];
    aged[ST_DATA+1].dbe <= shadow[ST_DATA].look && |read_dbe;
    aged[ST_PICK+1].table_hit <= table_hit;
    aged[ST_PICK+1].stash_found <= stash_found;
    if (!rst_n) begin
      for (int unsigned s = ST_EM + 1; s <= ST_SRC_RES; s++) begin
        aged[s].key  <= 1'b0;
        aged[s].look <= 1'b0;
      end
    end
  end

  assign last = shadow[ST_SRC_RES];

  // Table reads
  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_table
    a_read_when_looked :
    assert property (@(posedge clk) disable iff (!rst_n) read_en[t] == (key_valid && em_en));

    a_read_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_en[t] |-> read_addr[t] == EM_LOG2'(em_hash[t][INDEX_W-1:0]));
  end

  // One result per key slot, at ST_SRC_RES
  a_result_stage :
  assert property (@(posedge clk) disable iff (!rst_n) res.valid == last.key);

  a_hit_only_looked :
  assert property (@(posedge clk) disable iff (!rst_n) res.hit |-> last.look);

  a_dbe_from_reads :
  assert property (@(posedge clk) disable iff (!rst_n) res.valid |-> res.dbe == last.dbe);

  a_quiet_without_key :
  assert property (@(posedge clk) disable iff (!rst_n) !res.valid |-> !res.hit && !res.dbe);

  a_punt_no_hit :
  assert property (@(posedge clk) disable iff (!rst_n) res.dbe |-> !res.hit);

  a_miss_result_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !res.hit |-> res.res == '0);

  // A table hit wins, and the stash answers only without one
  a_table_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      last.look && !last.dbe && last.table_hit |-> res.hit && !stash_hit);

  a_stash_answers :
  assert property (@(posedge clk) disable iff (!rst_n)
      last.look && !last.dbe && !last.table_hit |-> res.hit == last.stash_found &&
      stash_hit == last.stash_found);

  // Statistics events
  a_hit_event :
  assert property (@(posedge clk) disable iff (!rst_n) em_hit == (res.valid && res.hit));

  a_stash_event :
  assert property (@(posedge clk) disable iff (!rst_n) stash_hit |-> em_hit);

endmodule

bind ar_em_engine ar_em_engine_chk #(
    .TABLE_SHIFT(TABLE_SHIFT)
) u_em_engine_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .key_valid  (kb.hash.valid),
    .em_en      (kb.hash.em_en),
    .em_hash    (kb.hash.em_hash),
    .read_en    ({em_rd[3].en, em_rd[2].en, em_rd[1].en, em_rd[0].en}),
    .read_addr  ({em_rd[3].addr, em_rd[2].addr, em_rd[1].addr, em_rd[0].addr}),
    .read_dbe   (entry_dbe),
    .table_hit  (|table_hit),
    .stash_found(stash_any_q),
    .res        (src.em),
    .em_hit     (em_hit),
    .stash_hit  (stash_hit)
);
