// Directed top-level tests of LED gain tracking, misses, reset and live time
#include <algorithm>
#include <array>
#include <climits>

#include "kp_count_host.h"
#include "kp_top_tests_led.h"

using namespace kp;

namespace {

constexpr int64_t kPeriod = 8192;
constexpr int kUpdateSpacing = 97;
constexpr int kUpdateWrite = 96;
constexpr int64_t kService = 4096;

// A register's values over time, each from the edge of its write
class History {
  public:
    explicit History(uint32_t initial) { changes_.push_back({INT64_MIN / 2, initial}); }
    void set(int64_t edge, uint32_t value) { changes_.push_back({edge, value}); }
    // As it stands after an edge
    uint32_t after(int64_t edge) const {
        uint32_t value = changes_.front().second;
        for (const auto& change : changes_)
            if (change.first <= edge) value = change.second;
        return value;
    }

  private:
    std::vector<std::pair<int64_t, uint32_t>> changes_;
};

// TOTAL of each channel's first LED record in the window of the fire at f, -1 where there is none
std::array<int64_t, kNumChannels> fire_totals(const Harness& h, int64_t f, int delay, int window) {
    std::array<int64_t, kNumChannels> totals;
    totals.fill(-1);
    for (const Record& record : h.received) {
        const uint32_t* w = record.data();
        const int64_t t = int64_t(KP_REC_TIMESTAMP(w));
        const int c = int(KP_REC_CHANNEL(w));
        if (KP_REC_LED(w) && t >= f + delay && t < f + delay + window && totals[size_t(c)] < 0)
            totals[size_t(c)] = KP_REC_TOTAL(w);
    }
    return totals;
}

// Tracking

// LED_REF written during an update and at the edges around its start, LED_SMOOTH, GAIN_MIN and GAIN_MAX
// changed in mid-queue with GAIN_MIN above GAIN_MAX, TRACK cleared in the middle of a queue of 16 with
// GAIN writes right after, and LED_AVG lowered and raised in mid-block
void led_track_control(Harness& h) {
    start(h, 16384);
    h.set_led_light(LedLight{});
    h.set_lit(0xFFFF);
    const int32_t nominal = h.led_nominal_total(0);

    LedSetup setup = led_idle_setup(4, 16, 16, 0xFFFF);
    setup.track = true;
    std::vector<History> reference;
    for (int c = 0; c < kNumChannels; c++) {
        setup.reference[c] = uint32_t(int64_t(nominal) * (100 + 3 * (c - 8)) / 100);
        reference.emplace_back(setup.reference[c]);
    }
    h.led_setup(setup);
    History smooth(0), gain_min(0), gain_max(0xFFFF);
    uint16_t gain[kNumChannels];
    std::fill(std::begin(gain), std::end(gain), uint16_t(KP_LED_GAIN_ONE));
    uint16_t range = 0;

    // The updates of one fire for the channels from first to last, worked out from the host's writes
    auto predict = [&](int64_t f, int first, int last) {
        const std::array<int64_t, kNumChannels> totals = fire_totals(h, f, 16, 16);
        for (int c = first; c <= last; c++) {
            expect_corner(h, totals[size_t(c)] > 0, "an LED event in the window on every channel");
            const int64_t s = f + kService + kUpdateSpacing * c;
            const uint32_t mean = uint32_t(std::max<int64_t>(totals[size_t(c)], 1));
            const uint32_t r = reference[size_t(c)].after(s - 1);
            const uint16_t low = uint16_t(gain_min.after(s - 1)), high = uint16_t(gain_max.after(s - 1));
            const uint16_t target = expected_target(mean, r);
            gain[c] = expected_gain(gain[c], mean, r, int(smooth.after(s - 1)), low, high);
            if (target < low || target > high) range |= uint16_t(1u << c);
        }
    };
    auto expect_gains = [&](const char* when) {
        for (int c = 0; c < kNumChannels; c++)
            h.bench.check(h.led_read(KP_LED_GAIN(uint32_t(c))) == gain[c], "%s: GAIN of channel %d, expected 0x%04x",
                          when, c, gain[c]);
        h.bench.check(h.led_read(KP_LED_ALARM_RANGE) == range, "%s: LED_ALARM_RANGE, expected 0x%04x", when, range);
    };

    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE | KP_LED_CTRL_TRACK, false, "ENABLE").index;
    auto fire = [&](int k) { return enabled + kPeriod * k; };

