// Assertions on the result builder's stage timing and decision fields
module ar_result_builder_chk
  import ar_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              hash_valid,
    input source_e     [2:0] precedence,
    input logic              lpm_valid,
    input logic              em_valid,
    input logic              acl_valid,
    input result_cfg_t       result_cfg,
    input decision_t         dec
);

  // verilator lint_off TICKCOUNT
  // Deep $past only costs simulation time here, and the checker is never synthesized.

  localparam int unsigned SOURCE_DELAY = ST_SRC_RES - ST_KB_HASH;
  localparam int unsigned DECISION_DELAY = SOURCE_DELAY + 1;

  int unsigned settled;
  logic [QUEUE_W-1:0] queue_mask_q;
  logic [QUEUE_W-1:0] queue_base_q;
  default_e mode_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settled <= '0;
    else if (settled < 255) settled <= settled + 1;
  end

  // Configuration the decision was made with
  always_ff @(posedge clk) begin
    for (int bit_index = 0; bit_index < QUEUE_W; bit_index++) begin
      queue_mask_q[bit_index] <= result_cfg.queue_log2 > 3'(bit_index);
    end
    queue_base_q <= result_cfg.queue_base;
    mode_q <= result_cfg.mode;
  end

  function automatic logic listed(source_e source, source_e [2:0] entries);
    return source == entries[0] || source == entries[1] || source == entries[2];
  endfunction

  // Stage timing
  a_decision_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= DECISION_DELAY |-> dec.valid == $past(
      hash_valid, DECISION_DELAY
  ));

  a_lpm_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= SOURCE_DELAY |-> lpm_valid == $past(
      hash_valid, SOURCE_DELAY
  ));

  a_em_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= SOURCE_DELAY && em_valid |-> $past(
      hash_valid, SOURCE_DELAY
  ));

  a_acl_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= SOURCE_DELAY && acl_valid |-> $past(
      hash_valid, SOURCE_DELAY
  ));

  // Decision fields
  a_resolve_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.resolve |-> dec.valid && !dec.dbe && dec.status == STATUS_FORWARD && dec.reason == RSN_NONE);

  a_forward_resolves :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && dec.status == STATUS_FORWARD |-> dec.resolve);

  a_path_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && !dec.resolve |-> dec.path == '0);

  a_error_punt :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && dec.dbe |-> dec.status == STATUS_ERROR && dec.reason == RSN_ECC &&
        dec.source == SRC_NONE && dec.cpu_queue == '0 && !dec.acl_hit && dec.acl_rule == '0 &&
        dec.acl_action == ACL_PERMIT && dec.ecmp_hash == '0);

  a_error_needs_dbe :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && (dec.status == STATUS_ERROR || dec.reason == RSN_ECC) |-> dec.dbe);

  a_queue_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && dec.status != STATUS_CPU |-> dec.cpu_queue == '0);

  a_acl_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && !dec.acl_hit |-> dec.acl_rule == '0 && dec.acl_action == ACL_PERMIT);

  a_source_listed :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= DECISION_DELAY && dec.valid && dec.source != SRC_NONE |->
        listed(
      dec.source, $past(precedence, DECISION_DELAY)
  ));

  a_default_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
    dec.valid && !dec.dbe && dec.source == SRC_NONE && !dec.resolve |-> dec.reason == RSN_DEFAULT);

  // Hash and round-robin answers keep the queue base outside the mask
  a_default_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
    settled >= 1 && dec.valid && !dec.dbe && dec.source == SRC_NONE &&
        mode_q inside {DEF_HASH, DEF_ROUND} |->
        dec.status == STATUS_CPU && (dec.cpu_queue & ~queue_mask_q) == (queue_base_q & ~queue_mask_q));

  logic unused_fields;
  assign unused_fields = ^{result_cfg.action, result_cfg.spare};

  // verilator lint_on TICKCOUNT

endmodule

bind ar_result_builder ar_result_builder_chk u_result_builder_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .hash_valid(kb.hash.valid),
    .precedence(kb.hash.precedence),
    .lpm_valid (src.lpm.valid),
    .em_valid  (src.em.valid),
    .acl_valid (src.acl.valid),
    .result_cfg(cfg.result_cfg),
    .dec       (dec.dec)
);
