// Table memory geometry, SECDED layout and memory target numbering
package ar_tmem_pkg;
  import ar_pkg::*;

  // A stored word is {check bits of every segment, data}, in segments of at most 64 data bits
  localparam int unsigned ECC_SEG_MAX = 64;
  localparam int unsigned ECC_CHECK_MAX = 8;

  function automatic int unsigned ecc_seg_w(int unsigned data_w);
    return (data_w < ECC_SEG_MAX) ? data_w : ECC_SEG_MAX;
  endfunction

  function automatic int unsigned ecc_segments(int unsigned data_w);
    return (data_w + ecc_seg_w(data_w) - 1) / ecc_seg_w(data_w);
  endfunction

  // Fewest check bits whose odd-weight columns of weight 3 and up cover the segment
  function automatic int unsigned ecc_check_w(int unsigned data_w);
    int unsigned check_w;
    check_w = 4;
    while (((1 << (check_w - 1)) - check_w) < ecc_seg_w(data_w)) check_w++;
    return check_w;
  endfunction

  function automatic int unsigned ecc_code_w(int unsigned data_w);
    return data_w + ecc_segments(data_w) * ecc_check_w(data_w);
  endfunction

  // Hsiao column of data bit `index`, taking odd weights from 3 up, each in ascending order
  function automatic logic [ECC_CHECK_MAX-1:0] hsiao_column(int unsigned check_w,
                                                            int unsigned index);
    int unsigned found;
    found = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned value = 0; value < (1 << check_w); value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return ECC_CHECK_MAX'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

  // Stored word widths
  localparam int unsigned BIND_CODE_W = ecc_code_w(BIND_W);
  localparam int unsigned NODE_CODE_W = ecc_code_w(NODE_W);
  localparam int unsigned PATH_CODE_W = ecc_code_w(PATH_W);
  localparam int unsigned GROUP_CODE_W = ecc_code_w(GROUP_W);
  localparam int unsigned MEMBER_CODE_W = ecc_code_w(MEMBER_W);
  localparam int unsigned PAIR_CODE_W = ecc_code_w(PAIR_W);
  localparam int unsigned ADJ_CODE_W = ecc_code_w(ADJ_DATA_W);
  localparam int unsigned EM_CODE_W = ecc_code_w(EM_ENTRY_W);
  localparam int unsigned RULE_CODE_W = ecc_code_w(ACL_RULE_W);
  localparam int unsigned RPF_MAP_CODE_W = ecc_code_w(RPF_MAP_W);
  localparam int unsigned RPF_SET_CODE_W = ecc_code_w(RPF_SET_W);
  localparam int unsigned CODE_MAX_W = NODE_CODE_W;

  // Memory targets, each with its own pending-operation register
  localparam int unsigned TGT_VRF_BIND = 0;
  localparam int unsigned TGT_ROOT4 = 1;
  localparam int unsigned TGT_ROOT6 = 2;
  localparam int unsigned TGT_COL_FIRST = 3;
  localparam int unsigned TGT_PATH = TGT_COL_FIRST + NUM_COLS * NUM_BANKS;
  localparam int unsigned TGT_GROUP = TGT_PATH + 1;
  localparam int unsigned TGT_MEMBER_FIRST = TGT_GROUP + 1;
  localparam int unsigned TGT_PAIR_FIRST = TGT_MEMBER_FIRST + MEMBER_COPIES;
  localparam int unsigned TGT_ADJ = TGT_PAIR_FIRST + PAIR_COPIES;
  localparam int unsigned TGT_EM_FIRST = TGT_ADJ + 1;
  localparam int unsigned TGT_RULE_FIRST = TGT_EM_FIRST + NUM_EM_TABLES;
  localparam int unsigned TGT_RPF_ROOT4 = TGT_RULE_FIRST + ACL_RULE_COPIES;
  localparam int unsigned TGT_RPF_ROOT6 = TGT_RPF_ROOT4 + 1;
  localparam int unsigned TGT_RPF_MAP = TGT_RPF_ROOT6 + 1;
  localparam int unsigned TGT_RPF_SET = TGT_RPF_MAP + 1;
  localparam int unsigned NUM_RAMS = TGT_RPF_SET + 1;

  localparam int unsigned CFG_PORT_BIND = 0;
  localparam int unsigned CFG_PROFILE = 1;
  localparam int unsigned CFG_CARVE = 2;
  localparam int unsigned CFG_RESULT = 3;
  localparam int unsigned CFG_FRR = 4;
  localparam int unsigned CFG_STASH = 5;
  localparam int unsigned CFG_ACL_ROOT = 6;
  localparam int unsigned NUM_CFG = 7;
  localparam int unsigned SMALL_FIRST = CFG_CARVE;
  localparam int unsigned SMALL_GROUPS = CFG_STASH - CFG_CARVE + 1;

  localparam int unsigned NUM_TARGETS = NUM_RAMS + NUM_CFG;

  typedef logic [NUM_TARGETS-1:0] targets_t;

  // Carve map as the lane sees it, one owner per bank of each column
  typedef owner_e [NUM_COLS-1:0][NUM_BANKS-1:0] carve_t;

  // Search ports of a column, in the order of their error reports
  localparam int unsigned COL_PORT_LPM = 0;
  localparam int unsigned COL_PORT_ACL = 1;
  localparam int unsigned COL_PORT_RPF = 2;
  localparam int unsigned COL_PORTS = 3;

  function automatic int unsigned col_target(int unsigned col, int unsigned bank);
    return TGT_COL_FIRST + col * NUM_BANKS + bank;
  endfunction

  // Depths at a given TABLE_SHIFT, log2 of words per RAM
  function automatic int unsigned deepest_ram_log2(int unsigned shift);
    int unsigned deepest;
    deepest = VRF_W > ROOT_LOG2 ? VRF_W : ROOT_LOG2;
    for (int unsigned col = 0; col < NUM_COLS; col++)
    if (scaled_log2(COL_ROWS_LOG2[col], shift) > deepest)
      deepest = scaled_log2(COL_ROWS_LOG2[col], shift);
    if (scaled_log2(PATH_LOG2, shift) > deepest) deepest = scaled_log2(PATH_LOG2, shift);
    if (scaled_log2(GROUP_LOG2, shift) > deepest) deepest = scaled_log2(GROUP_LOG2, shift);
    if (scaled_log2(MEMBER_LOG2, shift) > deepest) deepest = scaled_log2(MEMBER_LOG2, shift);
    if (scaled_log2(PAIR_LOG2, shift) > deepest) deepest = scaled_log2(PAIR_LOG2, shift);
    if (scaled_log2(ADJ_LOG2, shift) > deepest) deepest = scaled_log2(ADJ_LOG2, shift);
    if (scaled_log2(EM_LOG2, shift) > deepest) deepest = scaled_log2(EM_LOG2, shift);
    if (scaled_log2(ACL_RULE_LOG2, shift) > deepest) deepest = scaled_log2(ACL_RULE_LOG2, shift);
    if (scaled_log2(RPF_MAP_LOG2, shift) > deepest) deepest = scaled_log2(RPF_MAP_LOG2, shift);
    if (scaled_log2(RPF_SET_LOG2, shift) > deepest) deepest = scaled_log2(RPF_SET_LOG2, shift);
    return deepest;
  endfunction

  // Every RAM of a lane by target number: its table, depth and the address bits that name it
  function automatic table_e ram_table(int unsigned target);
    if (target == TGT_VRF_BIND) return TBL_VRF_BIND;
    if (target == TGT_ROOT4) return TBL_ROOT4;
    if (target == TGT_ROOT6) return TBL_ROOT6;
    if (target < TGT_PATH) return table_e'(int'(TBL_COL1) + (target - TGT_COL_FIRST) / NUM_BANKS);
    if (target == TGT_PATH) return TBL_PATH;
    if (target == TGT_GROUP) return TBL_GROUP;
    if (target < TGT_PAIR_FIRST) return TBL_MEMBER;
    if (target < TGT_ADJ) return TBL_PAIR;
    if (target == TGT_ADJ) return TBL_ADJ;
    if (target < TGT_RULE_FIRST) return TBL_EM;
    if (target < TGT_RPF_ROOT4) return TBL_ACL_RULE;
    if (target == TGT_RPF_ROOT4) return TBL_RPF_ROOT4;
    if (target == TGT_RPF_ROOT6) return TBL_RPF_ROOT6;
    if (target == TGT_RPF_MAP) return TBL_RPF_MAP;
    return TBL_RPF_SET;
  endfunction

  function automatic int unsigned ram_depth_log2(int unsigned target, int unsigned shift);
    case (ram_table(
        target
    ))
      TBL_VRF_BIND: return VRF_W;
      TBL_ROOT4, TBL_ROOT6, TBL_RPF_ROOT4, TBL_RPF_ROOT6: return ROOT_LOG2;
      TBL_RPF_MAP: return scaled_log2(RPF_MAP_LOG2, shift);
      TBL_RPF_SET: return scaled_log2(RPF_SET_LOG2, shift);
      TBL_PATH: return scaled_log2(PATH_LOG2, shift);
      TBL_GROUP: return scaled_log2(GROUP_LOG2, shift);
      TBL_MEMBER: return scaled_log2(MEMBER_LOG2, shift);
      TBL_PAIR: return scaled_log2(PAIR_LOG2, shift);
      TBL_ADJ: return scaled_log2(ADJ_LOG2, shift);
      TBL_EM: return scaled_log2(EM_LOG2, shift);
      TBL_ACL_RULE: return scaled_log2(ACL_RULE_LOG2, shift);
      default: return scaled_log2(COL_ROWS_LOG2[(target-TGT_COL_FIRST)/NUM_BANKS], shift);
    endcase
  endfunction

  function automatic logic [ADDR_W-1:0] ram_addr_prefix(int unsigned target, int unsigned shift);
    if (ram_table(target) == TBL_EM) return ADDR_W'(target - TGT_EM_FIRST) << EM_LOG2;
    if (target >= TGT_COL_FIRST && target < TGT_PATH)
      return ADDR_W'((target - TGT_COL_FIRST) % NUM_BANKS) << ram_depth_log2(target, shift);
    return '0;
  endfunction

  // Stage at which a table is read. The hit counters are not read by keys here.
  localparam int unsigned STAGE_W = 6;

  function automatic logic [STAGE_W-1:0] table_stage(table_e table_id, logic [2:0] carve_word);
    unique case (table_id)
      TBL_VRF_BIND, TBL_PORT_BIND, TBL_ROOT4, TBL_ROOT6: return STAGE_W'(ST_ROOT);
      TBL_PROFILE: return STAGE_W'(ST_PROFILE);
      TBL_COL1, TBL_COL2, TBL_COL3, TBL_COL4, TBL_COL5, TBL_COL6, TBL_COL7, TBL_COL8:
      return STAGE_W'(col_stage(int'(table_id) - int'(TBL_COL1)));
      TBL_CARVE: return STAGE_W'(col_stage(int'(carve_word)));
      TBL_RESULT_CFG: return STAGE_W'(ST_RESULT_CFG);
      TBL_PATH: return STAGE_W'(ST_PATH);
      TBL_GROUP: return STAGE_W'(ST_GROUP);
      TBL_MEMBER: return STAGE_W'(ST_MEMBER);
      TBL_PAIR: return STAGE_W'(ST_PAIR);
      TBL_FRR_CFG: return STAGE_W'(ST_FRR_CFG);
      TBL_ADJ: return STAGE_W'(ST_ADJ);
      TBL_EM: return STAGE_W'(ST_EM);
      TBL_STASH: return STAGE_W'(ST_STASH);
      TBL_ACL_ROOT: return STAGE_W'(ST_ACL_ROOT);
      TBL_ACL_RULE: return STAGE_W'(ST_ACL_RULE);
      TBL_RPF_ROOT4, TBL_RPF_ROOT6: return STAGE_W'(ST_ROOT);
      TBL_RPF_MAP: return STAGE_W'(ST_RPF_MAP);
      TBL_RPF_SET: return STAGE_W'(ST_RPF_SET);
      default: return '0;
    endcase
  endfunction

endpackage
