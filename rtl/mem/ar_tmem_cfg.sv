// Lookup configuration registers of a lane, in groups that each hold their own pending table
// operation. Every group writes or reads only in a cycle with no key at its stage, and only
// one read operation is outstanding at a time, so the read data of the groups are merged by OR.
module ar_tmem_cfg
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  slot_e                            slot_kind,
    input  logic         [      NUM_CFG-1:0] wave_en,
    input  logic         [      NUM_CFG-1:0] wave_hold,
    input  logic         [       PORT_W-1:0] wave_addr,
    input  logic         [       NODE_W-1:0] wave_data,
    input  logic         [      NUM_CFG-1:0] load,
    input  logic                             load_read,
    input  logic         [       PORT_W-1:0] load_addr,
    input  logic         [      COUNT_W-1:0] load_count_m1,
    input  logic         [       NODE_W-1:0] load_data,
    output logic         [      NUM_CFG-1:0] pending,
    output logic         [      NUM_CFG-1:0] key_busy,
    output logic         [      NUM_CFG-1:0] op_write,
    output logic         [      NUM_CFG-1:0] op_read,
    output logic         [       NODE_W-1:0] read_data,
    output logic                             stash_en,
    output logic         [STASH_INDEX_W-1:0] stash_index,
    output logic                             stash_valid,
           ar_cfg_if.mem                     cfg
);

  localparam int unsigned PROFILE_BITS = PROF_W + 2;
  localparam int unsigned ROOT_BITS = $clog2(NUM_RULE_SETS);
  localparam int unsigned SMALL_W = RESULT_CFG_W;

  if (SMALL_W < CARVE_W || SMALL_W < FRR_CFG_W) begin : g_small_width_check
    $error("the result word must be the widest of the small groups");
  end

  // Port bindings
  logic [   BIND_W-1:0]                  bind_read;
  logic [NUM_PORTS-1:0][0:0][BIND_W-1:0] bind_words;
  // Only the carve group uses its pending address and only the stash group
  // reports its writes, so these outputs are left open here and below.
  // verilator lint_off UNUSEDSIGNAL
  logic [   PORT_W-1:0]                  bind_addr;
  logic                                  bind_write;
  logic [   PORT_W-1:0]                  bind_write_addr;
  logic [   BIND_W-1:0]                  bind_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (PORT_W),
      .ENTRIES    (NUM_PORTS),
      .ENTRY_WORDS(1),
      .DATA_W     (BIND_W)
  ) u_bind (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_PORT_BIND]),
      .wave_en      (wave_en[CFG_PORT_BIND]),
      .wave_hold    (wave_hold[CFG_PORT_BIND]),
      .wave_addr    (wave_addr),
      .wave_data    (wave_data[BIND_W-1:0]),
      .load         (load[CFG_PORT_BIND]),
      .load_read    (load_read),
      .load_addr    (load_addr),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[BIND_W-1:0]),
      .pending      (pending[CFG_PORT_BIND]),
      .pending_addr (bind_addr),
      .op_write     (op_write[CFG_PORT_BIND]),
      .op_read      (op_read[CFG_PORT_BIND]),
      .write        (bind_write),
      .write_addr   (bind_write_addr),
      .write_data   (bind_write_data),
      .read_data    (bind_read),
      .words        (bind_words)
  );

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_bind
    assign cfg.port_bind[port] = bind_t'(bind_words[port]);
  end

  // Profiles, three words each. Word 3 of a profile does not exist.
  logic [      NODE_W-1:0]                                profile_read;
  logic [NUM_PROFILES-1:0][PROFILE_WORDS-1:0][NODE_W-1:0] profile_words;
  // verilator lint_off UNUSEDSIGNAL
  logic [PROFILE_BITS-1:0]                                profile_addr;
  logic                                                   profile_write;
  logic [PROFILE_BITS-1:0]                                profile_write_addr;
  logic [      NODE_W-1:0]                                profile_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (PROFILE_BITS),
      .ENTRIES    (NUM_PROFILES),
      .ENTRY_WORDS(PROFILE_WORDS),
      .DATA_W     (NODE_W)
  ) u_profile (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_PROFILE]),
      .wave_en      (wave_en[CFG_PROFILE]),
      .wave_hold    (wave_hold[CFG_PROFILE]),
      .wave_addr    (wave_addr[PROFILE_BITS-1:0]),
      .wave_data    (wave_data),
      .load         (load[CFG_PROFILE]),
      .load_read    (load_read),
      .load_addr    (load_addr[PROFILE_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data),
      .pending      (pending[CFG_PROFILE]),
      .pending_addr (profile_addr),
      .op_write     (op_write[CFG_PROFILE]),
      .op_read      (op_read[CFG_PROFILE]),
      .write        (profile_write),
      .write_addr   (profile_write_addr),
      .write_data   (profile_write_data),
      .read_data    (profile_read),
      .words        (profile_words)
  );

  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_profile
    assign cfg.profile[profile] = profile_t'(profile_words[profile]);
  end

  // Carve map, result and fast-reroute words, stash valid bits, key stages
  logic [ SMALL_W-1:0]              small_read;
  logic [NUM_COLS-1:0][CARVE_W-1:0] carve_words;

  ar_tmem_cfg_small #(
      .DATA_W(SMALL_W)
  ) u_small (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot_kind    (slot_kind),
      .wave_en      (wave_en[SMALL_FIRST+:SMALL_GROUPS]),
      .wave_hold    (wave_hold[SMALL_FIRST+:SMALL_GROUPS]),
      .wave_addr    (wave_addr[STASH_INDEX_W-1:0]),
      .wave_data    (wave_data[SMALL_W-1:0]),
      .load         (load[SMALL_FIRST+:SMALL_GROUPS]),
      .load_read    (load_read),
      .load_addr    (load_addr[STASH_INDEX_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[SMALL_W-1:0]),
      .key_busy     (key_busy),
      .pending      (pending[SMALL_FIRST+:SMALL_GROUPS]),
      .op_write     (op_write[SMALL_FIRST+:SMALL_GROUPS]),
      .op_read      (op_read[SMALL_FIRST+:SMALL_GROUPS]),
      .read_data    (small_read),
      .stash_en     (stash_en),
      .stash_index  (stash_index),
      .stash_valid  (stash_valid),
      .carve        (carve_words),
      .result_cfg   (cfg.result_cfg),
      .both_down    (cfg.both_down)
  );

  assign cfg.carve = carve_t'(carve_words);

  // ACL rule-set roots
  logic [       NODE_W-1:0]                  root_read;
  logic [NUM_RULE_SETS-1:0][0:0][NODE_W-1:0] root_words;
  // verilator lint_off UNUSEDSIGNAL
  logic [    ROOT_BITS-1:0]                  root_addr;
  logic                                      root_write;
  logic [    ROOT_BITS-1:0]                  root_write_addr;
  logic [       NODE_W-1:0]                  root_write_data;
  // verilator lint_on UNUSEDSIGNAL

  ar_tmem_cfg_regs #(
      .ADDR_BITS  (ROOT_BITS),
      .ENTRIES    (NUM_RULE_SETS),
      .ENTRY_WORDS(1),
      .DATA_W     (NODE_W)
  ) u_root (
      .clk          (clk),
      .rst_n        (rst_n),
      .key_busy     (key_busy[CFG_ACL_ROOT]),
      .wave_en      (wave_en[CFG_ACL_ROOT]),
      .wave_hold    (wave_hold[CFG_ACL_ROOT]),
      .wave_addr    (wave_addr[ROOT_BITS-1:0]),
      .wave_data    (wave_data),
      .load         (load[CFG_ACL_ROOT]),
      .load_read    (load_read),
      .load_addr    (load_addr[ROOT_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data),
      .pending      (pending[CFG_ACL_ROOT]),
      .pending_addr (root_addr),
      .op_write     (op_write[CFG_ACL_ROOT]),
      .op_read      (op_read[CFG_ACL_ROOT]),
      .write        (root_write),
      .write_addr   (root_write_addr),
      .write_data   (root_write_data),
      .read_data    (root_read),
      .words        (root_words)
  );

  for (genvar set = 0; set < NUM_RULE_SETS; set++) begin : g_acl_root
    assign cfg.acl_root[set] = root_words[set];
  end

  // Read operations
  assign read_data = NODE_W'(bind_read) | profile_read | NODE_W'(small_read) | root_read;

endmodule
