// Assertions on the FIB resolver's table reads and result fields
module ar_fib_resolver_chk
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic              dec_valid,
    input logic              dec_resolve,
    input logic              dec_dbe,
    input logic [      15:0] dec_path,
    input logic [HASH_W-1:0] dec_hash,

    input logic                    path_en,
    input logic   [ PATH_LOG2-1:0] path_addr,
    input path_t                   path_word,
    input logic                    path_dbe,
    input logic                    group_en,
    input logic   [GROUP_LOG2-1:0] group_addr,
    input group_t                  group_word,
    input logic                    group_dbe,

    input logic [MEMBER_COPIES-1:0]                  member_en,
    input logic [MEMBER_COPIES-1:0][MEMBER_LOG2-1:0] member_addr,
    input logic [MEMBER_COPIES-1:0]                  member_dbe,

    input logic  pair_en,
    input pair_t pair_word,
    input logic  pair_dbe,

    input logic                adj_en,
    input logic [ADJ_LOG2-1:0] adj_addr,
    input logic                adj_dbe,

    input logic                       rpf_valid,
    input rpf_verdict_e               rpf_verdict,
    input rpf_action_e                rpf_action,
    input logic         [QUEUE_W-1:0] rpf_queue,

    input logic    res_valid,
    input result_t res,
    input logic    failover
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
  localparam int unsigned VERDICT_LAG = ST_RESULT - ST_RPF_VERDICT;

  int unsigned settled;
  logic [HASH_W-1:0] hash_q[ST_PATH+1:GROUP_DATA];
  logic [ROW_OFFSET_W-1:0] row_mask;
  logic [ROW_OFFSET_W-1:0] hashed_offset;
  logic [ROW_OFFSET_W-1:0] distance;
  logic [MEMBER_LOG2-1:0] hashed_row;
  logic [MEMBER_LOG2-1:0] partner_row;
  logic [RAM_RD_LAT:1] partner_en_q;
  logic [RAM_RD_LAT:1] pair_en_q;
  logic member_failed;
  logic pair_failed;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled < 255) settled <= settled + 1;
  end

  // ECMP hash of the key at each stage
  always_ff @(posedge clk) begin
    hash_q[ST_PATH+1] <= dec_hash;
    for (int stage = ST_PATH + 2; stage <= GROUP_DATA; stage++) hash_q[stage] <= hash_q[stage-1];
  end

  // Expected member rows from the group word, the partner distance found by a
  // search for the highest mask bit
  always_comb begin
    for (int bit_index = 0; bit_index < ROW_OFFSET_W; bit_index++) begin
      row_mask[bit_index] = group_word.rows_log2 > 3'(bit_index);
    end
    hashed_offset = hash_q[GROUP_DATA][ROW_OFFSET_W-1:0] & row_mask;
    distance = hash_q[GROUP_DATA][MEMBER_IDX_W+:ROW_OFFSET_W] & row_mask;
    if (distance == '0) begin
      for (int bit_index = 0; bit_index < ROW_OFFSET_W; bit_index++) begin
        if (row_mask[bit_index]) distance = ROW_OFFSET_W'(1) << bit_index;
      end
    end
    hashed_row  = group_word.base_row | MEMBER_LOG2'(hashed_offset);
    partner_row = group_word.base_row | MEMBER_LOG2'(hashed_offset ^ distance);
  end

  // Read flags line up with their data two cycles later
  always_ff @(posedge clk) begin
    partner_en_q <= {partner_en_q[RAM_RD_LAT-1:1], member_en[1]};
    pair_en_q    <= {pair_en_q[RAM_RD_LAT-1:1], pair_en};
  end

  assign member_failed = member_dbe[0] || (partner_en_q[RAM_RD_LAT] && member_dbe[1]);
  assign pair_failed   = pair_en_q[RAM_RD_LAT] && pair_dbe;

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
        member_en[0] == ($past(
      group_en, ST_MEMBER - ST_GROUP
  ) && $past(
      group_word.valid && !group_dbe
  )) && member_en[1] == (member_en[0] && $past(
      row_mask != '0
  )));

  a_member_addr :
  assert property (@(posedge clk) disable iff (!rst_n) member_en[0] |-> member_addr[0] == $past(
      hashed_row
  ) && (!member_en[1] || member_addr[1] == $past(
      partner_row
  )));

  // The partner row differs from the hashed row whenever it is read
  a_partner_row :
  assert property (@(posedge clk) disable iff (!rst_n)
    member_en[1] |-> member_addr[1] != member_addr[0] ||
        $past(
      group_word.base_row[ROW_OFFSET_W-1:0] != '0
  ));

  a_pair_read :
  assert property (@(posedge clk) disable iff (!rst_n) pair_en |-> $past(
      member_en[0], ST_PAIR - ST_MEMBER
  ) && !$past(
      member_failed, ST_PAIR - MEMBER_DATA
  ));

  a_adj_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= ST_ADJ - ST_PAIR |-> adj_en == ($past(
      pair_en, ST_ADJ - ST_PAIR
  ) && !$past(
      pair_dbe, ST_ADJ - PAIR_DATA
  )));

  a_adj_addr :
  assert property (@(posedge clk) disable iff (!rst_n) adj_en |-> adj_addr == $past(
      pair_word.primary_adj
  ) || adj_addr == $past(
      pair_word.backup_adj
  ));

  // An error punt exactly when a read for the key was uncorrectable
  a_error_punt :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid |->
        (res.status == STATUS_ERROR) == (
        $past(
      rpf_verdict, VERDICT_LAG
  ) == VERDICT_ERROR || $past(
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
      member_en[0], ST_RESULT - ST_MEMBER
  ) && $past(
      member_failed, ST_RESULT - MEMBER_DATA
  )) || $past(
      pair_failed, ST_RESULT - PAIR_DATA
  ) || ($past(
      adj_en, ST_RESULT - ST_ADJ
  ) && $past(
      adj_dbe, ST_RESULT - ADJ_DATA
  ))));

  // The adjacency of a forward result is the side its backup flag names
  a_backup_side :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && res.status == STATUS_FORWARD |->
        res.adj_index == (res.backup ? $past(
      pair_word.backup_adj, ST_RESULT - PAIR_DATA
  ) : $past(
      pair_word.primary_adj, ST_RESULT - PAIR_DATA
  )));

  // Fields that stay zero
  a_lane_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> res.tag == '0 && res.epoch == '0);

  a_error_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status == STATUS_ERROR |-> res.reason == RSN_ECC && res.source == SRC_NONE &&
        res.cpu_queue == '0 && res.path == '0 && res.adj_index == '0 && res.adj_data == '0 &&
        !res.acl_hit && res.acl_rule == '0 && res.acl_action == ACL_PERMIT && res.member == '0 &&
        !res.backup);

  a_ecc_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.reason == RSN_ECC |-> res.status == STATUS_ERROR);

  a_forward_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status == STATUS_FORWARD |-> res.reason == RSN_NONE);

  a_adjacency_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.status != STATUS_FORWARD |-> res.adj_index == '0 && res.adj_data == '0 &&
        res.member == '0 && !res.backup);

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

  a_both_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid && res.reason == RSN_BOTH_DOWN |->
        (res.status == STATUS_DROP || res.status == STATUS_CPU) && res.cpu_queue == '0);

  a_path_only_walked :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && !$past(
      dec_resolve, RESULT_DELAY
  ) |-> res.path == '0);

  // Failover pulses only with a forward result, and always with a backup
  a_failover_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
    failover |-> res_valid && res.status == STATUS_FORWARD);

  a_failover_backup :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res.backup |-> failover);

  // Reverse-path verdict: in step with the key, carried into every result
  a_rpf_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY |-> rpf_valid == $past(
      dec_valid, ST_RPF_VERDICT - ST_PATH
  ));

  a_rpf_carried :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid |-> res.rpf_verdict == $past(
      rpf_verdict, VERDICT_LAG
  ));

  // A failed check drops or punts unless it only marks, and never touches a drop.
  // Action code 3 acts as drop.
  a_rpf_blocks :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && res.status != STATUS_ERROR && $past(
      rpf_verdict, VERDICT_LAG
  ) == VERDICT_FAIL && $past(
      rpf_action, VERDICT_LAG
  ) != RPF_MARK |-> res.status != STATUS_FORWARD &&
      (res.status == STATUS_DROP || res.reason == RSN_RPF_PUNT));

  a_rpf_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && res.reason == RSN_RPF_DROP |->
        res.status == STATUS_DROP && $past(
      rpf_verdict, VERDICT_LAG
  ) == VERDICT_FAIL && !($past(
      rpf_action, VERDICT_LAG
  ) inside {RPF_PUNT, RPF_MARK}));

  a_rpf_punt_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= RESULT_DELAY && res_valid && res.reason == RSN_RPF_PUNT |->
        res.status == STATUS_CPU && res.cpu_queue == $past(
      rpf_queue, VERDICT_LAG
  ) && $past(
      rpf_verdict, VERDICT_LAG
  ) == VERDICT_FAIL && $past(
      rpf_action, VERDICT_LAG
  ) == RPF_PUNT);

  // verilator lint_on TICKCOUNT

