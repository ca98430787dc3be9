// Hand-worked cases of the template fit in the model
#include <climits>
#include <cmath>
#include <cstdio>
#include <functional>
#include <vector>

#include "../../include/kp_regs.h"
#include "../tb/kp_fit_weights.h"
#include "kp_hand_check.h"
#include "kp_model.h"

using namespace kp;

namespace {

constexpr int kWorkedLength = 4;
const int kWorkedW1[kWorkedLength] = {13107, 26214, 13107, 6554};
const int kWorkedW2[kWorkedLength] = {-6141, -12282, 19447, 22517};

uint32_t setting(bool on, int start, int length) { return KP_FIT_SETTING_WORD(on, start, length); }

// The worked example's weights in every phase, and the same words for any window of four
FitWeights worked_weights(int start) {
    FitWeights weights;
    weights.start = start;
    weights.length = kWorkedLength;
    for (int p = 0; p < kFitPhases; p++)
        for (int i = 0; i < kWorkedLength; i++)
            weights.word[p][i] = fit_word(kWorkedW1[i], kWorkedW2[i]);
    return weights;
}

void idle(BlockModel& model, int64_t cycles) {
    LaneSample lanes[kNumChannels];
    for (LaneSample& lane : lanes)
        lane = LaneSample{0, true, false};
    for (int64_t i = 0; i < cycles; i++)
        model.step(lanes);
}

// Total gate [-8, 30], arm at 40 LSB, CFD fraction 16/64 with a delay of 4, holdoff 64
void configure(BlockModel& model, int channel, uint32_t control = 0) {
    model.apb_write(KP_CH_ADDR(channel, KP_CH_CTRL), KP_CH_CTRL_ENABLE | KP_CH_CTRL_BL_LOG2(4) | control);
    model.apb_write(KP_CH_ADDR(channel, KP_CH_ARM), KP_CH_ARM_THR(40));
    model.apb_write(KP_CH_ADDR(channel, KP_CH_CFD), KP_CH_CFD_FRACTION(16) | KP_CH_CFD_DELAY(4));
    model.apb_write(KP_CH_ADDR(channel, KP_CH_TIMING), KP_CH_TIMING_ARM_TMO(32) | KP_CH_TIMING_HOLDOFF(64));
    model.apb_write(KP_CH_ADDR(channel, KP_CH_GATE_TOTAL), KP_GATE(-8, 30));
}

void start(BlockModel& model, int channels, uint32_t control = 0) {
    for (int c = 0; c < channels; c++)
        configure(model, c, control);
    model.apb_write(KP_COMMIT, KP_COMMIT_GO);
    model.apb_write(KP_CTRL, KP_CTRL_RUN);
}

// Bank 1 cleared, given a fit setting per channel with the same weights, one tree whose root scores
// FIT_A >= threshold as +5 and below as -5, validated and made active
void load_bank(BlockModel& model, const char* name, const std::vector<uint32_t>& settings, const FitWeights& weights,
               int32_t threshold = 0) {
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1)), name, "CLEAR accepted");
    idle(model, kFitWalkCycles + 1);
    bool accepted = true;
    for (size_t c = 0; c < settings.size(); c++) {
        if (settings[c] == 0) continue;
        accepted = model.apb_write(KP_FIT_SETTING(1, c), settings[c]) && accepted;
        for (int p = 0; p < kFitPhases; p++)
            for (int i = 0; i < weights.length; i++)
                accepted = model.apb_write(KP_FIT_WEIGHT(1, c, p, i), weights.word[p][i]) && accepted;
    }
    const uint64_t root = node_threshold(KP_FEAT_FIT_A, threshold, child_leaf(5), child_leaf(-5));
    accepted = model.apb_write(KP_TREE_BANK_TREES(1), 1) && accepted;
    accepted = model.apb_write(KP_TREE_BANK_NEUTRON(1), 5) && model.apb_write(KP_TREE_BANK_GAMMA(1), 0xFFFB) && accepted;
    accepted = model.apb_write(KP_TREE_NODE_LO(1, 0, 0), uint32_t(root)) && accepted;
    accepted = model.apb_write(KP_TREE_NODE_HI(1, 0, 0), uint32_t(root >> 32)) && accepted;
    accepted = model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)) && accepted;
    accepted = model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP) && accepted;
    expect(accepted, name, "bank 1 loaded, validated and active");
}

// 100, 200, 150, 100, 50 and 25 LSB from index at. It arms at at and triggers at t = at + 3, with
// FINE 14, so the window [-3, 0] reads the example's y = (6400, 12800, 9600, 6400).
int worked_lane(int64_t n, int64_t at) {
    static const int pulse[] = {100, 200, 150, 100, 50, 25};
    return n >= at && n < at + 6 ? pulse[n - at] : 0;
}

std::vector<Event> events_of(const BlockModel& model, int channel) {
    std::vector<Event> out;
    for (const Event& event : model.events())
        if (event.channel == channel) out.push_back(event);
    return out;
}

// Cases

