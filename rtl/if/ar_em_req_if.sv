// Exact-match messages from the update parser to the insert engine, and the batch handshake
interface ar_em_req_if;
  import ar_pkg::*;
  // one message
  logic                       valid;
  logic                       ready;
  em_req_e                    kind;
  logic      [     KEY_W-1:0] key;
  logic                       wide;
  logic      [EM_CLASS_W-1:0] key_class;
  leaf_res_t                  result;
  logic      [EM_TABLE_W-1:0] table_sel;
  logic      [   EM_LOG2-1:0] addr;
  logic      [EM_CLASS_W-1:0] limit_last;
  em_limit_t                  limit;
  // batch end
  logic                       idle;
  logic      [WAVE_CNT_W-1:0] parts;
  logic                       overflow;
  logic                       flush;
  logic                       batch_end;
  logic                       aborted;

  modport parser(
      output valid,
      input ready,
      output kind,
      output key,
      output wide,
      output key_class,
      output result,
      output table_sel,
      output addr,
      output limit_last,
      output limit,
      input idle,
      input parts,
      input overflow,
      output flush,
      output batch_end,
      output aborted
  );
  modport engine(
      input valid,
      output ready,
      input kind,
      input key,
      input wide,
      input key_class,
      input result,
      input table_sel,
      input addr,
      input limit_last,
      input limit,
      output idle,
      output parts,
      output overflow,
      input flush,
      input batch_end,
      input aborted
  );
endinterface
