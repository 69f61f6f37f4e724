// The insert engine's view of the stash. We keep the valid state that the
// parsed commits leave (published), and hold every entry that a commit wrote
// until that commit has completed in both lanes, so an entry is handed out
// again only once both lanes have dropped it.
module ar_cuckoo_stash
  import ar_pkg::*;
#(
    parameter  int unsigned SEQ_W  = 5,
    localparam int unsigned USED_W = STASH_INDEX_W + 1
) (
    input logic clk,
    input logic rst_n,

    input logic         [NUM_LANES-1:0][STASH_DEPTH-1:0] lane_valid,
    input stash_entry_t                                  entry     [STASH_DEPTH],

    // listed writes of the batch
    input logic [STASH_DEPTH-1:0] listed,
    input logic [STASH_DEPTH-1:0] listed_bit,

    // end of a batch that was applied, and completion of a commit
    input logic             publish,
    input logic [SEQ_W-1:0] publish_seq,
    input logic             landed,
    input logic [SEQ_W-1:0] landed_seq,

    // key lookup; the match is ready one cycle after it, the index two
    input  logic                     lookup,
    input  logic [        KEY_W-1:0] lookup_key,
    input  logic                     lookup_wide,
    input  logic [   EM_CLASS_W-1:0] lookup_class,
    output logic                     match,
    output logic [STASH_INDEX_W-1:0] match_index,
    output logic                     match_listed,

    // lowest free entry, registered, and held through the list room check
    input  logic                     free_hold,
    output logic                     free,
    output logic [STASH_INDEX_W-1:0] free_index,

    output logic [USED_W-1:0] used
);

  logic [STASH_DEPTH-1:0]            published_q;
  logic [STASH_DEPTH-1:0]            held_q;
  logic [STASH_DEPTH-1:0][SEQ_W-1:0] held_seq_q;
  logic [STASH_DEPTH-1:0]            present;
  logic [STASH_DEPTH-1:0]            busy;
  logic [STASH_DEPTH-1:0]            key_equal;

  // Published and held state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      published_q <= '0;
      held_q      <= '0;
    end else begin
      for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
        if (publish && listed[index]) begin
          published_q[index] <= listed_bit[index];
          held_q[index] <= 1'b1;
        end else if (landed && held_seq_q[index] == landed_seq) begin
          held_q[index] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (publish && listed[index]) held_seq_q[index] <= publish_seq;
    end
  end

  // A listed bit overrides the published one for the messages of this batch
  assign present = (listed & listed_bit) | (~listed & published_q);
  assign busy = lane_valid[0] | lane_valid[1] | published_q | held_q | listed;

  // Key lookup
  always_comb begin
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      key_equal[index] = entry[index].key == lookup_key && entry[index].wide == lookup_wide &&
          entry[index].key_class == lookup_class;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match <= 1'b0;
    end else if (lookup) begin
      match <= |(key_equal & present);
    end
  end

  // The lowest hit is isolated as a one-hot word and the index and listed bit are OR trees
  // over it. A priority loop here became a 64-deep chain behind the pending list. The hits
  // are registered first, which is safe because the engine reads the index only at its
  // decision, and neither the list nor the stash view changes before then.
  logic                     lookup_q;
  logic [  STASH_DEPTH-1:0] hit_q;
  logic [  STASH_DEPTH-1:0] first_hit;
  logic [STASH_INDEX_W-1:0] first_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_q <= 1'b0;
    end else begin
      lookup_q <= lookup;
    end
  end

  always_ff @(posedge clk) begin
    if (lookup) hit_q <= key_equal & present;
  end

  for (genvar index = 0; index < STASH_DEPTH; index++) begin : g_first_hit
    if (index == 0) begin : g_lowest
      assign first_hit[index] = hit_q[index];
    end else begin : g_upper
      assign first_hit[index] = hit_q[index] && !(|hit_q[index-1:0]);
    end
  end

  always_comb begin
    first_index = '0;
    for (int unsigned index = 0; index < STASH_DEPTH; index++) begin
      if (first_hit[index]) first_index |= STASH_INDEX_W'(index);
    end
  end

  always_ff @(posedge clk) begin
    if (lookup_q) begin
      match_index  <= first_index;
      match_listed <= |(first_hit & listed);
    end
  end

  // Lowest free entry. It is held through the engine's list room check, so
  // the stash step that follows takes the very entry whose room was counted,
  // even when a completion frees another entry in between.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free       <= 1'b0;
      free_index <= '0;
    end else if (!free_hold) begin
      free       <= !(&busy);
      free_index <= '0;
      for (int index = STASH_DEPTH - 1; index >= 0; index--) begin
        if (!busy[index]) free_index <= STASH_INDEX_W'(index);
      end
    end
  end

  always_comb begin
    used = '0;
    for (int unsigned index = 0; index < STASH_DEPTH; index++) used += USED_W'(busy[index]);
  end

endmodule
