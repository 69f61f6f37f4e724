// Hit counter access from a lane's table memory to its ACL counters
interface ar_count_if;
  import ar_pkg::*;
  logic                   req;
  logic [     RULE_W-1:0] rule;
  logic                   clear;
  logic                   ret;
  logic [HIT_COUNT_W-1:0] count;
  logic                   sbe;
  logic                   dbe;

  modport mem(output req, output rule, output clear, input ret, input count, input sbe, input dbe);
  modport counter(
      input req,
      input rule,
      input clear,
      output ret,
      output count,
      output sbe,
      output dbe
  );
endinterface
