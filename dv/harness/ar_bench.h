// Top-level testbench harness: stimulus, control plane and scoreboard
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "ar_builder.h"
#include "ar_model.h"
#include "ar_msg.h"
#include "ar_spec.h"
#include "ar_store.h"

namespace ar {

struct ResultSample {
  int valid = 0;
  int ready = 0;
  int tag = 0;
  int epoch = 0;
  Answer answer;
};

struct CycleSample {
  int rst_n = 0;
  std::array<int, kLanes> key_valid{};
  std::array<int, kLanes> key_ready{};
  int upd_tvalid = 0;
  int upd_tready = 0;
  int live_valid = 0;
  int live_ready = 0;
  int unknown = 0;  // a control output or a presented result is X
};

struct AxiSample {
  int awvalid = 0;
  int awready = 0;
  int wvalid = 0;
  int wready = 0;
  int arvalid = 0;
  int arready = 0;
  int bvalid = 0;
  int rvalid = 0;
};

// Offers and transfers of the first cycle with rst_n low, over every reset
struct FirstLowCounts {
  int resets = 0;
  int keys_offered = 0;
  int keys_taken = 0;
  int beats_offered = 0;
  int beats_taken = 0;
  int axi_offered = 0;
  int axi_taken = 0;
};

// Register port levels that a test drives itself, cycle by cycle
struct AxiLevels {
  int awvalid = 0;
  uint32_t awaddr = 0;
  int wvalid = 0;
  uint32_t wdata = 0;
  int bready = 0;
  int arvalid = 0;
  uint32_t araddr = 0;
  int rready = 0;
};

struct AxiOp {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  std::function<void(uint32_t)> done;
};

// Exact-match fields of a completion record, and the in-place writes beyond
// the commit's own
struct ExactCounts {
  int inserted = 0;
  int failed = 0;
  int deleted = 0;
  int writes = 0;
  bool damaged = false;  // bit 29, a slot with an uncorrectable error was met
  bool alone = false;    // bit 30, a repair cleared a damaged slot or a half alone
  bool aborted = false;
};

// Returns a complaint about the counts, or an empty string
using ExactCheck = std::function<std::string(const ExactCounts&)>;

struct ExpectedRecord {
  uint64_t epoch = 0;
  int malformed = 0;
  int status = 0;
  int applied = 0;
  int unsupported = 0;
  ExactCheck exact;  // when not set, the exact-match counts must be zero
};

struct CommitOptions {
  int announced = -1;         // count field, when it must differ from the writes
  std::vector<Beat> replace;  // whole commit message, for malformed commits
  int error_code = 0;         // error code the replacement provokes
  bool shadow_all = false;    // every write in shadow, only with no key in flight
};

class Bench {
 public:
  using Step = std::function<bool()>;
  using KeySource = std::function<bool(int lane, Key& key)>;

  static Bench& get();

  // Simulator side
  void start(const std::string& test, uint32_t seed, int shift);
  void sample_result(int lane, const ResultSample& sample);
  void sample_axi(bool write, uint32_t addr, uint32_t data, int resp);
  int cycle(const CycleSample& sample);  // bit 0 next rst_n, bit 1 finish, bit 2 failed
  bool drive_key(int lane, Key& key);
  int drive_res_ready(int lane);
  bool drive_update(uint64_t& data, bool& last);
  bool drive_live(int& index, int& state);
  bool drive_axi(AxiOp& op);
  bool drive_axi_levels(AxiLevels& levels);
  bool drive_flip(FlipRequest& request) { return store_->next_flip(request); }
  void sample_irq(int level) { irq_ = level; }

  // Checks
  void fail(const std::string& what);
  bool failed() const { return failures_ > 0; }
  std::mt19937_64& rng() { return rng_; }
  uint64_t next() { return rng_(); }
  uint64_t random(uint64_t below) { return below ? rng_() % below : 0; }
  bool chance(double probability);
  uint64_t now() const { return cycle_; }

  // Test script
  void then(Step step) { steps_.push_back(std::move(step)); }
  void then_do(std::function<void()> action);
  void wait_cycles(int cycles);
  void wait_idle_stream();
  void wait_completions();
  void wait_drained();
  void set_min_results(uint64_t count) { min_results_ = count; }
  void set_max_cycles(uint64_t count) { max_cycles_ = count; }

