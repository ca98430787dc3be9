// Unit testbench of kp_csr: registers, commits, time base, interrupts, forwarding
#include <array>
#include <deque>
#include <functional>
#include <vector>

#include "../../../include/kp_regs.h"
#include "Vdut.h"
#include "kp_tb.h"

#ifndef TB_ENABLE_WAVE
#define TB_ENABLE_WAVE 1
#endif
#ifndef TB_ENABLE_PSD_MAP
#define TB_ENABLE_PSD_MAP 1
#endif
#ifndef TB_ENABLE_COINC
#define TB_ENABLE_COINC 1
#endif
#ifndef TB_ENABLE_FIT
#define TB_ENABLE_FIT 1
#endif
#ifndef TB_TIME_LAG
#define TB_TIME_LAG 8
#endif
#ifndef TB_COUNT_W
#define TB_COUNT_W 32
#endif

namespace {

constexpr int kChannels = 16;
constexpr int kCfgWords = 21;
constexpr int kIrqBits = 13;
constexpr int kTimeLag = TB_TIME_LAG;
constexpr uint32_t kIrqMask = (1u << kIrqBits) - 1u;
constexpr uint32_t kAllChannels = (1u << kChannels) - 1u;
constexpr uint64_t kTimeMask = (uint64_t{1} << 48) - 1u;
constexpr uint32_t kCountMax = static_cast<uint32_t>((uint64_t{1} << TB_COUNT_W) - 1u);
constexpr int kMaxWait = 64;
constexpr uint64_t kMaxCycles = 3000000;

// Region sizes of the register map
constexpr uint32_t kGlobalSize = 0x1000u;
constexpr uint32_t kDmaSize = 0x100u;
constexpr uint32_t kTreeSize = 0x3000u;
constexpr uint32_t kFitSize = 0x20000u;
constexpr uint32_t kCounterSplit = KP_CNT_TRIGGERS;
constexpr uint32_t kWaveSize = 0x1000u;
constexpr uint32_t kRateSize = 0x1000u;
constexpr uint32_t kCoincSize = 0x1000u;
constexpr uint32_t kLedBase = KP_LED_CTRL;
constexpr uint32_t kLedSize = KP_LED_REGION_END + 1u - KP_LED_CTRL;
constexpr uint32_t kHistCtrlSize = 0x4000u;
constexpr uint32_t kBoundarySize = 0x4000u;
constexpr uint32_t kHistWindowSize = 0x80000u;

// Field bits of the channel registers
constexpr uint32_t kGateFields = KP_GATE(0xFFF, 0xFFF);
constexpr std::array<uint32_t, kCfgWords> kCfgFields = {
    KP_CH_CTRL_ENABLE | KP_CH_CTRL_PADDLE | KP_CH_CTRL_CAPTURE | KP_CH_CTRL_BL_LOG2(0xF) |
        KP_CH_CTRL_TAIL_SEL(3) | (TB_ENABLE_FIT ? KP_CH_CTRL_FIT_RECORD : 0u) |
        KP_CH_CTRL_TAIL_GUARD(0x3FF),
    KP_CH_ARM_THR(0x3FFF) | KP_CH_ARM_FREEZE(0xFFF) | KP_CH_ARM_FREEZE_HALF | KP_CH_ARM_STEP,
    KP_CH_CFD_FRACTION(0x3F) | KP_CH_CFD_DELAY(0x20),
    KP_CH_TIMING_ARM_TMO(0x3FF) | KP_CH_TIMING_HOLDOFF(0x7FF),
    kGateFields,
    kGateFields,
    kGateFields,
    kGateFields,
    kGateFields,
    kGateFields,
    0x00003FFFu,
    0x3FFFFFFFu,
    0xFFFFFFFFu,
    0x800FFFFFu,
    0x0000FFFFu,
    0x03FFFFFFu,
    KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_CUT_BACK(0xF) | KP_CH_RECOVER_FIT_LOG2(7) |
        KP_CH_RECOVER_MIN(0x3FF),
    KP_CH_MARGIN(0x3FFF),
    0xFFFFFFFFu,
    0xFFFFFFFFu,
    KP_CH_CHECK(0x3FFF, 0xFFFF)};
constexpr uint32_t kCtrlReset = KP_CH_CTRL_BL_LOG2(4);
constexpr uint32_t kLaneFields = KP_LANE_STUCK_MASK | KP_LANE_OVR_FAULT | KP_LANE_GAP_SEEN;
constexpr uint32_t kBaselineFields = 0xFFFFFu;
constexpr uint32_t kBuildValue = (TB_ENABLE_WAVE ? KP_BUILD_WAVE : 0u) |
                                 (TB_ENABLE_PSD_MAP ? KP_BUILD_PSD_MAP : 0u) |
                                 (TB_ENABLE_COINC ? KP_BUILD_COINC : 0u) |
                                 (TB_ENABLE_FIT ? KP_BUILD_FIT : 0u) | (16u << 8) | (1u << 16);

// Spaces answered by kp_csr, then the forwarded ones in port order
enum class Space {
  kGlobal,
  kChannel,
  kCounter,
  kTree,
  kDma,
  kWave,
  kRate,
  kCoinc,
  kHist,
  kLed,
  kNone
};
constexpr Space kForwarded[] = {Space::kTree,  Space::kDma,  Space::kWave, Space::kRate,
                                Space::kCoinc, Space::kHist, Space::kLed};
constexpr int kUnits = 7;

bool in_range(uint32_t addr, uint32_t base, uint32_t size) {
  return addr >= base && addr < base + size;
}

// The space of a unit left out of the build answers PSLVERR from kp_csr, like
// any address the register map leaves out
Space space_of(uint32_t addr) {
  if (addr < KP_GLOBAL_BASE + kGlobalSize) return Space::kGlobal;
  if (in_range(addr, KP_CHANNEL_BASE, kChannels * KP_CHANNEL_STRIDE)) return Space::kChannel;
  if (in_range(addr, KP_DMA_BASE, kDmaSize)) return Space::kDma;
  if (in_range(addr, KP_COUNTER_BASE, kChannels * KP_COUNTER_STRIDE) &&
      (addr % KP_COUNTER_STRIDE) >= kCounterSplit)
    return Space::kCounter;
  if (in_range(addr, KP_COUNTER_BASE, kRateSize)) return Space::kRate;
  if (in_range(addr, KP_TREE_BASE, kTreeSize)) return Space::kTree;
  if (in_range(addr, KP_FIT_BASE, kFitSize)) return TB_ENABLE_FIT ? Space::kTree : Space::kNone;
  if (in_range(addr, KP_WAVE_BASE, kWaveSize)) return TB_ENABLE_WAVE ? Space::kWave : Space::kNone;
  if (in_range(addr, KP_COINC_BASE, kCoincSize))
    return TB_ENABLE_COINC ? Space::kCoinc : Space::kNone;
  if (in_range(addr, kLedBase, kLedSize)) return Space::kLed;
  if (in_range(addr, KP_HIST_CTRL_BASE, kHistCtrlSize)) return Space::kHist;
  if (in_range(addr, KP_BOUNDARY_BASE, kBoundarySize))
    return TB_ENABLE_PSD_MAP ? Space::kHist : Space::kNone;
  if (in_range(addr, KP_HIST_WINDOW_BASE, kHistWindowSize)) return Space::kHist;
  return Space::kNone;
}

bool forwarded(Space space) {
  for (Space unit : kForwarded) {
    if (unit == space) return true;
  }
  return false;
}

// Expected state of the block, from the register map and the time base rules
struct Model {
  int64_t edge = 0;  // index of the coming edge since reset
  uint64_t count = 0;
  std::deque<uint64_t> history;  // C of past edges, newest first
  uint32_t pps_bits = 0;         // pps at the last three edges, newest in bit 0
  uint32_t load_lo = 0;
  uint32_t load_hi = 0;
  bool armed = false;
  uint32_t hold = 0;
  bool run = false;
  uint32_t irq_status = 0;
  uint32_t irq_enable = 0;
  uint32_t pending = 0;
  uint32_t shadow[kChannels][kCfgWords] = {};
  uint32_t triggers[kChannels] = {};
  uint32_t drops[kChannels] = {};

  void reset() {
    *this = Model();
    for (auto& channel : shadow) channel[0] = kCtrlReset;
  }
  bool pps_edge() const { return (pps_bits & 7u) == 3u; }
  bool load_now() const { return pps_edge() && armed; }
  uint64_t time_now() const {
    if (load_now()) return (uint64_t{load_hi} << 32) | load_lo;
    return count;
  }
};

// Stand-in for a unit's register port
struct UnitPort {
  const char* name;
  Space space;
  bool waiting = false;
  int delay = 0;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  int max_delay = 4;
  unsigned error_percent = 20;
  unsigned spurious_percent = 10;
  uint64_t handshakes = 0;
};

// Inputs driven around the block while a test runs
struct Activity {
  unsigned irq_percent = 0;
  unsigned event_percent = 0;
  unsigned take_percent = 0;
  unsigned input_percent = 0;
  bool random_pps = false;
};

struct Transfer {
  bool active = false;
  bool write = false;
  uint32_t addr = 0;
  uint32_t wdata = 0;
  uint32_t strb = 0xF;
  bool crossed_reset = false;
};

struct Result {
  bool ready = false;
  uint32_t rdata = 0;
  bool error = false;
  int waits = 0;
  int64_t edge = 0;
};

class CsrBench {
 public:
  CsrBench(int argc, char** argv) : bench_(argc, argv, "kp_csr", kMaxCycles), dut_(*bench_.dut) {
    dut_.clk = 0;
    dut_.rst_n = 0;
    idle_bus();
  }

