// Unit testbench of kp_rate, against the reference in rate_model.h
#include <deque>
#include <functional>
#include <string>
#include <vector>

#include "../../../include/kp_regs.h"
#include "Vdut.h"
#include "kp_tb.h"
#include "rate_model.h"

#ifndef TB_COUNT_W
#define TB_COUNT_W 32
#endif
#ifndef TB_TIME_W
#define TB_TIME_W 48
#endif

namespace {

using rate::EdgeInputs;
using rate::kChannels;
using rate::kClassCounts;
using rate::kReasons;
using rate::Visible;

constexpr uint64_t kMaxCycles = 4000000;
constexpr int kRecordWords = 8;

// Record fields, as the list-mode record places them
constexpr int kChannelLsb = 54;
constexpr int kClassLsb = 58;
constexpr int kVetoBit = 62;
constexpr int kReasonLsb = 208;
constexpr int kRecoveredBit = 236;
constexpr int kLedBit = 238;

// Traffic around the unit while a test runs
struct Traffic {
  unsigned live_percent = 70;
  unsigned valid_percent = 40;
  unsigned ready_percent = 70;
  unsigned veto_percent = 10;
  unsigned reason_percent = 20;
  unsigned recovered_percent = 25;
  unsigned led_percent = 15;
  unsigned rob_percent = 3;
  unsigned ring_percent = 3;
  unsigned pps_percent = 0;
  unsigned read_percent = 30;
};

struct Request {
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint64_t tag = 0;
};

class RateBench {
 public:
  RateBench(int argc, char** argv)
      : bench_(argc, argv, "kp_rate", kMaxCycles),
        dut_(*bench_.dut),
        model_(TB_COUNT_W, TB_TIME_W) {}

  int run() {
    return kp::run_tests(
        bench_,
        {
            {"random", [this] { test_random(); }},
            {"pps_phase", [this] { test_pps_phase(); }},
            {"back_to_back", [this] { test_back_to_back(); }},
            {"reset", [this] { test_reset(); }},
            {"alarm", [this] { test_alarm(); }},
            {"recovered", [this] { test_recovered(); }},
        },
        [this] { return ", " + std::to_string(reads_checked_) + " reads checked"; });
  }

 private:
  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  rate::Model model_;
  Traffic traffic_;
  bool in_reset_ = true;
  bool reset_seen_ = false;

  // Forced inputs of the coming edge, for directed tests
  bool force_handover_ = false;
  EdgeInputs forced_record_;
  bool force_pps_ = false;
  bool force_rob_ = false;
  uint32_t force_ring_ = 0;
  bool quiet_ = false;

  // Register port
  std::deque<Request> requests_;
  bool busy_ = false;
  Request current_;
  std::function<void(const Request&, uint32_t)> on_done_;
  uint64_t next_tag_ = 1;
  uint64_t reads_checked_ = 0;
  uint64_t irq_seen_ = 0;

  // ------------------------------------------------------------ stimulus

  void drive_record(const EdgeInputs& record, bool valid, bool ready) {
    kp::Bits data = bench_.random_bits(256);
    auto put_field = [&](int lsb, int width, uint32_t value) {
      for (int bit = 0; bit < width; ++bit) {
        const int position = lsb + bit;
        data[position / 32] &= ~(1u << (position % 32));
        data[position / 32] |= ((value >> bit) & 1u) << (position % 32);
      }
    };
    put_field(kChannelLsb, 4, static_cast<uint32_t>(record.channel));
    put_field(kClassLsb, 2, static_cast<uint32_t>(record.record_class));
    put_field(kVetoBit, 1, record.veto ? 1u : 0u);
    put_field(kReasonLsb, kReasons, record.reasons);
    put_field(kRecoveredBit, 1, record.recovered ? 1u : 0u);
    put_field(kLedBit, 1, record.led ? 1u : 0u);
    for (int word = 0; word < kRecordWords; ++word) dut_.rec_data[word] = data[word];
    dut_.rec_valid = valid;
    dut_.rec_ready = ready;
  }

  EdgeInputs random_record() {
    EdgeInputs record;
    record.channel = static_cast<int>(bench_.below(kChannels));
    record.record_class = static_cast<int>(bench_.below(4));
    record.veto = bench_.chance(traffic_.veto_percent);
    if (record.record_class == 3 || bench_.chance(traffic_.reason_percent)) {
      record.reasons = static_cast<uint32_t>(bench_.random()) & ((1u << kReasons) - 1u);
    }
    record.recovered = bench_.chance(traffic_.recovered_percent);
    record.led = bench_.chance(traffic_.led_percent);
    return record;
  }