    // First fire: writes timed against the queue, which starts 4,096 edges after the fire
    run_until(h, fire(1) + 1000);
    expect_read(h, KP_LED_STATUS, 0xFFFF, "LED_STATUS with 16 updates pending");
    {
        TimedAccess timed(h);
        const int64_t s = fire(1) + kService;
        auto start_of = [&](int c) { return s + kUpdateSpacing * c; };
        const uint32_t raised = uint32_t(nominal) * 11 / 10;
        const ApbAccess during = timed.write(start_of(3) + 30, KP_LED_REF(3), raised);
        reference[3].set(during.index, raised);
        const ApbAccess before = timed.write(start_of(4) - 1, KP_LED_REF(4), raised);
        reference[4].set(before.index, raised);
        const ApbAccess at = timed.write(start_of(5), KP_LED_REF(5), raised);
        reference[5].set(at.index, raised);
        const ApbAccess busy = timed.read(start_of(5) + 40, KP_LED_STATUS);
        h.bench.check(busy.rdata == (0xFFC0u | KP_LED_STATUS_BUSY), "LED_STATUS 0x%05x in the update of channel 5",
                      busy.rdata);
        smooth.set(timed.write(start_of(6) + 10, KP_LED_SMOOTH, 2).index, 2);
        gain_min.set(timed.write(start_of(9) + 10, KP_LED_GAIN_MIN, 0x4800).index, 0x4800);
        gain_max.set(timed.write(start_of(9) + 20, KP_LED_GAIN_MAX, 0x4400).index, 0x4400);
        const ApbAccess refused = timed.write(start_of(12), KP_LED_GAIN(15), 0x1234);
        h.bench.check(refused.slverr, "GAIN written while TRACK is set");
    }
    run_until(h, fire(1) + kService + 16 * kUpdateSpacing + 100);
    predict(fire(1), 0, kNumChannels - 1);
    expect_gains("after the first queue");
    expect_corner(h, (range & 0xFC00) == 0xFC00, "GAIN_MIN above GAIN_MAX on channels 10 to 15");

    // Settings back, alarms cleared
    smooth.set(led_expect(h, KP_LED_SMOOTH, 0, false, "LED_SMOOTH").index, 0);
    gain_min.set(led_expect(h, KP_LED_GAIN_MIN, 0, false, "GAIN_MIN").index, 0);
    gain_max.set(led_expect(h, KP_LED_GAIN_MAX, 0xFFFF, false, "GAIN_MAX").index, 0xFFFF);
    led_expect(h, KP_LED_ALARM_RANGE, 0xFFFF, false, "LED_ALARM_RANGE");
    range = 0;

    // Second fire: TRACK cleared in the update of channel 5, then GAIN of 12 and 5 written
    {
        TimedAccess timed(h);
        const int64_t s = fire(2) + kService;
        const ApbAccess cleared = timed.write(s + 5 * kUpdateSpacing + 40, KP_LED_CTRL, KP_LED_CTRL_ENABLE);
        h.bench.check(!cleared.slverr, "TRACK cleared refused");
    }
    const ApbAccess twelve = led_expect(h, KP_LED_GAIN(12), 0x5000, false, "GAIN of channel 12 after TRACK cleared");
    const ApbAccess five = led_expect(h, KP_LED_GAIN(5), 0x3000, false, "GAIN of channel 5 after TRACK cleared");
    h.bench.check(five.index < fire(2) + kService + 5 * kUpdateSpacing + kUpdateWrite,
                  "GAIN of channel 5 written after its cancelled update would have written");
    h.bench.check(twelve.index < fire(2) + kService + 6 * kUpdateSpacing, "GAIN write late for the queue");
    expect_read(h, KP_LED_STATUS, 0, "LED_STATUS after TRACK cleared");
    run_until(h, fire(2) + kService + 16 * kUpdateSpacing + 100);
    predict(fire(2), 0, 4);
    gain[12] = 0x5000;
    gain[5] = 0x3000;
    expect_gains("after TRACK cleared in mid-queue");

