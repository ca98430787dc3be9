// Directed top-level tests of the LED pulser: fires, windows, LED events, latency and scaling
#include "kp_top_tests_led.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <map>

#include "kp_count_host.h"
#include "kp_top_tests_fit.h"

namespace kp {

// Shared steps

ApbAccess led_expect(Harness& h, uint32_t address, uint32_t data, bool refused, const char* what) {
    const ApbAccess a = h.write(address, data);
    h.bench.check(a.slverr != a.model_accepts, "%s: write 0x%05x <- 0x%08x at edge %lld %s, model %s", what, address,
                  data, (long long)a.index, a.slverr ? "refused" : "accepted", a.model_accepts ? "accepts" : "refuses");
    h.bench.check(a.slverr == refused, "%s: write 0x%05x <- 0x%08x %s, expected %s", what, address, data,
                  a.slverr ? "refused" : "accepted", refused ? "refused" : "accepted");
    return a;
}

uint32_t expect_read(Harness& h, uint32_t address, uint32_t want, const char* what) {
    bool slverr = false;
    const uint32_t value = h.read(address, &slverr);
    h.bench.check(!slverr && value == want, "%s: 0x%05x reads 0x%08x%s, expected 0x%08x", what, address, value,
                  slverr ? " with PSLVERR" : "", want);
    return value;
}

LedSetup led_idle_setup(int width, int delay, int window, uint16_t mask) {
    LedSetup s;
    s.width = width;
    s.delay = delay;
    s.window = window;
    s.mask = mask;
    s.avg = 0;
    s.smooth = 0;
    s.low = 0;
    s.high = INT32_MAX;
    s.gain_min = 0;
    s.gain_max = 0xFFFF;
    s.miss_limit = 0;
    s.enable = s.track = s.scale = false;
    return s;
}

FireLog::FireLog(Harness& h) : h_(h), hook_(h.after_edge.size()) {
    h.after_edge.push_back([this]() {
        const bool level = h_.bench.dut->led_fire;
        const int64_t n = h_.model.index() - 1;
        if (level && !level_) fires_.push_back(Fire{n, 0});
        if (!level && level_ && !fires_.empty()) fires_.back().width = int(n - fires_.back().edge);
        level_ = level;
    });
}

FireLog::~FireLog() {
    if (hook_ + 1 == h_.after_edge.size())
        h_.after_edge.pop_back();
    else
        h_.after_edge[hook_] = []() {};
}

void FireLog::restart() {
    h_.bench.check(!h_.bench.dut->led_fire, "led_fire high after reset");
    fires_.clear();
    level_ = false;
}

void FireLog::expect(const std::vector<int64_t>& edges, const std::vector<int>& widths, const char* when) {
    h_.bench.check(fires_.size() == edges.size(), "%s: %zu fires on led_fire, expected %zu", when, fires_.size(),
                   edges.size());
    for (size_t i = 0; i < std::min(fires_.size(), edges.size()); i++) {
        h_.bench.check(fires_[i].edge == edges[i], "%s: fire %zu at edge %lld, expected %lld", when, i,
                       (long long)fires_[i].edge, (long long)edges[i]);
        if (i < widths.size() && widths[i] != 0)
            h_.bench.check(fires_[i].width == widths[i], "%s: fire %zu high for %d edges, expected %d", when, i,
                           fires_[i].width, widths[i]);
    }
}

TimedAccess::TimedAccess(Harness& h) : h_(h), consume_(h.consume) {
    h.consume = false;
    auto flush = h.post(KP_LED_FIRES, 0, false);
    while (!flush->done)
        h.cycle();

    int64_t posted = h.model.index();
    auto probe = h.post(KP_LED_FIRES, 0, false);
    while (!probe->done)
        h.cycle();
    read_lag_ = int(probe->index - posted);

    // LED_DELAY written with the value it holds
    posted = h.model.index();
    probe = h.post(KP_LED_DELAY, uint32_t(h.led().settings().delay), true);
    while (!probe->done)
        h.cycle();
    write_lag_ = int(probe->index - posted);
    h.bench.check(!probe->slverr, "LED_DELAY rewrite refused");
}

TimedAccess::~TimedAccess() { h_.consume = consume_; }

ApbAccess TimedAccess::at(int64_t edge, uint32_t address, uint32_t data, bool write) {
    const int64_t post_at = edge - lag(write);
    h_.bench.check(h_.model.index() <= post_at, "access to 0x%05x planned for edge %lld, which is past", address,
                   (long long)edge);
    run_until(h_, post_at);
    auto access = h_.post(address, data, write);
    while (!access->done)
        h_.cycle();
    expect_corner(h_, access->index == edge, "an access completing at its planned edge");
    return *access;
}

ApbAccess TimedAccess::write(int64_t edge, uint32_t address, uint32_t data) {
    const ApbAccess a = at(edge, address, data, true);
    h_.bench.check(a.slverr != a.model_accepts, "write 0x%05x <- 0x%08x at edge %lld %s, model %s", address, data,
                   (long long)a.index, a.slverr ? "refused" : "accepted", a.model_accepts ? "accepts" : "refuses");
    return a;
}

ApbAccess TimedAccess::read(int64_t edge, uint32_t address) { return at(edge, address, 0, false); }

int64_t next_trigger(Harness& h, int channel, uint64_t limit) {
    const uint64_t before = h.model.channel(channel).triggers;
    for (uint64_t i = 0; i < limit && h.model.channel(channel).triggers == before; i++)
        h.cycle();
    h.bench.check(h.model.channel(channel).triggers != before, "no trigger on channel %d within %llu cycles", channel,
                  (unsigned long long)limit);
    return h.model.channel(channel).last_trigger_edge - 1;
}

int trigger_lag(Harness& h, int channel, double amplitude, bool neutron) {
    const int64_t base = h.model.index() + 100;
    h.lanes[size_t(channel)].add_pulse(make_pulse(double(base) + kLedPhase, amplitude, neutron));
    const int64_t t = next_trigger(h, channel);
    h.run(600);
    return int(t - base);
}

Pulse pulse_at(int64_t t, int lag, double amplitude, bool neutron) {
    return make_pulse(double(t - lag) + kLedPhase, amplitude, neutron);
}

namespace {

int64_t floor_shift(int64_t value, int bits) {
    const int64_t divisor = int64_t{1} << bits;
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

}  // namespace

int32_t scaled_feature(int32_t value, uint32_t gain, bool peak) {
    const int64_t scaled = floor_shift(int64_t(value) * int64_t(gain), 14);
    const int64_t low = peak ? -(int64_t{1} << 20) : int64_t(INT32_MIN);
    const int64_t high = peak ? (int64_t{1} << 20) - 1 : int64_t(INT32_MAX);
    return int32_t(std::min(std::max(scaled, low), high));
}

uint16_t expected_target(uint32_t mean, uint32_t reference) {
    const uint64_t quotient = (uint64_t(reference) << 14) / std::max<uint32_t>(mean, 1);
    return uint16_t(std::min<uint64_t>(quotient, 65535));
}

uint16_t expected_gain(uint16_t gain, uint32_t mean, uint32_t reference, int smooth, uint16_t gain_min,
                       uint16_t gain_max) {
    const int64_t difference = int64_t(expected_target(mean, reference)) - gain;
    const int64_t step = smooth == 0 ? difference : floor_shift(difference + (int64_t{1} << (smooth - 1)), smooth);
    const int64_t moved = std::min<int64_t>(int64_t(gain) + step, gain_max);
    return uint16_t(std::max<int64_t>(gain_min, moved));
}

std::vector<Record> led_records(const Harness& h, int channel) {
    std::vector<Record> out;
    for (const Record& record : h.received)
        if (KP_REC_LED(record.data()) && (channel < 0 || int(KP_REC_CHANNEL(record.data())) == channel))
            out.push_back(record);
    return out;
}

}  // namespace kp

using namespace kp;

namespace {

// A fire as the test planned it, with the window settings it takes
struct PlannedFire {
    int64_t edge = 0;
    int delay = 0;
    int window = 1;
    uint16_t mask = 0;

