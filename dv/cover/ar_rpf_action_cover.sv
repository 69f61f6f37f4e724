// Test plan cover points of a failed reverse-path check's action on a result
module ar_rpf_action_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         result_valid,
    input logic         result_error,
    input status_e      result_status,
    input rpf_verdict_e verdict,
    input rpf_action_e  action
);

  // An error punt or a drop keeps its result, so only other results take the action
  logic taken;
  assign taken = result_valid && !result_error && result_status != STATUS_DROP &&
      verdict == VERDICT_FAIL;

  c_rpf_action_drop :
  cover property (@(posedge clk) disable iff (!rst_n) taken && action == RPF_DROP);

  c_rpf_action_punt :
  cover property (@(posedge clk) disable iff (!rst_n) taken && action == RPF_PUNT);

  c_rpf_action_mark :
  cover property (@(posedge clk) disable iff (!rst_n) taken && action == RPF_MARK);

endmodule

bind ar_fib_resolver ar_rpf_action_cover u_rpf_action_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .result_valid (last.valid),
    .result_error (last_error),
    .result_status(last.status),
    .verdict      (rpf.verdict),
    .action       (rpf.action)
);
