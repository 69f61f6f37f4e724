// Top-level testbench harness: stimulus, control plane and scoreboard

#include "ar_bench.h"

#include <algorithm>
#include <cstdio>
#include <stdexcept>

namespace ar {

namespace {

constexpr int kMaxFailures = 10;
constexpr uint64_t kStallCycles = 30000;

std::string header_text(const Key& key) {
  std::string text;
  char byte[3];
  for (int i = 0; i < kHeaderBytes; i++) {
    snprintf(byte, sizeof byte, "%02x", key.header[i]);
    text += byte;
  }
  return text;
}

}  // namespace

Bench& Bench::get() {
  static Bench bench;
  return bench;
}

void Bench::log(const std::string& text) const {
  printf("[%llu] %s\n", static_cast<unsigned long long>(cycle_), text.c_str());
  fflush(stdout);
}

bool Bench::chance(double probability) {
  if (probability <= 0.0) return false;
  if (probability >= 1.0) return true;
  return std::uniform_real_distribution<double>(0.0, 1.0)(rng_) < probability;
}

void Bench::fail(const std::string& what) {
  failures_++;
  if (failures_ <= kMaxFailures) {
    printf("[%llu] ERROR test %s seed %u: %s\n", static_cast<unsigned long long>(cycle_),
           test_.c_str(), seed_, what.c_str());
    fflush(stdout);
  }
}

void Bench::start(const std::string& test, uint32_t seed, int shift) {
  test_ = test;
  seed_ = seed;
  geometry_.shift = shift;
  rng_.seed(seed);
  model_ = std::make_unique<Model>(shift);
  builder_ = std::make_unique<Builder>(geometry_);
  store_ = std::make_unique<Store>(geometry_);
  Hooks hooks;
  hooks.lpm_miss = [this](const Key& key, const Reads& reads, const TableState& state,
                          uint64_t epoch) {
    bool carved = false;
    for (const auto& node : lpm_nodes(key.vrf, reads, state, epoch, carved)) {
      bank_visits_[node.column - 1][node.addr >> geometry_.column_row_bits(node.column)]++;
    }
    if (carved) carved_walks_++;
    return carved;
  };
  hooks.rpf_miss = [this](const Key& key, const Reads& reads, const TableState& state,
                          uint64_t epoch) {
    bool carved = false;
    uint32_t result = 0;
    for (const auto& node : rpf_nodes(key.vrf, reads, state, epoch, carved, result)) {
      rpf_bank_visits_[node.column - 1][node.addr >> geometry_.column_row_bits(node.column)]++;
    }
    if (carved) rpf_carved_walks_++;
    return carved;
  };
  hooks.punt = [this](int lane, const Key& key, const Reads& reads, const TableState& state,
                      uint64_t epoch) {
    return uncorrectable_read(lane, key, reads, state, epoch);
  };
  model_->set_hooks(hooks);
  reset_left_ = 8;
  log("test " + test + " seed " + std::to_string(seed) + " TABLE_SHIFT " + std::to_string(shift));
  try {
    run_test(*this, test);
  } catch (const std::exception& error) {
    fail(error.what());
  }
}

// Script steps

void Bench::then_do(std::function<void()> action) {
  then([action]() {
    action();
    return true;
  });
}

void Bench::wait_cycles(int cycles) {
  auto until = std::make_shared<uint64_t>(0);
  auto armed = std::make_shared<bool>(false);
  then([this, cycles, until, armed]() {
    if (!*armed) {
      *armed = true;
      *until = cycle_ + cycles;
    }
    return cycle_ >= *until;
  });
}

void Bench::wait_idle_stream() {
  then([this]() { return stream_.empty() && !beat_offered_; });
}

void Bench::wait_completions() {
  then([this]() { return init_done_ && stream_.empty() && !beat_offered_ && records_.empty(); });
}

void Bench::wait_drained() {
  then_do([this]() { keys_enabled_ = false; });
  then([this]() {
    ready_ = 1.0;
    for (int lane = 0; lane < kLanes; lane++) {
      if (offers_[lane].valid || !lanes_[lane].empty()) return false;
    }
    return stream_.empty() && !beat_offered_ && records_.empty() && axi_idle();
  });
}

// Traffic

void Bench::set_rate(double rate, int burst_max, bool fixed) {
  rate_ = rate;
  burst_max_ = burst_max;
  burst_fixed_ = fixed;
}

void Bench::set_backpressure(double ready, int run_max) {
  ready_ = ready;
  ready_run_max_ = run_max;
}

int Bench::effective_profile(const Key& key) const {
  const TableState& state = model_->newest();
  if (state.vrf_bind[key.vrf] & 0x10) return state.vrf_bind[key.vrf] & 0xF;
  if (state.port_bind[key.port] & 0x10) return state.port_bind[key.port] & 0xF;
  return key.profile;
}

const TableState& Bench::newest() const {
  return model_->newest();
}

void Bench::place_address(Key& key, int offset, bool v6, u128 addr) const {
  int length = v6 ? 16 : 4;
  for (int i = 0; i < length; i++) {
    if (offset + i < kHeaderBytes) {
      key.header[offset + i] = static_cast<uint8_t>(addr >> (8 * (length - 1 - i)));
    }
  }
}

bool Bench::random_key(int lane, Key& key) {
  (void)lane;
  if (!active_vrfs_.empty() && chance(0.9)) {
    key.vrf = active_vrfs_[random(active_vrfs_.size())];
  } else {
    key.vrf = static_cast<int>(random(kVrfs));
  }
  key.port = static_cast<int>(random(kPorts));
  key.profile = static_cast<int>(random(kProfiles));
  for (auto& byte : key.header) byte = static_cast<uint8_t>(rng_());
  aim(key);
  return true;
}

void Bench::aim(Key& key) {
  const Word& word0 = newest().profile[effective_profile(key) * 4];
  if (!word0.get(444, 1)) return;
  bool v6 = word0.get(445, 1);
  int offset = static_cast<int>(word0.get(446, 6));
  auto routes = model_->routes(key.vrf, v6);
  if (!routes || routes->routes().empty() || !chance(0.9)) return;

  const Route& route = routes->routes()[random(routes->routes().size())];
  int width = v6 ? 128 : 32;
  u128 span = route.len == 0 ? (v6 ? ~static_cast<u128>(0) : 0xFFFFFFFFULL)
                             : ((static_cast<u128>(1) << (width - route.len)) - 1);
  u128 random_bits = (static_cast<u128>(rng_()) << 64) | rng_();
  u128 addr = route.addr | (random_bits & span);
  switch (random(6)) {
    case 0: addr = route.addr; break;
    case 1: addr = route.addr | span; break;
    case 2: addr = route.addr - 1; break;
    case 3: addr = (route.addr | span) + 1; break;
    default: break;
  }
  place_address(key, offset, v6, addr);
}

void Bench::aim_source(Key& key) {
  const Word& word0 = newest().profile[effective_profile(key) * 4];
  RpfProfile profile = RpfProfile::of(word0);
  if (!profile.on()) return;
  bool v6 = word0.get(445, 1);
  auto routes = model_->rpf_routes(key.vrf, v6);
  if (!routes || routes->routes().empty() || !chance(0.9)) return;

  const Route& route = routes->routes()[random(routes->routes().size())];
  int width = v6 ? 128 : 32;
  u128 span = route.len == 0 ? (v6 ? ~static_cast<u128>(0) : 0xFFFFFFFFULL)
                             : ((static_cast<u128>(1) << (width - route.len)) - 1);
  u128 random_bits = (static_cast<u128>(rng_()) << 64) | rng_();
  u128 addr = route.addr | (random_bits & span);
  switch (random(8)) {
    case 0: addr = route.addr; break;
    case 1: addr = route.addr | span; break;
    case 2: addr = route.addr - 1; break;
    case 3: addr = (route.addr | span) + 1; break;
    default: break;
  }
  place_address(key, profile.offset, v6, addr);
}

bool Bench::keys_idle() const {
  for (int lane = 0; lane < kLanes; lane++) {
    if (offers_[lane].valid || !lanes_[lane].empty()) return false;
  }
  return true;
}

bool Bench::drive_key(int lane, Key& key) {
  Offer& offer = offers_[lane];
  if (!offer.valid && keys_enabled_) {
    if (gap_left_[lane] > 0) {
      gap_left_[lane]--;
    } else {
      if (burst_left_[lane] == 0) {
        burst_left_[lane] = burst_fixed_ ? burst_max_ : 1 + static_cast<int>(random(burst_max_));
      }
      Key next;
      bool made = key_source_ ? key_source_(lane, next) : random_key(lane, next);
      if (made) {
        next.tag = next_tag_[lane];
        next_tag_[lane] = (next_tag_[lane] + 1) & 0xFFFF;
        offer.key = next;
        offer.valid = true;
        if (--burst_left_[lane] == 0 && rate_ < 1.0) {
          double mean_burst = burst_fixed_ ? burst_max_ : (burst_max_ + 1) / 2.0;
          double mean_gap = mean_burst * (1.0 - rate_) / rate_;
          // A mean gap under half a cycle would round to no gap ever, and a
          // lane with keys in every cycle holds a ready wave back for good. Such
          // a gap is one cycle with the mean as its probability.
          if (2 * mean_gap < 1.0) {
            gap_left_[lane] = chance(mean_gap) ? 1 : 0;
          } else if (burst_fixed_) {
            gap_left_[lane] = static_cast<int>(mean_gap + 0.5);
          } else {
            gap_left_[lane] = static_cast<int>(random(static_cast<uint64_t>(2 * mean_gap) + 1));
          }
        }
      }
    }
  }
  key = offer.key;
  if (reset_withdraw_ && !next_rst_n_) return false;
  return offer.valid;
}

int Bench::drive_res_ready(int lane) {
  if (ready_left_[lane] <= 0) {
    ready_now_[lane] = chance(ready_) ? 1 : 0;
    ready_left_[lane] = 1 + static_cast<int>(random(ready_run_max_));
  }
  ready_left_[lane]--;
  if (ready_ >= 1.0) ready_now_[lane] = 1;
  return ready_now_[lane];
}

bool Bench::drive_update(uint64_t& data, bool& last) {
  if (!beat_offered_ && !stream_.empty() && (next_rst_n_ || !in_reset_) && !chance(update_gap_)) {
    beat_ = stream_.front();
    stream_.pop_front();
    beat_offered_ = true;
  }
  data = beat_.data;
  last = beat_.last;
  if (reset_withdraw_ && !next_rst_n_) return false;
  return beat_offered_;
}

bool Bench::drive_live(int& index, int& state) {
  if (!live_offered_ && !live_script_.empty()) {
    live_offered_ = true;
    live_index_ = live_script_.front().first;
    live_state_ = live_script_.front().second;
    live_script_.pop_front();
  } else if (!live_offered_ && chance(live_rate_)) {
    live_offered_ = true;
    live_index_ = !live_targets_.empty() && chance(0.5)
                      ? live_targets_[random(live_targets_.size())]
                      : static_cast<int>(random(4096));
    live_state_ = static_cast<int>(random(2));
  }
  index = live_index_;
  state = live_state_;
  if (reset_withdraw_ && !next_rst_n_) return false;
  return live_offered_;
}

bool Bench::drive_axi(AxiOp& op) {
  if (axi_busy_ || (!next_rst_n_ && in_reset_) || axi_ops_.empty()) return false;
  axi_current_ = axi_ops_.front();
  axi_ops_.pop_front();
  axi_busy_ = true;
  axi_issued_ = cycle_ + 1;
  axi_offered_ = cycle_;
  axi_address_taken_ = false;
  axi_data_taken_ = false;
  op = axi_current_;
  return true;
}

bool Bench::drive_axi_levels(AxiLevels& levels) {
  if (!axi_manual_) return false;
  levels = axi_levels_;
  return true;
}

// Registers

void Bench::set_axi_levels(const AxiLevels& levels) {
  if (axi_busy_) throw std::runtime_error("harness: register levels set with an access in flight");
  axi_levels_ = levels;
  axi_manual_ = true;
}

void Bench::axi_read(uint32_t addr, std::function<void(uint32_t)> done) {
  axi_ops_.push_back({false, addr, 0, std::move(done)});
}

void Bench::axi_write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done) {
  axi_ops_.push_back({true, addr, data, std::move(done)});
}