  int run() {
    run_test("reset", [this] { test_reset(); });
    run_test("reset_values", [this] { test_reset_values(); });
    run_test("access_types", [this] { test_access_types(); });
    run_test("refused", [this] { test_refused(); });
    run_test("gate_words", [this] { test_gate_words(); });
    run_test("commit", [this] { test_commit(); });
    run_test("time_base", [this] { test_time_base(); });
    run_test("time_random", [this] { test_time_random(); });
    run_test("interrupts", [this] { test_interrupts(); });
    run_test("forwarding", [this] { test_forwarding(); });
    run_test("counters", [this] { test_counters(); });
    run_test("recover_words", [this] { test_recover_words(); });
    return bench_.finish();
  }

 private:
  kp::Bench<Vdut> bench_;
  Vdut& dut_;
  Model model_;
  UnitPort tree_{"forest", Space::kTree};
  UnitPort dma_{"DMA", Space::kDma};
  UnitPort wave_{"capture", Space::kWave};
  UnitPort rate_{"rate", Space::kRate};
  UnitPort coinc_{"coincidence", Space::kCoinc};
  UnitPort hist_{"histogram", Space::kHist};
  UnitPort led_{"LED", Space::kLed};
  UnitPort* const units_[kUnits] = {&tree_, &dma_, &wave_, &rate_, &coinc_, &hist_, &led_};
  Activity activity_;
  Transfer transfer_;
  std::deque<int> pps_plan_;  // levels of the coming edges, then low
  int pps_run_ = 0;           // random PPS: edges left at this level
  bool pps_level_ = false;
  uint32_t held_irq_ = 0;
  int64_t forced_take_edge_ = -1;
  uint32_t forced_takes_ = 0;
  int write_waits_ = 0;
  uint32_t status_[kChannels] = {};
  uint32_t baseline_[kChannels] = {};

  // Per-test verdict
  void run_test(const char* name, const std::function<void()>& body) {
    const int before = bench_.errors();
    activity_ = Activity();
    body();
    const int found = bench_.errors() - before;
    std::printf("%s %s: %d errors\n", found == 0 ? "PASS" : "FAIL", name, found);
  }

  // Bus at rest: address and data change freely while PSEL is low
  void idle_bus() {
    dut_.s_apb_psel = 0;
    dut_.s_apb_penable = 0;
    dut_.s_apb_pwrite = bench_.below(2);
    dut_.s_apb_paddr = static_cast<uint32_t>(bench_.random()) & 0xFFFFCu;
    dut_.s_apb_pwdata = static_cast<uint32_t>(bench_.random());
    dut_.s_apb_pstrb = bench_.below(16);
    dut_.s_apb_pprot = bench_.below(8);
  }

  void apply_reset(int cycles) {
    dut_.rst_n = 0;
    for (int i = 0; i < cycles; ++i) cycle();
    dut_.rst_n = 1;
  }

  // Inputs of the coming edge
  void drive_inputs() {
    uint32_t irq_set = 0;
    for (int bit = 0; bit < kIrqBits; ++bit) {
      if (bench_.chance(activity_.irq_percent)) irq_set |= 1u << bit;
    }
    // PPS status comes back through irq_set, as the top level wires it
    if (dut_.pps_pulse) irq_set |= KP_IRQ_PPS;
    dut_.irq_set = irq_set | held_irq_;
    uint32_t triggers = 0, drops = 0, takes = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      if (bench_.chance(activity_.event_percent)) triggers |= 1u << ch;
      if (bench_.chance(activity_.event_percent)) drops |= 1u << ch;
      if (bench_.chance(activity_.take_percent)) takes |= 1u << ch;
    }
    dut_.ch_trigger = triggers;
    dut_.rob_drop = drops;
    if (model_.edge == forced_take_edge_) takes = forced_takes_;
    dut_.ch_cfg_take = takes;
    if (bench_.chance(activity_.input_percent)) {
      const int ch = static_cast<int>(bench_.below(kChannels));
      status_[ch] = static_cast<uint32_t>(bench_.random());
      baseline_[ch] = static_cast<uint32_t>(bench_.random()) & kBaselineFields;
      dut_.rob_occupancy = bench_.below(65);
      dut_.class_latency_max = bench_.below(256);
    }
    for (int ch = 0; ch < kChannels; ++ch) {
      dut_.ch_status[ch] = status_[ch];
    }
    for (int word = 0; word < 10; ++word) dut_.ch_baseline[word] = 0;
    for (int ch = 0; ch < kChannels; ++ch) {
      const int bit = ch * 20;
      dut_.ch_baseline[bit / 32] |= baseline_[ch] << (bit % 32);
      if (bit % 32 > 12) dut_.ch_baseline[bit / 32 + 1] |= baseline_[ch] >> (32 - bit % 32);
    }
    dut_.pps = next_pps();
  }

  // PPS is high for at least two edges, and low for at least one
  bool next_pps() {
    if (!pps_plan_.empty()) {
      pps_level_ = pps_plan_.front() != 0;
      pps_run_ = 0;
      pps_plan_.pop_front();
      return pps_level_;
    }
    if (!activity_.random_pps) {
      pps_level_ = false;
      pps_run_ = 0;
      return false;
    }
    if (pps_run_ == 0) {
      pps_level_ = !pps_level_;
      pps_run_ = pps_level_ ? 2 + static_cast<int>(bench_.below(3))
                            : 1 + static_cast<int>(bench_.below(bench_.chance(50) ? 4 : 40));
    }
    --pps_run_;
    return pps_level_;
  }

  // Unit stand-ins answer after a random delay
  void unit_react(UnitPort& unit, bool valid, bool write, uint32_t addr, uint32_t wdata,
                  uint8_t& ready, uint32_t& rdata, uint8_t& error) {
    ready = 0;
    rdata = static_cast<uint32_t>(bench_.random());
    error = bench_.chance(50);
    if (!dut_.rst_n) {
      unit.waiting = false;
      return;
    }
    if (!valid) {
      bench_.check(!unit.waiting, "%s request withdrawn before ready", unit.name);
      unit.waiting = false;
      ready = bench_.chance(unit.spurious_percent);
      return;
    }
    if (!unit.waiting) {
      unit.waiting = true;
      unit.delay = static_cast<int>(bench_.below(static_cast<uint64_t>(unit.max_delay) + 1));
      unit.write = write;
      unit.addr = addr;
      unit.wdata = wdata;
    } else {
      bench_.check(write == unit.write && addr == unit.addr && wdata == unit.wdata,
                   "%s request changed while waiting", unit.name);
    }
    ready = unit.delay == 0;
    error = bench_.chance(unit.error_percent);
  }

  void unit_after_edge(UnitPort& unit, bool valid, bool ready) {
    if (!unit.waiting) return;
    if (valid && ready) {
      unit.waiting = false;
      ++unit.handshakes;
    } else if (unit.delay > 0) {
      --unit.delay;
    }
  }

  // The port of a stand-in, as pointers into the model
  struct PortPins {
    uint8_t* valid;
    uint8_t* write;
    uint32_t* addr;
    uint32_t* wdata;
    uint8_t* ready;
    uint32_t* rdata;
    uint8_t* error;
  };

  PortPins pins(int unit) {
    switch (unit) {
      case 0:
        return {&dut_.m_tree_reg_valid, &dut_.m_tree_reg_write, &dut_.m_tree_reg_addr,
                &dut_.m_tree_reg_wdata, &dut_.m_tree_reg_ready, &dut_.m_tree_reg_rdata,
                &dut_.m_tree_reg_error};
      case 1:
        return {&dut_.m_dma_reg_valid, &dut_.m_dma_reg_write, &dut_.m_dma_reg_addr,
                &dut_.m_dma_reg_wdata, &dut_.m_dma_reg_ready, &dut_.m_dma_reg_rdata,
                &dut_.m_dma_reg_error};
      case 2:
        return {&dut_.m_wave_reg_valid, &dut_.m_wave_reg_write, &dut_.m_wave_reg_addr,
                &dut_.m_wave_reg_wdata, &dut_.m_wave_reg_ready, &dut_.m_wave_reg_rdata,
                &dut_.m_wave_reg_error};
      case 3:
        return {&dut_.m_rate_reg_valid, &dut_.m_rate_reg_write, &dut_.m_rate_reg_addr,
                &dut_.m_rate_reg_wdata, &dut_.m_rate_reg_ready, &dut_.m_rate_reg_rdata,
                &dut_.m_rate_reg_error};
      case 4:
        return {&dut_.m_coinc_reg_valid, &dut_.m_coinc_reg_write, &dut_.m_coinc_reg_addr,
                &dut_.m_coinc_reg_wdata, &dut_.m_coinc_reg_ready, &dut_.m_coinc_reg_rdata,
                &dut_.m_coinc_reg_error};
      case 5:
        return {&dut_.m_hist_reg_valid, &dut_.m_hist_reg_write, &dut_.m_hist_reg_addr,
                &dut_.m_hist_reg_wdata, &dut_.m_hist_reg_ready, &dut_.m_hist_reg_rdata,
                &dut_.m_hist_reg_error};
      default:
        return {&dut_.m_led_reg_valid, &dut_.m_led_reg_write, &dut_.m_led_reg_addr,
                &dut_.m_led_reg_wdata, &dut_.m_led_reg_ready, &dut_.m_led_reg_rdata,
                &dut_.m_led_reg_error};
    }
  }

