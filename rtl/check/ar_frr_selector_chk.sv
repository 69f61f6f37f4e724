// Assertions on the fast-reroute choice, with the score recomputed bit by bit
module ar_frr_selector_chk
  import ar_pkg::*;
#(
    localparam int unsigned CANDIDATE_W = $clog2(FRR_CANDIDATES)
) (
    input logic clk,
    input logic rst_n,
    // A walking key is at the choice stage
    input logic check,

    input logic [        HASH_W-1:0]                hash,
    input logic                                     two_rows,
    input logic [FRR_CANDIDATES-1:0][PAIR_LOG2-1:0] slot_pair,

    input logic         [FRR_CANDIDATES-1:0]                  valid,
    input logic         [FRR_CANDIDATES-1:0]                  alive,
    input logic         [FRR_CANDIDATES-1:0]                  primary_up,
    input logic         [FRR_CANDIDATES-1:0]                  backup_valid,
    input logic         [FRR_CANDIDATES-1:0]                  backup_up,
    input logic         [FRR_CANDIDATES-1:0][FRR_SCORE_W-1:0] score,
    input logic         [   CANDIDATE_W-1:0]                  hashed,
    input logic         [   CANDIDATE_W-1:0]                  chosen,
    input logic                                               keep,
    input both_down_e                                         both_down,
    input frr_outcome_e                                       outcome,
    input logic                                               backup,
    input logic                                               failover
);

  typedef logic [FRR_SCORE_W-1:0] score_t;

  score_t [FRR_CANDIDATES-1:0] expected_score;

  function automatic score_t rotate_left(score_t value, int unsigned amount);
    return score_t'({value, value} >> (FRR_SCORE_W - amount));
  endfunction

  // CRC-16 of {hash, pair}, one message bit per step, then the mix
  function automatic score_t reference_score(logic [HASH_W-1:0] flow, logic [PAIR_LOG2-1:0] pair);
    logic [HASH_W+PAIR_LOG2-1:0] message;
    logic [HASH_W-1:0] code;
    logic feedback;
    score_t high;
    score_t low;
    score_t sum;
    score_t spread;
    message = {flow, pair};
    code = '0;
    for (int index = HASH_W + PAIR_LOG2 - 1; index >= 0; index--) begin
      feedback = code[HASH_W-1] ^ message[index];
      code = {code[HASH_W-2:0], 1'b0} ^ (feedback ? POLY_FRR : '0);
    end
    high = code[15:8];
    low = code[7:0];
    sum = score_t'(high + low);
    spread = sum ^ rotate_left(sum, 3) ^ rotate_left(low, 5);
    return score_t'(spread + rotate_left(high, 1));
  endfunction

  always_comb begin
    for (int k = 0; k < FRR_CANDIDATES; k++)
    expected_score[k] = reference_score(hash, slot_pair[k]);
  end

  // verilator lint_off CMPCONST
  // The bound on the candidate number is trivially true for the last one
  for (genvar k = 0; k < FRR_CANDIDATES; k++) begin : g_candidate
    a_score :
    assert property (@(posedge clk) disable iff (!rst_n) check |-> score[k] == $past(
        expected_score[k]
    ));

    // No alive candidate beats the chosen one, and a tie goes to the earlier
    a_highest :
    assert property (@(posedge clk) disable iff (!rst_n)
      check && outcome == FRR_FORWARD && !keep && !alive[hashed] && alive[k] |->
          score[chosen] > score[k] || (score[chosen] == score[k] && chosen <= CANDIDATE_W'(k)));

    if (k >= MEMBER_SLOTS) begin : g_partner
      a_partner_present :
      assert property (@(posedge clk) disable iff (!rst_n) check && valid[k] |-> $past(two_rows));
    end

    a_alive :
    assert property (@(posedge clk) disable iff (!rst_n)
      check |-> alive[k] == (valid[k] && (primary_up[k] || (backup_valid[k] && backup_up[k]))));

    a_first_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
      check && valid[k] |-> hashed <= CANDIDATE_W'(k));
  end

  a_hashed_valid :
  assert property (@(posedge clk) disable iff (!rst_n) check && valid != '0 |-> valid[hashed]);

  a_hashed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    check && valid != '0 && alive[hashed] |-> chosen == hashed);

  a_chosen_alive :
  assert property (@(posedge clk) disable iff (!rst_n)
    check && outcome == FRR_FORWARD && !keep |-> alive[chosen] && backup == !primary_up[chosen]);

  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
    check && keep |-> outcome == FRR_FORWARD && chosen == hashed && !backup && !failover &&
        both_down == BOTH_KEEP && alive == '0);

  a_no_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    check |-> (outcome == FRR_NO_MEMBER) == (valid == '0));

  a_both_down :
  assert property (@(posedge clk) disable iff (!rst_n)
    check && (outcome == FRR_DOWN_DROP || outcome == FRR_DOWN_PUNT) |->
        valid != '0 && alive == '0 && (outcome == FRR_DOWN_PUNT) == (both_down == BOTH_PUNT));

  a_failover :
  assert property (@(posedge clk) disable iff (!rst_n)
    check && outcome == FRR_FORWARD |-> failover == (backup || chosen != hashed));

endmodule

bind ar_fib_resolver ar_frr_selector_chk u_frr_selector_chk (
    .clk(clk),
    .rst_n(rst_n),
    .check(pipe_q[ST_FRR_CFG].walk),
    .hash(pipe_q[ST_MEMBER+RAM_RD_LAT].hash),
    .two_rows(u_selector.two_rows),
    .slot_pair({
      u_selector.candidate_d[7].pair,
      u_selector.candidate_d[6].pair,
      u_selector.candidate_d[5].pair,
      u_selector.candidate_d[4].pair,
      u_selector.candidate_d[3].pair,
      u_selector.candidate_d[2].pair,
      u_selector.candidate_d[1].pair,
      u_selector.candidate_d[0].pair
    }),
    .valid(u_selector.valid),
    .alive(u_selector.alive),
    .primary_up({
      u_selector.candidate_q[7].primary_up,
      u_selector.candidate_q[6].primary_up,
      u_selector.candidate_q[5].primary_up,
      u_selector.candidate_q[4].primary_up,
      u_selector.candidate_q[3].primary_up,
      u_selector.candidate_q[2].primary_up,
      u_selector.candidate_q[1].primary_up,
      u_selector.candidate_q[0].primary_up
    }),
    .backup_valid({
      u_selector.candidate_q[7].backup_valid,
      u_selector.candidate_q[6].backup_valid,
      u_selector.candidate_q[5].backup_valid,
      u_selector.candidate_q[4].backup_valid,
      u_selector.candidate_q[3].backup_valid,
      u_selector.candidate_q[2].backup_valid,
      u_selector.candidate_q[1].backup_valid,
      u_selector.candidate_q[0].backup_valid
    }),
    .backup_up({
      u_selector.candidate_q[7].backup_up,
      u_selector.candidate_q[6].backup_up,
      u_selector.candidate_q[5].backup_up,
      u_selector.candidate_q[4].backup_up,
      u_selector.candidate_q[3].backup_up,
      u_selector.candidate_q[2].backup_up,
      u_selector.candidate_q[1].backup_up,
      u_selector.candidate_q[0].backup_up
    }),
    .score({
      u_selector.score_q[7],
      u_selector.score_q[6],
      u_selector.score_q[5],
      u_selector.score_q[4],
      u_selector.score_q[3],
      u_selector.score_q[2],
      u_selector.score_q[1],
      u_selector.score_q[0]
    }),
    .hashed(u_selector.hashed),
    .chosen(u_selector.chosen),
    .keep(u_selector.keep),
    .both_down(u_selector.both_down),
    .outcome(u_selector.outcome),
    .backup(u_selector.backup),
    .failover(u_selector.failover)
);
