// Read data returned by a lane's table memory
interface ar_rdret_if;
  import ar_pkg::*;
  logic   valid;
  rdret_t ret;

  modport src(output valid, output ret);
  modport dst(input valid, input ret);
endinterface