    bool covers(int channel, int64_t t) const {
        return ((mask >> channel) & 1) && t >= edge + delay && t <= edge + delay + window - 1;
    }
};

// Trigger samples from timestamps, for a run without a time load
int64_t record_t(const Record& record) { return int64_t(KP_REC_TIMESTAMP(record.data())); }

// Every record's LED bit against the planned windows; the result is the number of LED records
size_t check_led_bits(Harness& h, const std::vector<PlannedFire>& plan, int64_t time_offset = 0) {
    size_t led = 0, wrong = 0;
    for (const Record& record : h.received) {
        const int channel = int(KP_REC_CHANNEL(record.data()));
        const int64_t t = record_t(record) - time_offset;
        bool want = false;
        for (const PlannedFire& fire : plan)
            want = want || fire.covers(channel, t);
        const bool seen = KP_REC_LED(record.data());
        led += seen;
        if (seen != want && wrong++ < 8)
            std::printf("  channel %d t %lld: LED %d, the planned windows say %d\n", channel, (long long)t, int(seen),
                        int(want));
    }
    h.bench.check(wrong == 0, "%zu records with the LED bit against the planned windows", wrong);
    return led;
}

// Fires

// Periodic fires at 8,192 and at 70,000 edges, which a 16-bit period would not hold, with LED_WIDTH 4, 255
// and 1. ENABLE and every command restart the period. Commands 8,191 and 8,192 edges after a fire, at
// the edge of a periodic fire and inside a window. The time counter is loaded 32,768 edges short of a
// 2^32 boundary, so that LED_TIME_HI steps during the test.
void led_fire_period(Harness& h) {
    start(h, 16384);
    FireLog log(h);
    LedSetup setup = led_idle_setup(4, 16, 16, 0x0003);
    h.set_led_light(LedLight{});
    h.set_lit(0x0003);
    h.led_setup(setup);

    // Settings out of range change nothing
    led_expect(h, KP_LED_PERIOD, 8191, true, "LED_PERIOD 8,191");
    led_expect(h, KP_LED_PERIOD, 0, true, "LED_PERIOD 0");
    led_expect(h, KP_LED_WIDTH, 0, true, "LED_WIDTH 0");
    led_expect(h, KP_LED_WINDOW, 0x100, true, "LED_WINDOW 0 in its field");
    led_expect(h, KP_LED_AVG, 11, true, "LED_AVG 11");
    led_expect(h, KP_LED_AVG, 10, false, "LED_AVG 10");
    led_expect(h, KP_LED_AVG, 0, false, "LED_AVG 0");
    expect_read(h, KP_LED_PERIOD, 8192, "LED_PERIOD after refusals");
    expect_read(h, KP_LED_WIDTH, 4, "LED_WIDTH after a refusal");
    expect_read(h, KP_LED_WINDOW, 16, "LED_WINDOW after a refusal");
    expect_read(h, KP_LED_FIRE, 0, "LED_FIRE");

    // Region edges
    bool slverr = false;
    h.read(0x06300, &slverr);
    h.bench.check(slverr, "0x06300 past the LED page answered without PSLVERR");
    h.bench.check(h.write(0x06FFC, 1).slverr, "write to 0x06FFC past the LED page accepted");
    const uint32_t gap = h.read(0x06050, &slverr);
    h.bench.check(!slverr && gap == 0, "0x06050 in the LED page reads 0x%08x%s", gap, slverr ? " with PSLVERR" : "");

    // Time load
    const uint64_t load = 0x1234FFFF8000ull;
    h.expect_write(KP_TIME_LOAD_LO, uint32_t(load), false, "TIME_LOAD_LO");
    h.expect_write(KP_TIME_LOAD_HI, uint32_t(load >> 32), false, "TIME_LOAD_HI");
    h.expect_write(KP_TIME_CTRL, KP_TIME_CTRL_ARM, false, "TIME_CTRL");
    const int64_t pps = h.model.index() + 50;
    pps_pulse(h, pps);
    run_until(h, pps + 10);
    auto time_at = [&](int64_t edge) { return load + uint64_t(edge - (pps + 2)); };
    auto expect_time = [&](int64_t edge, const char* when) {
        const uint64_t want = time_at(edge);
        expect_read(h, KP_LED_TIME_LO, uint32_t(want), when);
        expect_read(h, KP_LED_TIME_HI, uint32_t(want >> 32) & 0xFFFF, when);
    };

    // Periodic at 8,192, with LED_WIDTH 255 from the second fire
    std::vector<int64_t> edges;
    std::vector<int> widths;
    std::vector<PlannedFire> plan;
    auto expect_fire = [&](int64_t edge, int width) {
        edges.push_back(edge);
        widths.push_back(width);
        plan.push_back(PlannedFire{edge, h.led().settings().delay, h.led().settings().window, 0x0003});
    };
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE").index;
    expect_fire(enabled + 8192, 4);
    run_until(h, edges.back() + 100);
    led_expect(h, KP_LED_WIDTH, 255, false, "LED_WIDTH 255");
    expect_fire(edges.back() + 8192, 255);
    run_until(h, edges.back() + 400);
    log.expect(edges, widths, "periodic fires");
    expect_read(h, KP_LED_FIRES, 2, "LED_FIRES after two fires");
    expect_time(edges.back(), "LED_TIME of the second fire");

    // ENABLE cleared and set again restarts the period
    run_until(h, edges.back() + 1000);
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    led_expect(h, KP_LED_WIDTH, 1, false, "LED_WIDTH 1");
    run_until(h, edges.back() + 5000);
    const int64_t again = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE set again").index;
    expect_fire(again + 8192, 1);
    run_until(h, edges.back() + 100);

    // A command restarts it too
    led_expect(h, KP_LED_PERIOD, 12000, false, "LED_PERIOD 12,000");
    run_until(h, edges.back() + 9000);
    const ApbAccess command = h.led_fire_command();
    h.bench.check(!command.slverr, "LED_FIRE 9,000 edges after a fire refused");
    expect_fire(command.index, 1);
    expect_fire(command.index + 12000, 1);
    run_until(h, edges.back() + 100);
    log.expect(edges, widths, "period restarted by ENABLE and by a command");

    // Commands at exact edges
    {
        TimedAccess timed(h);
        const int64_t last = edges.back();
        const ApbAccess early = timed.write(last + 8191, KP_LED_FIRE, KP_LED_FIRE_GO);
        h.bench.check(early.slverr, "LED_FIRE 8,191 edges after a fire accepted");
        const ApbAccess late = timed.write(last + 9000, KP_LED_FIRE, KP_LED_FIRE_GO);
        h.bench.check(!late.slverr, "LED_FIRE 9,000 edges after a fire refused");
        expect_fire(last + 9000, 1);
        const ApbAccess exact = timed.write(last + 9000 + 8192, KP_LED_FIRE, KP_LED_FIRE_GO);
        h.bench.check(!exact.slverr, "LED_FIRE 8,192 edges after a fire refused");
        expect_fire(last + 9000 + 8192, 1);
        led_expect(h, KP_LED_PERIOD, 8192, false, "LED_PERIOD 8,192");

        // A command at the edge of a periodic fire is the same fire
        const int64_t periodic = edges.back() + 8192;
        const ApbAccess together = timed.write(periodic, KP_LED_FIRE, KP_LED_FIRE_GO);
        h.bench.check(!together.slverr, "LED_FIRE at the edge of a periodic fire refused");
        expect_fire(periodic, 1);
        const ApbAccess in_window = timed.write(periodic + 20, KP_LED_FIRE, KP_LED_FIRE_GO);
        h.bench.check(in_window.slverr, "LED_FIRE inside a window accepted");
        run_until(h, periodic + 200);
    }
    log.expect(edges, widths, "commands at exact edges");
    expect_read(h, KP_LED_FIRES, uint32_t(edges.size()), "LED_FIRES after the commands");
    expect_time(edges.back(), "LED_TIME of a fire by period and command at once");

    // A period past 2^16, and a window of 255 from 2,047 that the light misses
    led_expect(h, KP_LED_DELAY, 2047, false, "LED_DELAY 2,047");
    led_expect(h, KP_LED_WINDOW, 255, false, "LED_WINDOW 255");
    led_expect(h, KP_LED_PERIOD, 70000, false, "LED_PERIOD 70,000");
    expect_fire(edges.back() + 70000, 1);
    run_until(h, edges.back() + 2100);
    const ApbAccess in_long_window = h.led_fire_command();
    h.bench.check(in_long_window.slverr, "LED_FIRE at edge %lld inside the window from %lld accepted",
                  (long long)in_long_window.index, (long long)(edges.back() + 2047));
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    h.run(1000);
    log.expect(edges, widths, "all fires");
    expect_read(h, KP_LED_FIRES, uint32_t(edges.size()), "LED_FIRES at the end");
    expect_time(edges.back(), "LED_TIME of the last fire");

    finish_checks(h);
    const size_t led = check_led_bits(h, plan, int64_t(time_at(0)));
    expect_corner(h, led == 2 * (edges.size() - 1), "an LED event on both lit channels in every window but the last");
}

// Windows

// Standard gates cut to 40 samples, so that one channel triggers twice in a 255-sample window
void short_gates(ChannelSetup& s) {
    s.word[4] = KP_GATE(-8, 40);
    s.word[6] = KP_GATE(13, 40);
    s.word[7] = KP_GATE(20, 40);
    s.word[8] = KP_GATE(30, 40);
}

// Triggers on the first and last index of windows and on the indices just outside, with LED_DELAY 16,
// 0 and 2,047 and LED_WINDOW 16, 1 and 255; settings written inside the third window, which apply to the
// fourth fire only; and two LED triggers of one channel in a window, of which only the first is tracked
void led_window_edges(Harness& h) {
    h.reset();
    quiet_lanes(h);
    start_with(h, [](int c, ChannelSetup& s) {
        if (c == 5) short_gates(s);
    });
    FireLog log(h);
    const int lag = trigger_lag(h, 0, 1200, false);

    LedSetup setup = led_idle_setup(1, 16, 16, 0x00FF);
    h.led_setup(setup);
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE").index;
    std::vector<PlannedFire> plan = {{enabled + 8192, 16, 16, 0x00FF},
                                     {enabled + 2 * 8192, 0, 1, 0x000F},
                                     {enabled + 3 * 8192, 2047, 255, 0x00FF},
                                     {enabled + 4 * 8192, 16, 16, 0x0003}};

    // Planned trigger samples, channel and t from the fire
    struct Planned {
        int fire;
        int channel;
        int offset;
    };
    const Planned pulses[] = {{0, 0, 16},   {0, 1, 31},   {0, 2, 15},   {0, 3, 32},   {0, 6, 20},
                              {0, 8, 20},   {1, 0, 0},    {1, 1, -1},   {1, 2, 1},    {2, 0, 2047},
                              {2, 1, 2301}, {2, 2, 2046}, {2, 3, 2302}, {3, 0, 16},   {3, 1, 31},
                              {3, 2, 20},   {3, 3, 20}};
    for (const Planned& p : pulses)
        h.lanes[size_t(p.channel)].add_pulse(pulse_at(plan[size_t(p.fire)].edge + p.offset, lag, 1200, false));

    // Two LED triggers on channel 5 in the third window, the first smaller
    const int64_t third = plan[2].edge;
    h.lanes[5].add_pulse(make_pulse(double(third + 2060) + kLedPhase, 1000, false));
    h.lanes[5].add_pulse(make_pulse(double(third + 2220) + kLedPhase, 2000, false));

    // Settings of each fire, written after the fire before it
    run_until(h, plan[0].edge + 500);
    led_expect(h, KP_LED_DELAY, 0, false, "LED_DELAY 0");
    led_expect(h, KP_LED_WINDOW, 1, false, "LED_WINDOW 1");
    led_expect(h, KP_LED_MASK, 0x000F, false, "LED_MASK");
    run_until(h, plan[1].edge + 500);
    led_expect(h, KP_LED_DELAY, 2047, false, "LED_DELAY 2,047");
    led_expect(h, KP_LED_WINDOW, 255, false, "LED_WINDOW 255");
    led_expect(h, KP_LED_MASK, 0x00FF, false, "LED_MASK");
    run_until(h, third + 2100);
    led_expect(h, KP_LED_DELAY, 16, false, "LED_DELAY inside a window");
    led_expect(h, KP_LED_WINDOW, 16, false, "LED_WINDOW inside a window");
    led_expect(h, KP_LED_MASK, 0x0003, false, "LED_MASK inside a window");
    run_until(h, plan[3].edge + 600);
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    std::vector<int64_t> edges;
    for (const PlannedFire& fire : plan)
        edges.push_back(fire.edge);
    log.expect(edges, {1, 1, 1, 1}, "periodic fires");

    finish_checks(h);

    // The planned samples were the trigger samples
    std::map<std::pair<int, int64_t>, bool> triggered;
    for (const Event& event : h.model.events())
        triggered[{event.channel, event.t}] = true;
    for (const Planned& p : pulses)
        expect_corner(h, triggered.count({p.channel, plan[size_t(p.fire)].edge + p.offset}) != 0,
                      "a trigger on its planned sample");

    const size_t led = check_led_bits(h, plan);
    expect_corner(h, led == 10, "ten LED events");

    // Misses and busy fires: no pulse at all on 4, 5 and 7 in the first window, on 3 in the second and on
    // 4, 6 and 7 in the third; channel 2 inside the events of t = f + 15 and f + 2046, and channel 1 inside
    // that of t = f - 1 at the single index of the second window
    expect_read(h, KP_LED_MISS(4), 2, "LED_MISS of channel 4");
    expect_read(h, KP_LED_MISS(5), 1, "LED_MISS of channel 5");
    expect_read(h, KP_LED_MISS(6), 1, "LED_MISS of channel 6");
    expect_read(h, KP_LED_MISS(7), 2, "LED_MISS of channel 7");
    expect_read(h, KP_LED_BUSY(1), 1, "LED_BUSY of channel 1");
    const uint32_t busy = h.led_read(KP_LED_BUSY(2));
    h.bench.check(busy >= 2, "LED_BUSY of channel 2 is %u, expected at least 2", busy);
    expect_read(h, KP_LED_MISS(0), 0, "LED_MISS of channel 0");
    expect_read(h, KP_LED_BUSY(0), 0, "LED_BUSY of channel 0");

    // Only the first LED event of channel 5 made its block of one
    const std::vector<Record> fifth = led_records(h, 5);
    expect_corner(h, fifth.size() == 2, "two LED events of channel 5 in one window");
    if (!fifth.empty())
        expect_read(h, KP_LED_MEAN(5), uint32_t(KP_REC_TOTAL(fifth.front().data())), "LED_MEAN of channel 5");
    const std::vector<Record> first = led_records(h, 0);
    if (!first.empty())
        expect_read(h, KP_LED_MEAN(0), uint32_t(KP_REC_TOTAL(first.back().data())), "LED_MEAN of channel 0");
    expect_read(h, KP_RATE_LED(5), 0, "LED count of the rate unit before any PPS edge");
}

// LED events

enum LedReasonChannel {
    kCleanLed = 0,
    kStuckLed,
    kGapLed,
    kMuonLed,
    kDriftLed,
    kZeroTotalLed,
    kUndershootLed,
    kPrePileupLed,
    kInPileupLed,
    kRecoveredLed,
    kOutOfBandLed,
    kPaddleLed,
    kShiftLed,
    kPhysicsFirst
};

constexpr uint16_t kReasonMask = (1u << kPhysicsFirst) - 1;

// An LED event with every close-time reason, recovered, out of band, on a paddle and with SHIFT, on
// channels 0 to 12, beside physics triggers of channels 13 to 15 in the same samples, three fires
void led_event_reasons(Harness& h) {
    h.reset();
    start_with(h, [&h](int c, ChannelSetup& s) {
        s.word[11] = 64u | 64u << 8 | 40u << 16;
        s.word[14] = 10 * 64;
        switch (c) {
        case kStuckLed:
            s.word[15] = 64u << 8;
            break;
        case kDriftLed:
            s.word[12] = 40 * 64;
            s.word[13] = uint32_t((h.lanes[size_t(c)].offset() + 100) * 64);
            break;
        case kZeroTotalLed:
            s.word[4] = KP_GATE_OFF;
            break;
        case kRecoveredLed:
            s.word[11] = 40u << 16;
            set_recovery(s, RecoverySettings{2, 3, 30, 12, 0, 40.0});
            break;
        case kPaddleLed:
            s.word[0] |= KP_CH_CTRL_PADDLE;
            break;
        case kShiftLed:
            s.word[14] = 5 * 64;
            break;
        default:
            break;
        }
    });
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, 20, false, "COINC_WINDOW");

