// Finished result at ST_RESULT into the lane controller
interface ar_res_if;
  import ar_pkg::*;
  logic    valid;
  result_t res;

  modport src(output valid, output res);
  modport dst(input valid, input res);
endinterface
