// Table operation stream into one lane's table memory
interface ar_op_if;
  import ar_pkg::*;
  logic valid;
  logic ready;
  op_t  op;

  modport src(output valid, output op, input ready);
  modport dst(input valid, input op, output ready);
endinterface
