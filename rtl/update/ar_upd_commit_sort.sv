// Stable insertion sort of a commit's writes by stage.
// Each write is inserted as its header arrives, behind every entry of the
// same or a lower stage, so writes to one stage keep their message order.
module ar_upd_commit_sort
  import ar_pkg::*;
  import ar_upd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            insert,
    input  logic [ STAGE_W-1:0]             insert_stage,
    input  logic [  PART_W-1:0]             insert_index,
    output logic [MAX_WAVE-1:0][PART_W-1:0] sorted_index
);

  logic [MAX_WAVE-1:0]              valid_q;
  logic [MAX_WAVE-1:0][STAGE_W-1:0] stage_q;
  logic [MAX_WAVE-1:0][ PART_W-1:0] index_q;
  logic [MAX_WAVE-1:0]              behind;
  logic [MAX_WAVE-1:0]              take_new;

  // Entries that the new write goes in front of
  for (genvar entry = 0; entry < MAX_WAVE; entry++) begin : g_entry
    assign behind[entry] = !valid_q[entry] || stage_q[entry] > insert_stage;

    if (entry == 0) begin : g_head
      assign take_new[entry] = behind[entry];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          valid_q[entry] <= 1'b0;
        end else if (clear) begin
          valid_q[entry] <= 1'b0;
        end else if (insert && take_new[entry]) begin
          valid_q[entry] <= 1'b1;
        end
      end

      always_ff @(posedge clk) begin
        if (insert && take_new[entry]) begin
          stage_q[entry] <= insert_stage;
          index_q[entry] <= insert_index;
        end
      end
    end else begin : g_shift
      assign take_new[entry] = behind[entry] && !behind[entry-1];

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          valid_q[entry] <= 1'b0;
        end else if (clear) begin
          valid_q[entry] <= 1'b0;
        end else if (insert && take_new[entry]) begin
          valid_q[entry] <= 1'b1;
        end else if (insert && behind[entry]) begin
          valid_q[entry] <= valid_q[entry-1];
        end
      end

      always_ff @(posedge clk) begin
        if (insert && take_new[entry]) begin
          stage_q[entry] <= insert_stage;
          index_q[entry] <= insert_index;
        end else if (insert && behind[entry]) begin
          stage_q[entry] <= stage_q[entry-1];
          index_q[entry] <= index_q[entry-1];
        end
      end
    end
  end

  assign sorted_index = index_q;

endmodule
