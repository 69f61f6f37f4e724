// Update engine testbench: encoder, table facts and reference model
package ar_upd_tb_pkg;
  import ar_pkg::*;

`ifdef AR_UPD_TB_TABLE_SHIFT
  localparam int unsigned TB_TABLE_SHIFT = `AR_UPD_TB_TABLE_SHIFT;
`else
  localparam int unsigned TB_TABLE_SHIFT = 6;
`endif

  typedef struct {
    logic [63:0] data;
    logic        last;
  } beat_t;

  typedef struct {
    op_t         operation;
    int unsigned beat;
  } expected_op_t;

  typedef struct {
    logic [3:0]  code;
    logic [63:0] header;
  } expected_error_t;

  typedef struct {
    int unsigned epoch;
    int unsigned errors;
    int unsigned status;
    int unsigned writes;
    int unsigned unsupported;
  } expected_record_t;

  // Message kinds and error codes as the interface specification numbers them
  localparam int unsigned KIND_WRITE = 0;
  localparam int unsigned KIND_BURST = 1;
  localparam int unsigned KIND_FILL = 2;
  localparam int unsigned KIND_INSERT = 3;
  localparam int unsigned KIND_DELETE = 4;
  localparam int unsigned KIND_COMMIT = 5;
  localparam int unsigned KIND_REPAIR = 6;

  localparam int unsigned ERR_KIND = 1;
  localparam int unsigned ERR_TABLE = 2;
  localparam int unsigned ERR_RANGE = 3;
  localparam int unsigned ERR_LENGTH = 4;
  localparam int unsigned ERR_EARLY = 5;
  localparam int unsigned ERR_NO_LAST = 6;
  localparam int unsigned ERR_COMMIT = 7;
  localparam int unsigned ERR_PART = 8;

  localparam int unsigned EM_TABLE = 14;
  localparam int unsigned NUM_TABLE_IDS = 31;

  // Returned by the model where the planned beats end inside a message
  localparam int unsigned SEGMENT_END = 99;

  // Random numbers with this bench's salt
  class prng extends ar_tb_prng_pkg::prng;
    function new(int unsigned seed);
      super.new(seed, 32'h9e3779b9);
    endfunction
  endclass

  // Table facts from the table list of the specification
  function automatic int unsigned scaled(int unsigned full);
    int unsigned depth = full >> TB_TABLE_SHIFT;
    return depth < 16 ? 16 : depth;
  endfunction

  function automatic int unsigned depth_of(int unsigned table_id);
    int unsigned rows[8] = '{512, 512, 1024, 1024, 2048, 4096, 16384, 16384};
    case (table_id)
      0: return 4096;
      1: return 256;
      2: return 64;
      3, 4: return 4096;
      5, 6, 7, 8, 9, 10, 11, 12: return 4 * scaled(rows[table_id-5]);
      13: return 8;
      16: return 16;
      17: return scaled(8192);
      19, 25: return 1;
      20: return scaled(65536);
      21, 22, 23, 24: return scaled(16384);
      27, 28: return 4096;
      29: return scaled(65536);
      30: return scaled(4096);
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned bits_of(int unsigned table_id);
    case (table_id)
      0, 1: return 5;
      2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12: return 512;
      13: return 8;
      16: return 512;
      17: return 371;
      19: return 29;
      20: return 15;
      21: return 18;
      22: return 160;
      23: return 28;
      24: return 64;
      25: return 2;
      27, 28: return 512;
      29: return 14;
      30: return 256;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned stage_of(int unsigned table_id, int unsigned addr);
    case (table_id)
      2: return 2;
      5, 6, 7, 8, 9, 10, 11, 12: return 5 + 3 * (table_id - 5);
      13: return 5 + 3 * (addr % 8);
      16: return 3;
      17: return 29;
      19: return 34;
      20: return 35;
      21: return 38;
      22: return 41;
      23: return 45;
      24: return 48;
      25: return 44;
      29: return 30;
      30: return 33;
      default: return 0;
    endcase
  endfunction

  function automatic bit writable(int unsigned table_id);
    return depth_of(table_id) != 0;
  endfunction

  function automatic int unsigned beats_of(int unsigned table_id);
    return (bits_of(table_id) + 63) / 64;
  endfunction

  function automatic logic [63:0] header(int unsigned kind, int unsigned table_id,
                                         int unsigned beats_m1, int unsigned addr,
                                         int unsigned count, int unsigned aux = 0);
    logic [63:0] word;
    word = 64'(kind & 15) << 60;
    word |= 64'(table_id & 31) << 55;
    word |= 64'(beats_m1 & 7) << 52;
    word |= 64'(addr & 20'hfffff) << 32;
    word |= 64'(count & 16'hffff) << 16;
    word |= 64'(aux & 16'hffff);
    return word;
  endfunction

  // Builds the beats of a stream segment
  class stream_builder;
    beat_t beats  [$];
    prng   random;

    function new(prng source);
      random = source;
    endfunction

    function void beat(logic [63:0] data, bit last);
      beat_t item;
      item.data = data;
      item.last = last;
      beats.push_back(item);
    endfunction

    // Data beats of one word of a table, upper bits past the width cleared
    function void word_beats(int unsigned table_id, int unsigned count, bit last_on_final);
      int unsigned width = bits_of(table_id);
      for (int unsigned index = 0; index < count; index++) begin
        logic [63:0] data = random.next();
        if (width < 64) data &= (64'd1 << width) - 1;
        beat(data, last_on_final && index == count - 1);
      end
    endfunction

    function void write(int unsigned table_id, int unsigned addr, bit last = 1'b1);
      int unsigned beats_count = beats_of(table_id);
      beat(header(KIND_WRITE, table_id, beats_count - 1, addr, 0), 1'b0);
      word_beats(table_id, beats_count, last);
    endfunction

    function void burst(int unsigned table_id, int unsigned addr, int unsigned words,
                        int unsigned beats_count = 0);
      if (beats_count == 0) beats_count = beats_of(table_id);
      beat(header(KIND_BURST, table_id, beats_count - 1, addr, words - 1), 1'b0);
      for (int unsigned index = 0; index < words; index++) begin
        word_beats(table_id, beats_count, index == words - 1);
      end
    endfunction

    function void fill(int unsigned table_id, int unsigned addr, int unsigned words);
      int unsigned beats_count = beats_of(table_id);
      beat(header(KIND_FILL, table_id, beats_count - 1, addr, words - 1), 1'b0);
      word_beats(table_id, beats_count, 1'b1);
    endfunction

    function void exact_match(int unsigned kind);
      int unsigned beats_count = kind == KIND_INSERT ? 6 : kind == KIND_DELETE ? 5 : 1;
      beat(header(kind, EM_TABLE, beats_count - 1, random.range(0, 16383), 0, random.range(0, 3)),
           1'b0);
      for (int unsigned index = 0; index < beats_count; index++) begin
        beat(random.next(), index == beats_count - 1);
      end
    endfunction

    function void commit_header(int unsigned writes);
      beat(header(
           KIND_COMMIT,
           random.range(
               0, 31
           ),
           random.range(
               0, 7
           ),
           random.range(
               0, 1000
           ),
           writes,
           random.range(
               0, 65535)
           ), writes == 0);
    endfunction

    // A valid part of a commit, the last one carrying TLAST
    function void part(int unsigned table_id, int unsigned addr, bit last);
      write(table_id, addr, last);
    endfunction

    function int unsigned any_table();
      int unsigned table_id;
      do table_id = random.range(0, NUM_TABLE_IDS - 1); while (!writable(table_id));
      return table_id;
    endfunction

    function int unsigned any_addr(int unsigned table_id);
      int unsigned addr = random.range(0, depth_of(table_id) - 1);
      if (table_id == 2 && addr % 4 == 3) addr -= 1;
      return addr;
    endfunction

    function void commit_parts(int unsigned table_ids[$], int unsigned addrs[$]);
      commit_header(table_ids.size());
      foreach (table_ids[index])
      part(table_ids[index], addrs[index], index == table_ids.size() - 1);
    endfunction

    function void commit(int unsigned writes);
      commit_header(writes);
      for (int unsigned index = 0; index < writes; index++) begin
        int unsigned table_id = any_table();
        part(table_id, any_addr(table_id), index == writes - 1);
      end
    endfunction

    // Random well-formed shadow message
    function void shadow();
      int unsigned table_id = any_table();
      int unsigned addr = any_addr(table_id);
      int unsigned room = depth_of(table_id) - addr;
      int unsigned words;
      if (table_id == 2) room = 3 - addr % 4;
      words = random.range(1, room < 6 ? room : 6);
      case (random.range(
          0, 2
      ))
        0: write(table_id, addr);
        1: burst(table_id, addr, words);
        default: fill(table_id, addr, words);
      endcase
    endfunction
  endclass

  // Reference model: walks the beats message by message
  class update_model;
    beat_t            beats             [$];
    expected_op_t     ops               [$];
    expected_error_t  errors            [$];
    expected_record_t records           [$];
    int unsigned      commit_beats      [$];

    int unsigned      batch_errors;
    bit               batch_aborted;
    int unsigned      batch_unsupported;
    int unsigned      epoch;

    function int unsigned kind_of(logic [63:0] word);
      return int'(word[63:60]);
    endfunction

    function int unsigned table_of(logic [63:0] word);
      return int'(word[59:55]);
    endfunction

    function int unsigned beats_m1_of(logic [63:0] word);
      return int'(word[54:52]);
    endfunction

    function int unsigned addr_of(logic [63:0] word);
      return int'(word[51:32]);
    endfunction

    function int unsigned count_of(logic [63:0] word);
      return int'(word[31:16]);
    endfunction

    // Code of a header read as a message on its own, 0 when well formed
    function int unsigned header_code(logic [63:0] word);
      int unsigned kind = kind_of(word);
      int unsigned table_id = table_of(word);
      int unsigned beats_m1 = beats_m1_of(word);
      int unsigned addr = addr_of(word);
      int unsigned count = count_of(word);
      if (kind > KIND_REPAIR) return ERR_KIND;
      if (kind == KIND_COMMIT) return count > 16 ? ERR_COMMIT : 0;
      if (kind == KIND_INSERT || kind == KIND_DELETE || kind == KIND_REPAIR) begin
        int unsigned expected = kind == KIND_INSERT ? 5 : kind == KIND_DELETE ? 4 : 0;
        if (table_id != EM_TABLE) return ERR_TABLE;
        if (beats_m1 != expected) return ERR_LENGTH;
        return 0;
      end
      if (!writable(table_id)) return ERR_TABLE;
      if (addr + count + 1 > depth_of(table_id)) return ERR_RANGE;
      if (table_id == 2) begin
        for (int unsigned word_addr = addr; word_addr <= addr + count; word_addr++) begin
          if (word_addr % 4 == 3) return ERR_RANGE;
        end
      end
      if (beats_m1 + 1 > beats_of(table_id)) return ERR_LENGTH;
      if (kind == KIND_WRITE && count != 0) return ERR_LENGTH;
      return 0;
    endfunction

    // Index after the discard that follows an error at beat index
    function int unsigned resume_after(int unsigned index);
      while (index < beats.size() && !beats[index].last) index++;
      return index + 1;
    endfunction

    function void error(int unsigned code, logic [63:0] word);
      expected_error_t item;
      item.code   = 4'(code);
      item.header = word;
      errors.push_back(item);
    endfunction

    function void batch_error();
      batch_aborted = 1'b1;
      if (batch_errors < 15) batch_errors++;
    endfunction

    function void push_op(op_e kind, bit wave, bit wave_last, int unsigned table_id,
                          int unsigned addr, int unsigned count_m1, logic [NODE_W-1:0] data,
                          int unsigned beat);
      expected_op_t item;
      item.operation = '0;
      item.operation.kind = kind;
      item.operation.wave = wave;
      item.operation.wave_last = wave_last;
      item.operation.table_id = table_e'(table_id);
      item.operation.addr = ADDR_W'(addr);
      item.operation.count_m1 = COUNT_W'(count_m1);
      item.operation.data = data;
      item.beat = beat;
      ops.push_back(item);
    endfunction

    // The commit that ends the batch, with its parts when it arrived whole
    function void end_commit(bit failed, int unsigned writes, int unsigned table_ids[$],
                             int unsigned addrs[$], logic [NODE_W-1:0] words[$], int unsigned beat);
      expected_record_t record;
      bit aborted = batch_aborted || failed;
      epoch = (epoch + 1) % 65536;
      record.epoch = epoch;
      record.errors = batch_errors + (failed && batch_errors < 15 ? 1 : 0);
      record.status = aborted ? 1 : 0;
      record.writes = aborted ? 0 : writes;
      record.unsupported = batch_unsupported;
      records.push_back(record);
      commit_beats.push_back(beat);

      if (aborted || writes == 0) begin
        push_op(OP_NOP, 1'b1, 1'b1, 0, 0, 0, '0, beat);
      end else begin
        // Stable order by stage: lower stages first, message order within one
        bit taken[$];
        int unsigned pushed = 0;
        for (int unsigned index = 0; index < writes; index++) taken.push_back(1'b0);
        for (int unsigned stage = 0; stage < 64; stage++) begin
          for (int unsigned index = 0; index < writes; index++) begin
            if (!taken[index] && stage_of(table_ids[index], addrs[index]) == stage) begin
              taken[index] = 1'b1;
              pushed++;
              push_op(OP_WRITE, 1'b1, pushed == writes, table_ids[index], addrs[index], 0,
                      words[index], beat);
            end
          end
        end
      end
      batch_errors = 0;
      batch_aborted = 1'b0;
      batch_unsupported = 0;
    endfunction

    // Reads one word of beats_m1 + 1 beats from index and returns 0, or the
    // code of a misplaced TLAST, with the last beat read in at
    function int unsigned read_word(int unsigned index, int unsigned beats_m1, bit final_word,
                                    output logic [NODE_W-1:0] word, output int unsigned at);
      word = '0;
      for (int unsigned offset = 0; offset <= beats_m1; offset++) begin
        bit expect_last = final_word && offset == beats_m1;
        at = index + offset;
        if (at >= beats.size()) return SEGMENT_END;
        if (beats[at].last != expect_last) return beats[at].last ? ERR_EARLY : ERR_NO_LAST;
        word[offset*64+:64] = beats[at].data;
      end
      return 0;
    endfunction

    function void run(beat_t segment[$]);
      int unsigned index = 0;
      beats = segment;
      ops.delete();
      errors.delete();
      records.delete();
      commit_beats.delete();
      batch_errors = 0;
      batch_aborted = 1'b0;
      batch_unsupported = 0;
      epoch = 0;

      while (index < beats.size()) begin
        logic [63:0] word = beats[index].data;
        bit last = beats[index].last;
        int unsigned kind = kind_of(word);
        int unsigned code = header_code(word);
        int unsigned start = index;

        if (code != 0) begin
          int unsigned none[$];
          logic [NODE_W-1:0] no_words[$];
          error(code, word);
          if (kind == KIND_COMMIT) end_commit(1'b1, 0, none, none, no_words, index);
          else batch_error();
          index = resume_after(index);
          continue;
        end

        if (kind == KIND_COMMIT) begin
          int unsigned writes = count_of(word);
          int unsigned table_ids[$];
          int unsigned addrs[$];
          logic [NODE_W-1:0] words[$];
          bit failed = 1'b0;
          bit cut = 1'b0;
          int unsigned at = index;

          if (writes == 0) begin
            if (!last) error(ERR_NO_LAST, word);
            end_commit(!last, 0, table_ids, addrs, words, index);
            index = resume_after(index);
            continue;
          end
          if (last) begin
            error(ERR_EARLY, word);
            end_commit(1'b1, 0, table_ids, addrs, words, index);
            index++;
            continue;
          end

          at = index + 1;
          for (int unsigned part = 0; part < writes && !failed && !cut; part++) begin
            logic [63:0] part_word;
            logic [NODE_W-1:0] data;
            int unsigned code_part;
            int unsigned end_at;
            if (at >= beats.size()) begin
              cut = 1'b1;
              break;
            end
            part_word = beats[at].data;
            if (kind_of(part_word) != KIND_WRITE || header_code(part_word) != 0) begin
              error(ERR_PART, word);
              end_commit(1'b1, 0, table_ids, addrs, words, at);
              index  = resume_after(at);
              failed = 1'b1;
              break;
            end
            if (beats[at].last) begin
              error(ERR_EARLY, word);
              end_commit(1'b1, 0, table_ids, addrs, words, at);
              index  = at + 1;
              failed = 1'b1;
              break;
            end
            code_part = read_word(at + 1, beats_m1_of(part_word), part == writes - 1, data, end_at);
            if (code_part == SEGMENT_END) begin
              cut = 1'b1;
              break;
            end
            if (code_part != 0) begin
              error(code_part, word);
              end_commit(1'b1, 0, table_ids, addrs, words, end_at);
              index  = resume_after(end_at);
              failed = 1'b1;
              break;
            end
            table_ids.push_back(table_of(part_word));
            addrs.push_back(addr_of(part_word));
            words.push_back(data);
            at = end_at + 1;
          end
          if (cut) break;
          if (!failed) begin
            end_commit(1'b0, writes, table_ids, addrs, words, at - 1);
            index = at;
          end
          continue;
        end

        // Write, burst, fill and the exact-match messages
        if (last) begin
          error(ERR_EARLY, word);
          batch_error();
          index++;
          continue;
        end
        begin
          int unsigned table_id = table_of(word);
          int unsigned addr = addr_of(word);
          int unsigned count = count_of(word);
          int unsigned beats_m1 = beats_m1_of(word);
          int unsigned words = kind == KIND_BURST ? count + 1 : 1;
          int unsigned at = index + 1;
          bit failed = 1'b0;
          bit cut = 1'b0;
          for (int unsigned word_index = 0; word_index < words; word_index++) begin
            logic [NODE_W-1:0] data;
            int unsigned end_at;
            int unsigned code_word = read_word(at, beats_m1, word_index == words - 1, data, end_at);
            if (code_word == SEGMENT_END) begin
              cut = 1'b1;
              break;
            end
            if (code_word != 0) begin
              error(code_word, word);
              batch_error();
              index  = resume_after(end_at);
              failed = 1'b1;
              break;
            end
            if (kind == KIND_WRITE || kind == KIND_BURST) begin
              push_op(OP_WRITE, 1'b0, 1'b0, table_id, addr + word_index, 0, data, end_at);
            end else if (kind == KIND_FILL) begin
              push_op(OP_FILL, 1'b0, 1'b0, table_id, addr, count, data, end_at);
            end else if (batch_unsupported < 255) begin
              batch_unsupported++;
            end
            at = end_at + 1;
          end
          if (cut) break;
          if (!failed) index = at;
          if (index <= start) index = start + 1;
        end
      end
    endfunction
  endclass

endpackage
