// Hand-worked cases of the LED model: update arithmetic, scaling, fires, windows, blocks, runs and the engine
#include <cmath>
#include <cstdio>
#include <vector>

#include "kp_hand_check.h"
#include "kp_model.h"
#include "kp_model_coinc.h"

using namespace kp;

namespace {

constexpr uint32_t kCtrl = 0x06000, kFire = 0x06004, kPeriod = 0x06008, kWidth = 0x0600C, kDelay = 0x06010,
                   kWindow = 0x06014, kMask = 0x06018, kAvg = 0x0601C, kSmooth = 0x06020, kLow = 0x06024,
                   kHigh = 0x06028, kGainMin = 0x0602C, kGainMax = 0x06030, kLimit = 0x06034, kFires = 0x06038,
                   kTimeLo = 0x0603C, kAlarmMiss = 0x06044, kAlarmRange = 0x06048, kStatus = 0x0604C;
constexpr uint32_t kEnable = 1, kTrack = 2, kScale = 4;
uint32_t gain_address(int c) { return 0x06100u + 0x20u * uint32_t(c); }
uint32_t ref_address(int c) { return gain_address(c) + 4; }
uint32_t mean_address(int c) { return gain_address(c) + 8; }

uint32_t read(const LedModel& led, uint32_t address) {
    uint32_t data = 0;
    led.read(address, data);
    return data;
}

// The LED unit alone, stepped edge by edge; triggers[c] lists trigger samples seen at t + 1
struct Unit {
    LedModel led;
    int64_t n = 0;
    std::vector<std::pair<int, int64_t>> triggers;
    uint16_t inside = 0;