    LedLight light;
    light.amplitude = 1200;
    h.set_led_light(light);
    LedSetup setup = use_case_led(h.led_nominal_total(0));
    setup.mask = kReasonMask;
    setup.avg = 0;
    setup.track = setup.scale = false;
    setup.miss_limit = 0;
    setup.enable = false;
    h.led_setup(setup);
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE").index;

    constexpr int kFires = 3;
    std::vector<PlannedFire> plan;
    const int64_t span_first = enabled + 8192 - 400;
    h.lanes[kStuckLed].add_fault(Fault{Fault::kStuckBit, span_first, span_first + kFires * 8192 + 2000, 3, 0, 0, 0});
    for (int k = 1; k <= kFires; k++) {
        const int64_t f = enabled + 8192 * k;
        plan.push_back(PlannedFire{f, 16, 16, kReasonMask});
        const double at = double(f + 20) + kLedPhase;
        const int64_t t = f + 20;
        for (int c = 0; c < kNumChannels; c++) {
            Lane& lane = h.lanes[size_t(c)];
            switch (c) {
            case kMuonLed:
                lane.add_muon(at);
                break;
            case kOutOfBandLed:
                lane.add_pulse(make_pulse(at, 4000, false));
                break;
            case kPrePileupLed:
                // As in close_reasons: the middle pulse cannot arm and sits in the LED pulse's pre-gate window
                lane.add_pulse(make_pulse(at - 300, 1500, false));
                lane.add_pulse(make_pulse(at - 60, 900, false));
                lane.add_pulse(make_pulse(at, 1200, false));
                break;
            case kRecoveredLed:
                lane.add_pulse(make_pulse(at, 1200, false));
                lane.add_pulse(make_pulse(at + 100, 900, false));
                break;
            default:
                lane.add_pulse(make_pulse(at, c >= kPhysicsFirst ? 1500 : 1200, c >= kPhysicsFirst && (c + k) % 2));
                break;
            }
            if (c == kGapLed) lane.add_fault(Fault{Fault::kValidGap, t + 50, t + 54, 0, 0, 0, 0});
            if (c == kUndershootLed) lane.add_fault(Fault{Fault::kUndershoot, t + 25, t + 500, 0, 0, 0, 150});
            if (c == kInPileupLed) lane.add_pulse(make_pulse(at + 100, 800, false));
            if (c == kShiftLed) lane.add_fault(Fault{Fault::kRamp, t + 21, t + 1021, 0, 0, 0.1, 0});
        }
    }
    run_until(h, plan.back().edge + 2000);
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    finish_checks(h);
    check_led_bits(h, plan);

