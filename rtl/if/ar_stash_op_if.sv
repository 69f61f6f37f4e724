// Stash valid-bit operation performed by one lane's table memory
interface ar_stash_op_if;
  import ar_pkg::*;
  logic                     en;
  logic [STASH_INDEX_W-1:0] index;
  logic                     valid;

  modport src(output en, output index, output valid);
  modport dst(input en, input index, input valid);
endinterface
