// Merges the LPM, exact-match and ACL results of a key in the order of its
// profile's precedence, and falls back to the default unit when no source
// decides. The hash fields the merge needs travel from stage 5 to stage 34 in
// a shift register. The merge runs in stage 34 and the decision is registered
// for the FIB resolver at stage 35.
module ar_result_builder
  import ar_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // LANE is unused because every lane behaves the same.
    parameter int unsigned LANE = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,

    ar_kb_if.use_kb   kb,
    ar_src_if.merge   src,
    ar_cfg_if.use_cfg cfg,
    ar_dec_if.src     dec
);

  localparam int unsigned CARRY_STAGES = ST_SRC_RES - ST_KB_HASH;

  typedef struct packed {
    logic               dbe;
    source_e [2:0]      precedence;
    logic [HASH_W-1:0]  ecmp_hash;
    logic [QUEUE_W-1:0] cpu_hash;
  } carry_t;

  logic        [CARRY_STAGES-1:0] carry_valid_q;
  carry_t                         carry_q         [CARRY_STAGES];
  carry_t                         key;
  logic                           key_valid;

  logic                           lpm_decides;
  logic                           em_decides;
  logic                           acl_decides;
  logic                           decided;
  logic                           key_dbe;
  logic                           acl_hit;

  decision_t                      lpm_verdict;
  decision_t                      em_verdict;
  decision_t                      acl_verdict;
  decision_t                      default_verdict;
  decision_t                      merged;
  decision_t                      decision;

  result_cfg_t                    result_cfg;
  logic        [     QUEUE_W-1:0] queue_mask;
  logic        [     QUEUE_W-1:0] round_count_q;
  logic                           round_answer;

  // Stage 5 to 34 carry
  always_ff @(posedge clk) begin
    if (!rst_n) carry_valid_q <= '0;
    else carry_valid_q <= {carry_valid_q[CARRY_STAGES-2:0], kb.hash.valid};
  end

  always_ff @(posedge clk) begin
    carry_q[0] <= '{
        dbe: kb.hash.dbe,
        precedence: kb.hash.precedence,
        ecmp_hash: kb.hash.ecmp_hash,
        cpu_hash: kb.hash.cpu_hash[QUEUE_W-1:0]
    };
    for (int stage = 1; stage < CARRY_STAGES; stage++) carry_q[stage] <= carry_q[stage-1];
  end

  assign key       = carry_q[CARRY_STAGES-1];
  assign key_valid = carry_valid_q[CARRY_STAGES-1];

  // Verdict of an interval or exact-match result
  function automatic decision_t leaf_verdict(leaf_res_t leaf, source_e source,
                                             reason_e drop_reason);
    decision_t verdict;
    verdict = '0;
    verdict.source = source;
    case (leaf.kind)
      LEAF_PATH: begin
        verdict.status  = STATUS_FORWARD;
        verdict.resolve = 1'b1;
        verdict.path    = leaf.value;
      end
      LEAF_DROP: begin
        verdict.status = STATUS_DROP;
        verdict.reason = drop_reason;
      end
      LEAF_RECEIVE: begin
        verdict.status    = STATUS_CPU;
        verdict.reason    = RSN_RECEIVE;
        verdict.cpu_queue = leaf.value[QUEUE_W-1:0];
      end
      default: ;
    endcase
    return verdict;
  endfunction

  // Source verdicts
  assign acl_hit = src.acl.valid && src.acl.hit;

  always_comb begin
    lpm_decides = src.lpm.valid && src.lpm.res.kind != LEAF_MISS;
    em_decides = src.em.valid && src.em.hit && src.em.res.kind != LEAF_MISS;
    acl_decides = acl_hit && src.acl.action != ACL_PERMIT;

    lpm_verdict = leaf_verdict(src.lpm.res, SRC_LPM, RSN_ROUTE_DROP);
    em_verdict = leaf_verdict(src.em.res, SRC_EM, RSN_EM_DROP);

    acl_verdict = '0;
    acl_verdict.source = SRC_ACL;
    case (src.acl.action)
      ACL_DENY: begin
        acl_verdict.status = STATUS_DROP;
        acl_verdict.reason = RSN_ACL_DENY;
      end
      ACL_REDIRECT: begin
        acl_verdict.status  = STATUS_FORWARD;
        acl_verdict.resolve = 1'b1;
        acl_verdict.path    = src.acl.value;
      end
      ACL_TO_CPU: begin
        acl_verdict.status    = STATUS_CPU;
        acl_verdict.reason    = RSN_ACL_CPU;
        acl_verdict.cpu_queue = src.acl.value[QUEUE_W-1:0];
      end
      default: ;
    endcase
  end

  // Default unit
  assign result_cfg = cfg.result_cfg;

  always_comb begin
    for (int bit_index = 0; bit_index < QUEUE_W; bit_index++) begin
      queue_mask[bit_index] = result_cfg.queue_log2 > 3'(bit_index);
    end
  end

  always_comb begin
    default_verdict = '0;
    default_verdict.source = SRC_NONE;
    default_verdict.reason = RSN_DEFAULT;
    case (result_cfg.mode)
      DEF_HASH: begin
        default_verdict.status    = STATUS_CPU;
        default_verdict.cpu_queue = result_cfg.queue_base | (key.cpu_hash & queue_mask);
      end
      DEF_ROUND: begin
        default_verdict.status    = STATUS_CPU;
        default_verdict.cpu_queue = result_cfg.queue_base | (round_count_q & queue_mask);
      end
      DEF_ACTION: begin
        case (result_cfg.action.kind)
          LEAF_PATH: begin
            default_verdict.status  = STATUS_FORWARD;
            default_verdict.reason  = RSN_NONE;
            default_verdict.resolve = 1'b1;
            default_verdict.path    = result_cfg.action.value;
          end
          LEAF_RECEIVE: begin
            default_verdict.status    = STATUS_CPU;
            default_verdict.cpu_queue = result_cfg.action.value[QUEUE_W-1:0];
          end
          default: default_verdict.status = STATUS_DROP;
        endcase
      end
      default: default_verdict.status = STATUS_DROP;
    endcase
  end

  // Precedence merge
  // The entries are walked from last to first so that the first deciding
  // entry is the one left in merged.
  always_comb begin
    merged  = default_verdict;
    decided = 1'b0;
    for (int entry = $high(key.precedence); entry >= 0; entry--) begin
      case (key.precedence[entry])
        SRC_LPM:
        if (lpm_decides) begin
          merged  = lpm_verdict;
          decided = 1'b1;
        end
        SRC_EM:
        if (em_decides) begin
          merged  = em_verdict;
          decided = 1'b1;
        end
        SRC_ACL:
        if (acl_decides) begin
          merged  = acl_verdict;
          decided = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Decision with ACL fields and error punt
  assign key_dbe = key.dbe | src.lpm.dbe | src.em.dbe | src.acl.dbe;

  always_comb begin
    decision = merged;
    decision.acl_hit = acl_hit;
    decision.acl_rule = acl_hit ? src.acl.rule : '0;
    decision.acl_action = acl_hit ? src.acl.action : ACL_PERMIT;
    decision.ecmp_hash = key.ecmp_hash;
    if (key_dbe) begin
      decision = '0;
      decision.status = STATUS_ERROR;
      decision.reason = RSN_ECC;
      decision.dbe = 1'b1;
    end
    decision.valid   = key_valid;
    decision.resolve = decision.resolve & key_valid;
  end

  // Round-robin count
  // An error punt is not answered by the default unit, so it leaves the count.
  assign round_answer = key_valid && !key_dbe && !decided && result_cfg.mode == DEF_ROUND;

  always_ff @(posedge clk) begin
    if (!rst_n) round_count_q <= '0;
    else if (round_answer) round_count_q <= round_count_q + QUEUE_W'(1);
  end

  // Decision register
  always_ff @(posedge clk) begin
    if (!rst_n) dec.dec <= '0;
    else dec.dec <= decision;
  end

  // Fields the merge does not read
  logic unused_fields;
  assign unused_fields = ^{kb.hash.cpu_hash[HASH_W-1:QUEUE_W], result_cfg.spare};

endmodule