  // Inputs of the coming edge, as the model will see them
  EdgeInputs drive_inputs() {
    EdgeInputs in;
    uint32_t live = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      if (bench_.chance(traffic_.live_percent)) live |= 1u << ch;
    }
    dut_.ch_live = live;
    in.live = live;

    EdgeInputs record = force_handover_ ? forced_record_ : random_record();
    bool valid = !quiet_ && bench_.chance(traffic_.valid_percent);
    bool ready = bench_.chance(traffic_.ready_percent);
    if (force_handover_) valid = ready = true;
    drive_record(record, valid, ready);
    if (valid && ready) {
      record.handover = true;
      record.live = in.live;
      in = record;
    }

    uint32_t rob = 0;
    if (force_rob_ || (!quiet_ && bench_.chance(traffic_.rob_percent))) {
      rob = 1u << bench_.below(kChannels);
    }
    dut_.rob_drop = rob;
    in.rob_drop = rob != 0;

    uint32_t items = force_ring_;
    if (!quiet_ && items == 0 && bench_.chance(traffic_.ring_percent)) {
      items = bench_.chance(80) ? 1u : static_cast<uint32_t>(bench_.below(40));
    }
    dut_.ring_drop_items = items;
    in.ring_items = items;

    in.pps = force_pps_ || (!quiet_ && bench_.chance(traffic_.pps_percent));
    dut_.pps_pulse = in.pps;
    return in;
  }

  // ------------------------------------------------------------ register port

  static bool in_channel_page(uint32_t addr) {
    return addr >= KP_COUNTER_BASE && addr < KP_RATE_BASE && (addr % KP_COUNTER_STRIDE) < 0x20u;
  }
  static bool in_rate_page(uint32_t addr) {
    return addr >= KP_RATE_BASE && addr <= KP_RATE_PAGE_END;
  }

  uint32_t expected_read(uint32_t addr, const Visible& v) const {
    if (in_channel_page(addr)) {
      const int ch = static_cast<int>((addr - KP_COUNTER_BASE) / KP_COUNTER_STRIDE);
      const uint32_t offset = addr % KP_COUNTER_STRIDE;
      switch (offset) {
        case KP_CNT_LIVE_LO:
          return static_cast<uint32_t>(v.latched.live[ch]);
        case KP_CNT_DEAD_LO:
          return static_cast<uint32_t>(v.latched.dead[ch]);
        case KP_CNT_LIVE_DEAD_HI:
          return static_cast<uint32_t>((v.latched.live[ch] >> 32) & 0xFFFFu) |
                 (static_cast<uint32_t>((v.latched.dead[ch] >> 32) & 0xFFFFu) << 16);
        default:
          return static_cast<uint32_t>(v.latched.classes[ch][(offset - KP_CNT_GAMMA) / 4]);
      }
    }
    if (addr >= KP_RATE_REASON(0) && addr < KP_RATE_REASON(kReasons)) {
      return static_cast<uint32_t>(v.latched.reasons[(addr - KP_RATE_REASON(0)) / 4]);
    }
    if (addr >= KP_RATE_RECOVERED(0) && addr < KP_RATE_RECOVERED(kChannels)) {
      return static_cast<uint32_t>(v.latched.recovered[(addr - KP_RATE_RECOVERED(0)) / 4]);
    }
    if (addr >= KP_RATE_LED(0) && addr < KP_RATE_LED(kChannels)) {
      return static_cast<uint32_t>(v.latched.led[(addr - KP_RATE_LED(0)) / 4]);
    }
    switch (addr) {
      case KP_RATE_LATCHES:
        return v.latches;
      case KP_RATE_SEQUENCE:
        return v.sequence;
      case KP_RATE_ELAPSED_LO:
        return static_cast<uint32_t>(v.latched.elapsed);
      case KP_RATE_ELAPSED_HI:
        return static_cast<uint32_t>((v.latched.elapsed >> 32) & 0xFFFFu);
      case KP_RATE_ROB_DROPS:
        return static_cast<uint32_t>(v.latched.rob_drops);
      case KP_RATE_RING_DROPS:
        return static_cast<uint32_t>(v.latched.ring_drops);
      case KP_RATE_ALARM_WINDOW:
        return v.alarm_window;
      case KP_RATE_ALARM_THRESHOLD:
        return v.alarm_threshold;
      case KP_RATE_ALARM_STATUS:
        return v.alarm_status ? KP_RATE_ALARM : 0u;
      default:
        return 0;
    }
  }