void Bench::expect_register(uint32_t addr, uint32_t value, const std::string& name) {
  axi_read(addr, [this, value, name](uint32_t seen) {
    if (seen != value) {
      char text[160];
      snprintf(text, sizeof text, "register %s: expected %08x, seen %08x", name.c_str(), value,
               seen);
      fail(text);
    }
  });
}

void Bench::sample_axi(bool write, uint32_t addr, uint32_t data, int resp) {
  if (!axi_busy_) {
    fail("register response with no request");
    return;
  }
  axi_busy_ = false;
  last_progress_ = cycle_;
  if (resp != 0)
    fail("register access at " + std::to_string(addr) + " answered " + std::to_string(resp) +
         ", not OKAY");
  if (!write && addr == kRegStatus) {
    if (data & 1) {
      if (!init_done_) fail("STATUS shows init done before any port is ready");
    } else if (init_done_ && axi_issued_ > init_cycle_) {
      fail("STATUS shows init not done after the ports became ready");
    } else if (!init_done_) {
      status_zero_seen_ = true;
      status_zero_ar_ = std::max(status_zero_ar_, axi_issued_);
    }
  }
  auto done = axi_current_.done;
  if (done) done(write ? 0 : data);
}

void Bench::poll_completions() {
  if (polling_ || records_.empty() || !axi_ops_.empty() || axi_busy_ || !init_done_) return;
  polling_ = true;
  axi_read(kRegCompCount, [this](uint32_t count) {
    if (count > kCompFifoDepth || count > records_.size()) {
      fail("COMP_COUNT " + std::to_string(count) + " with " + std::to_string(records_.size()) +
           " commits unread");
    }
    if (count == 0) {
      polling_ = false;
      return;
    }
    read_record();
  });
}

