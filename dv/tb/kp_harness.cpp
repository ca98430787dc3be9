// Top-level testbench of kp_top
#include "kp_harness.h"

#include <algorithm>
#include <cmath>
#include <utility>

namespace kp {

namespace {

constexpr int kFields = 22;
const char* const kFieldNames[kFields] = {"TIMESTAMP", "FINE",     "CHANNEL",   "CLASS",     "BANK",     "CAPTURED",
                                          "VETO",      "PU_POST",  "TOTAL",     "SHORT",     "TAIL",     "PEAK",
                                          "RISE",      "TOT",      "MULT",      "REASONS",   "SEQUENCE", "SHIFT",
                                          "RECOVERED", "reserved", "FIT_RECORD", "LED"};
const char* const kFitFeatureNames[4] = {"FIT_A", "FIT_B", "FIT_ENERGY", "FIT_RESIDUAL"};

void record_fields(const uint32_t* w, long long field[kFields]) {
    field[0] = (long long)KP_REC_TIMESTAMP(w);
    field[1] = KP_REC_FINE(w);
    field[2] = KP_REC_CHANNEL(w);
    field[3] = KP_REC_CLASS(w);
    field[4] = KP_REC_BANK(w);
    field[5] = KP_REC_CAPTURED(w);
    field[6] = KP_REC_VETO(w);
    field[7] = KP_REC_PU_POST(w);
    field[8] = KP_REC_TOTAL(w);
    field[9] = KP_REC_SHORT(w);
    field[10] = KP_REC_TAIL(w);
    field[11] = KP_REC_PEAK(w);
    field[12] = KP_REC_RISE(w);
    field[13] = KP_REC_TOT(w);
    field[14] = KP_REC_MULT(w);
    field[15] = KP_REC_REASONS(w);
    field[16] = KP_REC_SEQUENCE(w);
    field[17] = (w[6] >> 28) | (w[7] & 0xFFF) << 4;
    field[18] = KP_REC_RECOVERED(w);
    field[19] = (w[7] >> 15) & 1;
    field[20] = KP_REC_FIT_RECORD(w);
    field[21] = KP_REC_LED(w);
}

// led_fire is a port of kp_top once the LED unit is in; a build without it reads the level low
template <typename T>
auto led_fire_of(const T& d, int) -> decltype(bool(d.led_fire)) {
    return d.led_fire;
}
template <typename T>
bool led_fire_of(const T&, long) {
    return false;
}
template <typename T>
constexpr auto has_led_fire(int) -> decltype(std::declval<T>().led_fire, bool()) {
    return true;
}
template <typename T>
constexpr bool has_led_fire(long) {
    return false;
}

// Box-Muller on the raw generator, as the lanes do
double gaussian(std::mt19937_64& random) {
    const double scale = 1.0 / 18446744073709551616.0;
    const double u1 = (double(random()) + 1.0) * scale;
    const double u2 = double(random()) * scale;
    return std::sqrt(-2.0 * std::log(u1)) * std::cos(2.0 * M_PI * u2);
}

bool in_fit_region(uint32_t address) { return address >= KP_FIT_BASE && address < 0x40000u; }

}  // namespace

// Settings shared by the tests

ChannelSetup standard_channel(int offset_lsb, int long_gate) {
    ChannelSetup s;
    s.word[0] = KP_CH_CTRL_ENABLE | KP_CH_CTRL_BL_LOG2(6) | KP_CH_CTRL_TAIL_SEL(0);
    s.word[1] = KP_CH_ARM_THR(40) | KP_CH_ARM_FREEZE(256);
    s.word[2] = KP_CH_CFD_FRACTION(16) | KP_CH_CFD_DELAY(3);
    s.word[3] = KP_CH_TIMING_ARM_TMO(32) | KP_CH_TIMING_HOLDOFF(64);
    s.word[4] = KP_GATE(-8, long_gate - 1);
    s.word[5] = KP_GATE(-8, 12);
    s.word[6] = KP_GATE(13, long_gate - 1);
    s.word[7] = KP_GATE(30, long_gate - 1);
    s.word[8] = KP_GATE(60, long_gate - 1);
    s.word[9] = KP_GATE(-4, 20);
    s.word[10] = 40;

    // Pile-up threshold at its top so that only fault tests see pile-up
    s.word[11] = 0x3FFFu << 16;
    // Drift, stuck-bit and over-range detectors off; the fault tests turn them on
    s.word[12] = 0;
    s.word[13] = uint32_t(offset_lsb * 64) & 0xFFFFF;

    // SHIFT only where a test aims at it: a pulse just after the gate would set it otherwise
    s.word[14] = 0xFFFF;
    return s;
}

// Every detector on, at levels that 3 LSB noise and clean pulses of up to 3000 LSB never reach:
// pile-up threshold 40 LSB with a 255-sample pre-gate and 64-sample post-gate window, SHIFT_LIMIT
// 10 LSB (a 3000 LSB neutron still stands 5 LSB high after a 200-sample gate), DRIFT_DIST 40 LSB,
// DRIFT_SLOPE 4 LSB, over-range runs longer than a muon, and the hold window on the three low bits
// that 3 LSB noise moves. Holdoff 300 with a freeze timeout of 1000 keeps the slow tails out of the
// baseline. The stuck windows stay off, because a window that ends on a pulse's first samples sees
// its middle bits constant under a changing top bit, and the verdict over each event's span remains. Tail3 is off, because from sample 60 a 300 LSB pulse
// leaves a tail that noise drives negative about one time in fifty.
ChannelSetup use_case_channel(int offset_lsb) {
    ChannelSetup s = standard_channel(offset_lsb);
    s.word[1] = KP_CH_ARM_THR(40) | KP_CH_ARM_FREEZE(1000);
    s.word[3] = KP_CH_TIMING_ARM_TMO(32) | KP_CH_TIMING_HOLDOFF(300);
    s.word[8] = KP_GATE_OFF;
    s.word[11] = 255u | 64u << 8 | 40u << 16;
    s.word[12] = uint32_t(40 * 64) | uint32_t(4 * 64) << 16;
    s.word[14] = 10 * 64;
    s.word[15] = 100u | KP_CH_FAULT_NOISE_BITS(3);
    return s;
}

// Peak splits energy bands, then tail1 against total splits shape
ForestBank shape_forest(int trees, bool inverted) {
    ForestBank bank{};
    bank.trees = trees;
    bank.neutron_thr = 8;
    bank.gamma_thr = -8;
    const int sign = inverted ? -1 : 1;
    for (int t = 0; t < trees; t++) {
        bank.node[t][0] = node_threshold(5, 64 * (600 + 50 * t), child_node(1), child_node(2));
        bank.node[t][1] =
            node_ratio(2, 0, 100, uint16_t(44 + t), child_leaf(4 * sign), child_leaf(-4 * sign));
        bank.node[t][2] = node_ratio(2, 0, 100, 46, child_leaf(2 * sign), child_leaf(-2 * sign));
    }
    return bank;
}

// Harness

Harness::Harness(int argc, char** argv, const char* name, uint64_t max_cycles)
    : bench(argc, argv, name, max_cycles), axi(0) {
    seed = bench.random();
    axi = AxiSlave(named_seed("axi", seed));
    build.coinc = TB_ENABLE_COINC;
    build.fit = TB_ENABLE_FIT;
    model = BlockModel(build);
    seed_lanes(seed);
    for (int c = 0; c < kNumChannels; c++)
        led_spread_[c].seed(named_seed("led" + std::to_string(c), seed));
    fit_monitor_sink = [this](const SlotReport& report) { closes.push_back(report); };
}

void Harness::seed_lanes(uint64_t lane_seed) {
    lanes.clear();
    for (int c = 0; c < kNumChannels; c++)
        lanes.emplace_back(named_seed("lane" + std::to_string(c), lane_seed), 100 + 7 * c, 3.0);
}

void Harness::drive() {
    Vdut& d = *bench.dut;
    d.rst_n = rst_n_;

    // Lanes
    uint16_t valid = 0, overrange = 0;
    for (int c = 0; c < kNumChannels; c++) {
        if (drift_[c] && !lanes[c].has_gain()) lanes[c].set_gain(drift_[c]);
        lane_now_[c] = lanes[c].sample(model.index());
        if (invalid_lanes_) lane_now_[c].valid = false;
        if (lane_now_[c].valid) valid |= uint16_t(1u << c);
        if (lane_now_[c].overrange) overrange |= uint16_t(1u << c);
        const uint32_t code = uint32_t(lane_now_[c].x) & 0x3FFF;
        for (int b = 0; b < 14; b++) {
            const int bit = 14 * c + b;
            if ((code >> b) & 1)
                d.s_adc_data[bit / 32] |= 1u << (bit % 32);
            else
                d.s_adc_data[bit / 32] &= ~(1u << (bit % 32));
        }
    }
    d.s_adc_valid = valid;
    d.s_adc_overrange = overrange;

    // APB, which may start in the first cycle after reset
    if (!rst_n_ && apb_current_) {
        apb_current_->aborted = apb_current_->done = true;
        apb_current_.reset();
        apb_access_phase_ = false;
    }
    if (rst_n_ && !apb_current_ && !apb_queue_.empty()) {
        apb_current_ = apb_queue_.front();
        apb_queue_.pop_front();
        apb_access_phase_ = false;
    }
    d.s_apb_psel = apb_current_ != nullptr;
    d.s_apb_penable = apb_current_ && apb_access_phase_;
    d.s_apb_paddr = apb_current_ ? apb_current_->address : 0;
    d.s_apb_pwrite = apb_current_ && apb_current_->write;
    d.s_apb_pwdata = apb_current_ ? apb_current_->data : 0;
    d.s_apb_pstrb = apb_current_ ? apb_current_->strobe : 0xF;
    d.s_apb_pprot = 0;

    // AXI slave
    const AxiWriteSlave out = axi.outputs();
    d.m_axi_awready = out.awready;
    d.m_axi_wready = out.wready;
    d.m_axi_bvalid = out.bvalid;
    d.m_axi_bid = out.bid;
    d.m_axi_bresp = out.bresp;
    pps_now_ = false;
    for (const auto& pulse : pps_pulses)
        pps_now_ |= model.index() >= pulse.first && model.index() < pulse.first + pulse.second;
    d.pps = pps_now_;
}

void Harness::observe_and_clock() {
    Vdut& d = *bench.dut;
    bench.settle();

    AxiWriteMaster m;
    m.awid = d.m_axi_awid;
    m.awaddr = d.m_axi_awaddr;
    m.awlen = d.m_axi_awlen;
    m.awsize = d.m_axi_awsize;
    m.awburst = d.m_axi_awburst;
    m.awlock = d.m_axi_awlock;
    m.awcache = d.m_axi_awcache;
    m.awprot = d.m_axi_awprot;
    m.awqos = d.m_axi_awqos;
    m.awvalid = d.m_axi_awvalid;
    for (int i = 0; i < 4; i++)
        m.wdata[i] = d.m_axi_wdata[i];
    m.wstrb = d.m_axi_wstrb;
    m.wlast = d.m_axi_wlast;
    m.wvalid = d.m_axi_wvalid;
    m.bready = d.m_axi_bready;
    const bool pready = d.s_apb_pready;
    const uint32_t prdata = d.s_apb_prdata;
    const bool pslverr = d.s_apb_pslverr;

    if (!rst_n_)
        bench.check(!pready && !m.awvalid && !m.wvalid && !m.bready,
                    "PREADY, AWVALID, WVALID or BREADY high during reset");

    bench.tick();

    if (!rst_n_) {
        if (reset_fabric_) axi.reset();
        return;
    }

    // Edge seen by the model, then the register writes completed at it. CTRL.RUN governs arming
    // from its own edge, so the model takes that write first.
    const bool completes = apb_current_ && apb_access_phase_ && pready;
    const bool run_write = completes && apb_current_->write && apb_current_->address == KP_CTRL;
    if (run_write) apb_current_->model_accepts = model.apb_write(KP_CTRL, apb_current_->data);
    model.step(lane_now_, pps_now_);
    axi.edge(m, bench.cycle());
    if (completes) {
        ApbAccess& a = *apb_current_;
        a.done = true;
        a.rdata = prdata;
        a.slverr = pslverr;
        a.index = model.index() - 1;
        check_fit_access(a);
        if (a.write && !run_write) a.model_accepts = model.apb_write(a.address, a.data);
        if (a.write && in_fit_region(a.address))
            bench.check(a.slverr != a.model_accepts, "fit write 0x%05x <- 0x%08x %s, model %s", a.address, a.data,
                        a.slverr ? "refused" : "accepted", a.model_accepts ? "accepts" : "refuses");
        apb_current_.reset();
        apb_access_phase_ = false;
    } else if (apb_current_) {
        apb_access_phase_ = true;
    }
    observe_led(led_fire_of(d, 0));
    for (auto& hook : after_edge)
        hook();
}

// led_fire as it stands after edge n is sampled at n + 1. A rise at edge f lights every lit lane
// from f + lag.
void Harness::observe_led(bool level) {
    const int64_t n = model.index() - 1;
    if (led_port())
        bench.check(level == model.led().fire_level(n + 1), "led_fire %d after edge %lld, model %d", int(level),
                    (long long)n, int(model.led().fire_level(n + 1)));
    if (level && !led_level_) {
        fires_seen.push_back(n);
        for (int c = 0; c < kNumChannels; c++) {
            if (!((lit_ >> c) & 1)) continue;
            const LedLight& light = led_light[c];
            Pulse pulse;
            pulse.start = double(n + light.lag);
            pulse.amplitude = light.amplitude * (1.0 + light.spread * gaussian(led_spread_[c]));
            pulse.shape = light.shape;
            lanes[c].add_pulse(pulse);
        }
    }
    led_level_ = level;
}

void Harness::cycle() {
    drive();
    observe_and_clock();
    if (rst_n_ && consume && ring_size != 0) poll_ring();
    if (rst_n_ && watch_gains) watch_gain_updates();
}

// A GAIN read posted at each update's write edge; the value is checked against the model's GAIN
// history at the edges before the read completed, as led_read() does
void Harness::watch_gain_updates() {
    const std::vector<LedUpdate>& updates = model.led().updates();
    const int64_t n = model.index() - 1;
    for (; next_watched_ < updates.size() && updates[next_watched_].write_edge() <= n; next_watched_++) {
        const LedUpdate& u = updates[next_watched_];
        if (!u.cancelled) gain_reads_.push_back({u.channel, post(KP_LED_GAIN(uint32_t(u.channel)), 0, false)});
    }
    while (!gain_reads_.empty() && gain_reads_.front().second->done) {
        const int c = gain_reads_.front().first;
        const ApbAccess a = *gain_reads_.front().second;
        gain_reads_.pop_front();
        if (a.aborted) continue;
        const uint16_t before = model.led().gain_after(c, a.index - 1);
        const uint16_t earlier = model.led().gain_after(c, a.index - 2);
        bench.check(!a.slverr && (a.rdata == before || a.rdata == earlier),
                    "GAIN of channel %d read 0x%04x at edge %lld, model 0x%04x (0x%04x an edge earlier)", c, a.rdata,
                    (long long)a.index, before, earlier);
        gains_watched++;
    }
}

void Harness::run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles; i++)
        cycle();
}

