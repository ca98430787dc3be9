// Hand-worked cases of the channel model: the examples of sections Baseline restorer and Input faults
#include <climits>
#include <cmath>
#include <cstdio>
#include <vector>

#include "kp_hand_check.h"
#include "kp_model.h"

using namespace kp;

namespace {

uint32_t channel_address(int channel, uint32_t offset) { return 0x01000u + (uint32_t(channel) << 7) + offset; }

uint32_t gate(int start, int end) { return uint32_t(start & 0xFFF) | uint32_t(end & 0xFFF) << 16 | 1u << 31; }

// Total gate [-8, 30] only, CFD fraction 16/64 with a delay of 4, arm timeout 32 and holdoff 64,
// so an event ends 95 samples after its trigger
void configure(BlockModel& model, int channel, int arm_freeze, int pileup_threshold, int tail_guard) {
    model.apb_write(channel_address(channel, 0x00), 1u | 4u << 4 | uint32_t(tail_guard) << 16);
    model.apb_write(channel_address(channel, 0x04), 40u | uint32_t(arm_freeze) << 16);
    model.apb_write(channel_address(channel, 0x08), 16u | 3u << 8);
    model.apb_write(channel_address(channel, 0x0C), 32u | 64u << 16);
    model.apb_write(channel_address(channel, 0x10), gate(-8, 30));
    model.apb_write(channel_address(channel, 0x2C), uint32_t(pileup_threshold) << 16);
}

BuildOptions rules(bool tail_hold, bool stuck_fold) {
    BuildOptions build;
    build.tail_hold = tail_hold;
    build.stuck_fold = stuck_fold;
    return build;
}

// A 200 LSB pulse at index 300 on a 30 LSB level from 360 up to drop - 1
int late_level(int n, int drop) {
    const double pulse = n >= 300 ? 200.0 * std::exp(-(n - 300) / 10.0) : 0.0;
    return int(std::lround(pulse)) + (n >= 360 && n < drop ? 30 : 0);
}

void step(BlockModel& model, const std::vector<int>& x) {
    LaneSample lanes[kNumChannels];
    for (int c = 0; c < kNumChannels; c++)
        lanes[c] = LaneSample{int16_t(c < int(x.size()) ? x[size_t(c)] : 0), true, false};
    model.step(lanes);
}

// A 200 LSB pulse at index 300 from a zero baseline triggers at t = 303 and ends at e = 398. A late
// level of 30 LSB holds the channel above half the threshold up to index 457, so it re-arms at
// q = 458 and the restorer is held at 399 to 585. Channel 1 keeps the level and never re-arms, so
// its hold ends at e + FREEZE_TIMEOUT = 1422. Channel 2 has TAIL_GUARD 0.
void tail_hold(bool enabled) {
    const char* name = enabled ? "tail_hold" : "tail_hold_off";
    BlockModel model(rules(enabled, false));
    for (int c = 0; c < 3; c++)
        configure(model, c, 1024, 0, c == 2 ? 0 : 128);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);

    while (model.index() < 1600) {
        const int n = int(model.index());
        step(model, {late_level(n, 458), late_level(n, INT_MAX), late_level(n, 458)});
    }

    const std::vector<Event> events = model.events();
    expect(events.size() == 3 && events[0].t == 303, name, "one trigger a channel at t = 303");
    auto held = [&model](int c, int64_t j) { return (model.channel(c).busy_at(j) & kBusyTail) != 0; };
    if (enabled) {
        expect(!held(0, 398) && held(0, 399) && held(0, 585) && !held(0, 586), name, "held at 399 to 585");
        expect(held(1, 399) && held(1, 1422) && !held(1, 1423), name, "held up to e + FREEZE_TIMEOUT");
    }
    bool any = false;
    for (int64_t j = 0; j < 1600; j++)
        any = any || (enabled ? held(2, j) : held(0, j) || held(1, j));
    expect(!any, name, "no hold with TAIL_GUARD 0 or the rule off");
}

