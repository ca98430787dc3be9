// Hand-worked cases of the channel model: the examples of sections Baseline restorer, Input faults, Pile-up
// inspector and Pile-up recovery
#include <algorithm>
#include <climits>
#include <cmath>
#include <cstdio>
#include <functional>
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

// The fold cases judge the fold rules alone, without the rules for a bit that changes inside the span
BuildOptions rules(bool tail_hold, bool stuck_fold) {
    BuildOptions build;
    build.tail_hold = tail_hold;
    build.stuck_fold = stuck_fold;
    build.stuck_inside = false;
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
    load_leaf_bank(model);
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
    load_leaf_bank(model);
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
                const std::vector<int>& clean, const BuildOptions& build) {
    BlockModel model(build);
    load_leaf_bank(model);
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
        if (event.channel == 0) expect(stuck == enabled, name, "the faulty pulse STUCK only with the rule");
        if (event.channel == 1) expect(!stuck, name, "the clean pulse not STUCK");
    }
}

// Bit 9 stuck at 0 on a lane at 177 LSB: the true samples 181, 648, 692, 608, 507, 435 arrive as
// 181, 136, 180, 96, 507, 435, and the rise 96 to 507 from 81 LSB below the baseline gives STUCK
void stuck_rise(bool enabled) {
    judge_fold(enabled ? "stuck_rise" : "stuck_rise_off", enabled, 177,
               {181, 136, 180, 96, 507, 435, 380, 330, 290, 260, 235, 215, 200, 190, 185, 181},
               {181, 648, 692, 608, 507, 435, 380, 330, 290, 260, 235, 215, 200, 190, 185, 181},
               rules(false, enabled));
}

// Bit 12 stuck at 0 on a lane at 170 LSB under a 5,000 LSB pulse: the top folds to 904 and 404, above
// the baseline, so only the fall 3,000 to 904 (more than 2,048) gives STUCK
void stuck_fall(bool enabled) {
    judge_fold(enabled ? "stuck_fall" : "stuck_fall_off", enabled, 170,
               {170, 3000, 904, 404, 3800, 3000, 2300, 1800, 1400, 1100, 900, 700, 560, 450, 370, 300, 250, 215,
                190, 178, 172, 170},
               {170, 3000, 5000, 4500, 3800, 3000, 2300, 1800, 1400, 1100, 900, 700, 560, 450, 370, 300, 250, 215,
                190, 178, 172, 170},
               rules(false, enabled));
}

BuildOptions inside_rules(bool enabled) {
    BuildOptions build;
    build.stuck_inside = enabled;
    return build;
}

// The spike example on a lane at 161 LSB: a 440 LSB pulse at 400 (t = 403) decays by a quarter a sample back to
// the lane, and bit 5 sticks at 1 at 420, where 158 arrives as 190 between 162 and 163. Only the spike makes
// the event STUCK, and the clean pulse's dip to 158 is too small for one.
void stuck_spike(bool enabled) {
    std::vector<int> clean;
    for (int k = 0; k < 19; k++)
        clean.push_back(161 + int(std::lround(440 * std::pow(0.75, k))));
    for (int x : {162, 158, 163, 161, 161, 161, 161})
        clean.push_back(x);
    std::vector<int> spiked = clean;
    spiked[20] = 190;
    judge_fold(enabled ? "stuck_spike" : "stuck_spike_off", enabled, 161, spiked, clean, inside_rules(enabled));
}

// The sawtooth example on a lane at 150 LSB: a 600 LSB pulse at 400 (t = 403) falls fast to 292 LSB, then to 230
// at 408, 192 at 409 and 3 LSB a sample to 150 at 423. Bit 5 stuck at 0 from 410 to 420 takes 32 off 189 to 162,
// so 192 falls to 157 and 130 rises to 159, each step between 24 and 40 with bit 5 at 0 from the fall to the
// rise. From 192, where bit 5 last changes, the lane spans 62 LSB, so only the sawtooth makes the event STUCK.
void stuck_sawtooth(bool enabled) {
    std::vector<int> clean;
    for (int k = 0; k < 6; k++)
        clean.push_back(150 + int(std::lround(600 * std::pow(0.75, k))));
    for (int x : {240, 235, 230})
        clean.push_back(x);
    for (int x = 192; x >= 150; x -= 3)
        clean.push_back(x);
    std::vector<int> stuck = clean;
    for (int& x : stuck)
        if (x >= 160 && x < 192) x -= 32;
    judge_fold(enabled ? "stuck_sawtooth" : "stuck_sawtooth_off", enabled, 150, stuck, clean, inside_rules(enabled));
}

// The sawtooth on a steeper tail, on a lane at 150 LSB: the tail falls 12 LSB a sample through 262 to 150, and
// bit 5 stuck at 0 takes 32 off 250, 238 and 226. The fall 262 to 218 is 44 and the rise 194 to 214 is 20, both
// between 16 and 48 with bit 5 at 0 from the fall to the rise, and neither is a sudden fall or a spike.
void stuck_sawtooth_steep(bool enabled) {
    const std::vector<int> clean = {750, 600, 488, 403, 340, 298, 274, 262, 250, 238, 226,
                                    214, 202, 190, 178, 168, 160, 155, 152, 151, 150};
    std::vector<int> stuck = clean;
    for (int& x : stuck)
        if (x >= 224 && x < 256) x -= 32;
    judge_fold(enabled ? "stuck_sawtooth_steep" : "stuck_sawtooth_steep_off", enabled, 150, stuck, clean,
               inside_rules(enabled));
}

// The flat-top example on a lane at 149 LSB: bit 10 sticks at 1 at 400 and the lane reads about 1,172 for 20
// samples, which arms the event. A 2,123 LSB gamma starts under the shelf at 419.75 and is already over 1,024 when
// the bit comes free at 420, so the lane never falls by the bit's weight. The same gamma alone is not STUCK. With
// bit 9 instead the shelf stands 512 LSB high, under sixteen times PU_THR, so the flat top misses it, but 403 to
// 407 stay within 11 LSB of each other after a step from the lane, and the shelf rule sees it.
void stuck_flat_top(bool enabled, int bit = 10) {
    const std::vector<int> shelf = {1173, 1178, 1174, 1181, 1171, 1174, 1172, 1172, 1170, 1176,
                                    1170, 1168, 1175, 1168, 1171, 1169, 1175, 1172, 1172, 1170};
    std::vector<int> tail = {1473, 1455, 1291, 1110, 958, 827, 722, 634, 563, 508, 459, 419,
                             382,  357,  329,  311,  294, 283, 273, 261, 256, 243};
    while (tail.back() > 152)
        tail.push_back(149 + (tail.back() - 149) * 9 / 10);
    std::vector<int> stuck = shelf, clean(shelf.size(), 149);
    for (int& x : stuck)
        x -= 1024 - (1 << bit);
    stuck.push_back(690 | 1 << bit);
    clean.push_back(690);
    stuck.insert(stuck.end(), tail.begin(), tail.end());
    clean.insert(clean.end(), tail.begin(), tail.end());
    const char* name = bit == 10 ? (enabled ? "stuck_flat_top" : "stuck_flat_top_off")
                                 : (enabled ? "stuck_flat_top_low" : "stuck_flat_top_low_off");
    judge_fold(name, enabled, 149, stuck, clean, inside_rules(enabled));
}

// Lanes that repeat four samples, so that a baseline of 16 samples holds their mean (120, 142, 150, 151 and 164 LSB)
// exactly
const std::vector<int> lane120 = {120, 122, 119, 119};
const std::vector<int> lane142 = {141, 143, 142, 142};
const std::vector<int> lane150 = {150, 152, 149, 149};
const std::vector<int> lane151 = {151, 153, 150, 150};
const std::vector<int> lane164 = {164, 166, 163, 163};

// A pulse at 400 over the lane that falls by ratio a sample
std::vector<int> decay(const std::vector<int>& lane, int height, double ratio, int count) {
    std::vector<int> x;
    for (int k = 0; k < count; k++)
        x.push_back(lane[size_t((400 + k) % 4)] + int(std::lround(height * std::pow(ratio, k))));
    return x;
}

