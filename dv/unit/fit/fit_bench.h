// Stimulus and checks of the kp_fit unit testbench
#pragma once

#include <algorithm>
#include <cinttypes>
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "Vdut.h"
#include "fit_model.h"
#include "kp_tb.h"

namespace fit {

// Samples stay within |y| < 2^20 as the conditioned signal does, so the most
// negative code of the 21-bit port is never driven
constexpr int kYBits = 21;
constexpr int64_t kYMax = (int64_t{1} << (kYBits - 1)) - 1;
constexpr int64_t kYMin = -kYMax;

constexpr int kLead = 64;               // s_start comes with y[t - 64]
constexpr int kPlaneDeadline = 8;
constexpr int kResidualDeadline = 24;
constexpr int kCloseLag = 5;
constexpr int kEndGap = 65;             // e = t + Emax + 65
constexpr int kTriggerSpacing = 8;      // no arm at t + 2 to t + 8
constexpr int kSlotRelease = 16;      // from close to the slot's next trigger

// A slot holds its bank from the trigger, a few cycles before s_start, so no
// write reaches the bank from this many cycles before s_start
constexpr int kHoldLead = 8;
constexpr int kReadWaitMax = 160;
constexpr int kWalkWords = 256;
constexpr uint64_t kMaxCycles = 20000000;

struct Event {
  int64_t start = 0;
  int slot = 0;
  int phase = 0;
  int bank = 0;
  Setting setting;
  double amplitude = -1.0;  // LSB of a template pulse, for the residual figures

  int64_t killed_at = -1;
  Sums sums;
  Features expected;
  int64_t first_final[kFeatures] = {-1, -1, -1, -1};
  bool dropped[kFeatures] = {false, false, false, false};
  bool wrong[kFeatures] = {false, false, false, false};

  int64_t window_cycle(int i) const { return start + kLead + setting.start + i; }
  int64_t last_cycle() const { return window_cycle(setting.length - 1); }
  int64_t close() const {
    return setting.enable ? last_cycle() + kCloseLag + kEndLag : start + kCloseLag;
  }
  // A step arm at e + 1 can trigger on the sample before it, so the next
  // trigger may come at e itself
  int64_t next_start() const {
    return setting.enable ? start + setting.end() + kEndLag + kEndGap : start + kTriggerSpacing;
  }
  // An event with no gate closes five cycles after s_start, and a fit that is
  // off must be final by then
  int64_t deadline(int feature) const {
    if (!setting.enable) return start + kCloseLag;
    return last_cycle() + (feature == kFitResidual ? kResidualDeadline : kPlaneDeadline);
  }
  int64_t hold_end() const {
    const int64_t end = close();
    return killed_at >= 0 ? std::min(end, killed_at - 1) : end;
  }
};

struct HostOp {
  enum Kind { kWrite, kRead, kWalk } kind = kRead;
  int bank = 0;
  int address = 0;
  uint32_t data = 0;
  int64_t at = 0;
  bool scramble = false;  // walk with random host_write, host_addr[8] and host_wdata
};

struct Reset {
  int64_t first = 0;
  int64_t last = 0;
};

// Largest and count of a measured figure
struct Figure {
  int64_t largest = -1;
  int64_t count = 0;
  void add(int64_t value) {
    largest = std::max(largest, value);
    ++count;
  }
  std::string text() const { return count == 0 ? "none" : std::to_string(largest); }
};

class FitBench {
 public:
  FitBench(int argc, char** argv) : bench_(argc, argv, "kp_fit", kMaxCycles), dut_(*bench_.dut) {
    source_ = [this] { return random_sample(); };
    for (auto& bank : known_) bank.assign(kBankWords, false);
    for (auto& bank : words_) bank.assign(kBankWords, 0);
  }

  kp::Bench<Vdut>& bench() { return bench_; }

  // Stimulus

  void set_source(std::function<int64_t()> source) { source_ = std::move(source); }

  int64_t random_sample() {
    return kYMin + static_cast<int64_t>(bench_.below(static_cast<uint64_t>(2 * kYMax + 1)));
  }

  int64_t& sample(int64_t cycle) {
    ensure_stream(cycle);
    bench_.check(cycle >= cycle_, "plan: sample of cycle %" PRId64 " written after it ran", cycle);
    return stream_[static_cast<size_t>(cycle)];
  }