    Unit() { led.reset(); }
    void to(int64_t end) {
        while (n < end) {
            led.begin_edge(n, uint64_t(n) + 1000);
            for (const auto& trigger : triggers)
                if (trigger.second + 1 == n) led.trigger(trigger.first, trigger.second);
            led.end_edge(n, inside);
            n++;
        }
    }
    // A write that completes at the edge just taken
    bool write(uint32_t address, uint32_t data, bool run = false, bool held = false) {
        return led.write(n - 1, address, data, run, held, uint64_t(n - 1) + 1000);
    }
    void admit(int c, int64_t t, int32_t total, uint16_t reasons = 0, bool recovered = false) {
        Event e;
        e.channel = c;
        e.t = t;
        e.led = led.led_trigger(c, t);
        e.raw[0] = e.feature[0] = total;
        e.reasons = reasons;
        if (recovered) e.recovery.verdict = kRecovered;
        led.admit(e, n - 1, n - 1);
    }
};

// Largest g with M * g <= R * 2^14
void bisection() {
    const char* name = "bisection";
    // 1000 * 16384 = 16,384,000 = R * 2^14 exactly, and 1000 * 16385 is over
    expect(led_target(1000, 1000) == 0x4000, name, "M = R gives 1.0");
    // 16384 / 3 = 5461.33: 3 * 5461 = 16383 fits, 3 * 5462 = 16386 does not
    expect(led_target(3, 1) == 5461, name, "M 3, R 1 gives 5461");
    // 16,384,000 / 1200 = 13653.33
    expect(led_target(1200, 1000) == 13653, name, "M 1200, R 1000 gives 13653");
    // 4 * 16384 = 65536 does not fit 16 bits, so every step keeps its bit
    expect(led_target(1, 4) == 0xFFFF, name, "a quotient of 65536 clamps to 65535");
    expect(led_target(1000, 0) == 0, name, "R 0 gives 0");
    // (2^32 - 1) * 2^14 / (2^31 - 1) = 32768.000015
    expect(led_target(0x7FFFFFFF, 0xFFFFFFFF) == 32768, name, "widest operands");
    // 5 * 16384 / 2 = 40960 exactly
    expect(led_target(2, 5) == 40960, name, "an exact quotient keeps its last bit");
}

// floor((d + 2^(k-1)) / 2^k), half up
void smoothing() {
    const char* name = "smoothing";
    expect(led_step(-5, 0) == -5, name, "k 0 takes the whole difference");
    expect(led_step(3, 1) == 2, name, "k 1: (3 + 1) / 2 = 2");
    expect(led_step(-3, 1) == -1, name, "k 1: floor((-3 + 1) / 2) = -1, -1.5 rounds up");
    expect(led_step(-4, 1) == -2, name, "k 1: floor(-3 / 2) = -2");
    expect(led_step(-1, 1) == 0, name, "k 1: floor(0 / 2) = 0");
    expect(led_step(12, 3) == 2, name, "k 3: floor(16 / 8) = 2");
    expect(led_step(-12, 3) == -1, name, "k 3: floor(-8 / 8) = -1");
    expect(led_step(-13, 3) == -2, name, "k 3: floor(-9 / 8) = -2");
    expect(led_step(63, 7) == 0 && led_step(64, 7) == 1, name, "k 7: 63 + 64 < 128 <= 64 + 64");
    expect(led_step(-64, 7) == 0 && led_step(-65, 7) == -1, name, "k 7: floor(0 / 128) and floor(-1 / 128)");
}

// max(GAIN_MIN, min(G + step, GAIN_MAX)) and RANGE from the target
void clamp() {
    const char* name = "clamp";
    // d = 13653 - 16384 = -2731, step floor(-2730 / 2) = -1365, 16384 - 1365 = 15019
    expect(led_new_gain(0x4000, 13653, 1, 0x2000, 0x7FFF) == 15019, name, "half of a -2731 correction");
    // 30000 + 35535 = 65535, held to GAIN_MAX
    expect(led_new_gain(30000, 0xFFFF, 0, 0x2000, 0x7FFF) == 0x7FFF, name, "held to GAIN_MAX");
    expect(led_out_of_range(0xFFFF, 0x2000, 0x7FFF), name, "target above GAIN_MAX");
    // 16384 + floor((100 - 16384) / 1) = 100, raised to GAIN_MIN
    expect(led_new_gain(0x4000, 100, 0, 0x2000, 0x7FFF) == 0x2000, name, "raised to GAIN_MIN");
    expect(!led_out_of_range(0x2000, 0x2000, 0x7FFF) && !led_out_of_range(0x7FFF, 0x2000, 0x7FFF), name,
           "the limits themselves are in range");
    // min(16384, 10000) = 10000, then max(20000, 10000) = 20000
    expect(led_new_gain(0x4000, 0x4000, 0, 20000, 10000) == 20000, name, "GAIN_MIN wins over a lower GAIN_MAX");
    expect(led_out_of_range(0x4000, 20000, 10000), name, "nothing is in range when GAIN_MIN > GAIN_MAX");
}

// floor(F * G / 2^14), saturated
void scaling() {
    const char* name = "scaling";
    expect(scale_feature(1000, 0x4000, false) == 1000, name, "1.0 keeps the value");
    expect(scale_feature(1000, 0x6000, false) == 1500, name, "1.5");
    // -1001 * 0.5 = -500.5, floored to -501
    expect(scale_feature(-1001, 0x2000, false) == -501, name, "negative values round down");
    expect(scale_feature(1, 0x3FFF, false) == 0, name, "16383 / 16384 floors to 0");
    expect(scale_feature(-1, 1, false) == -1, name, "-1 / 16384 floors to -1");
    expect(scale_feature(INT32_MAX, 0x8000, false) == INT32_MAX, name, "saturated high");
    expect(scale_feature(INT32_MIN, 0xFFFF, false) == INT32_MIN, name, "saturated low");
    // 600,000 * 2 = 1,200,000 is past 2^20 - 1 = 1,048,575
    expect(scale_feature(600000, 0x8000, true) == 1048575, name, "PEAK saturated to 21 bits");
    expect(scale_feature(-600000, 0x8000, true) == -1048576, name, "PEAK saturated low");
    expect(scale_feature(600000, 0x8000, false) == 1200000, name, "TOTAL is not held to 21 bits");
    bool kinds = true;
    for (int f = 0; f < kNumFeatures; f++)
        kinds = kinds && feature_scales(f) == (f <= 5 || f == 8 || f == 9);
    expect(kinds, name, "TOTAL, SHORT, TAILs, PEAK, FIT_A and FIT_B scale, the rest stay raw");
}

// ENABLE at 100 with LED_PERIOD 8192 fires at 8292, every fire restarts the period, and a command
// within 8192 of a fire is refused
void fires() {
    const char* name = "fires";
    Unit u;
    u.to(1);
    expect(!u.write(kPeriod, 8191) && u.write(kPeriod, 8192), name, "LED_PERIOD below 8192 refused");
    expect(!u.write(kWidth, 0x100) && u.write(kWidth, 4), name, "LED_WIDTH with [7:0] = 0 refused");
    expect(!u.write(kWindow, 0) && u.write(kWindow, 16) && u.write(kDelay, 16), name, "LED_WINDOW 0 refused");
    expect(!u.write(kAvg, 11) && u.write(kAvg, 10), name, "LED_AVG 11 refused, 10 taken");
    expect(u.write(0x06050, 5) && read(u.led, 0x06050) == 0, name, "a free word of the page reads 0");
    expect(!u.write(0x06300, 0), name, "past the page is PSLVERR");
    u.to(101);
    u.write(kCtrl, kEnable);
    u.to(8292);
    expect(u.led.fires().empty(), name, "no fire before 100 + 8192");
    u.to(8293);
    expect(u.led.fires().size() == 1 && u.led.fires()[0].edge == 8292, name, "periodic fire at 8292");
    expect(!u.led.fire_level(8292) && u.led.fire_level(8293) && u.led.fire_level(8296) && !u.led.fire_level(8297),
           name, "led_fire sampled high at f + 1 to f + 4");
    expect(read(u.led, kFires) == 1 && read(u.led, kTimeLo) == 8292 + 1000, name, "LED_FIRES and LED_TIME");

    // 9000 - 8292 = 708 < 8192
    u.to(9001);
    expect(!u.write(kFire, 1), name, "command 708 edges after a fire refused");
    expect(u.write(kFire, 0), name, "a write of 0 fires nothing and is taken");

    // The periodic fire at 8292 + 8192 = 16484 and a command at the same edge are one fire
    u.to(16485);
    expect(u.write(kFire, 1), name, "command at the edge of a periodic fire taken");
    expect(u.led.fires().size() == 2 && u.led.fires()[1].command && read(u.led, kFires) == 2, name,
           "one fire at 16484");

    // 24676 - 16484 = 8192: a command there is taken and restarts the period to 32868
    u.write(kCtrl, 0);
    u.to(24677);
    expect(u.write(kFire, 1), name, "command 8192 after the last fire taken");
    u.write(kCtrl, kEnable);
    u.to(24676 + 8192 + 1);
    expect(u.led.fires().size() == 4 && u.led.fires()[3].edge == 24676 + 8192, name,
           "the command at 24676 restarts the period");
}

// Fire at 1000, window 1016 to 1031, decision at 1000 + 16 + 16 + 11 = 1043. Channel 0 has an LED
// trigger, 1 is inside an event at 1031 only, 2 has nothing and 3 is outside the mask.
void misses() {
    const char* name = "misses";
    Unit u;
    u.to(1000);
    u.write(kDelay, 16);
    u.write(kWindow, 16);
    u.write(kMask, 0x7);
    u.to(1001);
    expect(u.write(kFire, 1), name, "first command after reset taken");
    u.triggers = {{0, 1016}, {2, 1015}, {2, 1032}};
    expect(u.led.led_trigger(0, 1016) && u.led.led_trigger(0, 1031) && !u.led.led_trigger(0, 1015) &&
               !u.led.led_trigger(0, 1032) && !u.led.led_trigger(3, 1020),
           name, "window 1016 to 1031 on channels 0 to 2");
    u.to(1031);
    u.inside = 0x2;
    u.to(1032);
    u.inside = 0;
    u.to(1043);
    expect(!u.led.fires()[0].decided, name, "no decision before 1043");
    u.to(1044);
    const LedFire& f = u.led.fires()[0];
    expect(f.decided && f.triggered == 0x1 && f.busy == 0x2 && f.missed == 0x4, name, "LED, BUSY and MISS");
    expect(read(u.led, 0x06100 + 0x0C) == 0 && read(u.led, 0x06120 + 0x10) == 1 && read(u.led, 0x06140 + 0x0C) == 1,
           name, "LED_MISS and LED_BUSY");
    expect(u.led.channel(1).run == 0 && u.led.channel(2).run == 1, name, "a BUSY fire keeps the run, a MISS extends it");
}

// LED_AVG 2: totals 1000, 1001, 1003 and 1006 sum to 4010, and 4010 / 4 = 1002.5 gives LED_MEAN 1002
void blocks() {
    const char* name = "blocks";
    Unit u;
    u.to(10);
    u.write(kAvg, 2);
    u.write(kLow, 500);
    u.write(kHigh, 2000);
    u.write(kMask, 1);
    u.write(kDelay, 0);
    u.write(kWindow, 4);
    int64_t f = 100;
    auto fire = [&](int32_t total, uint16_t reasons = 0, bool recovered = false) {
        u.to(f + 1);
        u.write(kFire, 1);
        u.triggers.push_back({0, f + 1});
        u.to(f + 20);
        u.admit(0, f + 1, total, reasons, recovered);
        f += 8192;
    };

    const int32_t totals[] = {1000, 1001, 1003, 1006};
    for (int k = 0; k < 4; k++) {
        fire(totals[k]);
        if (k == 0) u.write(kAvg, 3);
        // A later LED event of the same fire is the rate unit's only
        u.admit(0, f - 8192 + 2, 99999);
        expect(read(u.led, 0x06100 + 0x1C) == uint32_t((k + 1) % 4), name, "LED_BLOCK counts the block");
    }
    expect(read(u.led, mean_address(0)) == 1002, name, "floor(4010 / 4) = 1002, LED_AVG latched at the block's start");
    expect(u.led.channel(0).outlier == 0 && u.led.led_events() == 8, name, "later events leave tracking alone");

    // The next block takes LED_AVG 3: eight events of 2000 give 16000 / 8 = 2000
    for (int k = 0; k < 8; k++)
        fire(2000);
    expect(read(u.led, mean_address(0)) == 2000 && u.led.channel(0).run == 0, name, "second block of 2^3");

    // Band and reasons: 2001 is an outlier, NONPOS is not good and no outlier, SHIFT alone is good
    fire(2001);
    expect(u.led.channel(0).outlier == 1 && u.led.channel(0).run == 1 && u.led.channel(0).count == 0, name,
           "TOTAL 2001 above LED_HIGH 2000 is an outlier");
    fire(1500, 1u << kNonPositive);
    expect(u.led.channel(0).outlier == 1 && u.led.channel(0).run == 2, name, "a reason bit 0 to 7 is not good");
    fire(1500, 1u << kShift);
    expect(u.led.channel(0).run == 0 && u.led.channel(0).count == 1, name, "SHIFT alone is good");
    fire(1500, 0, true);
    expect(u.led.channel(0).run == 1 && u.led.channel(0).count == 1, name, "RECOVERED is not good");
    expect(u.led.channel(0).miss == 0, name, "no fire missed");
}

// LED_MISS_LIMIT 3 with a one-index window on channel 0
void runs() {
    const char* name = "runs";
    Unit u;
    u.to(10);
    u.write(kMask, 1);
    u.write(kLimit, 3);
    u.write(kAvg, 1);
    u.write(kHigh, 5000);
    u.write(kCtrl, kTrack);
    u.write(ref_address(0), 1000);
    int64_t f = 100;
    auto fire = [&](int32_t total) {
        u.to(f + 1);
        u.write(kFire, 1);
        if (total > 0) u.triggers.push_back({0, f});
        u.to(f + 13);
        if (total > 0) u.admit(0, f, total);
        f += 8192;
    };

    // Miss, miss, good: 1, 2, then 0; one good event opens a block of 2
    fire(0);
    fire(0);
    expect(u.led.channel(0).run == 2, name, "two misses");
    fire(1000);
    expect(u.led.channel(0).run == 0 && u.led.channel(0).count == 1, name, "a good event ends the run");

    // Three misses reach the limit: MISS drops the half block
    fire(0);
    fire(0);
    expect(!u.led.channel(0).miss_alarm, name, "no alarm at run 2");
    fire(0);
    expect(u.led.channel(0).miss_alarm && u.led.channel(0).count == 0 && read(u.led, kAlarmMiss) == 1, name,
           "run 3 sets MISS and drops the block");

    // Good events under MISS end the run but add nothing
    fire(1000);
    fire(1000);
    expect(u.led.channel(0).run == 0 && u.led.channel(0).count == 0 && read(u.led, mean_address(0)) == 0, name,
           "no block under MISS");
    fire(0);
    expect(u.led.channel(0).run == 1, name, "the run goes on under MISS");

    // Writing 1 clears the alarm and the run; two good events then complete a block of 2
    u.write(kAlarmMiss, 1);
    expect(!u.led.channel(0).miss_alarm && u.led.channel(0).run == 0, name, "W1C clears MISS and the run");

    // A clear of a clear bit still clears the run. A limit lowered to 1 under a run of 2 waits for the
    // run's next step.
    fire(0);
    u.write(kAlarmMiss, 1);
    expect(u.led.channel(0).run == 0 && !u.led.channel(0).miss_alarm, name, "W1C of a clear MISS bit clears the run");
    fire(0);
    fire(0);
    u.write(kLimit, 1);
    expect(u.led.channel(0).run == 2 && !u.led.channel(0).miss_alarm, name, "a lowered limit waits for a step");
    fire(0);
    expect(u.led.channel(0).run == 3 && u.led.channel(0).miss_alarm, name, "run 3 over limit 1 sets MISS");
    u.write(kLimit, 3);
    u.write(kAlarmMiss, 1);
    expect(!u.led.channel(0).miss_alarm && u.led.channel(0).run == 0, name, "W1C clears MISS again");
    fire(1000);
    fire(1002);
    expect(read(u.led, mean_address(0)) == 1001 && u.led.channel(0).pending, name,
           "a new block after the clear, pending with TRACK and LED_REF");
}

// Two channels pending after fire f start at f + 4096 and f + 4096 + 97, lowest first, and write at
// start + 96. GAIN 0x4000 with M 1200 and R 1000 gives G_t 13653, and with LED_SMOOTH 1 the new gain
// 16384 + floor((-2731 + 1) / 2) = 15019.
void engine() {
    const char* name = "engine";
    Unit u;
    u.to(10);
    u.write(kMask, 0x3);
    u.write(kSmooth, 1);
    u.write(kGainMin, 0x2000);
    u.write(kGainMax, 0x7FFF);
    u.write(kCtrl, kTrack);
    u.write(ref_address(0), 1000);
    u.write(ref_address(1), 1000);
    expect(!u.write(gain_address(0), 0x5000), name, "GAIN refused while TRACK is set");
    const int64_t f = 100;
    u.to(f + 1);
    u.write(kFire, 1);
    u.to(f + 20);
    u.admit(1, f, 1200);
    u.admit(0, f, 1200);
    expect(read(u.led, kStatus) == 0x3, name, "both pending");
    u.to(f + 4096);
    expect(u.led.updates().empty(), name, "no start before f + 4096");

    // LED_REF of channel 1 written at the start edge of channel 0 applies to channel 1's update
    u.to(f + 4097);
    u.write(ref_address(1), 1200);
    expect(u.led.updates().size() == 1 && u.led.updates()[0].channel == 0 && u.led.updates()[0].start == f + 4096, name,
           "channel 0 first, at f + 4096");
    expect(read(u.led, kStatus) == (0x2 | 1u << 16), name, "channel 1 pending, an update in flight");
    u.to(f + 4096 + 96);
    expect(u.led.channel(0).gain() == 0x4000, name, "GAIN unchanged through s + 95");
    u.to(f + 4096 + 97);
    expect(u.led.gain_after(0, f + 4096 + 96) == 15019 && u.led.gain_after(0, f + 4096 + 95) == 0x4000, name,
           "GAIN 15019 from s + 96");
    expect(read(u.led, kStatus) == 0x2, name, "idle at s + 96, not yet started again");
    u.to(f + 4096 + 98);
    // R 1200 = M gives G_t 16384 and no change
    expect(u.led.updates().size() == 2 && u.led.updates()[1].start == f + 4096 + 97 &&
               u.led.updates()[1].reference == 1200 && u.led.updates()[1].result == 0x4000,
           name, "channel 1 at s + 97 with the LED_REF written at s");

    // TRACK cleared at s + 50 of a third update: nothing written, pending gone, GAIN the host's
    u.to(f + 8192 + 1);
    u.write(kFire, 1);
    u.to(f + 8192 + 20);
    u.admit(0, f + 8192, 800);
    u.admit(1, f + 8192, 800);
    const int64_t s = f + 8192 + 4096;
    u.to(s + 51);
    u.write(kCtrl, 0);
    expect(read(u.led, kStatus) == 0, name, "TRACK clear drops the pending bit and the update");
    u.to(s + 200);
    expect(u.led.channel(0).gain() == 15019 && u.led.updates().back().cancelled, name, "no GAIN from a cancelled update");
    expect(u.write(gain_address(0), 0x5000) && u.led.gain_after(0, s + 199) == 0x5000, name, "GAIN the host's");

    // An update runs on when its LED_REF is written to 0 during it, and one that starts with LED_REF 0
    // has G_t 0: 0x4000 + floor((0 - 0x4000 + 1) / 2) = 0x2000, GAIN_MIN itself
    u.write(kCtrl, kTrack);
    const int64_t z = f + 2 * 8192;
    u.to(z + 1);
    u.write(kFire, 1);
    u.to(z + 20);
    u.admit(0, z, 800);
    u.admit(1, z, 800);
    u.write(ref_address(1), 0);
    u.to(z + 4096 + 11);
    u.write(ref_address(0), 0);
    u.to(z + 4096 + 2 * 97 + 1);
    expect(u.led.updates().size() == 5 && !u.led.updates()[3].cancelled && u.led.updates()[3].reference == 1000, name,
           "LED_REF written to 0 at s + 10 leaves the update in flight");
    expect(u.led.updates()[4].reference == 0 && u.led.updates()[4].target == 0 && u.led.channel(1).gain() == 0x2000,
           name, "LED_REF 0 at the start gives G_t 0, held to GAIN_MIN");
    expect(u.led.channel(1).range_alarm && !u.led.channel(0).range_alarm, name, "G_t 0 below GAIN_MIN sets RANGE");
    u.write(ref_address(0), 4);

    // RANGE: M 1, R 4 gives G_t 65535 above GAIN_MAX
    u.write(kAvg, 0);
    const int64_t g = f + 3 * 8192;
    u.to(g + 1);
    u.write(kFire, 1);
    u.to(g + 20);
    u.admit(0, g, 1);
    u.to(g + 4096 + 97);
    expect(u.led.channel(0).range_alarm && read(u.led, kAlarmRange) == 3, name, "RANGE set at s + 96");
    expect(u.led.channel(0).gain() == 0x7FFF, name, "held to GAIN_MAX");
    u.write(kAlarmRange, 1);
    expect(read(u.led, kAlarmRange) == 2 && u.led.alarm(), name, "W1C clears the bits written");
    u.write(kAlarmRange, 2);
    expect(!u.led.alarm(), name, "no alarm left");
}

// TRACK cleared at the start edge s keeps the update from starting, and cleared at s + 96 keeps its
// GAIN and RANGE from being written. M 1 and R 4 would give G_t 65535 and RANGE.
void track_edges() {
    const char* name = "track_edges";
    for (int late : {0, 96}) {
        Unit u;
        u.to(10);
        u.write(kMask, 1);
        u.write(kCtrl, kTrack);
        u.write(ref_address(0), 4);
        u.to(101);
        u.write(kFire, 1);
        u.to(120);
        u.admit(0, 100, 1);
        const int64_t s = 100 + kLedServiceLag;
        u.to(s + late + 1);
        u.write(kCtrl, 0);
        u.to(s + 200);
        const bool started = late != 0;
        expect(u.led.updates().size() == size_t(started) && (!started || u.led.updates()[0].cancelled), name,
               late ? "an update cleared at its write edge is cancelled" : "no update starts at the clearing edge");
        expect(u.led.channel(0).gain() == kGainOne && !u.led.alarm() && read(u.led, kStatus) == 0, name,
               "no GAIN, no RANGE, nothing pending");
    }
}

// The whole model: a 200 LSB pulse at 300 triggers at t = 303 on channels 0 and 1 (total gate
// [-8, 30]), channel 0 in a window 300 to 315 of a fire at 200, and GAIN 1.5 written on channel 1 with SCALE set
uint32_t gate(int start, int end) { return uint32_t(start & 0xFFF) | uint32_t(end & 0xFFF) << 16 | 1u << 31; }

int pulse(int64_t n) { return n >= 300 ? int(std::lround(200.0 * std::exp(-double(n - 300) / 10.0))) : 0; }

std::vector<Event> led_run(int64_t gain_edge, bool scale) {
    BlockModel model;
    load_leaf_bank(model);
    for (int c = 0; c < 2; c++) {
        const uint32_t page = 0x01000u + (uint32_t(c) << 7);
        model.apb_write(page + 0x00, 1u | 4u << 4);
        model.apb_write(page + 0x04, 40u);
        model.apb_write(page + 0x08, 16u | 3u << 8);
        model.apb_write(page + 0x0C, 32u | 64u << 16);
        model.apb_write(page + 0x10, gate(-8, 30));
    }
    model.apb_write(0x00C, 1);
    model.apb_write(kMask, 1);
    model.apb_write(kDelay, 100);
    model.apb_write(kWindow, 16);
    model.apb_write(kCtrl, scale ? kScale : 0);
    model.apb_write(0x05000, 0);
    model.apb_write(0x008, 1);
    auto lane = [](int c, int64_t n) { return LaneSample{int16_t(c < 2 ? pulse(n) : 0), true, false}; };
    run_lanes(model, 201, lane);
    model.apb_write(kFire, 1);
    run_lanes(model, gain_edge + 1, lane);
    model.apb_write(gain_address(1), 0x6000);
    run_lanes(model, 1000, lane);
    return model.events();
}

void led_events() {
    const char* name = "led_events";
    int64_t raw = 0;
    for (int64_t j = 303 - 8; j <= 303 + 30; j++)
        raw += 64 * pulse(j);

    // GAIN written at 313 = t + 10 applies, at 314 it does not
    const std::vector<Event> early = led_run(313, true);
    const std::vector<Event> late = led_run(314, true);
    expect(early.size() == 2 && early[0].t == 303 && early[1].t == 303, name, "one trigger a channel at t = 303");
    if (early.size() != 2 || late.size() != 2) return;
    const Event& led = early[0].channel == 0 ? early[0] : early[1];
    const Event& other = early[0].channel == 1 ? early[0] : early[1];
    expect(led.led && !other.led && led.cls == kReject && !(led.reasons & (1u << kForest | 1u << kTable)), name,
           "channel 0 is an LED event, REJECT with the forest cancelled");
    expect(led.gain == kGainOne && led.feature[0] == raw, name, "an LED event latches 1.0");
    expect(other.gain == 0x6000 && other.feature[0] == int32_t((raw * 3) >> 1) && other.raw[0] == raw, name,
           "GAIN at t + 10 scales TOTAL by 1.5");
    const Event& late_other = late[0].channel == 1 ? late[0] : late[1];
    expect(late_other.gain == kGainOne && late_other.feature[0] == raw, name, "GAIN written at t + 11 is too late");
    uint32_t words[kRecordWords];
    led.encode(words, 0);
    expect(((words[7] >> 14) & 3) == 1, name, "record bit 238 set, 239 clear");
    expect(led.close == 303 + 30 + kScaleLag, name, "close S = 14 later with SCALE");

    const std::vector<Event> raw_run = led_run(250, false);
    const Event& unscaled = raw_run[0].channel == 1 ? raw_run[0] : raw_run[1];
    expect(unscaled.feature[0] == raw && unscaled.close == 303 + 30, name, "SCALE clear keeps every feature raw");

    // Coincidence with a window of 5: the LED trigger of channel 0 counts for nobody, the paddle of
    // channel 1 vetoes channel 2 but not the LED event; the LED event counts channel 2 alone
    std::vector<Event> events(3);
    events[0].channel = 0;
    events[0].t = 100;
    events[0].led = true;
    events[1].channel = 1;
    events[1].t = 102;
    events[1].reasons = 1u << kPaddle;
    events[1].led = true;
    events[2].channel = 2;
    events[2].t = 104;
    CoincModel coinc;
    coinc.write_window(0, 5);
    coinc.apply(events);
    expect(events[0].mult == 1 && !events[0].veto, name, "the LED event's MULT counts channel 2 only");
    expect(events[1].mult == 1 && !events[1].veto, name, "an LED paddle event vetoes nothing, itself included");
    expect(events[2].mult == 1 && !events[2].veto, name, "LED triggers add to no MULT");
}

}  // namespace

int main() {
    bisection();
    smoothing();
    clamp();
    scaling();
    fires();
    misses();
    blocks();
    runs();
    engine();
    track_edges();
    led_events();
    return hand_verdict("led_model");
}
