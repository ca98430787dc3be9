// Testbench of kp_dma: AXI host memory, stream sources, host software and the
// reference of the two rings
#pragma once

#include <array>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <vector>

#include "../../../include/kp_regs.h"
#include "Vdut.h"
#include "kp_tb.h"

namespace dma {

using Slot = std::array<uint32_t, 8>;
using Beat = std::array<uint32_t, 4>;

constexpr int kRecord = 0;
constexpr int kTrace = 1;
constexpr int kRings = 2;
constexpr uint32_t kSlotBytes = 32;
constexpr uint32_t kSegmentBytes = 256;
constexpr uint32_t kMaxSize = 16u << 20;
constexpr int kMaxBursts = 8;
constexpr int kRespOkay = 0;
constexpr int kRespSlverr = 2;
constexpr int kRespDecerr = 3;

inline uint32_t ring_reg(int ring, uint32_t reg) {
  return KP_RING_ADDR(ring == kRecord ? KP_RING_RECORD : KP_RING_TRACE, reg);
}

// Item outcomes
enum Mode { kAccept, kFull, kDisabled, kError };

// ---------------------------------------------------------------------------
// Reference of the rings, from the Host rings and Ring registers sections

struct RefSlot {
  Slot data{};
  bool end = true;
  uint64_t staged = 0;
  uint32_t offset = 0;
  uint64_t item = 0;
  bool cut = false;
};

struct RefBurst {
  int ring = 0;
  uint64_t addr = 0;
  std::vector<RefSlot> slots;
  int items = 0;
  uint64_t take_edge = 0;
  bool aw_done = false;
  uint64_t aw_edge = 0;
  int beats_sent = 0;
};
using BurstPtr = std::shared_ptr<RefBurst>;

struct RefRing {
  uint64_t base = 0;
  uint32_t size = 0;
  uint32_t head = 0;
  uint32_t tail = 0;
  uint32_t write = 0;
  bool enable = false;
  bool stopped = false;
  bool full_flag = false;
  uint32_t flush = 256;
  uint32_t threshold = 0;
  uint64_t err_addr = 0;
  uint32_t err_resp = 0;
  uint64_t written = 0;
  uint64_t drop_full = 0;
  uint64_t drop_error = 0;
  uint64_t drop_disabled = 0;
  uint64_t offered = 0;
  uint64_t errors = 0;
  Mode mode = kAccept;
  std::deque<RefSlot> unissued;
  std::deque<BurstPtr> inflight;
  std::deque<RefSlot> host;

  // The item being offered, and for one that spans slots, where it started
  uint64_t item = 0;
  bool open = false;
  uint32_t open_offset = 0;
  uint64_t head_item = 0;
  uint64_t cuts_written = 0;
  uint64_t cuts_full = 0;

  // End of the last item that ends in the bursts taken so far, and the item
  // after it when a burst has taken some of its slots but not its last one
  uint32_t taken_end = 0;
  bool split = false;
  uint64_t split_item = 0;

  uint32_t used() const { return size == 0 ? 0 : (write + size - tail) % size; }
  bool fits(uint32_t slots) const {
    return size != 0 && used() + kSlotBytes * slots + kSlotBytes <= size;
  }
  uint64_t unissued_items() const {
    uint64_t count = 0;
    for (const auto& slot : unissued) count += slot.end ? 1 : 0;
    return count;
  }
  bool idle() const { return unissued.empty() && inflight.empty(); }
  uint32_t level() const { return size == 0 ? 0 : (head + size - tail) % size; }
  bool threshold_hit() const { return threshold != 0 && level() >= threshold; }
  uint64_t drops() const { return drop_full + drop_error + drop_disabled; }

  // The slots of a cut item that bursts took never count as host data
  void cut_taken(uint64_t cut_item) {
    for (auto& burst : inflight) {
      for (auto& slot : burst->slots) {
        if (slot.item == cut_item) slot.cut = true;
      }
    }
    for (auto it = host.begin(); it != host.end();) {
      it = it->item == cut_item ? host.erase(it) : it + 1;
    }
    if (split && split_item == cut_item) split = false;
  }

  // Cuts the open item, and the next item is written from its first slot
  void cut_open() {
    cut_taken(item);
    while (!unissued.empty() && unissued.back().item == item) unissued.pop_back();
    write = open_offset;
    open = false;
  }

  // Staged slots that are not in a burst go back, and writing goes back to
  // the end of the last item that ends in a burst. An item that a burst
  // split is cut, and so is the rest of the item still arriving, with the
  // outcome given.
  uint64_t roll_back(Mode outcome) {
    const uint64_t items = unissued_items();
    if (split) {
      cut_taken(split_item);
      ++cuts_written;
    }
    write = taken_end;
    unissued.clear();
    if (open) mode = outcome;
    open = false;
    return items;
  }

  void restart_at(uint32_t offset) {
    write = offset;
    taken_end = offset;
    split = false;
  }

  void zero() {
    head = 0;
    tail = 0;
    restart_at(0);
    host.clear();
  }
};

// ---------------------------------------------------------------------------
// Signals of one cycle, sampled before the edge

struct Sample {
  bool rst_n = false;
  bool rec_fire = false;
  Slot rec_data{};
  bool trc_fire = false;
  Beat trc_data{};
  bool trc_last = false;
  bool reg_done = false;
  bool reg_write = false;
  uint32_t reg_addr = 0;
  uint32_t reg_wdata = 0;
  uint32_t reg_rdata = 0;
  bool reg_error = false;
  bool awvalid = false;
  bool awready = false;
  int awid = 0;
  uint64_t awaddr = 0;
  int awlen = 0;
  bool wvalid = false;
  bool bready = false;
  bool wfire = false;
  Beat wdata{};
  bool wlast = false;
  bool bfire = false;
  int bid = 0;
  int bresp = 0;
  uint32_t irq = 0;
  bool rec_ready = false;
  bool trc_ready = false;
};

// ---------------------------------------------------------------------------
// AXI ready patterns

struct ReadyPattern {
  enum Kind { kAlways, kNever, kHalf, kLongRuns, kShortRuns };
  Kind kind = kAlways;
  bool value = true;
  uint64_t left = 0;