// The fabric port leaves reset with the block unless the test drained it first
void Harness::reset(int cycles, bool with_fabric) {
    for (auto& queued : apb_queue_)
        queued->aborted = queued->done = true;
    apb_queue_.clear();
    rst_n_ = false;
    reset_fabric_ = with_fabric;
    for (int i = 0; i < cycles; i++)
        cycle();
    rst_n_ = true;
    model.reset();
    closes.clear();
    if (with_fabric) axi.reset();
    ring_size = 0;
    ring_tail = 0;
    ring_read_.reset();
    ring_write_.reset();
    pps_pulses.clear();
    for (Lane& lane : lanes)
        lane.restart();
    led_level_ = false;
    fires_seen.clear();
    next_watched_ = 0;
    gain_reads_.clear();
    if (after_reset) after_reset();
}

// APB

std::shared_ptr<ApbAccess> Harness::post(uint32_t address, uint32_t data, bool write) {
    auto access = std::make_shared<ApbAccess>();
    access->address = address;
    access->data = data;
    access->write = write;
    apb_queue_.push_back(access);
    return access;
}

ApbAccess Harness::write(uint32_t address, uint32_t data) {
    auto access = post(address, data, true);
    while (!access->done)
        cycle();
    return *access;
}

uint32_t Harness::read(uint32_t address, bool* slverr) {
    auto access = post(address, 0, false);
    while (!access->done)
        cycle();
    if (slverr) *slverr = access->slverr;
    return access->rdata;
}