// Channel 0 with PU_THR 40 and the total gate [start, end] reads sample(n) at index n, and hook(model, n) runs before
// each step. Its one event triggers at t. With the inside rules it is STUCK exactly when stuck says, and without them
// never, so that no range, fold or hold rule decides the case.
void judge_lane(const char* name, bool stuck, int64_t t, const std::function<int(int64_t)>& sample, int start, int end,
                const std::function<void(BlockModel&, int64_t)>& hook = nullptr) {
    for (bool enabled : {true, false}) {
        BlockModel model(inside_rules(enabled));
        load_leaf_bank(model);
        configure(model, 0, 0, 40, 0);
        model.apb_write(channel_address(0, 0x10), gate(start, end));
        model.apb_write(0x00C, 1);
        while (model.index() < 700) {
            const int64_t n = model.index();
            if (n == 200) model.apb_write(0x008, 1);
            if (hook) hook(model, n);
            step(model, {sample(n)});
        }
        const std::vector<Event> events = model.events();
        expect(events.size() == 1 && events[0].t == t, name, "one event at the worked-out trigger");
        const bool flagged = events.size() == 1 && ((events[0].reasons >> kStuck) & 1);
        expect(flagged == (enabled && stuck), name, enabled ? "STUCK as worked out" : "not STUCK without the rules");
    }
}

// The lane, and the samples from index from on
void judge_inside(const char* name, bool stuck, int64_t t, const std::vector<int>& lane, int64_t from,
                  const std::vector<int>& samples, int start = -8, int end = 30) {
    const auto sample = [&lane, from, &samples](int64_t n) {
        return n >= from && n - from < int64_t(samples.size()) ? samples[size_t(n - from)] : lane[size_t(n % 4)];
    };
    judge_lane(name, stuck, t, sample, start, end);
}

// A shelf from 400 on the lane at 150 LSB arms an event at t = 403, as a high bit stuck at 1 would. 400 to 407 read
// 191, 195, 192, 198, 191, 200, 193 and 196, within 9 LSB of each other and at least 41 LSB over the baseline, after
// 399 on the lane, so the shelf rule fires. With 190 at 406, exactly 40 LSB over it, or with 211 at 405, a range of
// exactly 20, it does not.
void shelf_step() {
    const int level[12] = {191, 195, 192, 198, 191, 200, 193, 196, 194, 199, 192, 197};
    std::vector<int> shelf;
    for (int k = 0; k < 72; k++)
        shelf.push_back(level[k % 12]);
    judge_inside("shelf", true, 403, lane150, 400, shelf);

    std::vector<int> low = shelf;
    low[6] = 190;
    judge_inside("shelf_level", false, 403, lane150, 400, low);

    std::vector<int> wide = shelf;
    wide[5] = 211;
    judge_inside("shelf_range", false, 403, lane150, 400, wide);
}

// The lane at 150 LSB reads about 11 LSB higher at 392 to 399, as when a bit stuck at 1 comes free under the pulse at
// 400 (t = 403). 395 to 398 read 165, 159, 159 and 161, 644 against 600 for the baseline, a mean more than 10 LSB over
// it, and the offset start fires. 163, 159, 160 and 158 sum to 640 and do not, while 135, 141, 141 and 139 (556) fire
// from below. A gate from -5 leaves 398 alone, 11 LSB over the baseline, which fires, and one from -4 no sample. In
// each case 396 to 398 stand less than 30 LSB off the baseline in all, so the offset before the pulse stays out.
void offset_start() {
    const std::vector<int> pulse = decay(lane150, 440, 0.75, 40);
    auto raised = [&pulse](std::vector<int> before) {
        before.insert(before.end(), pulse.begin(), pulse.end());
        return before;
    };
    const std::vector<int> over = raised({161, 163, 160, 165, 159, 159, 161, 162});
    judge_inside("offset_start", true, 403, lane150, 392, over);
    judge_inside("offset_start_mean", false, 403, lane150, 392, raised({161, 163, 160, 163, 159, 160, 158, 162}));
    judge_inside("offset_start_low", true, 403, lane150, 392, raised({140, 138, 139, 135, 141, 141, 139, 141}));
    judge_inside("offset_start_one", true, 403, lane150, 392, over, -5);
    judge_inside("offset_start_none", false, 403, lane150, 392, over, -4);
}

// On the lane at 150 LSB a pulse at 400 (t = 403) decays onto a level 52 LSB higher by 421, which drops to 176 LSB at
// 429. 421 to 428 read 204, 202, 203 and 202 twice and 429 to 432 read 176, 178, 175 and 177, so the fall of 26
// between the flats fires, and 177 at 429 (a fall of 25) does not. The lower flat stays 25 LSB or more over the
// baseline, which keeps the fall to the baseline and the rule below the baseline out. A drop at 425 after 417 to 420
// at 226 LSB has only four flat samples before it and does not fire. The drop at 430 has its second flat end at t + 30
// and fires, and at 431 that flat would end past the span, so it does not. The drop at 429 also meets the odd fall,
// whose last step at 433 the drop at 430 pushes past the span.
void fall_between_flats() {
    auto dropped = [](int64_t at, int first_after) {
        const int before[4] = {204, 202, 203, 202};
        const int after[4] = {first_after, 178, 175, 177};
        std::vector<int> x = decay(lane150, 440, 0.75, 21);
        for (int& level : x)
            level += 52;
        for (int64_t n = 421; n < at; n++)
            x.push_back(before[(n - 421) % 4]);
        for (int64_t n = at; n < 470; n++)
            x.push_back(after[(n - at) % 4]);
        return x;
    };
    judge_inside("fall_between_flats", true, 403, lane150, 400, dropped(429, 176));
    judge_inside("fall_between_flats_small", false, 403, lane150, 400, dropped(429, 177));
    std::vector<int> four = dropped(425, 176);
    for (int k = 17; k < 21; k++)
        four[size_t(k)] = 226;
    judge_inside("fall_between_flats_four", false, 403, lane150, 400, four);
    judge_inside("fall_between_flats_last", true, 403, lane150, 400, dropped(430, 176));
    judge_inside("fall_between_flats_past", false, 403, lane150, 400, dropped(431, 176));
}

// On the lane at 164 LSB a pulse at 400 (t = 403) has decayed by 420. 422 to 425 read 165, 172, 168 and 169 and the
// four samples after the middle read 166, 170, 163 and 167, flats between 163 and 172 LSB. 188 at 426 exceeds them all
// by 16 and fires, and 187 does not. Two middle samples of 188 and 189 fire, as do 147 and 146, 16 and 17 below the
// lowest, but 147 and 188 do not, because one lies below the flats and the other above.
//
// From three middle samples on, the largest of the four after must not exceed the largest of the four before, 172.
// 190, 191 and 190 fire with 166, 172, 163 and 167 after them and do not with 173 in place of 172. Eight middle
// samples fire and nine do not, with the total gate taken to t + 60 so that the four after lie in the span. The
// largest of the four after counts only for samples above and for three or more: 147, 146 and 147 below, and 190
// and 190 as two middle samples, fire with 173 after them.
void spike_between_flats() {
    const std::vector<int> after = {166, 170, 163, 167};
    const std::vector<int> higher = {166, 173, 163, 167};
    auto spiked = [](const std::vector<int>& middle, const std::vector<int>& four) {
        std::vector<int> x = decay(lane164, 440, 0.75, 22);
        x.insert(x.end(), {165, 172, 168, 169});
        x.insert(x.end(), middle.begin(), middle.end());
        x.insert(x.end(), four.begin(), four.end());
        return x;
    };
    judge_inside("spike_between_flats", true, 403, lane164, 400, spiked({188}, after));
    judge_inside("spike_between_flats_small", false, 403, lane164, 400, spiked({187}, after));
    judge_inside("spike_between_flats_two", true, 403, lane164, 400, spiked({188, 189}, after));
    judge_inside("spike_between_flats_two_low", true, 403, lane164, 400, spiked({147, 146}, after));
    judge_inside("spike_between_flats_two_apart", false, 403, lane164, 400, spiked({147, 188}, after));

    judge_inside("spike_between_flats_three", true, 403, lane164, 400, spiked({190, 191, 190}, {166, 172, 163, 167}));
    judge_inside("spike_between_flats_three_higher", false, 403, lane164, 400, spiked({190, 191, 190}, higher));
    const std::vector<int> eight = {190, 191, 190, 192, 190, 191, 190, 190};
    std::vector<int> nine = eight;
    nine.push_back(191);
    judge_inside("spike_between_flats_eight", true, 403, lane164, 400, spiked(eight, after), -8, 60);
    judge_inside("spike_between_flats_nine", false, 403, lane164, 400, spiked(nine, after), -8, 60);
    judge_inside("spike_between_flats_three_low", true, 403, lane164, 400, spiked({147, 146, 147}, higher));
    judge_inside("spike_between_flats_two_higher", true, 403, lane164, 400, spiked({190, 190}, higher));
}

