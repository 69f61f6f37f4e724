// SECDED codec check at one data width
module tb_secded_width #(
    parameter int unsigned DATA_W = 64,
    parameter int unsigned WORDS  = 40
) (
    input  logic        [63:0] seed,
    input  logic               start,
    output logic               done,
    output int unsigned        checks,
    output int unsigned        errors
);

  localparam int unsigned CODE_W = ar_tmem_pkg::ecc_code_w(DATA_W);
  localparam int unsigned PARTS = (DATA_W + 63) / 64;
  localparam int unsigned CHECK_W = (CODE_W - DATA_W) / PARTS;

  // Code word layout: data, then the check bits of segment 0, 1 and so on
  function automatic int unsigned segment_of(int unsigned position);
    if (position < DATA_W) return position / 64;
    return (position - DATA_W) / CHECK_W;
  endfunction

  logic [DATA_W-1:0] data_in;
  logic [CODE_W-1:0] code;
  logic [CODE_W-1:0] damaged;
  logic [DATA_W-1:0] data_out;
  logic              sbe;
  logic              dbe;
  logic [      63:0] state;

  ar_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data(data_in),
      .code(code)
  );

  ar_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code(damaged),
      .data(data_out),
      .sbe (sbe),
      .dbe (dbe)
  );

  function automatic logic [63:0] next_state(logic [63:0] value);
    logic [63:0] x;
    x = value;
    x ^= x << 13;
    x ^= x >> 7;
    x ^= x << 17;
    return x;
  endfunction

  task automatic draw(output logic [63:0] value);
    state = next_state(state);
    value = state;
  endtask

  task automatic expect_word(input string what, input logic want_sbe, input logic want_dbe,
                             input logic check_data);
    #1;
    checks++;
    if (sbe !== want_sbe || dbe !== want_dbe || (check_data && data_out !== data_in)) begin
      errors++;
      if (errors < 10)
        $error(
            "width %0d %s: sbe %b dbe %b, want %b %b, data %s",
            DATA_W,
            what,
            sbe,
            dbe,
            want_sbe,
            want_dbe,
            (data_out === data_in) ? "right" : "wrong"
        );
    end
  endtask

  initial begin
    logic [63:0] value;
    logic [PARTS*64-1:0] random_word;
    int unsigned first;
    int unsigned second;
    done = 1'b0;
    checks = 0;
    errors = 0;
    data_in = '0;
    damaged = '0;
    wait (start);
    state = seed ^ 64'(DATA_W * 64'h9E37_79B9_7F4A_7C15);
    if (state == 0) state = 1;
    for (int unsigned word = 0; word < WORDS; word++) begin
      for (int unsigned part = 0; part < PARTS; part++) begin
        draw(value);
        random_word[part*64+:64] = value;
      end
      data_in = DATA_W'(random_word);
      if (word == 0) data_in = '0;
      if (word == 1) data_in = '1;
      #1;
      damaged = code;
      expect_word("clean", 1'b0, 1'b0, 1'b1);

      // every single flip, data and check bits
      for (int unsigned position = 0; position < CODE_W; position++) begin
        damaged = code ^ (CODE_W'(1) << position);
        expect_word($sformatf("flip %0d", position), 1'b1, 1'b0, 1'b1);
      end

      // Double flips: detected inside one segment, both corrected across two
      for (int unsigned pair = 0; pair < 4 * CODE_W; pair++) begin
        draw(value);
        first  = int'(value[31:0] % CODE_W);
        second = int'(value[63:32] % CODE_W);
        if (first == second) second = (second + 1) % CODE_W;
        if (pair % 2 == 0) begin
          while (segment_of(second) != segment_of(first)) second = (second + 1) % CODE_W;
          if (second == first) second = (second + 1) % CODE_W;
        end
        damaged = code ^ (CODE_W'(1) << first) ^ (CODE_W'(1) << second);
        if (segment_of(first) == segment_of(second))
          expect_word($sformatf("flip %0d and %0d", first, second), 1'b0, 1'b1, 1'b0);
        else expect_word($sformatf("flip %0d and %0d", first, second), 1'b1, 1'b0, 1'b1);
      end
    end
    done = 1'b1;
  end

endmodule
