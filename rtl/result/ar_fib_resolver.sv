// Walks the FIB for every key whose decision names a path-list entry, and
// formats the result of every key. The walk reads the path list, the ECMP
// group, the member row, one pair copy per valid candidate slot and the
// adjacency, three cycles per table, and stops reading once a check fails or a
// read is uncorrectable. We use the primary adjacency of the first valid
// candidate and keep stage 47 free for the fast-reroute choice.
module ar_fib_resolver
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_dec_if.dst     dec,
    ar_cfg_if.use_cfg cfg,
    ar_rd_if.req      path_rd,
    ar_rd_if.req      group_rd,
    ar_rd_if.req      member_rd,
    ar_rd_if.req      pair_rd  [PAIR_COPIES],
    ar_rd_if.req      adj_rd,
    ar_res_if.src     res
);

  localparam int unsigned SLOT_W = $clog2(MEMBER_SLOTS);
  localparam int unsigned ROW_OFFSET_W = MEMBER_IDX_W - SLOT_W;
  localparam int unsigned CANDIDATE_W = $clog2(PAIR_COPIES);
  localparam int unsigned HASH_USED_W = MEMBER_IDX_W;

  localparam int unsigned PATH_DATA = ST_PATH + RAM_RD_LAT;
  localparam int unsigned GROUP_DATA = ST_GROUP + RAM_RD_LAT;
  localparam int unsigned MEMBER_DATA = ST_MEMBER + RAM_RD_LAT;
  localparam int unsigned PAIR_DATA = ST_PAIR + RAM_RD_LAT;
  localparam int unsigned PAIR_PICK = PAIR_DATA + 1;
  localparam int unsigned ADJ_DATA = ST_ADJ + RAM_RD_LAT;

  if (ST_GROUP != PATH_DATA + 1 || ST_MEMBER != GROUP_DATA + 1 || ST_PAIR != MEMBER_DATA + 1 ||
      ST_ADJ != PAIR_PICK + 1 || ST_RESULT != ADJ_DATA + 1 || MEMBER_SLOTS != PAIR_COPIES) begin : g_stage_check
    $error("FIB stage offsets do not match the resolver pipeline");
  end

  typedef member_slot_t [MEMBER_SLOTS-1:0] member_row_t;

  typedef struct packed {
    logic                    valid;
    logic                    walk;
    logic                    dbe;
    status_e                 status;
    reason_e                 reason;
    source_e                 source;
    logic [QUEUE_W-1:0]      cpu_queue;
    logic [15:0]             path;
    logic                    acl_hit;
    logic [RULE_W-1:0]       acl_rule;
    acl_action_e             acl_action;
    logic [HASH_USED_W-1:0]  hash;
    logic [MEMBER_IDX_W-1:0] member;
    logic [CANDIDATE_W-1:0]  candidate;
    logic [ADJ_W-1:0]        adj_index;
  } walk_t;

  walk_t                                         step            [  ST_PATH:ADJ_DATA];
  walk_t                                         pipe_q          [ST_PATH+1:ADJ_DATA];

  path_t                                         path_word;
  group_t                                        group_word;
  member_row_t                                   member_row;
  pair_t       [ PAIR_COPIES-1:0]                pair_word;
  logic        [ PAIR_COPIES-1:0]                pair_dbe;
  logic        [ PAIR_COPIES-1:0]                pair_sbe;

  logic        [ROW_OFFSET_W-1:0]                row_mask;
  logic        [ROW_OFFSET_W-1:0]                row_offset;
  logic        [      SLOT_W-1:0]                first_slot;
  logic        [ PAIR_COPIES-1:0][   SLOT_W-1:0] candidate_slot;
  logic        [ PAIR_COPIES-1:0]                candidate_valid;
  logic        [ CANDIDATE_W-1:0]                chosen;

  logic        [  GROUP_LOG2-1:0]                group_addr_d;
  logic        [  GROUP_LOG2-1:0]                group_addr_q;
  logic        [ MEMBER_LOG2-1:0]                member_addr_d;
  logic        [ MEMBER_LOG2-1:0]                member_addr_q;
  logic        [ PAIR_COPIES-1:0][PAIR_LOG2-1:0] pair_addr_d;
  logic        [ PAIR_COPIES-1:0][PAIR_LOG2-1:0] pair_addr_q;
  logic        [ PAIR_COPIES-1:0]                pair_en_d;
  logic        [ PAIR_COPIES-1:0]                pair_en_q;
  logic        [ PAIR_COPIES-1:0][    ADJ_W-1:0] pair_adj_q;
  logic        [ PAIR_COPIES-1:0]                pair_dbe_q;

  walk_t                                         last;
  logic                                          last_dbe;
  result_t                                       result;

  // Read ports
  assign path_rd.en = dec.dec.resolve;
  assign path_rd.addr = dec.dec.path;
  assign path_word = path_t'(path_rd.data[PATH_W-1:0]);

  assign group_rd.en = pipe_q[ST_GROUP].walk;
  assign group_rd.addr = group_addr_q;
  assign group_word = group_t'(group_rd.data[GROUP_W-1:0]);

  assign member_rd.en = pipe_q[ST_MEMBER].walk;
  assign member_rd.addr = member_addr_q;
  assign member_row = member_row_t'(member_rd.data[MEMBER_W-1:0]);

  for (genvar copy = 0; copy < PAIR_COPIES; copy++) begin : g_pair
    assign pair_rd[copy].en = pair_en_q[copy];
    assign pair_rd[copy].addr = pair_addr_q[copy];
    assign pair_word[copy] = pair_t'(pair_rd[copy].data[PAIR_W-1:0]);
    assign pair_dbe[copy] = pair_rd[copy].dbe;
    assign pair_sbe[copy] = pair_rd[copy].sbe;
  end

  assign adj_rd.en   = pipe_q[ST_ADJ].walk;
  assign adj_rd.addr = pipe_q[ST_ADJ].adj_index;

  // Member row and candidate slots
  always_comb begin
    for (int bit_index = 0; bit_index < ROW_OFFSET_W; bit_index++) begin
      row_mask[bit_index] = group_word.rows_log2 > 3'(bit_index);
    end
    row_offset = pipe_q[GROUP_DATA].hash[ROW_OFFSET_W-1:0] & row_mask;
    member_addr_d = group_word.base_row | MEMBER_LOG2'(row_offset);
  end

  always_comb begin
    first_slot = pipe_q[MEMBER_DATA].hash[MEMBER_IDX_W-1:ROW_OFFSET_W];
    chosen = '0;
    for (int candidate = PAIR_COPIES - 1; candidate >= 0; candidate--) begin
      candidate_slot[candidate]  = first_slot + SLOT_W'(candidate);
      candidate_valid[candidate] = member_row[candidate_slot[candidate]].valid;
      pair_addr_d[candidate]     = member_row[candidate_slot[candidate]].pair;
      if (candidate_valid[candidate]) chosen = CANDIDATE_W'(candidate);
    end
  end

  // Walk steps
  always_comb begin
    step[ST_PATH] = '{
        valid: dec.dec.valid,
        walk: dec.dec.resolve,
        dbe: dec.dec.dbe,
        status: dec.dec.status,
        reason: dec.dec.reason,
        source: dec.dec.source,
        cpu_queue: dec.dec.cpu_queue,
        path: dec.dec.path,
        acl_hit: dec.dec.acl_hit,
        acl_rule: dec.dec.acl_rule,
        acl_action: dec.dec.acl_action,
        hash: dec.dec.ecmp_hash[HASH_USED_W-1:0],
        member: '0,
        candidate: '0,
        adj_index: '0
    };
    for (int stage = ST_PATH + 1; stage <= ADJ_DATA; stage++) step[stage] = pipe_q[stage];

    // Path-list entry
    group_addr_d = path_word.group;
    if (pipe_q[PATH_DATA].walk) begin
      if (path_rd.dbe) begin
        step[PATH_DATA].dbe  = 1'b1;
        step[PATH_DATA].walk = 1'b0;
      end else if (!path_word.valid) begin
        step[PATH_DATA].walk   = 1'b0;
        step[PATH_DATA].status = STATUS_DROP;
        step[PATH_DATA].reason = RSN_BAD_PATH;
      end
    end

    // ECMP group
    if (pipe_q[GROUP_DATA].walk) begin
      step[GROUP_DATA].member = {row_offset, SLOT_W'(0)};
      if (group_rd.dbe) begin
        step[GROUP_DATA].dbe  = 1'b1;
        step[GROUP_DATA].walk = 1'b0;
      end else if (!group_word.valid) begin
        step[GROUP_DATA].walk   = 1'b0;
        step[GROUP_DATA].status = STATUS_DROP;
        step[GROUP_DATA].reason = RSN_BAD_GROUP;
      end
    end

    // Member row
    pair_en_d = '0;
    if (pipe_q[MEMBER_DATA].walk) begin
      step[MEMBER_DATA].candidate = chosen;
      step[MEMBER_DATA].member[SLOT_W-1:0] = candidate_slot[chosen];
      if (member_rd.dbe) begin
        step[MEMBER_DATA].dbe  = 1'b1;
        step[MEMBER_DATA].walk = 1'b0;
      end else if (candidate_valid == '0) begin
        step[MEMBER_DATA].walk   = 1'b0;
        step[MEMBER_DATA].status = STATUS_DROP;
        step[MEMBER_DATA].reason = RSN_BAD_MEMBER;
      end else begin
        pair_en_d = candidate_valid;
      end
    end

    // Pair choice
    // Only the chosen candidate's pair can punt the key. The other copies are
    // read for the fast-reroute selector, and this walk never uses them.
    if (pipe_q[PAIR_PICK].walk) begin
      step[PAIR_PICK].adj_index = pair_adj_q[pipe_q[PAIR_PICK].candidate];
      if (pair_dbe_q[pipe_q[PAIR_PICK].candidate]) begin
        step[PAIR_PICK].dbe  = 1'b1;
        step[PAIR_PICK].walk = 1'b0;
      end
    end
  end

  // Stage registers
  // Only the valid and walk bits are reset. The rest is data that a key
  // overwrites before it is used.
  always_ff @(posedge clk) begin
    for (int stage = ST_PATH + 1; stage <= ADJ_DATA; stage++) begin
      pipe_q[stage] <= step[stage-1];
      if (!rst_n) begin
        pipe_q[stage].valid <= 1'b0;
        pipe_q[stage].walk  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    group_addr_q  <= group_addr_d;
    member_addr_q <= member_addr_d;
    pair_addr_q   <= pair_addr_d;
    for (int copy = 0; copy < PAIR_COPIES; copy++) begin
      pair_adj_q[copy] <= pair_word[copy].primary_adj;
    end
    pair_dbe_q <= pair_dbe;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pair_en_q <= '0;
    else pair_en_q <= pair_en_d;
  end

  // Result
  assign last = pipe_q[ADJ_DATA];
  assign last_dbe = last.dbe | (last.walk & adj_rd.dbe);

  always_comb begin
    result = '0;
    if (last_dbe) begin
      result.status = STATUS_ERROR;
      result.reason = RSN_ECC;
    end else begin
      result.status     = last.status;
      result.reason     = last.reason;
      result.source     = last.source;
      result.cpu_queue  = last.cpu_queue;
      result.acl_hit    = last.acl_hit;
      result.acl_rule   = last.acl_rule;
      result.acl_action = last.acl_action;
      result.path       = last.path;
      if (last.walk) begin
        result.adj_index = last.adj_index;
        result.adj_data  = adj_rd.data[ADJ_DATA_W-1:0];
        result.member    = last.member;
      end
    end
  end

  always_ff @(posedge clk) begin
    res.valid <= rst_n && last.valid;
    res.res   <= (rst_n && last.valid) ? result : '0;
  end

  // Pair fields for fast reroute, corrected-error flags
  logic unused_fields;
  assign unused_fields = ^{
      last.hash,
      last.candidate,
      cfg.both_down,
      dec.dec.ecmp_hash[HASH_W-1:HASH_USED_W],
      path_rd.sbe,
      group_rd.sbe,
      member_rd.sbe,
      pair_sbe,
      pair_word,
      adj_rd.sbe
  };

endmodule
