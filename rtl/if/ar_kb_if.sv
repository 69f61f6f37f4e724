// Key builder outputs: keys at ST_KB_KEYS, hashes at ST_KB_HASH
interface ar_kb_if;
  import ar_pkg::*;
  kb_keys_t keys;
  kb_hash_t hash;

  modport kb(output keys, output hash);
  modport use_kb(input keys, input hash);
endinterface
