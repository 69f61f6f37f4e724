// Read operations of a lane, one at a time. The word is taken two cycles after the RAM read and
// corrected in the cycle after that.
module ar_tmem_read
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          start,
    input  logic           [  RTAG_W-1:0]                 start_rtag,
    input  table_e                                        start_table,
    input  logic           [  ADDR_W-1:0]                 start_addr,
    input  targets_t                                      op_read,
    input  logic           [NUM_RAMS-1:0][CODE_MAX_W-1:0] ram_rdata,
    input  logic           [  NODE_W-1:0]                 cfg_rdata,
    output logic                                          outstanding,
           ar_rdret_if.src                                rdret,
    output logic                                          report_sbe,
    output logic                                          report_dbe,
    output table_e                                        report_table,
    output logic           [  ADDR_W-1:0]                 report_addr
);

  logic   [    RTAG_W-1:0] rtag_q;
  table_e                  table_q;
  logic   [    ADDR_W-1:0] addr_q;
  logic   [           2:0] step_q;
  logic                    cfg_q;
  logic   [  NUM_RAMS-1:0] sel_q;
  logic   [CODE_MAX_W-1:0] raw_q;
  logic                    any_read;
  logic                    cfg_read;
  logic                    ret_valid_q;
  rdret_t                  ret_q;

  assign any_read = op_read != '0;
  assign cfg_read = op_read[NUM_RAMS+:NUM_CFG] != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      step_q      <= '0;
      ret_valid_q <= 1'b0;
    end else begin
      if (start) outstanding <= 1'b1;
      else if (ret_valid_q) outstanding <= 1'b0;
      step_q      <= {step_q[1:0], any_read};
      ret_valid_q <= step_q[2];
    end
  end

  // A register read is taken at once, a RAM word when it leaves the wrapper
  always_ff @(posedge clk) begin
    if (start) begin
      rtag_q  <= start_rtag;
      table_q <= start_table;
      addr_q  <= start_addr;
    end
    if (any_read) begin
      cfg_q <= cfg_read;
      sel_q <= op_read[NUM_RAMS-1:0];
      if (cfg_read) raw_q <= CODE_MAX_W'(cfg_rdata);
    end
    if (step_q[1] && !cfg_q) begin
      raw_q <= '0;
      for (int ram = 0; ram < NUM_RAMS; ram++) begin
        if (sel_q[ram]) raw_q <= ram_rdata[ram];
      end
    end
  end

  // Correction for every word width
  logic [    BIND_W-1:0] bind_data;
  logic [    NODE_W-1:0] node_data;
  logic [    PATH_W-1:0] path_data;
  logic [   GROUP_W-1:0] group_data;
  logic [  MEMBER_W-1:0] member_data;
  logic [    PAIR_W-1:0] pair_data;
  logic [ADJ_DATA_W-1:0] adj_data;
  logic [           7:0] sbe;
  logic [           7:0] dbe;

  // Code 7 names no table
  assign sbe[7] = 1'b0;
  assign dbe[7] = 1'b0;

  ar_secded_dec #(
      .DATA_W(BIND_W)
  ) u_bind_dec (
      .code(raw_q[BIND_CODE_W-1:0]),
      .data(bind_data),
      .sbe (sbe[0]),
      .dbe (dbe[0])
  );

  ar_secded_dec #(
      .DATA_W(NODE_W)
  ) u_node_dec (
      .code(raw_q[NODE_CODE_W-1:0]),
      .data(node_data),
      .sbe (sbe[1]),
      .dbe (dbe[1])
  );

  ar_secded_dec #(
      .DATA_W(PATH_W)
  ) u_path_dec (
      .code(raw_q[PATH_CODE_W-1:0]),
      .data(path_data),
      .sbe (sbe[2]),
      .dbe (dbe[2])
  );

  ar_secded_dec #(
      .DATA_W(GROUP_W)
  ) u_group_dec (
      .code(raw_q[GROUP_CODE_W-1:0]),
      .data(group_data),
      .sbe (sbe[3]),
      .dbe (dbe[3])
  );

  ar_secded_dec #(
      .DATA_W(MEMBER_W)
  ) u_member_dec (
      .code(raw_q[MEMBER_CODE_W-1:0]),
      .data(member_data),
      .sbe (sbe[4]),
      .dbe (dbe[4])
  );

  ar_secded_dec #(
      .DATA_W(PAIR_W)
  ) u_pair_dec (
      .code(raw_q[PAIR_CODE_W-1:0]),
      .data(pair_data),
      .sbe (sbe[5]),
      .dbe (dbe[5])
  );

  ar_secded_dec #(
      .DATA_W(ADJ_DATA_W)
  ) u_adj_dec (
      .code(raw_q[ADJ_CODE_W-1:0]),
      .data(adj_data),
      .sbe (sbe[6]),
      .dbe (dbe[6])
  );

  logic [NODE_W-1:0] data;
  logic [       2:0] code;

  always_comb begin
    unique case (table_q)
      TBL_VRF_BIND: code = 3'd0;
      TBL_PATH:     code = 3'd2;
      TBL_GROUP:    code = 3'd3;
      TBL_MEMBER:   code = 3'd4;
      TBL_PAIR:     code = 3'd5;
      TBL_ADJ:      code = 3'd6;
      default:      code = 3'd1;
    endcase

    unique case (code)
      3'd0: data = NODE_W'(bind_data);
      3'd2: data = NODE_W'(path_data);
      3'd3: data = NODE_W'(group_data);
      3'd4: data = NODE_W'(member_data);
      3'd5: data = NODE_W'(pair_data);
      3'd6: data = NODE_W'(adj_data);
      default: data = node_data;
    endcase
  end

  // Configuration words carry no check bits
  always_ff @(posedge clk) begin
    if (step_q[2]) begin
      ret_q.rtag <= rtag_q;
      ret_q.sbe  <= !cfg_q && sbe[code];
      ret_q.dbe  <= !cfg_q && dbe[code];
      ret_q.data <= cfg_q ? raw_q[NODE_W-1:0] : data;
    end
  end

  assign rdret.valid  = ret_valid_q;
  assign rdret.ret    = ret_q;
  assign report_sbe   = ret_valid_q && ret_q.sbe;
  assign report_dbe   = ret_valid_q && ret_q.dbe;
  assign report_table = table_q;
  assign report_addr  = addr_q;

endmodule
