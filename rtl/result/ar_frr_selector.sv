// Fast-reroute choice among the eight candidate slots of a key's hashed and
// partner rows. In the cycle the member words arrive we read the slots' 16
// liveness bits and compute their scores where they sit in the rows, then
// rotate the results into candidate order and register them. One cycle later
// the hashed member is kept if alive, otherwise the alive candidate with the
// highest score wins, and the both-down policy covers the case of no alive
// candidate.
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

  // Slot k of the hashed row is k, slot k of the partner row MEMBER_SLOTS + k
  member_slot_t [FRR_CANDIDATES-1:0]             slot_word;
  logic         [        HASH_W-1:0]             flow_crc;
  logic         [FRR_CANDIDATES-1:0][HASH_W-1:0] pair_crc;
  candidate_t   [FRR_CANDIDATES-1:0]             slot_candidate;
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

  logic         [   CANDIDATE_W-1:0]             win_index      [LEVELS+1][FRR_CANDIDATES];
  logic                                          win_alive      [LEVELS+1][FRR_CANDIDATES];
  score_t                                        win_score      [LEVELS+1][FRR_CANDIDATES];

  function automatic score_t rotate_left(score_t value, int unsigned amount);
    return (value << amount) | (value >> (FRR_SCORE_W - amount));
  endfunction

  // 8-bit sum with the carries formed by a prefix tree, because synthesis
  // builds the plain operator as a ripple and two of them follow the corrector
  function automatic score_t add(score_t a, score_t b);
    score_t generate_bits;
    score_t propagate_bits;
    score_t half_sum;
    half_sum       = a ^ b;
    generate_bits  = a & b;
    propagate_bits = half_sum;
    for (int unsigned distance = 1; distance < FRR_SCORE_W; distance <<= 1) begin
      for (int k = FRR_SCORE_W - 1; k >= int'(distance); k--) begin
        generate_bits[k]  = generate_bits[k] | (propagate_bits[k] & generate_bits[k-distance]);
        propagate_bits[k] = propagate_bits[k] & propagate_bits[k-distance];
      end
    end
    return half_sum ^ {generate_bits[FRR_SCORE_W-2:0], 1'b0};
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
    sum    = add(high, low);
    spread = sum ^ rotate_left(sum, 3) ^ rotate_left(low, 5);
    return add(spread, rotate_left(high, 1));
  endfunction

  // Slots and liveness reads
  always_comb begin
    for (int k = 0; k < MEMBER_SLOTS; k++) begin
      slot_word[k] = hashed_row[k];
      slot_word[MEMBER_SLOTS+k] = partner_row[k];
    end
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      live_index[2*k]   = slot_word[k].primary_bit;
      live_index[2*k+1] = slot_word[k].backup_bit;
    end
  end

  // Scores
  // The CRC of {hash, pair} is the CRC of {hash, 0} XOR the CRC of the pair,
  // so the flow's share is formed once, off the member data path.
  ar_crc16 #(
      .MESSAGE_W(HASH_W + PAIR_LOG2),
      .POLY     (POLY_FRR)
  ) u_flow_crc (
      .message({hash, PAIR_LOG2'(0)}),
      .crc    (flow_crc)
  );

  for (genvar k = 0; k < FRR_CANDIDATES; k++) begin : g_score
    ar_crc16 #(
        .MESSAGE_W(PAIR_LOG2),
        .POLY     (POLY_FRR)
    ) u_pair_crc (
        .message(slot_word[k].pair),
        .crc    (pair_crc[k])
    );
  end

  always_comb begin
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      slot_candidate[k] = '{
          valid: slot_word[k].valid && (k < MEMBER_SLOTS || two_rows),
          backup_valid: slot_word[k].backup_valid,
          primary_up: live_up[2*k],
          backup_up: live_up[2*k+1],
          score: mix(flow_crc ^ pair_crc[k]),
          pair: slot_word[k].pair
      };
    end
  end

  // Candidate order
  // The rotation comes last, because its select is ready early from the hash.
  assign first_slot_d = hash[MEMBER_IDX_W-1:ROW_OFFSET_W];

  always_comb begin
    for (int k = 0; k < MEMBER_SLOTS; k++) begin
      candidate_d[k] = slot_candidate[{1'b0, SLOT_W'(first_slot_d+SLOT_W'(k))}];
      candidate_d[MEMBER_SLOTS+k] = slot_candidate[{1'b1, SLOT_W'(first_slot_d+SLOT_W'(k))}];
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