// The example of the section: bit 5 sticks at 1 from t + 87 to t + 128 under a neutron's tail on the lane at 151 LSB.
// The neutron at 400 (t = 403) is 1,500 LSB that decays over 5 samples and 385 LSB that decays over 40, and 486 to
// 497 (t + 83 to t + 94) read 198, 204, 192 and 196, then 230, 228, 224 and 227, then 190, 185, 187 and 181. With
// the total gate to t + 94 both fours are flat, each lifted sample exceeds 204 by more than 15 LSB, and the four
// after reach no higher than 204, so the event is STUCK. It stays STUCK with 204, 194, 196 and 190 after the lifted
// four, and with 205 in place of 204 it is not.
void spike_between_flats_example() {
    auto neutron = [](const std::vector<int>& four) {
        std::vector<int> x;
        for (int k = 0; k < 86; k++)
            x.push_back(lane151[size_t((400 + k) % 4)] +
                        int(std::lround(1500 * std::exp(-k / 5.0) + 385 * std::exp(-k / 40.0))));
        x.insert(x.end(), {198, 204, 192, 196, 230, 228, 224, 227});
        x.insert(x.end(), four.begin(), four.end());
        for (int k = 98; k < 160; k++) {
            const int level = lane151[size_t((400 + k) % 4)] + int(std::lround(385 * std::exp(-k / 40.0)));
            x.push_back(k <= 131 ? level | 32 : level);
        }
        return x;
    };
    judge_inside("spike_between_flats_example", true, 403, lane151, 400, neutron({190, 185, 187, 181}), -8, 94);
    judge_inside("spike_between_flats_example_level", true, 403, lane151, 400, neutron({204, 194, 196, 190}), -8, 94);
    judge_inside("spike_between_flats_example_higher", false, 403, lane151, 400, neutron({205, 194, 196, 190}), -8,
                 94);
}

// A pulse at 400 over the lane at 164 LSB with one sample moved by lift
std::vector<int> lifted(int height, double ratio, int64_t at, int lift) {
    std::vector<int> x = decay(lane164, height, ratio, 60);
    x[size_t(at - 400)] += lift;
    return x;
}

// A 440 LSB pulse at 400 (t = 403) on the lane at 164 LSB falls by a tenth a sample and reads 519, 484 and 453 at
// 402 to 404. Lifting 403 by 23 gives x[402] + x[404] - 2*x[403] = -42 at p + 3 and fires, and by 22 gives -40 and
// does not. A lift of 30 at 402 (p + 2) does not count. Late in the window the fall must stay steep, or the lifted
// sample sits between two flats, so a 1,500 LSB pulse that falls by 8% a sample is used there. It reads 529, 497, 471
// and 447 at 417 to 420, and 25 on 418 (p + 18) gives -44 and fires, while 25 on 419 (p + 19) does not count.
void concave_fall() {
    judge_inside("concave_fall", true, 403, lane164, 400, lifted(440, 0.9, 403, 23));
    judge_inside("concave_fall_small", false, 403, lane164, 400, lifted(440, 0.9, 403, 22));
    judge_inside("concave_fall_early", false, 403, lane164, 400, lifted(440, 0.9, 402, 30));
    judge_inside("concave_fall_last", true, 403, lane164, 400, lifted(1500, 0.92, 418, 25));
    judge_inside("concave_fall_late", false, 403, lane164, 400, lifted(1500, 0.92, 419, 25));
}

// The example of the section: bit 5 sticks at 1 from t - 13 to t + 6 on the lane at 120 LSB, whose level has the bit
// set, under a gamma pulse at 400 whose largest sample is at 402 (t - 1). Its true samples 320, 640, 780, 760, 730,
// 669, 584, 510, 454 and 404 at 400 to 409 gain 32 wherever bit 5 is clear, so 405 to 409 (t + 2 to t + 6) read 701,
// 616, 510, 486 and 436, and the fourth difference of -211 at t + 4 fires. With 604 at 406 and 438 at 409 it is -161
// and fires, and with 439 at 409 it is -160 and does not. The second differences stay above -40 in every case.
void kink_example() {
    auto gamma = [](int at406, int at409) {
        std::vector<int> x = {320, 640, 780, 760, 730, 669, 584, 510, 454, 404};
        for (int k = 1; k <= 30; k++)
            x.push_back(120 + int(std::lround(284 * std::pow(0.85, k))));
        for (size_t k = 0; k < 10; k++)
            x[k] |= 32;
        if (at406) x[6] = at406;
        if (at409) x[9] = at409;
        return x;
    };
    judge_inside("kink_example", true, 403, lane120, 400, gamma(0, 0));
    judge_inside("kink_example_edge", true, 403, lane120, 400, gamma(604, 438));
    judge_inside("kink_example_small", false, 403, lane120, 400, gamma(604, 439));
}

// The rise side of the kink and the ends of its window. A 1,500 LSB pulse at 400 (t = 403) on the lane at 164 LSB
// falls by 15% a sample, and 947 at 404 is lifted by 28 to 975 while 729 at 406 drops by 1 to 728. The fourth
// difference at 404 is then 161 and fires, and with 727 at 406 it is 160 and does not. The second difference at 404
// is -34, so the concave fall stays out. On the pulse of concave_fall that falls by 8% a sample, 30 LSB taken off 418
// (p + 18) gives -192 there and fires, and taken off 419 (p + 19) it moves the window's fourth differences by 120 at
// most, so nothing fires.
void kink_in_fall() {
    std::vector<int> rise = lifted(1500, 0.85, 404, 28);
    rise[6] -= 1;
    judge_inside("kink_in_fall", true, 403, lane164, 400, rise);
    rise[6] -= 1;
    judge_inside("kink_in_fall_small", false, 403, lane164, 400, rise);
    judge_inside("kink_in_fall_last", true, 403, lane164, 400, lifted(1500, 0.92, 418, -30));
    judge_inside("kink_in_fall_late", false, 403, lane164, 400, lifted(1500, 0.92, 419, -30));
}

// The example of the section: bit 7 sticks at 0 from t - 38 to t - 6 on the lane at 142 LSB, while the baseline stands
// at 143.3 LSB (9,172 in 14.6) from a lane that read 143 and 144 until 300. A commit at 300 with BL_LOG2 10 restarts the
// restorer, so no new baseline comes before the span. 395 to 397 read 14, 13 and 15 before a gamma pulse at 400
// (t = 403), more than 25 LSB below the baseline, which fires. A quiet lane that dips by 8 LSB a sample from 422 to a
// bottom at 427 and back shows the boundary: 124, 26 LSB below the baseline, fires and 125 does not. The dip's steps
// stay under 25 LSB and no sample of it stands 15 LSB off two flat fours.
void below_baseline() {
    static const int early[16] = {143, 144, 143, 144, 143, 143, 144, 143, 143, 144, 143, 143, 143, 144, 143, 143};
    auto sunk = [](int64_t n) {
        if (n < 300) return early[n % 16];
        const int lane = lane142[size_t(n % 4)];
        if (n >= 400 && n < 440) return lane + int(std::lround(440 * std::pow(0.75, double(n - 400))));
        return n >= 365 && n <= 397 ? lane & ~128 : lane;
    };
    auto slow_restorer = [](BlockModel& model, int64_t n) {
        if (n != 300) return;
        model.apb_write(channel_address(0, 0x00), 1u | 10u << 4);
        model.apb_write(0x00C, 1);
    };
    judge_lane("below_baseline_example", true, 403, sunk, -8, 30, slow_restorer);

    auto dip = [](int bottom) {
        std::vector<int> x = decay(lane150, 440, 0.75, 22);
        x.insert(x.end(), {150, 149, 142, 134, 126, bottom, 126, 134, 142, 149, 150});
        return x;
    };
    judge_inside("below_baseline", true, 403, lane150, 400, dip(124));
    judge_inside("below_baseline_level", false, 403, lane150, 400, dip(125));
}

// A pulse at 400 (t = 403) on the lane at 150 LSB falls fast to 78 LSB over the lane at 406 and glides down by 3 LSB
// a sample to 45 LSB at 417. At 418 it drops by 26 onto 19 LSB over the baseline and glides on, which fires. A fall of
// 25 from 44 LSB and a fall of 26 onto 20 LSB do not. The glide keeps the eight samples before the drop from being
// flat, and with steps of 3 LSB around it the odd fall would need a drop of 29.
void fall_to_baseline() {
    auto glide = [](int before, int onto) {
        std::vector<int> excess = {440, 330, 248, 186, 139, 104, 78};
        while (excess.size() < 17)
            excess.push_back(excess.back() - 3);
        excess.push_back(before);
        for (int k = 0; k < 7; k++)
            excess.push_back(onto - 3 * k);
        std::vector<int> x;
        for (int level : excess)
            x.push_back(150 + level);
        return x;
    };
    judge_inside("fall_to_baseline", true, 403, lane150, 400, glide(45, 19));
    judge_inside("fall_to_baseline_small", false, 403, lane150, 400, glide(44, 19));
    judge_inside("fall_to_baseline_level", false, 403, lane150, 400, glide(46, 20));
}

