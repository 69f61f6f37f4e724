// Source results at ST_SRC_RES, and the reverse-path walk's result at ST_RPF_MAP
interface ar_src_if;
  import ar_pkg::*;
  lpm_res_t lpm;
  em_res_t  em;
  acl_res_t acl;

  modport lpm_src(output lpm);
  modport em_src(output em);
  modport acl_src(output acl);
  modport merge(input lpm, input em, input acl);
  modport rpf(input lpm);
endinterface
