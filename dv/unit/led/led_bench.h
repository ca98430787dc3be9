// Stimulus, register port and per-cycle checks of the kp_led unit testbenches
#pragma once

#include <cinttypes>
#include <deque>
#include <map>
#include <string>
#include <vector>

#include "Vdut.h"
#include "kp_tb.h"
#include "led_model.h"

namespace led {

constexpr int kSlots = 2 * kChannels;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1;
constexpr int kAccessLimit = 64;
// The specification gives no edge at which a tap event takes effect, so
// irq_led is compared only from this many edges after an LED event at the
// tap, unless a test asks for the exact edge
constexpr int64_t kTapSlack = 16;

// One event at the admission tap
struct TapEvent {
  int channel = 0;
  bool led = true;
  uint32_t reasons = 0;
  bool recovered = false;
  int32_t total = 1000;
};

// Background traffic, on the channels a test names
struct Noise {
  unsigned tap_percent = 0;  // events at the tap that are not LED events
  unsigned trigger_percent = 0;
  unsigned inside_percent = 0;
  uint32_t channels = 0;
};

// Edges at which a level was sampled high, first to last
struct Run {
  int64_t first = 0;
  int64_t last = 0;
};

struct GainChange {
  int64_t edge = 0;  // the edge that wrote it
  int channel = 0;
  uint32_t value = 0;
};

class LedBench {
 public:
  LedBench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench_(argc, argv, name, max_cycles), dut_(*bench_.dut) {}

  kp::Bench<Vdut>& bench() { return bench_; }
  const Model& model() const { return model_; }
  // Number of the coming edge; edge 0 is the first with rst_n high
  int64_t edge() const { return model_.edge() + 1; }

  bool run = false;
  bool slot_held = false;
  bool strict_tap = false;
  Noise noise;
  uint64_t time_base = 0;

  // ---------------------------------------------------------- cycle

  void cycle() {
    const int64_t e = edge();
    Inputs in;
    drive(e, in);
    drive_port(e);
    bench_.settle();

    if (in_reset_) {
      if (reset_edges_ > 0) check_reset_levels();
      ++reset_edges_;
      bench_.tick();
      return;
    }

    check_outputs(e);
    if (!busy_) bench_.check(!dut_.s_reg_ready, "s_reg_ready without a request at edge %" PRId64, e);
    const bool completes = busy_ && dut_.s_reg_ready;
    if (completes) {
      in.access = true;
      in.write = current_.write;
      in.addr = current_.addr;
      in.wdata = current_.wdata;
    }
    const Answer expected = model_.step(in);
    if (completes) finish_access(e, expected);
    bench_.tick();
  }

  void idle(int64_t cycles) {
    for (int64_t i = 0; i < cycles; ++i) cycle();
  }

  void run_until(int64_t target) {
    if (target < edge()) bench_.fatal("edge %" PRId64 " has passed (now %" PRId64 ")", target, edge());
    while (edge() < target) cycle();
  }

  void reset(int cycles) {
    dut_.rst_n = 0;
    in_reset_ = true;
    reset_edges_ = 0;
    busy_ = false;
    requests_.clear();
    for (int i = 0; i < cycles; ++i) cycle();
    dut_.rst_n = 1;
    in_reset_ = false;
    model_.reset();
    triggers_.clear();
    inside_.clear();
    tap_.clear();
    tap_slack_until_ = -1;
    fire_runs_.clear();
    for (int c = 0; c < kChannels; ++c) {
      window_runs_[c].clear();
      dead_runs_[c].clear();
      last_gain_[c] = kGainOne;
    }
    fire_open_ = false;
    window_open_ = dead_open_ = 0;
    gain_changes_.clear();
    time_base = bench_.random() & kTimeMask;
  }

  // ---------------------------------------------------------- register port

  // Queue an access; the testbench checks its answer when it completes
  void queue(bool write, uint32_t addr, uint32_t wdata = 0) {
    requests_.push_back({write, addr, wdata, next_tag_++});
  }