// A take ends the hold at its own index, and no hold follows until the next event ends
void tail_hold_take() {
    BlockModel model(rules(true, false));
    configure(model, 0, 1024, 0, 128);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);
    while (model.index() < 1000) {
        const int n = int(model.index());
        if (n == 420) model.apb_write(0x00C, 1);
        step(model, {late_level(n, INT_MAX)});
    }
    const int64_t take = model.channel(0).take_index();
    const auto held = [&model](int64_t j) { return (model.channel(0).busy_at(j) & kBusyTail) != 0; };
    expect(take > 398 && take < 430, "tail_hold_take", "the commit taken after the event");
    expect(held(take - 1) && !held(take) && !held(take + 200), "tail_hold_take", "the take ends the hold");
}

// A folded pulse on channel 0 and the same pulse unfolded on channel 1, on a flat lane with PU_THR 40:
// the first event is STUCK only with the rule on, the second never
void judge_fold(const char* name, bool enabled, int lane, const std::vector<int>& folded,
                const std::vector<int>& clean) {
    BlockModel model(rules(false, enabled));
    for (int c = 0; c < 2; c++)
        configure(model, c, 0, 40, 0);
    model.apb_write(0x00C, 1);

    while (model.index() < 700) {
        const int n = int(model.index());
        if (n == 200) model.apb_write(0x008, 1);
        const size_t k = size_t(n - 400);
        const bool in_pulse = n >= 400 && k < folded.size();
        step(model, {in_pulse ? folded[k] : lane, in_pulse ? clean[k] : lane});
    }

    const std::vector<Event> events = model.events();
    expect(events.size() == 2, name, "one event a channel");
    for (const Event& event : events) {
        const bool stuck = (event.reasons >> kStuck) & 1;
        if (event.channel == 0) expect(stuck == enabled, name, "the folded pulse STUCK only with the rule");
        if (event.channel == 1) expect(!stuck, name, "the clean pulse not STUCK");
    }
}

// Bit 9 stuck at 0 on a lane at 177 LSB: the true samples 181, 648, 692, 608, 507, 435 arrive as
// 181, 136, 180, 96, 507, 435, and the rise 96 to 507 from 81 LSB below the baseline gives STUCK
void stuck_rise(bool enabled) {
    judge_fold(enabled ? "stuck_rise" : "stuck_rise_off", enabled, 177,
               {181, 136, 180, 96, 507, 435, 380, 330, 290, 260, 235, 215, 200, 190, 185, 181},
               {181, 648, 692, 608, 507, 435, 380, 330, 290, 260, 235, 215, 200, 190, 185, 181});
}

// Bit 12 stuck at 0 on a lane at 170 LSB under a 5,000 LSB pulse: the top folds to 904 and 404, above
// the baseline, so only the fall 3,000 to 904 (more than 2,048) gives STUCK
void stuck_fall(bool enabled) {
    judge_fold(enabled ? "stuck_fall" : "stuck_fall_off", enabled, 170,
               {170, 3000, 904, 404, 3800, 3000, 2300, 1800, 1400, 1100, 900, 700, 560, 450, 370, 300, 250, 215,
                190, 178, 172, 170},
               {170, 3000, 5000, 4500, 3800, 3000, 2300, 1800, 1400, 1100, 900, 700, 560, 450, 370, 300, 250, 215,
                190, 178, 172, 170});
}