  // Earliest legal s_start of an event in this slot after the events planned so far
  int64_t earliest_start(int slot) const {
    int64_t at = std::max(cycle_ + 1, floor_);
    if (!events_.empty() && events_.back().start >= floor_) {
      at = std::max(at, events_.back().next_start());
    }
    return std::max(at, slot_free_[slot]);
  }

  Event add_event(const Event& planned) {
    Event e = planned;
    bench_.check(e.start >= earliest_start(e.slot), "plan: event at %" PRId64 " before %" PRId64,
                 e.start, earliest_start(e.slot));
    if (e.setting.enable) {
      bench_.check(e.setting.length >= 1 && e.setting.length <= kLengthMax &&
                       e.setting.start >= kStartMin && e.setting.end() <= kEndMax,
                   "plan: window %d+%d out of range", e.setting.start, e.setting.length);
    }
    events_.push_back(e);
    slot_free_[e.slot] = e.close() + kSlotRelease;
    ensure_stream(std::max(e.close(), e.deadline(kFitResidual)) + 1);
    return events_.back();
  }

  // A reset over [first, last]; events planned later start after it
  void add_reset(int64_t first, int64_t last) {
    const bool after = events_.empty() || first > events_.back().start;
    bench_.check(first > cycle_ && last >= first && after, "plan: reset at %" PRId64, first);
    resets_.push_back({first, last});
    floor_ = last + 1;
    slot_free_[0] = slot_free_[1] = 0;
  }

  void write(int bank, int address, uint32_t data, int64_t at = 0) {
    ops_.push_back({HostOp::kWrite, bank, address, data, at, false});
  }
  void read(int bank, int address, int64_t at = 0) {
    ops_.push_back({HostOp::kRead, bank, address, 0, at, false});
  }
  void walk(int bank, int64_t at = 0, bool scramble = false) {
    ops_.push_back({HostOp::kWalk, bank, 0, 0, at, scramble});
  }

  bool known(int bank, int address) const { return known_[bank][static_cast<size_t>(address)]; }
  uint32_t word(int bank, int address) const { return words_[bank][static_cast<size_t>(address)]; }

  // Runs until every planned event and host access is done
  void drain() {
    int64_t end = cycle_;
    for (const Event& e : events_) {
      if (e.killed_at < 0) end = std::max(end, std::max(e.close(), e.deadline(kFitResidual)) + 2);
    }
    for (const Reset& r : resets_) end = std::max(end, r.last + 2);
    while (cycle_ < end || !ops_.empty() || op_active_) step();
  }

  // Figures

  Figure plane_latency;
  Figure residual_latency;
  Figure clear_latency;
  Figure held_wait;
  Figure idle_read;
  Figure free_read;
  int64_t clamp_hits[kFeatures][2] = {};
  int64_t events_checked = 0;
  int64_t fitted = 0;
  int64_t reads_checked = 0;

  std::string note() const {
    std::string text = ", " + std::to_string(events_checked) + " events (" +
                       std::to_string(fitted) + " fitted), largest latency of A, B and energy " +
                       plane_latency.text() + ", residual " + residual_latency.text() +
                       ", FIT clear " + clear_latency.text() + " cycles, " +
                       std::to_string(reads_checked) + " reads checked (held bank wait up to " +
                       held_wait.text() + ", idle " + idle_read.text() +
                       ", other bank during a window " + free_read.text() + ")";
    static const char* kNames[kFeatures] = {"A", "B", "energy", "residual"};
    text += ", clamps";
    for (int f = 0; f < kFeatures; ++f) {
      text += std::string(" ") + kNames[f] + " -" + std::to_string(clamp_hits[f][0]) + "/+" +
              std::to_string(clamp_hits[f][1]);
    }
    return text + extra_note;
  }

  std::string extra_note;

  // Called at each fitted event's s_start with its sums, for figures of a test
  std::function<void(const Event&)> on_fitted;

 private:
  void ensure_stream(int64_t cycle) {
    while (static_cast<int64_t>(stream_.size()) <= cycle) stream_.push_back(source_());
  }

  bool in_reset(int64_t cycle) const {
    if (cycle < 2) return true;
    for (const Reset& r : resets_) {
      if (cycle >= r.first && cycle <= r.last) return true;
    }
    return false;
  }