// The worked example, from the recipe to the features
void worked_example() {
    const char* name = "worked_example";
    const double g[kWorkedLength] = {1, 2, 1, 0.5};
    const double n[kWorkedLength] = {1, 2, 1.5, 1};
    auto step_of = [](const double* values) {
        return [values](double x) { return values[int(std::floor(x + 3 + 1))]; };
    };
    const FitWeights recipe = fit_weights(step_of(g), step_of(n), -3, kWorkedLength);
    bool same = true;
    for (int p = 0; p < kFitPhases; p++)
        for (int i = 0; i < kWorkedLength; i++)
            same = same && recipe.word[p][i] == fit_word(kWorkedW1[i], kWorkedW2[i]);
    expect(same, name, "w1 = (13107, 26214, 13107, 6554), w2 = (-6141, -12282, 19447, 22517) in every phase");

    const int32_t y[kWorkedLength] = {6400, 12800, 9600, 6400};
    const FitResult fit = fit_window(y, recipe.word[0], kWorkedLength);
    expect(fit.c1 == 587196800 && fit.c2 == 134288000 && fit.energy == 337920000, name,
           "C1 = 587,196,800, C2 = 134,288,000, E = 337,920,000");
    expect(fit.shift == 5 && (fit.c1 >> 5) == 18349900 && (fit.c2 >> 5) == 4196500, name,
           "s = 5, c1 = 18,349,900, c2 = 4,196,500");
    expect(fit.residual == 5112, name, "R = 5,112");
    expect(fit.feature[0] == 2293737 && fit.feature[1] == 524562 && fit.feature[2] == 5156 && fit.feature[3] == 0,
           name, "FIT_A 2,293,737, FIT_B 524,562, FIT_ENERGY 5,156, FIT_RESIDUAL 0");

    // The same pulse through three channels, the last with FIT clear
    BlockModel model;
    start(model, 3);
    std::vector<uint32_t> settings = {setting(true, -3, 4), setting(true, -3, 4), 0};
    load_bank(model, name, settings, recipe, 2293737);
    const int64_t at = model.index() + 200;
    run_lanes(model, at + 400, [at](int, int64_t k) { return LaneSample{int16_t(worked_lane(k, at)), true, false}; });
    const std::vector<Event> events = model.events();
    expect(events.size() == 3, name, "one event a channel");
    for (const Event& event : events) {
        expect(event.t == at + 3 && event.fine == 14 && event.bank == 1, name, "t = at + 3, FINE 14, bank 1");
        const bool on = event.channel < 2;
        expect(event.fit.on == on && event.fit.start == (on ? -3 : 0), name, "window latched from the bank");
        expect(event.feature[8] == (on ? 2293737 : 0) && event.feature[9] == (on ? 524562 : 0) &&
                   event.feature[10] == (on ? 5156 : 0) && event.feature[11] == 0,
               name, "the four features, 0 with FIT clear");
        expect(event.close == event.t + 30, name, "a window ending at 0 leaves Eclose at the gate's 30");
    }
    expect(events[0].cls == kNeutron && events[0].forest.tests[0] == 1, name, "FIT_A >= 2,293,737 takes +5");

    // The tree's threshold one above FIT_A
    BlockModel higher;
    start(higher, 1);
    load_bank(higher, name, {setting(true, -3, 4)}, recipe, 2293738);
    const int64_t later = higher.index() + 200;
    run_lanes(higher, later + 400, [later](int, int64_t k) {
        return LaneSample{int16_t(worked_lane(k, later)), true, false};
    });
    expect(higher.events().size() == 1 && higher.events()[0].cls == kGamma, name, "FIT_A < 2,293,738 takes -5");
}