// The example of section Arm on the lane of tail_hold: a 400 LSB pulse at 420 lands on the 30 LSB
// level that keeps the channel from re-arming until 458. With STEP_ARM on channel 0 it arms at 420,
// triggers at t = 423, and 399 to 419 are live; channel 1 has STEP_ARM clear and stays dead from
// 399 through 457. With the switch off the model drops the bit and channel 0 behaves as channel 1.
// Channel 2 is channel 0 with TAIL_GUARD 128 and FREEZE_TIMEOUT 100. Its step-armed event ends at
// 518 and does not move the hold's end from 398, so the hold stops at 498 although the re-arm comes
// only at 519.
void step_arm(bool enabled) {
    const char* name = enabled ? "step_arm" : "step_arm_off";
    BuildOptions build;
    build.step_arm = enabled;
    BlockModel model(build);
    for (int c = 0; c < 3; c++)
        configure(model, c, c == 2 ? 100 : 1024, 0, c == 2 ? 128 : 0);
    model.apb_write(channel_address(0, 0x04), 40u | 1024u << 16 | 1u << kStepArmBit);
    model.apb_write(channel_address(2, 0x04), 40u | 100u << 16 | 1u << kStepArmBit);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);

    while (model.index() < 1000) {
        const int n = int(model.index());
        const int steep = n >= 420 ? int(std::lround(400.0 * std::exp(-(n - 420) / 10.0))) : 0;
        step(model, {late_level(n, 458) + steep, late_level(n, 458) + steep, late_level(n, 458) + steep});
    }

    std::vector<Event> events[3];
    for (const Event& event : model.events())
        events[event.channel].push_back(event);
    const ChannelModel& on = model.channel(0);
    const ChannelModel& off = model.channel(1);
    auto live = [](const ChannelModel& channel, int64_t from, int64_t to) {
        int count = 0;
        for (int64_t j = from; j <= to; j++)
            count += (channel.arm_state_at(j) & kArmLive) != 0;
        return count;
    };
    expect(((on.shadow[1] >> kStepArmBit) & 1) == unsigned(enabled), name, "STEP_ARM kept only with the switch");
    expect(events[1].size() == 1 && events[1][0].t == 303, name, "STEP_ARM clear: the pulse on the level ignored");
    expect(live(off, 399, 457) == 0 && (off.arm_state_at(458) & kArmRearmed), name, "dead until the re-arm at 458");
    if (enabled) {
        expect(events[0].size() == 2 && events[0][1].arm == 420 && events[0][1].t == 423 && events[0][1].step_only,
               name, "step arm at 420 and trigger at 423");
        expect(live(on, 399, 419) == 21 && !(on.arm_state_at(419) & kArmRearmed), name,
               "live from 399 to 419 before the re-arm");
    } else {
        expect(events[0].size() == 1 && live(on, 399, 457) == 0, name, "channel 0 as channel 1");
    }
    bool held_late = false;
    for (int64_t j = 499; j < 1000; j++)
        held_late = held_late || (model.channel(2).busy_at(j) & kBusyTail);
    expect(events[2].size() == (enabled ? 2u : 1u), name, "channel 2 step-arms as channel 0");
    expect((model.channel(2).busy_at(399) & kBusyTail) && (model.channel(2).busy_at(498) & kBusyTail) && !held_late,
           name, "the hold ends at 398 + FREEZE_TIMEOUT");
}

// The example of section Input faults: a lane at 100 LSB whose noise runs over 96 to 107, and a
// 200 LSB pulse at 300 that triggers at t = 303, so the span is 295 to 333. Bit 2 sticks at 0 from
// t + E - 2 = 331 on channels 0 and 2, and channel 1 keeps it. NOISE_BITS is 3 on channels 0 and 1
// and 2 on channel 2, which then judges bits 0 and 1 only. The level freeze is off and RUN rises at
// 200, so the restorer has found the lane before the pulse.
void stuck_hold(bool enabled) {
    const char* name = enabled ? "stuck_hold" : "stuck_hold_off";
    BuildOptions build;
    build.stuck_hold = enabled;
    BlockModel model(build);
    for (int c = 0; c < 3; c++) {
        configure(model, c, 0, 0, 0);
        model.apb_write(channel_address(c, 0x3C), uint32_t(c == 2 ? 2 : 3) << 24);
    }
    model.apb_write(0x00C, 1);

    uint32_t noise = 12345;
    while (model.index() < 700) {
        const int n = int(model.index());
        if (n == 200) model.apb_write(0x008, 1);
        noise = noise * 1103515245u + 12345u;
        const int pulse = n >= 300 ? int(std::lround(200.0 * std::exp(-(n - 300) / 10.0))) : 0;
        const int clean = 96 + int((noise >> 16) % 12) + pulse;
        const int stuck = n >= 331 ? clean & ~4 : clean;
        step(model, {stuck, clean, stuck});
    }

    std::vector<Event> events[3];
    for (const Event& event : model.events())
        events[event.channel].push_back(event);
    auto flagged = [&events](int c) { return events[c].size() == 1 && ((events[c][0].reasons >> kStuck) & 1); };
    expect(events[0].size() == 1 && events[0][0].t == 303, name, "one trigger at t = 303");
    expect(((model.channel(0).shadow[15] >> 24) & 3) == (enabled ? 3u : 0u), name, "NOISE_BITS kept only with the switch");
    expect(flagged(0) == enabled, name, "bit 2 stuck at t + E - 2 gives STUCK only with the rule");
    expect(!flagged(1), name, "the clean lane never STUCK");
    expect(!flagged(2), name, "NOISE_BITS 2 leaves bit 2 alone");
}