    // Third fire: blocks complete, nothing is queued
    run_until(h, fire(3) + kService + 50);
    expect_read(h, KP_LED_STATUS, 0, "LED_STATUS with TRACK clear");
    const std::array<int64_t, kNumChannels> third = fire_totals(h, fire(3), 16, 16);
    for (int c = 0; c < kNumChannels; c++)
        expect_read(h, KP_LED_MEAN(uint32_t(c)), uint32_t(third[size_t(c)]), "LED_MEAN of a block of one");

    // LED_AVG lowered in mid-block: the block of two that the fourth fire starts ends at the fifth
    led_expect(h, KP_LED_AVG, 1, false, "LED_AVG 1");
    run_until(h, fire(4) + 4000);
    expect_read(h, KP_LED_BLOCK(0), 1, "LED_BLOCK after one event of a block of two");
    led_expect(h, KP_LED_AVG, 0, false, "LED_AVG lowered in mid-block");
    run_until(h, fire(5) + 4000);
    const std::array<int64_t, kNumChannels> fourth = fire_totals(h, fire(4), 16, 16);
    const std::array<int64_t, kNumChannels> fifth = fire_totals(h, fire(5), 16, 16);
    for (int c = 0; c < kNumChannels; c++) {
        expect_read(h, KP_LED_MEAN(uint32_t(c)), uint32_t((fourth[size_t(c)] + fifth[size_t(c)]) >> 1),
                    "LED_MEAN of a block of two under LED_AVG 0");
        expect_read(h, KP_LED_BLOCK(uint32_t(c)), 0, "LED_BLOCK after a block");
    }

    // Blocks of one again, then LED_AVG raised in mid-block
    run_until(h, fire(6) + 4000);
    const std::array<int64_t, kNumChannels> sixth = fire_totals(h, fire(6), 16, 16);
    expect_read(h, KP_LED_MEAN(7), uint32_t(sixth[7]), "LED_MEAN of a block of one after the block of two");
    led_expect(h, KP_LED_AVG, 1, false, "LED_AVG 1");
    run_until(h, fire(7) + 4000);
    led_expect(h, KP_LED_AVG, 2, false, "LED_AVG raised in mid-block");
    run_until(h, fire(8) + 4000);
    const std::array<int64_t, kNumChannels> seventh = fire_totals(h, fire(7), 16, 16);
    const std::array<int64_t, kNumChannels> eighth = fire_totals(h, fire(8), 16, 16);
    for (int c = 0; c < kNumChannels; c++)
        expect_read(h, KP_LED_MEAN(uint32_t(c)), uint32_t((seventh[size_t(c)] + eighth[size_t(c)]) >> 1),
                    "LED_MEAN of a block of two under LED_AVG 2");
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    for (int c = 0; c < kNumChannels; c++)
        h.bench.check(h.led_read(KP_LED_GAIN(uint32_t(c))) == gain[c], "GAIN of channel %d changed with TRACK clear",
                      c);
    finish_checks(h);
}

// Misses

enum MissChannel { kHealthy = 0, kGapLane, kStuckLane, kBusyLane, kDarkFibre, kRangeHigh, kRangeLow };

