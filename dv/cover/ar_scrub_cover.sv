// Test plan cover points of the scrubber
module ar_scrub_cover (
    input logic clk,
    input logic rst_n,

    input logic corrected,
    input logic stale,
    input logic written_back
);

  // A corrected word whose write-back is dropped, because the RAM was written after the scrub
  // read, and one that is written back
  c_scrub_race :
  cover property (@(posedge clk) disable iff (!rst_n) corrected && stale);

  c_scrub_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) written_back);

endmodule

bind ar_tmem_scrub ar_scrub_cover u_scrub_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .corrected   (sbe_q),
    .stale       (step_stale_q[STEPS-1]),
    .written_back(|write_back)
);
