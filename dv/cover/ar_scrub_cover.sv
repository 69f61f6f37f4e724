// Test plan cover points of the scrub write-back, at each table RAM
module ar_scrub_cover (
    input logic clk,
    input logic rst_n,

    input logic write_back,
    input logic stale
);

  // The scrubber offers a write-back only for a corrected word. The RAM drops it when the word
  // was written after the scrub read, and takes it otherwise.
  c_scrub_race :
  cover property (@(posedge clk) disable iff (!rst_n) write_back && stale);

  c_scrub_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) write_back && !stale);

endmodule

bind ar_tmem_ram ar_scrub_cover u_scrub_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_back(scrub_load),
    .stale     (scrub_stale_q)
);
