// Scrubber of a lane. It walks every word of every RAM in target order, one read each time the
// interval has run out, in a cycle that the RAM would otherwise leave idle. The walk stays on a
// word until the word is checked and, after a corrected error, its write-back handed to the RAM.
// The write-back holds the RAM against new operations and waves until its pending register is
// empty, and the RAM itself cancels it when the word was written since the scrub read.
module ar_tmem_scrub
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0,
    localparam int unsigned WORD_W = deepest_ram_log2(TABLE_SHIFT)
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    init_done,
    input  logic   [          15:0]                 interval,
    input  logic   [  NUM_RAMS-1:0]                 go,
    input  logic   [  NUM_RAMS-1:0][CODE_MAX_W-1:0] ram_rdata,
    input  logic   [  NUM_RAMS-1:0]                 pending,
    input  logic                                    wave_idle,
    output logic   [  NUM_RAMS-1:0]                 read,
    output logic   [    WORD_W-1:0]                 read_addr,
    output logic   [  NUM_RAMS-1:0]                 reserve,
    output logic   [  NUM_RAMS-1:0]                 write_back,
    output logic   [    WORD_W-1:0]                 write_back_addr,
    output logic   [CODE_MAX_W-1:0]                 write_back_code,
    output logic                                    pass,
    output logic                                    report_sbe,
    output logic                                    report_dbe,
    output table_e                                  report_table,
    output logic   [    ADDR_W-1:0]                 report_addr
);

  localparam int unsigned TARGET_W = $clog2(NUM_RAMS);
  localparam int unsigned STEPS = 3;

  typedef logic [TARGET_W-1:0] target_t;

  // Per-RAM inputs padded to a power of two, so that no index can run past them. The walk
  // never reaches the padding.
  localparam int unsigned TARGETS = 1 << TARGET_W;

  logic [TARGETS-1:0][CODE_MAX_W-1:0] rdata_padded;
  logic [TARGETS-1:0]                 pending_padded;

  assign rdata_padded   = (TARGETS * CODE_MAX_W)'(ram_rdata);
  assign pending_padded = TARGETS'(pending);

  // Walk position and interval
  target_t              target_q;
  logic    [WORD_W-1:0] word_q;
  logic    [      15:0] wait_q;
  logic                 busy_q;
  logic                 due;
  logic                 started;
  logic                 finished;
  logic                 last_word;
  logic                 pass_q;
  logic    [WORD_W-1:0] last_word_of[TARGETS];

  for (genvar target = 0; target < TARGETS; target++) begin : g_depth
    if (target < NUM_RAMS) begin : g_ram
      assign last_word_of[target] = WORD_W'((1 << ram_depth_log2(target, TABLE_SHIFT)) - 1);
    end else begin : g_pad
      assign last_word_of[target] = '0;
    end
  end

  assign due = init_done && interval != '0 && wait_q >= interval - 16'd1 && !busy_q;
  assign started = (go & read) != '0;
  assign last_word = word_q == last_word_of[target_q];

  always_comb begin
    read = '0;
    read[target_q] = due;
  end

  assign read_addr = word_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target_q <= '0;
      word_q   <= '0;
      wait_q   <= '0;
      busy_q   <= 1'b0;
      pass_q   <= 1'b0;
    end else begin
      pass_q <= 1'b0;
      if (started) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end
      if (started) begin
        busy_q <= 1'b1;
      end else if (finished) begin
        busy_q <= 1'b0;
        if (!last_word) begin
          word_q <= word_q + 1'b1;
        end else begin
          word_q <= '0;
          if (32'(target_q) == NUM_RAMS - 1) begin
            target_q <= '0;
            pass_q   <= 1'b1;
          end else begin
            target_q <= target_q + 1'b1;
          end
        end
      end
    end
  end

  assign pass = pass_q;

  // Read in flight. Step 0 is the read cycle, the word leaves the RAM in step 2 and the
  // decision is made in step 4.
  logic [STEPS-1:0] step_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_valid_q <= '0;
    end else begin
      step_valid_q <= {step_valid_q[STEPS-2:0], started};
    end
  end

  // Check and correction
  logic   [CODE_MAX_W-1:0] raw_q;
  table_e                  raw_table;
  logic   [    NODE_W-1:0] corrected;
  logic                    sbe;
  logic                    dbe;
  logic   [    NODE_W-1:0] corrected_q;
  logic                    sbe_q;
  logic                    dbe_q;

  // The table of the word is registered with it, so the decoder's format select starts at a
  // register instead of behind the RAM-to-table map.
  always_ff @(posedge clk) begin
    raw_q <= rdata_padded[target_q];
    raw_table <= ram_table(32'(target_q));
  end

  ar_tmem_decode u_decode (
      .table_id(raw_table),
      .code    (raw_q),
      .data    (corrected),
      .sbe     (sbe),
      .dbe     (dbe)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbe_q <= 1'b0;
      dbe_q <= 1'b0;
    end else begin
      sbe_q <= step_valid_q[STEPS-1] && sbe;
      dbe_q <= step_valid_q[STEPS-1] && dbe;
    end
  end

  always_ff @(posedge clk) begin
    if (step_valid_q[STEPS-1]) corrected_q <= corrected;
  end

  // Write-back
  table_e              done_table;
  logic   [ADDR_W-1:0] done_prefix;
  logic   [ADDR_W-1:0] prefix_of   [TARGETS];
  logic                checked_q;

  for (genvar target = 0; target < TARGETS; target++) begin : g_prefix
    if (target < NUM_RAMS) begin : g_ram
      assign prefix_of[target] = ram_addr_prefix(target, TABLE_SHIFT);
    end else begin : g_pad
      assign prefix_of[target] = '0;
    end
  end

  assign done_table  = ram_table(32'(target_q));
  assign done_prefix = prefix_of[target_q];

  ar_tmem_encode u_encode (
      .table_id(done_table),
      .data    (corrected_q),
      .code    (write_back_code)
  );

  // An uncorrectable word is never written back, its check bits must stay wrong. From the cycle
  // after the check the RAM is reserved, so the dispatcher loads no operation for it and starts
  // no wave, and the write-back goes once the pending register is empty and no wave is in the
  // buffer. The reserve is a register, to keep this decision off the dispatch path.
  logic need;
  logic held_q;
  logic offer;

  assign need  = sbe_q && !dbe_q;
  assign offer = held_q && !pending_padded[target_q] && wave_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checked_q <= 1'b0;
      held_q    <= 1'b0;
    end else begin
      checked_q <= step_valid_q[STEPS-1];
      if (checked_q && need) held_q <= 1'b1;
      else if (offer) held_q <= 1'b0;
    end
  end

  assign finished = (checked_q && !need) || offer;

  always_comb begin
    reserve = '0;
    write_back = '0;
    reserve[target_q] = held_q;
    write_back[target_q] = offer;
  end

  assign write_back_addr = word_q;

  assign report_sbe = sbe_q;
  assign report_dbe = dbe_q;
  assign report_table = done_table;
  assign report_addr = ADDR_W'(word_q) | done_prefix;

endmodule
