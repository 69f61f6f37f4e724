// Update engine types and per-table facts
package ar_upd_pkg;
  import ar_pkg::*;

  localparam int unsigned STAGE_W = $clog2(ST_ADJ + 1);
  localparam int unsigned PART_W = $clog2(MAX_WAVE);
  localparam int unsigned PART_COUNT_W = PART_W + 1;
  localparam int unsigned BEAT_W = $clog2(BEATS_MAX);
  localparam int unsigned QUEUE_DEPTH = 128;
  localparam int unsigned RECORD_DEPTH = 16;
  localparam int unsigned RECORD_COUNT_W = $clog2(RECORD_DEPTH) + 1;
  localparam int unsigned ERROR_COUNT_MAX = 15;
  localparam int unsigned UNSUPPORTED_MAX = 255;
  localparam int unsigned EM_INSERT_BEATS = 6;
  localparam int unsigned EM_DELETE_BEATS = 5;
  localparam int unsigned EM_REPAIR_BEATS = 1;

  // One in-place write held in the commit buffer
  typedef struct packed {
    table_e            table_id;
    logic [ADDR_W-1:0] addr;
    logic [NODE_W-1:0] data;
  } part_t;

  typedef enum logic [3:0] {
    UPD_OK          = 4'd0,
    UPD_ERR_KIND    = 4'd1,
    UPD_ERR_TABLE   = 4'd2,
    UPD_ERR_RANGE   = 4'd3,
    UPD_ERR_LENGTH  = 4'd4,
    UPD_ERR_EARLY   = 4'd5,
    UPD_ERR_NO_LAST = 4'd6,
    UPD_ERR_COMMIT  = 4'd7,
    UPD_ERR_PART    = 4'd8
  } upd_error_e;

  // Tables that write, burst and fill may name
  function automatic logic table_writable(logic [TABLE_W-1:0] id);
    return id <= TBL_CARVE || (id >= TBL_RESULT_CFG && id <= TBL_RPF_SET);
  endfunction

  function automatic int unsigned table_depth_log2(logic [TABLE_W-1:0] id, int unsigned shift);
    case (id)
      TBL_VRF_BIND:  return VRF_W;
      TBL_PORT_BIND: return PORT_W;
      TBL_PROFILE:   return PROF_W + 2;
      TBL_ROOT4:     return ROOT_LOG2;
      TBL_ROOT6:     return ROOT_LOG2;
      TBL_CARVE:     return $clog2(NUM_COLS);
      TBL_PATH:      return scaled_log2(PATH_LOG2, shift);
      TBL_GROUP:     return scaled_log2(GROUP_LOG2, shift);
      TBL_MEMBER:    return scaled_log2(MEMBER_LOG2, shift);
      TBL_PAIR:      return scaled_log2(PAIR_LOG2, shift);
      TBL_ADJ:       return scaled_log2(ADJ_LOG2, shift);
      TBL_EM_LIMIT:  return EM_CLASS_W;
      TBL_RPF_ROOT4: return ROOT_LOG2;
      TBL_RPF_ROOT6: return ROOT_LOG2;
      TBL_RPF_MAP:   return scaled_log2(RPF_MAP_LOG2, shift);
      TBL_RPF_SET:   return scaled_log2(RPF_SET_LOG2, shift);
      default: begin
        if (id >= TBL_COL1 && id <= TBL_COL8)
          return scaled_log2(COL_ROWS_LOG2[3'(id-TBL_COL1)], shift) + BANK_W;
        return 0;
      end
    endcase
  endfunction

  // Node-sized tables take up to eight beats, RPF sets four, member rows three, every other
  // table one
  function automatic logic [BEAT_W-1:0] table_beats_m1_max(logic [TABLE_W-1:0] id);
    if (id >= TBL_PROFILE && id <= TBL_COL8) return BEAT_W'(BEATS_MAX - 1);
    if (id == TBL_RPF_ROOT4 || id == TBL_RPF_ROOT6) return BEAT_W'(BEATS_MAX - 1);
    if (id == TBL_RPF_SET) return BEAT_W'((RPF_SET_W + UPD_W - 1) / UPD_W - 1);
    if (id == TBL_MEMBER) return BEAT_W'((MEMBER_W + UPD_W - 1) / UPD_W - 1);
    return '0;
  endfunction

  // A carve word is written at the stage of the column it describes
  function automatic logic [STAGE_W-1:0] table_stage(logic [TABLE_W-1:0] id,
                                                     logic [$clog2(NUM_COLS)-1:0] column);
    case (id)
      TBL_VRF_BIND:   return STAGE_W'(ST_VRF_BIND);
      TBL_PORT_BIND:  return STAGE_W'(ST_PORT_BIND);
      TBL_PROFILE:    return STAGE_W'(ST_PROFILE);
      TBL_ROOT4:      return STAGE_W'(ST_ROOT);
      TBL_ROOT6:      return STAGE_W'(ST_ROOT);
      TBL_CARVE:      return STAGE_W'(col_stage(32'(column)));
      TBL_EM:         return STAGE_W'(ST_EM);
      TBL_STASH:      return STAGE_W'(ST_STASH);
      TBL_RESULT_CFG: return STAGE_W'(ST_RESULT_CFG);
      TBL_PATH:       return STAGE_W'(ST_PATH);
      TBL_GROUP:      return STAGE_W'(ST_GROUP);
      TBL_MEMBER:     return STAGE_W'(ST_MEMBER);
      TBL_PAIR:       return STAGE_W'(ST_PAIR);
      TBL_ADJ:        return STAGE_W'(ST_ADJ);
      TBL_FRR_CFG:    return STAGE_W'(ST_FRR_CFG);
      TBL_RPF_ROOT4:  return STAGE_W'(ST_ROOT);
      TBL_RPF_ROOT6:  return STAGE_W'(ST_ROOT);
      TBL_RPF_MAP:    return STAGE_W'(ST_RPF_MAP);
      TBL_RPF_SET:    return STAGE_W'(ST_RPF_SET);
      default: begin
        if (id >= TBL_COL1 && id <= TBL_COL8) return STAGE_W'(col_stage(32'(id - TBL_COL1)));
        return '0;
      end
    endcase
  endfunction

endpackage
