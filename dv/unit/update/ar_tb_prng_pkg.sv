// Random numbers for the update and insert engine testbenches
package ar_tb_prng_pkg;
  import ar_pkg::*;

  // Xorshift, the same sequence in every simulator. Each testbench gives its
  // own salt, so that one seed does not replay another bench's numbers.
  class prng;
    logic [63:0] state;

    function new(int unsigned seed, logic [31:0] salt);
      state = {salt, seed} ^ 64'h2545f4914f6cdd1d;
      if (state == '0) state = 64'd1;
      void'(next());
    endfunction

    function logic [63:0] next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    // Uniform in [low, high]
    function int unsigned range(int unsigned low, int unsigned high);
      logic [63:0] span;
      span = 64'(high) - 64'(low) + 64'd1;
      return low + int'(next() % span);
    endfunction

    function bit chance(int unsigned percent);
      return range(0, 99) < percent;
    endfunction

    function logic [KEY_W-1:0] key();
      logic [KEY_W-1:0] value;
      for (int unsigned part = 0; part < 5; part++) value[64*part+:64] = 64'(next());
      return value;
    endfunction
  endclass

endpackage