// Setting words and their refusals, and the map of the fit region
void setting_words() {
    const char* name = "setting_words";
    BlockModel model;
    const uint32_t address = KP_FIT_SETTING(1, 5);
    auto stored = [&model]() { return model.fit_table(1, 5).setting; };

    const FitSetting example = FitSetting::decode(0x8080'0FF8u);
    expect(example.on && example.start == -8 && example.length == 128 && example.end() == 119, name,
           "0x8080_0FF8 is FIT, FIT_LEN 128, FIT_START -8, ending at 119");
    expect(model.apb_write(address, 0x8080'0FF8u) && stored() == 0x8080'0FF8u, name, "0x8080_0FF8 accepted");
    expect(!model.bank_failed(1), name, "no failed flag yet");
    expect(!model.apb_write(address, 0x8080'0384u) && stored() == 0x8080'0FF8u && model.bank_failed(1), name,
           "0x8080_0384 (FIT_END 1027) refused, setting kept, failed flag set");
    expect(model.apb_write(address, 0x0000'0384u) && stored() == 0x0000'0384u, name,
           "0x0000_0384 accepted, as the fit is off");

    // Boundaries of FIT_START and FIT_LEN
    struct Word {
        uint32_t word;
        bool accepted;
        const char* what;
    };
    const Word words[] = {
        {setting(false, 1023, 0), true, "FIT_START 1023"},
        {0x0000'0400u, false, "FIT_START 0x400 (1024)"},
        {0x0000'07FFu, false, "FIT_START 0x7FF"},
        {0x0000'0800u, false, "FIT_START 0x800"},
        {0x0000'0FBFu, false, "FIT_START 0xFBF (-65)"},
        {0x0000'0FC0u, true, "FIT_START 0xFC0 (-64)"},
        {setting(false, 0, 128), true, "FIT_LEN 128"},
        {setting(false, 0, 129), false, "FIT_LEN 129"},
        {setting(false, 0, 255), false, "FIT_LEN 255"},
        {setting(true, 0, 0), false, "FIT with FIT_LEN 0"},
        {setting(false, 0, 0), true, "FIT_LEN 0 with FIT clear"},
        {setting(true, -64, 1), true, "FIT, a one-sample window at -64"},
        {setting(true, 1023, 1), true, "FIT, FIT_END 1023"},
        {setting(true, 1023, 2), false, "FIT, FIT_END 1024"},
        {setting(true, 896, 128), true, "FIT, FIT_LEN 128 ending at 1023"},
        {setting(true, 897, 128), false, "FIT, FIT_LEN 128 ending at 1024"},
    };
    for (const Word& w : words) {
        expect(FitSetting::accepted(w.word) == w.accepted, name, w.what);
        const uint32_t before = stored();
        const bool taken = model.apb_write(address, w.word);
        expect(taken == w.accepted && stored() == (taken ? w.word : before), name, w.what);
    }

    // Bits outside the fields read 0
    expect(model.apb_write(address, 0x7F00'F000u | setting(true, 63, 1)) && stored() == 0x8001'003Fu, name,
           "bits 30 to 24 and 15 to 12 dropped");
    uint32_t data = 0;
    bool known = false;
    expect(model.fit_read(address, data, known) && data == 0x8001'003Fu && known, name, "setting read back");

    // Refusals of the active bank set no failed flag, and a refused broadcast changes no channel
    expect(!model.apb_write(KP_FIT_SETTING(0, 5), 0) && !model.bank_failed(0), name,
           "bank 0 active after reset: refused, no failed flag");
    expect(!model.apb_write(KP_FIT_WEIGHT(0, 0, 0, 0), 1) && !model.bank_failed(0), name,
           "weight of the active bank refused, no failed flag");
    expect(model.apb_write(KP_FIT_SETTING_ALL(1), setting(true, 0, 64)), name, "FIT_SETTING_ALL accepted");
    bool all = true;
    for (int c = 0; c < kNumChannels; c++)
        all = all && model.fit_table(1, c).setting == setting(true, 0, 64);
    expect(all, name, "FIT_SETTING_ALL writes every channel");
    expect(!model.apb_write(KP_FIT_SETTING_ALL(1), setting(true, 1000, 64)) &&
               model.fit_table(1, 15).setting == setting(true, 0, 64),
           name, "a refused FIT_SETTING_ALL changes no channel");
    expect(model.fit_read(KP_FIT_SETTING_ALL(1), data, known) && data == 0, name, "FIT_SETTING_ALL reads 0");

    // Weights, one channel and all of them
    expect(model.apb_write(KP_FIT_WEIGHT(1, 3, 2, 127), 0x8000'7FFFu), name, "weight 127 of phase 2 accepted");
    expect(model.fit_read(KP_FIT_WEIGHT(1, 3, 2, 127), data, known) && known && data == 0x8000'7FFFu, name,
           "weight read back");
    expect(model.fit_read(KP_FIT_WEIGHT(1, 3, 2, 126), data, known) && !known, name,
           "a weight never written or cleared is unknown");
    expect(model.apb_write(KP_FIT_WEIGHT_ALL(1, 3, 0), 0x0001'FFFFu), name, "FIT_WEIGHT_ALL accepted");
    all = true;
    for (int c = 0; c < kNumChannels; c++)
        all = all && model.fit_table(1, c).known[3][0] && model.fit_table(1, c).weight[3][0] == 0x0001'FFFFu;
    expect(all, name, "FIT_WEIGHT_ALL writes every channel");
    expect(model.fit_read(KP_FIT_WEIGHT_ALL(1, 3, 0), data, known) && data == 0, name, "FIT_WEIGHT_ALL reads 0");

    // Addresses of the region that name no register
    const uint32_t unnamed[] = {0x30800u, 0x31FFCu, 0x32044u, 0x320FCu, 0x32200u, 0x33000u, 0x3FFFCu};
    for (uint32_t a : unnamed) {
        const bool failed = model.bank_failed(1);
        expect(!model.apb_write(a, 0) && !model.fit_read(a, data, known) && data == 0, name,
               "an unnamed address answers PSLVERR and reads 0");
        expect(model.bank_failed(1) == failed, name, "an unnamed address is no table write");
    }
}

// Feature indices of the node word: 8 to 11 load, 12 to 15 are refused where the node tests them
void node_indices() {
    const char* name = "node_indices";
    BlockModel model;
    auto node = [&model](int index, uint64_t word) {
        model.apb_write(KP_TREE_NODE_LO(1, 0, index), uint32_t(word));
        return model.apb_write(KP_TREE_NODE_HI(1, 0, index), uint32_t(word >> 32));
    };
    expect(node(0, node_threshold(11, 0, child_node(1), child_leaf(1))) && !model.bank_failed(1), name,
           "THRESHOLD on index 11 accepted");
    expect(node(1, node_ratio(8, 10, 1, 1, child_leaf(1), child_leaf(-1))), name, "RATIO of 8 against 10 accepted");
    expect(node(2, node_threshold(1, 0, child_leaf(1), child_leaf(1)) | uint64_t(0x7) << 56 | uint64_t(1) << 54),
           name, "THRESHOLD with Y 15, which it does not read, accepted");
    expect(node(3, node_leaf(child_leaf(2)) | uint64_t(0x7) << 59 | uint64_t(1) << 55), name,
           "LEAF with X 15 accepted");
    expect(!model.bank_failed(1), name, "no failed flag");
    expect(!node(4, node_threshold(12, 0, child_leaf(1), child_leaf(1))) && model.bank_failed(1), name,
           "THRESHOLD on index 12 refused, failed flag set");
    model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    idle(model, kFitWalkCycles + 1);
    expect(!node(4, node_ratio(1, 15, 1, 1, child_leaf(1), child_leaf(1))) && model.bank_failed(1), name,
           "RATIO with Y 15 refused");
}

// A window that ends after the last gate moves Eclose, the event's end and Elast
void window_ends_last() {
    const char* name = "window_ends_last";
    BlockModel model;
    start(model, 2);
    load_bank(model, name, {setting(true, 20, 64), 0}, worked_weights(20));
    const int64_t at = model.index() + 200;
    run_lanes(model, at + 600, [at](int, int64_t k) { return LaneSample{int16_t(worked_lane(k, at)), true, false}; });
    const std::vector<Event> fitted = events_of(model, 0), plain = events_of(model, 1);
    expect(fitted.size() == 1 && plain.size() == 1, name, "one event a channel");
    const int64_t t = at + 3;
    expect(fitted[0].t == t && fitted[0].close == t + 83 + 24 && fitted[0].last_offset == 83, name,
           "FIT_END 83: Eclose 107 and Elast 83");
    expect(plain[0].close == t + 30 && plain[0].last_offset == 30, name, "FIT clear: Eclose and Elast 30");
    auto inside = [&model](int c, int64_t k) { return (model.channel(c).busy_at(k) & kBusyEvent) != 0; };
    expect(inside(0, t + 107 + 65) && !inside(0, t + 107 + 66), name, "the event ends at t + 172");
    expect(inside(1, t + 95) && !inside(1, t + 96), name, "the event without the fit ends at t + 95");
}

// A window from -64: its first sample is part of the span, so a gap there is GAP, one before it is not
void window_from_minus_64() {
    const char* name = "window_from_minus_64";
    BlockModel model;
    start(model, 4);
    FitWeights weights;
    weights.start = -64;
    weights.length = 4;
    for (int p = 0; p < kFitPhases; p++)
        for (int i = 0; i < 4; i++)
            weights.word[p][i] = fit_word(1000 * (i + 1), -(i + 1));
    const uint32_t word = setting(true, -64, 4);
    load_bank(model, name, {word, word, 0, word}, weights);
    const int64_t at = model.index() + 200;
    const int64_t t = at + 3;
    run_lanes(model, at + 400, [at, t](int c, int64_t k) {
        LaneSample lane{int16_t(worked_lane(k, at)), true, false};
        if ((c == 0 || c == 2) && k == t - 64) lane.valid = false;
        if (c == 1 && k == t - 65) lane.valid = false;
        if (c == 3 && k >= t - 64 && k < t - 60) lane.x = int16_t(3 * (k - t + 66));
        return lane;
    });
    const std::vector<Event> events = model.events();
    expect(events.size() == 4, name, "one event a channel");
    for (const Event& e : events) {
        expect(e.t == t, name, "trigger at t");
        const bool gap = (e.reasons >> kGap) & 1;
        if (e.channel == 0) expect(gap && e.reasons == 1u << kGap, name, "invalid at t - 64: GAP");
        if (e.channel == 1) expect(!gap, name, "invalid at t - 65: no GAP");
        if (e.channel == 2) expect(!gap, name, "FIT clear: t - 64 outside the span");
    }

    // Channel 3 reads 6, 9, 12 and 15 LSB over the window, against the baseline it holds then
    const Event& e = events[3];
    int64_t c1 = 0, c2 = 0, energy = 0;
    for (int i = 0; i < 4; i++) {
        const int64_t y = model.channel(3).conditioned_at(t - 64 + i);
        c1 += y * 1000 * (i + 1);
        c2 -= y * (i + 1);
        energy += y * y;
    }
    expect(e.channel == 3 && e.fit_result.c1 == c1 && e.fit_result.c2 == c2 && e.fit_result.energy == energy, name,
           "C1, C2 and E over t - 64 to t - 61");
    expect(c1 != 0 && energy > 0, name, "the window holds a signal");
}

// Clamps of the features, at the largest |y| of the integrators' stream
void clamps() {
    const char* name = "clamps";
    std::vector<int32_t> y(kFitEntries, 1048512);
    std::vector<uint32_t> words(kFitEntries, fit_word(32767, -32768));
    FitResult fit = fit_window(y.data(), words.data(), kFitEntries);
    expect(fit.c1 == int64_t(128) * 1048512 * 32767 && fit.c2 == -int64_t(128) * 1048512 * 32768, name,
           "C1 and C2 exact near 2^42");
    expect(fit.feature[0] == INT32_MAX && fit.feature[1] == INT32_MIN && fit.feature[3] == INT32_MIN, name,
           "FIT_A, FIT_B and FIT_RESIDUAL clamped");
    expect(fit.shift == 17 && fit.feature[2] == int32_t(fit.energy >> 16) && fit.feature[2] < INT32_MAX, name,
           "s = 17, and E below 2^47 needs no clamp");

    // Small sums
    y.assign(1, 1);
    words.assign(1, fit_word(0, 0));
    fit = fit_window(y.data(), words.data(), 1);
    expect(fit.feature[0] == 0 && fit.feature[2] == 0 && fit.feature[3] == 0, name, "one LSB/64 gives zeros");
    y.assign(2, 32767 * 16);
    words.assign(2, fit_word(32767, -32768));
    fit = fit_window(y.data(), words.data(), 2);
    expect(fit.feature[0] == int32_t(int64_t(2) * 32767 * 16 * 32767 >> 8) && fit.feature[1] == -2 * 32767 * 16 * 128,
           name, "FIT_A and FIT_B unclamped");

    // Negative sums round towards minus infinity
    y.assign(1, -1);
    words.assign(1, fit_word(1, 1));
    fit = fit_window(y.data(), words.data(), 1);
    expect(fit.feature[0] == -1 && fit.feature[1] == -1 && fit.shift == 0, name, "floor(-1 / 2^8) = -1");
    expect(fit.residual == 1 && fit.feature[3] == 0, name, "R = 1 - floor(2 / 2^30) = 1");
}

// A recovered event fits its substitute from the cut on. A 1000 LSB pulse that decays by 1/40 a
// sample arms at 997 (t = 1000) and a 800 LSB pulse follows at 1100, so the cut is at 1098.
void recovered_window() {
    const char* name = "recovered_window";
    BlockModel model;
    for (int c = 0; c < 2; c++) {
        configure(model, c);
        model.apb_write(KP_CH_ADDR(c, KP_CH_GATE_TOTAL), KP_GATE(-8, 199));
        model.apb_write(KP_CH_ADDR(c, KP_CH_PILEUP), 40u << 16);
        model.apb_write(KP_CH_ADDR(c, KP_CH_RECOVER), (c == 0 ? KP_CH_RECOVER_ENABLE : 0u) |
                                                          KP_CH_RECOVER_CUT_BACK(2) | KP_CH_RECOVER_FIT_LOG2(3) |
                                                          KP_CH_RECOVER_MIN(30));
        model.apb_write(KP_CH_ADDR(c, KP_CH_RECOVER_MARGIN), 2000);
        model.apb_write(KP_CH_ADDR(c, KP_CH_RECOVER_FIT01), 58563u | 57117u << 16);
        model.apb_write(KP_CH_ADDR(c, KP_CH_RECOVER_FIT23), 55707u | 60801u << 16);
    }
    model.apb_write(KP_COMMIT, KP_COMMIT_GO);
    model.apb_write(KP_CTRL, KP_CTRL_RUN);
    FitWeights weights;
    weights.length = 64;
    for (int p = 0; p < kFitPhases; p++)
        for (int i = 0; i < 64; i++)
            weights.word[p][i] = fit_word(1000 + i, -100 * (i + 1));
    load_bank(model, name, {setting(true, 90, 64), setting(true, 90, 64)}, weights);
    expect(model.index() < 990, name, "the bank is loaded before the pulse");
    run_lanes(model, 1700, [](int, int64_t n) {
        double x = n >= 997 ? 1000.0 * std::exp(-double(n - 997) / 40) : 0;
        if (n >= 1100) x += 800.0 * std::exp(-double(n - 1100) / 10);
        return LaneSample{int16_t(std::lround(x)), true, false};
    });

    const std::vector<Event> events = model.events();
    expect(events.size() == 2 && events[0].t == 1000 && events[1].t == 1000, name, "t = 1000 on both channels");
    const Event& e = events[0];
    expect(e.channel == 0 && e.recovered() && e.recovery.cut == 1098, name, "channel 0 recovered, cut at 1098");
    expect(!events[1].recovered(), name, "channel 1 not recovered");
    const ChannelConfig& config = model.channel(0).config;
    const std::vector<int32_t> z =
        substitute_stream(e.recovery.level, config.fraction, config.decay3, 1153 - e.recovery.cut + 1);
    for (const Event& event : events) {
        int64_t c1 = 0, c2 = 0, energy = 0;
        for (int i = 0; i < 64; i++) {
            const int64_t k = 1090 + i;
            const int64_t y = event.recovered() && k >= event.recovery.cut ? z[size_t(k - event.recovery.cut)]
                                                                           : model.channel(event.channel).conditioned_at(k);
            c1 += y * (1000 + i);
            c2 -= y * 100 * (i + 1);
            energy += y * y;
        }
        expect(event.fit_result.c1 == c1 && event.fit_result.c2 == c2 && event.fit_result.energy == energy, name,
               event.recovered() ? "C1, C2 and E of y to 1097 and z from 1098" : "C1, C2 and E of y");
    }
    expect(events[0].fit_result.energy < events[1].fit_result.energy, name, "the substitute leaves the second pulse out");
}

// CLEAR and its walk, VALIDATE with FIT set, and a reset during the walk
void clear_walk() {
    const char* name = "clear_walk";
    BlockModel model;
    idle(model, 10);
    expect(model.tree_status_fit(model.index() - 1) == 0, name, "no CLEARED or WALK after reset");

    // VALIDATE is refused until a CLEAR of the bank since reset
    const uint64_t leaf = node_leaf(child_leaf(1));
    auto tree = [&]() {
        model.apb_write(KP_TREE_BANK_TREES(1), 1);
        model.apb_write(KP_TREE_NODE_LO(1, 0, 0), uint32_t(leaf));
        model.apb_write(KP_TREE_NODE_HI(1, 0, 0), uint32_t(leaf >> 32));
    };
    tree();
    expect(model.apb_write(KP_FIT_SETTING(1, 9), setting(false, 0, 16)), name, "FIT clear in bank 1");
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)), name,
           "VALIDATE with FIT clear everywhere needs no CLEAR");
    expect(model.apb_write(KP_FIT_SETTING(1, 9), setting(true, 0, 16)) && !model.bank_valid(1), name,
           "an accepted fit write makes the bank loading");
    expect(!model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)) && !model.bank_failed(1), name,
           "VALIDATE with FIT set before a CLEAR refused, failed flag clear");

    // The walk from a CLEAR at edge w
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1)), name, "CLEAR accepted");
    const int64_t w = model.index() - 1;
    expect(model.fit_table(1, 9).setting == 0, name, "CLEAR sets the fit settings to 0 at once");
    expect(!model.walk_running(w) && model.walk_running(w + 1) && model.walk_running(w + 256) &&
               !model.walk_running(w + 257) && model.walk_end() == w + 256,
           name, "the walk writes at w + 1 to w + 256");
    const uint32_t walk = KP_TREE_STATUS_WALK, cleared = KP_TREE_STATUS_CLEARED(1);
    expect(model.tree_status_fit(w + 1) == walk && model.tree_status_fit(w + 256) == walk &&
               model.tree_status_fit(w + 257) == cleared,
           name, "TREE_STATUS: WALK at w + 1 to w + 256, CLEARED from w + 257");
    expect(model.waits_for_walk(KP_FIT_SETTING(0, 0), false, 0) && model.waits_for_walk(KP_FIT_WEIGHT(0, 15, 3, 127), true, 0) &&
               model.waits_for_walk(KP_FIT_WEIGHT_ALL(1, 0, 0), true, 0) &&
               model.waits_for_walk(KP_FIT_SETTING_ALL(0), true, 0),
           name, "fit accesses of either bank wait for the walk");
    expect(model.waits_for_walk(KP_TREE_CTRL, true, KP_TREE_CMD_VALIDATE) &&
               model.waits_for_walk(KP_TREE_CTRL, true, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1)),
           name, "VALIDATE and CLEAR wait");
    expect(!model.waits_for_walk(KP_TREE_CTRL, true, KP_TREE_CMD_SWAP) && !model.waits_for_walk(KP_TREE_STATUS, false, 0) &&
               !model.waits_for_walk(KP_TREE_NODE_HI(1, 0, 0), true, 0) && !model.waits_for_walk(0x32044u, true, 0),
           name, "SWAP, tree accesses and unnamed addresses do not wait");
    bool zero = true;
    for (int c = 0; c < kNumChannels; c++)
        for (int p = 0; p < kFitPhases; p++)
            for (int i = 0; i < kFitEntries; i++)
                zero = zero && model.fit_table(1, c).known[p][i] && model.fit_table(1, c).weight[p][i] == 0;
    expect(zero, name, "every weight of the bank cleared");
    idle(model, 257);
    tree();
    expect(model.apb_write(KP_FIT_SETTING(1, 9), setting(true, 0, 16)), name, "FIT set after the walk");
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)), name,
           "VALIDATE with FIT set after the CLEAR");

    // A reset keeps the weights and forgets CLEARED and the settings, but for a walk that it cuts
    model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
    idle(model, 40);
    expect(model.apb_write(KP_FIT_WEIGHT(0, 2, 1, 7), 0x1234'5678u), name, "weight of bank 0 written");
    model.reset();
    expect(model.tree_status_fit(0) == 0 && model.fit_table(1, 9).setting == 0, name,
           "CLEARED and settings clear after reset");
    expect(model.fit_table(0, 2).known[1][7] && model.fit_table(0, 2).weight[1][7] == 0x1234'5678u &&
               model.fit_table(1, 4).known[0][0],
           name, "weights kept through a reset");
    idle(model, 10);
    model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    idle(model, 255);
    model.reset();
    expect(!model.fit_table(1, 4).known[0][0] && model.fit_table(0, 2).known[1][7], name,
           "a reset at w + 256 cuts the walk and leaves its bank unknown");
    idle(model, 10);
    model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    idle(model, 256);
    model.reset();
    expect(model.fit_table(1, 4).known[0][0], name, "a walk done by edge w + 256 is kept");
}

// CH_CTRL.FIT_RECORD latched at each trigger, with a commit between two events of one channel
void record_select() {
    const char* name = "record_select";
    BlockModel model;
    start(model, 1, KP_CH_CTRL_FIT_RECORD);
    expect((model.channel(0).shadow[0] & KP_CH_CTRL_FIT_RECORD) != 0, name, "FIT_RECORD kept in a build with the fit");
    load_bank(model, name, {setting(true, -3, 4)}, worked_weights(-3));
    const int64_t first = model.index() + 200, second = first + 400;
    run_lanes(model, second + 400, [&](int, int64_t k) {
        if (k == first + 200) model.apb_write(KP_CH_ADDR(0, KP_CH_CTRL), KP_CH_CTRL_ENABLE | KP_CH_CTRL_BL_LOG2(4));
        if (k == first + 201) model.apb_write(KP_COMMIT, KP_COMMIT_GO);
        return LaneSample{int16_t(worked_lane(k, first) + worked_lane(k, second)), true, false};
    });
    const std::vector<Event> events = model.events();
    expect(events.size() == 2 && events[0].fit_record && !events[1].fit_record, name,
           "the first event latched FIT_RECORD, the second after the commit did not");
    uint32_t words[kRecordWords];
    events[0].encode(words, 0);
    expect(int32_t(words[3]) == 2293737 && int32_t(words[4]) == 524562 && KP_REC_FIT_RECORD(words) == 1, name,
           "SHORT holds FIT_A, TAIL holds FIT_B, bit 237 set");
    expect(events[0].tail_field() == 524562, name, "the PSD map bins FIT_B as the tail");
    events[1].encode(words, 1);
    expect(int32_t(words[3]) == events[1].feature[1] && int32_t(words[4]) == events[1].feature[2] &&
               KP_REC_FIT_RECORD(words) == 0 && events[1].feature[8] == 2293737,
           name, "SHORT and TAIL hold short and tail1, bit 237 clear, FIT_A still formed");
}

// Every refusal of VALIDATE, on both builds. VALIDATE is refused while the tree count is 0 (its
// reset value), with the failed flag set, with a root or a referenced node not written, of the
// active or a held bank, and with the fit, with FIT set before a CLEAR since reset. A refused
// VALIDATE answers PSLVERR and leaves the bank as it was: valid or loading, failed flag and masks
// kept. A bank that meets every condition validates, a valid one included: the specification names
// the failed flag as what refuses VALIDATE of a valid bank.
void validate_rules() {
    for (const bool fit : {true, false}) {
        const char* name = fit ? "validate_rules" : "validate_rules_no_fit";
        BuildOptions build;
        build.fit = fit;
        BlockModel model(build);
        start(model, 1);
        idle(model, 10);
        auto validate = [&](int bank) {
            return model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(uint32_t(bank)));
        };
        auto state = [&](int bank, bool valid, bool failed) {
            return model.bank_valid(bank) == valid && model.bank_failed(bank) == failed;
        };
        auto node = [&](int bank, int tree, int index, uint64_t word) {
            return model.apb_write(KP_TREE_NODE_LO(bank, tree, index), uint32_t(word)) &&
                   model.apb_write(KP_TREE_NODE_HI(bank, tree, index), uint32_t(word >> 32));
        };

        // Bank 1 from reset: count 0, nothing written. The count alone refuses it, since no tree
        // lies below a count of 0.
        expect(!validate(1) && state(1, false, false), name, "VALIDATE with count 0 from reset refused, bank loading");
        expect(!model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP) && model.active_bank() == 0, name,
               "SWAP to the loading bank refused");

        // Thresholds and the root of tree 0, still with count 0
        expect(model.apb_write(KP_TREE_BANK_NEUTRON(1), 3) && model.apb_write(KP_TREE_BANK_GAMMA(1), 0xFFFD) &&
                   node(1, 0, 0, node_leaf(child_leaf(3))),
               name, "thresholds and root written with count 0");
        expect(!validate(1) && state(1, false, false), name,
               "VALIDATE with count 0 and tree 0 complete refused, failed flag clear");

        // An event before any swap latches bank 0, which is not valid
        const int64_t first = model.index() + 100;
        run_lanes(model, first + 300, [first](int c, int64_t k) {
            return LaneSample{int16_t(c == 0 ? worked_lane(k, first) : 0), true, false};
        });
        const std::vector<Event> events = events_of(model, 0);
        expect(events.size() == 1 && events[0].bank == 0 && !events[0].bank_valid && events[0].cls == kReject &&
                   (events[0].reasons & (1u << kForest)) && (events[0].reasons & (1u << kTable)),
               name, "the event latched bank 0, not valid: REJECT with FOREST and TABLE");

        // The refused VALIDATE kept the written root, so the count alone completes the bank
        expect(model.apb_write(KP_TREE_BANK_TREES(1), 1) && validate(1) && state(1, true, false), name,
               "count 1, then VALIDATE accepted without writing the root again");
        expect(validate(1) && state(1, true, false), name, "VALIDATE of a valid complete bank accepted, bank valid");

        // The active bank, and the old bank for 32 cycles after the swap
        expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP) && model.active_bank() == 1, name, "SWAP to bank 1");
        const int64_t swapped = model.index() - 1;
        idle(model, 1);
        expect(!validate(1) && state(1, true, false), name, "VALIDATE of the active bank refused, bank valid");
        expect(model.bank_held(0) == 1 && !validate(0) && state(0, false, false), name,
               "VALIDATE of the held bank 0 refused");
        idle(model, swapped + 33 - (model.index() - 1));
        expect(model.bank_held(0) == 0 && !validate(0) && state(0, false, false), name,
               "VALIDATE of bank 0 after the hold refused by its count 0");

        // A root missing, then a referenced node missing
        expect(model.apb_write(KP_TREE_BANK_TREES(0), 2) && node(0, 0, 0, node_leaf(child_leaf(-3))), name,
               "bank 0 count 2 and root of tree 0");
        expect(!validate(0) && state(0, false, false), name, "VALIDATE with the root of tree 1 missing refused");
        expect(node(0, 1, 0, node_threshold(0, 100, child_node(4), child_leaf(0))), name, "root of tree 1");
        expect(!validate(0) && state(0, false, false), name, "VALIDATE with node 4 of tree 1 missing refused");
        expect(node(0, 1, 4, node_leaf(child_leaf(0))) && validate(0) && state(0, true, false), name,
               "node 4 written, VALIDATE accepted");

        // Bank 1 held after the swap back, though valid and complete
        expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP) && model.active_bank() == 0, name, "SWAP to bank 0");
        const int64_t back = model.index() - 1;
        idle(model, 1);
        expect(!validate(1) && state(1, true, false), name, "VALIDATE of the held valid bank 1 refused, bank valid");
        idle(model, back + 33 - (model.index() - 1));
        expect(validate(1) && state(1, true, false), name, "VALIDATE of bank 1 accepted after the hold");

        // A refused write sets the failed flag of a valid bank and leaves it valid, and the VALIDATE
        // that the flag refuses leaves it valid too
        expect(!model.apb_write(KP_TREE_BANK_TREES(1), 9) && state(1, true, true), name,
               "count 9 refused: bank 1 valid with the failed flag");
        expect(!validate(1) && state(1, true, true), name, "VALIDATE with the failed flag refused, bank still valid");

        // CLEAR keeps the count, so VALIDATE after it waits only for the root
        expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1)) && state(1, false, false), name,
               "CLEAR: bank 1 loading, failed flag clear");
        if (fit) idle(model, kFitWalkCycles + 1);
        expect(!validate(1) && state(1, false, false), name, "VALIDATE after CLEAR with no root refused");
        expect(node(1, 0, 0, node_leaf(child_leaf(3))) && validate(1) && state(1, true, false), name,
               "root written, VALIDATE accepted with the count kept through CLEAR");

        // With the fit, FIT set in a channel refuses VALIDATE until a CLEAR of the bank has completed
        // since reset: bank 1 has had one above, and has none after a reset
        if (fit) {
            expect(model.apb_write(KP_FIT_SETTING(1, 5), setting(true, 0, 4)) && state(1, false, false) &&
                       validate(1) && state(1, true, false),
                   name, "FIT set after a CLEAR since reset: VALIDATE accepted");
            model.reset();
            idle(model, 10);
            expect(model.apb_write(KP_TREE_BANK_TREES(1), 1) && node(1, 0, 0, node_leaf(child_leaf(3))) &&
                       model.apb_write(KP_FIT_SETTING(1, 5), setting(true, 0, 4)),
                   name, "after reset: count, root and FIT set");
            expect(!validate(1) && state(1, false, false), name,
                   "VALIDATE with FIT set before a CLEAR since reset refused, failed flag clear");
            expect(model.apb_write(KP_FIT_SETTING(1, 5), setting(false, 0, 4)) && validate(1) && state(1, true, false),
                   name, "FIT clear again: VALIDATE accepted");
        } else {
            expect(!model.apb_write(KP_FIT_SETTING(1, 5), setting(true, 0, 4)) && !model.bank_failed(1) && validate(1),
                   name, "no fit condition: the setting refused, VALIDATE accepted");
        }
    }

    // Events after a swap to a bank validated once its count was written are classified by it
    const char* name = "validate_then_swap";
    BlockModel model;
    start(model, 1);
    idle(model, 10);
    const uint64_t root = node_threshold(KP_FEAT_TOTAL, 100, child_leaf(3), child_leaf(-3));
    model.apb_write(KP_TREE_BANK_NEUTRON(1), 3);
    model.apb_write(KP_TREE_BANK_GAMMA(1), 0xFFFD);
    model.apb_write(KP_TREE_NODE_LO(1, 0, 0), uint32_t(root));
    model.apb_write(KP_TREE_NODE_HI(1, 0, 0), uint32_t(root >> 32));
    expect(!model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)) &&
               !model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP),
           name, "VALIDATE with count 0 and SWAP refused");
    expect(model.apb_write(KP_TREE_BANK_TREES(1), 1) &&
               model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)) &&
               model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP),
           name, "count 1, VALIDATE and SWAP accepted");
    const int64_t at = model.index() + 100;
    run_lanes(model, at + 300, [at](int c, int64_t k) {
        return LaneSample{int16_t(c == 0 ? worked_lane(k, at) : 0), true, false};
    });
    const std::vector<Event> events = events_of(model, 0);
    expect(events.size() == 1 && events[0].bank == 1 && events[0].bank_valid && events[0].cls == kNeutron &&
               events[0].reasons == 0,
           name, "the event latched bank 1 and its root: TOTAL >= 100, score 3, NEUTRON");
}