// The example of section Constant-fraction trigger with F = 16 and D = 3: a ramp to a 100 LSB level
// arms and ends its own event by 340, and the level, which the level freeze keeps out of the
// baseline, keeps the channel from re-arming. A pulse reading
// 250, 330, 300 and 270 LSB from index 400 then step-arms there. Measured from the sample before
// the arm it triggers at t = 402 with fine time 20; on the plain CFD it never crosses and times out.
void step_cfd(bool enabled) {
    const char* name = enabled ? "step_cfd" : "step_cfd_off";
    BuildOptions build;
    build.step_arm = true;
    build.step_cfd = enabled;
    BlockModel model(build);
    configure(model, 0, 1024, 0, 0);
    model.apb_write(channel_address(0, 0x04), 40u | 1024u << 16 | 1u << kStepArmBit);
    model.apb_write(channel_address(0, 0x08), 16u | 2u << 8);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);

    const int pulse[] = {250, 330, 300, 270, 240, 210, 180, 150, 120};
    while (model.index() < 800) {
        const int n = int(model.index());
        int x = n < 240 ? 0 : std::min(100, 10 * (n - 239));
        if (n >= 400 && n < 409) x = pulse[n - 400];
        step(model, {x});
    }

    const std::vector<Event> events = model.events();
    expect(!events.empty() && events[0].t < 260, name, "the ramp triggers first");
    const bool late = events.size() == 2 && events[1].arm == 400 && events[1].step_only;
    if (enabled)
        expect(late && events[1].t == 402 && events[1].fine == 20, name, "step arm at 400, t = 402, fine 20");
    else
        expect(events.size() == 1, name, "the plain CFD finds no crossing");
}

// A 30 LSB bump at 300 to 304 on a quiet lane, between half and all of ARM_THR 40, with HOLDOFF 64:
// with FREEZE_HALF on channel 0 the level freeze holds the restorer from 300 through 368, and
// channel 1, without it, never freezes. With the switch off the model drops the bit.
void freeze_half(bool enabled) {
    const char* name = enabled ? "freeze_half" : "freeze_half_off";
    BuildOptions build;
    build.freeze_half = enabled;
    BlockModel model(build);
    for (int c = 0; c < 2; c++)
        configure(model, c, 1024, 0, 0);
    model.apb_write(channel_address(0, 0x04), 40u | 1024u << 16 | 1u << kFreezeHalfBit);
    model.apb_write(0x00C, 1);
    while (model.index() < 600) {
        const int n = int(model.index());
        const int x = n >= 300 && n <= 304 ? 30 : 0;
        step(model, {x, x});
    }
    auto frozen = [&model](int c, int64_t j) { return (model.channel(c).busy_at(j) & kBusyFreeze) != 0; };
    bool any = false;
    for (int64_t j = 0; j < 600; j++)
        any = any || frozen(1, j) || (!enabled && frozen(0, j));
    expect(((model.channel(0).shadow[1] >> kFreezeHalfBit) & 1) == unsigned(enabled), name,
           "FREEZE_HALF kept only with the switch");
    if (enabled)
        expect(!frozen(0, 299) && frozen(0, 300) && frozen(0, 368) && !frozen(0, 369), name, "frozen from 300 to 368");
    expect(!any, name, "no freeze without FREEZE_HALF");
}

}  // namespace

int main() {
    tail_hold(true);
    tail_hold(false);
    tail_hold_take();
    stuck_rise(true);
    stuck_rise(false);
    stuck_fall(true);
    stuck_fall(false);
    step_arm(true);
    step_arm(false);
    stuck_hold(true);
    stuck_hold(false);
    step_cfd(true);
    step_cfd(false);
    freeze_half(true);
    freeze_half(false);
    return hand_verdict("channel_model");
}