  bool any_unit_valid() {
    for (int unit = 0; unit < kUnits; ++unit) {
      if (*pins(unit).valid) return true;
    }
    return false;
  }

  uint64_t total_handshakes() const {
    uint64_t total = 0;
    for (const UnitPort* unit : units_) total += unit->handshakes;
    return total;
  }

  // One edge: drive, let the stand-ins answer, check against the model, tick.
  // The result is the bus as sampled at the edge.
  Result cycle() {
    drive_inputs();
    bench_.settle();
    for (int unit = 0; unit < kUnits; ++unit) {
      const PortPins port = pins(unit);
      unit_react(*units_[unit], *port.valid, *port.write, *port.addr, *port.wdata, *port.ready,
                 *port.rdata, *port.error);
    }
    bench_.settle();
    Result sample;
    sample.ready = dut_.rst_n && dut_.s_apb_pready;
    sample.rdata = dut_.s_apb_prdata;
    sample.error = dut_.s_apb_pslverr;
    sample.edge = model_.edge;
    if (dut_.rst_n) {
      check_edge();
    } else {
      check_reset_edge();
    }
    bool valid[kUnits], ready[kUnits];
    for (int unit = 0; unit < kUnits; ++unit) {
      valid[unit] = *pins(unit).valid;
      ready[unit] = *pins(unit).ready;
    }
    bench_.tick();
    for (int unit = 0; unit < kUnits; ++unit)
      unit_after_edge(*units_[unit], valid[unit], ready[unit]);
    return sample;
  }

  void check_reset_edge() {
    bench_.check(!dut_.s_apb_pready, "pready high in reset");
    bench_.check(!any_unit_valid(), "unit request in reset");
    model_.reset();
    if (transfer_.active) transfer_.crossed_reset = true;
  }

  uint32_t lane_status(int ch) const { return status_[ch] & kLaneFields; }

  // Register value as the map defines it, before the coming edge
  uint32_t expected_read(uint32_t addr) const {
    const Model& m = model_;
    switch (space_of(addr)) {
      case Space::kGlobal:
        switch (addr) {
          case KP_ID:
            return KP_ID_VALUE;
          case KP_BUILD:
            return kBuildValue;
          case KP_CTRL:
            return m.run ? KP_CTRL_RUN : 0u;
          case KP_COMMIT:
            return m.pending;
          case KP_CLASS_LATENCY_MAX:
            return dut_.class_latency_max;
          case KP_ROB_STATUS:
            return dut_.rob_occupancy;
          case KP_IRQ_STATUS:
            return m.irq_status;
          case KP_IRQ_ENABLE:
            return m.irq_enable;
          case KP_TIME_LO:
            return static_cast<uint32_t>(m.time_now());
          case KP_TIME_HI:
            return m.hold;
          case KP_TIME_LOAD_LO:
            return m.load_lo;
          case KP_TIME_LOAD_HI:
            return m.load_hi;
          case KP_TIME_CTRL:
            return m.armed ? KP_TIME_CTRL_ARM : 0u;
          default:
            return 0;
        }
      case Space::kChannel: {
        const uint32_t offset = (addr - KP_CHANNEL_BASE) % KP_CHANNEL_STRIDE;
        const int ch = static_cast<int>((addr - KP_CHANNEL_BASE) / KP_CHANNEL_STRIDE);
        if (offset < 4 * kCfgWords) return m.shadow[ch][offset / 4];
        if (offset == KP_CH_LANE_STATUS) return lane_status(ch);
        if (offset == KP_CH_BASELINE) return baseline_[ch];
        return 0;
      }
      case Space::kCounter: {
        const uint32_t offset = (addr - KP_COUNTER_BASE) % KP_COUNTER_STRIDE;
        const int ch = static_cast<int>((addr - KP_COUNTER_BASE) / KP_COUNTER_STRIDE);
        if (offset == KP_CNT_TRIGGERS) return m.triggers[ch];
        if (offset == KP_CNT_ROB_DROP) return m.drops[ch];
        return 0;
      }
      default:
        return 0;
    }
  }

  // A gate or peak window word with an offset outside -64..1023, or enabled
  // with end < start
  static bool gate_word_refused(uint32_t offset, uint32_t wdata) {
    if (offset < KP_CH_GATE_TOTAL || offset > KP_CH_PEAK_WINDOW) return false;
    auto offset_of = [](uint32_t field) { return static_cast<int>(field << 20) >> 20; };
    const int start = offset_of(wdata & 0xFFFu);
    const int end = offset_of((wdata >> 16) & 0xFFFu);
    const bool in_range = start >= -64 && start <= 1023 && end >= -64 && end <= 1023;
    return !in_range || ((wdata & KP_GATE_ENABLE) != 0 && end < start);
  }

  // A CH_RECOVER word with FIT_LOG2 above 4
  static bool recover_word_refused(uint32_t offset, uint32_t wdata) {
    return offset == KP_CH_RECOVER && ((wdata >> 8) & 0x7u) > KP_CH_RECOVER_FIT_LOG2_MAX;
  }

  bool refused(const Transfer& t) const {
    if (t.write && space_of(t.addr) == Space::kChannel) {
      const uint32_t offset = (t.addr - KP_CHANNEL_BASE) % KP_CHANNEL_STRIDE;
      if (gate_word_refused(offset, t.wdata) || recover_word_refused(offset, t.wdata)) return true;
    }
    return (t.write && t.strb != 0xF) || space_of(t.addr) == Space::kNone;
  }