  void drive_port() {
    if (!busy_ && !requests_.empty() && !in_reset_) {
      current_ = requests_.front();
      requests_.pop_front();
      busy_ = true;
    }
    dut_.s_reg_valid = busy_;
    dut_.s_reg_write = busy_ ? current_.write : bench_.below(2);
    dut_.s_reg_addr = busy_ ? current_.addr : static_cast<uint32_t>(bench_.random()) & 0xFFFFCu;
    dut_.s_reg_wdata = busy_ ? current_.wdata : static_cast<uint32_t>(bench_.random());
  }

  // Outcome of a transfer that completes at the coming edge, and its effect
  // on the model before the model steps over that edge
  void complete_port() {
    if (!busy_ || !dut_.s_reg_ready) return;
    const Request& request = current_;
    const bool refused = !(in_channel_page(request.addr) || in_rate_page(request.addr));
    bench_.check(dut_.s_reg_error == refused, "error %d at %05x", dut_.s_reg_error, request.addr);
    if (!request.write && !refused) {
      const uint32_t expected = expected_read(request.addr, model_.read_view());
      bench_.check(dut_.s_reg_rdata == expected,
                   "read of %05x gave %08x, expected %08x at edge %" PRId64, request.addr,
                   dut_.s_reg_rdata, expected, model_.edge());
      ++reads_checked_;
    }
    if (request.write && !refused) {
      if (request.addr == KP_RATE_ALARM_WINDOW) model_.write_alarm_window(request.wdata);
      if (request.addr == KP_RATE_ALARM_THRESHOLD) model_.write_alarm_threshold(request.wdata);
      if (request.addr == KP_RATE_ALARM_STATUS && (request.wdata & KP_RATE_ALARM))
        model_.clear_alarm();
    }
    if (on_done_) on_done_(request, dut_.s_reg_rdata);
    busy_ = false;
  }

  // ------------------------------------------------------------ cycle

  void cycle() {
    const EdgeInputs in = drive_inputs();
    drive_port();
    bench_.settle();
    if (in_reset_) {
      bench_.check(!dut_.s_reg_ready || !reset_seen_, "ready in reset");
      reset_seen_ = true;
      bench_.tick();
      return;
    }
    bench_.check(dut_.irq_alarm == model_.irq_expected(),
                 "irq_alarm %d, expected %d at edge %" PRId64, dut_.irq_alarm,
                 model_.irq_expected(), model_.edge());
    if (dut_.irq_alarm) ++irq_seen_;
    complete_port();
    model_.step(in);
    bench_.tick();
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle();
  }

  void reset(int cycles) {
    dut_.rst_n = 0;
    in_reset_ = true;
    reset_seen_ = false;
    busy_ = false;
    requests_.clear();
    for (int i = 0; i < cycles; ++i) cycle();
    dut_.rst_n = 1;
    in_reset_ = false;
    model_.reset();
  }

  // Queue a transfer and run until it completes
  uint32_t access(bool write, uint32_t addr, uint32_t wdata = 0) {
    uint32_t result = 0;
    bool done = false;
    const uint64_t tag = next_tag_++;
    requests_.push_back({write, addr, wdata, tag});
    on_done_ = [&](const Request& request, uint32_t rdata) {
      if (request.tag != tag) return;
      result = rdata;
      done = true;
    };
    for (int i = 0; i < 64 && !done; ++i) cycle();
    on_done_ = nullptr;
    if (!done) bench_.fatal("no answer at %05x", addr);
    return result;
  }
  uint32_t read(uint32_t addr) { return access(false, addr); }
  void write(uint32_t addr, uint32_t value) { access(true, addr, value); }

  uint32_t random_address() {
    const unsigned pick = static_cast<unsigned>(bench_.below(100));
    if (pick < 55) {
      return KP_COUNTER_ADDR(bench_.below(kChannels), 4 * bench_.below(8));
    }
    if (pick < 95) return KP_RATE_BASE + 4 * static_cast<uint32_t>(bench_.below(64));
    return KP_RATE_PAGE_END + 1 + 4 * static_cast<uint32_t>(bench_.below(0x2C0));
  }