void Harness::expect_write(uint32_t address, uint32_t data, bool refused, const char* what) {
    const ApbAccess a = write(address, data);
    bench.check(a.slverr == refused, "%s: write 0x%05x <- 0x%08x %s, expected %s", what, address, data,
                a.slverr ? "refused" : "accepted", refused ? "refused" : "accepted");
}

// The model decides whether the write is refused. A write to the fit region is checked as it completes.
bool Harness::model_write(uint32_t address, uint32_t data, const char* what) {
    const ApbAccess a = write(address, data);
    bench.check(in_fit_region(address) || a.slverr != a.model_accepts, "%s: write 0x%05x <- 0x%08x %s, model %s", what,
                address, data, a.slverr ? "refused" : "accepted", a.model_accepts ? "accepts" : "refuses");
    return a.model_accepts;
}

// Before the model takes the access: the CLEAR walk holds back what must wait for it, TREE_STATUS
// shows CLEARED and WALK, and a fit read returns the model's word
void Harness::check_fit_access(const ApbAccess& a) {
    bench.check(!model.waits_for_walk(a.address, a.write, a.data) || !model.walk_running(a.index),
                "%s 0x%05x completed at edge %lld inside the CLEAR walk, which ends at %lld", a.write ? "write" : "read",
                a.address, (long long)a.index, (long long)model.walk_end());
    if (a.write) return;
    if (a.address == KP_TREE_STATUS) {
        const uint32_t seen = a.rdata & (KP_TREE_STATUS_CLEARED(0) | KP_TREE_STATUS_CLEARED(1) | KP_TREE_STATUS_WALK);
        const uint32_t want = model.tree_status_fit(a.index);
        bench.check(seen == want, "TREE_STATUS CLEARED and WALK 0x%03x at edge %lld, model 0x%03x", seen,
                    (long long)a.index, want);
    }
    if (!in_fit_region(a.address)) return;
    uint32_t want = 0;
    bool known = true;
    const bool answered = model.fit_read(a.address, want, known);
    bench.check(a.slverr != answered, "fit read 0x%05x %s, model %s", a.address, a.slverr ? "refused" : "answered",
                answered ? "answers" : "refuses");
    bench.check(known, "fit read 0x%05x of a weight word that was never written or cleared", a.address);
    bench.check(!known || a.rdata == want, "fit read 0x%05x returned 0x%08x, model 0x%08x", a.address, a.rdata, want);
}

