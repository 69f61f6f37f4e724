// Correction of a stored word by the width of its table
module ar_tmem_decode
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  table_e                  table_id,
    input  logic   [CODE_MAX_W-1:0] code,
    output logic   [    NODE_W-1:0] data,
    output logic                    sbe,
    output logic                    dbe
);

  localparam int unsigned NUM_WIDTHS = 11;

  logic [    BIND_W-1:0] bind_data;
  logic [    NODE_W-1:0] node_data;
  logic [    PATH_W-1:0] path_data;
  logic [   GROUP_W-1:0] group_data;
  logic [  MEMBER_W-1:0] member_data;
  logic [    PAIR_W-1:0] pair_data;
  logic [ADJ_DATA_W-1:0] adj_data;
  logic [EM_ENTRY_W-1:0] em_data;
  logic [ACL_RULE_W-1:0] rule_data;
  logic [ RPF_MAP_W-1:0] map_data;
  logic [ RPF_SET_W-1:0] set_data;
  logic [NUM_WIDTHS-1:0] width_sbe;
  logic [NUM_WIDTHS-1:0] width_dbe;

  ar_secded_dec #(
      .DATA_W(BIND_W)
  ) u_bind_dec (
      .code(code[BIND_CODE_W-1:0]),
      .data(bind_data),
      .sbe (width_sbe[0]),
      .dbe (width_dbe[0])
  );

  ar_secded_dec #(
      .DATA_W(NODE_W)
  ) u_node_dec (
      .code(code[NODE_CODE_W-1:0]),
      .data(node_data),
      .sbe (width_sbe[1]),
      .dbe (width_dbe[1])
  );

  ar_secded_dec #(
      .DATA_W(PATH_W)
  ) u_path_dec (
      .code(code[PATH_CODE_W-1:0]),
      .data(path_data),
      .sbe (width_sbe[2]),
      .dbe (width_dbe[2])
  );

  ar_secded_dec #(
      .DATA_W(GROUP_W)
  ) u_group_dec (
      .code(code[GROUP_CODE_W-1:0]),
      .data(group_data),
      .sbe (width_sbe[3]),
      .dbe (width_dbe[3])
  );

  ar_secded_dec #(
      .DATA_W(MEMBER_W)
  ) u_member_dec (
      .code(code[MEMBER_CODE_W-1:0]),
      .data(member_data),
      .sbe (width_sbe[4]),
      .dbe (width_dbe[4])
  );

  ar_secded_dec #(
      .DATA_W(PAIR_W)
  ) u_pair_dec (
      .code(code[PAIR_CODE_W-1:0]),
      .data(pair_data),
      .sbe (width_sbe[5]),
      .dbe (width_dbe[5])
  );

  ar_secded_dec #(
      .DATA_W(ADJ_DATA_W)
  ) u_adj_dec (
      .code(code[ADJ_CODE_W-1:0]),
      .data(adj_data),
      .sbe (width_sbe[6]),
      .dbe (width_dbe[6])
  );

  ar_secded_dec #(
      .DATA_W(EM_ENTRY_W)
  ) u_em_dec (
      .code(code[EM_CODE_W-1:0]),
      .data(em_data),
      .sbe (width_sbe[7]),
      .dbe (width_dbe[7])
  );

  ar_secded_dec #(
      .DATA_W(ACL_RULE_W)
  ) u_rule_dec (
      .code(code[RULE_CODE_W-1:0]),
      .data(rule_data),
      .sbe (width_sbe[8]),
      .dbe (width_dbe[8])
  );

  ar_secded_dec #(
      .DATA_W(RPF_MAP_W)
  ) u_map_dec (
      .code(code[RPF_MAP_CODE_W-1:0]),
      .data(map_data),
      .sbe (width_sbe[9]),
      .dbe (width_dbe[9])
  );

  ar_secded_dec #(
      .DATA_W(RPF_SET_W)
  ) u_set_dec (
      .code(code[RPF_SET_CODE_W-1:0]),
      .data(set_data),
      .sbe (width_sbe[10]),
      .dbe (width_dbe[10])
  );

  logic [3:0] width;

  always_comb begin
    unique case (table_id)
      TBL_VRF_BIND: width = 4'd0;
      TBL_PATH:     width = 4'd2;
      TBL_GROUP:    width = 4'd3;
      TBL_MEMBER:   width = 4'd4;
      TBL_PAIR:     width = 4'd5;
      TBL_ADJ:      width = 4'd6;
      TBL_EM:       width = 4'd7;
      TBL_ACL_RULE: width = 4'd8;
      TBL_RPF_MAP:  width = 4'd9;
      TBL_RPF_SET:  width = 4'd10;
      default:      width = 4'd1;
    endcase

    unique case (width)
      4'd0: data = NODE_W'(bind_data);
      4'd2: data = NODE_W'(path_data);
      4'd3: data = NODE_W'(group_data);
      4'd4: data = NODE_W'(member_data);
      4'd5: data = NODE_W'(pair_data);
      4'd6: data = NODE_W'(adj_data);
      4'd7: data = NODE_W'(em_data);
      4'd8: data = NODE_W'(rule_data);
      4'd9: data = NODE_W'(map_data);
      4'd10: data = NODE_W'(set_data);
      default: data = node_data;
    endcase
  end

  // width never passes NUM_WIDTHS - 1, the padding only keeps the index in range
  logic [15:0] sbe_padded;
  logic [15:0] dbe_padded;

  assign sbe_padded = 16'(width_sbe);
  assign dbe_padded = 16'(width_dbe);
  assign sbe = sbe_padded[width];
  assign dbe = dbe_padded[width];

endmodule