  // Every latched word of the set
  void read_all() {
    for (int ch = 0; ch < kChannels; ++ch) {
      for (uint32_t offset = 0; offset < 0x20u; offset += 4) read(KP_COUNTER_ADDR(ch, offset));
    }
    for (uint32_t addr = KP_RATE_BASE; addr <= KP_RATE_PAGE_END; addr += 4) read(addr);
  }

  // Live plus dead against elapsed, from the registers
  void check_time_sums() {
    const uint64_t elapsed =
        read(KP_RATE_ELAPSED_LO) | (static_cast<uint64_t>(read(KP_RATE_ELAPSED_HI)) << 32);
    for (int ch = 0; ch < kChannels; ++ch) {
      const uint32_t hi = read(KP_COUNTER_ADDR(ch, KP_CNT_LIVE_DEAD_HI));
      const uint64_t live = KP_CNT_LIVE(read(KP_COUNTER_ADDR(ch, KP_CNT_LIVE_LO)), hi);
      const uint64_t dead = KP_CNT_DEAD(read(KP_COUNTER_ADDR(ch, KP_CNT_DEAD_LO)), hi);
      bench_.check(((live + dead) & model_.time_mask()) == elapsed,
                   "channel %d live %" PRIu64 " + dead %" PRIu64 " != elapsed %" PRIu64, ch, live,
                   dead, elapsed);
    }
  }

  void random_traffic(int cycles) {
    for (int i = 0; i < cycles; ++i) {
      if (!busy_ && requests_.empty() && bench_.chance(traffic_.read_percent)) {
        const uint32_t addr = random_address();
        bool write = bench_.chance(5);
        uint32_t value = static_cast<uint32_t>(bench_.random());
        if (write && bench_.chance(70)) {
          const uint32_t targets[] = {KP_RATE_ALARM_WINDOW, KP_RATE_ALARM_THRESHOLD,
                                      KP_RATE_ALARM_STATUS};
          const uint32_t target = targets[bench_.below(3)];
          if (target == KP_RATE_ALARM_WINDOW) value = 1 + static_cast<uint32_t>(bench_.below(3000));
          if (target == KP_RATE_ALARM_THRESHOLD)
            value = 1 + static_cast<uint32_t>(bench_.below(40));
          requests_.push_back({true, target, value});
        } else {
          requests_.push_back({write, addr, value});
        }
      }
      cycle();
    }
  }

  // ------------------------------------------------------------ tests

  void test_random() {
    reset(4);
    traffic_ = Traffic();
    traffic_.pps_percent = 1;
    random_traffic(60000);
    // Long intervals with reads of whole sets in between
    for (int round = 0; round < 20; ++round) {
      traffic_.pps_percent = 0;
      force_pps_ = true;
      cycle();
      force_pps_ = false;
      random_traffic(static_cast<int>(bench_.below(3000)));
      read_all();
      check_time_sums();
    }
    // PPS in every cycle for a while, and slow reads
    traffic_.pps_percent = 60;
    random_traffic(5000);
    traffic_.pps_percent = 0;
    idle(4);
    read_all();
    check_time_sums();
    bench_.check(model_.fires() > 0 || TB_COUNT_W < 32, "the alarm never fired");
  }