    // Records of the burst: LED events REJECT with the forest cancelled, and no LED trigger in any MULT or VETO
    const uint16_t want_reason[kPhysicsFirst] = {0,
                                                 KP_REASON_STUCK,
                                                 KP_REASON_GAP,
                                                 KP_REASON_OVERRANGE,
                                                 KP_REASON_DRIFT,
                                                 KP_REASON_NONPOS,
                                                 KP_REASON_NEG_TAIL,
                                                 KP_REASON_PU_PRE,
                                                 KP_REASON_PU_IN,
                                                 0,
                                                 0,
                                                 KP_REASON_PADDLE,
                                                 KP_REASON_SHIFT};
    int burst = 0, recovered = 0;
    for (const Record& record : h.received) {
        const uint32_t* w = record.data();
        const int c = int(KP_REC_CHANNEL(w));
        const int64_t t = record_t(record);
        bool near = false;
        for (const PlannedFire& fire : plan)
            near = near || (t >= fire.edge + 16 && t <= fire.edge + 31);
        if (!near) continue;
        burst++;
        const uint32_t reasons = KP_REC_REASONS(w);
        if (c < kPhysicsFirst) {
            h.bench.check(KP_REC_CLASS(w) == KP_CLASS_REJECT, "LED event of channel %d at %lld not REJECT", c,
                          (long long)t);
            h.bench.check(!(reasons & (KP_REASON_FOREST | KP_REASON_TABLE)),
                          "LED event of channel %d at %lld with FOREST or TABLE (0x%03x)", c, (long long)t, reasons);
            h.bench.check((reasons & want_reason[c]) == want_reason[c],
                          "LED event of channel %d at %lld: REASONS 0x%03x without 0x%03x", c, (long long)t, reasons,
                          want_reason[c]);
            if (c == kCleanLed || c == kOutOfBandLed)
                h.bench.check(reasons == 0, "LED event of channel %d with REASONS 0x%03x", c, reasons);
            recovered += c == kRecoveredLed && KP_REC_RECOVERED(w);
        }
        const uint32_t mult = kFullBuild ? 3 : 0;
        h.bench.check(KP_REC_MULT(w) == mult && !KP_REC_VETO(w),
                      "channel %d at %lld: MULT %u VETO %u, expected %u and 0", c, (long long)t, KP_REC_MULT(w),
                      KP_REC_VETO(w), mult);
    }
    expect_corner(h, burst == kFires * kNumChannels, "every channel triggered in every window");
    std::printf("%d of %d LED events of channel %d recovered\n", recovered, kFires, int(kRecoveredLed));
    expect_corner(h, recovered >= 1, "a recovered LED event");