// Set-up

// The recovery words are written only where the setup or the shadow holds a set bit, so that a
// set-up without recovery takes the cycles it always did
void Harness::configure_channel(int channel, const ChannelSetup& setup) {
    for (int i = 0; i < kConfigWords; i++)
        if (i < 16 || setup.word[i] != 0 || model.channel(channel).shadow[i] != 0)
            expect_write(KP_CH_ADDR(channel, 4u * i), setup.word[i], false, "channel shadow");
}

void Harness::load_bank(int bank, const ForestBank& forest) {
    expect_write(KP_TREE_BANK_TREES(bank), uint32_t(forest.trees), false, "tree count");
    expect_write(KP_TREE_BANK_NEUTRON(bank), uint16_t(forest.neutron_thr), false, "neutron threshold");
    expect_write(KP_TREE_BANK_GAMMA(bank), uint16_t(forest.gamma_thr), false, "gamma threshold");
    for (int t = 0; t < forest.trees; t++)
        for (int n = 0; n < kTreeNodes; n++) {
            const uint64_t word = forest.node[t][n];
            if (word == 0 && n != 0) continue;
            expect_write(KP_TREE_NODE_LO(bank, t, n), uint32_t(word), false, "node low word");
            expect_write(KP_TREE_NODE_HI(bank, t, n), uint32_t(word >> 32), false, "node high word");
        }
    expect_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(bank), false, "validate");
}

