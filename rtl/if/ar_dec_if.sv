// Merged decision into the FIB resolver, valid at ST_SRC_RES + 1
interface ar_dec_if;
  import ar_pkg::*;
  decision_t dec;

  modport src(output dec);
  modport dst(input dec);
endinterface