// A build without the fit
void no_fit_build() {
    const char* name = "no_fit_build";
    BuildOptions build;
    build.fit = false;
    BlockModel model(build);
    start(model, 1, KP_CH_CTRL_FIT_RECORD);
    expect((model.channel(0).shadow[0] & KP_CH_CTRL_FIT_RECORD) == 0, name, "FIT_RECORD reads 0");
    uint32_t data = 1;
    bool known = false;
    expect(!model.apb_write(KP_FIT_SETTING(1, 0), setting(false, 0, 4)) && !model.apb_write(KP_FIT_WEIGHT(1, 0, 0, 0), 0) &&
               !model.apb_write(KP_FIT_WEIGHT_ALL(1, 0, 0), 0) && !model.apb_write(KP_FIT_SETTING_ALL(1), 0),
           name, "the fit region refuses writes");
    expect(!model.fit_read(KP_FIT_SETTING(1, 0), data, known) && data == 0, name, "and reads, which return 0");
    expect(!model.bank_failed(1), name, "no failed flag from the fit region");
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1)), name, "CLEAR accepted");
    const int64_t w = model.index() - 1;
    expect(!model.walk_running(w + 1) && model.tree_status_fit(w + 1) == 0 && model.tree_status_fit(w + 300) == 0 &&
               !model.waits_for_walk(KP_TREE_CTRL, true, KP_TREE_CMD_VALIDATE),
           name, "no walk, and TREE_STATUS bits 7 to 9 read 0");
    const uint64_t root = node_threshold(KP_FEAT_FIT_A, 0, child_leaf(5), child_leaf(-5));
    model.apb_write(KP_TREE_BANK_TREES(1), 1);
    model.apb_write(KP_TREE_BANK_NEUTRON(1), 5);
    model.apb_write(KP_TREE_NODE_LO(1, 0, 0), uint32_t(root));
    model.apb_write(KP_TREE_NODE_HI(1, 0, 0), uint32_t(root >> 32));
    expect(model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1)) &&
               model.apb_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP),
           name, "VALIDATE at once after CLEAR, and SWAP");
    const int64_t at = model.index() + 200;
    run_lanes(model, at + 400, [at](int, int64_t k) { return LaneSample{int16_t(worked_lane(k, at)), true, false}; });
    const std::vector<Event> events = model.events();
    expect(events.size() == 1 && !events[0].fit_record, name, "one event, FIT_RECORD clear");
    expect(events[0].feature[8] == 0 && events[0].feature[11] == 0 && events[0].cls == kNeutron, name,
           "features 8 to 11 read 0, so FIT_A >= 0 holds");
}