bool Harness::write_fit_setting(int bank, int channel, uint32_t word) {
    const uint32_t b = uint32_t(bank);
    return write(channel < 0 ? KP_FIT_SETTING_ALL(b) : KP_FIT_SETTING(b, uint32_t(channel)), word).model_accepts;
}

bool Harness::write_fit_weight(int bank, int channel, int phase, int entry, uint32_t word) {
    const uint32_t b = uint32_t(bank), p = uint32_t(phase), i = uint32_t(entry);
    return write(channel < 0 ? KP_FIT_WEIGHT_ALL(b, p, i) : KP_FIT_WEIGHT(b, uint32_t(channel), p, i), word).model_accepts;
}

void Harness::load_fit(int bank, int channel, uint32_t setting, const FitWeights& weights) {
    bench.check(write_fit_setting(bank, channel, setting), "fit setting 0x%08x of bank %d channel %d refused", setting,
                bank, channel);
    bool accepted = true;
    for (int p = 0; p < kFitPhases; p++)
        for (int i = 0; i < weights.length; i++)
            accepted = write_fit_weight(bank, channel, p, i, weights.word[p][i]) && accepted;
    bench.check(accepted, "fit weights of bank %d channel %d refused", bank, channel);
}

bool Harness::clear_bank(int bank) {
    const bool accepted = model_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(uint32_t(bank)), "CLEAR");
    while (model.walk_running(model.index()))
        cycle();
    return accepted;
}

// With gap set, every lane is invalid from before the COMMIT write until two edges after it. The
// restorer then starts its first window at the first valid candidate, whatever cycle the channel
// took the set in; baseline_commit checks the plain commit.
void Harness::commit(bool gap) {
    invalid_lanes_ = gap;
    if (gap) run(20);
    expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");
    run(2);
    invalid_lanes_ = false;
}

void Harness::set_run(bool run) { expect_write(KP_CTRL, run ? KP_CTRL_RUN : 0, false, "CTRL"); }

// Bank 1 first, because bank 0 is active after reset and cannot be written
void Harness::standard_setup(int offset_lsb, uint32_t channel_mask, bool gap_commit) {
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup setup = standard_channel(lanes[c].offset() + offset_lsb);
        if (!((channel_mask >> c) & 1)) setup.word[0] &= ~KP_CH_CTRL_ENABLE;
        configure_channel(c, setup);
    }
    commit(gap_commit);
    load_bank(1, shape_forest(8, false));
    expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
}

void Harness::start_ring(uint32_t size_bytes, bool enable, uint32_t flush_timeout) {
    expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_BASE_LO), uint32_t(ring_base), false, "ring base");
    expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_BASE_HI), uint32_t(ring_base >> 32), false, "ring base");
    expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_SIZE), size_bytes, false, "ring size");
    expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_FLUSH_TIMEOUT), flush_timeout, false, "flush timeout");
    if (enable) expect_write(KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL), KP_RING_CTRL_ENABLE, false, "ring enable");
    ring_size = size_bytes;
    ring_tail = 0;
}

// Host ring consumer: read HEAD, copy the records from the tail up to it, then write TAIL

void Harness::poll_ring() {
    if (ring_write_ && ring_write_->done) {
        bench.check(!ring_write_->slverr || ring_write_->aborted, "TAIL write refused");
        ring_write_.reset();
    }
    if (ring_read_ && ring_read_->done) {
        const uint32_t head = ring_read_->rdata & 0xFFFFFF;
        const bool aborted = ring_read_->aborted;
        ring_read_.reset();
        if (aborted) return;
        bench.check(head < ring_size && head % 32 == 0, "HEAD 0x%x outside the ring", head);
        if (head >= ring_size || head == ring_tail) return;
        for (uint32_t offset = ring_tail; offset != head; offset = (offset + 32) % ring_size) {
            std::array<uint32_t, kRecordWords> record;
            for (int i = 0; i < kRecordWords; i++)
                record[i] = axi.read32(ring_base + offset + 4u * i);
            received.push_back(record);
        }
        ring_tail = head;
        ring_write_ = post(KP_RING_ADDR(KP_RING_RECORD, KP_RING_TAIL), head, true);
        return;
    }
    if (!ring_read_ && !ring_write_ && bench.cycle() >= next_poll_) {
        ring_read_ = post(KP_RING_ADDR(KP_RING_RECORD, KP_RING_HEAD), 0, false);
        next_poll_ = bench.cycle() + uint64_t(poll_period);
    }
}

// End of a test

