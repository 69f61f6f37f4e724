// Failover log FIFO read by the register block
interface ar_fo_if;
  import ar_pkg::*;
  logic        valid;
  fo_entry_t   entry;
  logic [6:0]  count;
  logic [15:0] overflow;
  logic        pop;
  logic        clear;
  logic [6:0]  live_word_index;
  logic [31:0] live_word;

  modport log(output valid, output entry, output count, output overflow, input pop, input clear,
             input live_word_index, output live_word);
  modport csr(input valid, input entry, input count, input overflow, output pop, output clear,
             output live_word_index, input live_word);
endinterface