// A pulse at 400 (t = 403) on the lane at 150 LSB falls by 30% a sample, and from 418 on the lane reads 30 LSB higher,
// as when a bit sticks at 1 after the pulse. 410 to 417 stay within 10 LSB, 418 to 433 repeat the lifted lane, and the
// rise of 26 from 153 to 179 fires. With the lane 29 LSB higher the rise is 25 and does not, and a step at 419 leaves
// the sixteenth lifted sample at t + 31, past the span. The lifted lane stays under the shelf's 40 LSB.
void rise_between_flats() {
    auto stepped = [](int64_t at, int lift) {
        std::vector<int> x = decay(lane150, 440, 0.7, int(at - 400));
        for (int64_t n = at; n < 470; n++)
            x.push_back(lane150[size_t(n % 4)] + lift);
        return x;
    };
    judge_inside("rise_between_flats", true, 403, lane150, 400, stepped(418, 30));
    judge_inside("rise_between_flats_small", false, 403, lane150, 400, stepped(418, 29));
    judge_inside("rise_between_flats_past", false, 403, lane150, 400, stepped(419, 30));
}

// A pulse at 400 (t = 403) on the lane at 150 LSB falls to 340 LSB at 404 and glides down by 4 LSB a sample. At 425
// the glide steps down by 30 and carries on, as when a bit comes free on a sloping tail. 8 * -30 = -240 lies below
// the sum of the eight steps around it, -32, less 200, so it fires, and a step of 29 does not. A step of 35 with a
// second step of 23 at 429 leaves those eight steps a range of 19 and fires, and with 24 the range of 20 does not.
void odd_fall() {
    auto glide = [](int step, int later) {
        std::vector<int> x = {750, 600, 488, 403, 340};
        for (int64_t n = 405; n < 434; n++)
            x.push_back(x.back() - 4 + (n == 425 ? step + 4 : 0) + (n == 429 ? later + 4 : 0));
        return x;
    };
    judge_inside("odd_fall", true, 403, lane150, 400, glide(-30, -4));
    judge_inside("odd_fall_small", false, 403, lane150, 400, glide(-29, -4));
    judge_inside("odd_fall_range", true, 403, lane150, 400, glide(-35, -23));
    judge_inside("odd_fall_range_wide", false, 403, lane150, 400, glide(-35, -24));
}

// The lane at 150 LSB reads 166, 165 and 165 at 396 to 398 (t - 7 to t - 5) before a pulse at 400 (t = 403), 46 LSB
// over the baseline in all, which fires. 166, 165 and 164 (45 LSB) do not, 134, 135 and 135 (-46 LSB) fire from below
// and 134, 135 and 136 do not. 395 (t - 8) stands 21 LSB from the far side of the three, so the four samples of the
// offset start are not flat and it stays out. With 130 at 395 the three still fire. 176, 160 and 160 fire as well, but a
// gate from -6 leaves t - 7 outside the span, so the rule does not fire, and the two left, 10 LSB over the baseline
// each, keep the offset start out.
void offset_before_pulse() {
    auto shifted = [](std::vector<int> three, int before) {
        std::vector<int> x = {150, 152, 149, before};
        x.insert(x.end(), three.begin(), three.end());
        x.push_back(149);
        const std::vector<int> pulse = decay(lane150, 440, 0.75, 40);
        x.insert(x.end(), pulse.begin(), pulse.end());
        return x;
    };
    judge_inside("offset_before_pulse", true, 403, lane150, 392, shifted({166, 165, 165}, 145));
    judge_inside("offset_before_pulse_small", false, 403, lane150, 392, shifted({166, 165, 164}, 145));
    judge_inside("offset_before_pulse_low", true, 403, lane150, 392, shifted({134, 135, 135}, 155));
    judge_inside("offset_before_pulse_low_small", false, 403, lane150, 392, shifted({134, 135, 136}, 155));
    judge_inside("offset_before_pulse_three", true, 403, lane150, 392, shifted({166, 165, 165}, 130));
    judge_inside("offset_before_pulse_sloped", true, 403, lane150, 392, shifted({176, 160, 160}, 145));
    judge_inside("offset_before_pulse_span", false, 403, lane150, 392, shifted({176, 160, 160}, 145), -6);
}