// A lane with a valid gap over the window, a lane stuck at a constant and a channel inside a long event
// over the window; a dark fibre at 2 Mcps that must reach MISS and then track nothing; RANGE above
// GAIN_MAX and below GAIN_MIN; MISS cleared by the host; IRQ_STATUS.LED and irq
void led_miss_busy(Harness& h) {
    constexpr int kFires = 10;
    constexpr uint16_t kLimit = 3;
    start(h, 16384);
    h.set_led_light(LedLight{});
    h.set_lit(uint16_t(0xFFFF & ~(1u << kDarkFibre)));
    const int32_t nominal = h.led_nominal_total(0);
    LedSetup setup = use_case_led(nominal);
    setup.avg = 0;
    setup.smooth = 0;
    setup.miss_limit = kLimit;
    setup.scale = false;
    setup.enable = false;
    for (int c = 0; c < kNumChannels; c++)
        setup.reference[c] = uint32_t(nominal);
    setup.reference[kRangeHigh] = uint32_t(4 * nominal);
    setup.reference[kRangeLow] = uint32_t(nominal / 4);
    h.led_setup(setup);
    h.expect_write(KP_IRQ_ENABLE, KP_IRQ_LED, false, "IRQ_ENABLE");
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE | KP_LED_CTRL_TRACK, false, "ENABLE").index;
    auto fire = [&](int k) { return enabled + kPeriod * k; };

    // Lanes
    for (int k = 1; k <= kFires; k++) {
        const int64_t f = fire(k);
        if (k <= 4) h.lanes[kGapLane].add_fault(Fault{Fault::kValidGap, f + 10, f + 40, 0, 0, 0, 0});
        if (k == 1) h.lanes[kBusyLane].add_fault(Fault{Fault::kValidGap, f + 10, f + 40, 0, 0, 0, 0});
        if (k == 2 || k == 3) h.lanes[kBusyLane].add_pulse(make_pulse(double(f - 100) + kLedPhase, 1500, false));
    }
    for (int bit = 0; bit < 14; bit++)
        h.lanes[kStuckLane].add_fault(Fault{Fault::kStuckBit, fire(1) - 2000, fire(kFires) + 20000, bit, 0, 0, 0});

    // The dark fibre takes its pulses fire by fire. After its alarm the next window finds it idle, with a
    // pulse in band that is good and summed nowhere.
    Lane& dark = h.lanes[kDarkFibre];
    const double rate = 1.0 / 250;
    dark.poisson(rate, fire(1) - 2000, fire(1) + 500, 0.4, 300, 3000);
    int alarm_fire = 0;
    uint32_t dark_gain = 0;
    for (int k = 1; k <= kFires; k++) {
        run_until(h, fire(k) + 500);
        if (alarm_fire == 0 && (h.led_read(KP_LED_ALARM_MISS) >> kDarkFibre) & 1) {
            alarm_fire = k;
            dark_gain = h.led_read(KP_LED_GAIN(kDarkFibre));
            if (k < kFires) {
                dark.poisson(rate, fire(k) + 500, fire(k + 1) - 800, 0.4, 300, 3000);
                dark.add_pulse(make_pulse(double(fire(k + 1) + 20) + kLedPhase, 1000, false));
            }
        } else if (k < kFires) {
            dark.poisson(rate, fire(k) + 500, fire(k + 1) + 500, 0.4, 300, 3000);
        }

        // First fire: RANGE on both range channels, irq, and IRQ_STATUS.LED set again while they stand
        if (k == 1) {
            run_until(h, fire(1) + kService + 16 * kUpdateSpacing + 100);
            const uint32_t ranges = h.led_read(KP_LED_ALARM_RANGE) & ~(1u << kDarkFibre);
            h.bench.check(ranges == ((1u << kRangeHigh) | (1u << kRangeLow)),
                          "LED_ALARM_RANGE 0x%04x, expected channels %d and %d", ranges, int(kRangeHigh),
                          int(kRangeLow));
            expect_read(h, KP_LED_GAIN(kRangeHigh), 0x7FFF, "GAIN clamped at GAIN_MAX");
            expect_read(h, KP_LED_GAIN(kRangeLow), 0x2000, "GAIN clamped at GAIN_MIN");
            h.bench.check(h.bench.dut->irq, "irq low with an LED alarm enabled");
            h.expect_write(KP_IRQ_STATUS, KP_IRQ_LED, false, "IRQ_STATUS.LED cleared");
            h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_LED, "IRQ_STATUS.LED clear while RANGE stands");
            led_expect(h, KP_LED_ALARM_RANGE, 0xFFFF, false, "LED_ALARM_RANGE cleared");
            h.expect_write(KP_IRQ_STATUS, KP_IRQ_LED, false, "IRQ_STATUS.LED cleared");
            h.bench.check(!(h.read(KP_IRQ_STATUS) & KP_IRQ_LED), "IRQ_STATUS.LED set with no alarm");
            h.run(2);
            h.bench.check(!h.bench.dut->irq, "irq high with no alarm");
        }

        // The gap and stuck lanes reach the limit at the third fire, the busy channel keeps its run
        if (k == 3) {
            run_until(h, fire(3) + 1000);
            expect_read(h, KP_LED_RUN(kBusyLane), 1, "LED_RUN after a MISS and two BUSY fires");
            expect_read(h, KP_LED_BUSY(kBusyLane), 2, "LED_BUSY");
            const uint32_t miss = h.led_read(KP_LED_ALARM_MISS);
            h.bench.check((miss & 0x6u) == 0x6u, "LED_ALARM_MISS 0x%04x without the gap and stuck lanes", miss);
            h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_LED, "IRQ_STATUS.LED clear with MISS set");
        }
        if (k == 4) {
            run_until(h, fire(4) + 3000);
            led_expect(h, KP_LED_ALARM_MISS, 1u << kGapLane, false, "MISS of the gap lane cleared");
            expect_read(h, KP_LED_RUN(kGapLane), 0, "LED_RUN after MISS cleared");
        }
    }
    run_until(h, fire(kFires) + kService + 16 * kUpdateSpacing + 100);
    std::printf("dark fibre: MISS at fire %d, %u MISS and %u BUSY fires of %d\n", alarm_fire,
                h.led_read(KP_LED_MISS(kDarkFibre)), h.led_read(KP_LED_BUSY(kDarkFibre)), kFires);
    expect_corner(h, alarm_fire > 0 && alarm_fire < kFires, "the dark fibre's alarm before the last fire");
    if (alarm_fire > 0 && alarm_fire < kFires) {
        expect_read(h, KP_LED_GAIN(kDarkFibre), dark_gain, "GAIN of the dark fibre after its alarm");
        expect_read(h, KP_LED_BLOCK(kDarkFibre), 0, "LED_BLOCK of the dark fibre after its alarm");
        const LedFire& next = h.led().fires()[size_t(alarm_fire)];
        expect_corner(h, (next.good >> kDarkFibre) & 1, "a good LED event on the dark fibre after its alarm");
    }

    // Gains at the end, from the last fire's events
    const std::array<int64_t, kNumChannels> last = fire_totals(h, fire(kFires), 16, 16);
    for (int c : {int(kHealthy), int(kGapLane)}) {
        const uint16_t want = expected_gain(KP_LED_GAIN_ONE, uint32_t(std::max<int64_t>(last[size_t(c)], 1)),
                                            uint32_t(nominal), 0, 0x2000, 0x7FFF);
        expect_read(h, KP_LED_GAIN(uint32_t(c)), want, "GAIN after tracking");
    }
    expect_read(h, KP_LED_GAIN(kStuckLane), KP_LED_GAIN_ONE, "GAIN of the stuck lane");
    expect_read(h, KP_LED_MISS(kGapLane), 4, "LED_MISS of the gap lane");
    expect_read(h, KP_LED_MISS(kStuckLane), kFires, "LED_MISS of the stuck lane");
    expect_read(h, KP_LED_RUN(kStuckLane), kFires, "LED_RUN of the stuck lane");
    expect_read(h, KP_LED_MISS(kBusyLane), 1, "LED_MISS of the busy channel");
    expect_read(h, KP_LED_RUN(kBusyLane), 0, "LED_RUN of the busy channel");
    expect_read(h, KP_LED_RUN(kGapLane), 0, "LED_RUN of the gap lane");
    const uint32_t alarms = h.led_read(KP_LED_ALARM_MISS);
    h.bench.check((alarms & 0x7u) == 0x4u, "LED_ALARM_MISS 0x%04x at the end, expected the stuck lane of 0 to 2",
                  alarms);
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    finish_checks(h);
}

