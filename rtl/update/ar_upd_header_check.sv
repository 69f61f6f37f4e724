// Checks of one update header beat, read as a message and as a commit part
module ar_upd_header_check
  import ar_pkg::*;
  import ar_upd_pkg::*;
#(
    parameter int unsigned TABLE_SHIFT = 0
) (
    // The aux field matters only to repair, which performs nothing yet
    /* verilator lint_off UNUSEDSIGNAL */
    input  msg_hdr_t                 hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output upd_error_e               error,
    output logic                     part_ok,
    output logic       [STAGE_W-1:0] stage
);

  localparam int unsigned NUM_TABLE_IDS = 1 << TABLE_W;

  // The rule-set roots and the rules take stream writes too. Exact match, stash and counters
  // stay with the insert engine and the indirect read.
  function automatic logic stream_writable(logic [TABLE_W-1:0] id);
    return table_writable(id) || id == TBL_ACL_ROOT || id == TBL_ACL_RULE;
  endfunction

  function automatic int unsigned words_log2(logic [TABLE_W-1:0] id, int unsigned shift);
    if (id == TBL_ACL_ROOT) return $clog2(NUM_RULE_SETS);
    if (id == TBL_ACL_RULE) return scaled_log2(ACL_RULE_LOG2, shift);
    return table_depth_log2(id, shift);
  endfunction

  function automatic logic [BEAT_W-1:0] beats_m1_max(logic [TABLE_W-1:0] id);
    if (id == TBL_ACL_ROOT) return BEAT_W'(BEATS_MAX - 1);
    if (id == TBL_ACL_RULE) return BEAT_W'((ACL_RULE_W + UPD_W - 1) / UPD_W - 1);
    return table_beats_m1_max(id);
  endfunction

  function automatic logic [STAGE_W-1:0] write_stage(logic [TABLE_W-1:0] id,
                                                     logic [$clog2(NUM_COLS)-1:0] column);
    if (id == TBL_ACL_ROOT) return STAGE_W'(ST_ACL_ROOT);
    if (id == TBL_ACL_RULE) return STAGE_W'(ST_ACL_RULE);
    return table_stage(id, column);
  endfunction

  logic [ADDR_W:0] last_word;
  logic [NUM_TABLE_IDS-1:0] past_end_by_table;
  logic past_end;
  logic profile_word3;
  logic kind_known;
  logic table_bad;
  logic range_bad;
  logic length_bad;
  logic em_kind;
  logic [BEAT_W-1:0] em_beats_m1;

  // Range
  assign last_word = {1'b0, hdr.addr} + (ADDR_W + 1)'(hdr.count);

  for (genvar id = 0; id < NUM_TABLE_IDS; id++) begin : g_limit
    localparam int unsigned LOG2 = words_log2(TABLE_W'(id), TABLE_SHIFT);
    assign past_end_by_table[id] = |(last_word >> LOG2);
  end

  assign past_end = past_end_by_table[hdr.table_id];
  assign profile_word3 = hdr.table_id == TBL_PROFILE &&
      (COUNT_W + 1)'(hdr.addr[1:0]) + (COUNT_W + 1)'(hdr.count) >
      (COUNT_W + 1)'(PROFILE_WORDS - 1);

  // Kind-specific rules
  assign kind_known = hdr.kind <= MSG_EM_REPAIR;
  assign em_kind = hdr.kind inside {MSG_EM_INSERT, MSG_EM_DELETE, MSG_EM_REPAIR};

  always_comb begin
    case (hdr.kind)
      MSG_EM_INSERT: em_beats_m1 = BEAT_W'(EM_INSERT_BEATS - 1);
      MSG_EM_DELETE: em_beats_m1 = BEAT_W'(EM_DELETE_BEATS - 1);
      default:       em_beats_m1 = BEAT_W'(EM_REPAIR_BEATS - 1);
    endcase
  end

  always_comb begin
    table_bad  = 1'b0;
    range_bad  = 1'b0;
    length_bad = 1'b0;
    if (em_kind) begin
      table_bad  = hdr.table_id != TBL_EM;
      length_bad = hdr.beats_m1 != em_beats_m1;
    end else if (hdr.kind != MSG_COMMIT) begin
      table_bad = !stream_writable(hdr.table_id);
      range_bad = past_end || profile_word3;
      length_bad = hdr.beats_m1 > beats_m1_max(hdr.table_id) ||
          (hdr.kind == MSG_WRITE && hdr.count != '0);
    end
  end

  // The lowest code wins when a header has several faults
  always_comb begin
    if (!kind_known) error = UPD_ERR_KIND;
    else if (table_bad) error = UPD_ERR_TABLE;
    else if (range_bad) error = UPD_ERR_RANGE;
    else if (length_bad) error = UPD_ERR_LENGTH;
    else if (hdr.kind == MSG_COMMIT && hdr.count > COUNT_W'(MAX_WAVE)) error = UPD_ERR_COMMIT;
    else error = UPD_OK;
  end

  assign part_ok = hdr.kind == MSG_WRITE && error == UPD_OK;
  assign stage   = write_stage(hdr.table_id, hdr.addr[$clog2(NUM_COLS)-1:0]);

endmodule