  Answer access(bool write, uint32_t addr, uint32_t wdata = 0) {
    queue(write, addr, wdata);
    const uint64_t tag = requests_.back().tag;
    for (int i = 0; i < kAccessLimit * static_cast<int>(requests_.size() + 1); ++i) {
      if (done_tag_ == tag) return last_answer_;
      cycle();
    }
    if (done_tag_ != tag) bench_.fatal("no answer at %05x", addr);
    return last_answer_;
  }

  uint32_t read(uint32_t addr) { return access(false, addr).rdata; }

  // A write the specification accepts
  void write(uint32_t addr, uint32_t value) {
    const Answer answer = access(true, addr, value);
    bench_.check(!answer.error, "write of %08x to %05x refused at edge %" PRId64, value, addr,
                 last_completion_);
  }

  // An access that completes exactly at edge target
  Answer access_at(int64_t target, bool write, uint32_t addr, uint32_t wdata = 0) {
    if (latency_ < 0) read(KP_LED_CTRL);
    while (busy_ || !requests_.empty()) cycle();
    run_until(target - latency_);
    const Answer answer = access(write, addr, wdata);
    if (last_completion_ != target)
      bench_.fatal("access to %05x completed at edge %" PRId64 ", planned %" PRId64, addr,
                   last_completion_, target);
    return answer;
  }

  int64_t last_completion() const { return last_completion_; }
  bool port_idle() const { return !busy_ && requests_.empty(); }
  uint64_t accesses_checked() const { return accesses_checked_; }

  // Every word of the LED page, each against the reference
  void read_page() {
    for (uint32_t addr = KP_LED_CTRL; addr <= KP_LED_STATUS; addr += 4) read(addr);
    for (int c = 0; c < kChannels; ++c) {
      for (uint32_t offset = 0; offset < 0x20u; offset += 4) read(KP_LED_CH(c) + offset);
    }
  }

  // ---------------------------------------------------------- stimulus

  // A slot trigger of channel c with trigger sample t
  void trigger(int channel, int64_t t, int half = 0) {
    triggers_[t + kTriggerLag] |= 1u << (2 * channel + half);
  }

  // The channel inside an event at indices first to last
  void inside(int channel, int64_t first, int64_t last) {
    for (int64_t n = first; n <= last; ++n) inside_[n + kInsideLag] |= 1u << channel;
  }

  // An event at the tap at the first free edge from edge on; returns that edge
  int64_t admit(int64_t from, const TapEvent& event) {
    int64_t at = std::max(from, edge());
    while (tap_.count(at)) ++at;
    tap_[at] = event;
    return at;
  }

  // ---------------------------------------------------------- observations

  const std::vector<Run>& fire_runs() const { return fire_runs_; }
  const std::vector<Run>& window_runs(int c) const { return window_runs_[c]; }
  const std::vector<Run>& dead_runs(int c) const { return dead_runs_[c]; }
  const std::vector<GainChange>& gain_changes() const { return gain_changes_; }
  void forget_observations() {
    fire_runs_.clear();
    for (int c = 0; c < kChannels; ++c) {
      window_runs_[c].clear();
      dead_runs_[c].clear();
    }
    gain_changes_.clear();
  }

  bool irq() const { return dut_.irq_led; }
  // Edges within the slack after the last LED event at the tap
  bool near_tap() const { return edge() <= tap_slack_until_; }

  uint32_t gain_port(int c) const {
    return (dut_.gain[c / 2] >> (16 * (c % 2))) & 0xFFFFu;
  }

 private:
  struct Request {
    bool write = false;
    uint32_t addr = 0;
    uint32_t wdata = 0;
    uint64_t tag = 0;
  };