void Harness::drain(uint64_t limit) {
    // Every event closed, then the ROB and the ring empty
    run(2000);
    const uint64_t start = bench.cycle();
    while (bench.cycle() - start < limit) {
        const bool rob_empty = (read(KP_ROB_STATUS) & 0x7F) == 0;
        const uint32_t status = read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS));
        if (rob_empty && (status & KP_RING_STATUS_IDLE) && !axi.busy()) break;
        run(500);
    }
    bench.check(bench.cycle() - start < limit, "ROB or record ring not idle %llu cycles after the last pulse",
                (unsigned long long)limit);
    if (consume && ring_size != 0) {
        next_poll_ = 0;
        for (int i = 0; i < 40 && (ring_read_ || ring_write_ || next_poll_ <= bench.cycle()); i++)
            run(10);
    }
}

RingCounters Harness::ring_counters() {
    RingCounters r;
    r.written = read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_WRITTEN));
    r.drop_full = read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_DROP_FULL));
    r.drop_error = read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_DROP_ERROR));
    r.drop_disabled = read(KP_RING_ADDR(KP_RING_RECORD, KP_RING_DROP_DISABLED));
    return r;
}

// Records in ring order against the model's events in close order
void Harness::check_records(const CheckOptions& options) {
    const std::vector<Event> expected = model.events();
    uint64_t differ[kFields] = {};
    size_t next = 0;
    long long last_sequence = -1;
    int reported = 0;

    for (const auto& record : received) {
        long long seen[kFields];
        record_fields(record.data(), seen);
        size_t match = next;
        while (match < expected.size() &&
               !(expected[match].channel == seen[2] && (long long)expected[match].timestamp == seen[0]))
            match++;
        if (match == expected.size()) {
            bench.check(false, "record of channel %lld at %lld matches no event of the model", seen[2], seen[0]);
            continue;
        }
        bench.check(!options.expect_no_drops || match == next,
                    "record of channel %lld at %lld arrived after %zu events of the model were skipped", seen[2],
                    seen[0], match - next);

        uint32_t words[kRecordWords];
        const Event& event = expected[match];
        event.encode(words, uint32_t(match));
        long long want[kFields];
        record_fields(words, want);

        // A ROB drop takes no sequence number, a ring drop does
        if (options.rob_drops) {
            bench.check(seen[16] > last_sequence || last_sequence > 0xFF00, "SEQUENCE %lld does not follow %lld",
                        seen[16], last_sequence);
            want[16] = seen[16];
        }
        last_sequence = seen[16];

        for (int f = 0; f < kFields; f++) {
            if (want[f] == seen[f]) continue;
            differ[f]++;
            if (reported++ < 20)
                std::printf("  channel %d t %lld edge %lld %s: expected %lld, seen %lld\n", event.channel, (long long)event.t,
                            (long long)event.trigger_edge, kFieldNames[f], want[f], seen[f]);
        }
        records_checked++;
        next = match + 1;
    }
    for (int f = 0; f < kFields; f++)
        bench.check(differ[f] == 0, "%s differs in %llu records", kFieldNames[f], (unsigned long long)differ[f]);
    if (options.expect_no_drops)
        bench.check(received.size() == expected.size(), "%zu records for %zu triggers of the model",
                    received.size(), expected.size());
    check_fit_features(options);
}

// Closes of one channel come in the order of t + Eclose, which is the model's close order. A check
// while events are still open (expect_no_drops clear) compares the events both sides have so far.
void Harness::check_fit_features(const CheckOptions& options) {
    bench.check(fit_monitor_attached || !options.fit_features, "no fit monitor bound to compare features with");
    if (!fit_monitor_attached) return;
    std::vector<const Event*> expected[kNumChannels];
    const std::vector<Event> events = model.events();
    for (const Event& event : events)
        expected[event.channel].push_back(&event);

    size_t next[kNumChannels] = {};
    uint64_t differ[4] = {};
    uint64_t checked = 0, not_final = 0, unknown = 0;
    int reported = 0;
    for (const SlotReport& report : closes) {
        const int c = report.slot / 2;
        if (next[c] == expected[c].size()) {
            bench.check(!options.expect_no_drops, "slot %d closed with no event of the model left on channel %d",
                        report.slot, c);
            continue;
        }
        const Event& event = *expected[c][next[c]++];
        not_final += report.final_bits != (1u << kNumFeatures) - 1;
        unknown += event.fit_unknown;
        for (int f = 0; f < 4; f++) {
            if (report.feature[8 + f] == event.feature[8 + f]) continue;
            differ[f]++;
            if (reported++ < 20)
                std::printf("  channel %d t %lld %s: expected %d, seen %d\n", c, (long long)event.t,
                            kFitFeatureNames[f], event.feature[8 + f], report.feature[8 + f]);
        }
        checked++;
    }
    fit_events_checked = checked;
    for (int f = 0; f < 4; f++)
        bench.check(differ[f] == 0, "%s differs in %llu events", kFitFeatureNames[f], (unsigned long long)differ[f]);
    bench.check(not_final == 0, "%llu slots closed before all twelve features were final", (unsigned long long)not_final);
    bench.check(unknown == 0, "%llu events fitted with weight words never written or cleared",
                (unsigned long long)unknown);
    for (int c = 0; c < kNumChannels && options.expect_no_drops; c++)
        bench.check(next[c] == expected[c].size(), "channel %d: %zu slot closes for %zu events of the model", c,
                    next[c], expected[c].size());
}

