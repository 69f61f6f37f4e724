// Exact-match quad read returned by a lane's table memory to the insert engine
interface ar_emq_if;
  import ar_pkg::*;
  logic                                valid;
  em_entry_t [NUM_EM_TABLES-1:0]       entry;
  logic      [NUM_EM_TABLES-1:0]       dbe;

  modport src(output valid, output entry, output dbe);
  modport dst(input valid, input entry, input dbe);
endinterface