  // Traffic
  void set_keys(bool enabled) { keys_enabled_ = enabled; }
  // The lane offers a key in the next cycle, because it is not in a gap
  bool key_due(int lane) const { return keys_enabled_ && gap_left_[lane] == 0; }
  // Bursts of 1 to burst_max keys, or of exactly burst_max with `fixed`,
  // with gaps that keep the mean rate
  void set_rate(double rate, int burst_max, bool fixed = false);
  void set_backpressure(double ready, int run_max);
  void set_key_source(KeySource source) { key_source_ = std::move(source); }
  void set_update_gaps(double gap) { update_gap_ = gap; }
  void set_live_rate(double rate) { live_rate_ = rate; }
  void set_live_targets(std::vector<int> bits) { live_targets_ = std::move(bits); }
  uint64_t live_accepted() const { return live_accepted_; }
  // Events offered in order ahead of the random ones, one per cycle at most
  void live_script(int index, int state) { live_script_.push_back({index, state}); }
  size_t live_script_left() const { return live_script_.size() + (live_offered_ ? 1 : 0); }
  void on_live(std::function<void(uint64_t, int, int)> hook) { live_hooks_.push_back(std::move(hook)); }
  void on_result(std::function<void(int, const Key&, uint64_t, const Answer&)> hook) {
    result_hooks_.push_back(std::move(hook));
  }
  // Called once a cycle after reset, ahead of the script step
  void on_cycle(std::function<void()> hook) { cycle_hooks_.push_back(std::move(hook)); }
  int irq() const { return irq_; }
  // Valid candidate rules of the leaf that a rule set's walk reaches, for
  // tests that damage rule words. Every copy of a rule is damaged alike,
  // because which copy serves which candidate is not specified.
  void set_acl_leaf(std::function<std::vector<int>(int set, uint64_t epoch)> leaf) {
    acl_leaf_ = std::move(leaf);
  }
  uint64_t failovers(int lane) const { return failovers_[lane]; }
  // Epoch of the result being checked, for result hooks
  uint64_t result_epoch(int lane) const { return last_epoch_[lane]; }
  void set_active_vrfs(std::vector<int> vrfs) { active_vrfs_ = std::move(vrfs); }
  bool random_key(int lane, Key& key);
  void aim(Key& key);  // LPM address inside one of the VRF's prefixes, most of the time
  void aim_source(Key& key);  // the same for the RPF address of a profile with the check on
  void place_address(Key& key, int offset, bool v6, u128 addr) const;
  int effective_profile(const Key& key) const;
  const TableState& newest() const;

  // Control plane
  uint64_t open_epoch() const { return commits_queued_ + 1; }
  void route_add(int vrf, bool v6, u128 addr, int len, uint32_t result);
  void route_delete(int vrf, bool v6, u128 addr, int len);
  // Source routes of the reverse-path check. With the mirror on, every
  // destination route change goes to the RPF view as well.
  void rpf_route_add(int vrf, bool v6, u128 addr, int len, uint32_t result);
  void rpf_route_delete(int vrf, bool v6, u128 addr, int len);
  void set_rpf_mirror(bool mirror) { rpf_mirror_ = mirror; }
  bool rpf_mirror() const { return rpf_mirror_; }
  void word(int table, int addr, const Word& word, bool in_place, int beats = 0);
  // A node or root word the builder owns, written again as it is
  void rewrite(int table, int addr, const Word& word, bool in_place, int beats);
  void burst(int table, int addr, const std::vector<Word>& words);
  void inject(const std::vector<Beat>& beats, int error_code, uint64_t header);
  void unsupported(const std::vector<Beat>& beats);
  void commit(const CommitOptions& options = CommitOptions());
  void expect_exact(ExactCheck check) { batch_exact_ = std::move(check); }
  void set_exact_engine(bool built) { exact_engine_ = built; }
  bool exact_engine() const { return exact_engine_; }
  void set_exact_counters(bool built) { exact_counters_ = built; }
  bool exact_counters() const { return exact_counters_; }
  void set_error_counts(bool built) { error_counts_ = built; }
  bool error_counts() const { return error_counts_; }
  void queue_beats(const std::vector<Beat>& beats);
  void mark_last(int mark);  // on the last beat queued so far
  void mark_beat(size_t index, int mark);  // on a beat still queued, counted from the front
  size_t stream_backlog() const { return stream_.size(); }
  bool beat_offered() const { return beat_offered_; }
  int in_place_open() const { return static_cast<int>(batch_in_place_.size()); }
  Builder& builder() { return *builder_; }
  Model& model() { return *model_; }
  Store& store() { return *store_; }
  uint64_t current_epoch() const { return commits_queued_; }
  uint64_t carved_walks() const { return carved_walks_; }
  uint64_t bank_visits(int column, int bank) const { return bank_visits_[column - 1][bank]; }
  // RPF walks that ended in a bank of another owner, and RPF node reads per bank
  uint64_t rpf_carved_walks() const { return rpf_carved_walks_; }
  uint64_t rpf_bank_visits(int column, int bank) const { return rpf_bank_visits_[column - 1][bank]; }
  // Keys by the verdict the model gave them, over both lanes
  uint64_t verdicts(int verdict) const { return verdicts_[verdict & 3]; }
  const Geometry& geometry() const { return geometry_; }