  // A record, a reorder-buffer drop and a ring drop at every offset from a latch edge
  void test_pps_phase() {
    traffic_ = Traffic();
    traffic_.read_percent = 0;
    for (int offset = -3; offset <= 3; ++offset) {
      reset(3);
      quiet_ = true;
      idle(20);
      const int64_t latch_edge = model_.edge() + 10;
      force_pps_ = false;
      while (model_.edge() < latch_edge + 5) {
        const int64_t e = model_.edge();
        force_pps_ = e == latch_edge;
        force_handover_ = e == latch_edge + offset;
        forced_record_ = EdgeInputs();
        forced_record_.channel = 5;
        forced_record_.record_class = rate::kNeutron;
        forced_record_.reasons = 0x801;
        force_rob_ = e == latch_edge + offset;
        // The ring's count reaches the unit one edge after its decision
        force_ring_ = (e == latch_edge + offset + 1) ? 3u : 0u;
        cycle();
      }
      force_pps_ = force_handover_ = force_rob_ = false;
      force_ring_ = 0;
      idle(3);
      const bool before = offset < 0;
      const uint32_t neutrons = read(KP_COUNTER_ADDR(5, KP_CNT_NEUTRON));
      const uint32_t rob = read(KP_RATE_ROB_DROPS);
      const uint32_t ring = read(KP_RATE_RING_DROPS);
      const uint32_t reason = read(KP_RATE_REASON(11));
      const uint32_t sequence = read(KP_RATE_SEQUENCE);
      bench_.check(neutrons == (before ? 1u : 0u) && rob == (before ? 1u : 0u) &&
                       ring == (before ? 3u : 0u) && reason == (before ? 1u : 0u),
                   "offset %d: first interval has %u neutrons, %u ROB and %u ring drops", offset,
                   neutrons, rob, ring);
      bench_.check(sequence == (before ? 1u : 0u), "offset %d: RATE_SEQUENCE %u", offset, sequence);
      // The next latch takes the rest
      force_pps_ = true;
      cycle();
      force_pps_ = false;
      idle(3);
      bench_.check(read(KP_COUNTER_ADDR(5, KP_CNT_NEUTRON)) == (before ? 0u : 1u) &&
                       read(KP_RATE_ROB_DROPS) == (before ? 0u : 1u) &&
                       read(KP_RATE_RING_DROPS) == (before ? 0u : 3u),
                   "offset %d: second interval", offset);
      bench_.check(read(KP_RATE_LATCHES) == 2, "offset %d: two latches", offset);
      quiet_ = false;
    }
  }

  // Latches one, two and three edges apart, and reads that race a latch
  void test_back_to_back() {
    traffic_ = Traffic();
    traffic_.read_percent = 0;
    for (int spacing = 1; spacing <= 3; ++spacing) {
      reset(2);
      random_traffic(500);
      force_pps_ = true;
      cycle();
      force_pps_ = false;
      idle(spacing - 1);
      force_pps_ = true;
      cycle();
      force_pps_ = false;
      idle(4);
      const uint32_t elapsed = read(KP_RATE_ELAPSED_LO);
      bench_.check(elapsed == static_cast<uint32_t>(spacing), "spacing %d: elapsed %u", spacing,
                   elapsed);
      check_time_sums();
      bench_.check(read(KP_RATE_LATCHES) == 2, "spacing %d: latches", spacing);
    }
    // A read started at every offset around a latch
    for (int offset = -4; offset <= 4; ++offset) {
      reset(2);
      random_traffic(300);
      const int64_t latch_edge = model_.edge() + 6;
      const int64_t start = latch_edge + offset;
      while (model_.edge() < start) cycle();
      requests_.push_back({false, KP_RATE_ELAPSED_LO, 0});
      force_pps_ = false;
      for (int i = 0; i < 8; ++i) {
        force_pps_ = model_.edge() == latch_edge;
        cycle();
      }
      force_pps_ = false;
    }
  }

  void test_reset() {
    traffic_ = Traffic();
    traffic_.pps_percent = 1;
    for (int round = 0; round < 30; ++round) {
      reset(1 + static_cast<int>(bench_.below(5)));
      // Access in the first cycle after reset
      bench_.check(model_.edge() == 0, "access not started at the first edge");
      const uint32_t first = read(KP_RATE_BASE + 4 * static_cast<uint32_t>(bench_.below(32)));
      bench_.check(first == 0, "first read after reset gave %08x", first);
      random_traffic(static_cast<int>(bench_.below(4000)));
      // Mid-interval reset with traffic and a transfer under way
      requests_.push_back({false, KP_RATE_LATCHES, 0});
      cycle();
    }
    reset(2);
    traffic_.pps_percent = 0;
    read_all();
    force_pps_ = true;
    cycle();
    force_pps_ = false;
    idle(4);
    check_time_sums();
  }

