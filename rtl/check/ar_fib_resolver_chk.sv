// Assertions on the FIB resolver's table reads and result fields
module ar_fib_resolver_chk
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                    dec_valid,
    input logic                    dec_resolve,
    input logic                    dec_dbe,
    input logic [            15:0] dec_path,
    input logic [MEMBER_IDX_W-1:0] dec_hash,

    input logic                     path_en,
    input logic   [  PATH_LOG2-1:0] path_addr,
    input path_t                    path_word,
    input logic                     path_dbe,
    input logic                     group_en,
    input logic   [ GROUP_LOG2-1:0] group_addr,
    input group_t                   group_word,
    input logic                     group_dbe,
    input logic                     member_en,
    input logic   [MEMBER_LOG2-1:0] member_addr,
    input logic   [   MEMBER_W-1:0] member_word,
    input logic                     member_dbe,

    input logic  [PAIR_COPIES-1:0]                pair_en,
    input logic  [PAIR_COPIES-1:0][PAIR_LOG2-1:0] pair_addr,
    input pair_t [PAIR_COPIES-1:0]                pair_word,
    input logic  [PAIR_COPIES-1:0]                pair_dbe,

    input logic                adj_en,
    input logic [ADJ_LOG2-1:0] adj_addr,
    input logic                adj_dbe,

    input logic    res_valid,
    input result_t res
);

  // verilator lint_off TICKCOUNT
  // Deep $past only costs simulation time here, and the checker is never synthesized.

  localparam int unsigned SLOT_W = $clog2(MEMBER_SLOTS);
  localparam int unsigned ROW_OFFSET_W = MEMBER_IDX_W - SLOT_W;
  localparam int unsigned RESULT_DELAY = ST_RESULT - ST_PATH;
  localparam int unsigned PATH_DATA = ST_PATH + RAM_RD_LAT;
  localparam int unsigned GROUP_DATA = ST_GROUP + RAM_RD_LAT;
  localparam int unsigned MEMBER_DATA = ST_MEMBER + RAM_RD_LAT;
  localparam int unsigned PAIR_DATA = ST_PAIR + RAM_RD_LAT;
  localparam int unsigned ADJ_DATA = ST_ADJ + RAM_RD_LAT;

  typedef member_slot_t [MEMBER_SLOTS-1:0] member_row_t;

  int unsigned settled;
  logic [MEMBER_IDX_W-1:0] hash_q[ST_PATH+1:MEMBER_DATA];
  logic [ROW_OFFSET_W-1:0] row_mask;
  logic [MEMBER_LOG2-1:0] member_addr_expected;
  logic [SLOT_W-1:0] first_slot;
  logic [PAIR_COPIES-1:0] candidate_valid;
  logic [PAIR_COPIES-1:0][PAIR_LOG2-1:0] candidate_pair;
  member_row_t member_row;
  logic [$clog2(PAIR_COPIES)-1:0] pair_first;
  logic pair_any;
  logic chosen_dbe;
  logic [ADJ_W-1:0] chosen_adj;
  logic [ADJ_W-1:0] chosen_adj_q;
  logic [ADJ_W-1:0] chosen_adj_qq;
  logic [PAIR_COPIES-1:0] pair_en_q;
  logic [PAIR_COPIES-1:0] pair_en_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled < 255) settled <= settled + 1;
  end

  // ECMP hash of the key at each stage
  always_ff @(posedge clk) begin
    hash_q[ST_PATH+1] <= dec_hash;
    for (int stage = ST_PATH + 2; stage <= MEMBER_DATA; stage++) hash_q[stage] <= hash_q[stage-1];
  end

  // Expected addresses from the words just read
  always_comb begin
    for (int bit_index = 0; bit_index < ROW_OFFSET_W; bit_index++) begin
      row_mask[bit_index] = group_word.rows_log2 > 3'(bit_index);
    end
    member_addr_expected = group_word.base_row |
        MEMBER_LOG2'(hash_q[GROUP_DATA][ROW_OFFSET_W-1:0] & row_mask);

    member_row = member_row_t'(member_word);
    first_slot = hash_q[MEMBER_DATA][MEMBER_IDX_W-1:ROW_OFFSET_W];
    for (int candidate = 0; candidate < PAIR_COPIES; candidate++) begin
      candidate_valid[candidate] = member_row[SLOT_W'(first_slot+SLOT_W'(candidate))].valid;
      candidate_pair[candidate]  = member_row[SLOT_W'(first_slot+SLOT_W'(candidate))].pair;
    end

    pair_any   = |pair_en_qq;
    pair_first = '0;
    for (int copy = PAIR_COPIES - 1; copy >= 0; copy--) begin
      if (pair_en_qq[copy]) pair_first = ($clog2(PAIR_COPIES))'(copy);
    end
    chosen_dbe = pair_any && pair_dbe[pair_first];
    chosen_adj = pair_word[pair_first].primary_adj;
  end

  always_ff @(posedge clk) begin
    pair_en_q     <= pair_en;
    pair_en_qq    <= pair_en_q;
    chosen_adj_q  <= chosen_adj;
    chosen_adj_qq <= chosen_adj_q;
  end

  // Result timing
  a_result_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY |-> res_valid == $past(
      dec_valid, RESULT_DELAY
  ));

  // Each table is read once, at its stage, while the walk holds
  a_path_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    path_en == (dec_valid && dec_resolve && !dec_dbe) && (!path_en || path_addr == dec_path));

  a_group_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_GROUP - ST_PATH |->
        group_en == ($past(
      path_en, ST_GROUP - ST_PATH
  ) && $past(
      path_word.valid && !path_dbe
  )));

  a_group_addr :
  assert property (@(posedge clk) disable iff (!rst_n) group_en |-> group_addr == $past(
      path_word.group
  ));

  a_member_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_MEMBER - ST_GROUP |->
        member_en == ($past(
      group_en, ST_MEMBER - ST_GROUP
  ) && $past(
      group_word.valid && !group_dbe
  )));

  a_member_addr :
  assert property (@(posedge clk) disable iff (!rst_n) member_en |-> member_addr == $past(
      member_addr_expected
  ));

  a_pair_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_PAIR - ST_MEMBER |->
        pair_en == ($past(
      member_en, ST_PAIR - ST_MEMBER
  ) && $past(
      !member_dbe
  ) ? $past(
      candidate_valid
  ) : '0));

  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair_addr
    a_pair_addr :
    assert property (@(posedge clk) disable iff (!rst_n) pair_en[copy] |-> pair_addr[copy] == $past(
        candidate_pair[copy]
    ));
  end

  a_adj_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_ADJ - ST_PAIR |->
        adj_en == ($past(
      pair_en, ST_ADJ - ST_PAIR
  ) != '0 && !$past(
      chosen_dbe, ST_ADJ - PAIR_DATA
  )));

  a_adj_addr :
  assert property (@(posedge clk) disable iff (!rst_n) adj_en |-> adj_addr == chosen_adj_qq);

  // An error punt exactly when a read for the key was uncorrectable
  a_error_punt :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid |->
        (res.status == STATUS_ERROR) == (
        $past(
      dec_dbe, RESULT_DELAY
  ) || ($past(
      path_en, ST_RESULT - ST_PATH
  ) && $past(
      path_dbe, ST_RESULT - PATH_DATA
  )) || ($past(
      group_en, ST_RESULT - ST_GROUP
  ) && $past(
      group_dbe, ST_RESULT - GROUP_DATA
  )) || ($past(
      member_en, ST_RESULT - ST_MEMBER
  ) && $past(
      member_dbe, ST_RESULT - MEMBER_DATA
  )) || $past(
      chosen_dbe, ST_RESULT - PAIR_DATA
  ) || ($past(
      adj_en, ST_RESULT - ST_ADJ
  ) && $past(
      adj_dbe, ST_RESULT - ADJ_DATA
  ))));

  // Fields that stay zero
  a_lane_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> res.tag == '0 && res.epoch == '0 && !res.backup);

  a_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status == STATUS_ERROR |-> res.reason == RSN_ECC && res.source == SRC_NONE &&
        res.cpu_queue == '0 && res.path == '0 && res.adj_index == '0 && res.adj_data == '0 &&
        !res.acl_hit && res.acl_rule == '0 && res.acl_action == ACL_PERMIT && res.member == '0);

  a_ecc_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.reason == RSN_ECC |-> res.status == STATUS_ERROR);

  a_forward_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status == STATUS_FORWARD |-> res.reason == RSN_NONE);

  a_adjacency_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status != STATUS_FORWARD |-> res.adj_index == '0 && res.adj_data == '0 &&
        res.member == '0);

  a_queue_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status != STATUS_CPU |-> res.cpu_queue == '0);

  a_acl_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && !res.acl_hit |-> res.acl_rule == '0 && res.acl_action == ACL_PERMIT);

  a_walk_failure :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.reason inside {RSN_BAD_PATH, RSN_BAD_GROUP, RSN_BAD_MEMBER} |->
        res.status == STATUS_DROP);

  a_path_only_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && !$past(
      dec_resolve, RESULT_DELAY
  ) |-> res.path == '0);

  // verilator lint_on TICKCOUNT

