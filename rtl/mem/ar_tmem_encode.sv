// Stored word of a table: data with the check bits of its width, data alone for registers
module ar_tmem_encode
  import ar_pkg::*;
  import ar_tmem_pkg::*;
(
    input  table_e                  table_id,
    input  logic   [    NODE_W-1:0] data,
    output logic   [CODE_MAX_W-1:0] code
);

  logic [   BIND_CODE_W-1:0] bind_code;
  logic [   NODE_CODE_W-1:0] node_code;
  logic [   PATH_CODE_W-1:0] path_code;
  logic [  GROUP_CODE_W-1:0] group_code;
  logic [ MEMBER_CODE_W-1:0] member_code;
  logic [   PAIR_CODE_W-1:0] pair_code;
  logic [    ADJ_CODE_W-1:0] adj_code;
  logic [     EM_CODE_W-1:0] em_code;
  logic [   RULE_CODE_W-1:0] rule_code;
  logic [RPF_MAP_CODE_W-1:0] map_code;
  logic [RPF_SET_CODE_W-1:0] set_code;

  ar_secded_enc #(
      .DATA_W(BIND_W)
  ) u_bind_enc (
      .data(data[BIND_W-1:0]),
      .code(bind_code)
  );

  ar_secded_enc #(
      .DATA_W(NODE_W)
  ) u_node_enc (
      .data(data),
      .code(node_code)
  );

  ar_secded_enc #(
      .DATA_W(PATH_W)
  ) u_path_enc (
      .data(data[PATH_W-1:0]),
      .code(path_code)
  );

  ar_secded_enc #(
      .DATA_W(GROUP_W)
  ) u_group_enc (
      .data(data[GROUP_W-1:0]),
      .code(group_code)
  );

  ar_secded_enc #(
      .DATA_W(MEMBER_W)
  ) u_member_enc (
      .data(data[MEMBER_W-1:0]),
      .code(member_code)
  );

  ar_secded_enc #(
      .DATA_W(PAIR_W)
  ) u_pair_enc (
      .data(data[PAIR_W-1:0]),
      .code(pair_code)
  );

  ar_secded_enc #(
      .DATA_W(ADJ_DATA_W)
  ) u_adj_enc (
      .data(data[ADJ_DATA_W-1:0]),
      .code(adj_code)
  );

  ar_secded_enc #(
      .DATA_W(EM_ENTRY_W)
  ) u_em_enc (
      .data(data[EM_ENTRY_W-1:0]),
      .code(em_code)
  );

  ar_secded_enc #(
      .DATA_W(ACL_RULE_W)
  ) u_rule_enc (
      .data(data[ACL_RULE_W-1:0]),
      .code(rule_code)
  );

  ar_secded_enc #(
      .DATA_W(RPF_MAP_W)
  ) u_map_enc (
      .data(data[RPF_MAP_W-1:0]),
      .code(map_code)
  );

  ar_secded_enc #(
      .DATA_W(RPF_SET_W)
  ) u_set_enc (
      .data(data[RPF_SET_W-1:0]),
      .code(set_code)
  );

  always_comb begin
    unique case (table_id)
      TBL_VRF_BIND: code = CODE_MAX_W'(bind_code);
      TBL_PATH: code = CODE_MAX_W'(path_code);
      TBL_GROUP: code = CODE_MAX_W'(group_code);
      TBL_MEMBER: code = CODE_MAX_W'(member_code);
      TBL_PAIR: code = CODE_MAX_W'(pair_code);
      TBL_ADJ: code = CODE_MAX_W'(adj_code);
      TBL_EM: code = CODE_MAX_W'(em_code);
      TBL_ACL_RULE: code = CODE_MAX_W'(rule_code);
      TBL_RPF_MAP: code = CODE_MAX_W'(map_code);
      TBL_RPF_SET: code = CODE_MAX_W'(set_code);
      TBL_ROOT4, TBL_ROOT6, TBL_RPF_ROOT4, TBL_RPF_ROOT6, TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4,
          TBL_COL5, TBL_COL6, TBL_COL7, TBL_COL8:
      code = node_code;
      default: code = CODE_MAX_W'(data);
    endcase
  end

endmodule
