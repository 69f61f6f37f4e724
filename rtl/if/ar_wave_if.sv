// Commit wave handshake between a lane's table memory and its lane controller
interface ar_wave_if;
  import ar_pkg::*;
  logic                   ready;
  logic [WAVE_CNT_W-1:0]  size;
  logic                   slot;
  logic [WAVE_CNT_W-2:0]  index;
  logic                   last;
  logic                   retire;
  logic [EPOCH_W-1:0]     epoch;

  modport mem(output ready, output size, input slot, input index, input last, input retire,
              input epoch);
  modport lane(input ready, input size, output slot, output index, output last, output retire,
               output epoch);
  modport monitor(input retire, input epoch, input slot, input last);
endinterface