  // Outputs at an edge with rst_n high, then the model's step over it
  void check_edge() {
    Model& m = model_;
    const bool load = m.load_now();
    const uint64_t now = m.time_now();

    // Time base
    bench_.check(dut_.time_now == now,
                 "time_now %012" PRIx64 ", expected %012" PRIx64 " at edge %" PRId64,
                 static_cast<uint64_t>(dut_.time_now), now, m.edge);
    if (m.history.size() >= static_cast<size_t>(kTimeLag)) {
      const uint64_t lagged = kTimeLag == 0 ? now : m.history[kTimeLag - 1];
      bench_.check(dut_.time_lagged == lagged,
                   "time_lagged %012" PRIx64 ", expected %012" PRIx64 " at edge %" PRId64,
                   static_cast<uint64_t>(dut_.time_lagged), lagged, m.edge);
    }
    bench_.check(dut_.pps_pulse == m.pps_edge(), "pps_pulse %d, expected %d at edge %" PRId64,
                 dut_.pps_pulse, m.pps_edge(), m.edge);

    // Levels
    bench_.check(dut_.irq == ((m.irq_status & m.irq_enable) != 0),
                 "irq %d, status %03x enable %03x", dut_.irq, m.irq_status, m.irq_enable);
    bench_.check(dut_.run == m.run, "run %d, expected %d", dut_.run, m.run);
    bench_.check(dut_.ch_cfg_pending == m.pending, "pending %04x, expected %04x",
                 dut_.ch_cfg_pending, m.pending);
    for (int ch = 0; ch < kChannels; ++ch) {
      for (int word = 0; word < kCfgWords; ++word) {
        const uint32_t seen = dut_.ch_cfg_shadow[ch * kCfgWords + word];
        bench_.check(seen == m.shadow[ch][word], "channel %d shadow word %d %08x, expected %08x",
                     ch, word, seen, m.shadow[ch][word]);
      }
    }

    // Bus
    const bool access = dut_.s_apb_psel && dut_.s_apb_penable;
    const bool done = access && dut_.s_apb_pready;
    bench_.check(!dut_.s_apb_pready || access, "pready outside an access phase");
    bench_.check(!dut_.s_apb_pslverr || dut_.s_apb_pready, "pslverr without pready");
    Transfer& t = transfer_;
    const Space space = t.active ? space_of(t.addr) : Space::kNone;
    int target = -1;
    for (int unit = 0; unit < kUnits; ++unit) {
      const PortPins port = pins(unit);
      const bool asked = t.active && !refused(t) && space == units_[unit]->space;
      if (asked) target = unit;
      bench_.check(!*port.valid || asked, "%s request not asked for", units_[unit]->name);
      if (asked) {
        bench_.check(dut_.s_apb_pready == (*port.valid && *port.ready),
                     "pready does not follow the %s port", units_[unit]->name);
      }
    }

    // Writes that complete here
    uint32_t w1c = 0;
    bool commit = false;
    bool arm = false;
    bool latency_clear = false;
    int status_channel = -1;
    if (done) {
      bench_.check(t.active, "transfer completed with none under way");
      const bool refuse = refused(t);
      if (target >= 0) {
        const UnitPort& unit = *units_[target];
        const bool error = *pins(target).error;
        const uint32_t rdata = *pins(target).rdata;
        bench_.check(
            unit.write == t.write && unit.addr == t.addr && (!t.write || unit.wdata == t.wdata),
            "%s port got write %d addr %05x data %08x for write %d addr %05x data %08x", unit.name,
            unit.write, unit.addr, unit.wdata, t.write, t.addr, t.wdata);
        bench_.check(dut_.s_apb_pslverr == error, "pslverr %d, %s port error %d",
                     dut_.s_apb_pslverr, unit.name, error);
        if (!t.write) {
          bench_.check(dut_.s_apb_prdata == rdata, "prdata %08x, %s port rdata %08x",
                       dut_.s_apb_prdata, unit.name, rdata);
        }
      } else {
        bench_.check(dut_.s_apb_pslverr == refuse, "pslverr %d at %05x (write %d, strobes %x)",
                     dut_.s_apb_pslverr, t.addr, t.write, t.strb);
      }
      // Reads give the value at the completing edge
      if (!t.write && !refuse && !forwarded(space)) {
        const uint32_t expected = expected_read(t.addr);
        bench_.check(dut_.s_apb_prdata == expected, "read of %05x gave %08x, expected %08x", t.addr,
                     dut_.s_apb_prdata, expected);
      }
      if (t.write && !refuse) {
        if (space == Space::kGlobal) {
          switch (t.addr) {
            case KP_CTRL:
              m.run = (t.wdata & KP_CTRL_RUN) != 0;
              break;
            case KP_COMMIT:
              commit = (t.wdata & KP_COMMIT_GO) != 0;
              break;
            case KP_CLASS_LATENCY_MAX:
              latency_clear = true;
              break;
            case KP_IRQ_STATUS:
              w1c = t.wdata & kIrqMask;
              break;
            case KP_IRQ_ENABLE:
              m.irq_enable = t.wdata & kIrqMask;
              break;
            case KP_TIME_LOAD_LO:
              m.load_lo = t.wdata;
              break;
            case KP_TIME_LOAD_HI:
              m.load_hi = t.wdata & 0xFFFFu;
              break;
            case KP_TIME_CTRL:
              arm = (t.wdata & KP_TIME_CTRL_ARM) != 0;
              break;
            default:
              break;
          }
        } else if (space == Space::kChannel) {
          const uint32_t offset = (t.addr - KP_CHANNEL_BASE) % KP_CHANNEL_STRIDE;
          const int ch = static_cast<int>((t.addr - KP_CHANNEL_BASE) / KP_CHANNEL_STRIDE);
          if (offset < 4 * kCfgWords) m.shadow[ch][offset / 4] = t.wdata & kCfgFields[offset / 4];
          if (offset == KP_CH_LANE_STATUS) status_channel = ch;
        }
      }
      if (!t.write && t.addr == KP_TIME_LO && !refuse) m.hold = static_cast<uint32_t>(now >> 32);
      t.active = false;
    }

    // Command pulses
    bench_.check(dut_.class_latency_clear == latency_clear, "class_latency_clear %d, expected %d",
                 dut_.class_latency_clear, latency_clear);
    for (int ch = 0; ch < kChannels; ++ch) {
      const uint32_t expected = ch == status_channel ? (t.wdata & kLaneFields) : 0u;
      bench_.check(dut_.ch_status_clear[ch] == expected,
                   "channel %d status clear %08x, expected %08x", ch, dut_.ch_status_clear[ch],
                   expected);
    }

    // Step over the edge
    m.irq_status = (m.irq_status & ~w1c) | dut_.irq_set | (load ? KP_IRQ_TIME_LOADED : 0u);
    m.pending =
        (m.pending & ~static_cast<uint32_t>(dut_.ch_cfg_take)) | (commit ? kAllChannels : 0u);
    for (int ch = 0; ch < kChannels; ++ch) {
      if (((dut_.ch_trigger >> ch) & 1u) && m.triggers[ch] != kCountMax) ++m.triggers[ch];
      if (((dut_.rob_drop >> ch) & 1u) && m.drops[ch] != kCountMax) ++m.drops[ch];
    }
    if (arm) {
      m.armed = true;
    } else if (load) {
      m.armed = false;
    }
    m.history.push_front(now);
    if (m.history.size() > static_cast<size_t>(kTimeLag) + 1) m.history.pop_back();
    m.count = (now + 1) & kTimeMask;
    m.pps_bits = ((m.pps_bits << 1) | dut_.pps) & 7u;
    ++m.edge;
  }

  // APB transfer, with the stand-ins and the model running alongside
  Result access(uint32_t addr, bool write, uint32_t wdata, uint32_t strb = 0xF) {
    Transfer& t = transfer_;
    t = Transfer();
    t.active = true;
    t.write = write;
    t.addr = addr;
    t.wdata = wdata;
    t.strb = write ? strb : 0u;
    dut_.s_apb_psel = 1;
    dut_.s_apb_penable = 0;
    dut_.s_apb_paddr = addr;
    dut_.s_apb_pwrite = write;
    dut_.s_apb_pwdata = write ? wdata : static_cast<uint32_t>(bench_.random());
    dut_.s_apb_pstrb = t.strb;
    dut_.s_apb_pprot = bench_.below(8);
    cycle();
    return finish_access();
  }

  // Access phase until pready
  Result finish_access() {
    dut_.s_apb_penable = 1;
    const bool own = !forwarded(space_of(transfer_.addr));
    for (int waits = 0;; ++waits) {
      const bool crossed = transfer_.crossed_reset;
      Result result = cycle();
      if (result.ready) {
        result.waits = waits;
        if (own && !crossed) {
          bench_.check(waits <= 1, "%d wait states at %05x", waits, transfer_.addr);
        }
        idle_bus();
        return result;
      }
      if (waits >= kMaxWait)
        bench_.fatal("no pready within %d cycles at %05x", kMaxWait, transfer_.addr);
    }
  }

