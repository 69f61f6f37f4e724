// DPI-C entry points of tb_top

#include <cstdint>

#include "ar_bench.h"
#include "svdpi.h"

using ar::Bench;

extern "C" {

// Bit 0: the insert engine is built, bit 1: its counters are in the registers,
// bit 2: every table error of a cycle is counted and ECC_LOST is in the registers
void ar_tb_exact_engine(int built) {
  Bench::get().set_exact_engine((built & 1) != 0);
  Bench::get().set_exact_counters((built & 2) != 0);
  Bench::get().set_error_counts((built & 4) != 0);
}

void ar_tb_case(int test_case) {
  Bench::get().set_test_case(test_case);
}

void ar_tb_start(const char* test, int seed, int shift) {
  Bench::get().start(test, static_cast<uint32_t>(seed), shift);
}

void ar_tb_result(int lane, int valid, int ready, int tag, int epoch, int status, int reason,
                  int source, int queue, int path, int adj_index, long long adj_data, int acl_hit,
                  int acl_rule, int acl_action, int member, int backup, int rpf_verdict) {
  ar::ResultSample sample;
  sample.valid = valid;
  sample.ready = ready;
  sample.tag = tag;
  sample.epoch = epoch;
  sample.answer.status = status;
  sample.answer.reason = reason;
  sample.answer.source = source;
  sample.answer.queue = queue;
  sample.answer.path = path;
  sample.answer.adj_index = adj_index;
  sample.answer.adj_data = static_cast<uint64_t>(adj_data);
  sample.answer.acl_hit = acl_hit;
  sample.answer.acl_rule = acl_rule;
  sample.answer.acl_action = acl_action;
  sample.answer.member = member;
  sample.answer.backup = backup;
  sample.answer.rpf_verdict = rpf_verdict;
  Bench::get().sample_result(lane, sample);
}

void ar_tb_axi_done(int write, int addr, int data, int resp) {
  Bench::get().sample_axi(write != 0, static_cast<uint32_t>(addr), static_cast<uint32_t>(data),
                          resp);
}

void ar_tb_irq(int level) {
  Bench::get().sample_irq(level);
}

void ar_tb_axi_port(int awvalid, int awready, int wvalid, int wready, int arvalid, int arready,
                    int bvalid, int rvalid) {
  ar::AxiSample sample;
  sample.awvalid = awvalid;
  sample.awready = awready;
  sample.wvalid = wvalid;
  sample.wready = wready;
  sample.arvalid = arvalid;
  sample.arready = arready;
  sample.bvalid = bvalid;
  sample.rvalid = rvalid;
  Bench::get().sample_axi_port(sample);
}

// Lane bits of key_valid and key_ready come packed, lane 0 in bit 0
void ar_tb_cycle(int rst_n, int key_valid, int key_ready, int upd_tvalid, int upd_tready,
                 int live_valid, int live_ready, int unknown, svBit* next_rst_n, svBit* finish,
                 svBit* failed) {
  ar::CycleSample sample;
  sample.rst_n = rst_n;
  for (int lane = 0; lane < ar::kLanes; lane++) {
    sample.key_valid[lane] = (key_valid >> lane) & 1;
    sample.key_ready[lane] = (key_ready >> lane) & 1;
  }
  sample.upd_tvalid = upd_tvalid;
  sample.upd_tready = upd_tready;
  sample.live_valid = live_valid;
  sample.live_ready = live_ready;
  sample.unknown = unknown;
  int code = Bench::get().cycle(sample);
  *next_rst_n = code & 1;
  *finish = (code >> 1) & 1;
  *failed = (code >> 2) & 1;
}

svBit ar_tb_key(int lane, svBitVecVal* header, svBitVecVal* port, svBitVecVal* vrf,
                svBitVecVal* profile, svBitVecVal* tag) {
  ar::Key key;
  bool valid = Bench::get().drive_key(lane, key);
  // Header byte i sits at bits 319-8i down to 312-8i
  for (int word = 0; word < 10; word++) {
    uint32_t value = 0;
    for (int k = 0; k < 4; k++) {
      value |= static_cast<uint32_t>(key.header[ar::kHeaderBytes - 1 - (4 * word + k)]) << (8 * k);
    }
    header[word] = value;
  }
  *port = static_cast<uint32_t>(key.port);
  *vrf = static_cast<uint32_t>(key.vrf);
  *profile = static_cast<uint32_t>(key.profile);
  *tag = static_cast<uint32_t>(key.tag);
  return valid;
}

svBit ar_tb_res_ready(int lane) {
  return Bench::get().drive_res_ready(lane) != 0;
}

svBit ar_tb_update(svBitVecVal* data, svBit* last) {
  uint64_t beat = 0;
  bool end = false;
  bool valid = Bench::get().drive_update(beat, end);
  data[0] = static_cast<uint32_t>(beat);
  data[1] = static_cast<uint32_t>(beat >> 32);
  *last = end;
  return valid;
}

svBit ar_tb_live(svBitVecVal* index, svBit* state) {
  int bit = 0;
  int value = 0;
  bool valid = Bench::get().drive_live(bit, value);
  *index = static_cast<uint32_t>(bit);
  *state = value != 0;
  return valid;
}

svBit ar_tb_flip(int* ram, int* lane, int* copy, int* column, int* bank, int* row,
                 svBitVecVal* mask) {
  ar::FlipRequest request;
  if (!Bench::get().drive_flip(request)) return 0;
  *ram = request.ram;
  *lane = request.lane;
  *copy = request.copy;
  *column = request.column;
  *bank = request.bank;
  *row = request.row;
  for (int part = 0; part < 8; part++) {
    mask[2 * part] = static_cast<uint32_t>(request.mask.part[part]);
    mask[2 * part + 1] = static_cast<uint32_t>(request.mask.part[part] >> 32);
  }
  return 1;
}

svBit ar_tb_axi_next(svBit* write, svBitVecVal* addr, svBitVecVal* data) {
  ar::AxiOp op;
  if (!Bench::get().drive_axi(op)) return 0;
  *write = op.write;
  *addr = op.addr;
  *data = op.data;
  return 1;
}

svBit ar_tb_axi_levels(svBit* awvalid, svBitVecVal* awaddr, svBit* wvalid, svBitVecVal* wdata,
                       svBit* bready, svBit* arvalid, svBitVecVal* araddr, svBit* rready) {
  ar::AxiLevels levels;
  if (!Bench::get().drive_axi_levels(levels)) return 0;
  *awvalid = levels.awvalid != 0;
  *awaddr = levels.awaddr;
  *wvalid = levels.wvalid != 0;
  *wdata = levels.wdata;
  *bready = levels.bready != 0;
  *arvalid = levels.arvalid != 0;
  *araddr = levels.araddr;
  *rready = levels.rready != 0;
  return 1;
}

}  // extern "C"