// Weights of the use cases' shapes: unit norm, orthogonal, and a gamma near FIT_B = 0 with a neutron above it
void use_case_weights_shape() {
    const char* name = "use_case_weights";
    const FitWeights weights = use_case_weights(16, 3, -8, 64);
    for (int p = 0; p < kFitPhases; p++) {
        double norm1 = 0, norm2 = 0, cross = 0;
        for (int i = 0; i < weights.length; i++) {
            const double w1 = int16_t(weights.word[p][i] & 0xFFFF), w2 = int16_t(weights.word[p][i] >> 16);
            norm1 += w1 * w1;
            norm2 += w2 * w2;
            cross += w1 * w2;
        }
        expect(std::fabs(std::sqrt(norm1) - 32768) < 8 && std::fabs(std::sqrt(norm2) - 32768) < 8, name,
               "w1 and w2 at 2^15 within rounding");
        expect(std::fabs(cross) < 32768.0 * 16, name, "w1 and w2 orthogonal within rounding");
    }

    // Noise-free 2000 LSB pulses through a channel with fraction 16 and delay 3, eight start phases. On
    // these fast pulses FINE, from the straight line between two samples, lies up to half a sample off
    // the continuous crossing the templates are timed from, so a gamma reads FIT_B up to about 6% of
    // FIT_A and a residual up to about 5% of its energy.
    BlockModel model;
    configure(model, 0);
    configure(model, 1);
    for (int c = 0; c < 2; c++)
        model.apb_write(KP_CH_ADDR(c, KP_CH_CFD), KP_CH_CFD_FRACTION(16) | KP_CH_CFD_DELAY(3));
    model.apb_write(KP_COMMIT, KP_COMMIT_GO);
    model.apb_write(KP_CTRL, KP_CTRL_RUN);
    load_bank(model, name, {setting(true, -8, 64), setting(true, -8, 64)}, weights);
    const int64_t base = model.index() + 200;
    std::vector<Pulse> pulses[2];
    for (int k = 0; k < 8; k++)
        for (int c = 0; c < 2; c++) {
            Pulse pulse;
            pulse.start = double(base + 600 * k) + 0.125 * k;
            pulse.amplitude = 2000;
            pulse.shape = c == 0 ? gamma_shape() : neutron_shape();
            pulses[c].push_back(pulse);
        }
    run_lanes(model, base + 600 * 8 + 400, [&](int c, int64_t n) {
        double x = 0;
        if (c < 2)
            for (const Pulse& pulse : pulses[c])
                x += Lane::pulse_value(pulse, double(n));
        return LaneSample{int16_t(std::lround(x)), true, false};
    });
    int phases = 0;
    for (const Event& e : model.events()) {
        phases |= 1 << (e.fine >> 4);
        const double ratio = double(e.feature[9]) / e.feature[8];
        if (e.channel == 0) expect(std::fabs(ratio) < 0.1, name, "a gamma lies near FIT_B = 0");
        if (e.channel == 1) expect(ratio > 0.4, name, "a neutron lies on the positive side");
        expect(e.feature[11] >= 0 && e.feature[11] < e.feature[10] / 10, name, "the residual is a small share of E");
    }
    expect(model.events().size() == 16 && phases == 0xF, name, "eight pulses a shape, every phase reached");
}

}  // namespace

int main() {
    worked_example();
    setting_words();
    node_indices();
    window_ends_last();
    window_from_minus_64();
    clamps();
    recovered_window();
    clear_walk();
    validate_rules();
    record_select();
    no_fit_build();
    use_case_weights_shape();
    return hand_verdict("fit_model");
}