  uint32_t read(uint32_t addr) { return access(addr, false, 0).rdata; }
  void write(uint32_t addr, uint32_t value) {
    const Result result = access(addr, true, value);
    bench_.check(!result.error, "write of %05x refused", addr);
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) cycle();
  }

  // Idle until the coming edge has the given index
  void idle_until(int64_t edge) {
    if (model_.edge > edge) bench_.fatal("edge %" PRId64 " already passed", edge);
    while (model_.edge < edge) cycle();
  }

  // Random register address of a space, word aligned
  uint32_t random_address(Space space) {
    switch (space) {
      case Space::kGlobal:
        return static_cast<uint32_t>(bench_.below(kGlobalSize / 4)) * 4;
      case Space::kChannel:
        return KP_CHANNEL_BASE +
               static_cast<uint32_t>(bench_.below(kChannels * KP_CHANNEL_STRIDE / 4)) * 4;
      case Space::kCounter:
        return KP_COUNTER_ADDR(bench_.below(kChannels), kCounterSplit + 4 * bench_.below(8));
      case Space::kTree:
        if (TB_ENABLE_FIT && bench_.chance(30))
          return KP_FIT_BASE + static_cast<uint32_t>(bench_.below(kFitSize / 4)) * 4;
        return KP_TREE_BASE + static_cast<uint32_t>(bench_.below(kTreeSize / 4)) * 4;
      case Space::kDma:
        return KP_DMA_BASE + static_cast<uint32_t>(bench_.below(kDmaSize / 4)) * 4;
      case Space::kWave:
        return KP_WAVE_BASE + static_cast<uint32_t>(bench_.below(kWaveSize / 4)) * 4;
      case Space::kCoinc:
        return KP_COINC_BASE + static_cast<uint32_t>(bench_.below(kCoincSize / 4)) * 4;
      case Space::kLed:
        return kLedBase + static_cast<uint32_t>(bench_.below(kLedSize / 4)) * 4;
      case Space::kRate:
      case Space::kHist:
        for (;;) {
          const uint32_t addr = static_cast<uint32_t>(bench_.random()) & 0xFFFFCu;
          const uint32_t near = space == Space::kRate
                                    ? KP_COUNTER_BASE + (addr & (kRateSize - 4))
                                    : (bench_.chance(50) ? addr | KP_HIST_WINDOW_BASE
                                                         : KP_HIST_CTRL_BASE + (addr & 0x7FFCu));
          if (space_of(near) == space) return near;
        }
      default:
        for (;;) {
          const uint32_t addr = static_cast<uint32_t>(bench_.random()) & 0xFFFFCu;
          if (space_of(addr) == Space::kNone) return addr;
        }
    }
  }

  void start(int reset_cycles = 4) {
    transfer_ = Transfer();
    pps_plan_.clear();
    for (UnitPort* unit : units_) unit->handshakes = 0;
    apply_reset(reset_cycles);
  }

  // ---------------------------------------------------------------- tests

  void test_reset() {
    // Access phase held through reset: nothing completes until reset ends
    start();
    activity_.event_percent = 20;
    activity_.irq_percent = 10;
    transfer_ = Transfer();
    transfer_.active = true;
    transfer_.addr = KP_ID;
    dut_.s_apb_psel = 1;
    dut_.s_apb_paddr = KP_ID;
    dut_.s_apb_pwrite = 0;
    dut_.s_apb_pstrb = 0;
    dut_.rst_n = 0;
    cycle();
    dut_.s_apb_penable = 1;
    for (int i = 0; i < 6; ++i) cycle();
    dut_.rst_n = 1;
    Result held = finish_access();
    bench_.check(held.rdata == KP_ID_VALUE && !held.error, "transfer held through reset read %08x",
                 held.rdata);
    bench_.check(held.waits <= 2, "transfer held through reset took %d cycles after reset",
                 held.waits);

    // Setup in the first cycle after reset
    apply_reset(3);
    bench_.check(model_.edge == 0, "read not started in the first cycle after reset");
    Result first = access(KP_ID, false, 0);
    bench_.check(first.edge <= 2 && first.rdata == KP_ID_VALUE && !first.error,
                 "first read after reset: edge %" PRId64 " data %08x", first.edge, first.rdata);
    apply_reset(2);
    bench_.check(model_.edge == 0, "write not started in the first cycle after reset");
    first = access(KP_CTRL, true, KP_CTRL_RUN);
    bench_.check(first.edge <= 2 && !first.error,
                 "first write after reset completed at edge %" PRId64, first.edge);
    idle(1);
    bench_.check(dut_.run, "run not set by the first write after reset");

    // Reset under traffic, with the master reset too
    for (int round = 0; round < 20; ++round) {
      activity_.irq_percent = 10;
      activity_.take_percent = 10;
      tree_.max_delay = 12;
      dma_.max_delay = 12;
      const int length = 2 + static_cast<int>(bench_.below(30));
      for (int i = 0; i < length; ++i) random_access(true);
      // Cut a transfer short in a random phase
      const Space space = bench_.chance(50) ? Space::kTree : Space::kGlobal;
      transfer_ = Transfer();
      transfer_.active = true;
      transfer_.addr = random_address(space);
      dut_.s_apb_psel = 1;
      dut_.s_apb_paddr = transfer_.addr;
      dut_.s_apb_pwrite = 0;
      dut_.s_apb_pstrb = 0;
      cycle();
      dut_.s_apb_penable = 1;
      if (bench_.chance(50)) cycle();
      // The master leaves reset with the block, so PSEL drops with it
      idle_bus();
      transfer_ = Transfer();
      dut_.rst_n = 0;
      cycle();
      for (int i = static_cast<int>(bench_.below(4)); i >= 0; --i) cycle();
      dut_.rst_n = 1;
      // First access straight after reset, to any space
      bench_.check(model_.edge == 0, "access not started in the first cycle after reset");
      random_access(false);
      write(KP_CH_ADDR(bench_.below(kChannels), KP_CH_GATE_TOTAL), KP_GATE(-8, 200));
      bench_.check(read(KP_CTRL) == 0, "CTRL not cleared by reset");
    }
    tree_.max_delay = 4;
    dma_.max_delay = 4;
  }

  void test_reset_values() {
    start(8);
    bench_.check(read(KP_ID) == KP_ID_VALUE, "ID");
    bench_.check(read(KP_BUILD) == kBuildValue, "BUILD");
    bench_.check(KP_BUILD_CHANNELS(read(KP_BUILD)) == 16 && KP_BUILD_VERSION(read(KP_BUILD)) == 1,
                 "BUILD channel count or version");
    const uint32_t zero_after_reset[] = {KP_CTRL,         KP_COMMIT,   KP_IRQ_STATUS,
                                         KP_IRQ_ENABLE,   KP_TIME_HI,  KP_TIME_LOAD_LO,
                                         KP_TIME_LOAD_HI, KP_TIME_CTRL};
    for (uint32_t addr : zero_after_reset) {
      bench_.check(read(addr) == 0, "global register %03x not 0 after reset", addr);
    }
    for (int ch = 0; ch < kChannels; ++ch) {
      const uint32_t ctrl = read(KP_CH_ADDR(ch, KP_CH_CTRL));
      bench_.check(ctrl == kCtrlReset && ((ctrl >> 4) & 0xFu) == 4u, "channel %d CH_CTRL %08x", ch,
                   ctrl);
      for (uint32_t offset = KP_CH_ARM; offset <= KP_CH_RECOVER_FIT23; offset += 4) {
        bench_.check(read(KP_CH_ADDR(ch, offset)) == 0, "channel %d register %02x not 0", ch,
                     offset);
      }
      bench_.check(read(KP_COUNTER_ADDR(ch, KP_CNT_TRIGGERS)) == 0, "channel %d TRIGGERS", ch);
      bench_.check(read(KP_COUNTER_ADDR(ch, KP_CNT_ROB_DROP)) == 0, "channel %d ROB_DROP", ch);
    }
    // Pass-through registers show their inputs
    for (int round = 0; round < 20; ++round) {
      activity_.input_percent = 100;
      idle(1);
      activity_.input_percent = 0;
      const int ch = static_cast<int>(bench_.below(kChannels));
      bench_.check(read(KP_CH_ADDR(ch, KP_CH_LANE_STATUS)) == lane_status(ch), "CH_LANE_STATUS");
      bench_.check(read(KP_CH_ADDR(ch, KP_CH_BASELINE)) == baseline_[ch], "CH_BASELINE");
      bench_.check(read(KP_ROB_STATUS) == dut_.rob_occupancy, "ROB_STATUS");
      bench_.check(read(KP_CLASS_LATENCY_MAX) == dut_.class_latency_max, "CLASS_LATENCY_MAX");
    }
  }

  void test_access_types() {
    start();
    const uint32_t patterns[] = {0xFFFFFFFFu, 0u, 0xA5A5A5A5u, 0x5A5A5A5Au};
    // Every global word, named or not
    for (uint32_t addr = 0; addr < kGlobalSize; addr += 4) {
      for (uint32_t value : patterns) {
        if (addr == KP_IRQ_STATUS || addr == KP_COMMIT || addr == KP_TIME_CTRL) continue;
        write(addr, value);
        read(addr);
      }
    }
    bench_.check(read(KP_ID) == KP_ID_VALUE && read(KP_BUILD) == kBuildValue, "constants written");
    bench_.check(read(KP_TIME_LOAD_HI) == 0x5A5Au, "TIME_LOAD_HI keeps only [15:0]");
    bench_.check(read(KP_IRQ_ENABLE) == (0x5A5A5A5Au & kIrqMask), "IRQ_ENABLE keeps 13 bits");
    // Commands
    write(KP_TIME_CTRL, 0);
    bench_.check(read(KP_TIME_CTRL) == 0, "TIME_CTRL armed by a 0");
    write(KP_TIME_CTRL, KP_TIME_CTRL_ARM);
    bench_.check(read(KP_TIME_CTRL) == KP_TIME_CTRL_ARM, "TIME_CTRL not armed");
    write(KP_COMMIT, 0xFFFFFFFEu);
    bench_.check(read(KP_COMMIT) == 0, "COMMIT by a 0 in bit 0");
    write(KP_COMMIT, KP_COMMIT_GO);
    bench_.check(read(KP_COMMIT) == kAllChannels, "COMMIT pending mask");
    // Every channel word, named or not
    for (int ch = 0; ch < kChannels; ++ch) {
      for (uint32_t offset = 0; offset < KP_CHANNEL_STRIDE; offset += 4) {
        const uint32_t value =
            bench_.chance(25) ? 0xFFFFFFFFu : static_cast<uint32_t>(bench_.random());
        access(KP_CH_ADDR(ch, offset), true, value);
        read(KP_CH_ADDR(ch, offset));
      }
    }
    for (int word = 0; word < kCfgWords; ++word) {
      // All ones in CH_RECOVER would be FIT_LOG2 7, which is refused
      const uint32_t ones = 4u * word == KP_CH_RECOVER
                                ? ~KP_CH_RECOVER_FIT_LOG2(7) | KP_CH_RECOVER_FIT_LOG2(4)
                                : 0xFFFFFFFFu;
      write(KP_CH_ADDR(3, 4 * word), ones);
      bench_.check(read(KP_CH_ADDR(3, 4 * word)) == (ones & kCfgFields[word]),
                   "channel word %d fields", word);
    }
    // Counter pages: named and unnamed words are read-only
    for (int ch = 0; ch < kChannels; ++ch) {
      for (uint32_t offset = kCounterSplit; offset < KP_COUNTER_STRIDE; offset += 4) {
        write(KP_COUNTER_ADDR(ch, offset), static_cast<uint32_t>(bench_.random()));
        read(KP_COUNTER_ADDR(ch, offset));
      }
    }
  }

  // Gate and peak window words at the edges of the offset range, enabled and
  // not: a refused word answers PSLVERR and leaves the shadow as it was
  void test_gate_words() {
    start();
    const int offsets[] = {-65, -64, -63, -1, 0, 1, 1022, 1023, 1024, 2047, -2048};
    int accepted = 0;
    int refused_words = 0;
    for (int round = 0; round < 400; ++round) {
      const int ch = static_cast<int>(bench_.below(kChannels));
      const uint32_t offset = KP_CH_GATE_TOTAL + 4 * static_cast<uint32_t>(bench_.below(6));
      const int start_offset = offsets[bench_.below(sizeof offsets / sizeof offsets[0])];
      const int end_offset = offsets[bench_.below(sizeof offsets / sizeof offsets[0])];
      uint32_t value = bench_.chance(50) ? KP_GATE(start_offset, end_offset)
                                         : KP_GATE_OFFSETS(start_offset, end_offset);
      if (bench_.chance(20)) value |= static_cast<uint32_t>(bench_.random()) & 0x7000F000u;
      const uint32_t before = read(KP_CH_ADDR(ch, offset));
      const Result result = access(KP_CH_ADDR(ch, offset), true, value);
      const uint32_t after = read(KP_CH_ADDR(ch, offset));
      const bool out = start_offset < -64 || start_offset > 1023 || end_offset < -64 || end_offset > 1023;
      const bool reversed = (value & KP_GATE_ENABLE) != 0 && end_offset < start_offset;
      bench_.check(result.error == (out || reversed), "gate word %08x at %02x: pslverr %d", value,
                   offset, result.error);
      if (result.error) {
        bench_.check(after == before, "refused gate word %08x changed the shadow", value);
        ++refused_words;
      } else {
        bench_.check(after == (value & kGateFields), "gate word %08x read back %08x", value, after);
        ++accepted;
      }
    }
    bench_.check(accepted > 50 && refused_words > 50, "gate words: %d accepted, %d refused", accepted,
                 refused_words);
  }

  // CH_RECOVER with every FIT_LOG2, pending or not, and the three words after it
  void test_recover_words() {
    start();
    activity_.take_percent = 0;
    int accepted = 0;
    int refused_words = 0;
    for (int round = 0; round < 400; ++round) {
      const int ch = static_cast<int>(bench_.below(kChannels));
      if (bench_.chance(30)) write(KP_COMMIT, KP_COMMIT_GO);
      const uint32_t fit_log2 = static_cast<uint32_t>(bench_.below(8));
      const uint32_t value = (static_cast<uint32_t>(bench_.random()) & ~KP_CH_RECOVER_FIT_LOG2(7)) |
                             KP_CH_RECOVER_FIT_LOG2(fit_log2);
      const uint32_t before = read(KP_CH_ADDR(ch, KP_CH_RECOVER));
      const Result result = access(KP_CH_ADDR(ch, KP_CH_RECOVER), true, value);
      const uint32_t after = read(KP_CH_ADDR(ch, KP_CH_RECOVER));
      bench_.check(result.error == (fit_log2 > 4), "CH_RECOVER %08x: pslverr %d", value,
                   result.error);
      if (result.error) {
        bench_.check(after == before, "refused CH_RECOVER %08x changed the shadow", value);
        ++refused_words;
      } else {
        const uint32_t fields = value & 0x03FF07F1u;
        bench_.check(after == fields, "CH_RECOVER %08x read back %08x", value, after);
        ++accepted;
      }
      // The other recovery words take any value
      const uint32_t offsets[] = {KP_CH_RECOVER_MARGIN, KP_CH_RECOVER_FIT01, KP_CH_RECOVER_FIT23};
      const uint32_t offset = offsets[bench_.below(3)];
      const uint32_t other = static_cast<uint32_t>(bench_.random());
      write(KP_CH_ADDR(ch, offset), other);
      const uint32_t stored = offset == KP_CH_RECOVER_MARGIN ? (other & 0x3FFFu) : other;
      bench_.check(read(KP_CH_ADDR(ch, offset)) == stored, "word %02x %08x read back wrong", offset,
                   other);
    }
    bench_.check(accepted > 100 && refused_words > 100, "CH_RECOVER: %d accepted, %d refused",
                 accepted, refused_words);
    // Field places, and the limit itself
    const uint32_t all = KP_CH_RECOVER_ENABLE | KP_CH_RECOVER_CUT_BACK(15) |
                         KP_CH_RECOVER_FIT_LOG2(4) | KP_CH_RECOVER_MIN(1023);
    write(KP_CH_ADDR(9, KP_CH_RECOVER), all);
    bench_.check(read(KP_CH_ADDR(9, KP_CH_RECOVER)) == 0x03FF04F1u, "CH_RECOVER fields");
    bench_.check(access(KP_CH_ADDR(9, KP_CH_RECOVER), true, all + KP_CH_RECOVER_FIT_LOG2(1)).error,
                 "FIT_LOG2 5 accepted");
    bench_.check(read(KP_CH_ADDR(9, KP_CH_RECOVER)) == 0x03FF04F1u, "FIT_LOG2 5 stored");
    write(KP_CH_ADDR(9, KP_CH_RECOVER_FIT01), KP_CH_FRACTIONS(58563, 57117));
    write(KP_CH_ADDR(9, KP_CH_RECOVER_FIT23), KP_CH_FRACTIONS(55707, 60801));
    bench_.check(read(KP_CH_ADDR(9, KP_CH_RECOVER_FIT01)) == 0xDF1DE4C3u &&
                     read(KP_CH_ADDR(9, KP_CH_RECOVER_FIT23)) == 0xED81D99Bu,
                 "fraction words");
  }

  void test_refused() {
    start();
    activity_.event_percent = 5;
    const Space spaces[] = {Space::kGlobal, Space::kChannel, Space::kCounter, Space::kTree,
                            Space::kDma,    Space::kWave,    Space::kRate,    Space::kCoinc,
                            Space::kHist,   Space::kLed};
    // Writes with a strobe low, in every space that this build has
    for (Space space : spaces) {
      if (!built(space)) continue;
      for (uint32_t strb = 0; strb < 0xF; ++strb) {
        const uint32_t addr = random_address(space);
        const Result result = access(addr, true, static_cast<uint32_t>(bench_.random()), strb);
        bench_.check(result.error, "write with strobes %x at %05x accepted", strb, addr);
      }
    }
    for (int ch = 0; ch < kChannels; ++ch) {
      access(KP_CH_ADDR(ch, KP_CH_CTRL), true, 0xFFFFFFFFu, 0x7);
    }
    access(KP_CTRL, true, KP_CTRL_RUN, 0xE);
    access(KP_COMMIT, true, KP_COMMIT_GO, 0xD);
    access(KP_TIME_CTRL, true, KP_TIME_CTRL_ARM, 0xB);

    // Spaces of units left out of this build, and addresses outside every region
    std::vector<std::array<uint32_t, 2>> unbuilt = {{0x01800, 0x800}, {0x02100, 0xF00},
                                                    {0x07000, 0x1000}, {0x13000, 0xD000},
                                                    {0x40000, 0x40000}};
    if (!TB_ENABLE_FIT) unbuilt.push_back({KP_FIT_BASE, kFitSize});
    if (!TB_ENABLE_WAVE) unbuilt.push_back({KP_WAVE_BASE, kWaveSize});
    if (!TB_ENABLE_COINC) unbuilt.push_back({KP_COINC_BASE, kCoincSize});
    if (!TB_ENABLE_PSD_MAP) unbuilt.push_back({KP_BOUNDARY_BASE, kBoundarySize});
    for (const auto& region : unbuilt) {
      const uint32_t edges[] = {region[0], region[0] + region[1] - 4};
      for (uint32_t addr : edges) {
        bench_.check(access(addr, false, 0).error, "read of %05x not refused", addr);
        bench_.check(access(addr, true, 0xFFFFFFFFu).error, "write of %05x not refused", addr);
      }
      for (int i = 0; i < 8; ++i) {
        const uint32_t addr = region[0] + static_cast<uint32_t>(bench_.below(region[1] / 4)) * 4;
        bench_.check(access(addr, bench_.chance(50), static_cast<uint32_t>(bench_.random())).error,
                     "access to %05x not refused", addr);
      }
    }
    for (int i = 0; i < 300; ++i) {
      const uint32_t addr = random_address(Space::kNone);
      bench_.check(access(addr, bench_.chance(50), static_cast<uint32_t>(bench_.random())).error,
                   "access to %05x not refused", addr);
    }
    bench_.check(total_handshakes() == 0, "a refused access was forwarded");
  }

  bool built(Space space) const {
    if (space == Space::kWave) return TB_ENABLE_WAVE;
    if (space == Space::kCoinc) return TB_ENABLE_COINC;
    return true;
  }

  void test_commit() {
    start();
    for (int round = 0; round < 40; ++round) {
      activity_.take_percent = 0;
      for (int i = 0; i < 10; ++i) {
        const int ch = static_cast<int>(bench_.below(kChannels));
        access(KP_CH_ADDR(ch, 4 * bench_.below(kCfgWords)), true,
               static_cast<uint32_t>(bench_.random()));
      }
      write(KP_COMMIT, KP_COMMIT_GO);
      bench_.check(read(KP_COMMIT) == kAllChannels, "COMMIT does not read all pending");
      activity_.take_percent = 3;
      idle(static_cast<int>(bench_.below(40)));
      read(KP_COMMIT);
    }
    // Commit in the cycle a channel takes: hold every take high across the write
    activity_.take_percent = 100;
    idle(2);
    bench_.check(read(KP_COMMIT) == 0, "takes did not clear pending");
    write(KP_COMMIT, KP_COMMIT_GO);
    activity_.take_percent = 0;
    idle(1);
    bench_.check(read(KP_COMMIT) == kAllChannels, "commit in a take cycle lost");
    // One channel taking in the commit cycle, the others idle
    activity_.take_percent = 100;
    idle(2);
    activity_.take_percent = 0;
    learn_write_waits();
    for (int ch = 0; ch < kChannels; ++ch) {
      const int64_t commit_edge = model_.edge + 1 + write_waits_;
      const Result result = access_with_takes(KP_COMMIT, KP_COMMIT_GO, commit_edge, 1u << ch);
      bench_.check(!result.error && result.edge == commit_edge,
                   "COMMIT completed at edge %" PRId64 " instead of %" PRId64, result.edge,
                   commit_edge);
      bench_.check(read(KP_COMMIT) == kAllChannels, "channel %d taking in the commit cycle", ch);
      activity_.take_percent = 100;
      idle(2);
      activity_.take_percent = 0;
      bench_.check(read(KP_COMMIT) == 0, "pending left after takes");
    }
  }

  // Write with ch_cfg_take forced at one edge
  Result access_with_takes(uint32_t addr, uint32_t value, int64_t edge, uint32_t takes) {
    forced_take_edge_ = edge;
    forced_takes_ = takes;
    Result result = access(addr, true, value);
    forced_take_edge_ = -1;
    return result;
  }

  // Write whose completing edge is `edge`, learnt from a probe write's wait states
  Result write_at(uint32_t addr, uint32_t value, int64_t edge) {
    const int64_t start_edge = edge - 1 - write_waits_;
    idle_until(start_edge);
    const Result result = access(addr, true, value);
    bench_.check(result.edge == edge, "write meant for edge %" PRId64 " completed at %" PRId64,
                 edge, result.edge);
    return result;
  }
  void learn_write_waits() { write_waits_ = access(KP_TIME_LOAD_HI, true, model_.load_hi).waits; }

  // PPS low at k-1, high at k and k+1
  void plan_pps_edge(int64_t k, int high = 2) {
    const int64_t offset = k - 1 - model_.edge;
    if (offset < 0 || !pps_plan_.empty() || activity_.random_pps)
      bench_.fatal("PPS edge at %" PRId64 " cannot be placed", k);
    for (int64_t i = 0; i < offset + 1; ++i) pps_plan_.push_back(0);
    for (int i = 0; i < high; ++i) pps_plan_.push_back(1);
  }

  void set_load(uint64_t value) {
    write(KP_TIME_LOAD_LO, static_cast<uint32_t>(value));
    write(KP_TIME_LOAD_HI, static_cast<uint32_t>(value >> 32));
  }

  void test_time_base() {
    start();
    // Count from reset: the first edge with rst_n high has C = 0
    bench_.check(model_.edge == 0 && dut_.time_now == 0, "time_now %012" PRIx64 " at edge 0",
                 static_cast<uint64_t>(dut_.time_now));
    idle(5);
    Result lo = access(KP_TIME_LO, false, 0);
    bench_.check(lo.rdata == static_cast<uint32_t>(lo.edge), "TIME_LO %u read at edge %" PRId64,
                 lo.rdata, lo.edge);
    bench_.check(read(KP_TIME_HI) == 0, "TIME_HI after reset");
    learn_write_waits();

    // Arm before edge k+2: loaded at k+2
    const uint64_t values[] = {0x0000FFFFFFFDull,  0x0000FFFFFFFEull, 0x0000FFFFFFFFull,
                               0xFFFFFFFFFFFEull,  0xFFFFFFFFFFFFull, 0x123400000000ull,
                               0x0000000000000ull, 0x00017FFFFFFEull};
    for (uint64_t value : values) {
      set_load(value);
      const int64_t arm_edge = model_.edge + 2 + write_waits_;
      write_at(KP_TIME_CTRL, KP_TIME_CTRL_ARM, arm_edge);
      const int64_t k = arm_edge + 2 + static_cast<int64_t>(bench_.below(4));
      plan_pps_edge(k);
      idle_until(k + 2);
      bench_.check(dut_.time_now == value, "time_now %012" PRIx64 " at edge k+2, load %012" PRIx64,
                   static_cast<uint64_t>(dut_.time_now), value);
      idle(1);
      bench_.check(read(KP_TIME_CTRL) == 0, "arm bit not cleared by the load");
      bench_.check((read(KP_IRQ_STATUS) & KP_IRQ_TIME_LOADED) != 0, "TIME_LOADED not set");
      write(KP_IRQ_STATUS, kIrqMask);
      idle(kTimeLag + 2);
    }

    // Arm write completing at k+1 loads, at k+2 waits for the next PPS edge
    for (int late = 0; late <= 1; ++late) {
      set_load(0x0000ABCD0000ull + static_cast<uint64_t>(late));
      const int64_t k = model_.edge + 6 + write_waits_;
      plan_pps_edge(k);
      write_at(KP_TIME_CTRL, KP_TIME_CTRL_ARM, k + 1 + late);
      idle_until(k + 3);
      bench_.check(model_.armed == (late != 0), "model arm after PPS");
      bench_.check(read(KP_TIME_CTRL) == (late ? KP_TIME_CTRL_ARM : 0u), "arm %s",
                   late ? "write in the load cycle did not wait" : "not used");
      const int64_t next = model_.edge + 4;
      plan_pps_edge(next, 3);
      idle_until(next + 3);
      bench_.check(read(KP_TIME_CTRL) == 0, "arm still set after the next PPS edge");
      idle(kTimeLag + 1);
    }

    // PPS with no arm: no load, PPS interrupt only
    write(KP_IRQ_STATUS, kIrqMask);
    const uint64_t before = dut_.time_now;
    plan_pps_edge(model_.edge + 3);
    idle(8);
    bench_.check(dut_.time_now == ((before + 8) & kTimeMask), "time moved by an unarmed PPS");
    bench_.check(read(KP_IRQ_STATUS) == KP_IRQ_PPS, "IRQ_STATUS after an unarmed PPS");

    // Loads closer together than the lag. Even rounds reload the same value
    // three edges later, armed in the first load cycle. Odd rounds take a new
    // low half five edges later.
    for (int round = 0; round < 8; ++round) {
      const bool close = round % 2 == 0;
      const uint64_t first = 0x0000FFFFFFF0ull + (static_cast<uint64_t>(round) << 40);
      set_load(first);
      const int64_t k = model_.edge + 4 + write_waits_;
      plan_pps_edge(k);
      const int gap = close ? 1 : 3;
      for (int i = 0; i < gap; ++i) pps_plan_.push_back(0);
      pps_plan_.push_back(1);
      pps_plan_.push_back(1);
      write_at(KP_TIME_CTRL, KP_TIME_CTRL_ARM, k - 1);
      uint64_t second = first;
      if (close) {
        write_at(KP_TIME_CTRL, KP_TIME_CTRL_ARM, k + 2);
      } else {
        second = (first & ~uint64_t{0xFFFFFFFF}) | (0x80000000u + static_cast<uint32_t>(round));
        write_at(KP_TIME_LOAD_LO, static_cast<uint32_t>(second), k + 3);
        write_at(KP_TIME_CTRL, KP_TIME_CTRL_ARM, k + 5 + write_waits_);
      }
      const int64_t second_load = k + 2 + gap + 2;
      idle_until(second_load);
      bench_.check(dut_.time_now == second,
                   "time_now %012" PRIx64 " at the second load, expected %012" PRIx64,
                   static_cast<uint64_t>(dut_.time_now), second);
      idle(kTimeLag + 4);
    }

    // TIME_LO holds the high half for TIME_HI
    set_load(0x00000FFFFFFF0ull);
    write(KP_TIME_CTRL, KP_TIME_CTRL_ARM);
    plan_pps_edge(model_.edge + 1);
    idle(4);
    lo = access(KP_TIME_LO, false, 0);
    idle(30);
    bench_.check((dut_.time_now >> 32) == 1, "high half did not move");
    const uint32_t hi = read(KP_TIME_HI);
    bench_.check(hi == 0 && lo.rdata >= 0xFFFFFFF0u, "TIME_HI %04x after TIME_LO %08x", hi,
                 lo.rdata);
    lo = access(KP_TIME_LO, false, 0);
    bench_.check(read(KP_TIME_HI) == 1, "TIME_HI after the carry");
  }

  void test_time_random() {
    start();
    activity_.random_pps = true;
    activity_.irq_percent = 2;
    for (int i = 0; i < 3000; ++i) {
      const unsigned pick = static_cast<unsigned>(bench_.below(100));
      if (pick < 20) {
        write(KP_TIME_CTRL, KP_TIME_CTRL_ARM);
      } else if (pick < 35) {
        uint32_t value = static_cast<uint32_t>(bench_.random());
        if (bench_.chance(30)) value = 0xFFFFFFFFu - static_cast<uint32_t>(bench_.below(4));
        write(KP_TIME_LOAD_LO, value);
      } else if (pick < 45) {
        write(KP_TIME_LOAD_HI,
              bench_.chance(30) ? 0xFFFFu : static_cast<uint32_t>(bench_.random()));
      } else if (pick < 65) {
        read(KP_TIME_LO);
      } else if (pick < 75) {
        read(KP_TIME_HI);
      } else if (pick < 85) {
        read(KP_TIME_CTRL);
      } else if (pick < 92) {
        write(KP_IRQ_STATUS, static_cast<uint32_t>(bench_.random()));
      } else {
        idle(static_cast<int>(bench_.below(20)));
      }
    }
  }

  void test_interrupts() {
    start();
    // Each source alone
    write(KP_IRQ_ENABLE, kIrqMask);
    for (int bit = 0; bit < kIrqBits; ++bit) {
      dut_.irq_set = 0;
      idle(1);
      bench_.check(!dut_.irq, "irq high with nothing pending");
      held_irq_ = 1u << bit;
      idle(1);
      held_irq_ = 0;
      bench_.check(dut_.irq, "irq low with bit %d pending", bit);
      bench_.check(read(KP_IRQ_STATUS) == (1u << bit), "IRQ_STATUS after bit %d", bit);
      write(KP_IRQ_ENABLE, kIrqMask & ~(1u << bit));
      bench_.check(!dut_.irq, "irq high with bit %d disabled", bit);
      write(KP_IRQ_ENABLE, kIrqMask);
      // A set in the cycle of the clear wins
      held_irq_ = 1u << bit;
      write(KP_IRQ_STATUS, 1u << bit);
      held_irq_ = 0;
      bench_.check(read(KP_IRQ_STATUS) == (1u << bit), "set lost to a clear in the same cycle");
      write(KP_IRQ_STATUS, 1u << bit);
      bench_.check(read(KP_IRQ_STATUS) == 0, "bit %d not cleared", bit);
    }
    // TIME_LOADED from our own load
    write(KP_IRQ_ENABLE, KP_IRQ_TIME_LOADED);
    write(KP_TIME_CTRL, KP_TIME_CTRL_ARM);
    plan_pps_edge(model_.edge + 1);
    idle(5);
    bench_.check(dut_.irq && read(KP_IRQ_STATUS) == (KP_IRQ_TIME_LOADED | KP_IRQ_PPS),
                 "TIME_LOADED interrupt");
    // Random sets, clears and enables
    activity_.irq_percent = 3;
    activity_.random_pps = true;
    for (int i = 0; i < 2000; ++i) {
      const unsigned pick = static_cast<unsigned>(bench_.below(100));
      if (pick < 30) {
        write(KP_IRQ_STATUS, static_cast<uint32_t>(bench_.random()));
      } else if (pick < 45) {
        write(KP_IRQ_ENABLE, static_cast<uint32_t>(bench_.random()));
      } else if (pick < 75) {
        read(KP_IRQ_STATUS);
      } else if (pick < 80) {
        write(KP_TIME_CTRL, KP_TIME_CTRL_ARM);
      } else {
        idle(static_cast<int>(bench_.below(10)));
      }
    }
  }

  // One access of any kind, for mixed traffic
  void random_access(bool allow_idle) {
    const unsigned pick = static_cast<unsigned>(bench_.below(100));
    Space space = Space::kGlobal;
    if (pick < 20) {
      space = Space::kTree;
    } else if (pick < 35) {
      space = Space::kDma;
    } else if (pick < 55) {
      const Space others[] = {Space::kWave, Space::kRate, Space::kCoinc, Space::kHist,
                              Space::kLed};
      space = others[bench_.below(5)];
      if (!built(space)) space = Space::kRate;
    } else if (pick < 70) {
      space = Space::kChannel;
    } else if (pick < 80) {
      space = Space::kCounter;
    } else if (pick < 90) {
      space = Space::kNone;
    }
    uint32_t addr = random_address(space);
    if (space == Space::kGlobal && bench_.chance(70))
      addr = 4 * static_cast<uint32_t>(bench_.below(17));
    const bool write = bench_.chance(50);
    uint32_t strb = 0xF;
    if (write && bench_.chance(10)) strb = static_cast<uint32_t>(bench_.below(15));
    access(addr, write, static_cast<uint32_t>(bench_.random()), strb);
    if (allow_idle && bench_.chance(30)) idle(static_cast<int>(bench_.below(4)));
  }

  void test_forwarding() {
    start();
    activity_.irq_percent = 1;
    activity_.event_percent = 2;
    activity_.take_percent = 2;
    const int delays[] = {0, 1, 3, 8};
    for (int delay : delays) {
      for (UnitPort* unit : units_) unit->max_delay = delay;
      for (int i = 0; i < 600; ++i) random_access(true);
    }
    // Every address bit reaches the units
    for (int bit = 2; bit < 14; ++bit) {
      access(KP_TREE_BASE + (1u << bit), bench_.chance(50), static_cast<uint32_t>(bench_.random()));
    }
    access(KP_TREE_BASE + kTreeSize - 4, false, 0);
    if (TB_ENABLE_FIT) {
      for (int bit = 2; bit < 17; ++bit)
        access(KP_FIT_BASE + (1u << bit), bench_.chance(50), static_cast<uint32_t>(bench_.random()));
      access(KP_FIT_BASE + kFitSize - 4, false, 0);
    }
    access(KP_DMA_BASE + kDmaSize - 4, true, 0x12345678u);
    access(KP_DMA_PROTOCOL_ERRORS, false, 0);

    // Both ends of every forwarded region, and the split of the counter pages
    std::vector<uint32_t> bounds = {KP_COUNTER_ADDR(0, 0),
                                    KP_COUNTER_ADDR(0, kCounterSplit - 4),
                                    KP_COUNTER_ADDR(kChannels - 1, kCounterSplit - 4),
                                    KP_COUNTER_BASE + kChannels * KP_COUNTER_STRIDE,
                                    KP_COUNTER_BASE + kRateSize - 4,
                                    KP_HIST_CTRL_BASE,
                                    KP_HIST_CTRL_BASE + kHistCtrlSize - 4,
                                    KP_HIST_WINDOW_BASE,
                                    KP_HIST_WINDOW_BASE + kHistWindowSize - 4};
    if (TB_ENABLE_WAVE) {
      bounds.push_back(KP_WAVE_BASE);
      bounds.push_back(KP_WAVE_BASE + kWaveSize - 4);
    }
    if (TB_ENABLE_COINC) {
      bounds.push_back(KP_COINC_BASE);
      bounds.push_back(KP_COINC_BASE + kCoincSize - 4);
    }
    bounds.push_back(kLedBase);
    bounds.push_back(kLedBase + kLedSize - 4);
    if (TB_ENABLE_PSD_MAP) {
      bounds.push_back(KP_BOUNDARY_BASE);
      bounds.push_back(KP_BOUNDARY_BASE + kBoundarySize - 4);
    }
    if (TB_ENABLE_FIT) {
      bounds.push_back(KP_FIT_BASE);
      bounds.push_back(KP_FIT_BASE + kFitSize - 4);
    }
    for (uint32_t addr : bounds) {
      const uint64_t before = total_handshakes();
      access(addr, bench_.chance(50), static_cast<uint32_t>(bench_.random()));
      bench_.check(total_handshakes() == before + 1, "access to %05x not forwarded", addr);
    }

    for (const UnitPort* unit : units_) {
      const bool expected = built(unit->space);
      bench_.check(expected ? unit->handshakes > 60 : unit->handshakes == 0,
                   "%" PRIu64 " transfers forwarded to the %s port", unit->handshakes, unit->name);
    }
    for (UnitPort* unit : units_) unit->max_delay = 4;
  }

  void test_counters() {
    start();
    activity_.event_percent = 30;
    for (int i = 0; i < 1500; ++i) {
      const int ch = static_cast<int>(bench_.below(kChannels));
      read(KP_COUNTER_ADDR(ch, bench_.chance(50) ? KP_CNT_TRIGGERS : KP_CNT_ROB_DROP));
      if (bench_.chance(20)) idle(static_cast<int>(bench_.below(20)));
    }
    // Saturation, where the counters are narrow enough to reach it
    if (TB_COUNT_W > 16) return;
    activity_.event_percent = 50;
    idle(static_cast<int>(4 * kCountMax));
    for (int ch = 0; ch < kChannels; ++ch) {
      bench_.check(read(KP_COUNTER_ADDR(ch, KP_CNT_TRIGGERS)) == kCountMax,
                   "TRIGGERS of channel %d did not saturate", ch);
      bench_.check(read(KP_COUNTER_ADDR(ch, KP_CNT_ROB_DROP)) == kCountMax,
                   "ROB_DROP of channel %d did not saturate", ch);
    }
  }
};

}  // namespace

int main(int argc, char** argv) {
  CsrBench bench(argc, argv);
  return bench.run();
}
