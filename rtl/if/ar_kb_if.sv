// Key builder outputs: keys at ST_KB_KEYS, hashes at ST_KB_HASH
interface ar_kb_if;
  import ar_pkg::*;
  kb_keys_t keys;
  kb_hash_t hash;
  // The profile's ACL rule set, one stage ahead of the keys for the root register read
  logic [3:0] acl_root_set;

  modport kb(output keys, output hash, output acl_root_set);
  modport use_kb(input keys, input hash, input acl_root_set);
endinterface
