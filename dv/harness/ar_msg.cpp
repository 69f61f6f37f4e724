// Update stream messages

#include "ar_msg.h"

#include "ar_spec.h"

namespace ar {

uint64_t msg_header(int kind, int table, int beats_m1, uint32_t addr, int count, int aux) {
  return (static_cast<uint64_t>(kind & 0xF) << 60) | (static_cast<uint64_t>(table & 0x1F) << 55) |
         (static_cast<uint64_t>(beats_m1 & 7) << 52) |
         (static_cast<uint64_t>(addr & 0xFFFFF) << 32) |
         (static_cast<uint64_t>(count & 0xFFFF) << 16) | static_cast<uint64_t>(aux & 0xFFFF);
}

void msg_append_word(std::vector<Beat>& beats, const Word& word, int count) {
  for (int i = 0; i < count; i++) {
    Beat beat;
    beat.data = word.part[i];
    beats.push_back(beat);
  }
}

static void push_header(std::vector<Beat>& beats, uint64_t header) {
  Beat beat;
  beat.data = header;
  beats.push_back(beat);
}

void msg_write(std::vector<Beat>& beats, const WordWrite& write) {
  push_header(beats, msg_header(kMsgWrite, write.table, write.beats - 1, write.addr, 0));
  msg_append_word(beats, write.word, write.beats);
  beats.back().last = true;
}

void msg_burst(std::vector<Beat>& beats, int table, int addr, const std::vector<Word>& words,
               int word_beats) {
  push_header(beats, msg_header(kMsgBurst, table, word_beats - 1, addr,
                                static_cast<int>(words.size()) - 1));
  for (const auto& word : words) msg_append_word(beats, word, word_beats);
  beats.back().last = true;
}

void msg_fill(std::vector<Beat>& beats, int table, int addr, int words, const Word& word,
              int word_beats) {
  push_header(beats, msg_header(kMsgFill, table, word_beats - 1, addr, words - 1));
  msg_append_word(beats, word, word_beats);
  beats.back().last = true;
}

void msg_commit(std::vector<Beat>& beats, const std::vector<WordWrite>& writes, uint64_t epoch,
                int announced) {
  if (announced < 0) announced = static_cast<int>(writes.size());
  push_header(beats, msg_header(kMsgCommit, 0, 0, 0, announced));
  for (const auto& write : writes) {
    msg_write(beats, write);
    beats.back().last = false;
  }
  beats.back().last = true;
  beats.back().ends_commit = epoch;
}

}  // namespace ar
