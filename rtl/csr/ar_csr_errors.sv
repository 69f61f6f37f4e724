// Update-channel and table error registers: counts, the last malformed message, the table
// error log and the count of uncorrectable errors the log could not keep
module ar_csr_errors
  import ar_pkg::*;
#(
    localparam int unsigned LANE_W = (NUM_LANES > 1) ? $clog2(NUM_LANES) : 1,
    localparam int unsigned SUM_W  = ECC_COUNT_W + $clog2(NUM_LANES + 1)
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      clear_go,
    input  logic                                      log_clear,
    input  logic                                      upd_error,
    input  logic     [          3:0]                  upd_error_code,
    input  msg_hdr_t                                  upd_error_hdr,
    input  logic     [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_sbe,
    input  logic     [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_dbe,
    input  logic     [NUM_LANES-1:0][    TABLE_W-1:0] ecc_table,
    input  logic     [NUM_LANES-1:0][     ADDR_W-1:0] ecc_addr,
    output logic     [         31:0]                  upd_err_count,
    output logic     [          3:0]                  upd_err_code,
    output logic     [         63:0]                  upd_err_hdr,
    output logic     [         31:0]                  sbe_count,
    output logic     [         31:0]                  dbe_count,
    output logic     [         31:0]                  log_value,
    output logic     [         15:0]                  lost_count
);

  // Every input is registered once on the way in, so the lane reports see no adder and the
  // commands stay in step with them
  logic                                      clear_q;
  logic                                      log_clear_q;
  logic                                      upd_error_q;
  logic     [          3:0]                  upd_error_code_q;
  msg_hdr_t                                  upd_error_hdr_q;
  logic     [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_sbe_q;
  logic     [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_dbe_q;
  logic     [NUM_LANES-1:0][    TABLE_W-1:0] ecc_table_q;
  logic     [NUM_LANES-1:0][     ADDR_W-1:0] ecc_addr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q     <= 1'b0;
      log_clear_q <= 1'b0;
      upd_error_q <= 1'b0;
      ecc_sbe_q   <= '0;
      ecc_dbe_q   <= '0;
    end else begin
      clear_q     <= clear_go;
      log_clear_q <= log_clear;
      upd_error_q <= upd_error;
      ecc_sbe_q   <= ecc_sbe;
      ecc_dbe_q   <= ecc_dbe;
    end
  end

  always_ff @(posedge clk) begin
    upd_error_code_q <= upd_error_code;
    upd_error_hdr_q  <= upd_error_hdr;
    ecc_table_q      <= ecc_table;
    ecc_addr_q       <= ecc_addr;
  end

  function automatic logic [31:0] saturating_add(input logic [31:0] value,
                                                 input logic [SUM_W-1:0] step);
    logic [32:0] sum;
    sum = {1'b0, value} + 33'(step);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // Errors of the cycle, both lanes
  logic [ SUM_W-1:0] sbe_sum;
  logic [ SUM_W-1:0] dbe_sum;
  logic [LANE_W-1:0] dbe_lane;
  logic              any_dbe;

  always_comb begin
    sbe_sum = '0;
    dbe_sum = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      sbe_sum = sbe_sum + SUM_W'(ecc_sbe_q[lane]);
      dbe_sum = dbe_sum + SUM_W'(ecc_dbe_q[lane]);
    end
  end

  always_comb begin
    dbe_lane = '0;
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      if (ecc_dbe_q[lane] != '0) dbe_lane = LANE_W'(lane);
    end
  end

  assign any_dbe = dbe_sum != '0;

  // The table error sums are registered before the 32-bit adds to keep the adder chain out of
  // one cycle. The clear that goes with them is delayed by the same cycle, so every error
  // still lands on its side of a clear.
  logic             count_clear_q;
  logic [SUM_W-1:0] sbe_sum_q;
  logic [SUM_W-1:0] dbe_sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_clear_q <= 1'b0;
      sbe_sum_q     <= '0;
      dbe_sum_q     <= '0;
    end else begin
      count_clear_q <= clear_q;
      sbe_sum_q     <= sbe_sum;
      dbe_sum_q     <= dbe_sum;
    end
  end

  // Counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_err_count <= '0;
      upd_err_code  <= '0;
      upd_err_hdr   <= '0;
      sbe_count     <= '0;
      dbe_count     <= '0;
    end else begin
      if (clear_q) upd_err_count <= 32'(upd_error_q);
      else upd_err_count <= saturating_add(upd_err_count, SUM_W'(upd_error_q));

      if (count_clear_q) begin
        sbe_count <= 32'(sbe_sum_q);
        dbe_count <= 32'(dbe_sum_q);
      end else begin
        sbe_count <= saturating_add(sbe_count, sbe_sum_q);
        dbe_count <= saturating_add(dbe_count, dbe_sum_q);
      end
      if (upd_error_q) begin
        upd_err_code <= upd_error_code_q;
        upd_err_hdr  <= upd_error_hdr_q;
      end
    end
  end

  // Log and lost count. A clear and new errors in one cycle keep the new errors.
  logic               log_valid;
  logic [ LANE_W-1:0] log_lane;
  logic [TABLE_W-1:0] log_table;
  logic [ ADDR_W-1:0] log_addr;
  logic               log_open;
  logic [  SUM_W-1:0] lost_now;
  logic [       16:0] lost_sum;

  assign log_open = !log_valid || log_clear_q;
  assign lost_now = (log_open && any_dbe) ? dbe_sum - 1'b1 : dbe_sum;
  assign lost_sum = 17'(log_clear_q ? 16'd0 : lost_count) + 17'(lost_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid  <= 1'b0;
      log_lane   <= '0;
      log_table  <= '0;
      log_addr   <= '0;
      lost_count <= '0;
    end else begin
      if (log_open && any_dbe) begin
        log_valid <= 1'b1;
        log_lane  <= dbe_lane;
        log_table <= ecc_table_q[dbe_lane];
        log_addr  <= ecc_addr_q[dbe_lane];
      end else if (log_clear_q) begin
        log_valid <= 1'b0;
        log_lane  <= '0;
        log_table <= '0;
        log_addr  <= '0;
      end
      lost_count <= lost_sum[16] ? '1 : lost_sum[15:0];
    end
  end

  assign log_value = {log_valid, 1'(log_lane), log_table, 5'b0, log_addr};

endmodule
