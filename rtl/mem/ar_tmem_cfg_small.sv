// The small lookup configuration registers of a lane (carve map, result and fast-reroute
// words, stash valid bits) and the key-stage line that tells every configuration group when
// a key reads it. A carve word is busy while a key is at the column it names.
module ar_tmem_cfg_small
  import ar_pkg::*;
  import ar_tmem_pkg::*;
#(
    parameter int unsigned DATA_W = RESULT_CFG_W
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  slot_e                                        slot_kind,
    input  logic        [ SMALL_GROUPS-1:0]              wave_en,
    input  logic        [ SMALL_GROUPS-1:0]              wave_hold,
    input  logic        [STASH_INDEX_W-1:0]              wave_addr,
    input  logic        [       DATA_W-1:0]              wave_data,
    input  logic        [ SMALL_GROUPS-1:0]              load,
    input  logic                                         load_read,
    input  logic        [STASH_INDEX_W-1:0]              load_addr,
    input  logic        [      COUNT_W-1:0]              load_count_m1,
    input  logic        [       DATA_W-1:0]              load_data,
    output logic        [      NUM_CFG-1:0]              key_busy,
    output logic        [ SMALL_GROUPS-1:0]              pending,
    output logic        [ SMALL_GROUPS-1:0]              op_write,
    output logic        [ SMALL_GROUPS-1:0]              op_read,
    output logic        [       DATA_W-1:0]              read_data,
    output logic                                         stash_en,
    output logic        [STASH_INDEX_W-1:0]              stash_index,
    output logic                                         stash_valid,
    output logic        [     NUM_COLS-1:0][CARVE_W-1:0] carve,
    output result_cfg_t                                  result_cfg,
    output both_down_e                                   both_down
);

  localparam int unsigned CARVE = CFG_CARVE - SMALL_FIRST;
  localparam int unsigned RESULT = CFG_RESULT - SMALL_FIRST;
  localparam int unsigned FRR = CFG_FRR - SMALL_FIRST;
  localparam int unsigned STASH = CFG_STASH - SMALL_FIRST;
  localparam int unsigned CARVE_BITS = $clog2(NUM_COLS);
  localparam int unsigned LINE_LEN = ST_FRR_CFG;

  // Key slots by stage
  logic [LINE_LEN:1] key_line;
  logic [NUM_COLS-1:0] key_at_col;
  logic [CARVE_BITS-1:0] carve_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_line <= '0;
    end else begin
      key_line <= {key_line[LINE_LEN-1:1], slot_kind == SLOT_KEY};
    end
  end

  for (genvar col = 0; col < NUM_COLS; col++) begin : g_col_stage
    assign key_at_col[col] = key_line[col_stage(col)];
  end

  assign key_busy[CFG_PORT_BIND] = slot_kind == SLOT_KEY;
  assign key_busy[CFG_PROFILE]   = key_line[ST_PROFILE];
  assign key_busy[CFG_CARVE]     = key_at_col[carve_addr];
  assign key_busy[CFG_RESULT]    = key_line[ST_RESULT_CFG];
  assign key_busy[CFG_FRR]       = key_line[ST_FRR_CFG];
  assign key_busy[CFG_STASH]     = key_line[ST_STASH];
  assign key_busy[CFG_ACL_ROOT]  = key_line[ST_ACL_ROOT];

  // Carve map
  logic [   CARVE_W-1:0] carve_read;
  // The carve map reports no writes, and the single-word groups below use
  // neither their address nor their writes.
  // verilator lint_off UNUSEDSIGNAL
  logic                  carve_write;
  logic [CARVE_BITS-1:0] carve_write_addr;
  logic [   CARVE_W-1:0] carve_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (CARVE_BITS),
      .ENTRIES    (NUM_COLS),
      .ENTRY_WORDS(1),
      .DATA_W     (CARVE_W)
  ) u_carve (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_CARVE]),
      .wave_en      (wave_en[CARVE]),
      .wave_hold    (wave_hold[CARVE]),
      .wave_addr    (wave_addr[CARVE_BITS-1:0]),
      .wave_data    (wave_data[CARVE_W-1:0]),
      .load         (load[CARVE]),
      .load_read    (load_read),
      .load_addr    (load_addr[CARVE_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[CARVE_W-1:0]),
      .pending      (pending[CARVE]),
      .pending_addr (carve_addr),
      .op_write     (op_write[CARVE]),
      .op_read      (op_read[CARVE]),
      .write        (carve_write),
      .write_addr   (carve_write_addr),
      .write_data   (carve_write_data),
      .read_data    (carve_read),
      .words        (carve)
  );

  // Result and fast-reroute words
  logic [RESULT_CFG_W-1:0] result_read;
  logic [   FRR_CFG_W-1:0] frr_read;
  logic [RESULT_CFG_W-1:0] result_word;
  logic [   FRR_CFG_W-1:0] frr_word;
  // verilator lint_off UNUSEDSIGNAL
  logic                    result_write;
  logic                    result_addr;
  logic                    result_write_addr;
  logic [RESULT_CFG_W-1:0] result_write_data;
  logic                    frr_write;
  logic                    frr_addr;
  logic                    frr_write_addr;
  logic [   FRR_CFG_W-1:0] frr_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (1),
      .ENTRIES    (1),
      .ENTRY_WORDS(1),
      .DATA_W     (RESULT_CFG_W)
  ) u_result (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_RESULT]),
      .wave_en      (wave_en[RESULT]),
      .wave_hold    (wave_hold[RESULT]),
      .wave_addr    (wave_addr[0]),
      .wave_data    (wave_data[RESULT_CFG_W-1:0]),
      .load         (load[RESULT]),
      .load_read    (load_read),
      .load_addr    (load_addr[0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[RESULT_CFG_W-1:0]),
      .pending      (pending[RESULT]),
      .pending_addr (result_addr),
      .op_write     (op_write[RESULT]),
      .op_read      (op_read[RESULT]),
      .write        (result_write),
      .write_addr   (result_write_addr),
      .write_data   (result_write_data),
      .read_data    (result_read),
      .words        (result_word)
  );

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (1),
      .ENTRIES    (1),
      .ENTRY_WORDS(1),
      .DATA_W     (FRR_CFG_W)
  ) u_frr (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_FRR]),
      .wave_en      (wave_en[FRR]),
      .wave_hold    (wave_hold[FRR]),
      .wave_addr    (wave_addr[0]),
      .wave_data    (wave_data[FRR_CFG_W-1:0]),
      .load         (load[FRR]),
      .load_read    (load_read),
      .load_addr    (load_addr[0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[FRR_CFG_W-1:0]),
      .pending      (pending[FRR]),
      .pending_addr (frr_addr),
      .op_write     (op_write[FRR]),
      .op_read      (op_read[FRR]),
      .write        (frr_write),
      .write_addr   (frr_write_addr),
      .write_data   (frr_write_data),
      .read_data    (frr_read),
      .words        (frr_word)
  );

  // The reset word of zero is BOTH_DROP
  assign result_cfg = result_cfg_t'(result_word);
  assign both_down  = both_down_e'(frr_word);

  // Stash valid bits. The shared stash applies a change in the cycle we make it.
  logic                     stash_read;
  // The shared stash keeps its own copy of the valid bits
  // verilator lint_off UNUSEDSIGNAL
  logic [  STASH_DEPTH-1:0] stash_bits;
  logic [STASH_INDEX_W-1:0] stash_addr;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (STASH_INDEX_W),
      .ENTRIES    (STASH_DEPTH),
      .ENTRY_WORDS(1),
      .DATA_W     (1)
  ) u_stash (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_STASH]),
      .wave_en      (wave_en[STASH]),
      .wave_hold    (wave_hold[STASH]),
      .wave_addr    (wave_addr[STASH_INDEX_W-1:0]),
      .wave_data    (wave_data[0]),
      .load         (load[STASH]),
      .load_read    (load_read),
      .load_addr    (load_addr[STASH_INDEX_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[0]),
      .pending      (pending[STASH]),
      .pending_addr (stash_addr),
      .op_write     (op_write[STASH]),
      .op_read      (op_read[STASH]),
      .write        (stash_en),
      .write_addr   (stash_index),
      .write_data   (stash_valid),
      .read_data    (stash_read),
      .words        (stash_bits)
  );

  // Read data of the one group that reads
  assign read_data = DATA_W'(carve_read) | DATA_W'(result_read) | DATA_W'(frr_read)
      | DATA_W'(stash_read);

endmodule
