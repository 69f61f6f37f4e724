// Shared stash: entry data written by the insert engine, valid bits per lane
interface ar_stash_if;
  import ar_pkg::*;
  logic                                     wr_en;
  logic         [STASH_INDEX_W-1:0]         wr_index;
  stash_entry_t                             wr_entry;
  stash_entry_t                             entry     [STASH_DEPTH];
  logic         [    NUM_LANES-1:0][STASH_DEPTH-1:0] valid;

  modport stash(input wr_en, input wr_index, input wr_entry, output entry, output valid);
  modport insert(output wr_en, output wr_index, output wr_entry, input entry, input valid);
  modport lookup(input entry, input valid);
endinterface
