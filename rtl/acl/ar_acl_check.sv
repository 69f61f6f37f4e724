// ACL rule check of one lane
//
// A key's leaf candidates read the four rule copies in parallel at ST_ACL_RULE,
// one copy per candidate. The words arrive two cycles later and are registered,
// each candidate is checked against the key in the next cycle, and the last
// cycle picks the matching candidate with the lowest rule number. The result
// register feeds the source merge at ST_SRC_RES.
module ar_acl_check
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                valid,
    input acl_candidate_t [ACL_CANDIDATES-1:0] candidates,
    input logic                                walk_dbe,
    input logic           [         KEY_W-1:0] key,

    ar_rd_if.req acl_rule_rd[ACL_RULE_COPIES],

    output acl_res_t result
);

  localparam int unsigned DATA_STAGE = RAM_RD_LAT;

  typedef struct packed {
    logic                                valid;
    acl_candidate_t [ACL_CANDIDATES-1:0] candidates;
    logic                                dbe;
    logic [KEY_W-1:0]                    key;
  } rule_stage_t;

  typedef struct packed {
    logic                                valid;
    logic                                dbe;
    logic [ACL_CANDIDATES-1:0]           match;
    acl_candidate_t [ACL_CANDIDATES-1:0] candidates;
    acl_action_e [ACL_CANDIDATES-1:0]    action;
    logic [ACL_CANDIDATES-1:0][15:0]     value;
  } pick_stage_t;

  rule_stage_t rule_in;
  rule_stage_t [DATA_STAGE+1:1] rule_stage;
  acl_rule_t [ACL_CANDIDATES-1:0] rule_q;
  logic [ACL_RULE_COPIES-1:0] rule_read;
  logic [ACL_RULE_COPIES-1:0] rule_dbe;
  logic [ACL_CANDIDATES-1:0] data_dbe;
  logic [ACL_CANDIDATES-1:0] match;
  pick_stage_t pick_q;
  logic [ACL_CANDIDATES-1:0] wins;
  acl_res_t picked;

  // Prefix: the top min(len, 128) bits must be equal
  function automatic logic prefix_match(logic [127:0] field, logic [127:0] value, logic [7:0] len);
    logic [127:0] mask;
    for (int unsigned i = 0; i < 128; i++) mask[i] = len > 8'(127 - i);
    return ((field ^ value) & mask) == '0;
  endfunction

  // The action and value are not part of the match
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rule_match(acl_rule_t rule, logic [KEY_W-1:0] key_bits);
    /* verilator lint_on UNUSEDSIGNAL */
    logic [127:0] field_a;
    logic [127:0] field_b;
    logic [ 15:0] field_c;
    logic [ 15:0] field_d;
    logic [  7:0] field_e;
    {field_a, field_b, field_c, field_d, field_e} = key_bits;
    return rule.valid && prefix_match(
        field_a, rule.a_value, rule.a_len
    ) && prefix_match(
        field_b, rule.b_value, rule.b_len
    ) && rule.c_low <= field_c && field_c <= rule.c_high && rule.d_low <= field_d &&
        field_d <= rule.d_high && ((field_e ^ rule.e_value) & rule.e_mask) == '0;
  endfunction

  // Rule reads at ST_ACL_RULE, one copy per candidate
  for (genvar j = 0; j < ACL_RULE_COPIES; j++) begin : g_read
    assign rule_read[j] = valid && candidates[j].valid;
    assign rule_dbe[j] = acl_rule_rd[j].dbe;
    assign acl_rule_rd[j].en = rule_read[j];
    assign acl_rule_rd[j].addr = candidates[j].rule;
    assign data_dbe[j] = rule_stage[DATA_STAGE].candidates[j].valid && rule_dbe[j];

    always_ff @(posedge clk) rule_q[j] <= acl_rule_t'(acl_rule_rd[j].data);
  end

  assign rule_in = '{valid: valid, candidates: candidates, dbe: walk_dbe, key: key};

  always_ff @(posedge clk) begin
    rule_stage[1] <= rule_in;
    for (int unsigned s = 2; s <= DATA_STAGE; s++) rule_stage[s] <= rule_stage[s-1];
    rule_stage[DATA_STAGE+1]     <= rule_stage[DATA_STAGE];
    rule_stage[DATA_STAGE+1].dbe <= rule_stage[DATA_STAGE].dbe || (|data_dbe);
    if (!rst_n) begin
      for (int unsigned s = 1; s <= DATA_STAGE + 1; s++) rule_stage[s].valid <= 1'b0;
    end
  end

  // Full check of each candidate
  for (genvar j = 0; j < ACL_CANDIDATES; j++) begin : g_match
    assign match[j] = rule_stage[DATA_STAGE+1].candidates[j].valid && rule_match(
        rule_q[j], rule_stage[DATA_STAGE+1].key
    );
  end

  always_ff @(posedge clk) begin
    pick_q.valid      <= rule_stage[DATA_STAGE+1].valid;
    pick_q.dbe        <= rule_stage[DATA_STAGE+1].dbe;
    pick_q.match      <= match;
    pick_q.candidates <= rule_stage[DATA_STAGE+1].candidates;
    for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
      pick_q.action[j] <= rule_q[j].action;
      pick_q.value[j]  <= rule_q[j].value;
    end
    if (!rst_n) pick_q.valid <= 1'b0;
  end

  // Lowest rule number among the matches, the earlier candidate on a tie
  always_comb begin
    for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
      wins[j] = pick_q.match[j];
      for (int unsigned k = 0; k < ACL_CANDIDATES; k++) begin
        if (k < j && pick_q.match[k] && pick_q.candidates[k].rule <= pick_q.candidates[j].rule)
          wins[j] = 1'b0;
        if (k > j && pick_q.match[k] && pick_q.candidates[k].rule < pick_q.candidates[j].rule)
          wins[j] = 1'b0;
      end
    end
  end

  always_comb begin
    picked       = '0;
    picked.valid = pick_q.valid;
    picked.dbe   = pick_q.dbe;
    for (int unsigned j = 0; j < ACL_CANDIDATES; j++) begin
      if (pick_q.valid && wins[j] && !pick_q.dbe) begin
        picked.hit    = 1'b1;
        picked.rule   = pick_q.candidates[j].rule;
        picked.action = pick_q.action[j];
        picked.value  = pick_q.value[j];
      end
    end
  end

  always_ff @(posedge clk) begin
    result <= picked;
    if (!rst_n) result <= '0;
  end

endmodule