void Bench::read_record() {
  auto low = std::make_shared<uint32_t>(0);
  axi_read(kRegCompLo, [low](uint32_t value) { *low = value; });
  axi_read(kRegCompHi, [this, low](uint32_t high) {
    polling_ = false;
    if (records_.empty()) {
      fail("completion record with no commit outstanding");
      return;
    }
    ExpectedRecord expected = records_.front();
    records_.pop_front();
    uint32_t lo = *low;
    int epoch = lo & 0xFFFF;
    int malformed = (lo >> 16) & 0xF;
    int status = (lo >> 20) & 0xF;
    int applied = (lo >> 24) & 0x1F;
    int zero = lo >> 31;
    int damaged = (lo >> 29) & 1;
    int alone = (lo >> 30) & 1;
    int inserts = high & 0xFF;
    int insert_fails = (high >> 8) & 0xFF;
    int deletes = (high >> 16) & 0xFF;
    int unsupported = high >> 24;
    char text[320];
    snprintf(text, sizeof text,
             "completion record: expected epoch %d malformed %d status %d applied %d "
             "unsupported %d, seen epoch %d malformed %d status %d applied %d zero %d "
             "damaged %d alone %d inserts %d/%d deletes %d unsupported %d",
             static_cast<int>(expected.epoch & 0xFFFF), expected.malformed, expected.status,
             expected.applied, expected.unsupported, epoch, malformed, status, applied, zero,
             damaged, alone, inserts, insert_fails, deletes, unsupported);
    bool exact_zero =
        inserts == 0 && insert_fails == 0 && deletes == 0 && damaged == 0 && alone == 0;
    bool applied_ok = expected.exact ? applied >= expected.applied : applied == expected.applied;
    if (epoch != static_cast<int>(expected.epoch & 0xFFFF) || malformed != expected.malformed ||
        status != expected.status || !applied_ok || zero != 0 ||
        (!expected.exact && !exact_zero) || unsupported != expected.unsupported) {
      fail(text);
    } else if (expected.exact) {
      ExactCounts counts;
      counts.inserted = inserts;
      counts.failed = insert_fails;
      counts.deleted = deletes;
      counts.writes = applied - expected.applied;
      counts.damaged = damaged != 0;
      counts.alone = alone != 0;
      counts.aborted = status != 0;
      std::string complaint = expected.exact(counts);
      if (!complaint.empty()) fail(std::string(text) + ": " + complaint);
    }
    record_cycles_[expected.epoch] = cycle_;
    completed_floor_ = std::max(completed_floor_, expected.epoch);
    builder_->completed(expected.epoch);
  });
}

uint64_t Bench::mark_cycle(int mark) const {
  auto found = marks_.find(mark);
  return found == marks_.end() ? 0 : found->second;
}

uint64_t Bench::record_cycle(uint64_t epoch) const {
  auto found = record_cycles_.find(epoch);
  return found == record_cycles_.end() ? 0 : found->second;
}