    // Tracking: channel 10 out of band, 1 to 10 never good, 0, 11 and 12 good
    expect_read(h, KP_LED_OUTLIER(kOutOfBandLed), kFires, "LED_OUTLIER of the channel out of band");
    for (int c = 0; c < kPhysicsFirst; c++) {
        if (c != kOutOfBandLed) expect_read(h, KP_LED_OUTLIER(uint32_t(c)), 0, "LED_OUTLIER");
        const bool good = c == kCleanLed || c == kPaddleLed || c == kShiftLed;
        expect_read(h, KP_LED_RUN(uint32_t(c)), good ? 0 : kFires, "LED_RUN");
    }

    // Rate unit: class and reason counts, and the LED count of every channel
    check_reason_counts(h);
    for (int c = 0; c < kNumChannels; c++)
        expect_read(h, KP_RATE_LED(uint32_t(c)), uint32_t(led_records(h, c).size()), "LED count of the rate unit");
}

// Latency

// The use-case forest with tree 7 rejecting a peak of 1,200 LSB or more, which the LED pulses reach
ForestBank led_reject_forest() {
    ForestBank bank = shape_forest(8, false);
    bank.node[7][0] = node_threshold(KP_FEAT_PEAK, 64 * 1200, child_reject(), child_node(1));
    return bank;
}

// 16 LED events closing in one cycle, then 12 beside physics events of the other four channels closing
// in the same cycle and up to four cycles either side, with SCALE set
void led_burst_latency(Harness& h) {
    h.reset();
    quiet_lanes(h);
    start_with(h, [](int, ChannelSetup&) {});
    wait_until_free(h, 0);
    h.load_bank(0, led_reject_forest());
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 0");
    h.set_run(false);
    LedSetup setup = led_idle_setup(1, 16, 16, 0xFFFF);
    setup.scale = true;
    h.led_setup(setup);
    h.set_run(true);
    const int led_lag = trigger_lag(h, 0, 3000, false);
    const int physics_lag = trigger_lag(h, 12, 1500, false);

    // Burst of 16, physics events 300 samples before and after on half of the channels
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE | KP_LED_CTRL_SCALE, false, "ENABLE").index;
    for (int k = 1; k <= 2; k++) {
        const int64_t t = enabled + 8192 * k + 20;
        for (int c = 0; c < kNumChannels; c++) {
            h.lanes[size_t(c)].add_pulse(pulse_at(t, led_lag, 3000, false));
            if (c % 2) h.lanes[size_t(c)].add_pulse(pulse_at(t + (k == 1 ? 300 : -300), physics_lag, 1500, c % 4 == 1));
        }
    }
    run_until(h, enabled + 2 * 8192 + 1000);
    const uint32_t alone = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles with bursts of 16 LED events\n", alone);
    h.bench.check(alone <= 31, "CLASS_LATENCY_MAX %u above 31 for events alone beside LED bursts", alone);

