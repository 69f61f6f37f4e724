// Reverse-path verdict of a key into the result format, at ST_RPF_VERDICT
interface ar_rpf_if;
  import ar_pkg::*;
  logic               valid;
  rpf_verdict_e       verdict;
  rpf_action_e        action;
  logic [QUEUE_W-1:0] cpu_queue;

  modport check(output valid, output verdict, output action, output cpu_queue);
  modport apply(input valid, input verdict, input action, input cpu_queue);
endinterface