void Bench::check_counters() {
  then_do([this]() {
    axi_write(kRegCtrl, 1);
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t base = kRegLaneCounters + 0x40 * lane;
      struct Counter {
        uint32_t offset;
        const char* name;
        uint64_t expected;
        bool check;
      };
      std::vector<Counter> counters = {
          {0x00, "keys accepted", accepted_[lane], true},
          {0x08, "results taken", taken_[lane], true},
          {0x10, "wave slots", 0, false},
          {0x18, "default-unit answers", model_->default_answers(lane), true},
          {0x20, "error punts", model_->punts(lane), true}};
      for (const auto& counter : counters) {
        auto low = std::make_shared<uint32_t>(0);
        axi_read(base + counter.offset, [low](uint32_t value) { *low = value; });
        axi_read(base + counter.offset + 4, [this, low, counter, lane](uint32_t high) {
          uint64_t value = (static_cast<uint64_t>(high & 0xFFFF) << 32) | *low;
          if (counter.check && value != counter.expected) {
            fail("lane " + std::to_string(lane) + " counter " + counter.name + ": expected " +
                 std::to_string(counter.expected) + ", seen " + std::to_string(value));
          } else {
            log("lane " + std::to_string(lane) + " " + counter.name + " " + std::to_string(value));
          }
        });
      }
    }
    for (int lane = 0; lane < kLanes; lane++) {
      uint32_t base = kRegLaneCountersB + 0x80 * lane;
      struct Counter {
        uint32_t offset;
        std::string name;
        uint64_t expected;
      };
      std::vector<Counter> counters = {{0x60, "RPF checked", model_->rpf_checked(lane)},
                                       {0x68, "RPF failed", model_->rpf_failed(lane)}};
      if (cpu_counters_) {
        const char* names[] = {"CPU receive", "CPU ACL", "CPU both down", "CPU default",
                               "CPU other"};
        for (int i = 0; i < 5; i++) {
          counters.push_back({static_cast<uint32_t>(8 * i), names[i], model_->cpu_results(lane, i)});
        }
      }
      for (const auto& counter : counters) {
        auto low = std::make_shared<uint32_t>(0);
        axi_read(base + counter.offset, [low](uint32_t value) { *low = value; });
        axi_read(base + counter.offset + 4, [this, low, counter, lane](uint32_t high) {
          uint64_t value = (static_cast<uint64_t>(high & 0xFFFF) << 32) | *low;
          if (value != counter.expected) {
            fail("lane " + std::to_string(lane) + " counter " + counter.name + ": expected " +
                 std::to_string(counter.expected) + ", seen " + std::to_string(value));
          } else {
            log("lane " + std::to_string(lane) + " " + counter.name + " " + std::to_string(value));
          }
        });
      }
    }
    axi_read(kRegUpdErrCount, [this](uint32_t value) {
      if (value != malformed_total_) {
        fail("UPD_ERR_COUNT: expected " + std::to_string(malformed_total_) + ", seen " +
             std::to_string(value));
      }
    });
  });
  then([this]() { return axi_idle(); });
}

// Control plane

void Bench::queue_beats(const std::vector<Beat>& beats) {
  stream_.insert(stream_.end(), beats.begin(), beats.end());
  for (const auto& beat : beats) store_->feed(beat);
}

void Bench::mark_last(int mark) {
  if (stream_.empty()) throw std::runtime_error("harness: mark with no beat queued");
  stream_.back().mark = mark;
}

void Bench::mark_beat(size_t index, int mark) {
  if (index >= stream_.size()) throw std::runtime_error("harness: mark on a beat not queued");
  stream_[index].mark = mark;
}

void Bench::route_add(int vrf, bool v6, u128 addr, int len, uint32_t result) {
  builder_->add_route(vrf, v6, addr, len, result);
  model_->add_route(open_epoch(), vrf, v6, addr, len, result);
  if (rpf_mirror_) rpf_route_add(vrf, v6, addr, len, result);
}

void Bench::route_delete(int vrf, bool v6, u128 addr, int len) {
  builder_->delete_route(vrf, v6, addr, len);
  model_->delete_route(open_epoch(), vrf, v6, addr, len);
  if (rpf_mirror_ && builder_->has_route(vrf, v6, addr, len, true)) {
    rpf_route_delete(vrf, v6, addr, len);
  }
}

void Bench::rpf_route_add(int vrf, bool v6, u128 addr, int len, uint32_t result) {
  builder_->add_route(vrf, v6, addr, len, result, true);
  model_->rpf_add_route(open_epoch(), vrf, v6, addr, len, result);
}

void Bench::rpf_route_delete(int vrf, bool v6, u128 addr, int len) {
  builder_->delete_route(vrf, v6, addr, len, true);
  model_->rpf_delete_route(open_epoch(), vrf, v6, addr, len);
}

void Bench::word(int table, int addr, const Word& value, bool in_place, int beats) {
  if (beats == 0) {
    int full = (geometry_.bits(table) + 63) / 64;
    int used = std::min(value.used_beats(), full);
    beats = used + static_cast<int>(random(full - used + 1));
  }
  model_->set_word(open_epoch(), table, addr, value);
  WordWrite write{table, addr, value, beats};
  if (in_place) {
    batch_in_place_.push_back(write);
  } else {
    std::vector<Beat> message;
    msg_write(message, write);
    queue_beats(message);
  }
}

void Bench::rewrite(int table, int addr, const Word& value, bool in_place, int beats) {
  WordWrite write{table, addr, value, beats};
  if (in_place) {
    batch_in_place_.push_back(write);
  } else {
    std::vector<Beat> message;
    msg_write(message, write);
    queue_beats(message);
  }
}

void Bench::burst(int table, int addr, const std::vector<Word>& words) {
  for (size_t i = 0; i < words.size(); i++) {
    model_->set_word(open_epoch(), table, addr + static_cast<int>(i), words[i]);
  }
  std::vector<Beat> message;
  msg_burst(message, table, addr, words, (geometry_.bits(table) + 63) / 64);
  queue_beats(message);
}

void Bench::inject(const std::vector<Beat>& beats, int error_code, uint64_t header) {
  queue_beats(beats);
  batch_malformed_++;
  malformed_total_++;
  last_error_code_ = error_code;
  last_error_header_ = header;
}

void Bench::unsupported(const std::vector<Beat>& beats) {
  queue_beats(beats);
  batch_unsupported_++;
}