  // Whether some live event holds the bank at any cycle of [first, last]
  bool held(int bank, int64_t first, int64_t last) const {
    const int64_t reach = kLead + kEndMax + kEndLag + kCloseLag + kHoldLead + 1;
    auto it = std::lower_bound(events_.begin(), events_.end(), first - reach,
                               [](const Event& e, int64_t at) { return e.start < at; });
    for (; it != events_.end() && it->start - kHoldLead <= last; ++it) {
      if (it->bank == bank && it->hold_end() >= first) return true;
    }
    return false;
  }

  // Reads are told apart by what the engine does when they start
  enum ReadKind { kHeldRead, kFreeRead, kIdleRead, kOtherRead };

  ReadKind read_kind(int bank, int64_t at) const {
    bool window = false;
    bool same = false;
    bool near = false;
    for (const Event& e : events_) {
      if (!e.setting.enable || (e.killed_at >= 0 && e.killed_at <= at)) continue;
      const int64_t first = e.window_cycle(0);
      if (at >= first && at <= e.last_cycle()) {
        window = true;
        same = same || e.bank == bank;
      }
      if (at >= first - 16 && at <= e.last_cycle() + 32) near = true;
    }
    if (same) return kHeldRead;
    if (window) return kFreeRead;
    return near ? kOtherRead : kIdleRead;
  }

  void on_reset() {
    for (Event& e : events_) {
      const bool open = e.close() + kResidualDeadline >= cycle_;
      if (e.start < cycle_ && e.killed_at < 0 && open) e.killed_at = cycle_;
    }
    slot_event_[0] = slot_event_[1] = -1;
    op_active_ = false;
  }

  void start_event(size_t index) {
    Event& e = events_[index];
    ++events_checked;
    if (!e.setting.enable) return;
    ++fitted;
    std::vector<int64_t> y(static_cast<size_t>(e.setting.length));
    std::vector<uint32_t> used(y.size());
    for (int i = 0; i < e.setting.length; ++i) {
      y[static_cast<size_t>(i)] = stream_.at(static_cast<size_t>(e.window_cycle(i)));
      const int address = e.phase * kEntries + i;
      bench_.check(known(e.bank, address),
                   "plan: event at %" PRId64 " reads unknown word %d of bank %d", e.start, address,
                   e.bank);
      used[static_cast<size_t>(i)] = word(e.bank, address);
    }
    e.sums = sums(y, used);
    e.expected = features(e.sums);
    for (int f = 0; f < kFeatures; ++f) {
      const int side = clamped(e.sums, f);
      if (side != 0) ++clamp_hits[f][side > 0 ? 1 : 0];
    }
    if (on_fitted) on_fitted(e);
  }

  void check_slots(int starting_slot) {
    for (int slot = 0; slot < 2; ++slot) {
      if (slot == starting_slot || slot_event_[slot] < 0) continue;
      Event& e = events_[static_cast<size_t>(slot_event_[slot])];
      const unsigned finals = (static_cast<unsigned>(dut_.slot_final) >> (slot * kFeatures)) & 0xfu;
      for (int f = 0; f < kFeatures; ++f) {
        const bool final_bit = (finals >> f) & 1u;
        if (!final_bit) {
          if (e.first_final[f] >= 0 && !e.dropped[f]) {
            e.dropped[f] = true;
            bench_.check(false, "slot %d feature %d of the event at %" PRId64 " lost its final bit",
                         slot, 8 + f, e.start);
          }
          bench_.check(cycle_ != e.deadline(f), "slot %d feature %d of the event at %" PRId64
                       " not final by cycle %" PRId64 " (%s)", slot, 8 + f, e.start, cycle_,
                       describe(e).c_str());
          continue;
        }
        const uint32_t seen = dut_.slot_feat[static_cast<size_t>(slot * kFeatures + f)];
        const uint32_t wanted = e.expected.value[f];
        const int64_t earliest = e.setting.enable ? e.last_cycle() + 1 : e.start + 1;
        bench_.check(cycle_ >= earliest,
                     "slot %d feature %d of the event at %" PRId64 " final in cycle %" PRId64
                     ", before its last sample",
                     slot, 8 + f, e.start, cycle_);
        if (seen != wanted && !e.wrong[f]) {
          e.wrong[f] = true;
          bench_.check(false,
                       "slot %d feature %d of the event at %" PRId64
                       " is 0x%08x, expected 0x%08x (%s)",
                       slot, 8 + f, e.start, seen, wanted, describe(e).c_str());
        }
        if (e.first_final[f] >= 0) continue;
        e.first_final[f] = cycle_;
        if (!e.setting.enable) {
          clear_latency.add(cycle_ - e.start);
        } else if (f == kFitResidual) {
          residual_latency.add(cycle_ - e.last_cycle());
        } else {
          plane_latency.add(cycle_ - e.last_cycle());
        }
      }
    }
  }

