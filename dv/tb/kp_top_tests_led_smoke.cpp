// First look at the LED unit against the model: fires, LED events, a block, one round of updates
#include <cmath>
#include <cstdio>

#include "kp_count_host.h"
#include "kp_top_tests.h"

using namespace kp;

namespace {

constexpr int kFiresPerBlock = 4;
constexpr int kDarkChannel = 15;

// Noise-free lanes, so that a pulse of the LED's shape triggers at the same offset every time.
// Every channel is masked and lit but the last, a dark fibre that misses every fire. With LED_REF
// at 0.9 of the channel's first mean, G_t is about 0.9 and LED_SMOOTH 1 takes GAIN half way.
void led_smoke(Harness& h) {
    h.reset();
    quiet_lanes(h);
    h.bench.check(h.led_port(), "kp_top has no led_fire port");
    RateHost rates(h);
    h.standard_setup(0);
    h.start_ring(16384);

    LedLight light;
    light.amplitude = 1000;
    h.set_led_light(light);
    h.set_lit(uint16_t(0xFFFF & ~(1u << kDarkChannel)));
    const int32_t nominal = h.led_nominal_total(0);
    LedSetup setup = use_case_led(nominal);
    setup.avg = 2;
    setup.miss_limit = 3;
    for (int c = 0; c < kNumChannels; c++)
        setup.reference[c] = uint32_t(0.9 * nominal);
    h.led_setup(setup);
    h.watch_gains = true;
    h.set_run(true);

    // Physics between the windows, scaled by 1.0 before the updates
    const int64_t enabled = h.model.index();
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k <= kFiresPerBlock; k++)
            h.lanes[size_t(c)].add_pulse(make_pulse(double(enabled + 8192 * k + 2000 + 150 * c), 1500, c & 1));

    // Four fires complete each lit channel's block
    run_until(h, enabled + kFiresPerBlock * 8192 + 400);
    const LedModel& led = h.led();
    expect_corner(h, led.fires().size() == kFiresPerBlock, "four periodic fires");
    if (led.fires().size() != kFiresPerBlock) return;
    const int64_t last = led.fires().back().edge;
    h.bench.check(h.fires_seen.size() == kFiresPerBlock && h.fires_seen.back() == last,
                  "led_fire rose %zu times, last at %lld; model fired at %lld", h.fires_seen.size(),
                  h.fires_seen.empty() ? -1ll : (long long)h.fires_seen.back(), (long long)last);

    // Trigger offset of the light on each lit channel, from its LED event of the last fire
    int64_t offset[kNumChannels] = {};
    for (const Event& event : h.model.events())
        if (event.led && event.t >= last) offset[event.channel] = event.t - (last + light.lag);

    // Channel c starts its update at s = f + 4096 + 97c. A pulse whose trigger has t + 10 = s + 96
    // gets the new gain, one at s + 95 the old, on alternate channels.
    const int64_t service = last + kLedServiceLag;
    for (int c = 0; c < kNumChannels; c++) {
        if (c == kDarkChannel) continue;
        const int64_t s = service + 97 * c;
        const int64_t t = s + 96 - (c & 1) - kGainLatchLag;
        h.lanes[size_t(c)].add_pulse(make_pulse(double(t - offset[c]), 1000, false));
        h.lanes[size_t(c)].add_pulse(make_pulse(double(s + 2000), 1200, true));
    }
    run_until(h, last + 8192 + 400);
    pps_pulse(h, h.model.index() + 10);
    rates.read_after(h.model.index() + 10);
    finish_checks(h);
    rates.check();
    if (!rates.sets().empty() && !rates.model().latches().empty()) {
        const RateSet& seen = rates.sets().back().counts;
        const RateSet& want = rates.model().latches().back().cycles;
        std::printf("dark channel: dead %llu, model %llu; lit channel 0: dead %llu, model %llu\n",
                    (unsigned long long)seen.dead[kDarkChannel], (unsigned long long)want.dead[kDarkChannel],
                    (unsigned long long)seen.dead[0], (unsigned long long)want.dead[0]);
    }

    // What the run must have reached
    int led_events = 0, scaled = 0, edge_pulses = 0;
    for (const Event& event : h.model.events()) {
        led_events += event.led;
        scaled += !event.led && event.gain != kGainOne;
        if (event.led || event.channel == kDarkChannel) continue;
        const int64_t s = service + 97 * event.channel;
        edge_pulses += event.t + kGainLatchLag == s + 95 || event.t + kGainLatchLag == s + 96;
    }
    std::printf("LED smoke: %d LED events, %d scaled events, %d at an update edge, %zu updates\n", led_events,
                scaled, edge_pulses, led.updates().size());
    expect_corner(h, led_events == (kFiresPerBlock + 1) * (kNumChannels - 1), "one LED event per fire and lit channel");
    expect_corner(h, led.updates().size() == kNumChannels - 1, "one update per lit channel");
    expect_corner(h, h.gains_watched == kNumChannels - 1, "GAIN read after every update");
    expect_corner(h, edge_pulses == kNumChannels - 1, "a trigger at s + 95 or s + 96 on every lit channel");
    expect_corner(h, scaled > 0, "physics scaled by a gain other than 1.0");
    expect_corner(h, led.channel(kDarkChannel).miss_alarm && h.model.irq_led(), "MISS on the dark channel");
    for (int c = 0; c < kNumChannels - 1; c++)
        expect_corner(h, led.channel(c).gain() != kGainOne && led.channel(c).mean != 0, "GAIN and LED_MEAN moved");
}

const TopTestEntry led_smoke_entry("led_smoke", led_smoke, 200000);

}  // namespace
