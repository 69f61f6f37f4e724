// Fast-reroute choice among the eight candidate slots of a key's hashed and
// partner rows. In the cycle the member words arrive we rotate the slots into
// candidate order, read their 16 liveness bits and compute each candidate's
// score, and register all of it. One cycle later the hashed member is kept if
// alive, otherwise the alive candidate with the highest score wins, and the
// both-down policy covers the case of no alive candidate.
module ar_frr_selector
  import ar_pkg::*;
(
    input logic clk,

    input  logic         [      HASH_W-1:0]             hash,
    input  logic                                        two_rows,
    input  member_slot_t [MEMBER_SLOTS-1:0]             hashed_row,
    input  member_slot_t [MEMBER_SLOTS-1:0]             partner_row,
    output logic         [  LIVE_READS-1:0][LIVE_W-1:0] live_index,
    input  logic         [  LIVE_READS-1:0]             live_up,

    input  both_down_e                              both_down,
    output frr_outcome_e                            outcome,
    output logic         [           PAIR_LOG2-1:0] pair,
    output logic                                    backup,
    output logic                                    partner,
    output logic         [$clog2(MEMBER_SLOTS)-1:0] slot,
    output logic                                    failover
);

  localparam int unsigned SLOT_W = $clog2(MEMBER_SLOTS);
  localparam int unsigned ROW_OFFSET_W = MEMBER_IDX_W - SLOT_W;
  localparam int unsigned CANDIDATE_W = $clog2(FRR_CANDIDATES);
  localparam int unsigned LEVELS = CANDIDATE_W;
  localparam int unsigned MESSAGE_W = HASH_W + PAIR_LOG2;

  if (FRR_CANDIDATES != 2 * MEMBER_SLOTS || LIVE_READS != 2 * FRR_CANDIDATES) begin : g_size_check
    $error("the selector expects two rows of candidates and two liveness reads each");
  end

  typedef logic [FRR_SCORE_W-1:0] score_t;

  typedef struct packed {
    logic                 valid;
    logic                 backup_valid;
    logic                 primary_up;
    logic                 backup_up;
    score_t               score;
    logic [PAIR_LOG2-1:0] pair;
  } candidate_t;

  member_slot_t [FRR_CANDIDATES-1:0]             slot_word;
  logic         [FRR_CANDIDATES-1:0][HASH_W-1:0] crc;
  candidate_t   [FRR_CANDIDATES-1:0]             candidate_d;
  candidate_t   [FRR_CANDIDATES-1:0]             candidate_q;
  logic         [        SLOT_W-1:0]             first_slot_d;
  logic         [        SLOT_W-1:0]             first_slot_q;

  logic         [FRR_CANDIDATES-1:0]             valid;
  logic         [FRR_CANDIDATES-1:0]             alive;
  logic         [   CANDIDATE_W-1:0]             hashed;
  logic         [   CANDIDATE_W-1:0]             best;
  logic         [   CANDIDATE_W-1:0]             chosen;
  logic                                          keep;

  logic         [   CANDIDATE_W-1:0]             win_index    [LEVELS+1][FRR_CANDIDATES];
  logic                                          win_alive    [LEVELS+1][FRR_CANDIDATES];
  score_t                                        win_score    [LEVELS+1][FRR_CANDIDATES];

  function automatic score_t rotate_left(score_t value, int unsigned amount);
    return (value << amount) | (value >> (FRR_SCORE_W - amount));
  endfunction

  // The CRC alone is linear, and the highest differing score bit would pick
  // the winner for half of all flows. The additions break that.
  function automatic score_t mix(logic [HASH_W-1:0] code);
    score_t high;
    score_t low;
    score_t sum;
    score_t spread;
    high   = code[HASH_W-1:FRR_SCORE_W];
    low    = code[FRR_SCORE_W-1:0];
    sum    = high + low;
    spread = sum ^ rotate_left(sum, 3) ^ rotate_left(low, 5);
    return spread + rotate_left(high, 1);
  endfunction

  // Candidate order and liveness reads
  assign first_slot_d = hash[MEMBER_IDX_W-1:ROW_OFFSET_W];

  always_comb begin
    for (int k = 0; k < MEMBER_SLOTS; k++) begin
      slot_word[k] = hashed_row[SLOT_W'(first_slot_d+SLOT_W'(k))];
      slot_word[MEMBER_SLOTS+k] = partner_row[SLOT_W'(first_slot_d+SLOT_W'(k))];
    end
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      live_index[2*k]   = slot_word[k].primary_bit;
      live_index[2*k+1] = slot_word[k].backup_bit;
    end
  end

  // Scores
  for (genvar k = 0; k < FRR_CANDIDATES; k++) begin : g_score
    ar_crc16 #(
        .MESSAGE_W(MESSAGE_W),
        .POLY     (POLY_FRR)
    ) u_crc (
        .message({hash, slot_word[k].pair}),
        .crc    (crc[k])
    );
  end

  always_comb begin
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      candidate_d[k] = '{
          valid: slot_word[k].valid && (k < MEMBER_SLOTS || two_rows),
          backup_valid: slot_word[k].backup_valid,
          primary_up: live_up[2*k],
          backup_up: live_up[2*k+1],
          score: mix(crc[k]),
          pair: slot_word[k].pair
      };
    end
  end

  always_ff @(posedge clk) begin
    candidate_q  <= candidate_d;
    first_slot_q <= first_slot_d;
  end

  // Alive flags and the hashed member
  always_comb begin
    hashed = '0;
    for (int k = FRR_CANDIDATES - 1; k >= 0; k--) begin
      valid[k] = candidate_q[k].valid;
      alive[k] = candidate_q[k].valid &&
          (candidate_q[k].primary_up || (candidate_q[k].backup_valid && candidate_q[k].backup_up));
      if (valid[k]) hashed = CANDIDATE_W'(k);
    end
  end

  // Highest score among the alive candidates
  // Each level keeps the left entry unless the right one is alive and scores
  // strictly higher, so a tie goes to the earlier candidate.
  always_comb begin
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      win_index[0][k] = CANDIDATE_W'(k);
      win_alive[0][k] = alive[k];
      win_score[0][k] = candidate_q[k].score;
    end
    for (int level = 1; level <= LEVELS; level++) begin
      for (int k = 0; k < FRR_CANDIDATES; k++) begin
        win_index[level][k] = '0;
        win_alive[level][k] = 1'b0;
        win_score[level][k] = '0;
      end
      for (int k = 0; k < (FRR_CANDIDATES >> level); k++) begin
        if (win_alive[level-1][2*k+1] && (!win_alive[level-1][2*k] ||
                                          win_score[level-1][2*k+1] > win_score[level-1][2*k]))
        begin
          win_index[level][k] = win_index[level-1][2*k+1];
          win_score[level][k] = win_score[level-1][2*k+1];
        end else begin
          win_index[level][k] = win_index[level-1][2*k];
          win_score[level][k] = win_score[level-1][2*k];
        end
        win_alive[level][k] = win_alive[level-1][2*k] || win_alive[level-1][2*k+1];
      end
    end
    best = win_index[LEVELS][0];
  end

  // Choice
  assign keep   = (valid != '0) && (alive == '0) && both_down == BOTH_KEEP;
  assign chosen = (alive[hashed] || keep) ? hashed : best;

  always_comb begin
    if (valid == '0) outcome = FRR_NO_MEMBER;
    else if (alive != '0 || keep) outcome = FRR_FORWARD;
    else if (both_down == BOTH_PUNT) outcome = FRR_DOWN_PUNT;
    else outcome = FRR_DOWN_DROP;
  end

  assign pair     = candidate_q[chosen].pair;
  assign backup   = !keep && !candidate_q[chosen].primary_up;
  assign partner  = chosen[CANDIDATE_W-1];
  assign slot     = SLOT_W'(first_slot_q + chosen[SLOT_W-1:0]);
  assign failover = backup || chosen != hashed;

endmodule
