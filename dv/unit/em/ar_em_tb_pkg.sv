// Table contents, hashes and the reference lookup of the exact-match unit test
package ar_em_tb_pkg;
  import ar_pkg::*;

`ifndef AR_EM_TB_TABLE_SHIFT
  `define AR_EM_TB_TABLE_SHIFT 0
`endif

  localparam int unsigned TB_TABLE_SHIFT = `AR_EM_TB_TABLE_SHIFT;
  localparam int unsigned TB_INDEX_W = scaled_log2(EM_LOG2, TB_TABLE_SHIFT);
  localparam int unsigned TB_DEPTH = 1 << TB_INDEX_W;

  typedef logic [KEY_W-1:0] em_key_t;
  typedef int unsigned index_set_t[NUM_EM_TABLES];
  typedef logic [HASH_W-1:0] hash_set_t[NUM_EM_TABLES];

  // The four tables of both lanes, and the slots whose reads are uncorrectable
  em_entry_t table_words[NUM_EM_TABLES][int unsigned];
  bit table_bad[NUM_EM_TABLES][int unsigned];
  longint unsigned table_reads[NUM_EM_TABLES];

  function automatic em_entry_t random_entry();
    logic [EM_ENTRY_W-1:0] bits;
    for (int unsigned i = 0; i < EM_ENTRY_W; i += 32) bits[i+:32] = $urandom;
    return em_entry_t'(bits);
  endfunction

  // A slot never written holds whatever the RAM held, kept once drawn
  function automatic void table_read(int unsigned t, int unsigned index, output em_entry_t entry,
                                     output bit bad);
    if (!table_words[t].exists(index)) table_words[t][index] = random_entry();
    entry = table_words[t][index];
    bad   = table_bad[t].exists(index);
  endfunction

  // CRC-16, most significant message bit first, zero initial value
  function automatic logic [HASH_W-1:0] crc16(logic [HASH_W-1:0] poly, em_key_t message);
    logic [HASH_W-1:0] crc;
    crc = '0;
    for (int i = KEY_W - 1; i >= 0; i--) begin
      logic feedback;
      feedback = crc[HASH_W-1] ^ message[i];
      crc = crc << 1;
      if (feedback) crc = crc ^ poly;
    end
    return crc;
  endfunction

  function automatic hash_set_t hashes_of(em_key_t key);
    hash_set_t hashes;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) hashes[t] = crc16(POLY_EM[t], key);
    return hashes;
  endfunction

  function automatic index_set_t indexes_of(hash_set_t hashes);
    index_set_t indexes;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) indexes[t] = hashes[t] % TB_DEPTH;
    return indexes;
  endfunction

  function automatic logic [EM_HALF_W-1:0] high_half(em_key_t key);
    return key[KEY_W-1:KEY_W-EM_HALF_W];
  endfunction

  function automatic logic [EM_HALF_W-1:0] low_half(em_key_t key);
    return {{(EM_HALF_W - EM_SINGLE_LSB) {1'b0}}, key[EM_SINGLE_LSB-1:0]};
  endfunction

  // Reference lookup
  typedef struct {
    bit          hit;
    bit          stash;
    bit          dbe;
    leaf_res_t   result;
    int          table_index;
    int          partner;
    int          stash_index;
    int unsigned candidates;
    bit          table_found;
    bit          class_only;
    bit          width_only;
    bit          broken_pair;
    bit          other_lane;
    bit          near_key;
  } verdict_t;

  typedef struct {
    bit         key;
    bit         em_en;
    bit         em_double;
    logic [1:0] key_class;
    em_key_t    key_value;
    hash_set_t  hashes;
    index_set_t indexes;
    em_entry_t  entries[NUM_EM_TABLES];
    bit         bad[NUM_EM_TABLES];
  } lookup_t;

  function automatic verdict_t empty_verdict();
    verdict_t verdict;
    verdict.hit = 1'b0;
    verdict.stash = 1'b0;
    verdict.dbe = 1'b0;
    verdict.result = '0;
    verdict.table_index = -1;
    verdict.partner = -1;
    verdict.stash_index = -1;
    verdict.candidates = 0;
    verdict.table_found = 1'b0;
    verdict.class_only = 1'b0;
    verdict.width_only = 1'b0;
    verdict.broken_pair = 1'b0;
    verdict.other_lane = 1'b0;
    verdict.near_key = 1'b0;
    return verdict;
  endfunction

  function automatic lookup_t no_key();
    lookup_t lookup;
    lookup.key = 1'b0;
    lookup.em_en = 1'b0;
    lookup.em_double = 1'b0;
    lookup.key_class = '0;
    lookup.key_value = '0;
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      lookup.hashes[t] = '0;
      lookup.indexes[t] = 0;
      lookup.entries[t] = '0;
      lookup.bad[t] = 1'b0;
    end
    return lookup;
  endfunction

  function automatic bit entry_is(em_entry_t entry, bit wide, bit half, logic [1:0] key_class,
                                  logic [EM_HALF_W-1:0] key_half);
    if (!entry.side.valid || entry.side.wide != wide || entry.side.key_class != key_class)
      return 1'b0;
    if (wide && entry.side.half != half) return 1'b0;
    return entry.key == key_half;
  endfunction

  // Table part, on the entries the key read
  function automatic verdict_t table_verdict(lookup_t lookup);
    verdict_t verdict;
    verdict = empty_verdict();
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) verdict.dbe |= lookup.bad[t];

    if (!lookup.em_double) begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        em_entry_t entry;
        entry = lookup.entries[t];
        if (entry_is(entry, 1'b0, 1'b0, lookup.key_class, high_half(lookup.key_value))) begin
          verdict.candidates++;
          if (verdict.table_index < 0) begin
            verdict.table_index = t;
            verdict.result = entry.side.result;
          end
        end else if (entry.side.valid && entry.key == high_half(lookup.key_value)) begin
          if (entry.side.wide) verdict.width_only = 1'b1;
          else verdict.class_only = 1'b1;
        end
      end
    end else begin
      for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
        em_entry_t first;
        bit paired;
        first  = lookup.entries[t];
        paired = 1'b0;
        if (!entry_is(first, 1'b1, 1'b0, lookup.key_class, high_half(lookup.key_value))) begin
          if (first.side.valid && first.key == high_half(lookup.key_value)) begin
            if (!first.side.wide) verdict.width_only = 1'b1;
            else if (first.side.key_class != lookup.key_class) verdict.class_only = 1'b1;
          end
          continue;
        end
        for (int unsigned u = 0; u < NUM_EM_TABLES; u++) begin
          em_entry_t second;
          second = lookup.entries[u];
          if (u == t) continue;
          if (!entry_is(second, 1'b1, 1'b1, lookup.key_class, low_half(lookup.key_value))) continue;
          if (first.side.partner_table != u || first.side.partner_index != lookup.indexes[u])
            continue;
          if (second.side.partner_table != t || second.side.partner_index != lookup.indexes[t])
            continue;
          paired = 1'b1;
          verdict.candidates++;
          if (verdict.table_index < 0) begin
            verdict.table_index = t;
            verdict.partner = u;
            verdict.result = first.side.result;
          end
        end
        if (!paired) verdict.broken_pair = 1'b1;
      end
    end
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      em_entry_t entry;
      entry = lookup.entries[t];
      if (entry.side.valid && ($countones(
              entry.key ^ high_half(lookup.key_value)
          ) == 1 || (lookup.em_double && $countones(
              entry.key ^ low_half(lookup.key_value)
          ) == 1)))
        verdict.near_key = 1'b1;
    end
    verdict.table_found = verdict.table_index >= 0;
    return verdict;
  endfunction

  // Stash part, against the stash as the key sees it at ST_STASH, then the
  // outcome seen at ST_SRC_RES
  function automatic verdict_t final_verdict(lookup_t lookup, verdict_t verdict,
                                             stash_entry_t stash[STASH_DEPTH],
                                             bit valid[NUM_LANES][STASH_DEPTH], int unsigned lane);
    for (int unsigned i = 0; i < STASH_DEPTH; i++) begin
      if (valid[lane][i] && $countones(stash[i].key ^ lookup.key_value) == 1)
        verdict.near_key = 1'b1;
      if (stash[i].wide == lookup.em_double && stash[i].key_class == lookup.key_class &&
          stash[i].key == lookup.key_value) begin
        if (valid[lane][i]) begin
          if (verdict.stash_index < 0) verdict.stash_index = i;
        end else if (valid[1-lane][i]) begin
          verdict.other_lane = 1'b1;
        end
      end
    end

    verdict.hit   = 1'b0;
    verdict.stash = 1'b0;
    if (!lookup.em_en) begin
      verdict.dbe = 1'b0;
    end else if (!verdict.dbe) begin
      if (verdict.table_found) begin
        verdict.hit = 1'b1;
      end else if (verdict.stash_index >= 0) begin
        verdict.hit    = 1'b1;
        verdict.stash  = 1'b1;
        verdict.result = stash[verdict.stash_index].result;
      end
    end
    if (!verdict.hit) verdict.result = '0;
    return verdict;
  endfunction

endpackage
