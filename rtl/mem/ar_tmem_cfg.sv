// Lookup configuration registers of a lane, written by table operations at their own stage.
// An ordinary operation waits for a cycle with no key at the register's stage, and a wave
// write lands at the end of its due cycle, so keys at that stage then still see the old value.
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

  localparam int unsigned PORT_BITS = PORT_W;
  localparam int unsigned PROFILE_BITS = PROF_W + 2;
  localparam int unsigned CARVE_BITS = $clog2(NUM_COLS);
  localparam int unsigned ROOT_BITS = $clog2(NUM_RULE_SETS);
  localparam int unsigned LINE_LEN = ST_FRR_CFG;

  // Key slots by stage
  logic [  LINE_LEN:1] key_line;
  logic [NUM_COLS-1:0] key_at_col;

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

  // Pending operations
  logic [      NUM_CFG-1:0] free;
  logic [      NUM_CFG-1:0] go;
  logic [      NUM_CFG-1:0] pend_read;

  logic [    PORT_BITS-1:0] bind_addr;
  logic [       BIND_W-1:0] bind_data;
  logic [ PROFILE_BITS-1:0] profile_addr;
  logic [       NODE_W-1:0] profile_data;
  logic [   CARVE_BITS-1:0] carve_addr;
  logic [      CARVE_W-1:0] carve_data;
  logic [ RESULT_CFG_W-1:0] result_data;
  logic [    FRR_CFG_W-1:0] frr_data;
  // verilator lint_off UNUSEDSIGNAL
  // Single-word registers ignore the address
  logic                     result_addr;
  logic                     frr_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic [STASH_INDEX_W-1:0] stash_addr;
  logic                     stash_data;
  logic [    ROOT_BITS-1:0] root_addr;
  logic [       NODE_W-1:0] root_data;

  assign key_busy[CFG_PORT_BIND] = slot_kind == SLOT_KEY;
  assign key_busy[CFG_PROFILE]   = key_line[ST_PROFILE];
  assign key_busy[CFG_CARVE]     = key_at_col[carve_addr];
  assign key_busy[CFG_RESULT]    = key_line[ST_RESULT_CFG];
  assign key_busy[CFG_FRR]       = key_line[ST_FRR_CFG];
  assign key_busy[CFG_STASH]     = key_line[ST_STASH];
  assign key_busy[CFG_ACL_ROOT]  = key_line[ST_ACL_ROOT];

  assign free                    = ~key_busy & ~wave_en & ~wave_hold;

  ar_tmem_pend #(
      .ADDR_BITS(PORT_BITS),
      .DATA_W   (BIND_W)
  ) u_bind_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_PORT_BIND]),
      .load_read    (load_read),
      .load_addr    (load_addr[PORT_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[BIND_W-1:0]),
      .free         (free[CFG_PORT_BIND]),
      .valid        (pending[CFG_PORT_BIND]),
      .go           (go[CFG_PORT_BIND]),
      .read         (pend_read[CFG_PORT_BIND]),
      .addr         (bind_addr),
      .data         (bind_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(PROFILE_BITS),
      .DATA_W   (NODE_W)
  ) u_profile_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_PROFILE]),
      .load_read    (load_read),
      .load_addr    (load_addr[PROFILE_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data),
      .free         (free[CFG_PROFILE]),
      .valid        (pending[CFG_PROFILE]),
      .go           (go[CFG_PROFILE]),
      .read         (pend_read[CFG_PROFILE]),
      .addr         (profile_addr),
      .data         (profile_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(CARVE_BITS),
      .DATA_W   (CARVE_W)
  ) u_carve_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_CARVE]),
      .load_read    (load_read),
      .load_addr    (load_addr[CARVE_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[CARVE_W-1:0]),
      .free         (free[CFG_CARVE]),
      .valid        (pending[CFG_CARVE]),
      .go           (go[CFG_CARVE]),
      .read         (pend_read[CFG_CARVE]),
      .addr         (carve_addr),
      .data         (carve_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(1),
      .DATA_W   (RESULT_CFG_W)
  ) u_result_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_RESULT]),
      .load_read    (load_read),
      .load_addr    (load_addr[0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[RESULT_CFG_W-1:0]),
      .free         (free[CFG_RESULT]),
      .valid        (pending[CFG_RESULT]),
      .go           (go[CFG_RESULT]),
      .read         (pend_read[CFG_RESULT]),
      .addr         (result_addr),
      .data         (result_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(1),
      .DATA_W   (FRR_CFG_W)
  ) u_frr_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_FRR]),
      .load_read    (load_read),
      .load_addr    (load_addr[0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[FRR_CFG_W-1:0]),
      .free         (free[CFG_FRR]),
      .valid        (pending[CFG_FRR]),
      .go           (go[CFG_FRR]),
      .read         (pend_read[CFG_FRR]),
      .addr         (frr_addr),
      .data         (frr_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(STASH_INDEX_W),
      .DATA_W   (1)
  ) u_stash_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_STASH]),
      .load_read    (load_read),
      .load_addr    (load_addr[STASH_INDEX_W-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data[0]),
      .free         (free[CFG_STASH]),
      .valid        (pending[CFG_STASH]),
      .go           (go[CFG_STASH]),
      .read         (pend_read[CFG_STASH]),
      .addr         (stash_addr),
      .data         (stash_data)
  );

  ar_tmem_pend #(
      .ADDR_BITS(ROOT_BITS),
      .DATA_W   (NODE_W)
  ) u_root_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load[CFG_ACL_ROOT]),
      .load_read    (load_read),
      .load_addr    (load_addr[ROOT_BITS-1:0]),
      .load_count_m1(load_count_m1),
      .load_data    (load_data),
      .free         (free[CFG_ACL_ROOT]),
      .valid        (pending[CFG_ACL_ROOT]),
      .go           (go[CFG_ACL_ROOT]),
      .read         (pend_read[CFG_ACL_ROOT]),
      .addr         (root_addr),
      .data         (root_data)
  );

  assign op_write = go & ~pend_read;
  assign op_read  = go & pend_read;

  // Registers
  bind_t                                          port_bind_q        [    NUM_PORTS];
  logic        [PROFILE_WORDS-1:0][   NODE_W-1:0] profile_q          [ NUM_PROFILES];
  logic        [     NUM_COLS-1:0][NUM_BANKS-1:0] carve_q;
  result_cfg_t                                    result_cfg_q;
  both_down_e                                     both_down_q;
  logic        [  STASH_DEPTH-1:0]                stash_valid_q;
  logic        [       NODE_W-1:0]                acl_root_q         [NUM_RULE_SETS];

  logic        [      NUM_CFG-1:0]                write;
  logic        [    PORT_BITS-1:0]                bind_write_addr;
  logic        [ PROFILE_BITS-1:0]                profile_write_addr;
  logic        [   CARVE_BITS-1:0]                carve_write_addr;
  logic        [       NODE_W-1:0]                profile_write_data;
  logic        [       BIND_W-1:0]                bind_write_data;
  logic        [      CARVE_W-1:0]                carve_write_data;
  logic        [ RESULT_CFG_W-1:0]                result_write_data;
  logic        [    FRR_CFG_W-1:0]                frr_write_data;
  logic        [              1:0]                profile_word;
  logic        [STASH_INDEX_W-1:0]                stash_write_addr;
  logic                                           stash_write_data;
  logic        [    ROOT_BITS-1:0]                root_write_addr;
  logic        [       NODE_W-1:0]                root_write_data;

  // A wave write never meets a pending one on the same group, the hold keeps them apart
  assign write = wave_en | op_write;
  assign bind_write_addr = wave_en[CFG_PORT_BIND] ? wave_addr[PORT_BITS-1:0] : bind_addr;
  assign bind_write_data = wave_en[CFG_PORT_BIND] ? wave_data[BIND_W-1:0] : bind_data;
  assign profile_write_addr = wave_en[CFG_PROFILE] ? wave_addr[PROFILE_BITS-1:0] : profile_addr;
  assign profile_write_data = wave_en[CFG_PROFILE] ? wave_data : profile_data;
  assign carve_write_addr = wave_en[CFG_CARVE] ? wave_addr[CARVE_BITS-1:0] : carve_addr;
  assign carve_write_data = wave_en[CFG_CARVE] ? wave_data[CARVE_W-1:0] : carve_data;
  assign result_write_data = wave_en[CFG_RESULT] ? wave_data[RESULT_CFG_W-1:0] : result_data;
  assign frr_write_data = wave_en[CFG_FRR] ? wave_data[FRR_CFG_W-1:0] : frr_data;
  assign profile_word = profile_write_addr[1:0];
  assign stash_write_addr = wave_en[CFG_STASH] ? wave_addr[STASH_INDEX_W-1:0] : stash_addr;
  assign stash_write_data = wave_en[CFG_STASH] ? wave_data[0] : stash_data;
  assign root_write_addr = wave_en[CFG_ACL_ROOT] ? wave_addr[ROOT_BITS-1:0] : root_addr;
  assign root_write_data = wave_en[CFG_ACL_ROOT] ? wave_data : root_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NUM_PORTS; port++) port_bind_q[port] <= '0;
    end else if (write[CFG_PORT_BIND]) begin
      port_bind_q[bind_write_addr] <= bind_t'(bind_write_data);
    end
  end

  // Profile word 3 does not exist, a write to it is dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int profile = 0; profile < NUM_PROFILES; profile++) profile_q[profile] <= '0;
    end else if (write[CFG_PROFILE] && profile_word != 2'd3) begin
      profile_q[profile_write_addr[PROFILE_BITS-1:2]][profile_word] <= profile_write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carve_q      <= '0;
      result_cfg_q <= '0;
      both_down_q  <= BOTH_DROP;
    end else begin
      if (write[CFG_CARVE]) carve_q[carve_write_addr] <= carve_write_data;
      if (write[CFG_RESULT]) result_cfg_q <= result_cfg_t'(result_write_data);
      if (write[CFG_FRR]) both_down_q <= both_down_e'(frr_write_data);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stash_valid_q <= '0;
    end else if (write[CFG_STASH]) begin
      stash_valid_q[stash_write_addr] <= stash_write_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int set = 0; set < NUM_RULE_SETS; set++) acl_root_q[set] <= '0;
    end else if (write[CFG_ACL_ROOT]) begin
      acl_root_q[root_write_addr] <= root_write_data;
    end
  end

  // The shared stash applies the change in the cycle we make it
  assign stash_en    = write[CFG_STASH];
  assign stash_index = stash_write_addr;
  assign stash_valid = stash_write_data;

  // Outputs
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_bind
    assign cfg.port_bind[port] = port_bind_q[port];
  end

  for (genvar profile = 0; profile < NUM_PROFILES; profile++) begin : g_profile
    assign cfg.profile[profile] = profile_t'(profile_q[profile]);
  end

  assign cfg.carve      = carve_q;
  assign cfg.result_cfg = result_cfg_q;
  assign cfg.both_down  = both_down_q;

  for (genvar set = 0; set < NUM_RULE_SETS; set++) begin : g_acl_root
    assign cfg.acl_root[set] = acl_root_q[set];
  end

  // Read operations, one at a time
  logic [NODE_W-1:0] profile_read;

  always_comb begin
    unique case (profile_addr[1:0])
      2'd0: profile_read = profile_q[profile_addr[PROFILE_BITS-1:2]][0];
      2'd1: profile_read = profile_q[profile_addr[PROFILE_BITS-1:2]][1];
      2'd2: profile_read = profile_q[profile_addr[PROFILE_BITS-1:2]][2];
      default: profile_read = '0;
    endcase
  end

  always_comb begin
    read_data = '0;
    unique case (1'b1)
      op_read[CFG_PORT_BIND]: read_data = NODE_W'(port_bind_q[bind_addr]);
      op_read[CFG_PROFILE]: read_data = profile_read;
      op_read[CFG_CARVE]: read_data = NODE_W'(carve_q[carve_addr]);
      op_read[CFG_RESULT]: read_data = NODE_W'(result_cfg_q);
      op_read[CFG_FRR]: read_data = NODE_W'(both_down_q);
      op_read[CFG_STASH]: read_data = NODE_W'(stash_valid_q[stash_addr]);
      op_read[CFG_ACL_ROOT]: read_data = acl_root_q[root_addr];
      default: read_data = '0;
    endcase
  end

endmodule