  // Neutron records in one window just below, at and just above the threshold
  void test_alarm() {
    traffic_ = Traffic();
    traffic_.read_percent = 0;
    const uint32_t thresholds[] = {1, 2, 7, 100};
    for (uint32_t threshold : thresholds) {
      for (int extra = -1; extra <= 1; ++extra) {
        reset(2);
        quiet_ = true;
        write(KP_RATE_ALARM_WINDOW, 50000);
        write(KP_RATE_ALARM_THRESHOLD, threshold);
        const uint64_t fires_before = model_.fires();
        const uint64_t irq_before = irq_seen_;
        const int count = static_cast<int>(threshold) + extra;
        for (int i = 0; i < count; ++i) {
          // Vetoed neutrons and other classes in between do not count
          send_record(rate::kNeutron, false);
          if (bench_.chance(30)) {
            const int others[] = {0, 2, 3};
            send_record(others[bench_.below(3)], false);
          }
          idle(static_cast<int>(bench_.below(20)));
          if (bench_.chance(20)) send_record(rate::kNeutron, true);
          idle(1);
        }
        idle(4);
        const bool fires = count >= static_cast<int>(threshold);
        const uint32_t status = read(KP_RATE_ALARM_STATUS);
        bench_.check((status == KP_RATE_ALARM) == fires, "threshold %u, %d neutrons: status %u",
                     threshold, count, status);
        bench_.check(irq_seen_ - irq_before == (fires ? 1u : 0u),
                     "threshold %u, %d neutrons: %" PRIu64 " interrupts", threshold, count,
                     irq_seen_ - irq_before);
        bench_.check(model_.fires() - fires_before == (fires ? 1u : 0u), "model disagrees");
        write(KP_RATE_ALARM_STATUS, KP_RATE_ALARM);
        bench_.check(read(KP_RATE_ALARM_STATUS) == 0, "status not cleared");
        quiet_ = false;
      }
    }
    // Windows of a few edges with neutrons on their first and last edges, and
    // status clears near the firing
    reset(2);
    quiet_ = true;
    write(KP_RATE_ALARM_WINDOW, 7);
    write(KP_RATE_ALARM_THRESHOLD, 2);
    for (int i = 0; i < 3000; ++i) {
      if (bench_.chance(40)) {
        send_record(rate::kNeutron, false);
      } else {
        cycle();
      }
      if (bench_.chance(10)) requests_.push_back({true, KP_RATE_ALARM_STATUS, KP_RATE_ALARM});
      if (bench_.chance(5)) requests_.push_back({false, KP_RATE_ALARM_STATUS, 0});
      if (bench_.chance(1)) {
        requests_.push_back({true,
                             bench_.chance(50) ? KP_RATE_ALARM_WINDOW : KP_RATE_ALARM_THRESHOLD,
                             1 + static_cast<uint32_t>(bench_.below(5))});
      }
    }
    quiet_ = false;
    bench_.check(model_.fires() > 100, "too few firings: %" PRIu64, model_.fires());
  }