  std::string describe(const Event& e) const {
    char text[200];
    std::snprintf(text, sizeof text,
                  "slot %d phase %d bank %d FIT %d FIT_START %d FIT_LEN %d, C1 %" PRId64
                  " C2 %" PRId64 " E %" PRId64,
                  e.slot, e.phase, e.bank, e.setting.enable ? 1 : 0, e.setting.start,
                  e.setting.length, e.sums.c1, e.sums.c2, e.sums.energy);
    return text;
  }

  // Host port

  void drive_host_idle() {
    dut_.host_valid = 0;
    dut_.host_write = bench_.random() & 1;
    dut_.host_clear = bench_.random() & 1;
    dut_.host_bank = bench_.random() & 1;
    dut_.host_addr = static_cast<uint32_t>(bench_.below(kBankWords));
    dut_.host_wdata = static_cast<uint32_t>(bench_.random());
  }

  bool can_issue(const HostOp& op) const {
    if (op.at > cycle_) return false;
    if (op.kind == HostOp::kWrite) return !held(op.bank, cycle_, cycle_);
    if (op.kind == HostOp::kWalk) return !held(op.bank, cycle_, cycle_ + kWalkWords);
    return true;
  }

  void drive_host() {
    if (!op_active_ && !ops_.empty() && can_issue(ops_.front())) {
      op_ = ops_.front();
      ops_.pop_front();
      op_active_ = true;
      op_first_ = cycle_;
      walk_step_ = 0;
      if (op_.kind == HostOp::kRead) {
        op_read_kind_ = read_kind(op_.bank, cycle_);
        op_.data = static_cast<uint32_t>(bench_.random());
      }
      if (op_.kind == HostOp::kWalk) {
        std::fill(known_[op_.bank].begin(), known_[op_.bank].end(), false);
      }
    }
    if (!op_active_) {
      drive_host_idle();
      return;
    }
    dut_.host_valid = 1;
    dut_.host_bank = static_cast<uint32_t>(op_.bank);
    switch (op_.kind) {
      case HostOp::kWrite:
        dut_.host_write = 1;
        dut_.host_clear = 0;
        dut_.host_addr = static_cast<uint32_t>(op_.address);
        dut_.host_wdata = op_.data;
        break;
      case HostOp::kRead:
        dut_.host_write = 0;
        dut_.host_clear = 0;
        dut_.host_addr = static_cast<uint32_t>(op_.address);
        dut_.host_wdata = op_.data;
        break;
      case HostOp::kWalk: {
        const uint32_t high = op_.scramble ? static_cast<uint32_t>(bench_.random() & 1) << 8 : 0;
        dut_.host_write = op_.scramble ? bench_.random() & 1 : 1;
        dut_.host_clear = 1;
        dut_.host_addr = high | static_cast<uint32_t>(walk_step_);
        dut_.host_wdata = op_.scramble ? static_cast<uint32_t>(bench_.random()) : 0;
        break;
      }
    }
  }