  template <typename B>
  bool next(B& bench) {
    switch (kind) {
      case kAlways:
        return true;
      case kNever:
        return false;
      case kHalf:
        return bench.chance(50);
      case kLongRuns:
      case kShortRuns:
        if (left == 0) {
          value = !value;
          left = 1 + bench.below(kind == kLongRuns ? 1000 : 24);
        }
        --left;
        return value;
    }
    return true;
  }
};

class Testbench {
 public:
  using Bench = kp::Bench<Vdut>;

  struct RegResult {
    uint32_t rdata = 0;
    bool error = false;
  };
  using RegCallback = std::function<void(const RegResult&)>;

  // Knobs of a scenario
  ReadyPattern aw_pattern;
  ReadyPattern w_pattern;
  bool w_follows_aw = false;
  uint64_t b_delay_max = 4;
  unsigned error_percent = 0;
  unsigned stray_percent = 0;
  unsigned rec_percent = 50;
  unsigned trc_percent = 0;
  uint32_t trc_samples_max = 100;
  unsigned trc_overlong_percent = 0;
  bool consume = true;
  uint64_t consume_gap_max = 200;
  bool consume_all = true;
  bool sources_on = true;
  bool hold_responses = false;
  bool check_traces = false;
  bool trc_paused = false;

  Testbench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : bench_(argc, argv, name, max_cycles) {
    dut_ = bench_.dut.get();
    clear_inputs();
  }

  Bench& bench() { return bench_; }
  RefRing& ref(int ring) { return rings_[ring]; }
  uint64_t cycle() const { return bench_.cycle(); }
  uint64_t protocol_errors() const { return protocol_errors_; }
  uint64_t error_pulses(int ring) const { return error_pulses_[ring]; }
  uint64_t drop_pulses() const { return drop_pulses_; }
  uint64_t host_traces() const { return host_traces_; }

  // Coverage of a run, for the scenario's own checks
  struct Stats {
    uint64_t bursts = 0;
    uint64_t partial_bursts = 0;
    uint64_t wraps = 0;
    size_t max_inflight = 0;
    uint64_t flush_latency_min = UINT64_MAX;
    uint64_t flush_latency_max = 0;
    size_t later_bursts_at_error = 0;
    uint64_t tail_head_races = 0;
  };
  const Stats& stats(int ring) const { return stats_[ring]; }
  void clear_stats() {
    for (auto& entry : stats_) entry = Stats();
  }

  // The scenario's claim about its own coverage
  void require(bool condition, const char* what) { bench_.check(condition, "not covered: %s", what); }

  void print_summary() {
    for (int ring = 0; ring < kRings; ++ring) {
      const RefRing& r = rings_[ring];
      std::printf("%s ring: offered %" PRIu64 ", written %" PRIu64 ", full %" PRIu64
                  ", error %" PRIu64 ", disabled %" PRIu64 ", bursts %" PRIu64 " (%" PRIu64
                  " partial), wraps %" PRIu64 ", most in flight %zu\n",
                  ring == kRecord ? "record" : "trace", r.offered, r.written, r.drop_full,
                  r.drop_error, r.drop_disabled, stats_[ring].bursts,
                  stats_[ring].partial_bursts, stats_[ring].wraps, stats_[ring].max_inflight);
    }
    std::printf("protocol errors %" PRIu64 "\n", protocol_errors_);
  }

  // ----- scheduling