  void drive(int64_t e, Inputs& in) {
    in.time_now = (time_base + static_cast<uint64_t>(e)) & kTimeMask;
    dut_.time_now = in_reset_ ? (bench_.random() & kTimeMask) : in.time_now;
    in.run = run;
    in.slot_held = slot_held;
    dut_.run = run;
    dut_.slot_held = slot_held;

    uint32_t triggers = 0;
    uint32_t inside = 0;
    if (auto it = triggers_.find(e); it != triggers_.end()) {
      triggers = it->second;
      triggers_.erase(it);
    }
    if (auto it = inside_.find(e); it != inside_.end()) {
      inside = it->second;
      inside_.erase(it);
    }
    for (int c = 0; c < kChannels; ++c) {
      if (!((noise.channels >> c) & 1u)) continue;
      if (bench_.chance(noise.trigger_percent)) triggers |= 1u << (2 * c + bench_.below(2));
      if (bench_.chance(noise.inside_percent)) inside |= 1u << c;
    }
    if (in_reset_) {
      triggers = static_cast<uint32_t>(bench_.random());
      inside = static_cast<uint32_t>(bench_.random()) & 0xFFFFu;
    }
    dut_.slot_trigger = triggers;
    dut_.ch_inside = inside;
    in.slot_trigger = triggers;
    in.inside = inside;

    TapEvent event;
    event.channel = static_cast<int>(bench_.below(kChannels));
    event.led = bench_.chance(50);
    event.reasons = static_cast<uint32_t>(bench_.random()) & 0xFFu;
    event.recovered = bench_.chance(50);
    event.total = static_cast<int32_t>(bench_.random());
    bool valid = false;
    if (auto it = tap_.find(e); it != tap_.end() && !in_reset_) {
      event = it->second;
      tap_.erase(it);
      valid = true;
    } else if (bench_.chance(noise.tap_percent) && !in_reset_) {
      event.led = false;
      valid = true;
    } else if (in_reset_) {
      valid = bench_.chance(50);
    }
    dut_.adm_valid = valid;
    dut_.adm_channel = static_cast<uint8_t>(event.channel);
    dut_.adm_led = event.led;
    dut_.adm_reasons = static_cast<uint8_t>(event.reasons);
    dut_.adm_recovered = event.recovered;
    dut_.adm_total = static_cast<uint32_t>(event.total);
    if (valid && event.led) tap_slack_until_ = e + kTapSlack;
    in.adm_valid = valid;
    in.adm_channel = event.channel;
    in.adm_led = event.led;
    in.adm_reasons = event.reasons;
    in.adm_recovered = event.recovered;
    in.adm_total = event.total;
  }

  void drive_port(int64_t e) {
    if (!busy_ && !requests_.empty() && !in_reset_) {
      current_ = requests_.front();
      requests_.pop_front();
      busy_ = true;
      start_edge_ = e;
    }
    const bool junk_valid = in_reset_ && bench_.chance(50);
    dut_.s_reg_valid = busy_ || junk_valid;
    dut_.s_reg_write = busy_ ? current_.write : bench_.below(2);
    dut_.s_reg_addr = busy_ ? current_.addr
                            : KP_LED_CTRL + (static_cast<uint32_t>(bench_.random()) & 0xFFCu);
    dut_.s_reg_wdata = busy_ ? current_.wdata : static_cast<uint32_t>(bench_.random());
  }

  void finish_access(int64_t e, const Answer& expected) {
    const Request& request = current_;
    bench_.check(dut_.s_reg_error == expected.error,
                 "%s of %08x at %05x: error %d, expected %d at edge %" PRId64,
                 request.write ? "write" : "read", request.wdata, request.addr, dut_.s_reg_error,
                 expected.error, e);
    if (!request.write && !expected.error) {
      bench_.check(dut_.s_reg_rdata == expected.rdata,
                   "read of %05x gave %08x, expected %08x at edge %" PRId64, request.addr,
                   dut_.s_reg_rdata, expected.rdata, e);
    }
    last_answer_.error = dut_.s_reg_error;
    last_answer_.rdata = dut_.s_reg_rdata;
    const int latency = static_cast<int>(e - start_edge_);
    if (latency_ < 0) latency_ = latency;
    last_completion_ = e;
    done_tag_ = request.tag;
    busy_ = false;
    ++accesses_checked_;
  }