// Every trigger yields exactly one record or one counted drop
void Harness::check_counters(const CheckOptions& options) {
    uint64_t rob_drops = 0;
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t triggers = read(KP_COUNTER_ADDR(c, KP_CNT_TRIGGERS));
        const uint32_t drops = read(KP_COUNTER_ADDR(c, KP_CNT_ROB_DROP));
        bench.check(triggers == uint32_t(model.channel(c).triggers), "channel %d TRIGGERS %u, model %llu", c,
                    triggers, (unsigned long long)model.channel(c).triggers);
        rob_drops += drops;
    }
    const RingCounters r = ring_counters();
    const uint64_t accounted = uint64_t(r.written) + r.drop_full + r.drop_error + r.drop_disabled + rob_drops;
    bench.check(accounted == model.triggers(),
                "written %u + full %u + error %u + disabled %u + ROB %llu = %llu, model triggers %llu", r.written,
                r.drop_full, r.drop_error, r.drop_disabled, (unsigned long long)rob_drops,
                (unsigned long long)accounted, (unsigned long long)model.triggers());
    if (consume && ring_size != 0)
        bench.check(r.written == received.size(), "WRITTEN %u, host read %zu records", r.written, received.size());
    if (options.expect_no_drops)
        bench.check(accounted == r.written, "drops where none were expected: full %u error %u disabled %u ROB %llu",
                    r.drop_full, r.drop_error, r.drop_disabled, (unsigned long long)rob_drops);
    const uint32_t tree_faults = read(KP_TREE_FAULTS);
    bench.check(tree_faults >= model.table_faults() && tree_faults <= model.table_faults_max(),
                "TREE_FAULTS %u, model %llu to %llu", tree_faults, (unsigned long long)model.table_faults(),
                (unsigned long long)model.table_faults_max());
    bench.check(read(KP_DMA_PROTOCOL_ERRORS) == axi.stray_sent(), "DMA_PROTOCOL_ERRORS against %llu stray responses",
                (unsigned long long)axi.stray_sent());
    bench.check(options.allow_ambiguous || model.ambiguous() == 0,
                "stimulus met a slot that may or may not be free (%llu times)",
                (unsigned long long)model.ambiguous());
    bench.check(model.triggers() > 0, "no trigger at all");
    if (model.led().touched()) check_led("end of test");
}

uint32_t Harness::build_register() {
    return (TB_ENABLE_WAVE ? KP_BUILD_WAVE : 0u) | (TB_ENABLE_PSD_MAP ? KP_BUILD_PSD_MAP : 0u) |
           (TB_ENABLE_COINC ? KP_BUILD_COINC : 0u) | (TB_ENABLE_FIT ? KP_BUILD_FIT : 0u) | uint32_t(kNumChannels) << 8 |
           1u << 16;
}

// LED

LedSetup use_case_led(int32_t nominal_total) {
    LedSetup setup;
    setup.low = nominal_total / 2;
    setup.high = 2 * nominal_total;
    return setup;
}

bool Harness::led_port() const { return has_led_fire<Vdut>(0); }

bool Harness::led_write(uint32_t address, uint32_t data, const char* what) { return model_write(address, data, what); }

void Harness::led_setup(const LedSetup& setup) {
    const std::pair<uint32_t, uint32_t> words[] = {
        {KP_LED_PERIOD, setup.period},      {KP_LED_WIDTH, uint32_t(setup.width)},
        {KP_LED_DELAY, uint32_t(setup.delay)}, {KP_LED_WINDOW, uint32_t(setup.window)},
        {KP_LED_MASK, setup.mask},          {KP_LED_AVG, uint32_t(setup.avg)},
        {KP_LED_SMOOTH, uint32_t(setup.smooth)}, {KP_LED_LOW, uint32_t(setup.low)},
        {KP_LED_HIGH, uint32_t(setup.high)}, {KP_LED_GAIN_MIN, setup.gain_min},
        {KP_LED_GAIN_MAX, setup.gain_max},  {KP_LED_MISS_LIMIT, setup.miss_limit}};
    for (const auto& word : words)
        bench.check(led_write(word.first, word.second, "LED setting"), "LED setting 0x%05x <- 0x%08x refused by the model",
                    word.first, word.second);
    for (int c = 0; c < kNumChannels; c++)
        if (setup.reference[c] != 0) led_write(KP_LED_REF(uint32_t(c)), setup.reference[c], "LED_REF");
    const uint32_t control = (setup.enable ? KP_LED_CTRL_ENABLE : 0u) | (setup.track ? KP_LED_CTRL_TRACK : 0u) |
                             (setup.scale ? KP_LED_CTRL_SCALE : 0u);
    bench.check(led_write(KP_LED_CTRL, control, "LED_CTRL"), "LED_CTRL 0x%x refused by the model", control);
}

