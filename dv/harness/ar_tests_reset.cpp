// Resets that withdraw a valid still waiting for its ready

#include <memory>
#include <stdexcept>
#include <string>

#include "ar_em.h"
#include "ar_tests.h"
#include "ar_tests_em.h"

namespace ar {

namespace {

constexpr int kWaitInserts = 8;
constexpr int kHeldCycles = 5;
constexpr int kTakeCycles = 50;
constexpr uint32_t kScrubReset = 256;
constexpr uint32_t kKickReset = 10;

enum Channel { kReadAddress, kWriteAddress, kWriteData };

struct RegisterWait {
  std::string name;
  Channel channel = kReadAddress;
  AxiLevels first;   // request taken, whose response then waits
  AxiLevels second;  // offered behind it until the reset
};

struct ResetWait {
  FirstLowCounts before;
  uint64_t cycle = 0;  // last cycle before the reset
};

int reset_length(Bench& bench) {
  return 1 + static_cast<int>(bench.random(4));
}

// Nothing may be offered in the first cycle with rst_n low
void check_withdrawn(Bench& bench, std::shared_ptr<ResetWait> wait, const std::string& name) {
  bench.then_do([&bench, wait, name]() {
    const FirstLowCounts& now = bench.first_low();
    int keys = now.keys_offered - wait->before.keys_offered;
    int beats = now.beats_offered - wait->before.beats_offered;
    int requests = now.axi_offered - wait->before.axi_offered;
    if (now.resets != wait->before.resets + 1 || keys || beats || requests) {
      bench.fail(name + ": first cycle with rst_n low, after cycle " +
                 std::to_string(wait->cycle) + ", shows " + std::to_string(keys) + " keys, " +
                 std::to_string(beats) + " update beats and " + std::to_string(requests) +
                 " register requests offered over " +
                 std::to_string(now.resets - wait->before.resets) + " resets");
    }
  });
}

// A beat of an insert message held by upd_tready low while the engine works
// on the batch, then withdrawn with the reset
void update_wait(Bench& bench, std::shared_ptr<ExactPlane> plane,
                 std::shared_ptr<ExactSetup> setup, std::shared_ptr<ResetWait> wait) {
  auto insert_beats = std::make_shared<size_t>(0);
  auto queued = std::make_shared<size_t>(0);
  bench.then_do([&bench, plane, setup, insert_beats, queued]() {
    if (bench.stream_backlog() || bench.beat_offered())
      throw std::runtime_error("test: update stream busy before the batch");
    for (int i = 0; i < kWaitInserts; i++)
      plane->insert(new_item(bench, *plane, *setup, exact_profile(bench, true)));
    *insert_beats = bench.stream_backlog();
    plane->commit();
    *queued = bench.stream_backlog();
  });
  bench.then([&bench, wait, insert_beats, queued]() {
    const CycleSample& port = bench.port_sample();
    if (!bench.beat_offered()) {
      if (bench.stream_backlog() == 0)
        bench.fail("update stream: the batch went in with no beat waiting for upd_tready");
      return false;
    }
    if (!port.upd_tvalid || port.upd_tready) return false;

    // The offered beat is the last one taken off the queue
    size_t index = *queued - bench.stream_backlog() - 1;
    if (index >= *insert_beats) {
      bench.fail("update stream: first wait on beat " + std::to_string(index) +
                 ", in the commit message, and none in the " + std::to_string(kWaitInserts) +
                 " insert messages before it");
      return false;
    }
    size_t message = *insert_beats / kWaitInserts;
    bench.log("update stream: beat " + std::to_string(index % message) + " of insert message " +
              std::to_string(index / message + 1) + " of " + std::to_string(kWaitInserts) +
              " waits with upd_tvalid 1 and upd_tready 0, reset follows with upd_tvalid 0");
    wait->before = bench.first_low();
    wait->cycle = bench.now();
    bench.request_reset(reset_length(bench));
    return true;
  });
}

// A request taken with its response held by a low ready, a second one on
// the channel offered behind it, then withdrawn with the reset
void register_wait(Bench& bench, const RegisterWait& plan, std::shared_ptr<ResetWait> wait) {
  struct State {
    AxiLevels levels;
    bool address = false;
    bool data = false;
    uint64_t start = 0;
    uint64_t taken = 0;
  };
  auto state = std::make_shared<State>();

  bench.then_do([&bench, plan, state]() {
    state->levels = plan.first;
    state->start = bench.now();
    bench.set_axi_levels(plan.first);
  });

  // First request, each valid dropped at its handshake
  bench.then([&bench, plan, state]() {
    const AxiSample& port = bench.axi_port();
    AxiLevels& levels = state->levels;
    if (port.arvalid && port.arready) {
      levels.arvalid = 0;
      state->address = true;
    }
    if (port.awvalid && port.awready) {
      levels.awvalid = 0;
      state->address = true;
    }
    if (port.wvalid && port.wready) {
      levels.wvalid = 0;
      state->data = true;
    }
    bool done = state->address && (state->data || !plan.first.wvalid);
    if (!done) {
      if (bench.now() - state->start > kTakeCycles) {
        bench.fail(plan.name + ": first request not taken within " + std::to_string(kTakeCycles) +
                   " cycles");
      }
      bench.set_axi_levels(levels);
      return false;
    }
    state->taken = bench.now();
    bench.log(plan.name + ": first request taken, response held, second request offered");
    bench.set_axi_levels(plan.second);
    return true;
  });

  // Second request held off while the response waits
  bench.then([&bench, plan, state, wait]() {
    const AxiSample& port = bench.axi_port();
    const char* names[] = {"arvalid", "awvalid", "wvalid"};
    const char* readies[] = {"arready", "awready", "wready"};
    int valid = plan.channel == kReadAddress    ? port.arvalid
                : plan.channel == kWriteAddress ? port.awvalid
                                                : port.wvalid;
    int ready = plan.channel == kReadAddress    ? port.arready
                : plan.channel == kWriteAddress ? port.awready
                                                : port.wready;
    bool taken = (port.arvalid && port.arready) || (port.awvalid && port.awready) ||
                 (port.wvalid && port.wready);
    uint64_t held = bench.now() - state->taken;
    if (held == 0) return false;
    if (!valid || ready || taken) {
      bench.fail(plan.name + ": cycle " + std::to_string(held) +
                 " after the first request shows " + names[plan.channel] + " " +
                 std::to_string(valid) + " " + readies[plan.channel] + " " + std::to_string(ready) +
                 (taken ? ", and a request was taken" : "") +
                 ", expected the second request waiting");
      return false;
    }
    if (held < kHeldCycles) return false;

    bool read = plan.channel == kReadAddress;
    std::string response = std::string(read ? "rvalid " : "bvalid ") +
                           std::to_string(read ? port.rvalid : port.bvalid);
    bench.log(plan.name + ": " + names[plan.channel] + " 1 and " + readies[plan.channel] +
              " 0 for " + std::to_string(held) + " cycles (" + response + "), reset follows with " +
              names[plan.channel] + " 0");
    wait->before = bench.first_low();
    wait->cycle = bench.now();
    bench.set_axi_levels(AxiLevels());
    bench.request_reset(reset_length(bench));
    return true;
  });
}

// Reset values of the registers, a write read back, then tables, inserts and
// lookups as after any reset
void after_reset(Bench& bench, std::shared_ptr<ExactPlane> plane,
                 std::shared_ptr<ExactSetup> setup, std::shared_ptr<ResetWait> wait,
                 const std::string& name) {
  bench.wait_cycles(2);
  check_withdrawn(bench, wait, name);
  bench.then([&bench]() { return bench.init_done(); });
  bench.then_do([&bench]() {
    bench.release_axi_levels();
    bench.set_reset_withdraw(false);
    bench.expect_register(kRegId, kIdValue, "ID after reset");
    bench.expect_register(kRegScrubInterval, kScrubReset, "SCRUB_INTERVAL after reset");
    bench.expect_register(kRegKickBound, kKickReset, "KICK_BOUND after reset");
    bench.expect_register(kRegIrqEnable, 0, "IRQ_ENABLE after reset");
    uint32_t interval = 1 + static_cast<uint32_t>(bench.random(0xFFFF));
    bench.axi_write(kRegScrubInterval, interval);
    bench.expect_register(kRegScrubInterval, interval, "SCRUB_INTERVAL written after reset");
    bench.axi_write(kRegScrubInterval, kScrubReset);
  });
  bench.then([&bench]() { return bench.axi_idle(); });
  open_exact(bench, *plane, setup);
  bench.then_do([&bench, plane, setup]() {
    bench.set_keys(true);
    for (int i = 0; i < 4; i++)
      plane->insert(new_item(bench, *plane, *setup, exact_profile(bench, true)), 1);
    plane->commit();
  });
  bench.wait_completions();
  bench.wait_cycles(400);
  bench.wait_drained();
}

// top_reset_wait: four resets, each withdrawing a valid that waits for its
// ready, on the update stream and on three register channels
void test_reset_wait(Bench& bench) {
  auto setup = std::make_shared<ExactSetup>();
  auto plane = std::make_shared<ExactPlane>(bench);
  bench.set_min_results(500);
  bench.set_rate(0.5, 16);
  bench.set_key_source(exact_source(bench, *plane, setup, nullptr));
  bench.on_reset([plane]() { plane->reset(); });

  int only = bench.test_case();
  if (only < 0 || only > 4) throw std::runtime_error("test: no case " + std::to_string(only));

  open_exact(bench, *plane, setup);
  bench.then_do([&bench]() { bench.set_keys(true); });
  bench.wait_cycles(400);
  bench.wait_drained();

  // Read of ID, then a second read of ID
  AxiLevels read_id;
  read_id.arvalid = 1;
  read_id.araddr = kRegId;
  RegisterWait read{"read address", kReadAddress, read_id, read_id};

  // Address alone, then a second address
  RegisterWait address{"write address", kWriteAddress, {}, {}};
  address.first.awvalid = 1;
  address.first.awaddr = kRegScrubInterval;
  address.second.awvalid = 1;
  address.second.awaddr = kRegKickBound;

  // Write of SCRUB_INTERVAL, then the next write's data alone
  RegisterWait data{"write data", kWriteData, {}, {}};
  data.first.awvalid = 1;
  data.first.awaddr = kRegScrubInterval;
  data.first.wvalid = 1;
  data.first.wdata = 1 + static_cast<uint32_t>(bench.random(kScrubReset - 1));
  data.second.wvalid = 1;
  data.second.wdata = kScrubReset + 1 + static_cast<uint32_t>(bench.random(0x1000));

  const RegisterWait* registers[] = {&read, &address, &data};
  for (int number = 1; number <= 4; number++) {
    if (only && only != number) continue;
    auto wait = std::make_shared<ResetWait>();
    std::string name = number == 1 ? "update stream" : registers[number - 2]->name;
    bench.then_do([&bench, number, name]() {
      bench.log("case " + std::to_string(number) + ": " + name);
      bench.set_reset_withdraw(true);
    });
    if (number == 1) {
      update_wait(bench, plane, setup, wait);
    } else {
      register_wait(bench, *registers[number - 2], wait);
    }
    after_reset(bench, plane, setup, wait, name);
  }
  close_exact(bench, plane);
}

}  // namespace

bool run_reset_test(Bench& bench, const std::string& name) {
  if (name == "reset_wait") return test_reset_wait(bench), true;
  return false;
}

}  // namespace ar