  // Levels of the cycle before edge e against the reference
  void check_outputs(int64_t e) {
    const Outputs expected = model_.outputs();
    bench_.check(dut_.led_fire == expected.led_fire, "led_fire %d, expected %d at edge %" PRId64,
                 dut_.led_fire, expected.led_fire, e);
    bench_.check(dut_.led_window == expected.led_window,
                 "led_window %04x, expected %04x at edge %" PRId64, dut_.led_window,
                 expected.led_window, e);
    bench_.check(dut_.led_dead == expected.led_dead,
                 "led_dead %04x, expected %04x at edge %" PRId64, dut_.led_dead, expected.led_dead,
                 e);
    for (int c = 0; c < kChannels; ++c) {
      const uint32_t seen = gain_port(c);
      bench_.check(seen == expected.gain[c], "gain %d is %04x, expected %04x at edge %" PRId64, c,
                   seen, expected.gain[c], e);
      if (seen != last_gain_[c]) gain_changes_.push_back({e - 1, c, seen});
      last_gain_[c] = seen;
    }
    bench_.check(dut_.scale == expected.scale, "scale %d, expected %d at edge %" PRId64,
                 dut_.scale, expected.scale, e);
    bench_.check(dut_.irq_led == expected.irq_led || (!strict_tap && e <= tap_slack_until_),
                 "irq_led %d, expected %d at edge %" PRId64, dut_.irq_led, expected.irq_led, e);

    observe(fire_runs_, fire_open_, dut_.led_fire, e);
    for (int c = 0; c < kChannels; ++c) {
      observe_bit(window_runs_[c], window_open_, c, (dut_.led_window >> c) & 1u, e);
      observe_bit(dead_runs_[c], dead_open_, c, (dut_.led_dead >> c) & 1u, e);
    }
  }

  void check_reset_levels() {
    bool gains_one = true;
    for (int c = 0; c < kChannels; ++c) gains_one = gains_one && gain_port(c) == kGainOne;
    bench_.check(!dut_.led_fire && dut_.led_window == 0 && dut_.led_dead == 0 && !dut_.scale &&
                     !dut_.irq_led && gains_one && !dut_.s_reg_ready,
                 "in reset: led_fire %d window %04x dead %04x scale %d irq %d gains %s ready %d",
                 dut_.led_fire, dut_.led_window, dut_.led_dead, dut_.scale, dut_.irq_led,
                 gains_one ? "1.0" : "not 1.0", dut_.s_reg_ready);
  }

  static void observe(std::vector<Run>& runs, bool& open, bool level, int64_t e) {
    if (level && !open) runs.push_back({e, e});
    if (level) runs.back().last = e;
    open = level;
  }

  static void observe_bit(std::vector<Run>& runs, uint32_t& open, int bit, bool level, int64_t e) {
    bool was = (open >> bit) & 1u;
    observe(runs, was, level, e);
    open = (open & ~(1u << bit)) | (was ? 1u << bit : 0u);
  }

  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  Model model_;
  bool in_reset_ = true;
  int reset_edges_ = 0;

  std::map<int64_t, uint32_t> triggers_;
  std::map<int64_t, uint32_t> inside_;
  std::map<int64_t, TapEvent> tap_;
  int64_t tap_slack_until_ = -1;

  std::deque<Request> requests_;
  bool busy_ = false;
  Request current_;
  int64_t start_edge_ = 0;
  int latency_ = -1;
  uint64_t next_tag_ = 1;
  uint64_t done_tag_ = 0;
  Answer last_answer_;
  int64_t last_completion_ = -1;
  uint64_t accesses_checked_ = 0;

  std::vector<Run> fire_runs_;
  std::vector<Run> window_runs_[kChannels];
  std::vector<Run> dead_runs_[kChannels];
  bool fire_open_ = false;
  uint32_t window_open_ = 0;
  uint32_t dead_open_ = 0;
  uint32_t last_gain_[kChannels] = {};
  std::vector<GainChange> gain_changes_;
};

}  // namespace led
