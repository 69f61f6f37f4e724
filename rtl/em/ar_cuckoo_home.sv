// What a message's own four slots hold, as the batch's commit will leave them:
// a listed write replaces the table word, so a key published earlier in the
// batch is found and a key deleted earlier is not. A slot with a listed clear
// may take a new publish, but a slot that an earlier commit still locks may
// not, and only unlisted entries may be moved. A double-width half may be
// moved only with its partner, which the walk reads and checks.
module ar_cuckoo_home
  import ar_pkg::*;
(
    input logic [     KEY_W-1:0] key,
    input logic                  wide,
    input logic [EM_CLASS_W-1:0] key_class,

    input logic      [NUM_EM_TABLES-1:0][EM_LOG2-1:0] index,
    input em_entry_t [NUM_EM_TABLES-1:0]              entry,
    input logic      [NUM_EM_TABLES-1:0]              dbe,
    input logic      [NUM_EM_TABLES-1:0]              listed,
    input em_entry_t [NUM_EM_TABLES-1:0]              listed_entry,
    input logic      [NUM_EM_TABLES-1:0]              locked,

    output em_entry_t [NUM_EM_TABLES-1:0] effective,
    output logic      [NUM_EM_TABLES-1:0] single_match,
    output logic      [NUM_EM_TABLES-1:0] pair_match,
    output logic      [NUM_EM_TABLES-1:0] free,
    output logic      [NUM_EM_TABLES-1:0] movable
);

  logic [EM_HALF_W-1:0] key_high;
  logic [EM_HALF_W-1:0] key_low;
  logic [NUM_EM_TABLES-1:0] flagged;
  logic [NUM_EM_TABLES-1:0] high_match;
  logic [NUM_EM_TABLES-1:0] low_match;

  assign key_high = key[KEY_W-1-:EM_HALF_W];
  assign key_low  = EM_HALF_W'(key[EM_SINGLE_LSB-1:0]);

  // Listed data is our own and carries no error
  for (genvar t = 0; t < NUM_EM_TABLES; t++) begin : g_slot
    assign effective[t] = listed[t] ? listed_entry[t] : entry[t];
    assign flagged[t] = !listed[t] && dbe[t];

    assign single_match[t] = !flagged[t] && effective[t].side.valid && !effective[t].side.wide && !wide &&
        effective[t].side.key_class == key_class && effective[t].key == key_high;

    // A half matches when its link names the key's own slot in the partner table
    assign high_match[t] = !flagged[t] && effective[t].side.valid && effective[t].side.wide && wide && !effective[t].side.half &&
        effective[t].side.key_class == key_class && effective[t].key == key_high &&
        effective[t].side.partner_table != EM_TABLE_W'(t) && effective[t].side.partner_index == index[effective[t].side.partner_table];
    assign low_match[t] = !flagged[t] && effective[t].side.valid && effective[t].side.wide && wide && effective[t].side.half &&
        effective[t].side.key_class == key_class && effective[t].key == key_low &&
        effective[t].side.partner_table != EM_TABLE_W'(t) && effective[t].side.partner_index == index[effective[t].side.partner_table];

    assign free[t] = !flagged[t] && !effective[t].side.valid && !locked[t];
    // A half is movable here, and its partner is checked by the walk
    assign movable[t] = !listed[t] && !locked[t] && !dbe[t] && entry[t].side.valid;
  end

  // A pair is marked at its half 0
  always_comb begin
    for (int unsigned t = 0; t < NUM_EM_TABLES; t++) begin
      pair_match[t] = high_match[t] && low_match[effective[t].side.partner_table] &&
          effective[effective[t].side.partner_table].side.partner_table == EM_TABLE_W'(t);
    end
  end

endmodule