ApbAccess Harness::led_fire_command() {
    const ApbAccess a = write(KP_LED_FIRE, KP_LED_FIRE_GO);
    bench.check(a.slverr != a.model_accepts, "LED_FIRE at edge %lld %s, model %s", (long long)a.index,
                a.slverr ? "refused" : "accepted", a.model_accepts ? "accepts" : "refuses");
    return a;
}

// The read timing of the LED page is not fixed, so a read that completes at edge e may return the
// value as it stood after e - 2 or after e - 1
uint32_t Harness::led_read(uint32_t address) {
    auto access = post(address, 0, false);
    std::vector<uint32_t> values;
    bool answered = true;
    uint32_t value = 0;
    answered = model.led().read(address, value);
    values.push_back(value);
    while (!access->done) {
        cycle();
        model.led().read(address, value);
        values.push_back(value);
    }
    bench.check(access->slverr != answered, "LED read 0x%05x %s, model %s", address,
                access->slverr ? "refused" : "answered", answered ? "answers" : "refuses");
    const size_t last = values.size() - 1;
    const uint32_t before = values[last >= 1 ? last - 1 : 0];
    const uint32_t earlier = values[last >= 2 ? last - 2 : 0];
    bench.check(access->slverr || access->rdata == before || access->rdata == earlier,
                "LED read 0x%05x at edge %lld returned 0x%08x, model 0x%08x (0x%08x an edge earlier)", address,
                (long long)access->index, access->rdata, before, earlier);
    return access->rdata;
}

void Harness::set_led_light(const LedLight& light) {
    for (LedLight& l : led_light)
        l = light;
}

void Harness::set_gain_drift(int channel, std::function<double(int64_t)> gain) {
    drift_[channel] = gain;
    lanes[size_t(channel)].set_gain(std::move(gain));
}

double Harness::true_gain(int channel, int64_t index) const { return drift_[channel] ? drift_[channel](index) : 1.0; }

int32_t Harness::led_nominal_total(int channel, int gate_end) const {
    Pulse pulse;
    pulse.amplitude = led_light[channel].amplitude;
    pulse.shape = led_light[channel].shape;
    double sum = 0;
    for (int n = 0; n <= gate_end + 8; n++)
        sum += Lane::pulse_value(pulse, double(n));
    return int32_t(std::lround(64.0 * sum));
}

// Quiet first: the last fire's events admitted and its updates written, and the next fire more
// than the reads take away
void Harness::check_led(const char* when) {
    const LedModel& led = model.led();
    const int64_t settled = kLedServiceLag + (kLedUpdateLag + 1) * kNumChannels + 16;
    for (int i = 0; i < 40000; i++) {
        const int64_t n = model.index();
        const bool quiet = (led.fires().empty() || n >= led.last_fire() + settled) && led.next_fire() > n + 1000;
        if (quiet && led.pending() == 0 && !led.update_in_flight()) break;
        cycle();
    }
    bench.check(!led.update_in_flight() && led.pending() == 0, "%s: LED updates still pending", when);
    const uint32_t globals[] = {KP_LED_CTRL,      KP_LED_FIRE,     KP_LED_PERIOD,       KP_LED_WIDTH,     KP_LED_DELAY,
                                KP_LED_WINDOW,    KP_LED_MASK,     KP_LED_AVG,          KP_LED_SMOOTH,    KP_LED_LOW,
                                KP_LED_HIGH,      KP_LED_GAIN_MIN, KP_LED_GAIN_MAX,     KP_LED_MISS_LIMIT, KP_LED_FIRES,
                                KP_LED_TIME_LO,   KP_LED_TIME_HI,  KP_LED_ALARM_MISS,   KP_LED_ALARM_RANGE, KP_LED_STATUS};
    const int errors = bench.errors();
    for (uint32_t address : globals)
        led_read(address);
    for (uint32_t c = 0; c < uint32_t(kNumChannels); c++)
        for (uint32_t offset = 0; offset < 0x20; offset += 4)
            led_read(KP_LED_CH(c) + offset);
    const bool irq = (read(KP_IRQ_STATUS) >> kLedIrqBit) & 1;
    bench.check(irq == model.irq_led(), "%s: IRQ_STATUS.LED %d, model %d", when, int(irq), int(model.irq_led()));
    bench.check(model.led_ambiguous() == 0, "%s: %llu LED writes whose outcome the model cannot tell", when,
                (unsigned long long)model.led_ambiguous());
    if (bench.errors() != errors) std::printf("  LED registers differ from the model: %s\n", when);
}

std::map<std::string, TopTest>& extra_top_tests() {
    static std::map<std::string, TopTest> table;
    return table;
}

int Harness::finish() {
    for (const std::string& v : axi.violations)
        bench.check(false, "AXI: %s", v.c_str());
    std::printf("%s: %llu records checked, %llu triggers, %llu fits checked\n", "kp_top",
                (unsigned long long)records_checked, (unsigned long long)model.triggers(),
                (unsigned long long)fit_events_checked);
    return bench.finish();
}

}  // namespace kp
