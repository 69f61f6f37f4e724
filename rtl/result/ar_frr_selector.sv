// Fast-reroute choice among the eight candidate slots of a key's hashed and
// partner rows. In the cycle the member words arrive we read the slots' 16
// liveness bits and compute their scores where they sit in the rows, then
// rotate the scores into candidate order and register them. One cycle later
// we compare every pair of scores, keep the hashed member if alive, and
// otherwise pick the alive candidate with the highest score. The both-down
// policy covers the case of no alive candidate.
module ar_frr_selector
  import ar_pkg::*;
(
    input logic clk,

    // Hash of the key that reaches the selector in the next cycle
    input  logic         [      HASH_W-1:0]             next_hash,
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
  localparam int unsigned PAIRS = FRR_CANDIDATES * (FRR_CANDIDATES - 1) / 2;

  if (FRR_CANDIDATES != 2 * MEMBER_SLOTS || LIVE_READS != 2 * FRR_CANDIDATES) begin : g_size_check
    $error("the selector expects two rows of candidates and two liveness reads each");
  end

  typedef logic [FRR_SCORE_W-1:0] score_t;

  typedef struct packed {
    logic                 valid;
    logic                 backup_valid;
    logic                 primary_up;
    logic                 backup_up;
    logic [PAIR_LOG2-1:0] pair;
  } candidate_t;

  // Slot k of the hashed row is k, slot k of the partner row MEMBER_SLOTS + k
  member_slot_t [FRR_CANDIDATES-1:0]             slot_word;
  logic         [        HASH_W-1:0]             next_flow_crc;
  logic         [        HASH_W-1:0]             flow_crc;
  logic         [FRR_CANDIDATES-1:0][HASH_W-1:0] pair_crc;
  candidate_t   [FRR_CANDIDATES-1:0]             slot_candidate;
  score_t       [FRR_CANDIDATES-1:0]             slot_score;
  candidate_t   [FRR_CANDIDATES-1:0]             candidate_d;
  candidate_t   [FRR_CANDIDATES-1:0]             candidate_q;
  score_t       [FRR_CANDIDATES-1:0]             score_d;
  score_t       [FRR_CANDIDATES-1:0]             score_q;
  logic         [         PAIRS-1:0]             higher;
  logic         [        SLOT_W-1:0]             first_slot;
  logic         [        SLOT_W-1:0]             first_slot_q;

  logic         [FRR_CANDIDATES-1:0]             valid;
  logic         [FRR_CANDIDATES-1:0]             alive;
  logic         [FRR_CANDIDATES-1:0]             win;
  logic         [   CANDIDATE_W-1:0]             hashed;
  logic         [   CANDIDATE_W-1:0]             best;
  logic         [   CANDIDATE_W-1:0]             chosen;
  logic                                          keep;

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

  // a > b with the bits merged pairwise from the top, because synthesis builds
  // the plain operator as a chain
  function automatic logic above(score_t a, score_t b);
    score_t greater;
    score_t equal;
    greater = a & ~b;
    equal   = ~(a ^ b);
    for (int unsigned width = FRR_SCORE_W; width > 1; width >>= 1) begin
      for (int unsigned half = 0; half < (width >> 1); half++) begin
        greater[half] = greater[2*half+1] || (equal[2*half+1] && greater[2*half]);
        equal[half]   = equal[2*half+1] && equal[2*half];
      end
    end
    return greater[0];
  endfunction

  // Bit of the pair (high, low) of candidates, high > low, in the compare outcomes
  function automatic int unsigned pair_index(int unsigned high, int unsigned low);
    return high * (high - 1) / 2 + low;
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

  // Flow share of the scores and the hashed slot, a cycle ahead
  // The CRC of {hash, pair} is the CRC of {hash, 0} XOR the CRC of the pair,
  // so the flow's share is formed from the hash alone and registered.
  ar_crc16 #(
      .MESSAGE_W(HASH_W + PAIR_LOG2),
      .POLY     (POLY_FRR)
  ) u_flow_crc (
      .message({next_hash, PAIR_LOG2'(0)}),
      .crc    (next_flow_crc)
  );

  always_ff @(posedge clk) begin
    flow_crc   <= next_flow_crc;
    first_slot <= next_hash[MEMBER_IDX_W-1:ROW_OFFSET_W];
  end

  // Scores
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
          pair: slot_word[k].pair
      };
      slot_score[k] = mix(flow_crc ^ pair_crc[k]);
    end
  end

  // Candidate order
  // The rotation comes last, because its select is a register.
  always_comb begin
    for (int k = 0; k < MEMBER_SLOTS; k++) begin
      candidate_d[k] = slot_candidate[{1'b0, SLOT_W'(first_slot+SLOT_W'(k))}];
      candidate_d[MEMBER_SLOTS+k] = slot_candidate[{1'b1, SLOT_W'(first_slot+SLOT_W'(k))}];
      score_d[k] = slot_score[{1'b0, SLOT_W'(first_slot+SLOT_W'(k))}];
      score_d[MEMBER_SLOTS+k] = slot_score[{1'b1, SLOT_W'(first_slot+SLOT_W'(k))}];
    end
  end

  always_ff @(posedge clk) begin
    candidate_q  <= candidate_d;
    score_q      <= score_d;
    first_slot_q <= first_slot;
  end

  // Score compares
  // The two score adds fill the read cycle, so every pair is compared here,
  // side by side with the alive flags.
  always_comb begin
    for (int high = 1; high < FRR_CANDIDATES; high++) begin
      for (int low = 0; low < high; low++) begin
        higher[pair_index(high, low)] = above(score_q[high], score_q[low]);
      end
    end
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
  // A candidate wins when no alive candidate before it scores as high and none
  // after it scores higher, so a tie goes to the earlier one. With no alive
  // candidate nothing wins and the choice is candidate 0.
  always_comb begin
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      win[k] = alive[k];
      for (int other = 0; other < k; other++) begin
        if (alive[other] && !higher[pair_index(k, other)]) win[k] = 1'b0;
      end
      for (int other = k + 1; other < FRR_CANDIDATES; other++) begin
        if (alive[other] && higher[pair_index(other, k)]) win[k] = 1'b0;
      end
    end
    best = '0;
    for (int k = 0; k < FRR_CANDIDATES; k++) begin
      if (win[k]) best |= CANDIDATE_W'(k);
    end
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