endmodule

bind ar_fib_resolver ar_fib_resolver_chk u_fib_resolver_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid(dec.dec.valid),
    .dec_resolve(dec.dec.resolve),
    .dec_dbe(dec.dec.dbe),
    .dec_path(dec.dec.path),
    .dec_hash(dec.dec.ecmp_hash),
    .path_en(path_rd.en),
    .path_addr(path_rd.addr),
    .path_word(path_rd.data[PATH_W-1:0]),
    .path_dbe(path_rd.dbe),
    .group_en(group_rd.en),
    .group_addr(group_rd.addr),
    .group_word(group_rd.data[GROUP_W-1:0]),
    .group_dbe(group_rd.dbe),
    .member_en({member_rd[1].en, member_rd[0].en}),
    .member_addr({member_rd[1].addr, member_rd[0].addr}),
    .member_dbe({member_rd[1].dbe, member_rd[0].dbe}),
    .pair_en(pair_rd[0].en),
    .pair_word(pair_rd[0].data[PAIR_W-1:0]),
    .pair_dbe(pair_rd[0].dbe),
    .adj_en(adj_rd.en),
    .adj_addr(adj_rd.addr),
    .adj_dbe(adj_rd.dbe),
    .rpf_valid(rpf.valid),
    .rpf_verdict(rpf.verdict),
    .rpf_action(rpf.action),
    .rpf_queue(rpf.cpu_queue),
    .res_valid(res.valid),
    .res(res.res),
    .failover(failover)
);