  // After the outputs settle: whether the access completes at this edge
  void check_host() {
    if (!op_active_) return;
    const int64_t waited = cycle_ - op_first_;
    if (op_.kind == HostOp::kRead) {
      if (!dut_.host_ready) {
        if (waited == kReadWaitMax) {
          bench_.check(false, "read of bank %d word %d waits over %d cycles", op_.bank, op_.address,
                       kReadWaitMax);
        }
        return;
      }
      ++reads_checked;
      if (known(op_.bank, op_.address)) {
        bench_.check(dut_.host_rdata == word(op_.bank, op_.address),
                     "read of bank %d word %d gave 0x%08x, expected 0x%08x", op_.bank, op_.address,
                     dut_.host_rdata, word(op_.bank, op_.address));
      }
      switch (op_read_kind_) {
        case kHeldRead: held_wait.add(waited); break;
        case kIdleRead: idle_read.add(waited); break;
        case kFreeRead:
          bench_.check(idle_read.count > 0, "plan: read during a window before any idle read");
          bench_.check(waited <= idle_read.largest,
                       "read of bank %d word %d, which no window reads, took %" PRId64
                       " cycles, idle reads at most %" PRId64, op_.bank, op_.address, waited,
                       idle_read.largest);
          free_read.add(waited);
          break;
        case kOtherRead: break;
      }
      op_active_ = false;
      return;
    }

    // Writes and walk writes complete in their first cycle
    if (!dut_.host_ready) {
      bench_.check(waited > 0, "%s of bank %d not ready in its first cycle",
                   op_.kind == HostOp::kWalk ? "walk write" : "write", op_.bank);
      bench_.check(waited < 64, "write of bank %d never completes", op_.bank);
      if (waited >= 64) op_active_ = false;
      return;
    }
    if (op_.kind == HostOp::kWrite) {
      words_[op_.bank][static_cast<size_t>(op_.address)] = op_.data;
      known_[op_.bank][static_cast<size_t>(op_.address)] = true;
      op_active_ = false;
      return;
    }
    op_first_ = cycle_ + 1;
    if (++walk_step_ == kWalkWords) {
      std::fill(words_[op_.bank].begin(), words_[op_.bank].end(), 0u);
      std::fill(known_[op_.bank].begin(), known_[op_.bank].end(), true);
      op_active_ = false;
    }
  }

  void step() {
    ensure_stream(cycle_);
    const bool reset = in_reset(cycle_);
    if (reset && !was_reset_) on_reset();
    was_reset_ = reset;
    dut_.rst_n = !reset;
    dut_.s_y = static_cast<uint32_t>(stream_[static_cast<size_t>(cycle_)]) & ((1u << kYBits) - 1);

    // Fields outside s_start must not matter
    dut_.s_start = 0;
    dut_.s_slot = bench_.random() & 1;
    dut_.s_phase = static_cast<uint32_t>(bench_.below(kPhases));
    dut_.s_bank = bench_.random() & 1;
    dut_.s_setting = static_cast<uint32_t>(bench_.random()) & ((1u << 21) - 1);
    int starting_slot = -1;
    int64_t starting_event = -1;
    while (next_event_ < events_.size() && events_[next_event_].start <= cycle_) {
      Event& e = events_[next_event_];
      bench_.check(e.start == cycle_ && !reset, "plan: event at %" PRId64 " not started", e.start);
      if (e.start == cycle_ && !reset) {
        start_event(next_event_);
        starting_slot = e.slot;
        starting_event = static_cast<int64_t>(next_event_);
        dut_.s_start = 1;
        dut_.s_slot = static_cast<uint32_t>(e.slot);
        dut_.s_phase = static_cast<uint32_t>(e.phase);
        dut_.s_bank = static_cast<uint32_t>(e.bank);
        dut_.s_setting = pack(e.setting);
      }
      ++next_event_;
    }

    if (reset) {
      drive_host_idle();
    } else {
      drive_host();
    }
    bench_.settle();
    if (!reset) {
      check_slots(starting_slot);
      check_host();
    }
    if (starting_slot >= 0) slot_event_[starting_slot] = starting_event;
    bench_.tick();
    ++cycle_;
  }

  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  std::function<int64_t()> source_;
  std::vector<int64_t> stream_;
  std::vector<Event> events_;
  std::vector<Reset> resets_;
  std::deque<HostOp> ops_;
  std::vector<uint32_t> words_[2];
  std::vector<bool> known_[2];
  size_t next_event_ = 0;
  int64_t slot_event_[2] = {-1, -1};
  int64_t slot_free_[2] = {0, 0};
  int64_t floor_ = 2;
  int64_t cycle_ = 0;
  bool was_reset_ = false;

  HostOp op_;
  bool op_active_ = false;
  int64_t op_first_ = 0;
  int walk_step_ = 0;
  ReadKind op_read_kind_ = kOtherRead;
};

}  // namespace fit
