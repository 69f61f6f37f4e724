// One group of lookup configuration registers with its pending table operation. The pending
// operation writes or reads a word in a cycle with no key at the group's stage and no wave
// on the group. A wave write lands at the end of its due cycle, so keys at that stage still
// see the old value. An address is an entry and, for entries of several words, a word within
// it; a word beyond ENTRY_WORDS is not stored and reads as zero.
module ar_tmem_cfg_regs
  import ar_pkg::*;
#(
    parameter int unsigned ADDR_BITS = 4,
    parameter int unsigned ENTRIES = 16,
    parameter int unsigned ENTRY_WORDS = 1,
    parameter int unsigned DATA_W = NODE_W
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              key_busy,
    input  logic                                              wave_en,
    input  logic                                              wave_hold,
    input  logic [ADDR_BITS-1:0]                              wave_addr,
    input  logic [   DATA_W-1:0]                              wave_data,
    input  logic                                              load,
    input  logic                                              load_read,
    input  logic [ADDR_BITS-1:0]                              load_addr,
    input  logic [  COUNT_W-1:0]                              load_count_m1,
    input  logic [   DATA_W-1:0]                              load_data,
    output logic                                              pending,
    output logic [ADDR_BITS-1:0]                              pending_addr,
    output logic                                              op_write,
    output logic                                              op_read,
    output logic                                              write,
    output logic [ADDR_BITS-1:0]                              write_addr,
    output logic [   DATA_W-1:0]                              write_data,
    output logic [   DATA_W-1:0]                              read_data,
    output logic [  ENTRIES-1:0][ENTRY_WORDS-1:0][DATA_W-1:0] words
);

  localparam int unsigned WORD_BITS = ENTRY_WORDS > 1 ? $clog2(ENTRY_WORDS) : 0;
  localparam int unsigned WORD_MASK = (1 << WORD_BITS) - 1;

  if (ENTRIES != 1 && ENTRIES << WORD_BITS != 1 << ADDR_BITS) begin : g_size_check
    $error("the address must cover exactly the entries and their words");
  end

  // A single-entry group ignores the address
  function automatic int unsigned entry_of(logic [ADDR_BITS-1:0] addr);
    return ENTRIES == 1 ? 0 : int'(addr) >> WORD_BITS;
  endfunction

  function automatic int unsigned word_of(logic [ADDR_BITS-1:0] addr);
    return int'(addr) & WORD_MASK;
  endfunction

  // Pending operation
  logic              free;
  logic              go;
  logic              pending_read;
  logic [DATA_W-1:0] pending_data;

  assign free = !key_busy && !wave_en && !wave_hold;

  ar_tmem_pend #(
      .ADDR_BITS(ADDR_BITS),
      .DATA_W   (DATA_W)
  ) u_pend (
      .clk          (clk),
      .rst_n        (rst_n),
      .load         (load),
      .load_read    (load_read),
      .load_addr    (load_addr),
      .load_count_m1(load_count_m1),
      .load_data    (load_data),
      .free         (free),
      .valid        (pending),
      .go           (go),
      .read         (pending_read),
      .addr         (pending_addr),
      .data         (pending_data)
  );

  assign op_write = go && !pending_read;
  assign op_read  = go && pending_read;

  // Registers
  // A wave write never meets a pending one, because free is low in a wave cycle.
  logic [ENTRY_WORDS-1:0][DATA_W-1:0] words_q[ENTRIES];

  assign write      = wave_en || op_write;
  assign write_addr = wave_en ? wave_addr : pending_addr;
  assign write_data = wave_en ? wave_data : pending_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) words_q[entry] <= '0;
    end else if (write && word_of(write_addr) < ENTRY_WORDS) begin
      words_q[entry_of(write_addr)][word_of(write_addr)] <= write_data;
    end
  end

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_words
    assign words[entry] = words_q[entry];
  end

  // Read operation, zero in any other cycle
  always_comb begin
    read_data = '0;
    for (int word = 0; word < ENTRY_WORDS; word++) begin
      if (op_read && word_of(pending_addr) == word) begin
        read_data = words_q[entry_of(pending_addr)][word];
      end
    end
  end

endmodule