  // Registers
  void axi_read(uint32_t addr, std::function<void(uint32_t)> done);
  void axi_write(uint32_t addr, uint32_t data, std::function<void(uint32_t)> done = nullptr);
  void expect_register(uint32_t addr, uint32_t value, const std::string& name);
  void sample_axi_port(const AxiSample& sample) { axi_port_ = sample; }
  const AxiSample& axi_port() const { return axi_port_; }
  // The test drives the register port until released, and queued accesses
  // wait. Release only with every level low, as the port keeps its last levels.
  void set_axi_levels(const AxiLevels& levels);
  void release_axi_levels() { axi_manual_ = false; }
  // First cycle of the current request's valid, and cycle of its address (and
  // data) handshake
  uint64_t axi_offered() const { return axi_offered_; }
  uint64_t axi_taken() const { return axi_taken_; }
  bool axi_idle() const { return axi_ops_.empty() && !axi_busy_; }
  bool axi_in_flight() const { return axi_busy_; }
  void check_counters();
  // Also checks the five CPU counters of lane counters B
  void set_cpu_counters(bool checked) { cpu_counters_ = checked; }
  uint64_t mark_cycle(int mark) const;
  uint64_t record_cycle(uint64_t epoch) const;

  // Reset
  void request_reset(int cycles) { reset_request_ = cycles; }
  void on_reset(std::function<void()> hook) { reset_hooks_.push_back(std::move(hook)); }
  // First cycle with rst_n high after the last reset
  uint64_t reset_release() const { return reset_release_; }
  const FirstLowCounts& first_low() const { return first_low_; }
  // Key, update and liveness valids go low with rst_n, in its first low cycle
  void set_reset_withdraw(bool withdraw) { reset_withdraw_ = withdraw; }
  // Port levels of the cycle just sampled
  const CycleSample& port_sample() const { return port_sample_; }
  uint64_t completed_epoch() const { return completed_floor_; }
  uint64_t commits_accepted() const { return commits_accepted_; }
  uint64_t results_checked() const { return results_checked_; }
  bool init_done() const { return init_done_; }
  uint64_t init_cycle() const { return init_cycle_; }
  uint64_t lane_results(int lane) const { return taken_[lane]; }
  uint64_t lane_accepted(int lane) const { return accepted_[lane]; }
  uint64_t outstanding(int lane) const { return lanes_[lane].size(); }
  bool keys_idle() const;

  std::string test() const { return test_; }
  uint32_t seed() const { return seed_; }
  // Case of a test run alone, 0 for every case
  void set_test_case(int test_case) { test_case_ = test_case; }
  int test_case() const { return test_case_; }
  void log(const std::string& text) const;

 private:
  struct Pending {
    Key key;
    uint64_t accepted = 0;
    uint64_t floor = 0;
    bool presented = false;
    uint64_t presented_at = 0;
    ResultSample seen;
  };

  struct Offer {
    bool valid = false;
    Key key;
  };

  void clear_for_reset();
  void port_cycle(const CycleSample& sample, bool scripted);
  void axi_port_cycle(bool defined, bool low);
  void count_first_low(const CycleSample& sample);
  void check_reset_low(const CycleSample& sample);
  void check_result(int lane, Pending& pending, const ResultSample& sample);
  void poll_completions();
  void read_record();
  void finish_checks();
  uint64_t lane_floor(int lane) const;
  std::vector<NodeRead> lpm_nodes(int vrf, const Reads& reads, const TableState& state,
                                  uint64_t epoch, bool& carved) const;
  std::vector<NodeRead> rpf_nodes(int vrf, const Reads& reads, const TableState& state,
                                  uint64_t epoch, bool& carved, uint32_t& result) const;
  int uncorrectable_read(int lane, const Key& key, const Reads& reads,
                               const TableState& state, uint64_t epoch);

  std::string test_;
  uint32_t seed_ = 0;
  int test_case_ = 0;
  Geometry geometry_;
  std::mt19937_64 rng_;
  std::unique_ptr<Model> model_;
  std::unique_ptr<Builder> builder_;
  std::unique_ptr<Store> store_;

  uint64_t cycle_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t max_cycles_ = 400000;
  uint64_t min_results_ = 100;
  int failures_ = 0;
  int mismatch_reports_ = 0;
  bool finished_ = false;
  std::deque<Step> steps_;

