// Status, events and controls between the units and the register block
interface ar_stat_if;
  import ar_pkg::*;
  // completion records
  logic        comp_valid;
  completion_t comp;
  logic [4:0]  comp_count;
  logic        comp_pop;
  // update channel errors
  logic        upd_error;
  logic [3:0]  upd_error_code;
  msg_hdr_t    upd_error_hdr;
  // table memory errors per lane: how many reads found one, and the first of them
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_sbe;
  logic [NUM_LANES-1:0][ECC_COUNT_W-1:0] ecc_dbe;
  logic [NUM_LANES-1:0][TABLE_W-1:0] ecc_table;
  logic [NUM_LANES-1:0][ADDR_W-1:0] ecc_addr;
  // lane counters
  logic [NUM_LANES-1:0] key_accepted;
  logic [NUM_LANES-1:0] result_sent;
  logic [NUM_LANES-1:0] wave_slot;
  logic [NUM_LANES-1:0] default_answer;
  logic [NUM_LANES-1:0] error_punt;
  status_e [NUM_LANES-1:0] result_status;
  reason_e [NUM_LANES-1:0] result_reason;
  logic [NUM_LANES-1:0] em_hit;
  logic [NUM_LANES-1:0] stash_hit;
  logic [NUM_LANES-1:0] acl_hit;
  logic [NUM_LANES-1:0] failover;
  logic [NUM_LANES-1:0] scrub_pass;
  logic [NUM_LANES-1:0] rpf_checked;
  logic [NUM_LANES-1:0] rpf_failed;
  // exact-match insert engine
  logic        em_insert_ok;
  logic        em_insert_fail;
  logic        em_delete;
  logic [STASH_INDEX_W:0] stash_used;
  // indirect table read requests
  logic              ind_valid;
  logic              ind_ready;
  logic              ind_lane;
  table_e            ind_table;
  logic [ADDR_W-1:0] ind_addr;
  logic              ind_clear;
  // state
  logic        init_done;
  // controls
  logic [7:0]  kick_bound;
  logic [15:0] scrub_interval;

  modport csr(input comp_valid, input comp, input comp_count, output comp_pop, input upd_error, input upd_error_code,
              input upd_error_hdr, input ecc_sbe, input ecc_dbe, input ecc_table, input ecc_addr,
              input key_accepted, input result_sent, input wave_slot, input default_answer,
              input error_punt, input result_status, input result_reason, input em_hit,
              input stash_hit, input acl_hit, input failover, input scrub_pass, input rpf_checked,
              input rpf_failed, input em_insert_ok,
              input em_insert_fail, input em_delete, input stash_used, input init_done,
              output kick_bound, output scrub_interval, output ind_valid, input ind_ready,
              output ind_lane, output ind_table, output ind_addr, output ind_clear);
  modport update(output comp_valid, output comp, output comp_count, input comp_pop, output upd_error,
                 output upd_error_code, output upd_error_hdr, input kick_bound,
                 input ind_valid, output ind_ready, input ind_lane, input ind_table,
                 input ind_addr, input ind_clear, output em_insert_ok, output em_insert_fail,
                 output em_delete, output stash_used);
  modport top(output ecc_sbe, output ecc_dbe, output ecc_table, output ecc_addr, output init_done,
              output key_accepted, output result_sent, output wave_slot, output default_answer,
              output error_punt, output result_status, output result_reason, output em_hit,
              output stash_hit, output acl_hit, output failover, output scrub_pass,
              output rpf_checked, output rpf_failed,
              input scrub_interval);
endinterface
