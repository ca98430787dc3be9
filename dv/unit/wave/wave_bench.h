// Testbench of kp_wave: lanes, slots with triggers and releases, a register
// master and a trace sink, all checked against the reference of wave_model.h
#pragma once

#include <functional>

#include "Vdut.h"
#include "kp_tb.h"
#include "wave_model.h"

namespace wave {

using Beat = std::array<uint32_t, 4>;

enum class Ready { kAlways, kHalf, kLongRuns };

struct Settings {
  unsigned trigger_per_mille = 0;
  unsigned gap_per_mille = 20;
  unsigned take_per_mille = 0;
  Ready ready = Ready::kAlways;
  unsigned release_min = 30;
  unsigned release_max = 300;
};

struct Stats {
  uint64_t traces = 0;
  uint64_t skipped = 0;
  uint64_t stalled_beats = 0;
  uint64_t gap_samples_in_traces = 0;
  uint64_t pre_reset_samples = 0;
  uint64_t fastest_traces = 0;
  std::vector<std::pair<int, int>> shapes;
};

class Testbench : public kp::Bench<Vdut> {
 public:
  Testbench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : kp::Bench<Vdut>(argc, argv, name, max_cycles) {
    slot_time_.fill(0);
    slot_busy_.fill(false);
    slot_trigger_edge_.fill(-1);
    release_at_.fill(0);
  }

  Settings settings;
  Stats stats;

  // Reset for a number of cycles, with the lanes and triggers quiet
  void reset(int cycles = 4) {
    dut->rst_n = 0;
    dut->s_reg_valid = 0;
    reg_busy_ = false;
    for (int i = 0; i < cycles; ++i) step(false);
    model.reset();
    slot_busy_.fill(false);
    slot_trigger_edge_.fill(-1);
    partial_.clear();
    offered_ = false;
    dut->rst_n = 1;
  }

  // Registers, blocking. The access starts in the current cycle.
  uint32_t read(uint32_t addr, bool expect_error = false) {
    return access(false, addr, 0, expect_error);
  }
  void write(uint32_t addr, uint32_t data, bool expect_error = false) {
    access(true, addr, data, expect_error);
  }

  // Starts an access that completes at the second edge from now
  void start_access(bool write, uint32_t addr, uint32_t data) {
    reg_busy_ = true;
    reg_write_ = write;
    reg_addr_ = addr;
    reg_wdata_ = data;
    dut->s_reg_valid = 1;
    dut->s_reg_write = write;
    dut->s_reg_addr = addr;
    dut->s_reg_wdata = data;
  }
  bool access_busy() const { return reg_busy_; }

  // Engines busy as the unit shows them
  int status() {
    dut->eval();
    return __builtin_popcount(read(KP_WAVE_STATUS) & 3u);
  }

  void write_shape(int length, int pre) { write(KP_WAVE_SHAPE, KP_WAVE_SHAPE_WORD(length, pre)); }

  // Selection, as a commit of CH_CTRL.CAPTURE for every channel
  void select(uint16_t mask) {
    take_mask_ = 0xFFFF;
    capture_mask_ = mask;
    step();
  }