void Bench::commit(const CommitOptions& options) {
  uint64_t epoch = open_epoch();
  if (options.error_code) {
    batch_malformed_++;
    malformed_total_++;
    last_error_code_ = options.error_code;
    last_error_header_ = options.replace.front().data;
  }
  bool aborted = batch_malformed_ > 0;

  std::vector<Beat> shadow;
  std::vector<WordWrite> writes;
  builder_->build(epoch, aborted, shadow, writes);
  queue_beats(shadow);
  writes.insert(writes.end(), batch_in_place_.begin(), batch_in_place_.end());
  if (options.shadow_all) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (keys_enabled_ || offers_[lane].valid || !lanes_[lane].empty()) {
        throw std::runtime_error("harness: shadow-only commit with keys in flight");
      }
    }
    std::vector<Beat> direct;
    for (const auto& write : writes) msg_write(direct, write);
    queue_beats(direct);
    writes.clear();
  }
  if (static_cast<int>(writes.size()) > kMaxInPlace && options.replace.empty()) {
    throw std::runtime_error("harness: commit with " + std::to_string(writes.size()) +
                             " in-place writes");
  }

  std::vector<Beat> beats;
  if (options.replace.empty()) {
    msg_commit(beats, writes, epoch, options.announced);
  } else {
    beats = options.replace;
    beats.back().ends_commit = epoch;
  }

  ExpectedRecord record;
  record.epoch = epoch;
  record.malformed = std::min(batch_malformed_, 15);
  record.status = aborted ? 1 : 0;
  record.applied = aborted ? 0 : static_cast<int>(writes.size());
  record.unsupported = std::min(batch_unsupported_, 255);
  record.exact = std::move(batch_exact_);
  batch_exact_ = nullptr;
  records_.push_back(record);

  queue_beats(beats);
  model_->seal(epoch, !aborted);
  commits_queued_++;
  batch_in_place_.clear();
  batch_malformed_ = 0;
  batch_unsupported_ = 0;
}

// Per-cycle processing

uint64_t Bench::lane_floor(int lane) const {
  uint64_t floor = lanes_[lane].empty() ? completed_floor_ : lanes_[lane].front().floor;
  return std::max(floor, last_epoch_[lane]);
}

void Bench::clear_for_reset() {
  for (int lane = 0; lane < kLanes; lane++) {
    lanes_[lane].clear();
    taken_once_[lane] = false;
    last_epoch_[lane] = 0;
    accepted_[lane] = 0;
    taken_[lane] = 0;
  }
  stream_.clear();
  beat_offered_ = false;
  beat_ = Beat();
  batch_in_place_.clear();
  batch_malformed_ = 0;
  batch_unsupported_ = 0;
  batch_exact_ = nullptr;
  malformed_total_ = 0;
  records_.clear();
  commits_queued_ = 0;
  commits_accepted_ = 0;
  completed_floor_ = 0;
  axi_ops_.clear();
  axi_busy_ = false;
  polling_ = false;
  failovers_.fill(0);
  model_->reset();
  builder_->reset();
  store_->reset();
  init_done_ = false;
  status_zero_seen_ = false;
  status_zero_ar_ = 0;
  beat_since_init_ = false;
  for (auto& hook : reset_hooks_) hook();
}

void Bench::check_result(int lane, Pending& pending, const ResultSample& sample) {
  const Key& key = pending.key;
  uint64_t low = pending.floor;
  uint64_t epoch = low + ((static_cast<uint64_t>(sample.epoch) - low) & 0xFFFF);
  char prefix[200];
  snprintf(prefix, sizeof prefix, "lane %d tag %d vrf %d port %d profile %d hdr %s", lane, key.tag,
           key.vrf, key.port, key.profile, header_text(key).c_str());

  if (sample.tag != key.tag) {
    fail(std::string(prefix) + ": result tag " + std::to_string(sample.tag) +
         " out of order (lost, duplicated or reordered)");
    return;
  }
  if (epoch > commits_accepted_) {
    fail(std::string(prefix) + ": epoch " + std::to_string(sample.epoch) + " outside " +
         std::to_string(low) + ".." + std::to_string(commits_accepted_));
    return;
  }
  if (epoch < last_epoch_[lane]) {
    fail(std::string(prefix) + ": epoch " + std::to_string(epoch) + " after epoch " +
         std::to_string(last_epoch_[lane]));
    return;
  }
  last_epoch_[lane] = epoch;

  Answer expected = model_->lookup(lane, key, epoch, pending.accepted, sample.answer);
  if (!(expected == sample.answer)) {
    std::string others = model_->alternatives() > 1
                             ? " (or " + std::to_string(model_->alternatives() - 1) +
                                   " other answers inside the liveness window)"
                             : "";
    fail(std::string(prefix) + " epoch " + std::to_string(epoch) + " accepted " +
         std::to_string(pending.accepted) + ": expected " + expected.text() + others +
         model_->alternative() + ", seen " + sample.answer.text() + ", candidate links" +
         model_->live_detail());
  }
  results_checked_++;
  verdicts_[expected.rpf_verdict & 3]++;
  if (model_->failover()) failovers_[lane]++;
  for (auto& hook : result_hooks_) hook(lane, key, pending.accepted, sample.answer);

  uint64_t floor = lane_floor(0);
  for (int other = 1; other < kLanes; other++) floor = std::min(floor, lane_floor(other));
  model_->release_below(floor);
  builder_->release_images(floor);

  // Keys still to be checked were accepted at the oldest head or later
  uint64_t oldest = cycle_;
  for (int other = 0; other < kLanes; other++) {
    for (const auto& waiting : lanes_[other]) {
      if (&waiting != &pending) {
        oldest = std::min(oldest, waiting.accepted);
        break;
      }
    }
  }
  model_->live_release_before(oldest);
}