// Reset

// Registers of the LED page and their reset values
void expect_led_reset(Harness& h, const char* when) {
    const std::pair<uint32_t, uint32_t> globals[] = {
        {KP_LED_CTRL, 0},         {KP_LED_FIRE, 0},        {KP_LED_PERIOD, 8192},    {KP_LED_WIDTH, 1},
        {KP_LED_DELAY, 0},        {KP_LED_WINDOW, 1},      {KP_LED_MASK, 0},         {KP_LED_AVG, 0},
        {KP_LED_SMOOTH, 0},       {KP_LED_LOW, 0},         {KP_LED_HIGH, 0x7FFFFFFF}, {KP_LED_GAIN_MIN, 0},
        {KP_LED_GAIN_MAX, 0xFFFF}, {KP_LED_MISS_LIMIT, 0}, {KP_LED_FIRES, 0},        {KP_LED_TIME_LO, 0},
        {KP_LED_TIME_HI, 0},      {KP_LED_ALARM_MISS, 0},  {KP_LED_ALARM_RANGE, 0},  {KP_LED_STATUS, 0}};
    for (const auto& g : globals)
        expect_read(h, g.first, g.second, when);
    for (uint32_t c = 0; c < uint32_t(kNumChannels); c++)
        for (uint32_t offset = 0; offset < 0x20; offset += 4)
            expect_read(h, KP_LED_CH(c) + offset, offset == 0 ? KP_LED_GAIN_ONE : 0, when);
    h.bench.check(!(h.read(KP_IRQ_STATUS) & KP_IRQ_LED), "%s: IRQ_STATUS.LED set", when);
}