  // One slot trigger of channel c at the next edge, if a slot is free
  bool trigger(int c) {
    forced_triggers_ |= 1u << c;
    return !(slot_busy_[2 * c] && slot_busy_[2 * c + 1]);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  // Run until both engines are free and every trace is out
  void drain(uint64_t limit = 20000) {
    const uint64_t start = kp::Bench<Vdut>::cycle();
    const unsigned saved = settings.trigger_per_mille;
    settings.trigger_per_mille = 0;
    step();
    step();
    while (model.busy() != 0 || model.pending() != 0) {
      step();
      if (kp::Bench<Vdut>::cycle() - start > limit) fatal("traces not drained within %" PRIu64 " cycles", limit);
    }
    settings.trigger_per_mille = saved;
  }

  void require(bool condition, const char* what) {
    check(condition, "corner not reached: %s", what);
  }

  // Hook called before each edge, to place directed stimulus
  std::function<void()> before_edge;

  Model model;

  void step(bool running = true) {
    const bool live = dut->rst_n && running;
    Edge in;

    // Lanes
    kp::Bits data(7, 0);
    uint32_t valid = 0;
    uint32_t overrange = 0;
    for (int c = 0; c < kChannels; ++c) {
      if (gap_left_[c] > 0) {
        --gap_left_[c];
      } else if (below(1000) < settings.gap_per_mille) {
        gap_left_[c] = static_cast<int>(1 + below(40));
      }
      const uint32_t sample = static_cast<uint32_t>(random() & 0x3FFFu);
      const bool v = gap_left_[c] == 0;
      const bool o = chance(3);
      const int bit = 14 * c;
      data[bit / 32] |= sample << (bit % 32);
      if (bit % 32 > 18) data[bit / 32 + 1] |= sample >> (32 - bit % 32);
      valid |= static_cast<uint32_t>(v) << c;
      overrange |= static_cast<uint32_t>(o) << c;
      in.sample[c] = static_cast<uint16_t>((v ? 0x8000u : 0) | (o ? 0x4000u : 0) | sample);
    }
    kp::put(dut->s_adc_data, data);
    dut->s_adc_valid = valid;
    dut->s_adc_overrange = overrange;

    // Releases of slots whose time has come
    uint32_t release = 0;
    for (int s = 0; s < kSlots; ++s) {
      if (live && slot_busy_[s] && release_at_[s] == kp::Bench<Vdut>::cycle()) release |= 1u << s;
    }

    // Triggers: slot 0 first, slot 1 when slot 0 is held
    uint32_t trig = 0;
    for (int c = 0; c < kChannels; ++c) {
      const bool want = ((forced_triggers_ >> c) & 1u) ||
          (settings.trigger_per_mille > 0 && below(1000) < settings.trigger_per_mille);
      if (!live || !want) continue;
      int slot = -1;
      if (!slot_busy_[2 * c]) slot = 2 * c;
      else if (!slot_busy_[2 * c + 1]) slot = 2 * c + 1;
      if (slot < 0) continue;
      trig |= 1u << slot;
      slot_time_[slot] = random() & 0xFFFFFFFFFFFFull;
    }
    forced_triggers_ = 0;
    dut->slot_trigger = trig;
    dut->slot_release = release;
    put_times();

    // Selection takes, each a commit of CH_CTRL.CAPTURE
    uint16_t take = take_mask_;
    if (live && settings.take_per_mille > 0 && below(1000) < settings.take_per_mille) {
      const int c = static_cast<int>(below(kChannels));
      take |= static_cast<uint16_t>(1u << c);
      capture_mask_ = static_cast<uint16_t>(capture_mask_ ^ (chance(50) ? 1u << c : 0u));
    }
    const uint16_t capture = capture_mask_;
    take_mask_ = 0;
    dut->cfg_take = take;
    dut->cfg_capture = capture;

    // Trace sink
    dut->m_trc_ready = ready_now();

    if (before_edge) before_edge();

    dut->eval();
    const bool reg_done = dut->rst_n && reg_busy_ && dut->s_reg_ready;
    if (reg_done) {
      const bool error = dut->s_reg_error;
      check(error == model.refused(reg_write_, reg_addr_, reg_wdata_),
            "access %s 0x%05x: error %d, expected %d", reg_write_ ? "write" : "read", reg_addr_,
            error, !error);
      if (!reg_write_) {
        uint32_t expected = model.read(reg_addr_);
        uint32_t seen = dut->s_reg_rdata;
        if (reg_addr_ == KP_WAVE_STATUS) {
          seen = static_cast<uint32_t>(__builtin_popcount(seen & 3u)) | (seen & ~3u);
          expected = static_cast<uint32_t>(model.busy());
        }
        check(seen == expected, "read 0x%05x: 0x%08x, expected 0x%08x", reg_addr_, seen, expected);
      }
      reg_result_ = dut->s_reg_rdata;
      reg_error_ = error;
      in.reg_write = reg_write_;
      in.reg_addr = reg_addr_;
      in.reg_wdata = reg_wdata_;
    }

    bool last_taken = false;
    if (dut->rst_n) last_taken = sink();
    in.last_beat_taken = last_taken;
    in.slot_trigger = trig;
    in.slot_time = slot_time_;
    in.cfg_take = take;
    in.cfg_capture = capture;

    tick();
    if (!dut->rst_n) check(!dut->m_trc_valid && !dut->s_reg_ready, "trace or register port active in reset");

    if (reg_done) {
      reg_busy_ = false;
      dut->s_reg_valid = 0;
    }
    if (!dut->rst_n) return;
    model.step(in);

    // Slot bookkeeping after the edge
    for (int s = 0; s < kSlots; ++s) {
      if ((release >> s) & 1u) {
        slot_busy_[s] = false;
        slot_trigger_edge_[s] = -1;
        model.forget(s);
      }
      if ((trig >> s) & 1u) {
        slot_busy_[s] = true;
        slot_trigger_edge_[s] = model.edge() - 1;
        const uint64_t span = settings.release_max - settings.release_min + 1;
        release_at_[s] = kp::Bench<Vdut>::cycle() + settings.release_min + below(span);
      }
    }
    check_captured();
  }

 private:
  uint32_t access(bool write, uint32_t addr, uint32_t data, bool expect_error) {
    start_access(write, addr, data);
    int guard = 0;
    while (reg_busy_) {
      step();
      if (++guard > 20) fatal("register access 0x%05x never completed", addr);
    }
    check(reg_error_ == expect_error, "access 0x%05x: error %d, the test expected %d", addr,
          reg_error_, expect_error);
    return reg_result_;
  }

  bool ready_now() {
    switch (settings.ready) {
      case Ready::kAlways: return true;
      case Ready::kHalf: return chance(50);
      case Ready::kLongRuns:
        if (ready_left_ == 0) {
          ready_state_ = !ready_state_;
          ready_left_ = ready_state_ ? 1 + below(60) : 1 + below(900);
        }
        --ready_left_;
        return ready_state_;
    }
    return true;
  }

  void put_times() {
    kp::Bits bits(kSlots * 48 / 32, 0);
    for (int s = 0; s < kSlots; ++s) {
      for (int b = 0; b < 48; ++b) {
        if ((slot_time_[s] >> b) & 1u) {
          const int bit = 48 * s + b;
          bits[bit / 32] |= 1u << (bit % 32);
        }
      }
    }
    kp::put(dut->slot_time, bits);
  }

  // Takes the beat of this edge, if any, and checks a whole trace at its end
  bool sink() {
    const bool valid = dut->m_trc_valid;
    const bool ready = dut->m_trc_ready;
    const kp::Bits data = kp::get(dut->m_trc_data, 128);
    const bool last = dut->m_trc_last;
    if (offered_) {
      check(valid, "trace beat withdrawn before it was taken");
      check(valid && data == offered_data_ && last == offered_last_, "trace beat changed while waiting");
    }
    offered_ = valid && !ready;
    offered_data_ = data;
    offered_last_ = last;
    if (valid && !ready) ++stats.stalled_beats;
    if (!(valid && ready)) return false;

    if (partial_.empty()) first_edge_ = model.edge();
    partial_.push_back({data[0], data[1], data[2], data[3]});
    if (!last) return false;

    Trace trace;
    if (!model.next_trace(trace)) {
      check(false, "trace sent with none expected");
      partial_.clear();
      return true;
    }
    const auto expected = trace.beats();
    check(partial_.size() == expected.size(), "trace %u: %zu beats, expected %zu", trace.sequence,
          partial_.size(), expected.size());
    for (size_t i = 0; i < std::min(partial_.size(), expected.size()); ++i) {
      if (partial_[i] != expected[i]) {
        check(false, "trace %u beat %zu: %08x%08x%08x%08x, expected %08x%08x%08x%08x",
              trace.sequence, i, partial_[i][3], partial_[i][2], partial_[i][1], partial_[i][0],
              expected[i][3], expected[i][2], expected[i][1], expected[i][0]);
        break;
      }
    }
    check(first_edge_ >= trace.end_edge + 4,
          "trace %u sent from edge %" PRId64 ", before four edges after its capture end at %" PRId64,
          trace.sequence, first_edge_, trace.end_edge);
    const int64_t beats = static_cast<int64_t>(expected.size());
    check(model.edge() >= trace.end_edge + 2 * beats + 2,
          "trace %u ended at edge %" PRId64 ", before %" PRId64 " beats could leave the engine",
          trace.sequence, model.edge(), beats);
    if (model.edge() == trace.end_edge + 2 * beats + 2 && first_edge_ == trace.end_edge + 4) {
      ++stats.fastest_traces;
    }
    ++stats.traces;
    stats.shapes.push_back({trace.length, trace.pre});
    for (int k = 0; k < trace.length; ++k) {
      if (!(trace.samples[k] & 0x8000u)) ++stats.gap_samples_in_traces;
      if (trace.trigger - trace.pre + k < 0) ++stats.pre_reset_samples;
    }
    partial_.clear();
    return true;
  }

  void check_captured() {
    const uint32_t valid = dut->capture_valid;
    const uint32_t captured = dut->captured;
    for (int s = 0; s < kSlots; ++s) {
      const bool v = (valid >> s) & 1u;
      const bool c = (captured >> s) & 1u;
      if (!slot_busy_[s]) {
        check(!v, "slot %d: capture valid while free", s);
        continue;
      }
      if (slot_trigger_edge_[s] == model.edge() - 1) {
        check(!v, "slot %d: capture valid at its trigger edge", s);
        continue;
      }
      const int expected = model.decided(s);
      check(v, "slot %d: capture not valid after the decision edge", s);
      check(c == (expected == 1), "slot %d: captured %d, expected %d", s, c, expected);
    }
    stats.skipped = model.skipped();
  }

  std::array<uint64_t, kSlots> slot_time_{};
  std::array<bool, kSlots> slot_busy_{};
  std::array<int64_t, kSlots> slot_trigger_edge_{};
  std::array<uint64_t, kSlots> release_at_{};
  std::array<int, kChannels> gap_left_{};
  uint32_t forced_triggers_ = 0;
  uint16_t take_mask_ = 0;
  uint16_t capture_mask_ = 0;

  bool reg_busy_ = false;
  bool reg_write_ = false;
  uint32_t reg_addr_ = 0;
  uint32_t reg_wdata_ = 0;
  uint32_t reg_result_ = 0;
  bool reg_error_ = false;

  bool ready_state_ = true;
  uint64_t ready_left_ = 0;
  bool offered_ = false;
  kp::Bits offered_data_;
  bool offered_last_ = false;
  int64_t first_edge_ = 0;
  std::vector<Beat> partial_;
};

}  // namespace wave