// Column words of the LPM walk, up to the first node in a carved bank, which
// reads as an empty node and ends the walk with a miss
std::vector<NodeRead> Bench::lpm_nodes(int vrf, const Reads& reads, const TableState& state,
                                       uint64_t epoch, bool& carved) const {
  carved = false;
  std::vector<NodeRead> nodes;
  if (!reads.lpm) return nodes;
  nodes = builder_->walk(vrf, reads.v6, reads.addr, epoch);
  for (size_t i = 0; i < nodes.size(); i++) {
    int bank = nodes[i].addr >> geometry_.column_row_bits(nodes[i].column);
    if (carve_owner(state.carve[nodes[i].column - 1], bank) != kOwnerLpm) {
      carved = true;
      nodes.resize(i);
      break;
    }
  }
  return nodes;
}

// The same for the RPF walk, with the leaf's result when the walk reaches one
std::vector<NodeRead> Bench::rpf_nodes(int vrf, const Reads& reads, const TableState& state,
                                       uint64_t epoch, bool& carved, uint32_t& result) const {
  carved = false;
  result = 0;
  std::vector<NodeRead> nodes;
  if (!reads.rpf) return nodes;
  nodes = builder_->walk(vrf, reads.rpf_v6, reads.rpf_addr, epoch, true, &result);
  for (size_t i = 0; i < nodes.size(); i++) {
    int bank = nodes[i].addr >> geometry_.column_row_bits(nodes[i].column);
    if (carve_owner(state.carve[nodes[i].column - 1], bank) != kOwnerRpf) {
      carved = true;
      result = 0;
      nodes.resize(i);
      break;
    }
  }
  return nodes;
}

// Also counts the error reports the key's reads should make in its lane
int Bench::uncorrectable_read(int lane, const Key& key, const Reads& reads,
                                    const TableState& state, uint64_t epoch) {
  if (!store_->damaged()) return kNoPunt;
  Severity worst = kClean;
  auto read = [&](int table, int addr) {
    Severity found = store_->read({lane, table, addr, 0}, epoch);
    store_->count(lane, found);
    worst = std::max(worst, found);
  };

  read(kTabVrfBind, key.vrf);
  bool binding_lost = worst == kUncorrectable;
  read(kTabRoot4, key.vrf);
  read(kTabRoot6, key.vrf);

  // RPF roots are read for every key, the rest only with the check on. The
  // map and set entries are those the tree's leaf leads to. An unreadable
  // binding turns the check off.
  bool rpf_on = reads.rpf && !binding_lost;
  Severity rpf_worst = kClean;
  auto rpf_read = [&](int table, int addr) {
    Severity found = store_->read({lane, table, addr, 0}, epoch);
    store_->count(lane, found);
    rpf_worst = std::max(rpf_worst, found);
  };
  rpf_read(kTabRpfRoot4, key.vrf);
  rpf_read(kTabRpfRoot6, key.vrf);
  if (!rpf_on) rpf_worst = kClean;
  if (rpf_on) {
    bool rpf_carved = false;
    uint32_t leaf = 0;
    for (const auto& node : rpf_nodes(key.vrf, reads, state, epoch, rpf_carved, leaf)) {
      rpf_read(kTabColumn1 + node.column - 1, node.addr);
    }
    if (result_kind(leaf) == kKindPath) {
      int entry = static_cast<int>(result_value(leaf) & (state.rpf_map.size() - 1));
      Severity map = store_->read({lane, kTabRpfMap, entry, 0}, epoch);
      store_->count(lane, map);
      rpf_worst = std::max(rpf_worst, map);
      uint32_t word = state.rpf_map[entry];
      if (map != kUncorrectable && reads.rpf_strict && rpf_map_valid(word) &&
          (!rpf_map_default(word) || reads.rpf_allow_default)) {
        rpf_read(kTabRpfSet, static_cast<int>(rpf_map_set(word) & (state.rpf_set.size() - 1)));
      }
    }
  }
  for (int slot : reads.exact) read(kTabExact, slot);
  bool carved = false;
  for (const auto& node : lpm_nodes(key.vrf, reads, state, epoch, carved)) {
    read(kTabColumn1 + node.column - 1, node.addr);
  }

  // The hashed row comes from member copy 0 and the partner row from copy 1
  for (const auto& [table, addr] : reads.fib) {
    if (table != kTabMember) {
      read(table, addr);
      continue;
    }
    Severity hashed = store_->read({lane, kTabMember, addr, 0}, epoch);
    store_->count(lane, hashed);
    worst = std::max(worst, hashed);
    if (reads.partner_row >= 0) {
      Severity partner = store_->read({lane, kTabMember, reads.partner_row, 1}, epoch);
      store_->count(lane, partner);
      worst = std::max(worst, partner);
    }
  }

  // Rule words of the leaf's valid candidates
  Severity acl_worst = kClean;
  if (reads.acl_set >= 0 && acl_leaf_) {
    for (int rule : acl_leaf_(reads.acl_set, epoch)) {
      Severity found = store_->read_any_copy(lane, kTabAclRule, rule, epoch);
      store_->count(lane, found);
      acl_worst = std::max(acl_worst, found);
    }
  }
  int cause = rpf_worst == kUncorrectable ? kPuntRpf : kNoPunt;
  if (binding_lost) cause |= kPuntBinding;
  if (acl_worst == kUncorrectable) return cause | kPuntAcl;
  return cause | (worst == kUncorrectable ? kPuntOther : kNoPunt);
}

void Bench::sample_result(int lane, const ResultSample& sample) {
  result_samples_[lane] = sample;
}

