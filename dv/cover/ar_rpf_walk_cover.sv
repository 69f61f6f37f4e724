// Test plan cover points of the reverse-path walk: uncorrectable root and column reads
module ar_rpf_walk_cover
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                rpf_walk,
    input logic                root4_dbe,
    input logic                root6_dbe,
    input logic                key_on,
    input logic [NUM_COLS-1:0] col_read,
    input logic [NUM_COLS-1:0] col_dbe
);

  localparam int unsigned ROOT_WAIT = ST_KB_KEYS - (ST_ROOT + RAM_RD_LAT);

  // Root words come back before the key says whether its check is on, so their error flags
  // wait here for the key
  logic [ROOT_WAIT-1:0] root4_line;
  logic [ROOT_WAIT-1:0] root6_line;

  always_ff @(posedge clk) begin
    root4_line <= {root4_line[ROOT_WAIT-2:0], root4_dbe};
    root6_line <= {root6_line[ROOT_WAIT-2:0], root6_dbe};
  end

  c_rpf_root4_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      rpf_walk && key_on && root4_line[ROOT_WAIT-1]);

  c_rpf_root6_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      rpf_walk && key_on && root6_line[ROOT_WAIT-1]);

  // A column is read only on the walk of a key with the check on
  c_rpf_column_error :
  cover property (@(posedge clk) disable iff (!rst_n) rpf_walk && |(col_read & col_dbe));

endmodule

bind ar_lpm_pipe ar_rpf_walk_cover u_rpf_walk_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .rpf_walk (RPF),
    .root4_dbe(root_valid[ST_ROOT+RAM_RD_LAT] && root4_rd.dbe),
    .root6_dbe(root_valid[ST_ROOT+RAM_RD_LAT] && root6_rd.dbe),
    .key_on   (root_valid[ST_KB_KEYS] && key_en),
    .col_read ({
      compare_stage[7].read,
      compare_stage[6].read,
      compare_stage[5].read,
      compare_stage[4].read,
      compare_stage[3].read,
      compare_stage[2].read,
      compare_stage[1].read,
      compare_stage[0].read
    }),
    .col_dbe  (col_dbe)
);