// An access in the first cycle after a reset, which must be set up in that cycle and complete
ApbAccess first_access(Harness& h, uint32_t address, uint32_t data, bool write) {
    auto access = h.post(address, data, write);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
    while (!access->done)
        h.cycle();
    return *access;
}

// A reset in mid-window with led_fire high and one in mid-update, each followed by an access to the LED
// page in the first cycle after it, then a clean run
void led_reset(Harness& h) {
    start(h, 16384);
    FireLog log(h);
    h.set_led_light(LedLight{});
    h.set_lit(0x00FF);
    LedSetup setup = led_idle_setup(255, 100, 255, 0x00FF);
    setup.enable = true;
    h.led_setup(setup);
    led_expect(h, KP_LED_GAIN(3), 0x2345, false, "GAIN");
    led_expect(h, KP_LED_REF(3), 1000, false, "LED_REF");

    // Mid-window, a read of GAIN first
    while (h.led().fires().empty())
        h.cycle();
    const int64_t f = h.led().fires().back().edge;
    run_until(h, f + 150);
    h.bench.check(h.bench.dut->led_fire, "led_fire low inside its width of 255");
    h.reset(1);
    log.restart();
    h.reset(5);
    log.restart();
    const ApbAccess gain = first_access(h, KP_LED_GAIN(3), 0, false);
    h.bench.check(!gain.slverr && gain.rdata == KP_LED_GAIN_ONE, "GAIN read in the first cycle after reset: 0x%08x%s",
                  gain.rdata, gain.slverr ? " with PSLVERR" : "");
    expect_led_reset(h, "after a reset in mid-window");
    h.run(kPeriod + 100);
    log.expect({}, {}, "no fire after reset");

    // Mid-update: updates queued on every channel, the first one in flight
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    h.set_lit(0xFFFF);
    const int32_t nominal = h.led_nominal_total(0);
    setup = led_idle_setup(4, 16, 16, 0xFFFF);
    setup.track = true;
    for (int c = 0; c < kNumChannels; c++)
        setup.reference[c] = uint32_t(nominal);
    setup.enable = false;
    h.led_setup(setup);
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE | KP_LED_CTRL_TRACK, false, "ENABLE").index;
    const int64_t start = enabled + kPeriod + kService;
    run_until(h, start + 50);
    const uint32_t status = h.led_read(KP_LED_STATUS);
    h.bench.check(status == (0xFFFEu | KP_LED_STATUS_BUSY), "LED_STATUS 0x%05x in the first update of 16", status);
    h.reset(6);
    log.restart();

    // A command in the first cycle after reset, 4,000 edges after the last fire before it
    const ApbAccess command = first_access(h, KP_LED_FIRE, KP_LED_FIRE_GO, true);
    h.bench.check(!command.slverr, "LED_FIRE in the first cycle after reset refused");
    h.bench.check(command.slverr != command.model_accepts, "LED_FIRE after reset %s, model %s",
                  command.slverr ? "refused" : "accepted", command.model_accepts ? "accepts" : "refuses");
    h.run(300);
    log.expect({command.index}, {1}, "command fire after reset");
    for (int c = 0; c < kNumChannels; c++)
        expect_read(h, KP_LED_GAIN(uint32_t(c)), KP_LED_GAIN_ONE, "GAIN after a reset in mid-update");
    expect_read(h, KP_LED_STATUS, 0, "LED_STATUS after a reset in mid-update");
    expect_read(h, KP_LED_FIRES, 1, "LED_FIRES after the command");

    // A clean run after it, with commands
    h.received.clear();
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    setup.track = false;
    h.led_setup(setup);
    for (int k = 0; k < 2; k++) {
        run_until(h, h.led().last_fire() + kPeriod + 10);
        h.bench.check(!h.led_fire_command().slverr, "LED_FIRE refused %d edges after the last fire",
                      int(h.model.index() - h.led().last_fire()));
    }
    h.run(2000);
    finish_checks(h);
    expect_corner(h, led_records(h, -1).size() == 2 * kNumChannels, "LED events of both fires after the resets");
}