void Bench::port_cycle(const CycleSample& sample, bool scripted) {
  // Initialisation ends with the first ready
  bool any_ready = sample.key_ready[0] || sample.key_ready[1] || sample.live_ready;
  if (!init_done_) {
    for (int lane = 0; lane < kLanes; lane++) {
      if (result_samples_[lane].valid) fail("res_valid high before init done");
    }
    if (any_ready) {
      init_done_ = true;
      init_cycle_ = cycle_;
      last_progress_ = cycle_;
      log("init done after " + std::to_string(cycle_ - reset_release_) + " cycles");
      if (!sample.key_ready[0] || !sample.key_ready[1] || !sample.live_ready) {
        fail("first ready cycle shows key_ready " + std::to_string(sample.key_ready[0]) +
             std::to_string(sample.key_ready[1]) + " live_ready " +
             std::to_string(sample.live_ready) + ", all three must rise at init done");
      }
      if (status_zero_seen_ && status_zero_ar_ >= cycle_) {
        fail("STATUS showed init not done after the ports became ready");
      }
    } else if (sample.upd_tready) {
      fail("upd_tready high while key_ready and live_ready are still low");
    } else if (cycle_ - reset_release_ > (1ULL << geometry_.deepest_log2()) + 17) {
      fail("initialisation longer than 2^D + 17 cycles after rst_n rose");
      init_done_ = true;
    }
  } else {
    for (int lane = 0; lane < kLanes; lane++) {
      int expected = lanes_[lane].size() < kCredits ? 1 : 0;
      if (sample.key_ready[lane] != expected) {
        fail("lane " + std::to_string(lane) + " key_ready " +
             std::to_string(sample.key_ready[lane]) + " with " +
             std::to_string(lanes_[lane].size()) + " keys outstanding");
      }
    }
    if (!sample.live_ready) fail("live_ready low after init done");
  }

  // Results of this cycle
  for (int lane = 0; lane < kLanes; lane++) {
    auto& queue = lanes_[lane];
    const ResultSample& result = result_samples_[lane];
    uint64_t due = 0;
    if (!queue.empty()) {
      due = queue.front().accepted + kLatency;
      if (taken_once_[lane]) due = std::max(due, last_take_[lane] + 1);
    }
    if (result.valid) {
      if (queue.empty()) {
        fail("lane " + std::to_string(lane) + " result tag " + std::to_string(result.tag) +
             " with no key outstanding");
        continue;
      }
      Pending& head = queue.front();
      if (!head.presented) {
        if (cycle_ != due) {
          fail("lane " + std::to_string(lane) + " tag " + std::to_string(head.key.tag) +
               " presented in cycle " + std::to_string(cycle_) + ", due in cycle " +
               std::to_string(due) + " (accepted " + std::to_string(head.accepted) + ")");
        }
        head.presented = true;
        head.presented_at = cycle_;
        head.seen = result;
      } else if (head.seen.tag != result.tag || head.seen.epoch != result.epoch ||
                 !(head.seen.answer == result.answer)) {
        fail("lane " + std::to_string(lane) + " result changed while res_ready was low");
      }
      if (result.ready) {
        check_result(lane, head, result);
        last_take_[lane] = cycle_;
        taken_once_[lane] = true;
        taken_[lane]++;
        queue.pop_front();
        last_progress_ = cycle_;
      }
    } else if (!queue.empty()) {
      Pending& head = queue.front();
      if (head.presented) {
        fail("lane " + std::to_string(lane) + " res_valid dropped before the transfer");
        head.presented = false;
      } else if (cycle_ == due) {
        fail("lane " + std::to_string(lane) + " tag " + std::to_string(head.key.tag) +
             " not presented in its due cycle " + std::to_string(due));
      }
    }
  }

  // Transfers of this cycle
  for (int lane = 0; lane < kLanes; lane++) {
    if (sample.key_valid[lane] && sample.key_ready[lane]) {
      Pending pending;
      pending.key = offers_[lane].key;
      pending.accepted = cycle_;
      pending.floor = completed_floor_;
      lanes_[lane].push_back(pending);
      offers_[lane].valid = false;
      accepted_[lane]++;
    }
  }
  if (sample.upd_tvalid && sample.upd_tready) {
    if (!init_done_) fail("update beat accepted before init done");
    if (!beat_since_init_) {
      beat_since_init_ = true;
      log("first update beat taken " + std::to_string(cycle_ - init_cycle_) +
          " cycles after init done");
    }
    if (beat_.ends_commit) commits_accepted_ = std::max(commits_accepted_, beat_.ends_commit);
    if (beat_.mark && !marks_.count(beat_.mark)) marks_[beat_.mark] = cycle_;
    beat_offered_ = false;
    last_progress_ = cycle_;
  }
  if (sample.live_valid && sample.live_ready) {
    live_offered_ = false;
    live_accepted_++;
    model_->live_event(cycle_, live_index_, live_state_);
    for (auto& hook : live_hooks_) hook(cycle_, live_index_, live_state_);
  }

  if (!scripted) return;
  for (auto& hook : cycle_hooks_) hook();

  // Script and register polling
  poll_completions();
  while (!steps_.empty() && failures_ == 0) {
    if (!steps_.front()()) break;
    steps_.pop_front();
  }
  poll_completions();
}

void Bench::count_first_low(const CycleSample& sample) {
  first_low_.resets++;
  for (int lane = 0; lane < kLanes; lane++) {
    if (sample.key_valid[lane]) first_low_.keys_offered++;
    if (sample.key_valid[lane] && sample.key_ready[lane]) first_low_.keys_taken++;
  }
  if (sample.upd_tvalid) first_low_.beats_offered++;
  if (sample.upd_tvalid && sample.upd_tready) first_low_.beats_taken++;
  const AxiSample& axi = axi_port_;
  if (axi.arvalid || axi.awvalid || axi.wvalid) first_low_.axi_offered++;
  if ((axi.arvalid && axi.arready) || (axi.awvalid && axi.awready) || (axi.wvalid && axi.wready))
    first_low_.axi_taken++;
}