    // Twelve lit, physics on 12 to 15 at offsets from the burst
    led_expect(h, KP_LED_MASK, 0x0FFF, false, "LED_MASK");
    h.write(KP_CLASS_LATENCY_MAX, 0);
    const int offsets[4][2] = {{0, 0}, {-1, 1}, {-3, 2}, {-4, 4}};
    const int64_t second = enabled + 2 * 8192;
    for (int k = 1; k <= 4; k++) {
        const int64_t t = second + 8192 * k + 20;
        for (int c = 0; c < 12; c++)
            h.lanes[size_t(c)].add_pulse(pulse_at(t, led_lag, 3000, false));
        for (int i = 0; i < 2; i++)
            h.lanes[size_t(12 + 2 * (k % 2) + i)].add_pulse(pulse_at(t + offsets[k - 1][i], physics_lag, 1500, i));
    }
    run_until(h, second + 4 * 8192 + 1000);
    led_expect(h, KP_LED_CTRL, KP_LED_CTRL_SCALE, false, "ENABLE cleared");
    const uint32_t beside = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles with two physics events closing beside 12 LED events\n", beside);
    h.bench.check(beside <= 36, "CLASS_LATENCY_MAX %u above 36 for two closes beside an LED burst", beside);
    finish_checks(h);

    // The bursts closed together, the forest would have rejected them, and the physics events closed beside them
    std::map<int64_t, int> led_closes;
    int would_reject = 0, cancelled = 0, physics_beside = 0, physics_together = 0;
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events)
        if (event.led) {
            led_closes[event.close]++;
            would_reject += event.forest.forest_reject;
        }
    for (const Event& event : events) {
        if (event.led) continue;
        for (int d = -4; d <= 4; d++)
            if (led_closes.count(event.close + d) && led_closes[event.close + d] == 12) {
                physics_beside++;
                physics_together += d == 0;
            }
    }
    int full_bursts = 0;
    for (const auto& close : led_closes)
        full_bursts += close.second == kNumChannels;
    for (const Record& record : led_records(h, -1)) {
        const uint32_t* w = record.data();
        cancelled += KP_REC_CLASS(w) == KP_CLASS_REJECT && !(KP_REC_REASONS(w) & (KP_REASON_FOREST | KP_REASON_TABLE));
    }
    expect_corner(h, full_bursts == 2, "two bursts of 16 LED events closing in one cycle");
    expect_corner(h, physics_beside == 8 && physics_together == 2, "physics events closing beside LED bursts");
    expect_corner(h, would_reject == 2 * 16 + 4 * 12, "LED events that the forest would reject");
    h.bench.check(cancelled == 2 * 16 + 4 * 12, "%d of %d LED records REJECT without FOREST or TABLE", cancelled,
                  2 * 16 + 4 * 12);
    for (const Record& record : h.received)
        if (!KP_REC_LED(record.data()) && record_t(record) > enabled)
            h.bench.check(KP_REC_CLASS(record.data()) != KP_CLASS_REJECT, "physics event of channel %u REJECT",
                          KP_REC_CHANNEL(record.data()));
}

// Scaling

constexpr uint32_t kGains[3] = {0x2000, 0x4000, 0xFFFF};

