// Update stream messages
#pragma once

#include <cstdint>
#include <vector>

#include "ar_word.h"

namespace ar {

struct Beat {
  uint64_t data = 0;
  bool last = false;
  uint64_t ends_commit = 0;  // epoch of the commit this beat ends, or 0
  int mark = 0;              // measurement mark, 0 for none
};

struct WordWrite {
  int table = 0;
  int addr = 0;
  Word word;
  int beats = 1;
};

uint64_t msg_header(int kind, int table, int beats_m1, uint32_t addr, int count, int aux = 0);

void msg_append_word(std::vector<Beat>& beats, const Word& word, int count);
void msg_write(std::vector<Beat>& beats, const WordWrite& write);
void msg_burst(std::vector<Beat>& beats, int table, int addr, const std::vector<Word>& words,
               int word_beats);
void msg_fill(std::vector<Beat>& beats, int table, int addr, int words, const Word& word,
              int word_beats);
// Only the final beat of a commit carries tlast, the inner writes do not
void msg_commit(std::vector<Beat>& beats, const std::vector<WordWrite>& writes, uint64_t epoch,
                int announced = -1);

}  // namespace ar