// Handshake outputs and irq low while the units are in reset, from the
// first edge that samples rst_n low to the first cycle with rst_n high
void Bench::check_reset_low(const CycleSample& sample) {
  std::vector<std::pair<std::string, int>> outputs;
  for (int lane = 0; lane < kLanes; lane++) {
    outputs.push_back({"key_ready[" + std::to_string(lane) + "]", sample.key_ready[lane]});
    outputs.push_back({"res_valid[" + std::to_string(lane) + "]", result_samples_[lane].valid});
  }
  outputs.push_back({"upd_tready", sample.upd_tready});
  outputs.push_back({"live_ready", sample.live_ready});
  outputs.push_back({"irq", irq_});

  for (const auto& [name, level] : outputs) {
    if (!level) continue;
    fail(name + " high in cycle " + std::to_string(cycle_) + ", " +
         std::to_string(cycle_ - reset_edge_) + " after the edge that first sampled rst_n low" +
         (sample.rst_n ? " and the first with rst_n high" : "") + ", expected low");
  }
}

// Readies and responses low through reset and the first two cycles after
// it, and a request waiting in the third cycle taken there
void Bench::axi_port_cycle(bool defined, bool low) {
  const AxiSample& axi = axi_port_;
  if (axi.arvalid && axi.arready) {
    axi_address_taken_ = true;
    axi_data_taken_ = true;
    axi_taken_ = cycle_;
  }
  if (axi.awvalid && axi.awready) axi_address_taken_ = true;
  if (axi.wvalid && axi.wready) axi_data_taken_ = true;
  if (axi.awvalid || axi.wvalid) {
    if (axi_address_taken_ && axi_data_taken_) axi_taken_ = cycle_;
  }

  bool closed = in_reset_ || cycle_ < reset_release_ + 2;
  if (!closed && cycle_ != reset_release_ + 2) return;
  std::string when = low ? "in reset"
                         : "in cycle " + std::to_string(cycle_ - reset_release_ + 1) +
                               " after reset";
  if (closed) {
    bool taken = (axi.arvalid && axi.arready) || (axi.awvalid && axi.awready) ||
                 (axi.wvalid && axi.wready);
    if (taken) {
      fail("register request offered in cycle " + std::to_string(axi_offered_) + " taken " + when +
           " (cycle " + std::to_string(cycle_) + "), expected in cycle " +
           std::to_string(reset_release_ + 2));
    }
    if (!defined) return;
    const std::pair<const char*, int> outputs[] = {
        {"s_axil_awready", axi.awready}, {"s_axil_wready", axi.wready},
        {"s_axil_bvalid", axi.bvalid},   {"s_axil_arready", axi.arready},
        {"s_axil_rvalid", axi.rvalid}};
    for (const auto& [name, level] : outputs) {
      if (level) {
        fail(std::string(name) + " high " + when + " (cycle " + std::to_string(cycle_) +
             "), expected low until the third cycle after reset");
      }
    }
    return;
  }
  if ((axi.arvalid && !axi.arready) || (axi.awvalid && !axi.awready) ||
      (axi.wvalid && !axi.wready)) {
    fail("register request offered in cycle " + std::to_string(axi_offered_) +
         " not taken in the third cycle after reset (cycle " + std::to_string(cycle_) + ")");
  }
}

int Bench::cycle(const CycleSample& sample) {
  int code = 0;
  try {
    port_sample_ = sample;
    if (sample.unknown) fail("unknown value on a control output or a presented result");
    if (sample.rst_n && !last_rst_n_) reset_release_ = cycle_;

    // Reset. The first cycle with rst_n low is a normal one whose transfers
    // the reset then drops. Every later cycle up to and including the first
    // with rst_n high must show the outputs low. Only the very first cycle of
    // the run, before any edge, is undefined.
    bool first_low = !in_reset_ && !sample.rst_n;
    bool defined = true;
    bool open = true;
    if (in_reset_) {
      open = false;
      if (undefined_edges_ > 0) {
        undefined_edges_--;
        defined = false;
      } else {
        check_reset_low(sample);
        if (sample.rst_n) {
          in_reset_ = false;
          init_done_ = false;
          open = true;
        }
      }
    }
    axi_port_cycle(defined, !sample.rst_n);
    if (open) port_cycle(sample, !first_low);
    if (first_low) {
      count_first_low(sample);
      log("reset asserted");
      clear_for_reset();
      in_reset_ = true;
      reset_edge_ = cycle_;
    }
    last_rst_n_ = sample.rst_n;

    // Watchdogs
    bool busy = !steps_.empty();
    if (init_done_ && busy && cycle_ - last_progress_ > kStallCycles) {
      fail("watchdog: no result, update beat or register answer for " +
           std::to_string(kStallCycles) + " cycles");
    }
    if (cycle_ > max_cycles_)
      fail("watchdog: test ran past " + std::to_string(max_cycles_) + " cycles");
    if (steps_.empty() && !finished_ && !in_reset_) {
      finish_checks();
      finished_ = true;
    }
  } catch (const std::exception& error) {
    fail(error.what());
  }

  if (failures_ > 0 && !finished_) {
    finished_ = true;
    log("stopping at the first failure");
  }

  // Reset requests
  if (reset_request_ > 0) {
    reset_left_ = reset_request_;
    reset_request_ = 0;
  }
  next_rst_n_ = 1;
  if (reset_left_ > 0) {
    reset_left_--;
    next_rst_n_ = 0;
  }

  cycle_++;
  code = next_rst_n_;
  if (finished_) code |= 2;
  if (failures_ > 0) code |= 4;
  return code;
}

void Bench::finish_checks() {
  for (int lane = 0; lane < kLanes; lane++) {
    if (!lanes_[lane].empty()) fail("lane " + std::to_string(lane) + " results missing at end");
  }
  if (!records_.empty()) fail(std::to_string(records_.size()) + " completion records missing");
  if (results_checked_ < min_results_) {
    fail("only " + std::to_string(results_checked_) + " results checked, at least " +
         std::to_string(min_results_) + " needed");
  }
  log("results checked " + std::to_string(results_checked_) + " (at least " +
      std::to_string(min_results_) + "), commits " + std::to_string(commits_queued_) + ", cycles " +
      std::to_string(cycle_));
}

}  // namespace ar