endmodule

bind ar_fib_resolver ar_fib_resolver_chk u_fib_resolver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid(dec.dec.valid),
    .dec_resolve(dec.dec.resolve),
    .dec_dbe(dec.dec.dbe),
    .dec_path(dec.dec.path),
    .dec_hash(dec.dec.ecmp_hash[MEMBER_IDX_W-1:0]),
    .path_en(path_rd.en),
    .path_addr(path_rd.addr),
    .path_word(path_rd.data[PATH_W-1:0]),
    .path_dbe(path_rd.dbe),
    .group_en(group_rd.en),
    .group_addr(group_rd.addr),
    .group_word(group_rd.data[GROUP_W-1:0]),
    .group_dbe(group_rd.dbe),
    .member_en(member_rd.en),
    .member_addr(member_rd.addr),
    .member_word(member_rd.data[MEMBER_W-1:0]),
    .member_dbe(member_rd.dbe),
    .pair_en({pair_rd[3].en, pair_rd[2].en, pair_rd[1].en, pair_rd[0].en}),
    .pair_addr({pair_rd[3].addr, pair_rd[2].addr, pair_rd[1].addr, pair_rd[0].addr}),
    .pair_word({
      pair_rd[3].data[PAIR_W-1:0],
      pair_rd[2].data[PAIR_W-1:0],
      pair_rd[1].data[PAIR_W-1:0],
      pair_rd[0].data[PAIR_W-1:0]
    }),
    .pair_dbe({pair_rd[3].dbe, pair_rd[2].dbe, pair_rd[1].dbe, pair_rd[0].dbe}),
    .adj_en(adj_rd.en),
    .adj_addr(adj_rd.addr),
    .adj_dbe(adj_rd.dbe),
    .res_valid(res.valid),
    .res(res.res)
);