  // Reset and initialisation
  int reset_request_ = 0;
  int reset_left_ = 0;
  int next_rst_n_ = 0;
  std::vector<std::function<void()>> reset_hooks_;
  bool in_reset_ = true;
  int last_rst_n_ = 0;
  int undefined_edges_ = 1;
  uint64_t reset_edge_ = 0;
  uint64_t reset_release_ = 0;
  FirstLowCounts first_low_;
  bool reset_withdraw_ = false;
  CycleSample port_sample_;
  bool init_done_ = false;
  uint64_t init_cycle_ = 0;
  uint64_t status_zero_ar_ = 0;
  bool status_zero_seen_ = false;

  // Keys and results
  bool keys_enabled_ = false;
  double rate_ = 0.5;
  int burst_max_ = 8;
  bool burst_fixed_ = false;
  std::array<int, kLanes> burst_left_{};
  std::array<int, kLanes> gap_left_{};
  std::array<Offer, kLanes> offers_{};
  std::array<int, kLanes> next_tag_{};
  double ready_ = 1.0;
  int ready_run_max_ = 1;
  std::array<int, kLanes> ready_left_{};
  std::array<int, kLanes> ready_now_{};
  KeySource key_source_;
  std::vector<int> active_vrfs_;
  std::array<std::deque<Pending>, kLanes> lanes_;
  std::array<ResultSample, kLanes> result_samples_{};
  std::array<uint64_t, kLanes> last_take_{};
  std::array<bool, kLanes> taken_once_{};
  std::array<uint64_t, kLanes> last_epoch_{};
  std::array<uint64_t, kLanes> accepted_{};
  std::array<uint64_t, kLanes> taken_{};
  uint64_t results_checked_ = 0;
  uint64_t carved_walks_ = 0;
  std::array<std::array<uint64_t, kBanks>, kColumns> bank_visits_{};
  uint64_t rpf_carved_walks_ = 0;
  std::array<std::array<uint64_t, kBanks>, kColumns> rpf_bank_visits_{};
  std::array<uint64_t, 4> verdicts_{};
  bool rpf_mirror_ = false;
  bool cpu_counters_ = false;

  // Update stream and batches
  std::deque<Beat> stream_;
  bool beat_offered_ = false;
  bool beat_since_init_ = false;
  Beat beat_;
  double update_gap_ = 0.0;
  uint64_t commits_queued_ = 0;
  uint64_t commits_accepted_ = 0;
  std::vector<WordWrite> batch_in_place_;
  int batch_malformed_ = 0;
  int batch_unsupported_ = 0;
  ExactCheck batch_exact_;
  bool exact_engine_ = false;
  bool exact_counters_ = false;
  bool error_counts_ = false;
  int batch_error_code_ = 0;
  uint64_t batch_error_header_ = 0;
  uint64_t malformed_total_ = 0;
  int last_error_code_ = 0;
  uint64_t last_error_header_ = 0;
  std::deque<ExpectedRecord> records_;
  uint64_t completed_floor_ = 0;
  std::map<int, uint64_t> marks_;
  std::map<uint64_t, uint64_t> record_cycles_;

  // Liveness
  double live_rate_ = 0.05;
  bool live_offered_ = false;
  int live_index_ = 0;
  int live_state_ = 0;
  std::vector<int> live_targets_;
  uint64_t live_accepted_ = 0;
  std::deque<std::pair<int, int>> live_script_;
  std::vector<std::function<void(uint64_t, int, int)>> live_hooks_;
  std::vector<std::function<void(int, const Key&, uint64_t, const Answer&)>> result_hooks_;
  std::array<uint64_t, kLanes> failovers_{};
  std::vector<std::function<void()>> cycle_hooks_;
  std::function<std::vector<int>(int, uint64_t)> acl_leaf_;
  int irq_ = 0;

  // Registers
  std::deque<AxiOp> axi_ops_;
  bool axi_busy_ = false;
  AxiOp axi_current_;
  uint64_t axi_issued_ = 0;
  uint64_t axi_offered_ = 0;
  uint64_t axi_taken_ = 0;
  bool axi_address_taken_ = false;
  bool axi_data_taken_ = false;
  AxiSample axi_port_;
  bool axi_manual_ = false;
  AxiLevels axi_levels_;
  bool polling_ = false;
};

// Test scenarios
void run_test(Bench& bench, const std::string& name);
bool run_exact_test(Bench& bench, const std::string& name);
bool run_acl_test(Bench& bench, const std::string& name);
bool run_rpf_test(Bench& bench, const std::string& name);

}  // namespace ar
