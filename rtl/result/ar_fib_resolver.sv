// Walks the FIB for every key whose decision names a path-list entry, and
// formats the result of every key. The walk reads the path list, the ECMP
// group, the hashed and partner member rows from two copies at once, the
// chosen pair and the adjacency, three cycles per table, and stops reading
// once a check fails or a read is uncorrectable. The fast-reroute selector
// sits between the member rows and the pair read. The reverse-path verdict
// meets the walk in its last stage, where it can turn the result into an
// error punt, a drop or a punt.
module ar_fib_resolver
  import ar_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ar_dec_if.dst     dec,
    ar_cfg_if.use_cfg cfg,
    ar_rd_if.req      path_rd,
    ar_rd_if.req      group_rd,
    ar_rd_if.req      member_rd[MEMBER_COPIES],
    ar_rd_if.req      pair_rd  [  PAIR_COPIES],
    ar_rd_if.req      adj_rd,

    output logic [LIVE_READS-1:0][LIVE_W-1:0] live_index,
    input  logic [LIVE_READS-1:0]             live_up,

    ar_rpf_if.apply rpf,

    ar_res_if.src res,
    output logic failover
);

  localparam int unsigned SLOT_W = $clog2(MEMBER_SLOTS);
  localparam int unsigned ROW_OFFSET_W = MEMBER_IDX_W - SLOT_W;
  localparam int unsigned PARTNER_LSB = MEMBER_IDX_W;

  localparam int unsigned PATH_DATA = ST_PATH + RAM_RD_LAT;
  localparam int unsigned GROUP_DATA = ST_GROUP + RAM_RD_LAT;
  localparam int unsigned MEMBER_DATA = ST_MEMBER + RAM_RD_LAT;
  localparam int unsigned SELECT = ST_FRR_CFG;
  localparam int unsigned PAIR_DATA = ST_PAIR + RAM_RD_LAT;
  localparam int unsigned ADJ_DATA = ST_ADJ + RAM_RD_LAT;

  if (ST_GROUP != PATH_DATA + 1 || ST_MEMBER != GROUP_DATA + 1 || ST_LIVE != MEMBER_DATA ||
      SELECT != ST_LIVE + 1 || ST_PAIR != SELECT + 1 || ST_ADJ != PAIR_DATA + 1 ||
      ST_RESULT != ADJ_DATA + 1) begin : g_stage_check
    $error("FIB stage offsets do not match the resolver pipeline");
  end

  if (MEMBER_COPIES != 2 || PAIR_COPIES != 1) begin : g_copy_check
    $error("the resolver reads two member copies and one pair copy");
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
    logic [HASH_W-1:0]       hash;
    logic                    two_rows;
    logic [ROW_OFFSET_W-1:0] hashed_offset;
    logic [ROW_OFFSET_W-1:0] partner_offset;
    logic [MEMBER_IDX_W-1:0] member;
    logic [PAIR_LOG2-1:0]    pair;
    logic                    backup;
    logic                    failover;
    logic [ADJ_W-1:0]        adj_index;
  } walk_t;

  walk_t                                             step          [  ST_PATH:ADJ_DATA];
  walk_t                                             pipe_q        [ST_PATH+1:ADJ_DATA];

  path_t                                             path_word;
  group_t                                            group_word;
  member_row_t                                       hashed_row;
  member_row_t                                       partner_row;
  pair_t                                             pair_word;

  logic         [ ROW_OFFSET_W-1:0]                  row_mask;
  logic         [ ROW_OFFSET_W-1:0]                  hash_distance;
  logic         [ ROW_OFFSET_W-1:0]                  top_bit;
  logic         [ ROW_OFFSET_W-1:0]                  distance;
  logic         [ ROW_OFFSET_W-1:0]                  hashed_offset;

  logic         [   GROUP_LOG2-1:0]                  group_addr_d;
  logic         [   GROUP_LOG2-1:0]                  group_addr_q;
  logic         [MEMBER_COPIES-1:0][MEMBER_LOG2-1:0] member_addr_d;
  logic         [MEMBER_COPIES-1:0][MEMBER_LOG2-1:0] member_addr_q;
  logic                                              member_dbe;

  frr_outcome_e                                      frr_outcome;
  logic         [    PAIR_LOG2-1:0]                  frr_pair;
  logic                                              frr_backup;
  logic                                              frr_partner;
  logic         [       SLOT_W-1:0]                  frr_slot;
  logic                                              frr_failover;

  walk_t                                             last;
  logic                                              last_dbe;
  logic                                              last_error;
  logic                                              rpf_blocks;
  result_t                                           result;

  // Read ports
  assign path_rd.en = dec.dec.resolve;
  assign path_rd.addr = dec.dec.path;
  assign path_word = path_t'(path_rd.data[PATH_W-1:0]);

  assign group_rd.en = pipe_q[ST_GROUP].walk;
  assign group_rd.addr = group_addr_q;
  assign group_word = group_t'(group_rd.data[GROUP_W-1:0]);

  assign member_rd[0].en = pipe_q[ST_MEMBER].walk;
  assign member_rd[0].addr = member_addr_q[0];
  assign member_rd[1].en = pipe_q[ST_MEMBER].walk && pipe_q[ST_MEMBER].two_rows;
  assign member_rd[1].addr = member_addr_q[1];
  assign hashed_row = member_row_t'(member_rd[0].data[MEMBER_W-1:0]);
  assign partner_row = member_row_t'(member_rd[1].data[MEMBER_W-1:0]);

  assign pair_rd[0].en = pipe_q[ST_PAIR].walk;
  assign pair_rd[0].addr = pipe_q[ST_PAIR].pair;
  assign pair_word = pair_t'(pair_rd[0].data[PAIR_W-1:0]);

  assign adj_rd.en = pipe_q[ST_ADJ].walk;
  assign adj_rd.addr = pipe_q[ST_ADJ].adj_index;

  // Hashed and partner rows
  always_comb begin
    for (int bit_index = 0; bit_index < ROW_OFFSET_W; bit_index++) begin
      row_mask[bit_index] = group_word.rows_log2 > 3'(bit_index);
    end
    top_bit = row_mask ^ (row_mask >> 1);
    hashed_offset = pipe_q[GROUP_DATA].hash[ROW_OFFSET_W-1:0] & row_mask;
    hash_distance = pipe_q[GROUP_DATA].hash[PARTNER_LSB+:ROW_OFFSET_W] & row_mask;
    distance = (hash_distance == '0) ? top_bit : hash_distance;
    member_addr_d[0] = group_word.base_row | MEMBER_LOG2'(hashed_offset);
    member_addr_d[1] = group_word.base_row | MEMBER_LOG2'(hashed_offset ^ distance);
  end

  assign member_dbe = member_rd[0].dbe || (pipe_q[MEMBER_DATA].two_rows && member_rd[1].dbe);

  // Fast-reroute choice
  ar_frr_selector u_selector (
      .clk        (clk),
      .next_hash  (pipe_q[MEMBER_DATA-1].hash),
      .two_rows   (pipe_q[MEMBER_DATA].two_rows),
      .hashed_row (hashed_row),
      .partner_row(partner_row),
      .live_index (live_index),
      .live_up    (live_up),
      .both_down  (cfg.both_down),
      .outcome    (frr_outcome),
      .pair       (frr_pair),
      .backup     (frr_backup),
      .partner    (frr_partner),
      .slot       (frr_slot),
      .failover   (frr_failover)
  );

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
        hash: dec.dec.ecmp_hash,
        two_rows: 1'b0,
        hashed_offset: '0,
        partner_offset: '0,
        member: '0,
        pair: '0,
        backup: 1'b0,
        failover: 1'b0,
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
      step[GROUP_DATA].two_rows = row_mask != '0;
      step[GROUP_DATA].hashed_offset = hashed_offset;
      step[GROUP_DATA].partner_offset = hashed_offset ^ distance;
      if (group_rd.dbe) begin
        step[GROUP_DATA].dbe  = 1'b1;
        step[GROUP_DATA].walk = 1'b0;
      end else if (!group_word.valid) begin
        step[GROUP_DATA].walk   = 1'b0;
        step[GROUP_DATA].status = STATUS_DROP;
        step[GROUP_DATA].reason = RSN_BAD_GROUP;
      end
    end

    // Member rows
    if (pipe_q[MEMBER_DATA].walk && member_dbe) begin
      step[MEMBER_DATA].dbe  = 1'b1;
      step[MEMBER_DATA].walk = 1'b0;
    end

    // Selection
    if (pipe_q[SELECT].walk) begin
      step[SELECT].pair = frr_pair;
      step[SELECT].backup = frr_backup;
      step[SELECT].failover = frr_failover;
      step[SELECT].member = {
        frr_partner ? pipe_q[SELECT].partner_offset : pipe_q[SELECT].hashed_offset, frr_slot
      };
      case (frr_outcome)
        FRR_NO_MEMBER: begin
          step[SELECT].walk   = 1'b0;
          step[SELECT].status = STATUS_DROP;
          step[SELECT].reason = RSN_BAD_MEMBER;
        end
        FRR_DOWN_DROP: begin
          step[SELECT].walk   = 1'b0;
          step[SELECT].status = STATUS_DROP;
          step[SELECT].reason = RSN_BOTH_DOWN;
        end
        FRR_DOWN_PUNT: begin
          step[SELECT].walk      = 1'b0;
          step[SELECT].status    = STATUS_CPU;
          step[SELECT].reason    = RSN_BOTH_DOWN;
          step[SELECT].cpu_queue = '0;
        end
        default: ;
      endcase
    end

    // Pair side
    if (pipe_q[PAIR_DATA].walk) begin
      step[PAIR_DATA].adj_index =
          pipe_q[PAIR_DATA].backup ? pair_word.backup_adj : pair_word.primary_adj;
      if (pair_rd[0].dbe) begin
        step[PAIR_DATA].dbe  = 1'b1;
        step[PAIR_DATA].walk = 1'b0;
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
  end

  // Result
  // An error punt wins, a drop stays, and only then can a failed check drop
  // or punt the result
  assign last = pipe_q[ADJ_DATA];
  assign last_dbe = last.dbe | (last.walk & adj_rd.dbe);
  assign last_error = last_dbe || rpf.verdict == VERDICT_ERROR;
  assign rpf_blocks = rpf.verdict == VERDICT_FAIL && rpf.action != RPF_MARK &&
      last.status != STATUS_DROP;

  always_comb begin
    result = '0;
    result.rpf_verdict = rpf.verdict;
    if (last_error) begin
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
        result.backup    = last.backup;
      end
      if (rpf_blocks) begin
        result.adj_index = '0;
        result.adj_data  = '0;
        result.member    = '0;
        result.backup    = 1'b0;
        if (rpf.action == RPF_PUNT) begin
          result.status    = STATUS_CPU;
          result.reason    = RSN_RPF_PUNT;
          result.cpu_queue = rpf.cpu_queue;
        end else begin
          result.status    = STATUS_DROP;
          result.reason    = RSN_RPF_DROP;
          result.cpu_queue = '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    res.valid <= rst_n && last.valid;
    res.res   <= (rst_n && last.valid) ? result : '0;
    failover  <= rst_n && last.valid && last.walk && !last_error && !rpf_blocks && last.failover;
  end

  // Fields of later stages, corrected-error flags
  logic unused_fields;
  assign unused_fields = ^{
      last.hash,
      last.two_rows,
      last.hashed_offset,
      last.partner_offset,
      last.pair,
      path_rd.sbe,
      group_rd.sbe,
      member_rd[0].sbe,
      member_rd[1].sbe,
      pair_rd[0].sbe,
      adj_rd.sbe,
      rpf.valid
  };

endmodule
