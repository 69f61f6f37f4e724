// Lookup configuration registers of one lane, written by table operations
interface ar_cfg_if;
  import ar_pkg::*;
  bind_t                            port_bind[NUM_PORTS];
  profile_t                         profile[NUM_PROFILES];
  owner_e [NUM_COLS-1:0][NUM_BANKS-1:0] carve;
  result_cfg_t                      result_cfg;
  both_down_e                       both_down;
  logic [NODE_W-1:0]                acl_root[NUM_RULE_SETS];

  modport mem(output port_bind, output profile, output carve, output result_cfg, output both_down,
             output acl_root);
  modport use_cfg(input port_bind, input profile, input carve, input result_cfg, input both_down,
                 input acl_root);
endinterface
