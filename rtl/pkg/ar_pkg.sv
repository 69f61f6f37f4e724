// Araucaria-FIB shared definitions
package ar_pkg;

  // Lanes and key fields
  localparam int unsigned NUM_LANES = 2;
  localparam int unsigned HDR_W = 320;
  localparam int unsigned HDR_BYTES = HDR_W / 8;
  localparam int unsigned PORT_W = 8;
  localparam int unsigned NUM_PORTS = 1 << PORT_W;
  localparam int unsigned VRF_W = 12;
  localparam int unsigned NUM_VRFS = 1 << VRF_W;
  localparam int unsigned PROF_W = 4;
  localparam int unsigned NUM_PROFILES = 1 << PROF_W;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned EPOCH_W = 16;
  localparam int unsigned STAMP_W = 8;

  // Lane timing
  localparam int unsigned SLACK_B = 16;
  localparam int unsigned LATENCY_L = 72;
  localparam int unsigned SLIP_DEPTH = 32;
  localparam int unsigned RESULT_DEPTH = 128;
  localparam int unsigned MAX_WAVE = 16;
  localparam int unsigned WAVE_CNT_W = 5;

  // Stage offsets: the cycle after issue in which a RAM's address is presented
  localparam int unsigned ST_VRF_BIND = 0;
  localparam int unsigned ST_PORT_BIND = 0;
  localparam int unsigned ST_ROOT = 0;
  localparam int unsigned ST_PROFILE = 2;
  localparam int unsigned ST_ACL_ROOT = 3;
  localparam int unsigned ST_KB_KEYS = 4;
  localparam int unsigned ST_KB_HASH = 5;
  localparam int unsigned ST_EM = 5;
  localparam int unsigned ST_STASH = 7;
  localparam int unsigned ST_COL_FIRST = 5;
  localparam int unsigned COL_SPACING = 3;
  localparam int unsigned ST_LPM_RES = 29;
  localparam int unsigned ST_ACL_RULE = 29;
  localparam int unsigned ST_SRC_RES = 34;
  localparam int unsigned ST_RESULT_CFG = 34;
  localparam int unsigned ST_PATH = 35;
  localparam int unsigned ST_GROUP = 38;
  localparam int unsigned ST_MEMBER = 41;
  localparam int unsigned ST_LIVE = 43;
  localparam int unsigned ST_FRR_CFG = 44;
  localparam int unsigned ST_PAIR = 45;
  localparam int unsigned ST_ADJ = 48;
  localparam int unsigned ST_RESULT = 51;
  localparam int unsigned ST_RPF_MAP = 30;
  localparam int unsigned ST_RPF_SET = 33;
  localparam int unsigned ST_RPF_VERDICT = ST_RESULT - 1;
  localparam int unsigned ST_LAST_READ = ST_ADJ;
  localparam int unsigned RAM_RD_LAT = 2;

  // Search columns
  localparam int unsigned NUM_COLS = 8;
  localparam int unsigned NUM_BANKS = 4;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned COL_ADDR_W = 16;
  localparam int unsigned COL_ROWS_LOG2[NUM_COLS] = '{9, 9, 10, 10, 11, 12, 14, 14};
  localparam int unsigned NODE_W = 512;

  function automatic int unsigned col_stage(int unsigned col);
    return ST_COL_FIRST + COL_SPACING * col;
  endfunction

  // Table sizes at full depth, log2 of words per lane copy
  localparam int unsigned ROOT_LOG2 = VRF_W;
  localparam int unsigned EM_LOG2 = 14;
  localparam int unsigned STASH_DEPTH = 64;
  localparam int unsigned ACL_RULE_LOG2 = 13;
  localparam int unsigned NUM_RULE_SETS = 16;
  localparam int unsigned PATH_LOG2 = 16;
  localparam int unsigned GROUP_LOG2 = 14;
  localparam int unsigned MEMBER_LOG2 = 14;
  localparam int unsigned PAIR_LOG2 = 14;
  localparam int unsigned ADJ_LOG2 = 14;
  localparam int unsigned PAIR_COPIES = 1;
  localparam int unsigned MEMBER_COPIES = 2;
  localparam int unsigned MIN_TABLE_LOG2 = 4;
  localparam int unsigned RPF_MAP_LOG2 = PATH_LOG2;
  localparam int unsigned RPF_SET_LOG2 = 12;

  // Depth reduction for tests: big tables shrink by 2**shift, never below 16 words
  function automatic int unsigned scaled_log2(int unsigned full_log2, int unsigned shift);
    if (full_log2 < shift + MIN_TABLE_LOG2) return MIN_TABLE_LOG2;
    return full_log2 - shift;
  endfunction

  // Table identifiers on the update channel and the operation path
  localparam int unsigned TABLE_W = 5;
  typedef enum logic [TABLE_W-1:0] {
    TBL_VRF_BIND   = 5'd0,
    TBL_PORT_BIND  = 5'd1,
    TBL_PROFILE    = 5'd2,
    TBL_ROOT4      = 5'd3,
    TBL_ROOT6      = 5'd4,
    TBL_COL1       = 5'd5,
    TBL_COL2       = 5'd6,
    TBL_COL3       = 5'd7,
    TBL_COL4       = 5'd8,
    TBL_COL5       = 5'd9,
    TBL_COL6       = 5'd10,
    TBL_COL7       = 5'd11,
    TBL_COL8       = 5'd12,
    TBL_CARVE      = 5'd13,
    TBL_EM         = 5'd14,
    TBL_STASH      = 5'd15,
    TBL_ACL_ROOT   = 5'd16,
    TBL_ACL_RULE   = 5'd17,
    TBL_ACL_COUNT  = 5'd18,
    TBL_RESULT_CFG = 5'd19,
    TBL_PATH       = 5'd20,
    TBL_GROUP      = 5'd21,
    TBL_MEMBER     = 5'd22,
    TBL_PAIR       = 5'd23,
    TBL_ADJ        = 5'd24,
    TBL_FRR_CFG    = 5'd25,
    TBL_EM_LIMIT   = 5'd26,
    TBL_RPF_ROOT4  = 5'd27,
    TBL_RPF_ROOT6  = 5'd28,
    TBL_RPF_MAP    = 5'd29,
    TBL_RPF_SET    = 5'd30
  } table_e;

  localparam int unsigned PROFILE_WORDS = 3;
  localparam int unsigned MEMBER_SLOTS = 4;
  localparam int unsigned ADJ_DATA_W = 64;

  // Update channel
  localparam int unsigned UPD_W = 64;
  localparam int unsigned ADDR_W = 20;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned BEATS_MAX = NODE_W / UPD_W;

  typedef enum logic [3:0] {
    MSG_WRITE     = 4'd0,
    MSG_BURST     = 4'd1,
    MSG_FILL      = 4'd2,
    MSG_EM_INSERT = 4'd3,
    MSG_EM_DELETE = 4'd4,
    MSG_COMMIT    = 4'd5,
    MSG_EM_REPAIR = 4'd6
  } msg_e;

  typedef struct packed {
    msg_e               kind;
    table_e             table_id;
    logic [2:0]         beats_m1;
    logic [ADDR_W-1:0]  addr;
    logic [COUNT_W-1:0] count;
    logic [15:0]        aux;
  } msg_hdr_t;

  // Operation path from the update engine to a lane's table memory
  typedef enum logic [2:0] {
    OP_WRITE  = 3'd0,
    OP_FILL   = 3'd1,
    OP_READ   = 3'd2,
    OP_EMQUAD = 3'd3,
    OP_NOP    = 3'd4
  } op_e;

  localparam int unsigned RTAG_W = 4;

  typedef struct packed {
    op_e                kind;
    logic               wave;
    logic               wave_last;
    table_e             table_id;
    logic [ADDR_W-1:0]  addr;
    logic [COUNT_W-1:0] count_m1;
    logic [RTAG_W-1:0]  rtag;
    logic [NODE_W-1:0]  data;
  } op_t;

  typedef struct packed {
    logic [RTAG_W-1:0] rtag;
    logic              sbe;
    logic              dbe;
    logic [NODE_W-1:0] data;
  } rdret_t;

  // Profiles
  localparam int unsigned KEY_W = 296;
  localparam int unsigned KEY_BYTES = KEY_W / 8;
  localparam int unsigned BYTE_SEL_W = 6;

  typedef enum logic [1:0] {
    SRC_NONE = 2'd0,
    SRC_LPM  = 2'd1,
    SRC_EM   = 2'd2,
    SRC_ACL  = 2'd3
  } source_e;

  // Reverse-path check settings of a profile; code 3 of mode reads as off, of action as drop
  typedef enum logic [1:0] {
    RPF_OFF    = 2'd0,
    RPF_LOOSE  = 2'd1,
    RPF_STRICT = 2'd2
  } rpf_mode_e;

  typedef enum logic [1:0] {
    RPF_DROP = 2'd0,
    RPF_PUNT = 2'd1,
    RPF_MARK = 2'd2
  } rpf_action_e;

  typedef struct packed {
    logic [29:0]                         spare;
    logic [3:0]                          rpf_queue;
    rpf_action_e                         rpf_action;
    logic                                rpf_allow_default;
    rpf_mode_e                           rpf_mode;
    logic [BYTE_SEL_W-1:0]               rpf_offset;
    source_e [2:0]                       precedence;
    logic [3:0]                          acl_set;
    logic                                acl_en;
    logic [1:0]                          em_class;
    logic                                em_double;
    logic                                em_en;
    logic [BYTE_SEL_W-1:0]               lpm_offset;
    logic                                lpm_v6;
    logic                                lpm_en;
    logic [KEY_BYTES-1:0][BYTE_SEL_W-1:0] acl_sel;
    logic [KEY_BYTES-1:0][BYTE_SEL_W-1:0] em_sel;
  } profile_w0_t;

  typedef struct packed {
    logic [NODE_W-KEY_W-2*HDR_BYTES-1:0] spare;
    logic [HDR_BYTES-1:0]                cpu_bytes;
    logic [HDR_BYTES-1:0]                ecmp_bytes;
    logic [KEY_W-1:0]                    em_mask;
  } profile_w1_t;

  typedef struct packed {
    logic [NODE_W-KEY_W-1:0] spare;
    logic [KEY_W-1:0]        acl_mask;
  } profile_w2_t;

  typedef struct packed {
    profile_w2_t w2;
    profile_w1_t w1;
    profile_w0_t w0;
  } profile_t;

  typedef struct packed {
    logic              valid;
    logic [PROF_W-1:0] profile;
  } bind_t;

  // Hash polynomials (CRC-16, MSB first, zero initial value, no final xor)
  localparam int unsigned HASH_W = 16;
  localparam int unsigned NUM_EM_TABLES = 4;
  localparam logic [HASH_W-1:0] POLY_EM[NUM_EM_TABLES] = '{16'h8005, 16'h1021, 16'h3D65, 16'h8BB7};
  localparam logic [HASH_W-1:0] POLY_ECMP = 16'hC867;
  localparam logic [HASH_W-1:0] POLY_CPU = 16'h0589;

  // LPM node word
  typedef enum logic [1:0] {
    NODE_EMPTY    = 2'd0,
    NODE_INTERNAL = 2'd1,
    NODE_LEAF     = 2'd2
  } node_e;

  localparam int unsigned V4_BOUNDS = 7;
  localparam int unsigned V6_BOUNDS = 3;
  localparam int unsigned LEAF_RES_W = 18;

  typedef struct packed {
    logic [COL_ADDR_W-1:0] base;
    logic [2:0]            skip;
    logic [2:0]            count;
    node_e                 kind;
  } node_hdr_t;

  localparam int unsigned NODE_HDR_LSB = 0;
  localparam int unsigned NODE_BOUNDS_LSB = 32;
  localparam int unsigned V4_RES_LSB = NODE_BOUNDS_LSB + V4_BOUNDS * 32;
  localparam int unsigned V6_RES_LSB = NODE_BOUNDS_LSB + V6_BOUNDS * 128;

  // Interval result of a leaf, also the exact-match result and the default action
  typedef enum logic [1:0] {
    LEAF_MISS    = 2'd0,
    LEAF_PATH    = 2'd1,
    LEAF_DROP    = 2'd2,
    LEAF_RECEIVE = 2'd3
  } leaf_e;

  typedef struct packed {
    leaf_e       kind;
    logic [15:0] value;
  } leaf_res_t;

  // FIB words
  typedef struct packed {
    logic        valid;
    logic [13:0] group;
  } path_t;

  typedef struct packed {
    logic        valid;
    logic [13:0] base_row;
    logic [2:0]  rows_log2;
  } group_t;

  localparam int unsigned LIVE_W = 12;
  localparam int unsigned NUM_LIVE = 1 << LIVE_W;

  // A member slot carries the liveness bits of its pair's two sides
  typedef struct packed {
    logic              valid;
    logic [13:0]       pair;
    logic [LIVE_W-1:0] primary_bit;
    logic              backup_valid;
    logic [LIVE_W-1:0] backup_bit;
  } member_slot_t;

  typedef struct packed {
    logic [13:0] primary_adj;
    logic [13:0] backup_adj;
  } pair_t;

  // Default unit and fast-reroute configuration words
  typedef enum logic [1:0] {
    DEF_HASH   = 2'd0,
    DEF_ROUND  = 2'd1,
    DEF_ACTION = 2'd2
  } default_e;

  typedef struct packed {
    leaf_res_t   action;
    logic [1:0]  spare;
    logic [2:0]  queue_log2;
    logic [3:0]  queue_base;
    default_e    mode;
  } result_cfg_t;

  typedef enum logic [1:0] {
    BOTH_DROP = 2'd0,
    BOTH_PUNT = 2'd1,
    BOTH_KEEP = 2'd2
  } both_down_e;

  // Results
  typedef enum logic [1:0] {
    STATUS_FORWARD = 2'd0,
    STATUS_DROP    = 2'd1,
    STATUS_CPU     = 2'd2,
    STATUS_ERROR   = 2'd3
  } status_e;

  typedef enum logic [3:0] {
    RSN_NONE        = 4'd0,
    RSN_DEFAULT     = 4'd1,
    RSN_ROUTE_DROP  = 4'd2,
    RSN_RECEIVE     = 4'd3,
    RSN_ACL_DENY    = 4'd4,
    RSN_ACL_CPU     = 4'd5,
    RSN_BAD_PATH    = 4'd6,
    RSN_BAD_GROUP   = 4'd7,
    RSN_BAD_MEMBER  = 4'd8,
    RSN_BOTH_DOWN   = 4'd9,
    RSN_ECC         = 4'd10,
    RSN_EM_DROP     = 4'd11,
    RSN_RPF_DROP    = 4'd12,
    RSN_RPF_PUNT    = 4'd13
  } reason_e;

  typedef enum logic [1:0] {
    VERDICT_NONE  = 2'd0,
    VERDICT_PASS  = 2'd1,
    VERDICT_FAIL  = 2'd2,
    VERDICT_ERROR = 2'd3
  } rpf_verdict_e;

  // RPF map entry of a path list, and the set of ingress ports a source may arrive from
  localparam int unsigned RPF_SET_INDEX_W = RPF_SET_LOG2;

  typedef struct packed {
    logic                       valid;
    logic                       default_route;
    logic [RPF_SET_INDEX_W-1:0] set;
  } rpf_map_t;

  localparam int unsigned RPF_SET_W = NUM_PORTS;

  // Carve map: one owner per bank of a column
  typedef enum logic [1:0] {
    OWNER_LPM  = 2'd0,
    OWNER_ACL  = 2'd1,
    OWNER_RPF  = 2'd2,
    OWNER_NONE = 2'd3
  } owner_e;

  localparam int unsigned QUEUE_W = 4;
  localparam int unsigned ADJ_W = 14;
  localparam int unsigned RULE_W = 13;
  localparam int unsigned MEMBER_IDX_W = 9;

  typedef enum logic [1:0] {
    ACL_PERMIT   = 2'd0,
    ACL_DENY     = 2'd1,
    ACL_REDIRECT = 2'd2,
    ACL_TO_CPU   = 2'd3
  } acl_action_e;

  // Exact-match entries. A single-width key is key bits 295:136. A double-width key keeps
  // bits 295:136 in its half 0 and bits 135:0, zero-extended, in its half 1.
  localparam int unsigned EM_HALF_W = 160;
  localparam int unsigned EM_SINGLE_LSB = KEY_W - EM_HALF_W;
  localparam int unsigned EM_TABLE_W = 2;
  localparam int unsigned EM_CLASS_W = 2;
  localparam int unsigned NUM_EM_CLASSES = 1 << EM_CLASS_W;
  localparam int unsigned STASH_INDEX_W = 6;

  typedef struct packed {
    leaf_res_t             result;
    logic [EM_LOG2-1:0]    partner_index;
    logic [EM_TABLE_W-1:0] partner_table;
    logic                  half;
    logic                  wide;
    logic [EM_CLASS_W-1:0] key_class;
    logic                  valid;
  } em_side_t;

  typedef struct packed {
    em_side_t             side;
    logic [EM_HALF_W-1:0] key;
  } em_entry_t;

  typedef struct packed {
    leaf_res_t             result;
    logic [EM_CLASS_W-1:0] key_class;
    logic                  wide;
    logic [KEY_W-1:0]      key;
  } stash_entry_t;

  // Exact-match insert engine: messages from the parser and class limit words
  localparam int unsigned MAX_KICK = 16;
  localparam int unsigned EM_LIMIT_W = 17;

  typedef enum logic [1:0] {
    EMR_INSERT = 2'd0,
    EMR_DELETE = 2'd1,
    EMR_REPAIR = 2'd2,
    EMR_LIMIT  = 2'd3
  } em_req_e;

  typedef struct packed {
    logic                  enable;
    logic [EM_LIMIT_W-1:0] limit;
  } em_limit_t;

  // ACL instruction word, in the ACL banks of the search columns and in the rule-set roots
  typedef enum logic [1:0] {
    INSN_EMPTY   = 2'd0,
    INSN_COMPARE = 2'd1,
    INSN_HASH    = 2'd2,
    INSN_LEAF    = 2'd3
  } insn_e;

  typedef struct packed {
    logic                  wide;
    logic [BYTE_SEL_W-1:0] offset;
  } field_sel_t;

  typedef struct packed {
    logic                  spare;
    field_sel_t            child_field;
    logic [COL_ADDR_W-1:0] base;
    logic [2:0]            skip;
    logic [2:0]            count;
    insn_e                 kind;
  } insn_hdr_t;

  localparam int unsigned ACL_CANDIDATES = 4;
  localparam int unsigned ACL_RULE_COPIES = 4;
  localparam int unsigned INSN_ROOT_FIELD_LSB = 504;
  localparam logic [HASH_W-1:0] POLY_ACL = 16'h2F15;
  localparam int unsigned ACL_INDEX_W = 7;

  typedef struct packed {
    logic              valid;
    logic [RULE_W-1:0] rule;
  } acl_candidate_t;

  // ACL rule: two 128-bit prefix fields, two 16-bit ranges and one masked byte
  typedef struct packed {
    logic [15:0]  value;
    acl_action_e  action;
    logic         valid;
    logic [7:0]   e_mask;
    logic [7:0]   e_value;
    logic [15:0]  d_high;
    logic [15:0]  d_low;
    logic [15:0]  c_high;
    logic [15:0]  c_low;
    logic [7:0]   b_len;
    logic [127:0] b_value;
    logic [7:0]   a_len;
    logic [127:0] a_value;
  } acl_rule_t;

  localparam int unsigned HIT_COUNT_W = 48;

  // Fast-reroute selector: eight candidates in two rows, two liveness reads each
  localparam int unsigned FRR_CANDIDATES = 2 * MEMBER_SLOTS;
  localparam int unsigned LIVE_READS = 2 * FRR_CANDIDATES;
  localparam int unsigned FRR_SCORE_W = 8;
  localparam logic [HASH_W-1:0] POLY_FRR = 16'h1021;

  typedef enum logic [1:0] {
    FRR_FORWARD   = 2'd0,
    FRR_NO_MEMBER = 2'd1,
    FRR_DOWN_DROP = 2'd2,
    FRR_DOWN_PUNT = 2'd3
  } frr_outcome_e;

  // Failover log entry
  localparam int unsigned FO_STAMP_W = 32;
  localparam int unsigned FO_DEPTH = 64;
  localparam int unsigned FO_OVERFLOW_W = 16;

  typedef struct packed {
    logic [FO_STAMP_W-1:0] stamp;
    logic                  state;
    logic [LIVE_W-1:0]     index;
  } fo_entry_t;

  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic [EPOCH_W-1:0]      epoch;
    status_e                 status;
    reason_e                 reason;
    source_e                 source;
    logic [QUEUE_W-1:0]      cpu_queue;
    logic [15:0]             path;
    logic [ADJ_W-1:0]        adj_index;
    logic [ADJ_DATA_W-1:0]   adj_data;
    logic                    acl_hit;
    logic [RULE_W-1:0]       acl_rule;
    acl_action_e             acl_action;
    logic [MEMBER_IDX_W-1:0] member;
    logic                    backup;
    rpf_verdict_e            rpf_verdict;
  } result_t;

  // Pipeline bundles between units
  typedef enum logic [1:0] {
    SLOT_IDLE = 2'd0,
    SLOT_KEY  = 2'd1,
    SLOT_WAVE = 2'd2
  } slot_e;

  typedef struct packed {
    slot_e             kind;
    logic [HDR_W-1:0]  hdr;
    logic [PORT_W-1:0] port;
    logic [VRF_W-1:0]  vrf;
    logic [PROF_W-1:0] profile;
  } lane_slot_t;

  typedef struct packed {
    logic                 valid;
    logic                 lpm_en;
    logic                 lpm_v6;
    logic [127:0]         lpm_key;
    logic                 acl_en;
    logic [3:0]           acl_set;
    logic [KEY_W-1:0]     acl_key;
    logic                 rpf_en;
    rpf_mode_e            rpf_mode;
    logic                 rpf_allow_default;
    rpf_action_e          rpf_action;
    logic [QUEUE_W-1:0]   rpf_queue;
    logic [PORT_W-1:0]    rpf_port;
    logic [127:0]         rpf_key;
    logic                 dbe;
  } kb_keys_t;

  typedef struct packed {
    logic                                 valid;
    logic                                 em_en;
    logic                                 em_double;
    logic [1:0]                           em_class;
    logic [KEY_W-1:0]                     em_key;
    logic [NUM_EM_TABLES-1:0][HASH_W-1:0] em_hash;
    logic [HASH_W-1:0]                    ecmp_hash;
    logic [HASH_W-1:0]                    cpu_hash;
    source_e [2:0]                        precedence;
    logic                                 dbe;
  } kb_hash_t;

  typedef struct packed {
    logic      valid;
    leaf_res_t res;
    logic      dbe;
  } lpm_res_t;

  typedef struct packed {
    logic      valid;
    logic      hit;
    leaf_res_t res;
    logic      dbe;
  } em_res_t;

  typedef struct packed {
    logic              valid;
    logic              hit;
    logic [RULE_W-1:0] rule;
    acl_action_e       action;
    logic [15:0]       value;
    logic              dbe;
  } acl_res_t;

  typedef struct packed {
    logic               valid;
    status_e            status;
    reason_e            reason;
    source_e            source;
    logic               resolve;
    logic [15:0]        path;
    logic [QUEUE_W-1:0] cpu_queue;
    logic               acl_hit;
    logic [RULE_W-1:0]  acl_rule;
    acl_action_e        acl_action;
    logic [HASH_W-1:0]  ecmp_hash;
    logic               dbe;
  } decision_t;

  // Table word widths in data bits
  localparam int unsigned BIND_W = $bits(bind_t);
  localparam int unsigned CARVE_W = 2 * NUM_BANKS;
  localparam int unsigned PATH_W = $bits(path_t);
  localparam int unsigned GROUP_W = $bits(group_t);
  localparam int unsigned MEMBER_W = MEMBER_SLOTS * $bits(member_slot_t);
  localparam int unsigned PAIR_W = $bits(pair_t);
  localparam int unsigned RESULT_CFG_W = $bits(result_cfg_t);
  localparam int unsigned FRR_CFG_W = $bits(both_down_e);
  localparam int unsigned RESULT_W = $bits(result_t);
  localparam int unsigned EM_ENTRY_W = $bits(em_entry_t);
  localparam int unsigned STASH_ENTRY_W = $bits(stash_entry_t);
  localparam int unsigned ACL_RULE_W = $bits(acl_rule_t);
  localparam int unsigned RPF_MAP_W = $bits(rpf_map_t);

  // Table errors a lane can find in one cycle, as a count (51 reads at most)
  localparam int unsigned ECC_COUNT_W = 6;

  // Completion records
  typedef enum logic [3:0] {
    CMP_OK      = 4'd0,
    CMP_ABORTED = 4'd1
  } commit_status_e;

  typedef struct packed {
    logic [7:0]         unsupported;
    logic [7:0]         delete_ok;
    logic [7:0]         insert_fail;
    logic [7:0]         insert_ok;
    logic               spare;
    logic               em_repair_alone;
    logic               em_dbe;
    logic [4:0]         writes;
    commit_status_e     status;
    logic [3:0]         error_count;
    logic [EPOCH_W-1:0] epoch;
  } completion_t;

endpackage
