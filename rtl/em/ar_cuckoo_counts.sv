// Class limits, live entries per class and the outcome counts of the batch
module ar_cuckoo_counts
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // limit message
    input logic                       limit_write,
    input logic      [EM_CLASS_W-1:0] limit_first,
    input logic      [EM_CLASS_W-1:0] limit_last,
    input em_limit_t                  limit,

    input  logic [EM_CLASS_W-1:0] key_class,
    output logic                  class_full,

    input logic batch_end,
    input logic aborted,

    // outcome of the message
    input logic                  outcome_ok,
    input logic                  outcome_fail,
    input logic                  outcome_delete,
    input logic                  class_add,
    input logic                  class_sub,
    input logic [EM_CLASS_W-1:0] class_sub_class,
    input logic                  dbe_now,
    input logic                  alone_now,

    output logic [7:0] insert_ok_count,
    output logic [7:0] insert_fail_count,
    output logic [7:0] delete_count,
    output logic       dbe_count,
    output logic       alone_count,

    output logic em_insert_ok,
    output logic em_insert_fail,
    output logic em_delete
);

  localparam int unsigned COUNT_MAX = 255;
  localparam int unsigned CLASS_COUNT_W = EM_LIMIT_W;

  em_limit_t [NUM_EM_CLASSES-1:0] limit_q;
  logic [NUM_EM_CLASSES-1:0][CLASS_COUNT_W-1:0] class_live_q;
  logic [NUM_EM_CLASSES-1:0][CLASS_COUNT_W-1:0] class_done_q;

  // Class limits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_q <= '0;
    end else if (limit_write) begin
      for (int unsigned c = 0; c < NUM_EM_CLASSES; c++) begin
        if (EM_CLASS_W'(c) >= limit_first && EM_CLASS_W'(c) <= limit_last) begin
          limit_q[c] <= limit;
        end
      end
    end
  end

  // The limit check reads registers only. Neither the message's class nor the
  // counts and limits change between its intake and its decision, so the
  // registered answer is current by then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_full <= 1'b0;
    end else begin
      class_full <= limit_q[key_class].enable &&
          class_live_q[key_class] >= limit_q[key_class].limit;
    end
  end

  // Counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      em_insert_ok <= 1'b0;
      em_insert_fail <= 1'b0;
      em_delete <= 1'b0;
      insert_ok_count <= '0;
      insert_fail_count <= '0;
      delete_count <= '0;
      dbe_count <= 1'b0;
      alone_count <= 1'b0;
      class_live_q <= '0;
      class_done_q <= '0;
    end else begin
      em_insert_ok <= outcome_ok;
      em_insert_fail <= outcome_fail;
      em_delete <= outcome_delete;
      if (batch_end) begin
        insert_ok_count <= '0;
        insert_fail_count <= '0;
        delete_count <= '0;
        dbe_count <= 1'b0;
        alone_count <= 1'b0;
        if (aborted) class_live_q <= class_done_q;
        else class_done_q <= class_live_q;
      end else begin
        if (outcome_ok && insert_ok_count != 8'(COUNT_MAX))
          insert_ok_count <= insert_ok_count + 1'b1;
        if (outcome_fail && insert_fail_count != 8'(COUNT_MAX)) begin
          insert_fail_count <= insert_fail_count + 1'b1;
        end
        if (outcome_delete && delete_count != 8'(COUNT_MAX)) delete_count <= delete_count + 1'b1;
        if (dbe_now) dbe_count <= 1'b1;
        if (alone_now) alone_count <= 1'b1;
        if (class_add) class_live_q[key_class] <= class_live_q[key_class] + 1'b1;
        if (class_sub && class_live_q[class_sub_class] != '0) begin
          class_live_q[class_sub_class] <= class_live_q[class_sub_class] - 1'b1;
        end
      end
    end
  end

endmodule