// Live time

// Live and dead counts with windows of 255 on masked channels, lit or dark, and on unmasked channels, over
// intervals whose PPS edges fall inside windows too; masked quiet channels are dead on window indices
// only and unmasked quiet channels are never dead
void led_dead_window(Harness& h) {
    constexpr int kIntervals = 4;
    constexpr int64_t kInterval = 20000;
    h.reset();
    RateHost host(h);
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    h.set_led_light(LedLight{});
    h.set_lit(0x000F);
    LedSetup setup = led_idle_setup(4, 16, 255, 0x00FF);
    h.led_setup(setup);
    const int64_t enabled = led_expect(h, KP_LED_CTRL, KP_LED_CTRL_ENABLE, false, "ENABLE").index;
    const int64_t first_fire = enabled + kPeriod;
    for (int c : {0, 1, 2, 3, 8, 9, 10, 11})
        h.lanes[size_t(c)].poisson(1.0 / 500, first_fire - 2000, first_fire + kIntervals * kInterval, 0.4, 300, 3000);

    // PPS edges, the first 100 indices into a window
    std::vector<int64_t> latch;
    for (int i = 0; i <= kIntervals; i++) {
        const int64_t k = first_fire + 116 + kInterval * i;
        pps_pulse(h, k);
        latch.push_back(k + 2);
    }
    for (int64_t edge : latch) {
        run_until(h, edge - 2);
        host.read_after(edge - 2);
    }
    led_expect(h, KP_LED_CTRL, 0, false, "ENABLE cleared");
    std::vector<int64_t> fires;
    for (const LedFire& fire : h.led().fires())
        fires.push_back(fire.edge);
    expect_corner(h, fires.size() >= 9, "windows in every interval");

    // Dead indices of a quiet masked channel: the window indices n with n + 3 in the interval
    auto window_indices = [&](int64_t from, int64_t to) {
        int64_t count = 0;
        for (int64_t f = first_fire; f <= to; f += kPeriod)
            count += std::max<int64_t>(0, std::min(to, f + 16 + 254) - std::max(from, f + 16) + 1);
        return count;
    };
    int checked = 0;
    for (const LatchedSet& set : host.sets()) {
        if (set.latches < 2 || set.latches > latch.size()) continue;
        const int64_t from = latch[set.latches - 2] - 3, to = latch[set.latches - 1] - 4;
        const uint64_t want = uint64_t(window_indices(from, to));
        for (int c = 4; c < 8; c++)
            h.bench.check(set.counts.dead[c] == want, "interval %u channel %d: dead %llu, window indices %llu",
                          set.latches, c, (unsigned long long)set.counts.dead[c], (unsigned long long)want);
        for (int c = 12; c < 16; c++)
            h.bench.check(set.counts.dead[c] == 0, "interval %u channel %d: dead %llu on a quiet unmasked channel",
                          set.latches, c, (unsigned long long)set.counts.dead[c]);
        checked++;
    }
    expect_corner(h, checked == kIntervals, "every interval after the first checked");

    finish_checks(h);
    const int64_t last = h.model.index() + 10;
    pps_pulse(h, last);
    host.read_after(last);
    host.check(~0ull);
    uint64_t led_counted[kNumChannels] = {};
    for (const LatchedSet& set : host.sets())
        for (int c = 0; c < kNumChannels; c++)
            led_counted[c] += set.counts.led[c];
    for (int c = 0; c < kNumChannels; c++)
        h.bench.check(led_counted[c] == led_records(h, c).size(), "channel %d: LED counts %llu over the intervals, %zu "
                      "LED records", c, (unsigned long long)led_counted[c], led_records(h, c).size());
}

const TopTestEntry kTests[] = {
    {"led_track_control", led_track_control, 200000},
    {"led_miss_busy", led_miss_busy, 200000},
    {"led_reset", led_reset, 150000},
    {"led_dead_window", led_dead_window, 250000},
};

}  // namespace