  void step() {
    drive();
    bench_.settle();
    const Sample sample = sample_now();
    bench_.tick();
    update(sample);
  }

  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; ++i) step();
  }

  bool run_until(const std::function<bool()>& done, uint64_t limit) {
    for (uint64_t i = 0; i < limit; ++i) {
      if (done()) return true;
      step();
    }
    return done();
  }

  // The AXI slave is reset with the block unless the test resets the block
  // alone, as software may once both rings are idle
  void reset(uint64_t cycles = 4, bool slave_too = true) {
    reset_slave_ = slave_too;
    rst_n_ = false;
    run(cycles);
    rst_n_ = true;
  }

  // ----- register access

  void reg_async(bool write, uint32_t addr, uint32_t wdata, RegCallback done) {
    reg_queue_.push_back({write, addr, wdata, std::move(done)});
  }

  RegResult reg(bool write, uint32_t addr, uint32_t wdata = 0) {
    bool finished = false;
    RegResult result;
    reg_async(write, addr, wdata, [&](const RegResult& r) {
      result = r;
      finished = true;
    });
    if (!run_until([&] { return finished; }, 100000)) bench_.fatal("register access stuck");
    return result;
  }

  uint32_t read(uint32_t addr) { return reg(false, addr).rdata; }
  bool write(uint32_t addr, uint32_t value) { return !reg(true, addr, value).error; }

  // Programs and enables a ring with the host at the start
  void setup_ring(int ring, uint64_t base, uint32_t size, uint32_t flush = 64,
                  uint32_t threshold = 0) {
    expect_write(ring_reg(ring, KP_RING_BASE_LO), static_cast<uint32_t>(base), true);
    expect_write(ring_reg(ring, KP_RING_BASE_HI), static_cast<uint32_t>(base >> 32), true);
    expect_write(ring_reg(ring, KP_RING_SIZE), size, true);
    expect_write(ring_reg(ring, KP_RING_FLUSH_TIMEOUT), flush, true);
    expect_write(ring_reg(ring, KP_RING_IRQ_THRESHOLD), threshold, true);
    expect_write(ring_reg(ring, KP_RING_CTRL), KP_RING_CTRL_ENABLE, true);
  }

  void expect_write(uint32_t addr, uint32_t value, bool accepted) {
    const RegResult result = reg(true, addr, value);
    bench_.check(result.error != accepted, "write 0x%05x = 0x%08x %s, expected %s", addr, value,
                 result.error ? "refused" : "accepted", accepted ? "accepted" : "refused");
  }

  void expect_read(uint32_t addr, uint32_t expected, const char* what) {
    const uint32_t value = read(addr);
    bench_.check(value == expected, "%s (0x%05x) reads 0x%08x, expected 0x%08x", what, addr, value,
                 expected);
  }

  // ----- draining and final checks

  bool sources_idle() const { return !rec_valid_ && trace_beats_.empty(); }
  bool traces_sent() const { return trace_beats_.empty(); }

  // Stops the sources and waits until both rings are idle and the host has
  // taken everything written. The sources stay off.
  void drain(uint64_t limit = 200000) {
    const bool was_consuming = consume;
    sources_on = false;
    bool ok = run_until(
        [&] {
          return sources_idle() && rings_[0].idle() && rings_[1].idle() && slave_idle();
        },
        limit);
    bench_.check(ok, "rings did not drain");
    consume = false;
    ok = run_until([&] { return !consumer_busy_[0] && !consumer_busy_[1] && reg_queue_.empty() &&
                                !reg_active_; },
                   100000);
    bench_.check(ok, "host software did not stop");
    run(8);
    for (int ring = 0; ring < kRings; ++ring) {
      if (consume_all) consume_now(ring);
    }
    consume = was_consuming;
  }

  // Pauses the host software until its access in progress ends
  void pause_host() {
    consume = false;
    const bool ok = run_until([&] { return !consumer_busy_[0] && !consumer_busy_[1]; }, 100000);
    bench_.check(ok, "host software did not stop");
  }

  // Compares every register of a quiet ring with the reference
  void check_ring(int ring) {
    RefRing& r = rings_[ring];
    run(4);
    const char* name = ring == kRecord ? "record" : "trace";
    char what[64];
    auto label = [&](const char* reg) {
      std::snprintf(what, sizeof what, "%s %s", name, reg);
      return what;
    };
    expect_read(ring_reg(ring, KP_RING_HEAD), r.head, label("HEAD"));
    expect_read(ring_reg(ring, KP_RING_TAIL), r.tail, label("TAIL"));
    expect_read(ring_reg(ring, KP_RING_CTRL), r.enable ? 1u : 0u, label("RING_CTRL"));
    const uint32_t status = (r.idle() ? KP_RING_STATUS_IDLE : 0u) |
                            (r.stopped ? KP_RING_STATUS_STOPPED : 0u) |
                            (r.full_flag ? KP_RING_STATUS_FULL : 0u) |
                            (static_cast<uint32_t>(r.inflight.size()) << 4);
    expect_read(ring_reg(ring, KP_RING_STATUS), status, label("RING_STATUS"));
    expect_read(ring_reg(ring, KP_RING_WRITTEN), saturate(r.written), label("WRITTEN"));
    expect_read(ring_reg(ring, KP_RING_DROP_FULL), saturate(r.drop_full), label("DROP_FULL"));
    expect_read(ring_reg(ring, KP_RING_DROP_ERROR), saturate(r.drop_error), label("DROP_ERROR"));
    expect_read(ring_reg(ring, KP_RING_DROP_DISABLED), saturate(r.drop_disabled),
                label("DROP_DISABLED"));
    if (r.errors != 0) {
      expect_read(ring_reg(ring, KP_RING_ERR_ADDR_LO), static_cast<uint32_t>(r.err_addr),
                  label("ERR_ADDR_LO"));
      expect_read(ring_reg(ring, KP_RING_ERR_ADDR_HI),
                  static_cast<uint32_t>(r.err_addr >> 32) | (r.err_resp << 16),
                  label("ERR_ADDR_HI"));
    }
    bench_.check(r.written + r.drops() == r.offered,
                 "%s ring: written %" PRIu64 " + drops %" PRIu64 " != offered %" PRIu64, name,
                 r.written, r.drops(), r.offered);
    bench_.check(r.host.empty(), "%s ring: %zu written slots never reached the host", name,
                 r.host.size());
    const uint32_t threshold_bit = ring == kRecord ? 0u : 2u;
    bench_.check(((irq_ >> threshold_bit) & 1u) == (r.threshold_hit() ? 1u : 0u),
                 "%s threshold interrupt %u, expected %u", name, (irq_ >> threshold_bit) & 1u,
                 r.threshold_hit() ? 1u : 0u);
    bench_.check(error_pulses_[ring] == r.errors,
                 "%s error interrupt pulsed %" PRIu64 " times, expected %" PRIu64, name,
                 error_pulses_[ring], r.errors);
  }

  void check_all() {
    print_summary();
    check_ring(kRecord);
    check_ring(kTrace);
    expect_read(KP_DMA_PROTOCOL_ERRORS, saturate(protocol_errors_), "DMA_PROTOCOL_ERRORS");
    const uint64_t drops = rings_[0].drops() + rings_[1].drops();
    bench_.check((drops == 0) == (drop_pulses_ == 0),
                 "ring drop interrupt pulsed %" PRIu64 " times for %" PRIu64 " drops",
                 drop_pulses_, drops);
  }

  int finish() {
    return bench_.finish();
  }

  // Host software reads HEAD, checks the new data and moves TAIL
  void consume_now(int ring) {
    const uint32_t head = read(ring_reg(ring, KP_RING_HEAD));
    take_host_data(ring, head);
    if (rings_[ring].tail != head) expect_write(ring_reg(ring, KP_RING_TAIL), head, true);
  }

  // Queues one trace of the given length behind the beats still to send
  void send_trace(uint32_t samples) { build_trace(samples); }

  // ----- stray responses

  void inject_stray(int id) { stray_queue_.push_back(id); }

  bool slave_idle() const {
    if (b_active_ || !aw_queue_.empty() || !w_beats_.empty()) return false;
    for (const auto& queue : b_queues_) {
      if (!queue.empty()) return false;
    }
    return true;
  }

  // Next error response: ring, then response code
  void inject_error(int ring, int resp) { forced_errors_.push_back({ring, resp}); }

 private:
  struct RegOp {
    bool write;
    uint32_t addr;
    uint32_t wdata;
    RegCallback done;
  };
  struct PendingB {
    int id;
    int resp;
    uint64_t ready_at;
  };
  struct SlaveAw {
    int id;
    uint64_t addr;
    int len;
  };
  struct Events {
    bool valid = false;
    uint64_t edge = 0;
    Sample sample;
    RegCallback reg_done;
    uint32_t trace_slots = 0;
    bool trace_slot = false;
    bool trace_start = false;
    bool trace_end = false;
    Slot trace_data{};
  };

  static uint32_t saturate(uint64_t value) {
    return value > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(value);
  }

  void clear_inputs() {
    dut_->rst_n = 0;
    dut_->s_rec_valid = 0;
    dut_->s_trc_valid = 0;
    dut_->s_trc_last = 0;
    dut_->s_reg_valid = 0;
    dut_->s_reg_write = 0;
    dut_->s_reg_addr = 0;
    dut_->s_reg_wdata = 0;
    dut_->m_axi_awready = 0;
    dut_->m_axi_wready = 0;
    dut_->m_axi_bvalid = 0;
    dut_->m_axi_bid = 0;
    dut_->m_axi_bresp = 0;
  }

  // ----- drivers, set before the edge

  void drive() {
    dut_->rst_n = rst_n_ ? 1 : 0;

    // Records hold until taken
    if (!rec_valid_ && sources_on && rst_n_ && bench_.chance(rec_percent)) {
      for (auto& word : rec_data_) word = static_cast<uint32_t>(bench_.random());
      rec_data_[0] = 0x52000000u | (rec_sequence_++ & 0xFFFFFFu);
      rec_valid_ = true;
    }
    dut_->s_rec_valid = rec_valid_ ? 1 : 0;
    for (int i = 0; i < 8; ++i) dut_->s_rec_data[i] = rec_data_[i];

    // Traces: header, then packed samples
    if (trace_beats_.empty() && sources_on && rst_n_ && trc_percent != 0 &&
        bench_.chance(trc_percent)) {
      make_trace();
    }
    if (!trc_valid_ && !trace_beats_.empty() && !trc_paused && bench_.chance(70)) {
      trc_valid_ = true;
    }
    dut_->s_trc_valid = trc_valid_ ? 1 : 0;
    if (!trace_beats_.empty()) {
      for (int i = 0; i < 4; ++i) dut_->s_trc_data[i] = trace_beats_.front()[i];
      dut_->s_trc_last = trace_beats_.size() == 1 ? 1 : 0;
    }

    // Register port
    if (!reg_active_ && !reg_queue_.empty() && rst_n_) {
      reg_current_ = std::move(reg_queue_.front());
      reg_queue_.pop_front();
      reg_active_ = true;
    }
    dut_->s_reg_valid = reg_active_ ? 1 : 0;
    dut_->s_reg_write = reg_active_ && reg_current_.write ? 1 : 0;
    dut_->s_reg_addr = reg_active_ ? reg_current_.addr : 0;
    dut_->s_reg_wdata = reg_active_ ? reg_current_.wdata : 0;

    // Host software
    if (consume && rst_n_) {
      for (int ring = 0; ring < kRings; ++ring) {
        if (!consumer_busy_[ring] && cycle() >= consume_at_[ring]) start_consume(ring);
      }
    }

    // AXI slave
    const bool aw_ready = aw_pattern.next(bench_);
    const bool w_ready = w_follows_aw ? aw_ready : w_pattern.next(bench_);
    dut_->m_axi_awready = rst_n_ && aw_ready ? 1 : 0;
    dut_->m_axi_wready = rst_n_ && w_ready ? 1 : 0;
    if (!b_active_ && rst_n_) pick_response();
    dut_->m_axi_bvalid = b_active_ ? 1 : 0;
    dut_->m_axi_bid = static_cast<uint8_t>(b_current_.id);
    dut_->m_axi_bresp = static_cast<uint8_t>(b_current_.resp);
  }

  void make_trace() {
    const uint32_t samples =
        bench_.chance(10) ? static_cast<uint32_t>(bench_.below(1025))
                          : static_cast<uint32_t>(bench_.below(trc_samples_max + 1));
    build_trace(samples);
  }

  void build_trace(uint32_t samples) {
    const size_t first = trace_beats_.size();
    Beat header{};
    header[0] = static_cast<uint32_t>(bench_.random());
    header[1] = (static_cast<uint32_t>(bench_.below(16)) << 16) |
                static_cast<uint32_t>(bench_.below(0x10000));
    header[2] = samples | (static_cast<uint32_t>(bench_.below(65)) << 16);
    header[3] = trace_sequence_++ & 0xFFFFu;
    trace_beats_.push_back(header);
    trace_beats_.push_back(Beat{});
    const uint32_t data_beats = 2 * ((samples + 15) / 16);
    for (uint32_t beat = 0; beat < data_beats; ++beat) {
      Beat value{};
      for (uint32_t word = 0; word < 4; ++word) {
        for (uint32_t half = 0; half < 2; ++half) {
          const uint32_t index = beat * 8 + word * 2 + half;
          const uint32_t sample =
              index < samples ? static_cast<uint32_t>(bench_.below(0x10000)) : 0u;
          value[word] |= sample << (16 * half);
        }
      }
      trace_beats_.push_back(value);
    }
    sent_traces_[header[3]].assign(trace_beats_.begin() + static_cast<std::ptrdiff_t>(first),
                                   trace_beats_.end());
    // A faulty source may send more slots than its header counts
    if (trc_overlong_percent != 0 && bench_.chance(trc_overlong_percent)) {
      const uint64_t extra = 2 * (1 + bench_.below(4));
      for (uint64_t beat = 0; beat < extra; ++beat) {
        Beat value{};
        for (auto& word : value) word = static_cast<uint32_t>(bench_.random());
        trace_beats_.push_back(value);
      }
    }
  }

  void pick_response() {
    if (!stray_queue_.empty()) {
      const int id = stray_queue_.front();
      if (id >= kRings || outstanding_[id] == 0) {
        stray_queue_.pop_front();
        b_current_ = {id, kRespOkay, 0};
        b_active_ = true;
        b_stray_ = true;
        return;
      }
    }
    if (stray_percent != 0 && bench_.chance(stray_percent)) {
      const int id = static_cast<int>(bench_.below(16));
      if (id >= kRings || outstanding_[id] == 0) {
        b_current_ = {id, static_cast<int>(bench_.below(4)), 0};
        b_active_ = true;
        b_stray_ = true;
        return;
      }
    }
    // Responses are reordered across IDs and kept in order within one
    if (hold_responses) return;
    int ready[kRings];
    int count = 0;
    for (int id = 0; id < kRings; ++id) {
      if (!b_queues_[id].empty() && b_queues_[id].front().ready_at <= cycle()) ready[count++] = id;
    }
    if (count == 0) return;
    const int id = ready[bench_.below(static_cast<uint64_t>(count))];
    b_current_ = b_queues_[id].front();
    b_queues_[id].pop_front();
    b_active_ = true;
    b_stray_ = false;
  }

  void start_consume(int ring) {
    consumer_busy_[ring] = true;
    reg_async(false, ring_reg(ring, KP_RING_HEAD), 0, [this, ring](const RegResult& head) {
      take_host_data(ring, head.rdata);
      RefRing& r = rings_[ring];
      uint32_t new_tail = head.rdata;
      // Sometimes only part of the new data is taken
      if (r.size != 0 && head.rdata < r.size && bench_.chance(30)) {
        const uint32_t available = (head.rdata + r.size - r.tail) % r.size / kSlotBytes;
        if (available > 1) {
          new_tail = (r.tail + kSlotBytes * static_cast<uint32_t>(bench_.below(available))) %
                     r.size;
        }
      }
      if (new_tail == r.tail) {
        finish_consume(ring);
        return;
      }
      reg_async(true, ring_reg(ring, KP_RING_TAIL), new_tail, [this, ring](const RegResult& w) {
        bench_.check(!w.error, "TAIL write refused");
        finish_consume(ring);
      });
    });
  }

  void finish_consume(int ring) {
    consumer_busy_[ring] = false;
    consume_at_[ring] = cycle() + 1 + bench_.below(consume_gap_max);
  }

  Beat host_beat(uint64_t addr) const {
    const auto found = memory_.find(addr);
    return found == memory_.end() ? Beat{} : found->second;
  }

  // Walks the host's new trace data as the host would, header by header. Each
  // trace must be one that was sent, whole and newer than the last, and the
  // head must fall between two traces.
  void check_host_traces(uint32_t from, uint32_t head) {
    const RefRing& r = rings_[kTrace];
    uint32_t offset = from;
    while (offset != head) {
      const Beat header = host_beat(r.base + offset);
      const uint32_t sequence = header[3] & 0xFFFFu;
      const uint32_t length = header[2] & 0xFFFu;
      const uint32_t slots = 1 + (length + 15) / 16;
      const uint32_t available = (head + r.size - offset) % r.size / kSlotBytes;
      if (slots > available) {
        bench_.check(false, "trace ring: HEAD 0x%x inside the trace at 0x%x (sequence %u, %u slots)",
                     head, offset, sequence, slots);
        return;
      }
      const auto sent = sent_traces_.find(sequence);
      if (sent == sent_traces_.end() || sent->second.size() != 2 * slots) {
        bench_.check(false, "trace ring: header at 0x%x (sequence %u, LENGTH %u) was never sent",
                     offset, sequence, length);
        return;
      }
      bench_.check(host_sequence_ < 0 || ((sequence - static_cast<uint32_t>(host_sequence_)) &
                                          0xFFFFu) - 1 < 0x7FFFu,
                   "trace ring: sequence %u at 0x%x after sequence %d", sequence, offset,
                   host_sequence_);
      host_sequence_ = static_cast<int>(sequence);
      for (uint32_t beat = 0; beat < 2 * slots; ++beat) {
        const uint32_t slot_offset = (offset + kSlotBytes * (beat / 2)) % r.size;
        const Beat value = host_beat(r.base + slot_offset + 16u * (beat % 2));
        if (value != sent->second[beat]) {
          bench_.check(false, "trace ring: trace %u beat %u at 0x%x differs from the one sent",
                       sequence, beat, slot_offset);
          break;
        }
      }
      ++host_traces_;
      offset = (offset + kSlotBytes * slots) % r.size;
    }
  }

  // Checks the host memory from the tail up to a head value read back
  void take_host_data(int ring, uint32_t head) {
    RefRing& r = rings_[ring];
    if (r.size == 0) return;
    bench_.check(head < r.size && head % kSlotBytes == 0, "ring %d: HEAD 0x%x outside the ring",
                 ring, head);
    if (ring == kTrace && check_traces) check_host_traces(host_read_[ring], head);
    // Slots up to the host's own read pointer were checked before
    uint32_t offset = host_read_[ring];
    while (offset != head) {
      if (r.host.empty()) {
        bench_.check(false, "ring %d: HEAD 0x%x beyond the written data at 0x%x", ring, head,
                     offset);
        return;
      }
      const RefSlot expected = r.host.front();
      r.host.pop_front();
      bench_.check(expected.offset == offset, "ring %d: host expects slot 0x%x, reference 0x%x",
                   ring, offset, expected.offset);
      const uint64_t addr = r.base + offset;
      for (int half = 0; half < 2; ++half) {
        const Beat value = host_beat(addr + 16u * static_cast<uint64_t>(half));
        for (int word = 0; word < 4; ++word) {
          if (value[word] != expected.data[half * 4 + word]) {
            bench_.check(false, "ring %d: memory at 0x%" PRIx64 " word %d is 0x%08x, expected 0x%08x",
                         ring, addr, half * 4 + word, value[word], expected.data[half * 4 + word]);
            break;
          }
        }
      }
      offset = (offset + kSlotBytes) % r.size;
    }
    host_read_[ring] = head;
  }

  Sample sample_now() const {
    Sample s;
    s.rst_n = rst_n_;
    s.rec_ready = dut_->s_rec_ready != 0;
    s.trc_ready = dut_->s_trc_ready != 0;
    s.rec_fire = dut_->s_rec_valid && dut_->s_rec_ready;
    for (int i = 0; i < 8; ++i) s.rec_data[i] = dut_->s_rec_data[i];
    s.trc_fire = dut_->s_trc_valid && dut_->s_trc_ready;
    for (int i = 0; i < 4; ++i) s.trc_data[i] = dut_->s_trc_data[i];
    s.trc_last = dut_->s_trc_last != 0;
    s.reg_done = dut_->s_reg_valid && dut_->s_reg_ready;
    s.reg_write = dut_->s_reg_write != 0;
    s.reg_addr = dut_->s_reg_addr;
    s.reg_wdata = dut_->s_reg_wdata;
    s.reg_rdata = dut_->s_reg_rdata;
    s.reg_error = dut_->s_reg_error != 0;
    s.awvalid = dut_->m_axi_awvalid != 0;
    s.awready = dut_->m_axi_awready != 0;
    s.awid = dut_->m_axi_awid;
    s.awaddr = dut_->m_axi_awaddr;
    s.awlen = dut_->m_axi_awlen;
    s.wvalid = dut_->m_axi_wvalid != 0;
    s.bready = dut_->m_axi_bready != 0;
    s.wfire = dut_->m_axi_wvalid && dut_->m_axi_wready;
    for (int i = 0; i < 4; ++i) s.wdata[i] = dut_->m_axi_wdata[i];
    s.wlast = dut_->m_axi_wlast != 0;
    s.bfire = dut_->m_axi_bvalid && dut_->m_axi_bready;
    s.bid = dut_->m_axi_bid;
    s.bresp = dut_->m_axi_bresp;
    s.irq = dut_->irq_event;
    return s;
  }

  // ----- after the edge

  void update(const Sample& s) {
    const uint64_t edge = cycle();

    if (!s.rst_n) {
      bench_.check(!s.awvalid && !s.wvalid && !s.bready,
                   "AXI valid or bready high in reset");
      bench_.check(!s.rec_ready && !s.trc_ready && !s.reg_done, "a port is ready in reset");
      reset_models();
      prev_ = s;
      return;
    }

    irq_ = s.irq;
    if (s.irq & 0x2u) ++error_pulses_[kRecord];
    if (s.irq & 0x8u) ++error_pulses_[kTrace];
    if (s.irq & 0x10u) ++drop_pulses_;

    Events now;
    now.valid = true;
    now.edge = edge;
    now.sample = s;

    // Record source
    if (s.rec_fire) rec_valid_ = false;

    // Trace source, paired into slots as the specification lays them out
    if (s.trc_fire) {
      trc_valid_ = false;
      trace_beats_.pop_front();
      if (!trace_half_) {
        trace_low_ = s.trc_data;
        trace_half_ = true;
        if (trace_start_) {
          trace_slots_ = 1 + (((trace_low_[2] & 0xFFFu) + 15) / 16);
        }
      } else {
        now.trace_slot = true;
        now.trace_start = trace_start_;
        now.trace_end = s.trc_last;
        now.trace_slots = trace_slots_;
        for (int i = 0; i < 4; ++i) {
          now.trace_data[i] = trace_low_[i];
          now.trace_data[4 + i] = s.trc_data[i];
        }
        trace_half_ = false;
        trace_start_ = s.trc_last;
      }
    }

    // Register port
    if (s.reg_done) {
      now.reg_done = std::move(reg_current_.done);
      reg_active_ = false;
    }

    // AXI slave
    if (s.awvalid && s.awready) {
      aw_queue_.push_back({s.awid, s.awaddr, s.awlen});
      if (s.awid < kRings) ++outstanding_[s.awid];
    }
    if (s.wfire) {
      w_beats_.push_back(s.wdata);
      if (s.wlast) complete_write();
    }
    if (s.bfire) {
      if (!b_stray_ && b_current_.id < kRings) --outstanding_[b_current_.id];
      b_active_ = false;
    }

    // The reference runs one edge behind, because a burst taken at an edge
    // shows on the address channel only after it
    const bool taken = s.awvalid && !(prev_.rst_n && prev_.awvalid && !prev_.awready);
    if (pending_.valid) process(pending_, taken, s);
    pending_ = std::move(now);
    prev_ = s;
  }

  void complete_write() {
    if (aw_queue_.empty()) {
      bench_.check(false, "write data without an address");
      w_beats_.clear();
      return;
    }
    const SlaveAw aw = aw_queue_.front();
    aw_queue_.pop_front();
    bench_.check(static_cast<int>(w_beats_.size()) == aw.len + 1,
                 "burst at 0x%" PRIx64 " has %zu beats, AWLEN %d", aw.addr, w_beats_.size(),
                 aw.len);
    int resp = kRespOkay;
    for (auto it = forced_errors_.begin(); it != forced_errors_.end(); ++it) {
      if (it->first == aw.id) {
        resp = it->second;
        forced_errors_.erase(it);
        break;
      }
    }
    if (resp == kRespOkay && error_percent != 0 && bench_.chance(error_percent)) {
      resp = bench_.chance(50) ? kRespSlverr : kRespDecerr;
    }
    // A burst that fails leaves memory alone
    if (resp == kRespOkay) {
      for (size_t beat = 0; beat < w_beats_.size(); ++beat) {
        memory_[aw.addr + 16u * beat] = w_beats_[beat];
      }
    }
    w_beats_.clear();
    const int id = aw.id < kRings ? aw.id : 0;
    b_queues_[id].push_back({aw.id, resp, cycle() + bench_.below(b_delay_max + 1)});
  }

  void reset_models() {
    for (int ring = 0; ring < kRings; ++ring) {
      rings_[ring] = RefRing();
      level_changed_[ring] = cycle();
      if (reset_slave_) outstanding_[ring] = 0;
      consumer_busy_[ring] = false;
      consume_at_[ring] = 0;
      host_read_[ring] = 0;
      error_pulses_[ring] = 0;
    }
    host_sequence_ = -1;
    drop_pulses_ = 0;
    protocol_errors_ = 0;
    worder_.clear();
    if (reset_slave_) {
      aw_queue_.clear();
      w_beats_.clear();
      for (auto& queue : b_queues_) queue.clear();
      b_active_ = false;
      forced_errors_.clear();
      stray_queue_.clear();
    }
    rec_valid_ = false;
    trace_beats_.clear();
    trc_valid_ = false;
    trace_half_ = false;
    trace_start_ = true;
    pending_ = Events();
    // A register access in flight is lost with the reset
    reg_active_ = false;
    reg_queue_.clear();
  }

  // ----- reference, one edge at a time

  void process(Events& ev, bool taken, const Sample& next) {
    const Sample& s = ev.sample;
    const uint64_t edge = ev.edge;

    // 1. A burst taken at this edge, from the state before it
    if (taken) take(edge, next.awid, next.awaddr, next.awlen);

    // 2. Items offered at this edge
    if (s.rec_fire) {
      RefSlot slot;
      slot.data = s.rec_data;
      offer(kRecord, slot, true, true, 1, edge);
    }
    if (ev.trace_slot) {
      RefSlot slot;
      slot.data = ev.trace_data;
      offer(kTrace, slot, ev.trace_start, ev.trace_end, ev.trace_slots, edge);
    }

    // 3. Register access completing at this edge
    if (s.reg_done && s.reg_write && s.bfire && (s.reg_addr & 0x3Cu) == KP_RING_TAIL &&
        s.bid == ((s.reg_addr & 0x40u) ? kTrace : kRecord)) {
      ++stats_[s.bid].tail_head_races;
    }
    if (s.reg_done) {
      register_access(s);
      if (ev.reg_done) ev.reg_done(RegResult{s.reg_rdata, s.reg_error});
    }

    // 4. Write response
    if (s.bfire) response(edge, s.bid, s.bresp);

    // 5. Address handshake, after the response: a response in the same cycle
    //    as its own address cannot belong to it
    if (s.awvalid && s.awready) {
      bool found = false;
      for (auto& burst : worder_) {
        if (!burst->aw_done) {
          burst->aw_done = true;
          burst->aw_edge = edge;
          found = true;
          break;
        }
      }
      bench_.check(found, "address handshake with no burst taken");
    }

    // 6. Write data against the burst at the head of address order
    if (s.wfire) write_beat(s);

    // The threshold interrupt is a level that follows head and tail within a
    // few cycles
    for (int ring = 0; ring < kRings; ++ring) {
      const RefRing& r = rings_[ring];
      const uint32_t state[3] = {r.head, r.tail, r.threshold};
      if (std::memcmp(state, level_state_[ring], sizeof state) != 0 || r.size == 0) {
        std::memcpy(level_state_[ring], state, sizeof state);
        level_changed_[ring] = edge;
      } else if (edge - level_changed_[ring] >= kLevelLag) {
        const bool level = (next.irq >> (ring == kRecord ? 0 : 2)) & 1u;
        bench_.check(level == r.threshold_hit(),
                     "ring %d threshold interrupt %d with head 0x%x, tail 0x%x, threshold 0x%x",
                     ring, level, r.head, r.tail, r.threshold);
      }
    }
  }

  static constexpr uint64_t kLevelLag = 5;

  void take(uint64_t edge, int id, uint64_t addr, int awlen) {
    if (id >= kRings) {
      bench_.check(false, "burst with AWID %d", id);
      return;
    }
    RefRing& r = rings_[id];
    bench_.check(r.enable, "ring %d took a burst while disabled", id);
    bench_.check(awlen % 2 == 1, "ring %d burst of %d beats is not whole slots", id, awlen + 1);
    const size_t slots = static_cast<size_t>(awlen + 1) / 2;
    if (r.unissued.empty()) {
      bench_.check(false, "ring %d burst at 0x%" PRIx64 " with nothing staged", id, addr);
      return;
    }
    const RefSlot& first = r.unissued.front();
    const uint64_t expected_addr = r.base + first.offset;
    bench_.check(addr == expected_addr, "ring %d burst at 0x%" PRIx64 ", expected 0x%" PRIx64, id,
                 addr, expected_addr);
    const size_t to_boundary = (kSegmentBytes - first.offset % kSegmentBytes) / kSlotBytes;
    const size_t expected_slots = std::min(to_boundary, r.unissued.size());
    bench_.check(slots == expected_slots, "ring %d burst at 0x%" PRIx64 " has %zu slots, expected %zu",
                 id, addr, slots, expected_slots);
    if (slots < to_boundary) {
      const uint64_t timeout = r.flush == 0 ? 1 : r.flush;
      bench_.check(edge - first.staged >= timeout,
                   "ring %d partial burst issued %" PRIu64 " cycles after its first slot, timeout %" PRIu64,
                   id, edge - first.staged, timeout);
    }
    auto burst = std::make_shared<RefBurst>();
    burst->ring = id;
    burst->addr = addr;
    burst->take_edge = edge;
    for (size_t i = 0; i < slots && !r.unissued.empty(); ++i) {
      const RefSlot& slot = r.unissued.front();
      burst->slots.push_back(slot);
      burst->items += slot.end ? 1 : 0;
      if (slot.end) r.taken_end = (slot.offset + kSlotBytes) % r.size;
      r.split = !slot.end;
      r.split_item = slot.item;
      r.unissued.pop_front();
    }
    r.inflight.push_back(burst);
    worder_.push_back(burst);
    ++stats_[id].bursts;
    if (slots < to_boundary) {
      ++stats_[id].partial_bursts;
      const uint64_t latency = edge - burst->slots.front().staged;
      stats_[id].flush_latency_min = std::min(stats_[id].flush_latency_min, latency);
      stats_[id].flush_latency_max = std::max(stats_[id].flush_latency_max, latency);
    }
    size_t total = rings_[0].inflight.size() + rings_[1].inflight.size();
    stats_[id].max_inflight = std::max(stats_[id].max_inflight, total);
    bench_.check(total <= kMaxBursts, "%zu bursts in flight", total);
  }

  void offer(int ring, RefSlot slot, bool start, bool end, uint32_t slots, uint64_t edge) {
    RefRing& r = rings_[ring];
    Mode mode;
    if (start) {
      ++r.offered;
      if (r.stopped) {
        mode = kError;
      } else if (!r.enable) {
        mode = kDisabled;
      } else if (!r.fits(slots)) {
        mode = kFull;
      } else {
        mode = kAccept;
      }
    } else {
      mode = r.mode;
      if (mode == kAccept) {
        if (r.stopped) {
          mode = kError;
        } else if (!r.enable) {
          mode = kDisabled;
        } else if (!r.fits(1)) {
          mode = kFull;
        }
      }
    }
    if (!start && r.mode == kAccept && mode == kFull && r.open) {
      r.cut_open();
      ++r.cuts_full;
    }
    r.mode = mode;
    if (start) ++r.item;
    if (start && mode == kAccept && !end) {
      r.open = true;
      r.open_offset = r.write;
    }
    if (mode == kAccept) {
      slot.end = end;
      slot.staged = edge;
      slot.item = r.item;
      slot.offset = r.write;
      r.write = (r.write + kSlotBytes) % r.size;
      r.unissued.push_back(slot);
    }
    if (end) {
      r.open = false;
      r.full_flag = mode == kFull;
      if (mode == kFull) ++r.drop_full;
      if (mode == kDisabled) ++r.drop_disabled;
      if (mode == kError) ++r.drop_error;
    }
  }

  void register_access(const Sample& s) {
    const uint32_t addr = s.reg_addr;
    const uint32_t value = s.reg_wdata;
    if (addr == KP_DMA_PROTOCOL_ERRORS || (addr & 0xFFF00u) != KP_DMA_BASE ||
        (addr & 0x80u) != 0) {
      bench_.check(!s.reg_error, "access to 0x%05x refused", addr);
      return;
    }
    if (!s.reg_write) {
      bench_.check(!s.reg_error, "read of 0x%05x refused", addr);
      return;
    }
    const int ring = (addr & 0x40u) ? kTrace : kRecord;
    RefRing& r = rings_[ring];
    const uint32_t reg = addr & 0x3Cu;
    bool refuse = false;
    switch (reg) {
      case KP_RING_BASE_LO:
      case KP_RING_BASE_HI:
      case KP_RING_SIZE: {
        refuse = r.enable || !r.idle();
        const uint32_t size = value & 0xFFFFFF00u;
        if (reg == KP_RING_SIZE && (size == 0 || size > kMaxSize)) refuse = true;
        if (refuse) break;
        if (reg == KP_RING_BASE_LO) r.base = (r.base & ~0xFFFFFFFFull) | (value & 0xFFFFFF00u);
        if (reg == KP_RING_BASE_HI) r.base = (r.base & 0xFFFFFFFFull) | (uint64_t(value & 0xFFu) << 32);
        if (reg == KP_RING_SIZE) r.size = size;
        r.zero();
        host_read_[ring] = 0;
        if (ring == kTrace) host_sequence_ = -1;
        break;
      }
      case KP_RING_TAIL:
        refuse = value % kSlotBytes != 0 || value >= r.size;
        if (!refuse) r.tail = value;
        break;
      case KP_RING_CTRL:
        if ((value & 1u) && !r.enable) {
          refuse = r.stopped && !r.inflight.empty();
          if (refuse) break;
          r.enable = true;
          if (r.stopped) {
            r.stopped = false;
            r.restart_at(r.head);
          }
        } else if (!(value & 1u) && r.enable) {
          r.enable = false;
          r.drop_disabled += r.roll_back(kDisabled);
        }
        break;
      case KP_RING_FLUSH_TIMEOUT:
        r.flush = value & 0xFFFFu;
        break;
      case KP_RING_IRQ_THRESHOLD:
        r.threshold = value & 0xFFFFFFu;
        break;
      default:
        break;
    }
    bench_.check(s.reg_error == refuse, "write 0x%05x = 0x%08x %s, reference %s", addr, value,
                 s.reg_error ? "refused" : "accepted", refuse ? "refuses" : "accepts");
  }

  void response(uint64_t edge, int id, int resp) {
    if (id >= kRings || rings_[id].inflight.empty() || !rings_[id].inflight.front()->aw_done ||
        rings_[id].inflight.front()->aw_edge >= edge) {
      ++protocol_errors_;
      return;
    }
    RefRing& r = rings_[id];
    BurstPtr burst = r.inflight.front();
    r.inflight.pop_front();
    bench_.check(burst->beats_sent == static_cast<int>(2 * burst->slots.size()),
                 "ring %d response before the burst's write data", id);
    if (r.stopped) {
      r.drop_error += burst->items;
    } else if ((resp & 2) == 0) {
      // The head moves to the end of the last whole item in the burst
      for (const auto& slot : burst->slots) {
        if (!slot.end) continue;
        const uint32_t head = (slot.offset + kSlotBytes) % r.size;
        if (head < r.head || head == 0) ++stats_[id].wraps;
        r.head = head;
        r.head_item = slot.item;
      }
      r.written += burst->items;
      for (const auto& slot : burst->slots) {
        if (!slot.cut) r.host.push_back(slot);
      }
    } else {
      r.enable = false;
      r.stopped = true;
      ++r.errors;
      stats_[id].later_bursts_at_error =
          std::max(stats_[id].later_bursts_at_error, r.inflight.size());
      r.err_addr = burst->addr;
      r.err_resp = static_cast<uint32_t>(resp);
      // Slots written after the last whole item are written over from the head
      for (auto it = r.host.begin(); it != r.host.end();) {
        it = it->item > r.head_item ? r.host.erase(it) : it + 1;
      }
      r.drop_error += burst->items + r.roll_back(kError);
    }
  }

  void write_beat(const Sample& s) {
    if (worder_.empty()) {
      bench_.check(false, "write data with no burst");
      return;
    }
    BurstPtr burst = worder_.front();
    const int beat = burst->beats_sent++;
    const int beats = static_cast<int>(2 * burst->slots.size());
    const RefSlot& slot = burst->slots[static_cast<size_t>(beat / 2)];
    for (int word = 0; word < 4; ++word) {
      const uint32_t expected = slot.data[(beat % 2) * 4 + word];
      if (s.wdata[word] != expected) {
        bench_.check(false, "ring %d burst 0x%" PRIx64 " beat %d word %d is 0x%08x, expected 0x%08x",
                     burst->ring, burst->addr, beat, word, s.wdata[word], expected);
        break;
      }
    }
    bench_.check(s.wlast == (beat == beats - 1), "wlast %d on beat %d of %d", s.wlast, beat,
                 beats);
    if (beat == beats - 1) worder_.pop_front();
  }

  Bench bench_;
  Vdut* dut_ = nullptr;
  bool rst_n_ = false;
  bool reset_slave_ = true;
  uint64_t level_changed_[kRings] = {0, 0};
  uint32_t level_state_[kRings][3] = {{0, 0, 0}, {0, 0, 0}};
  RefRing rings_[kRings];
  Stats stats_[kRings];
  std::deque<BurstPtr> worder_;
  uint64_t protocol_errors_ = 0;
  uint64_t error_pulses_[kRings] = {0, 0};
  uint64_t drop_pulses_ = 0;
  uint32_t irq_ = 0;
  Sample prev_;
  Events pending_;

  // Sources
  bool rec_valid_ = false;
  Slot rec_data_{};
  uint32_t rec_sequence_ = 0;
  std::deque<Beat> trace_beats_;
  bool trc_valid_ = false;
  uint32_t trace_sequence_ = 0;
  bool trace_half_ = false;
  bool trace_start_ = true;
  uint32_t trace_slots_ = 0;
  Beat trace_low_{};
  std::map<uint32_t, std::vector<Beat>> sent_traces_;
  int host_sequence_ = -1;
  uint64_t host_traces_ = 0;

  // Register port and host software
  std::deque<RegOp> reg_queue_;
  RegOp reg_current_{};
  bool reg_active_ = false;
  bool consumer_busy_[kRings] = {false, false};
  uint64_t consume_at_[kRings] = {0, 0};
  uint32_t host_read_[kRings] = {0, 0};

  // AXI slave
  std::deque<SlaveAw> aw_queue_;
  std::vector<Beat> w_beats_;
  std::map<uint64_t, Beat> memory_;
  std::deque<PendingB> b_queues_[kRings];
  PendingB b_current_{0, 0, 0};
  bool b_active_ = false;
  bool b_stray_ = false;
  int outstanding_[kRings] = {0, 0};
  std::deque<int> stray_queue_;
  std::deque<std::pair<int, int>> forced_errors_;
};

}  // namespace dma