  // Records with RECOVERED or LED set count on their channel whatever their
  // class and veto, split at a latch edge like the class counts, and saturate
  void test_recovered() {
    traffic_ = Traffic();
    traffic_.read_percent = 0;
    reset(2);
    quiet_ = true;
    struct Case {
      int channel;
      int record_class;
      bool veto;
      uint32_t reasons;
      bool recovered;
      bool led;
    };
    const Case cases[] = {
        {1, rate::kGamma, false, 0, true, false},
        {2, rate::kNeutron, true, 0, true, false},
        {3, rate::kReject, false, KP_REASON_NONPOS | KP_REASON_NEG_TAIL, true, false},
        {4, rate::kAmbiguous, true, 0, true, false},
        {4, rate::kNeutron, false, 0, true, false},
        {5, rate::kGamma, false, 0, false, false},
        {6, rate::kReject, true, KP_REASON_PU_IN, false, false},
        {8, rate::kReject, false, 0, false, true},
        {8, rate::kReject, true, 0, false, true},
        {9, rate::kReject, false, KP_REASON_PU_IN, true, true},
        {9, rate::kGamma, false, 0, false, true},
        {10, rate::kNeutron, true, 0, false, true},
    };
    for (const Case& c : cases) {
      send(make_record(c.channel, c.record_class, c.veto, c.reasons, c.recovered, c.led));
      idle(static_cast<int>(bench_.below(4)));
    }
    latch();
    const uint32_t expected_recovered[kChannels] = {0, 1, 1, 1, 2, 0, 0, 0, 0, 1};
    const uint32_t expected_led[kChannels] = {0, 0, 0, 0, 0, 0, 0, 0, 2, 2, 1};
    for (int ch = 0; ch < kChannels; ++ch) {
      const uint32_t recovered = read(KP_RATE_RECOVERED(ch));
      bench_.check(recovered == expected_recovered[ch], "RECOVERED_%d %u, expected %u", ch,
                   recovered, expected_recovered[ch]);
      const uint32_t led = read(KP_RATE_LED(ch));
      bench_.check(led == expected_led[ch], "LED_%d %u, expected %u", ch, led, expected_led[ch]);
    }
    bench_.check(read(KP_COUNTER_ADDR(4, KP_CNT_VETOED)) == 1 &&
                     read(KP_COUNTER_ADDR(4, KP_CNT_NEUTRON)) == 1,
                 "channel 4 class counts");
    bench_.check(read(KP_COUNTER_ADDR(8, KP_CNT_VETOED)) == 1 &&
                     read(KP_COUNTER_ADDR(8, KP_CNT_REJECT)) == 1,
                 "channel 8 class counts");
    latch();
    bench_.check(read(KP_RATE_RECOVERED(4)) == 0, "RECOVERED_4 not restarted");
    bench_.check(read(KP_RATE_LED(8)) == 0, "LED_8 not restarted");

    // Two records on consecutive edges at every offset from a latch edge
    for (int offset = -3; offset <= 2; ++offset) {
      reset(3);
      quiet_ = true;
      idle(20);
      const int64_t latch_edge = model_.edge() + 10;
      while (model_.edge() < latch_edge + 5) {
        const int64_t e = model_.edge();
        force_pps_ = e == latch_edge;
        force_handover_ = e == latch_edge + offset || e == latch_edge + offset + 1;
        forced_record_ = make_record(7, static_cast<int>(bench_.below(4)), bench_.chance(50), 0,
                                     true, true);
        cycle();
      }
      force_pps_ = force_handover_ = false;
      idle(3);
      const uint32_t first = (offset < 0 ? 1u : 0u) + (offset + 1 < 0 ? 1u : 0u);
      bench_.check(read(KP_RATE_RECOVERED(7)) == first && read(KP_RATE_LED(7)) == first,
                   "offset %d: first interval", offset);
      latch();
      bench_.check(read(KP_RATE_RECOVERED(7)) == 2 - first && read(KP_RATE_LED(7)) == 2 - first,
                   "offset %d: second interval", offset);
    }

    // Saturation, where the counts are narrow enough to reach it
    const uint64_t count_max = model_.count_max();
    if (count_max > 4096) {
      quiet_ = false;
      return;
    }
    reset(2);
    quiet_ = true;
    for (uint64_t i = 0; i < count_max + 3; ++i) {
      send(make_record(12, rate::kGamma, false, 0, true, true));
      if (i + 1 < count_max) send(make_record(13, rate::kReject, true, 0, true, false));
      if (i + 1 < count_max) send(make_record(14, rate::kReject, false, 0, false, true));
    }
    latch();
    bench_.check(read(KP_RATE_RECOVERED(12)) == count_max && read(KP_RATE_LED(12)) == count_max,
                 "channel 12 did not saturate");
    bench_.check(read(KP_RATE_RECOVERED(13)) == count_max - 1, "RECOVERED_13 one below");
    bench_.check(read(KP_RATE_LED(14)) == count_max - 1 && read(KP_RATE_LED(13)) == 0,
                 "LED_14 one below");
    send(make_record(12, rate::kNeutron, false, 0, true, true));
    send(make_record(12, rate::kNeutron, false, 0, true, true));
    latch();
    bench_.check(read(KP_RATE_RECOVERED(12)) == 2 && read(KP_RATE_LED(12)) == 2,
                 "channel 12 not restarted after saturation");
    quiet_ = false;
  }

  EdgeInputs make_record(int channel, int record_class, bool veto, uint32_t reasons,
                         bool recovered, bool led = false) {
    EdgeInputs record;
    record.channel = channel;
    record.record_class = record_class;
    record.veto = veto;
    record.reasons = reasons;
    record.recovered = recovered;
    record.led = led;
    return record;
  }

  void send(const EdgeInputs& record) {
    forced_record_ = record;
    force_handover_ = true;
    cycle();
    force_handover_ = false;
  }

  // A latch, and the edges until reads see its set
  void latch() {
    force_pps_ = true;
    cycle();
    force_pps_ = false;
    idle(3);
  }

  void send_record(int record_class, bool veto) {
    send(make_record(static_cast<int>(bench_.below(kChannels)), record_class, veto, 0, false));
  }
};

}  // namespace

int main(int argc, char** argv) {
  RateBench bench(argc, argv);
  return bench.run();
}