enum ScaleChannel { kPlateau = 0, kNegativeTail, kLatchOn, kLatchAfter, kTallPeak, kZeroGain = 15 };

// A step held for 1,150 samples at 12,000 LSB over an offset of -4,000: with TOTAL over -64 to 1,023 its
// raw total is about 7.9e8, which gains of 2.72 and up saturate
void add_plateau(Lane& lane, double start) {
    Pulse step;
    step.start = start;
    step.amplitude = 12000;
    step.shape = PulseShape{1.0, 3.0, 1e8, 1.0};
    lane.add_pulse(step);
    step.start = start + 1150;
    step.amplitude = -12000;
    lane.add_pulse(step);
}

// Each scaled feature at gains 0.5, 1.0 and 0xFFFF with saturation of TOTAL and PEAK, negative tails,
// a gain of 0 on a positive pulse (not NONPOS), GAIN writes at t + 10 and t + 11, LED events unscaled,
// SCALE refused while RUN is set or a slot is held, and every feature raw once SCALE is clear. On the
// full build FIT_A and FIT_B are in the records of channels 5 to 9 and scale too.
void led_scale_features(Harness& h) {
    h.reset();
    quiet_lanes(h);
    h.lanes[kPlateau] = Lane(named_seed("plateau", h.seed), -4000, 0.0);
    const auto change = [](int c, ChannelSetup& s) {
        if (c == kPlateau) s.word[4] = KP_GATE(-64, 1023);
        if (c == kNegativeTail) s.word[0] = (s.word[0] & ~KP_CH_CTRL_TAIL_SEL(3)) | KP_CH_CTRL_TAIL_SEL(2);
        if (c >= 5 && c < 15) s.word[0] = (s.word[0] & ~KP_CH_CTRL_TAIL_SEL(3)) | KP_CH_CTRL_TAIL_SEL(uint32_t(c % 3));
        if (TB_ENABLE_FIT && c >= 5 && c <= 9) s.word[0] |= KP_CH_CTRL_FIT_RECORD;
    };
    if (TB_ENABLE_FIT)
        start_fit(h, change, use_case_fit_forest(kUseCaseFitStart, kUseCaseFitLength),
                  use_case_fit(kUseCaseFitStart, kUseCaseFitLength));
    else
        start_with(h, change);

    // Gains as the host wrote them, for each channel the edges and values
    std::vector<std::pair<int64_t, uint32_t>> gains[kNumChannels];
    auto set_gain = [&](int c, uint32_t gain) {
        const ApbAccess a = led_expect(h, KP_LED_GAIN(uint32_t(c)), gain, false, "GAIN");
        gains[c].push_back({a.index, gain});
    };
    auto gain_at = [&](int c, int64_t t) {
        uint32_t gain = KP_LED_GAIN_ONE;
        for (const auto& change : gains[c])
            if (change.first <= t + 10) gain = change.second;
        return gain;
    };

    // SCALE refused while RUN is set, and while a slot is held after RUN clears
    led_expect(h, KP_LED_CTRL, KP_LED_CTRL_SCALE, true, "SCALE with RUN set");
    led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE with RUN set");
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared with RUN set");
    h.lanes[6].add_pulse(make_pulse(double(h.model.index() + 100) + kLedPhase, 1500, false));
    const int64_t held = next_trigger(h, 6);
    h.set_run(false);
    run_until(h, held + 60);
    led_expect(h, KP_LED_CTRL, KP_LED_CTRL_SCALE, true, "SCALE with a slot held");
    h.run(2000);
    std::vector<std::pair<int64_t, bool>> scale_changes;
    scale_changes.push_back({led_expect(h, KP_LED_CTRL, KP_LED_CTRL_SCALE, false, "SCALE").index, true});
    h.set_run(true);
    led_expect(h, KP_LED_CTRL, 0, true, "SCALE cleared with RUN set");
    auto scale_at = [&](int64_t t) {
        bool on = false;
        for (const auto& change : scale_changes)
            if (change.first <= t) on = change.second;
        return on;
    };

    // Rounds of pulses, each channel at every gain once
    auto round = [&](int r, uint32_t zero_gain_round) {
        for (int c = 0; c < kNumChannels; c++)
            set_gain(c, c == kZeroGain && uint32_t(r) == zero_gain_round ? 0 : kGains[(r + c) % 3]);
        const double base = double(h.model.index()) + 200 + kLedPhase;
        add_plateau(h.lanes[kPlateau], base);
        for (int c = 1; c < kNumChannels; c++) {
            const double at = base + 40.0 * c;
            Lane& lane = h.lanes[size_t(c)];
            if (c == kTallPeak) {
                Pulse tall = make_pulse(at, 7000, false);
                tall.shape.slow_fraction = 1.0;
                lane.add_pulse(tall);
            } else {
                lane.add_pulse(make_pulse(at, 1500, (c + r) % 2));
            }
            if (c == kNegativeTail)
                lane.add_fault(Fault{Fault::kUndershoot, int64_t(at) + 25, int64_t(at) + 500, 0, 0, 0, 150});
        }
        h.run(2600);
    };
    for (int r = 0; r < 3; r++)
        round(r, 2);

    // GAIN written at t + 10 applies, at t + 11 it does not
    const int lag = trigger_lag(h, kLatchOn, 1500, false);
    {
        TimedAccess timed(h);
        const int64_t t = h.model.index() + 300;
        h.lanes[kLatchOn].add_pulse(pulse_at(t, lag, 1500, false));
        h.lanes[kLatchAfter].add_pulse(pulse_at(t + 100, lag, 1500, false));
        const ApbAccess on = timed.write(t + 10, KP_LED_GAIN(kLatchOn), 0x3000);
        gains[kLatchOn].push_back({on.index, 0x3000});
        const ApbAccess after = timed.write(t + 111, KP_LED_GAIN(kLatchAfter), 0x3000);
        gains[kLatchAfter].push_back({after.index, 0x3000});
        h.run(800);
    }

    // LED events on 5 and 6 latch 1.0 whatever the gain
    LedSetup setup = led_idle_setup(1, 16, 16, 0x0060);
    setup.scale = true;
    set_gain(5, 0x2000);
    h.set_lit(0x0060);
    h.led_setup(setup);
    h.led_fire_command();
    h.run(1500);
    h.set_lit(0);

    // SCALE cleared: raw features at gains other than 1.0
    h.set_run(false);
    h.run(2000);
    scale_changes.push_back({led_expect(h, KP_LED_CTRL, 0, false, "SCALE cleared").index, false});
    h.set_run(true);
    round(0, 0);

    finish_checks(h, CheckOptions{true, false, false, TB_ENABLE_FIT != 0});

    // Every feature at kp_tree and in the record against the raw features, scaled here
    std::map<std::pair<int, uint64_t>, const Record*> by_trigger;
    for (const Record& record : h.received)
        by_trigger[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = &record;
    std::vector<const Event*> per_channel[kNumChannels];
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events)
        per_channel[event.channel].push_back(&event);
    size_t next[kNumChannels] = {};
    int differ = 0, led_unscaled = 0, saturated_total = 0, saturated_peak = 0, negative_floor = 0, zero_gain = 0;
    int scaled_events = 0, raw_events = 0;
    auto want_of = [&](const Event& event, int f) {
        const bool on = scale_at(event.t);
        const uint32_t gain = event.led ? KP_LED_GAIN_ONE : gain_at(event.channel, event.t);
        const bool scales = f <= KP_FEAT_PEAK || f == KP_FEAT_FIT_A || f == KP_FEAT_FIT_B;
        return on && scales ? scaled_feature(event.raw[f], gain, f == KP_FEAT_PEAK) : event.raw[f];
    };
    for (const SlotReport& report : h.closes) {
        const int c = report.slot / 2;
        if (next[c] >= per_channel[c].size()) continue;
        const Event& event = *per_channel[c][next[c]++];
        for (int f = 0; f < 12; f++) {
            const int32_t want = want_of(event, f);
            if (report.feature[f] == want) continue;
            if (differ++ < 12)
                std::printf("  channel %d t %lld feature %d at kp_tree %d, expected %d (raw %d, gain 0x%04x)\n", c,
                            (long long)event.t, f, report.feature[f], want, event.raw[f], gain_at(c, event.t));
        }
        h.bench.check(event.gain == (event.led ? KP_LED_GAIN_ONE : gain_at(c, event.t)),
                      "channel %d t %lld: model latched gain 0x%04x, the writes give 0x%04x", c, (long long)event.t,
                      event.gain, gain_at(c, event.t));
    }
    h.bench.check(differ == 0, "%d features at kp_tree differ from the scaled raw features", differ);

    int record_differ = 0;
    for (const Event& event : events) {
        const auto found = by_trigger.find({event.channel, event.timestamp});
        if (found == by_trigger.end()) continue;
        const uint32_t* w = found->second->data();
        const int tail = event.fit_record ? KP_FEAT_FIT_B : KP_FEAT_TAIL1 + std::min(event.tail_sel, 2);
        const int32_t want[6] = {want_of(event, KP_FEAT_TOTAL), want_of(event, event.fit_record ? KP_FEAT_FIT_A : 1),
                                 want_of(event, tail),          want_of(event, KP_FEAT_PEAK),
                                 event.raw[KP_FEAT_RISE],       event.raw[KP_FEAT_TOT]};
        const int32_t seen[6] = {KP_REC_TOTAL(w), KP_REC_SHORT(w), KP_REC_TAIL(w),
                                 KP_REC_PEAK(w),  int32_t(KP_REC_RISE(w)), int32_t(KP_REC_TOT(w))};
        for (int i = 0; i < 6; i++)
            if (seen[i] != want[i] && record_differ++ < 12)
                std::printf("  channel %d t %lld record field %d: %d, expected %d\n", event.channel, (long long)event.t,
                            i, seen[i], want[i]);

        // Corners
        const uint32_t gain = gain_at(event.channel, event.t);
        const bool on = scale_at(event.t);
        scaled_events += on && !event.led;
        raw_events += !on && gain != KP_LED_GAIN_ONE;
        led_unscaled += event.led && on && gain != KP_LED_GAIN_ONE && KP_REC_TOTAL(w) == event.raw[0];
        saturated_total += on && !event.led && int64_t(event.raw[0]) * gain / 16384 > INT32_MAX &&
                           KP_REC_TOTAL(w) == INT32_MAX;
        saturated_peak += on && !event.led && int64_t(event.raw[5]) * gain / 16384 >= (1 << 20) &&
                          KP_REC_PEAK(w) == (1 << 20) - 1;
        negative_floor += on && event.raw[tail] < 0 && (int64_t(event.raw[tail]) * gain) % 16384 != 0;
        if (on && event.channel == kZeroGain && gain == 0) {
            zero_gain++;
            h.bench.check(event.raw[0] > 0 && KP_REC_TOTAL(w) == 0 && !(KP_REC_REASONS(w) & KP_REASON_NONPOS),
                          "gain 0: raw TOTAL %d, record TOTAL %d, REASONS 0x%03x", event.raw[0], KP_REC_TOTAL(w),
                          KP_REC_REASONS(w));
        }
    }
    h.bench.check(record_differ == 0, "%d record fields differ from the scaled raw features", record_differ);
    expect_corner(h, scaled_events >= 3 * 16 && raw_events >= 10,
                  "events scaled and events raw at gains other than 1.0");
    expect_corner(h, led_unscaled == 2, "LED events unscaled under a gain other than 1.0");
    expect_corner(h, saturated_total >= 1 && saturated_peak >= 2, "TOTAL and PEAK saturated");
    expect_corner(h, negative_floor >= 1, "a negative tail scaled with a remainder");
    expect_corner(h, zero_gain == 1, "a positive pulse at gain 0");
}

const TopTestEntry kTests[] = {
    {"led_fire_period", led_fire_period, 400000},
    {"led_window_edges", led_window_edges, 150000},
    {"led_event_reasons", led_event_reasons, 150000},
    {"led_burst_latency", led_burst_latency, 200000},
    {"led_scale_features", led_scale_features, 200000},
};

}  // namespace