// A pulse at 400 (t = 403) on the lane at 150 LSB falls 9 LSB a sample from 330 at 406. Bit 5 stuck at 1 lifts the
// four samples after 294 at 410 by 32, so the lane rises by 23 to 317 and falls by 41 from 290 to 249 at 415, with
// bit 5 set throughout. The rise comes first and turns the signal back up from 295 at 409, 144 LSB over the
// baseline, so the sawtooth fires. With 294 at 409 the rise does not turn the signal back up and nothing fires.
void sawtooth_rise_first() {
    std::vector<int> tail = {750, 620, 520, 445, 390, 350, 330, 321, 303, 295, 294, 317, 308,
                             299, 290, 249, 240, 231, 222, 213, 204, 195, 186, 177, 168, 159};
    judge_inside("sawtooth_rise_first", true, 403, lane150, 400, tail);
    tail[9] = 294;
    judge_inside("sawtooth_rise_first_level", false, 403, lane150, 400, tail);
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
    load_leaf_bank(model);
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

// The lane of the hold-window cases: 96 to 107 LSB of noise and a 200 LSB pulse at 300, with RUN set
// at 200
int noisy_lane(BlockModel& model, uint32_t& noise) {
    const int n = int(model.index());
    if (n == 200) model.apb_write(0x008, 1);
    noise = noise * 1103515245u + 12345u;
    const int pulse = n >= 300 ? int(std::lround(200.0 * std::exp(-(n - 300) / 10.0))) : 0;
    return 96 + int((noise >> 16) % 12) + pulse;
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
    load_leaf_bank(model);
    for (int c = 0; c < 3; c++) {
        configure(model, c, 0, 0, 0);
        model.apb_write(channel_address(c, 0x3C), uint32_t(c == 2 ? 2 : 3) << 24);
    }
    model.apb_write(0x00C, 1);

    uint32_t noise = 12345;
    while (model.index() < 700) {
        const int clean = noisy_lane(model, noise);
        const int stuck = model.index() >= 331 ? clean & ~4 : clean;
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
    load_leaf_bank(model);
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
    load_leaf_bank(model);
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


// Decay by 39/40 a sample from a first value at index from
int decayed(int first, int64_t from, int64_t n) {
    int value = first;
    for (int64_t k = from; k < n; k++)
        value = value * 39 / 40;
    return value;
}

constexpr int kNoTails[3] = {-1, -1, -1};

// Channel set for the recovery cases: total gate [-8, 199] and the given tail gates, PU_THR 40 and the
// CFD of configure(), so that a pulse arming at 997 triggers at t = 1000 and the event ends at 1264
struct Recovery {
    bool on = true;
    int cut_back = 2;
    int fit_log2 = 3;
    int minimum = 30;
    int margin = 10;
    uint32_t fit01 = 58563u | 57117u << 16;
    uint32_t fit23 = 55707u | 60801u << 16;
    int check_margin = 0;
    uint32_t decay32 = 29447;
};

void configure_recovery(BlockModel& model, int channel, const Recovery& r, const int tail[3], uint32_t peak,
                        int shift_limit) {
    configure(model, channel, 0, 40, 0);
    model.apb_write(channel_address(channel, 0x10), gate(-8, 199));
    model.apb_write(channel_address(channel, 0x14), gate(-8, 12));
    for (int g = 0; g < 3; g++)
        model.apb_write(channel_address(channel, 0x18 + 4u * uint32_t(g)), tail[g] < 0 ? 0u : gate(tail[g], tail[g]));
    model.apb_write(channel_address(channel, 0x24), peak);
    model.apb_write(channel_address(channel, 0x28), 100);
    model.apb_write(channel_address(channel, 0x38), uint32_t(shift_limit));
    const uint32_t word = uint32_t(r.on) | uint32_t(r.cut_back) << 4 | uint32_t(r.fit_log2) << 8 |
                          uint32_t(r.minimum) << 16;
    expect(model.apb_write(channel_address(channel, 0x40), word), "recovery", "CH_RECOVER accepted");
    model.apb_write(channel_address(channel, 0x44), uint32_t(r.margin));
    model.apb_write(channel_address(channel, 0x48), r.fit01);
    model.apb_write(channel_address(channel, 0x4C), r.fit23);
    model.apb_write(channel_address(channel, 0x50), uint32_t(r.check_margin) | r.decay32 << 16);
}

std::vector<Event> by_channel(const BlockModel& model, int channels) {
    std::vector<Event> first(static_cast<size_t>(channels));
    std::vector<bool> seen(static_cast<size_t>(channels), false);
    for (const Event& event : model.events())
        if (event.channel < channels && !seen[size_t(event.channel)]) {
            first[size_t(event.channel)] = event;
            seen[size_t(event.channel)] = true;
        }
    return first;
}

// Fractions and refusals of the recovery registers
void recovery_registers() {
    const char* name = "recovery_registers";
    const RecoveryFit fit = recovery_fit(40.0, 3);
    expect(fit.fraction[0] == 58563 && fit.fraction[1] == 57117 && fit.fraction[2] == 55707 && fit.decay3 == 60801,
           name, "a 40-sample decay with FIT_LOG2 3 gives 58563, 57117, 55707 and 60801");
    expect(fit.decay32 == 29447 && recovery_fit(40.0, 4).decay32 == 29447, name, "R32 of a 40-sample decay is 29447");
    expect(recovery_fit(1000.0, 0).decay32 == 63472 && recovery_fit(1e9, 0).decay32 == 65535, name,
           "R32 of a 1000-sample decay is 63472, and clamped to 65535");

    BlockModel model;

    load_leaf_bank(model);
    for (int word = 16; word < kConfigWords; word++)
        expect(model.channel(3).shadow[word] == 0, name, "recovery words 0 after reset");
    expect(model.apb_write(channel_address(3, 0x40), 0x0000'0401u), name, "FIT_LOG2 4 accepted");
    expect(!model.apb_write(channel_address(3, 0x40), 0x0000'0501u), name, "FIT_LOG2 5 refused");
    expect(!model.apb_write(channel_address(3, 0x40), 0xFFFF'FFFFu), name, "FIT_LOG2 7 refused");
    expect(model.channel(3).shadow[16] == 0x0000'0401u, name, "a refused word leaves the shadow");
    expect(model.apb_write(channel_address(3, 0x44), 0xFFFF'FFFFu) && model.apb_write(channel_address(3, 0x4C), 1u),
           name, "margin and fractions accepted");
    expect(model.channel(3).config.check_margin == 0, name, "decay test off after reset");
    expect(model.apb_write(channel_address(3, 0x50), 0xFFFF'FFFFu) && model.channel(3).shadow[20] == 0xFFFF'FFFFu,
           name, "CH_RECOVER_CHECK accepted into the shadow");
    expect(!model.channel(3).config.recover && model.channel(3).config.check_margin == 0, name,
           "the shadow waits for a commit");
    model.apb_write(0x00C, 1);
    LaneSample lanes[kNumChannels] = {};
    model.step(lanes);
    const ChannelConfig& config = model.channel(3).config;
    expect(config.recover && config.fit_log2 == 4 && config.recover_margin == 0x3FFF && config.decay3 == 0 &&
               config.fraction[2] == 1,
           name, "the commit takes the recovery words");
    expect(config.check_margin == 0x3FFF && config.decay32 == 0xFFFF, name, "the commit takes CH_RECOVER_CHECK");
}

// The prediction of the decay test: K = 16000 (250 LSB) and R32 = 29447 give floor(7189.27) = 7189,
// -16000 gives floor(-7189.27) = -7190, and K = -1920 with R32 65535 gives floor(-1919.97) = -1920
void recovery_prediction() {
    const char* name = "recovery_prediction";
    expect(predicted_level(16000, 29447) == 7189, name, "K of 250 LSB predicts 7189");
    expect(predicted_level(-16000, 29447) == -7190, name, "K of -250 LSB predicts -7190");
    expect(predicted_level(-1920, 65535) == -1920 && predicted_level(-1920, 29447) == -863, name,
           "K of -30 LSB predicts -1920 with R32 65535 and -863 with 29447");
    expect(predicted_level(16000, 0) == 0 && predicted_level(0, 65535) == 0, name, "R32 or K of 0 predicts 0");
}

// The recursion with a negative level: A = -1000 and F = 40000, 30000, 20000 with R3 = 50000 give
// z = floor(-610.35), floor(-457.76), floor(-305.18), then floor(-611 * 50000 / 65536) = floor(-466.16)
// and so on
void recovery_recursion() {
    const uint32_t fraction[3] = {40000, 30000, 20000};
    const std::vector<int32_t> z = substitute_stream(-1000, fraction, 50000, 7);
    const std::vector<int32_t> want = {-611, -458, -306, -467, -350, -234, -357};
    expect(z == want, "recovery_recursion", "z of A = -1000 rounds towards minus infinity");
    const std::vector<int32_t> up = substitute_stream(1000, fraction, 50000, 4);
    expect(up == std::vector<int32_t>({610, 457, 305, 465}), "recovery_recursion", "z of A = 1000 rounds down");
}

// The example of section Pile-up recovery. A 1420 LSB pulse arms at 997 (t = 1000, peak at 999) and
// decays by 39/40 a sample to 124 LSB at 1088; its tail reads 120, 117, 114, 112, 109, 107, 105 and
// 103 LSB at 1089 to 1096, then 104, 110 and 125, and a second pulse stands at 143 LSB, 40 above the
// lowest level, at n = 1100. It continues from 900 LSB at 1101, and a third pulse adds 300 LSB at
// 1150. With CUT_BACK 2 the cut is c = 1098, the level A = 8 * 871 = 6968 over 1090 to 1097, the
// reference m = 64 * 103 = 6592, and A <= m + 64 * 6 but not m + 64 * 5. z from the fractions of a
// 40-sample decay reads 6226, 6072, 5922, 5776 from 1098. PEAK_WINDOW [90, 120] then finds 117 LSB at
// 1090, and 101 samples of the total gate reach TOT_THR 100. SHIFT_LIMIT is 1 LSB, which the second
// pulse's tail exceeds by far.
int example_lane(int64_t n) {
    static const int tail[] = {120, 117, 114, 112, 109, 107, 105, 103, 104, 110, 125, 143};
    if (n < 997) return 0;
    if (n < 1089) return decayed(1420, 997, n);
    if (n <= 1100) return tail[n - 1089];
    return decayed(900, 1101, n) + (n >= 1150 ? decayed(300, 1150, n) : 0);
}

void recovery_example() {
    const char* name = "recovery_example";
    BlockModel model;
    load_leaf_bank(model);
    const uint32_t peak = gate(90, 120);
    Recovery settings[10];
    settings[1].on = false;
    settings[2].minimum = 99;
    settings[3].minimum = 98;
    settings[4].margin = 5;
    settings[5].margin = 6;
    settings[8].on = false;
    for (int c = 0; c < 10; c++)
        configure_recovery(model, c, settings[c], kNoTails, peak, 64);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);

    // 6: invalid sample in the level window; 7 and 8: invalid at the cut and over-range after it; 9:
    // over-range in the level window
    run_lanes(model, 1600, [](int c, int64_t n) {
        LaneSample lane{int16_t(example_lane(n)), true, false};
        if ((c == 6 && n == 1097) || ((c == 7 || c == 8) && n == 1098)) lane.valid = false;
        if (((c == 7 || c == 8) && n == 1099) || (c == 9 && n == 1097)) lane.overrange = true;
        return lane;
    });

    int expected_count = 0;
    for (const Event& event : model.events())
        expected_count += event.channel < 10;
    expect(expected_count == 10, name, "one event a channel");
    const std::vector<Event> events = by_channel(model, 10);
    for (const Event& event : events)
        expect(event.t == 1000, name, "trigger at t = 1000");

    // The recovered event, field by field
    const Event& e = events[0];
    const RecoveryResult& r = e.recovery;
    expect(e.recovered() && r.edge == 1100 && r.peak == 999 && r.cut == 1098, name, "n = 1100, p = 999, c = 1098");
    expect(r.level == 6968 && r.reference == 6592, name, "A = 6968 and m = 6592");
    const int fractions[3] = {58563, 57117, 55707};
    std::vector<int64_t> z;
    for (int j = 0; j <= 101; j++) {
        const int64_t product = j < 3 ? int64_t(6968) * fractions[j] : z[size_t(j - 3)] * 60801;
        z.push_back(product >= 0 ? product / 65536 : -((-product + 65535) / 65536));
    }
    expect(z[0] == 6226 && z[1] == 6072 && z[2] == 5922 && z[3] == 5776, name, "z reads 6226, 6072, 5922, 5776");
    int64_t total = 0, tot = 0;
    for (int64_t j = 992; j < 1098; j++) {
        total += 64 * example_lane(j);
        tot += example_lane(j) >= 100;
    }
    for (int64_t value : z) {
        total += value;
        tot += value >= 6400;
    }
    expect(e.feature[0] == total && total == 3506234, name, "total of y to 1097 and z from 1098");
    expect(e.feature[7] == tot && tot == 101, name, "tot 101");
    expect(e.feature[5] == 64 * 117 && e.feature[6] == 0, name, "peak 117 LSB at 1090, rise 0");
    expect(e.reasons == 0 && e.shift == kShiftAbstain, name, "no reason, SHIFT abstains, the edge at 1150 ignored");
    uint32_t words[kRecordWords];
    e.encode(words, 0);
    expect(((words[7] >> 12) & 0xF) == 1, name, "record bit 236 set and 237 to 239 clear");

    // Each condition failing alone, and its boundary
    const Event& off = events[1];
    expect(!off.recovered() && off.recovery.verdict == kRecoverOff, name, "RECOVER clear");
    expect(off.reasons == (1u << kPileupIn | 1u << kShift) && off.shift > 64 && off.feature[5] == 64 * 900, name,
           "RECOVER clear: PU_IN, SHIFT and the features of y");
    off.encode(words, 0);
    expect(((words[7] >> 12) & 0xF) == 0, name, "record bit 236 clear");
    expect(events[2].recovery.verdict == kCutTooEarly && events[2].recovery.cut == 1098 &&
               events[2].reasons == (1u << kPileupIn | 1u << kShift),
           name, "cut one before RECOVER_MIN, and the later edge at 1150 starts no recovery");
    expect(events[3].recovered() && events[3].feature[0] == total, name, "cut at RECOVER_MIN");
    expect(events[4].recovery.verdict == kTailNotFalling && (events[4].reasons >> kPileupIn & 1), name,
           "margin one LSB too small");
    expect(events[5].recovered() && events[5].feature[0] == total, name, "margin just enough");
    expect(events[6].recovery.verdict == kInvalidInLevelWindow &&
               events[6].reasons == (1u << kGap | 1u << kPileupIn | 1u << kShift),
           name, "invalid sample in the level window");

    // GAP and OVERRANGE judged before the cut only
    expect(events[7].recovered() && events[7].reasons == 0 && events[7].feature[0] == total, name,
           "invalid at the cut and over-range after it ignored");
    expect(events[8].reasons == (1u << kGap | 1u << kOverrange | 1u << kPileupIn | 1u << kShift), name,
           "RECOVER clear: GAP and OVERRANGE");
    expect(events[9].recovered() && events[9].reasons == 1u << kOverrange, name, "over-range before the cut");
}

// A 1300 LSB pulse takes 2000 LSB pile-up at n = 1006, seven samples after its peak at 999 (1300,
// 1267, 1235, 1204, 1173, 1143, 1114, 1086, 1058 LSB from 997). With FIT_LOG2 2 and CUT_BACK 3 the
// level window 999 to 1002 holds the peak; with CUT_BACK 2 it starts at 1000 and the event is
// recovered, with A = 16 * 4634 = 74144 against m = 64 * 1058.
void recovery_peak_window() {
    const char* name = "recovery_peak_window";
    BlockModel model;
    load_leaf_bank(model);
    Recovery settings[2];
    for (int c = 0; c < 2; c++) {
        settings[c].fit_log2 = 2;
        settings[c].cut_back = 3 - c;
        settings[c].minimum = 0;
        settings[c].margin = 200;
        configure_recovery(model, c, settings[c], kNoTails, 0, 0);
    }
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);
    run_lanes(model, 1600, [](int, int64_t n) {
        const int x = n < 997 ? 0 : (n < 1006 ? decayed(1300, 997, n) : decayed(2000, 1006, n));
        return LaneSample{int16_t(x), true, false};
    });
    const std::vector<Event> events = by_channel(model, 2);
    expect(events[0].recovery.verdict == kPeakInLevelWindow && events[0].recovery.peak == 999 &&
               events[0].recovery.cut == 1003 && (events[0].reasons >> kPileupIn & 1),
           name, "peak at c - L");
    expect(events[1].recovered() && events[1].recovery.cut == 1004 && events[1].recovery.level == 74144 &&
               events[1].recovery.reference == 64 * 1058,
           name, "peak one before c - L");
}

// A lane at 200 LSB with a 290 LSB pulse from 997 to 1039, 87 LSB high there, which then falls by 16 LSB a
// sample until it meets the level given by later, run to 1600 with RUN set at 200, once the restorer has
// found the lane. The glide keeps every fall under PU_THR, so that no case meets the sudden-fall rule.
void run_low_lane(BlockModel& model, const std::function<int(int64_t)>& later) {
    model.apb_write(0x00C, 1);
    const auto lane = [&later](int, int64_t n) {
        const int glide = decayed(290, 997, 1039) - 16 * int(n - 1039);
        const int excess = n < 997 ? 0 : (n < 1040 ? decayed(290, 997, n) : std::max(later(n), glide));
        return LaneSample{int16_t(200 + excess), true, false};
    };
    run_lanes(model, 200, lane);
    model.apb_write(0x008, 1);
    run_lanes(model, 1600, lane);
}

// A lane at 200 LSB, a 290 LSB pulse arming at 997 (peak at 1003) that glides down to 170 LSB by
// 1047 and stands at 171 LSB at 1099, and a 300 LSB pulse from n = 1100. With CUT_BACK 0 the cut is 1100,
// m = 0, and the level is -1916 with FIT_LOG2 4 (15 samples of -1920 and one of -1856) and -1856 with
// FIT_LOG2 0. With F = 60000, 50000, 40000 and R3 = 30000, FIT_LOG2 4 gives z = floor(-1754.2) =
// -1755, floor(-1461.8) = -1462, then z[c + 3] = floor(-1755 * 30000 / 65536) = -804 and z[c + 6] =
// floor(-804 * 30000 / 65536) = -369; FIT_LOG2 0 gives -1700, -1417 and -357. The tail gates read
// single samples at c, c + 1 and c + 6, so the event is NEG_TAIL. Bit 9 is 0 on every sample, the
// range stays under 1,024, and only the rise 171 to 500 across the cut, from 30 LSB below the
// baseline, makes it stuck: the event without recovery is STUCK, the recovered ones are not. That holds without the
// rules for a bit that changes inside the span. With them the recovered events are STUCK too, because the level
// stands 30 LSB below the baseline from 1047 on, before the cut.
void recovery_negative_level(bool inside) {
    const char* name = inside ? "recovery_negative_level_inside" : "recovery_negative_level";
    BlockModel model(inside_rules(inside));
    load_leaf_bank(model);
    const int tails[3] = {100, 101, 106};
    Recovery settings[3];
    for (int c = 0; c < 3; c++) {
        settings[c].cut_back = 0;
        settings[c].minimum = 0;
        settings[c].margin = 0;
        settings[c].fit_log2 = c == 1 ? 0 : 4;
        settings[c].fit01 = 60000u | 50000u << 16;
        settings[c].fit23 = 40000u | 30000u << 16;
    }
    settings[2].on = false;
    for (int c = 0; c < 3; c++)
        configure_recovery(model, c, settings[c], tails, 0, 0);
    run_low_lane(model, [](int64_t n) { return n < 1100 ? (n == 1099 ? -29 : -30) : decayed(300, 1100, n); });
    const std::vector<Event> events = by_channel(model, 3);
    const Event& wide = events[0];
    const Event& single = events[1];
    expect(wide.t == 1000 && wide.recovered() && wide.recovery.cut == 1100 && wide.recovery.peak == 1003 &&
               wide.recovery.reference == 0 && wide.recovery.level == -1916,
           name, "FIT_LOG2 4: c = 1100, m = 0, A = -1916");
    expect(wide.feature[2] == -1755 && wide.feature[3] == -1462 && wide.feature[4] == -369, name,
           "FIT_LOG2 4: z reads -1755, -1462 and -369");
    expect(single.recovered() && single.recovery.level == -1856, name, "FIT_LOG2 0: A = y[c - 1] = -1856");
    expect(single.feature[2] == -1700 && single.feature[3] == -1417 && single.feature[4] == -357, name,
           "FIT_LOG2 0: z reads -1700, -1417 and -357");
    const uint32_t below = inside ? 1u << kStuck : 0u;
    expect(wide.reasons == (below | 1u << kNegativeTail) && single.reasons == (below | 1u << kNegativeTail), name,
           inside ? "recovered: NEG_TAIL, and STUCK by the level below the baseline"
                  : "recovered: NEG_TAIL only, the step pair across the cut not judged");
    expect(events[2].reasons == (1u << kStuck | 1u << kPileupIn), name, "RECOVER clear: STUCK by the rise and PU_IN");
}

// The lane and first pulse of recovery_negative_level, a level of 10 LSB under the baseline from
// 1046, and a flat 1100 LSB second pulse from n = 1195 to the end of the span. Bit 9 is 0 on every
// sample and bit 10 is set only from 1195, so only the higher-order rule makes bit 9 stuck, and only
// when the samples from the cut on are judged. The rise starts 10 LSB under the baseline, above half
// PU_THR, so the rise rule stays out of it.
void recovery_higher_bit() {
    const char* name = "recovery_higher_bit";
    BlockModel model;
    load_leaf_bank(model);
    Recovery settings[2];
    for (int c = 0; c < 2; c++) {
        settings[c].cut_back = 0;
        settings[c].minimum = 0;
        settings[c].fit_log2 = 2;
    }
    settings[1].on = false;
    for (int c = 0; c < 2; c++)
        configure_recovery(model, c, settings[c], kNoTails, 0, 0);
    run_low_lane(model, [](int64_t n) { return n < 1195 ? -10 : (n < 1260 ? 900 : 0); });
    const std::vector<Event> events = by_channel(model, 2);
    expect(events[0].recovered() && events[0].recovery.cut == 1195 && events[0].recovery.level == -640, name,
           "c = 1195, A = -640");
    expect(events[0].reasons == 0, name, "recovered: bit 10 from the cut on not judged");
    expect(events[1].reasons == (1u << kStuck | 1u << kPileupIn), name, "RECOVER clear: STUCK by bit 10 and PU_IN");
}

// The lane of stuck_hold (100 LSB, noise over 96 to 107) with the total gate at [-8, 199] and
// NOISE_BITS 3. A 200 LSB pulse at 300 triggers at t = 303, and a 300 LSB pulse at 400 gives the
// PU_IN edge, so with CUT_BACK 0 the cut is c = 400. Bit 2 sticks at 0 on channel 0 from c - 4 = 396.
// The span's own rules judge 295 to 399 only, where bit 2 still moves, but the hold windows that end
// after the cut keep it held while bit 3 moves, so the recovered event is STUCK. Channel 1 keeps bit
// 2 and is recovered without a reason.
void recovery_hold_window() {
    const char* name = "recovery_hold_window";
    BlockModel model;
    load_leaf_bank(model);
    Recovery settings;
    settings.cut_back = 0;
    settings.minimum = 0;
    for (int c = 0; c < 2; c++) {
        configure_recovery(model, c, settings, kNoTails, 0, 0);
        model.apb_write(channel_address(c, 0x3C), 3u << 24);
    }
    model.apb_write(0x00C, 1);

    uint32_t noise = 12345;
    while (model.index() < 900) {
        const int64_t n = model.index();
        const int second = n >= 400 ? int(std::lround(300.0 * std::exp(-double(n - 400) / 10.0))) : 0;
        const int clean = noisy_lane(model, noise) + second;
        step(model, {n >= 396 ? clean & ~4 : clean, clean});
    }
    const std::vector<Event> events = by_channel(model, 2);
    for (int c = 0; c < 2; c++)
        expect(events[size_t(c)].t == 303 && events[size_t(c)].recovered() && events[size_t(c)].recovery.cut == 400,
               name, "t = 303, recovered with c = 400");
    expect(events[0].reasons == 1u << kStuck, name, "bit 2 stuck at c - 4 seen by the hold windows");
    expect(events[1].reasons == 0, name, "the clean lane recovered without a reason");
}

// The lane of recovery_example with its check window 1058 to 1065 set to 254, 253, 252, 251, 249, 248,
// 247 and 246 LSB, so that K = 64 * 2000 / 8 = 16000 (250 LSB), the case of the section. A is still
// 6968 and R32 = 29447 predicts 7189, so |A - 7189| = 221 passes CHECK_MARGIN 4 (256) but not 3 (192).
// R32 = 27493, 27489, 29590 and 29594 predict 6712, 6711, 7224 and 7225, which put A - P on +256,
// +257, -256 and -257. The total of the recovered event is that of recovery_example less 64 * 101,
// because the check window held 2101 LSB there: 3506234 - 6464 = 3499770. The step into the check window also
// meets the odd fall at 1058: it falls by 42 where the eight steps around it (-9, -8, -8, -8, -1, -1, -1, -2) stay
// within 8 LSB and sum to -38, and 8 * -42 = -336 lies below -238. So with the rules for a bit that changes inside the
// span every event is STUCK as well, except those with an invalid sample among 1053 to 1062 (at 1058, 1057 and
// 1060), which the rule then cannot judge.
int check_lane(int64_t n) {
    static const int window[] = {254, 253, 252, 251, 249, 248, 247, 246};
    return n >= 1058 && n <= 1065 ? window[n - 1058] : example_lane(n);
}

void recovery_decay_example(bool inside) {
    const char* name = inside ? "recovery_decay_example_inside" : "recovery_decay_example";
    BlockModel model(inside_rules(inside));
    load_leaf_bank(model);
    Recovery settings[14];
    const int margins[6] = {4, 3, 4, 4, 4, 4};
    const uint32_t decays[6] = {29447, 29447, 27493, 27489, 29590, 29594};
    for (int c = 0; c < 6; c++) {
        settings[c].check_margin = margins[c];
        settings[c].decay32 = decays[c];
    }

    // 6: test off; 7 to 10: invalid at 1058, 1065, 1057 and 1066, with CHECK_MARGIN 30 (1920) so that
    // only the invalid sample can fail the test (K reads 0 for it, which gives 13968 and 14032 and
    // A - P of 692 and 664 for the first two); 11: invalid at 1060 with the test off; 12: the
    // falling-tail test fails too; 13: RECOVER clear
    for (int c = 7; c < 11; c++)
        settings[c].check_margin = 30;
    settings[12].check_margin = 3;
    settings[12].margin = 5;
    settings[13].check_margin = 3;
    settings[13].on = false;
    for (int c = 0; c < 14; c++)
        configure_recovery(model, c, settings[c], kNoTails, 0, 64);
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);
    run_lanes(model, 1600, [](int c, int64_t n) {
        static const int64_t invalid[14] = {-1, -1, -1, -1, -1, -1, -1, 1058, 1065, 1057, 1066, 1060, -1, -1};
        return LaneSample{int16_t(check_lane(n)), c >= 14 || n != invalid[c], false};
    });
    const std::vector<Event> events = by_channel(model, 14);
    for (const Event& event : events)
        expect(event.t == 1000 && event.recovery.cut == 1098, name, "trigger at t = 1000 and cut at 1098");
    auto odd = [inside](int c) { return inside && c != 7 && c != 9 && c != 11 ? 1u << kStuck : 0u; };

    const Event& example = events[0];
    expect(example.recovered() && example.recovery.level == 6968 && example.recovery.check_level == 16000, name,
           "A = 6968 and K = 16000: recovered within 4 LSB of 7189");
    expect(example.reasons == odd(0) && example.shift == kShiftAbstain && example.feature[0] == 3499770, name,
           "recovered: no other reason, SHIFT abstains, total 3499770");
    expect(events[6].recovered() && events[6].feature[0] == 3499770 && events[6].feature[5] == example.feature[5] &&
               events[6].feature[7] == example.feature[7],
           name, "CHECK_MARGIN 0: recovered with the same features");

    // Margin boundaries on both signs
    const uint32_t rejected = 1u << kPileupIn | 1u << kShift;
    const bool passes[6] = {true, false, true, false, true, false};
    const char* const what[6] = {"|A - P| = 221 within 4 LSB", "|A - P| = 221 outside 3 LSB",
                                 "A - P = +256 within 4 LSB",  "A - P = +257 outside 4 LSB",
                                 "A - P = -256 within 4 LSB",  "A - P = -257 outside 4 LSB"};
    for (int c = 0; c < 6; c++) {
        const Event& e = events[size_t(c)];
        const bool ok = passes[c] ? e.recovered() && e.reasons == odd(c)
                                  : e.recovery.verdict == kDecayTestFailed && e.reasons == (rejected | odd(c));
        expect(ok, name, what[c]);
    }

    // Gaps in and next to the check window
    expect(events[7].recovery.verdict == kDecayTestFailed && events[7].reasons == (rejected | 1u << kGap | odd(7)),
           name, "invalid at c - L - 32: GAP and PU_IN");
    expect(events[8].recovery.verdict == kDecayTestFailed && events[8].reasons == (rejected | 1u << kGap | odd(8)),
           name, "invalid at c - 33: GAP and PU_IN");
    expect(events[9].recovered() && events[9].reasons == (1u << kGap | odd(9)), name,
           "invalid at c - L - 33: recovered with GAP");
    expect(events[10].recovered() && events[10].reasons == (1u << kGap | odd(10)), name,
           "invalid at c - 32: recovered with GAP");
    expect(events[11].recovered() && events[11].reasons == (1u << kGap | odd(11)), name,
           "invalid in the check window with CHECK_MARGIN 0: recovered with GAP");

    // The decay test is judged last
    expect(events[12].recovery.verdict == kTailNotFalling && events[12].reasons == (rejected | odd(12)), name,
           "the falling-tail test fails first");
    expect(events[13].recovery.verdict == kRecoverOff && events[13].reasons == (rejected | odd(13)), name,
           "RECOVER clear first");
}

// The lane of recovery_peak_window with the second pulse at n = 1041 or 1042, CUT_BACK 2 and FIT_LOG2
// 3. The qualifying peak at 999 is c - L - 32 for c = 1039 and c - L - 33 for c = 1040. The tail
// decays a little faster than R32 = 29447 says: c = 1040 gives A = 30680 and K = 70512 (8 times the
// sum of 1204 down to 1005 LSB at 1000 to 1007), so P = 31682 and A - P = -1002; c = 1039 gives
// A = 31504, K = 72352, P = 32509 and A - P = -1005. CHECK_MARGIN 16 (1024) passes both, and
// RECOVER_MARGIN 200 keeps the falling-tail test out of the way.
void recovery_decay_peak() {
    const char* name = "recovery_decay_peak";
    BlockModel model;
    load_leaf_bank(model);
    Recovery settings[3];
    for (int c = 0; c < 3; c++) {
        settings[c].minimum = 0;
        settings[c].margin = 200;
        settings[c].check_margin = c == 2 ? 0 : 16;
        configure_recovery(model, c, settings[c], kNoTails, 0, 0);
    }
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);
    run_lanes(model, 1600, [](int c, int64_t n) {
        const int64_t second = c == 0 ? 1042 : 1041;
        const int x = n < 997 ? 0 : (n < second ? decayed(1300, 997, n) : decayed(2000, second, n));
        return LaneSample{int16_t(x), true, false};
    });
    const std::vector<Event> events = by_channel(model, 3);
    expect(events[0].recovered() && events[0].recovery.peak == 999 && events[0].recovery.cut == 1040 &&
               events[0].recovery.level == 30680 && events[0].recovery.check_level == 70512,
           name, "peak at c - L - 33: recovered, A = 30680, K = 70512");
    expect(events[1].recovery.verdict == kDecayTestFailed && events[1].recovery.cut == 1039 &&
               events[1].recovery.level == 31504 && events[1].recovery.check_level == 72352 &&
               (events[1].reasons >> kPileupIn & 1),
           name, "peak at c - L - 32: PU_IN although the level is within the margin");
    expect(events[2].recovered() && events[2].recovery.cut == 1039, name, "peak at c - L - 32 with CHECK_MARGIN 0");
}

// The lane of recovery_negative_level with FIT_LOG2 4 and CUT_BACK 0: c = 1100, A = -1916, and the
// check window 1052 to 1067 reads -30 LSB, so K = -1920. R32 = 29447 predicts -863 and A - P = -1053,
// which passes CHECK_MARGIN 17 (1088) but not 16 (1024). R32 = 63190 gives -1851.27, so -1852 and
// A - P = -64, which passes CHECK_MARGIN 1 only when the prediction rounds towards minus infinity.
void recovery_decay_negative() {
    const char* name = "recovery_decay_negative";
    BlockModel model;
    load_leaf_bank(model);
    Recovery settings[3];
    const int margins[3] = {17, 16, 1};
    for (int c = 0; c < 3; c++) {
        settings[c].cut_back = 0;
        settings[c].minimum = 0;
        settings[c].margin = 0;
        settings[c].fit_log2 = 4;
        settings[c].check_margin = margins[c];
        settings[c].decay32 = c == 2 ? 63190 : 29447;
        configure_recovery(model, c, settings[c], kNoTails, 0, 0);
    }
    run_low_lane(model, [](int64_t n) { return n < 1100 ? (n == 1099 ? -29 : -30) : decayed(300, 1100, n); });
    const std::vector<Event> events = by_channel(model, 3);
    for (const Event& event : events)
        expect(event.t == 1000 && event.recovery.cut == 1100 && event.recovery.level == -1916 &&
                   event.recovery.check_level == -1920,
               name, "c = 1100, A = -1916, K = -1920");
    expect(events[0].recovered(), name, "A - P = -1053 within 17 LSB");
    expect(events[1].recovery.verdict == kDecayTestFailed && (events[1].reasons >> kPileupIn & 1), name,
           "A - P = -1053 outside 16 LSB");
    expect(events[2].recovered(), name, "P = -1852 rounded down, A - P = -64 within 1 LSB");
}

// The steep edge of the shift test. A 200 LSB pulse at 300 that decays over 4 samples triggers at t = 303, so
// the shift samples are 334 to 349 and the guards 350 and 351. On channel 0 a ramp of 4 LSB a sample from 330
// gives its edge at 340, where y[336] = 24 LSB already stands at r + T/2 = 20 LSB or above, so the test does
// not abstain: M = 64 * 4 * 11.5 = 2,944 and SHIFT is set. On channel 1 a 100 LSB pulse at 340 gives a steep
// edge (y[336] = 0) and the test abstains.
int steep_lane(int channel, int64_t n) {
    auto decay = [n](int64_t from, double height) {
        return n >= from ? height * std::exp(-double(n - from) / 4.0) : 0.0;
    };
    const double later = channel == 0 ? 4.0 * double(std::clamp<int64_t>(n - 330, 0, 20)) : decay(340, 100);
    return int(std::lround(decay(300, 200) + later));
}

void shift_steep_edge() {
    const char* name = "shift_steep_edge";
    BlockModel model;
    load_leaf_bank(model);
    for (int c = 0; c < 2; c++) {
        configure(model, c, 1024, 40, 0);
        model.apb_write(channel_address(c, 0x38), 10 * 64);
    }
    model.apb_write(0x00C, 1);
    model.apb_write(0x008, 1);
    run_lanes(model, 600,
              [](int c, int64_t n) { return LaneSample{int16_t(c < 2 ? steep_lane(c, n) : 0), true, false}; });

    const std::vector<Event> events = by_channel(model, 2);
    expect(events.size() == 2 && events[0].t == 303 && events[1].t == 303, name, "one trigger a channel at t = 303");
    if (events.size() != 2) return;
    expect((model.channel(0).pileup_at(340) & (kPileupEdge | kPileupSteep)) == kPileupEdge, name,
           "the ramp's edge at 340 is not steep");
    expect((model.channel(1).pileup_at(340) & kPileupSteep) != 0, name, "the pulse's edge at 340 is steep");
    expect(events[0].shift == 2944 && events[0].reasons == 1u << kShift, name, "the ramp gives SHIFT 2,944");
    expect(events[1].shift == kShiftAbstain && events[1].reasons == 0, name, "the pulse makes the test abstain");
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
    stuck_spike(true);
    stuck_spike(false);
    stuck_sawtooth(true);
    stuck_sawtooth(false);
    stuck_sawtooth_steep(true);
    stuck_sawtooth_steep(false);
    stuck_flat_top(true);
    stuck_flat_top(false);
    stuck_flat_top(true, 9);
    stuck_flat_top(false, 9);
    shelf_step();
    offset_start();
    fall_between_flats();
    spike_between_flats();
    concave_fall();
    kink_example();
    kink_in_fall();
    below_baseline();
    fall_to_baseline();
    rise_between_flats();
    odd_fall();
    offset_before_pulse();
    spike_between_flats_example();
    sawtooth_rise_first();
    step_arm(true);
    step_arm(false);
    stuck_hold(true);
    stuck_hold(false);
    step_cfd(true);
    step_cfd(false);
    freeze_half(true);
    freeze_half(false);
    shift_steep_edge();
    recovery_registers();
    recovery_prediction();
    recovery_recursion();
    recovery_example();
    recovery_peak_window();
    recovery_negative_level(false);
    recovery_negative_level(true);
    recovery_higher_bit();
    recovery_hold_window();
    recovery_decay_example(false);
    recovery_decay_example(true);
    recovery_decay_peak();
    recovery_decay_negative();
    return hand_verdict("channel_model");
}
