// Top-level tests of the template fit
#include "kp_top_tests_fit.h"

#include <algorithm>
#include <climits>
#include <cmath>
#include <map>
#include <random>

#include "kp_count_host.h"

namespace kp {

uint32_t fit_setting_word(bool on, int start, int length) {
    return KP_FIT_SETTING_WORD(on ? 1u : 0u, unsigned(start), unsigned(length));
}

FitPlan use_case_fit(int start, int length) {
    const ChannelConfig standard = ChannelConfig::decode(standard_channel(0).word);
    return FitPlan{fit_setting_word(true, start, length),
                   use_case_weights(standard.cfd_fraction, standard.cfd_delay, start, length)};
}

// Noise of 3 LSB rms puts 9 * 64^2 = 36,864 in y^2 units on every sample, 0.5625 at the features'
// scale of 2^-16, so a 128-sample window holds a noise energy of 72. With two of its dimensions fitted
// away the residual of noise alone is about 71 with a spread of 9, and the floor of twice the noise
// energy stands eight spreads above it.
//
// The ratio depends on where the window starts. Before the trigger sample it holds the pulse's rise,
// where a timing error of the templates against the pulse leaves up to about 7 % of a clean pulse's
// energy off the plane with the shapes of use cases 1 and 2, and up to about 10 % with those of use
// case 3, so such a window rejects a residual of an eighth of FIT_ENERGY or more. From the trigger sample
// on, the pulse is past its rise: it is a sum of the two exponentials that the gamma and neutron
// templates hold, a timing error only moves it within the plane, and a clean pulse leaves little more
// than the noise, which the floor keeps out. Such a window, as the use cases take, rejects a residual of
// 1/128 of FIT_ENERGY or more, below the 1.2 to 1.9 % that a pulse a few samples behind another or a
// ramp after the trigger leaves in use case 2.
ResidualCut residual_cut(int start, int length) {
    const int64_t noise_energy = int64_t(length) * 9 * 64 * 64;
    return ResidualCut{int32_t((2 * noise_energy) >> 16), uint16_t(start >= 0 ? 128 : 8), 1};
}

void add_residual_tree(ForestBank& bank, int tree, int start, int length) {
    const ResidualCut cut = residual_cut(start, length);
    std::fill(std::begin(bank.node[tree]), std::end(bank.node[tree]), 0);
    bank.node[tree][0] = node_threshold(KP_FEAT_FIT_RESIDUAL, cut.floor, child_node(1), child_leaf(0));
    bank.node[tree][1] =
        node_ratio(KP_FEAT_FIT_RESIDUAL, KP_FEAT_FIT_ENERGY, cut.a, cut.b, child_reject(), child_leaf(0));
    bank.trees = std::max(bank.trees, tree + 1);
}

ForestBank use_case_fit_forest(int start, int length) {
    ForestBank bank = shape_forest(7, false);
    add_residual_tree(bank, 7, start, length);
    return bank;
}

bool residual_rejects(const Event& event, const ForestBank& bank, int tree) {
    ForestBank alone{};
    alone.trees = 1;
    alone.neutron_thr = 1;
    alone.gamma_thr = -1;
    std::copy(std::begin(bank.node[tree]), std::end(bank.node[tree]), alone.node[0]);
    return forest_eval(alone, event.feature).forest_reject;
}

void print_residual_shares(const char* what, std::vector<double> shares, size_t events) {
    std::sort(shares.begin(), shares.end());
    auto at = [&shares](double q) {
        return shares.empty() ? 0.0 : 100 * shares[size_t(q * double(shares.size() - 1))];
    };
    const size_t large = size_t(shares.end() - std::lower_bound(shares.begin(), shares.end(), 0.01));
    std::printf("%s: %zu of %zu above the residual floor, leaving of FIT_ENERGY %.2f %% at the median, %.2f %% at the "
                "99th and %.2f %% at the 99.9th percentile, at most %.2f %%; %zu (%.2f %% of all) leave 1 %% or more\n",
                what, shares.size(), events, at(0.5), at(0.99), at(0.999), shares.empty() ? 0.0 : 100 * shares.back(),
                large, 100.0 * double(large) / double(std::max<size_t>(events, 1)));
}

void load_fit_bank(Harness& h, int bank, const ForestBank& forest, const std::function<FitPlan(int)>& plan) {
    h.bench.check(h.clear_bank(bank), "CLEAR of bank %d refused", bank);
    for (int c = 0; c < kNumChannels; c++) {
        const FitPlan p = plan(c);
        h.load_fit(bank, c, p.setting, p.weights);
    }
    h.load_bank(bank, forest);
}

void load_fit_bank(Harness& h, int bank, const ForestBank& forest, const FitPlan& every_channel) {
    h.bench.check(h.clear_bank(bank), "CLEAR of bank %d refused", bank);
    h.load_fit(bank, -1, every_channel.setting, every_channel.weights);
    h.load_bank(bank, forest);
}

// bank_held() looks at the last edge, so the hold of a swap shows only from the edge after it. A slot may
// free its bank later than the model's bound for it, which the specification leaves open, so TREE_STATUS
// has to show the bank free as well.
void wait_until_free(Harness& h, int bank) {
    h.run(2);
    while (h.model.bank_held(bank) != 0)
        h.cycle();
    int reads = 0;
    while (h.read(KP_TREE_STATUS) & KP_TREE_STATUS_HELD(uint32_t(bank)))
        reads++;
    if (reads > 0) std::printf("bank %d still held for %d reads after the model's bound\n", bank, reads);
}

// start_with() leaves bank 1 active with the shape forest and no fit, so the fit goes to bank 0 once the
// swap's hold has passed
void start_fit(Harness& h, const std::function<void(int, ChannelSetup&)>& change, const ForestBank& forest,
               const std::function<FitPlan(int)>& plan, uint32_t ring_bytes) {
    start_with(h, change, ring_bytes);
    wait_until_free(h, 0);
    load_fit_bank(h, 0, forest, plan);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to the fit bank");
}

void start_fit(Harness& h, const std::function<void(int, ChannelSetup&)>& change, const ForestBank& forest,
               const FitPlan& every_channel, uint32_t ring_bytes) {
    start_with(h, change, ring_bytes);
    swap_to_fit_bank(h, forest, every_channel);
}

void swap_to_fit_bank(Harness& h, const ForestBank& forest, const FitPlan& every_channel) {
    wait_until_free(h, 0);
    load_fit_bank(h, 0, forest, every_channel);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to the fit bank");
}

int events_off_their_bank(const Harness& h, const std::vector<BankLoad>& loads) {
    int wrong = 0;
    for (const Event& event : h.model.events()) {
        const BankLoad* held = nullptr;
        for (const BankLoad& load : loads)
            if (load.bank == event.bank && load.edge < event.trigger_edge) held = &load;
        wrong += held == nullptr || !event.fit.on || event.fit.start != held->start || event.fit.length != held->length;
    }
    return wrong;
}

void finish_fit_checks(Harness& h, CheckOptions options) {
    options.fit_features = true;
    finish_checks(h, options);
}

}  // namespace kp

using namespace kp;

namespace {

constexpr int kFitFirst = -8;
constexpr int kFitLength = 128;

// Random signed words in both halves, so that every product of a window counts
FitWeights random_weights(uint64_t seed, int start, int length) {
    std::mt19937_64 random(seed);
    FitWeights weights;
    weights.start = start;
    weights.length = length;
    for (auto& phase : weights.word)
        for (int i = 0; i < length; i++)
            phase[i] = uint32_t(random());
    return weights;
}

FitPlan random_plan(Harness& h, int c, int start, int length, const char* name = "fit_weights") {
    return FitPlan{fit_setting_word(true, start, length),
                   random_weights(named_seed(name + std::to_string(c), h.seed), start, length)};
}

// Shape trees beside trees on each fit feature, so that a wrong fit feature usually moves the class
ForestBank fit_test_forest(bool inverted) {
    ForestBank bank = shape_forest(5, inverted);
    bank.trees = 8;
    const int sign = inverted ? -1 : 1;
    bank.node[5][0] = node_threshold(KP_FEAT_FIT_A, 0, child_node(1), child_node(2));
    bank.node[5][1] =
        node_ratio(KP_FEAT_FIT_B, KP_FEAT_FIT_A, 10, 3, child_leaf(3 * sign), child_leaf(-3 * sign));
    bank.node[5][2] = node_threshold(KP_FEAT_FIT_B, 0, child_leaf(2 * sign), child_leaf(-2 * sign));
    bank.node[6][0] = node_threshold(KP_FEAT_FIT_ENERGY, 40000, child_leaf(sign), child_leaf(-sign));
    bank.node[7][0] = node_threshold(KP_FEAT_FIT_RESIDUAL, 0, child_leaf(sign), child_node(1));
    bank.node[7][1] = node_ratio(KP_FEAT_TOTAL, KP_FEAT_FIT_ENERGY, 1, 1, child_leaf(-sign), child_reject());
    return bank;
}

// Trigger sample and fine time of a noise-free pulse on a lane whose baseline has settled on its
// whole offset, by the rules of section Constant-fraction trigger
struct Timing {
    int64_t t = -1;
    int fine = 0;
};

Timing timing_of(double start, double amplitude, bool neutron) {
    const ChannelConfig config = ChannelConfig::decode(standard_channel(0).word);
    Lane lane(0, 0, 0.0);
    lane.add_pulse(make_pulse(start, amplitude, neutron));
    const int64_t first = int64_t(std::floor(start)) - 8;
    std::vector<int64_t> y;
    for (int64_t n = first; n < first + 80; n++)
        y.push_back(64 * int64_t(lane.sample(n).x));

    const size_t delay = size_t(config.cfd_delay);
    auto cfd = [&](size_t k) { return 64 * y[k - delay] - config.cfd_fraction * y[k]; };
    for (size_t a = delay + 1; a < y.size(); a++) {
        if (y[a - 1] >= config.arm_level() || y[a] < config.arm_level()) continue;
        for (size_t k = a; k + 1 < y.size() && k <= a + size_t(config.arm_timeout); k++) {
            if (cfd(k - 1) >= 0 || cfd(k) < 0) continue;
            Timing timing{first + int64_t(k) - 1, 0};
            const int64_t s0 = cfd(k - 1), s1 = cfd(k);
            for (int f = 63; f >= 0; f--)
                if (64 * s0 + f * (s1 - s0) < 0) {
                    timing.fine = f;
                    break;
                }
            return timing;
        }
        break;
    }
    return Timing{};
}

// The start past a whole sample that gives a fine time, from the middle of the longest run of starts
// that give it
double start_for_fine(double amplitude, bool neutron, int fine) {
    constexpr int kSteps = 2048;
    int best_first = -1, best_length = 0, first = -1;
    for (int i = 0; i <= kSteps; i++) {
        const bool hit = i < kSteps && timing_of(1000 + (i + 0.5) / kSteps, amplitude, neutron).fine == fine;
        if (hit && first < 0) first = i;
        if (!hit && first >= 0) {
            if (i - first > best_length) {
                best_first = first;
                best_length = i - first;
            }
            first = -1;
        }
    }
    return best_length == 0 ? -1 : (best_first + best_length / 2.0 + 0.5) / kSteps;
}

// Runs of every window

struct Window {
    int start;
    int length;
};

// Each channel takes eight pulses, a gamma and a neutron aimed at the middle of each phase in turn, far
// enough apart for a window that ends at 1023. Every window must see every phase.
void window_run(Harness& h, const std::function<FitPlan(int)>& plan, const std::function<bool(int)>& muon = {}) {
    constexpr int64_t kSpacing = 1300;
    constexpr double kAmplitude = 1500;
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, fit_test_forest(false), plan);

    double aim[4][2];
    for (int p = 0; p < 4; p++)
        for (int n = 0; n < 2; n++)
            aim[p][n] = start_for_fine(kAmplitude, n, 16 * p + 8);
    const int64_t base = h.model.index() + 400;
    for (int k = 0; k < 8; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const double whole = double(base + kSpacing * k + 13 * c);
            if (muon && muon(c))
                h.lanes[size_t(c)].add_muon(whole + 0.5);
            else
                h.lanes[size_t(c)].add_pulse(make_pulse(whole + aim[k % 4][k / 4], kAmplitude, k >= 4));
        }
    h.run(uint64_t(kSpacing) * 8 + 1500);
    finish_fit_checks(h);

    // The window each event latched, and the phases each channel saw
    int phases[kNumChannels] = {};
    int wrong = 0;
    for (const Event& event : h.model.events()) {
        const FitSetting want = FitSetting::decode(plan(event.channel).setting);
        wrong += event.fit.start != want.start || event.fit.length != want.length || !event.fit.on;
        phases[event.channel] |= 1 << (event.fine >> 4);
    }
    h.bench.check(wrong == 0, "%d events latched a window other than their channel's", wrong);
    for (int c = 0; c < kNumChannels; c++) {
        const FitSetting window = FitSetting::decode(plan(c).setting);
        std::printf("channel %2d window %4d to %4d, phases seen 0x%x\n", c, window.start, window.end(), phases[c]);
        expect_corner(h, phases[c] == 0xF || (muon && muon(c)), "every phase on every window");
    }
}

// TF4: the earliest starts and a window that ends at 1023, four channels each
void fit_start_edges(Harness& h) {
    static const Window kWindows[4] = {{-64, 128}, {-63, 128}, {-62, 128}, {896, 128}};
    window_run(h, [&h](int c) { return random_plan(h, c, kWindows[c / 4].start, kWindows[c / 4].length); });
}

// One-sample and full windows at either end of the offsets, a few lengths between, and on channel 7
// weights at their top under muons held at full scale, which clamp FIT_A, FIT_B and FIT_RESIDUAL
void fit_lengths(Harness& h) {
    static const Window kWindows[kNumChannels] = {{0, 1},    {-64, 1},  {1023, 1}, {3, 1},  {-8, 128}, {0, 128},
                                                  {100, 128}, {-8, 128}, {-8, 2},   {-8, 127}, {500, 1}, {-30, 1},
                                                  {64, 1},   {-1, 128}, {1, 128},  {895, 128}};
    constexpr int kClamp = 7;
    window_run(
        h,
        [&h](int c) {
            FitPlan plan = random_plan(h, c, kWindows[c].start, kWindows[c].length);
            if (c == kClamp)
                for (auto& phase : plan.weights.word)
                    std::fill(std::begin(phase), std::end(phase), KP_FIT_WORD(32767, 32767));
            return plan;
        },
        [](int c) { return c == kClamp; });

    int clamped = 0;
    for (const Event& event : h.model.events())
        clamped += event.channel == kClamp && event.feature[KP_FEAT_FIT_A] == INT32_MAX &&
                   event.feature[KP_FEAT_FIT_RESIDUAL] == INT32_MIN;
    expect_corner(h, clamped >= 4, "FIT_A and FIT_RESIDUAL at their clamps");
}

// Fine times on each side of each phase boundary, on noise-free lanes with random weights. Channel c
// has its own amplitude and weights.
void fit_phase_boundaries(Harness& h) {
    constexpr int kFines[8] = {15, 16, 31, 32, 47, 48, 63, 0};
    constexpr int64_t kSpacing = 700;
    h.reset();
    quiet_lanes(h);
    start_fit(h, [](int, ChannelSetup&) {}, fit_test_forest(false),
              [&h](int c) { return random_plan(h, c, kFitFirst, kFitLength); });

    const int64_t base = h.model.index() + 400;
    std::map<std::pair<int, int64_t>, int> planned;
    for (int c = 0; c < kNumChannels; c++) {
        const double amplitude = 400 + 150 * c;
        for (int k = 0; k < 8; k++) {
            const double fraction = start_for_fine(amplitude, c & 1, kFines[k]);
            h.bench.check(fraction >= 0, "no start gives fine time %d at %.0f LSB", kFines[k], amplitude);
            const int64_t whole = base + kSpacing * k + 17 * c;
            const Timing timing = timing_of(double(whole) + fraction, amplitude, c & 1);
            planned[{c, timing.t}] = kFines[k];
            h.lanes[size_t(c)].add_pulse(make_pulse(double(whole) + fraction, amplitude, c & 1));
        }
    }
    h.run(uint64_t(kSpacing) * 8 + 1000);
    finish_fit_checks(h);

    int reached = 0;
    for (const Event& event : h.model.events()) {
        const auto found = planned.find({event.channel, event.t});
        if (found == planned.end()) continue;
        reached += event.fine == found->second;
    }
    std::printf("%d of %zu events at their planned fine time\n", reached, planned.size());
    expect_corner(h, reached == int(planned.size()), "every planned fine time");
}

// Faults in the part of the window past the other gates

enum SpanFault { kSpanGap, kSpanOverrange, kSpanEdge };

// Window 150 to 277 past the gates' end at 199. A fault at 200, 240 or 277 lies in the span with the
// fit on and outside it without, and one at 279 lies outside both. Channel c takes fault kind c % 3.
void fit_span_faults(Harness& h) {
    constexpr int kOffsets[4] = {200, 240, 277, 279};
    constexpr int kWindowEnd = 277;
    constexpr int64_t kSpacing = 900;
    constexpr double kAmplitude = 1500;
    const uint32_t want_reason[3] = {KP_REASON_GAP, KP_REASON_OVERRANGE, KP_REASON_PU_IN};
    h.reset();
    quiet_lanes(h);
    start_fit(h, [](int, ChannelSetup& s) { s.word[11] = 40u << 16; }, shape_forest(8, false),
              [](int) { return use_case_fit(150, 128); });
    const double fraction = start_for_fine(kAmplitude, false, 20);

    // Bank 0 has the window and bank 1 none, so the second pass runs without it
    struct Placed {
        int channel;
        int64_t t;
        int offset;
        bool fit;
    };
    std::vector<Placed> placed;
    for (int pass = 0; pass < 2; pass++) {
        const int64_t base = h.model.index() + 400;
        for (int k = 0; k < 4; k++)
            for (int c = 0; c < kNumChannels; c++) {
                const int64_t whole = base + kSpacing * k + 11 * c;
                const bool neutron = c >= 12;
                Lane& lane = h.lanes[size_t(c)];
                lane.add_pulse(make_pulse(double(whole) + fraction, kAmplitude, neutron));
                const int64_t t = timing_of(double(whole) + fraction, kAmplitude, neutron).t;
                const int64_t at = t + kOffsets[k];
                switch (c % 3) {
                case kSpanGap:
                    lane.add_fault(Fault{Fault::kValidGap, at, at, 0, 0, 0, 0});
                    break;
                case kSpanOverrange:
                    lane.add_fault(Fault{Fault::kOverrange, at, at, 0, 0, 0, 0});
                    break;
                default:
                    // A 400 LSB pulse stands 40 LSB over the tail at its first sample
                    lane.add_pulse(make_pulse(double(at) - 1 + 0.37, 400, false));
                }
                placed.push_back(Placed{c, t, kOffsets[k], pass == 0});
            }
        h.run(uint64_t(kSpacing) * 4 + 600);
        if (pass == 0) {
            h.bench.check(h.model.active_bank() == 0, "the first pass ran on bank %d", h.model.active_bank());
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to the bank without the fit");
        }
    }
    finish_fit_checks(h);

    // The reasons the specification gives, from the stimulus alone
    std::map<std::pair<int, uint64_t>, Record> records;
    for (const Record& record : h.received)
        records[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;
    const std::vector<Event> events = h.model.events();
    int wrong = 0, inside = 0;
    for (const Placed& p : placed) {
        const Event* event = nullptr;
        for (const Event& e : events)
            if (e.channel == p.channel && e.t == p.t) event = &e;
        const auto found = event ? records.find({p.channel, event->timestamp}) : records.end();
        if (found == records.end()) {
            wrong++;
            continue;
        }
        const bool in_span = p.fit && p.offset <= kWindowEnd;
        const uint32_t reason = want_reason[p.channel % 3];
        inside += in_span;
        const uint32_t reasons = KP_REC_REASONS(found->second.data());
        // A pulse in the last samples of the span can also meet the stuck-to-the-end rule
        const uint32_t stuck = reason == KP_REASON_PU_IN && in_span ? KP_REASON_STUCK : 0;
        const uint32_t allowed = reason | KP_REASON_FOREST | stuck;
        if (((reasons & reason) != 0) != in_span || (reasons & ~allowed) != 0) {
            if (wrong++ < 10)
                std::printf("  channel %d t %lld fault at %+d, fit %d: reasons 0x%03x\n", p.channel, (long long)p.t,
                            p.offset, p.fit, reasons);
        }
    }
    h.bench.check(wrong == 0, "%d events with other reasons than their fault gives", wrong);
    expect_corner(h, inside == 3 * kNumChannels, "faults inside the window past the gates");
}

// FIT clear with a window written, FIT set over weights that only the CLEAR wrote, and FIT set with
// weights, on channels 0 to 5, 6 to 10 and 11 to 15. The records carry FIT_A and FIT_B. A gap at
// t + 230 lies in the span of the last group only.
void fit_clear(Harness& h) {
    constexpr int64_t kSpacing = 800;
    constexpr int kGapOffset = 230;
    auto group = [](int c) { return c < 6 ? 0 : (c < 11 ? 1 : 2); };
    h.reset();
    start_with(h, [](int, ChannelSetup& s) { s.word[0] |= KP_CH_CTRL_FIT_RECORD; });
    wait_until_free(h, 0);
    h.bench.check(h.clear_bank(0), "CLEAR of bank 0 refused");
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t setting = group(c) == 0 ? (c & 1 ? 0x0000'0384u : 0x0080'0FF8u)
                                               : fit_setting_word(true, 100 + 8 * c, 128 - 4 * c);
        if (group(c) == 1)
            h.bench.check(h.write_fit_setting(0, c, setting), "setting of channel %d refused", c);
        else
            h.load_fit(0, c, setting, random_weights(named_seed("clear" + std::to_string(c), h.seed), 0, 128));
    }
    h.load_bank(0, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 0");

    const int64_t base = h.model.index() + 400;
    for (int k = 0; k < 6; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const double at = double(base + kSpacing * k + 9 * c) + 0.1 * k;
            h.lanes[size_t(c)].add_pulse(make_pulse(at, 500 + 400 * k, k & 1));
            if (k >= 3) h.lanes[size_t(c)].add_fault(Fault{Fault::kValidGap, int64_t(at) + 2 + kGapOffset,
                                                            int64_t(at) + 2 + kGapOffset, 0, 0, 0, 0});
        }
    h.run(uint64_t(kSpacing) * 6 + 800);
    finish_fit_checks(h);

    // From the specification: FIT clear leaves the window out of the event, and FIT_A and FIT_B are 0
    // over cleared weights
    int wrong = 0, counted[3] = {}, gaps = 0;
    for (const Event& event : h.model.events()) {
        const uint32_t* record = nullptr;
        for (const Record& r : h.received)
            if (int(KP_REC_CHANNEL(r.data())) == event.channel && KP_REC_TIMESTAMP(r.data()) == event.timestamp)
                record = r.data();
        if (record == nullptr) continue;
        const int g = group(event.channel);
        counted[g]++;
        const bool zero = KP_REC_SHORT(record) == 0 && KP_REC_TAIL(record) == 0;
        const bool fields = g == 0   ? zero && event.close - event.t == 199 &&
                                         std::all_of(event.feature + 8, event.feature + 12, [](int32_t f) { return f == 0; })
                            : g == 1 ? zero && event.feature[KP_FEAT_FIT_ENERGY] > 0
                                     : !zero;
        bool gap_placed = false;
        for (const Fault& f : h.lanes[size_t(event.channel)].faults())
            gap_placed |= f.kind == Fault::kValidGap && f.first >= event.t + 200 && f.first <= event.t + 260;
        gaps += gap_placed && g != 0;
        const bool gap_right = ((KP_REC_REASONS(record) & KP_REASON_GAP) != 0) == (gap_placed && g != 0);
        if ((!fields || !gap_right || !KP_REC_FIT_RECORD(record)) && wrong++ < 10)
            std::printf("  channel %d t %lld group %d: SHORT %d TAIL %d, close at %+lld, reasons 0x%03x\n",
                        event.channel, (long long)event.t, g, KP_REC_SHORT(record), KP_REC_TAIL(record),
                        (long long)(event.close - event.t), KP_REC_REASONS(record));
    }
    h.bench.check(wrong == 0, "%d records against the fit settings", wrong);
    expect_corner(h, counted[0] >= 30 && counted[1] >= 25 && counted[2] >= 25 && gaps >= 25,
                  "events of every group, and gaps in the windows");
}

// Bank use

// TF1: SWAP against events that arm and trigger around it, with other windows, weights and trees in the
// two banks, then windows and weights changed by swaps under Poisson pulses. One random plan serves every
// channel of a bank here, so that the loads stay short.
void fit_swap_edges(Harness& h) {
    static constexpr Window kFirst[2] = {{-8, 128}, {0, 96}};
    static constexpr Window kLater[4] = {{-20, 64}, {10, 128}, {-64, 100}, {40, 30}};
    constexpr int64_t kPeriod = 5000;
    h.reset();
    std::vector<BankLoad> loads;
    start_fit(h, [](int, ChannelSetup&) {}, fit_test_forest(false),
              random_plan(h, -1, kFirst[0].start, kFirst[0].length, "bank0"));
    loads.push_back(BankLoad{h.model.index() - 1, 0, kFirst[0].start, kFirst[0].length});
    wait_until_free(h, 1);
    load_fit_bank(h, 1, fit_test_forest(true), random_plan(h, -1, kFirst[1].start, kFirst[1].length, "bank1"));
    loads.push_back(BankLoad{h.model.index() - 1, 1, kFirst[1].start, kFirst[1].length});

    // Channels start one sample apart, so that arms and triggers fall on consecutive edges around the swap
    std::vector<std::pair<int64_t, int>> swaps;
    for (int round = 0; round < 8; round++) {
        const int64_t base = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[size_t(c)].add_pulse(make_pulse(double(base + c) + 0.25 * (round % 4), 1500, c & 1));
        const int old_bank = h.model.active_bank();
        while (h.model.index() < base + round)
            h.cycle();
        const ApbAccess swap = h.write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
        h.bench.check(!swap.slverr, "SWAP refused");
        swaps.emplace_back(swap.index, old_bank);
        h.run(600);
    }

    // A new window and weights in the idle bank, CLEAR included, while pulses come
    for (int change = 0; change < 4; change++) {
        const int64_t now = h.model.index();
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[size_t(c)].poisson(1.0 / 1000, now + 50, now + kPeriod, 0.4, 300, 3000);
        const int idle = 1 - h.model.active_bank();
        wait_until_free(h, idle);
        const Window window = kLater[change];
        load_fit_bank(h, idle, fit_test_forest(change & 1),
                      random_plan(h, -1, window.start, window.length, ("later" + std::to_string(change)).c_str()));
        loads.push_back(BankLoad{h.model.index() - 1, idle, window.start, window.length});
        h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP");
        run_until(h, now + kPeriod);
    }
    h.run(1500);
    finish_fit_checks(h);

    // The bank rule of section Bank use on the records, and the window of the latched bank in the model
    std::map<std::pair<int, uint64_t>, Record> records;
    for (const Record& record : h.received)
        records[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;
    int arms[5] = {}, triggers[3] = {}, wrong_bank = 0;
    for (const Event& event : h.model.events())
        for (const auto& swap : swaps) {
            const int64_t arm = event.arm - swap.first;
            const int64_t trigger = event.trigger_edge - swap.first;
            if (trigger < -20 || trigger > 20) continue;
            if (arm >= -2 && arm <= 2) arms[arm + 2]++;
            if (trigger >= -1 && trigger <= 1) triggers[trigger + 1]++;
            const auto found = records.find({event.channel, event.timestamp});
            const int want = trigger <= 0 ? swap.second : 1 - swap.second;
            if (found == records.end() || int(KP_REC_BANK(found->second.data())) != want) wrong_bank++;
        }
    const int wrong_window = events_off_their_bank(h, loads);
    std::printf("arms at swap edge -2 to +2: %d %d %d %d %d, triggers at -1 to +1: %d %d %d\n", arms[0], arms[1],
                arms[2], arms[3], arms[4], triggers[0], triggers[1], triggers[2]);
    h.bench.check(wrong_bank == 0, "%d events near a swap latched the other bank", wrong_bank);
    h.bench.check(wrong_window == 0, "%d events took a window their bank did not hold", wrong_window);
    for (int count : arms)
        expect_corner(h, count >= 3, "arms at each edge from two before the swap to two after");
    for (int count : triggers)
        expect_corner(h, count >= 3, "triggers at the swap edge and either side of it");

    int per_window[4] = {};
    for (const Event& event : h.model.events())
        for (int w = 0; w < 4; w++)
            per_window[w] += event.fit.start == kLater[w].start && event.fit.length == kLater[w].length;
    for (int count : per_window)
        expect_corner(h, count >= 20, "events on every window loaded mid-run");
}

// Load rules

struct SettingCase {
    uint32_t word;
    bool accepted;
};

// Section Load rules, with the examples of section Fit registers
const SettingCase kSettingCases[] = {
    {0x8080'0FF8u, true},  {0x8080'0384u, false}, {0x0000'0384u, true},  {0x8001'03FFu, true},
    {0x8080'0380u, true},  {0x8080'0381u, false}, {0x8080'0FC0u, true},  {0x0000'0FBFu, false},
    {0x0000'0400u, false}, {0x0081'0000u, false}, {0x8000'0000u, false}, {0x0000'0000u, true},
    {0x7F00'F000u, true},  {0xFFFF'FFFFu, false}, {0x8001'0FC0u, true},  {0x0080'0FBFu, false},
};

// Addresses of the fit region that name no register
const uint32_t kUnnamed[] = {0x30800u, 0x30FFCu, 0x31800u, 0x32044u, 0x320FCu, 0x32144u, 0x32200u, 0x32FFCu,
                             0x33000u, 0x3FFFCu};

uint32_t tree_status(Harness& h) { return h.read(KP_TREE_STATUS); }

// Tree nodes and counts of a forest without VALIDATE
void write_trees(Harness& h, int bank, const ForestBank& forest) {
    h.expect_write(KP_TREE_BANK_TREES(bank), uint32_t(forest.trees), false, "tree count");
    for (int t = 0; t < forest.trees; t++)
        for (int n = 0; n < kTreeNodes; n++)
            if (forest.node[t][n] != 0 || n == 0) {
                h.expect_write(KP_TREE_NODE_LO(bank, t, n), uint32_t(forest.node[t][n]), false, "node low word");
                h.expect_write(KP_TREE_NODE_HI(bank, t, n), uint32_t(forest.node[t][n] >> 32), false, "node high word");
            }
}

void expect_validate(Harness& h, int bank, bool refused, const char* what) {
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(uint32_t(bank)), refused, what);
}

// The standard set, the ring and RUN after a reset, with no bank loaded
void start_without_bank(Harness& h) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++)
        h.configure_channel(c, standard_channel(h.lanes[size_t(c)].offset()));
    h.commit();
    h.start_ring(16384);
    h.set_run(true);
}

// Settings, weights and broadcasts against the write rules, VALIDATE with and without FIT before a CLEAR,
// and writes to the active bank and to a bank that slots hold
void fit_load_rules(Harness& h) {
    const ForestBank forest = use_case_fit_forest(kFitFirst, kFitLength);
    start_without_bank(h);

    // VALIDATE with FIT set is refused before a CLEAR since reset, and accepted with FIT clear everywhere
    write_trees(h, 1, forest);
    h.expect_write(KP_FIT_SETTING(1, 5), 0x8080'0FF8u, false, "fit setting");
    h.bench.check(!(tree_status(h) & KP_TREE_STATUS_FAILED(1)), "bank 1 failed before any refused write");
    expect_validate(h, 1, true, "VALIDATE with FIT set before a CLEAR");
    h.expect_write(KP_FIT_SETTING_ALL(1), 0x0080'0FF8u, false, "broadcast setting with FIT clear");
    expect_validate(h, 1, false, "VALIDATE with FIT clear before a CLEAR");
    h.expect_write(KP_FIT_WEIGHT(1, 9, 3, 127), 0x1234'5678u, false, "weight word");
    h.bench.check(!(tree_status(h) & KP_TREE_STATUS_VALID(1)), "bank 1 still valid after a weight write");

    // Setting words, each followed by a read of its channel
    int refused = 0;
    for (size_t i = 0; i < sizeof kSettingCases / sizeof kSettingCases[0]; i++) {
        const SettingCase& entry = kSettingCases[i];
        const uint32_t address = KP_FIT_SETTING(1, uint32_t(i % kNumChannels));
        const uint32_t before = h.read(address);
        h.expect_write(address, entry.word, !entry.accepted, "fit setting");
        const uint32_t after = h.read(address);
        h.bench.check(after == (entry.accepted ? entry.word & FitSetting::kFields : before),
                      "setting 0x%08x reads back 0x%08x", entry.word, after);
        refused += !entry.accepted;
        if (refused == 1 && !entry.accepted)
            h.bench.check(tree_status(h) & KP_TREE_STATUS_FAILED(1), "a refused setting left bank 1 not failed");
    }

    // Broadcasts: every channel or none
    h.expect_write(KP_FIT_SETTING_ALL(1), 0x8040'0010u, false, "broadcast setting");
    h.expect_write(KP_FIT_SETTING_ALL(1), 0x8080'0384u, true, "broadcast setting past 1023");
    h.expect_write(KP_FIT_WEIGHT(1, 4, 2, 17), 0x0BAD'F00Du, false, "weight word");
    h.expect_write(KP_FIT_WEIGHT_ALL(1, 2, 17), KP_FIT_WORD(-3, 77), false, "broadcast weight");
    for (int c = 0; c < kNumChannels; c++) {
        h.bench.check(h.read(KP_FIT_SETTING(1, uint32_t(c))) == 0x8040'0010u, "channel %d missed the broadcast", c);
        h.bench.check(h.read(KP_FIT_WEIGHT(1, uint32_t(c), 2, 17)) == KP_FIT_WORD(-3, 77),
                      "channel %d missed the broadcast weight", c);
    }
    bool slverr = true;
    h.bench.check(h.read(KP_FIT_SETTING_ALL(1), &slverr) == 0 && !slverr, "FIT_SETTING_ALL reads other than 0");
    h.bench.check(h.read(KP_FIT_WEIGHT_ALL(1, 3, 127), &slverr) == 0 && !slverr, "FIT_WEIGHT_ALL reads other than 0");
    for (uint32_t address : kUnnamed) {
        h.bench.check(h.read(address, &slverr) == 0 && slverr, "read of 0x%05x answered", address);
        h.expect_write(address, 0xFFFF'FFFFu, true, "unnamed fit address");
    }

    // A CLEAR lets bank 1 validate with FIT set
    expect_validate(h, 1, true, "VALIDATE of a failed bank");
    h.bench.check(h.clear_bank(1), "CLEAR of bank 1 refused");
    h.bench.check(!(tree_status(h) & KP_TREE_STATUS_FAILED(1)), "CLEAR left bank 1 failed");
    const FitPlan plan = use_case_fit(kFitFirst, kFitLength);
    h.load_fit(1, -1, plan.setting, plan.weights);
    h.load_bank(1, forest);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");

    // The active bank refuses every fit write and stays not failed; its settings still read
    h.expect_write(KP_FIT_SETTING(1, 0), 0x8080'0FF8u, true, "setting of the active bank");
    h.expect_write(KP_FIT_SETTING_ALL(1), 0x8080'0FF8u, true, "broadcast setting of the active bank");
    h.expect_write(KP_FIT_WEIGHT(1, 0, 0, 0), 0u, true, "weight of the active bank");
    h.expect_write(KP_FIT_WEIGHT_ALL(1, 0, 0), 0u, true, "broadcast weight of the active bank");
    h.bench.check(h.read(KP_FIT_SETTING(1, 7), &slverr) == plan.setting && !slverr, "active setting unreadable");
    h.bench.check(!(tree_status(h) & KP_TREE_STATUS_FAILED(1)), "a write to the active bank set its failed flag");

    // Bank 0 validates without a CLEAR because its settings have FIT clear. Pulses on every channel hold
    // bank 1 across the swap to bank 0.
    wait_until_free(h, 0);
    h.load_bank(0, shape_forest(8, false));
    const int64_t base = h.model.index() + 40;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(make_pulse(double(base + 3 * c), 1000, c & 1));
    run_until(h, base + 3 * kNumChannels + 10);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 0");
    h.run(40);
    const bool held = h.model.bank_held(1) != 0;
    h.expect_write(KP_FIT_SETTING(1, 2), 0x8080'0FF8u, true, "setting of a held bank");
    h.expect_write(KP_FIT_WEIGHT_ALL(1, 1, 1), 0u, true, "broadcast weight of a held bank");
    expect_validate(h, 1, true, "VALIDATE of a held bank");
    h.bench.check(!(tree_status(h) & KP_TREE_STATUS_FAILED(1)), "a write to a held bank set its failed flag");
    wait_until_free(h, 1);
    h.expect_write(KP_FIT_SETTING(1, 2), 0x8080'0FF8u, false, "setting of the freed bank");
    expect_corner(h, held, "bank 1 held by slots after the swap");
    finish_fit_checks(h);
}

// TF2: events before the first swap latch an invalid bank, and a bank whose weights only the CLEAR wrote
// fits with w1 = w2 = 0
void fit_first_swap(Harness& h) {
    constexpr int64_t kSpacing = 700;
    start_without_bank(h);
    int64_t base = h.model.index() + 300;
    for (int k = 0; k < 3; k++)
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[size_t(c)].add_pulse(make_pulse(double(base + kSpacing * k + 7 * c), 600 + 700 * k, k & 1));
    run_until(h, base + kSpacing * 3);

    h.bench.check(h.clear_bank(1), "CLEAR of bank 1 refused");
    h.expect_write(KP_FIT_SETTING_ALL(1), fit_setting_word(true, kFitFirst, kFitLength), false, "broadcast setting");
    h.load_bank(1, use_case_fit_forest(kFitFirst, kFitLength));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "first swap");
    base = h.model.index() + 300;
    for (int k = 0; k < 3; k++)
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[size_t(c)].add_pulse(make_pulse(double(base + kSpacing * k + 7 * c), 600 + 700 * k, k & 1));
    h.run(uint64_t(kSpacing) * 3 + 800);
    finish_fit_checks(h);

    int before = 0, after = 0, wrong = 0;
    for (const Event& event : h.model.events()) {
        const int32_t* f = event.feature;
        if (event.bank == 0) {
            before++;
            wrong += f[8] != 0 || f[9] != 0 || f[10] != 0 || f[11] != 0;
        } else {
            after++;
            wrong += f[8] != 0 || f[9] != 0 || f[10] <= 0 || f[11] != f[10];
        }
    }
    const uint32_t table = KP_REASON_FOREST | KP_REASON_TABLE;
    for (const Record& record : h.received)
        wrong += KP_REC_BANK(record.data()) == 0 &&
                 (KP_REC_CLASS(record.data()) != KP_CLASS_REJECT || (KP_REC_REASONS(record.data()) & table) != table);
    h.bench.check(wrong == 0, "%d events against an invalid bank or cleared weights", wrong);
    expect_corner(h, before == 3 * kNumChannels && after == 3 * kNumChannels, "events before and after the first swap");
}

// CLEAR walks with accesses during them: those that wait complete after the walk, the others inside it
void fit_clear_walk(Harness& h) {
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength),
              use_case_fit(kFitFirst, kFitLength));
    const int64_t first = h.model.index() + 100;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 800, first, first + 5000, 0.4, 300, 3000);
    h.run(200);
    wait_until_free(h, 1);

    // Accesses queued behind the CLEAR: five that do not wait, then a weight read that does
    const ApbAccess clear = h.write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    h.bench.check(!clear.slverr, "CLEAR refused");
    std::vector<std::shared_ptr<ApbAccess>> quick = {
        h.post(KP_TREE_STATUS, 0, false), h.post(KP_ID, 0, false), h.post(KP_TREE_NODE_LO(1, 0, 0), 0, true),
        h.post(KP_TREE_CTRL, KP_TREE_CMD_SWAP, true), h.post(KP_TREE_BANK_TREES(1), 1, true)};
    const auto weight = h.post(KP_FIT_WEIGHT(1, 3, 2, 5), 0, false);
    const auto status = h.post(KP_TREE_STATUS, 0, false);
    while (!status->done)
        h.cycle();
    for (const auto& access : quick)
        h.bench.check(access->index <= clear.index + 20, "access to 0x%05x waited for the walk until edge %lld",
                      access->address, (long long)(access->index - clear.index));
    h.bench.check(quick[3]->slverr, "SWAP to a bank being cleared accepted");
    h.bench.check(weight->index > clear.index + kFitWalkCycles, "weight read completed inside the walk");
    h.bench.check(status->rdata & KP_TREE_STATUS_CLEARED(1), "CLEARED of bank 1 not set after the walk");

    // TREE_STATUS back to back through a second walk
    const ApbAccess second = h.write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    int walking = 0;
    while (h.model.index() < second.index + kFitWalkCycles + 8)
        walking += (h.read(KP_TREE_STATUS) & KP_TREE_STATUS_WALK) != 0;
    std::printf("TREE_STATUS showed WALK in %d reads\n", walking);
    expect_corner(h, walking >= 80, "reads through the walk");

    // VALIDATE, CLEAR and fit writes while a walk runs wait, and are then decided as usual
    const ApbAccess third = h.write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    const auto validate = h.post(KP_TREE_CTRL, KP_TREE_CMD_VALIDATE | KP_TREE_CMD_BANK(1), true);
    const auto again = h.post(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1), true);
    const auto setting = h.post(KP_FIT_SETTING_ALL(1), 0x8080'0FF8u, true);
    const auto broadcast = h.post(KP_FIT_WEIGHT_ALL(1, 1, 9), 0x0001'0001u, true);
    while (!broadcast->done)
        h.cycle();
    h.bench.check(validate->slverr && !again->slverr && !setting->slverr && !broadcast->slverr,
                  "VALIDATE, CLEAR and fit writes after a walk: %d %d %d %d", validate->slverr, again->slverr,
                  setting->slverr, broadcast->slverr);
    h.bench.check(again->index > third.index + kFitWalkCycles && setting->index > again->index + kFitWalkCycles,
                  "a CLEAR or a write completed inside a walk");

    // Every setting and a stride of weights of the cleared bank
    for (int c = 0; c < kNumChannels; c++) {
        h.read(KP_FIT_SETTING(1, uint32_t(c)));
        for (int i = c % 7; i < kFitEntries; i += 19)
            h.read(KP_FIT_WEIGHT(1, uint32_t(c), uint32_t(i % 4), uint32_t(i)));
    }
    h.run(2000);
    finish_fit_checks(h);
}

// Host reads of the bank channel 5 fits with, active or held after a swap in the middle of a window,
// each within 160 wait states
void fit_held_read(Harness& h) {
    constexpr int kChannel = 5;
    constexpr int kEvents = 30;
    constexpr int64_t kSpacing = 450;
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength),
              random_plan(h, -1, kFitFirst, kFitLength));
    wait_until_free(h, 1);
    load_fit_bank(h, 1, use_case_fit_forest(kFitFirst, kFitLength), use_case_fit(0, 100));

    const int64_t base = h.model.index() + 200;
    for (int k = 0; k < kEvents; k++)
        h.lanes[kChannel].add_pulse(make_pulse(double(base + kSpacing * k) + 0.17 * k, 600 + 60 * k, k & 1));
    std::mt19937_64 random(named_seed("reads", h.seed));
    int longest = 0, reads = 0, inside[2] = {};
    int next_swap = 2;
    while (h.model.index() < base + kSpacing * kEvents) {
        // A swap 40 samples into every fifth window leaves that event holding the old bank
        if (h.model.index() >= base + kSpacing * next_swap + 40) {
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap inside a window");
            next_swap += 5;
        }

        // The bank of the channel's latest slot, else the active one
        const ChannelModel::Slot* latest = nullptr;
        for (const auto& slot : h.model.channel(kChannel).slot)
            if (slot.used && (latest == nullptr || slot.held_until > latest->held_until)) latest = &slot;
        const bool open = latest != nullptr && h.model.index() <= latest->held_until;
        const uint32_t bank = uint32_t(open ? latest->bank : h.model.active_bank());
        const uint32_t channel = random() % 4 == 0 ? 6 : kChannel;
        const uint32_t address = KP_FIT_WEIGHT(bank, channel, uint32_t(random() % 4), uint32_t(random() % 128));
        const auto read = h.post(address, 0, false);
        const uint64_t from = h.bench.cycle();
        while (!read->done)
            h.cycle();
        const int waits = int(h.bench.cycle() - from) - 2;
        longest = std::max(longest, waits);
        reads++;
        h.bench.check(!read->slverr && waits <= 160, "read of 0x%05x %s after %d wait states", address,
                      read->slverr ? "refused" : "answered", waits);
        if (open && channel == kChannel) inside[int(bank) != h.model.active_bank()]++;
    }
    h.run(1000);
    finish_fit_checks(h);
    std::printf("%d weight reads, longest wait %d cycles, %d of the active and %d of a held bank during a window\n",
                reads, longest, inside[0], inside[1]);
    expect_corner(h, inside[0] >= 80 && inside[1] >= 10, "reads of the active and of a held bank during a window");
}

// TF5: FIT_RECORD changed by commits under Poisson pulses, on the odd channels one commit later than on
// the even ones
void fit_record_select(Harness& h) {
    constexpr int64_t kLength = 36000;
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength),
              use_case_fit(kFitFirst, kFitLength));
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 600, first, first + kLength, 0.4, 300, 3000);

    std::vector<int64_t> commits;
    for (int round = 0; h.model.index() < first + kLength; round++) {
        h.run(3000);
        for (int c = 0; c < kNumChannels; c++) {
            ChannelSetup setup = standard_channel(h.lanes[size_t(c)].offset());
            if (((round + (c & 1)) & 1) != 0) setup.word[0] |= KP_CH_CTRL_FIT_RECORD;
            h.configure_channel(c, setup);
        }
        commits.push_back(h.write(KP_COMMIT, KP_COMMIT_GO).index);
    }
    h.run(1000);
    finish_fit_checks(h);

    int carried[2] = {}, straddle[2] = {};
    for (const Record& record : h.received)
        carried[KP_REC_FIT_RECORD(record.data())]++;
    for (const Event& event : h.model.events())
        for (int64_t commit : commits)
            if (event.t > commit - 300 && event.t < commit + 300) straddle[event.fit_record]++;
    std::printf("records with FIT_A and FIT_B %d, with SHORT and TAIL %d; near a commit %d and %d\n", carried[1],
                carried[0], straddle[1], straddle[0]);
    expect_corner(h, carried[0] >= 200 && carried[1] >= 200 && straddle[0] >= 20 && straddle[1] >= 20,
                  "records of both kinds, also next to the commits");
}

// Windows that end last close the event: pairs of channels with the same noise-free pulse, one closing by
// its window and one by its gates at the same offset, and every channel at once
void fit_close_together(Harness& h) {
    static constexpr Window kLate{100, 128};
    static constexpr Window kEven{152, 24};
    h.reset();
    quiet_lanes(h);
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength), [&h](int c) {
        if (c >= 12) return FitPlan{fit_setting_word(false, kFitFirst, kFitLength), FitWeights{}};
        const Window w = c < 8 ? kLate : kEven;
        return random_plan(h, c, w.start, w.length);
    });
    const std::vector<std::vector<int>> groups = {{0, 1}, {3, 9}, {8, 12}, {9, 13, 15}, {0, 1, 2, 3, 4, 5, 6, 7},
                                                  {8, 9, 10, 11, 12, 13, 14, 15}};
    double at = double(h.model.index()) + 400;
    for (const auto& group : groups) {
        for (int c : group)
            h.lanes[size_t(c)].add_pulse(make_pulse(at, 1400, group.size() % 2 == 1));
        at += 700;
    }
    h.run(700 * groups.size() + 800);
    finish_fit_checks(h);

    std::map<int64_t, std::vector<const Event*>> by_close;
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events)
        by_close[event.close].push_back(&event);
    size_t largest = 0;
    int mixed = 0;
    for (const auto& entry : by_close) {
        largest = std::max(largest, entry.second.size());
        bool fit = false, gates = false;
        for (const Event* event : entry.second)
            (event->fit.on ? fit : gates) = true;
        mixed += fit && gates;
    }
    for (size_t i = 0; i < h.received.size() && i < events.size(); i++)
        h.bench.check(int(KP_REC_CHANNEL(h.received[i].data())) == events[i].channel,
                      "record %zu from channel %u, close order has channel %d", i, KP_REC_CHANNEL(h.received[i].data()),
                      events[i].channel);
    expect_corner(h, largest == 8 && mixed >= 2, "eight closes together, and closes of a window with closes of gates");
}

// A reset in the middle of the windows, with fit accesses from the first cycle after it, and a CLEAR walk
// cut by a reset
void fit_reset(Harness& h) {
    const FitPlan plan = use_case_fit(kFitFirst, kFitLength);
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength), plan);
    const int64_t base = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(make_pulse(double(base + 5 * c), 1200, c & 1));
    run_until(h, base + 5 * kNumChannels + 40);
    const bool open = h.model.triggers() == kNumChannels && h.model.events().empty();

    h.reset();
    const auto setting = h.post(KP_FIT_SETTING(0, 3), 0, false);
    const auto weight = h.post(KP_FIT_WEIGHT(1, 2, 1, 7), 0x1234'5678u, true);
    const auto kept = h.post(KP_FIT_WEIGHT(0, 4, 2, 60), 0, false);
    while (!kept->done)
        h.cycle();
    h.bench.check(setting->index <= 2 && !setting->slverr && setting->rdata == 0,
                  "setting read after reset: edge %lld, PSLVERR %d, 0x%08x", (long long)setting->index, setting->slverr,
                  setting->rdata);
    h.bench.check(!weight->slverr && !kept->slverr && kept->rdata == plan.weights.word[2][60],
                  "weights after reset: write %d, read 0x%08x", weight->slverr, kept->rdata);

    // The reset cleared CLEARED, so FIT set blocks VALIDATE again
    h.expect_write(KP_FIT_SETTING(1, 0), 0x8080'0FF8u, false, "setting after reset");
    write_trees(h, 1, shape_forest(8, false));
    expect_validate(h, 1, true, "VALIDATE with FIT set after a reset");

    // A reset inside a walk leaves the bank uncleared, and the run after it starts from the beginning
    const ApbAccess clear = h.write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(1));
    h.bench.check(!clear.slverr, "CLEAR refused");
    h.run(100);
    h.reset();
    h.bench.check(!(h.read(KP_TREE_STATUS) & (KP_TREE_STATUS_CLEARED(1) | KP_TREE_STATUS_WALK)),
                  "CLEARED or WALK after a reset inside the walk");
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength), plan);
    const int64_t again = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(make_pulse(double(again + 5 * c), 1200, c & 1));
    h.run(1000);
    finish_fit_checks(h);
    expect_corner(h, open, "events open in their windows at the reset");
}

// Without the fit

// BUILD, the fit region, CH_CTRL.FIT_RECORD, CLEAR without a walk and nodes on features 8 to 11. Bank 0
// tests them with THRESHOLD nodes that every event passes the same way (NEUTRON), and bank 1 with RATIO
// nodes whose Y is a fit feature (REJECT).
void fit_minimal(Harness& h) {
    h.bench.check(!TB_ENABLE_FIT, "fit_minimal runs on the build without the fit");
    h.reset();
    const uint32_t build = h.read(KP_BUILD);
    h.bench.check(build == Harness::build_register() && !(build & KP_BUILD_FIT), "BUILD 0x%08x", build);
    const uint32_t region[] = {0x20000u, 0x20004u, 0x2000Cu, 0x2F7FCu, 0x28804u, 0x30000u, 0x31204u,
                               0x32000u, 0x32040u, 0x3213Cu, 0x32200u, 0x3FFFCu};
    bool slverr = false;
    for (uint32_t address : region) {
        h.bench.check(h.read(address, &slverr) == 0 && slverr, "read of 0x%05x answered", address);
        h.expect_write(address, 0x8080'0FF8u, true, "fit region");
    }

    start_with(h, [](int, ChannelSetup& s) { s.word[0] |= KP_CH_CTRL_FIT_RECORD; });
    h.bench.check(!(h.read(KP_CH_ADDR(3, KP_CH_CTRL)) & KP_CH_CTRL_FIT_RECORD), "CH_CTRL.FIT_RECORD reads 1");

    ForestBank passes{};
    passes.trees = 4;
    passes.neutron_thr = 8;
    passes.gamma_thr = -8;
    passes.node[0][0] = node_threshold(KP_FEAT_FIT_A, 0, child_leaf(4), child_leaf(-9));
    passes.node[1][0] = node_threshold(KP_FEAT_FIT_RESIDUAL, 1, child_leaf(-9), child_leaf(4));
    passes.node[2][0] = node_threshold(KP_FEAT_FIT_B, -1, child_leaf(1), child_leaf(-9));
    passes.node[3][0] = node_threshold(KP_FEAT_FIT_ENERGY, 0, child_leaf(1), child_leaf(-9));
    ForestBank ratios = shape_forest(6, false);
    ratios.trees = 7;
    ratios.node[6][0] = node_ratio(KP_FEAT_TOTAL, KP_FEAT_FIT_ENERGY, 1, 1, child_leaf(0), child_leaf(0));

    // CLEAR runs no walk, so VALIDATE right behind it is not held back
    wait_until_free(h, 0);
    const ApbAccess clear = h.write(KP_TREE_CTRL, KP_TREE_CMD_CLEAR | KP_TREE_CMD_BANK(0));
    h.bench.check(!clear.slverr && (h.read(KP_TREE_STATUS) & 0x380u) == 0, "CLEAR refused or shows a walk");
    h.load_bank(0, passes);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 0");
    std::printf("VALIDATE completed %lld cycles after CLEAR\n", (long long)(h.model.index() - clear.index));

    for (int pass = 0; pass < 2; pass++) {
        const int64_t base = h.model.index() + 300;
        for (int k = 0; k < 3; k++)
            for (int c = 0; c < kNumChannels; c++)
                h.lanes[size_t(c)].add_pulse(make_pulse(double(base + 700 * k + 9 * c), 500 + 900 * k, (k + c) & 1));
        h.run(700 * 3 + 600);
        if (pass == 1) break;
        wait_until_free(h, 1);
        h.load_bank(1, ratios);
        h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    }
    finish_fit_checks(h);

    int counted[2] = {}, wrong = 0;
    for (const Record& record : h.received) {
        const uint32_t* w = record.data();
        const int bank = int(KP_REC_BANK(w));
        counted[bank]++;
        const bool right = bank == 0 ? KP_REC_CLASS(w) == KP_CLASS_NEUTRON
                                     : KP_REC_CLASS(w) == KP_CLASS_REJECT && (KP_REC_REASONS(w) & KP_REASON_FOREST);
        wrong += !right || KP_REC_FIT_RECORD(w);
    }
    h.bench.check(wrong == 0, "%d records not classed as features 8 to 11 at 0 give", wrong);
    expect_corner(h, counted[0] == 3 * kNumChannels && counted[1] == 3 * kNumChannels, "events on both forests");
}

// Use cases

// Use case 1 with the fit: window 0 to 127 inside the gates, the residual tree, and the use case's
// back-pressure and coincidence window. No drop, and every class within 40 cycles.
void use_case_rate_fit_run(Harness& h, uint64_t cycles) {
    const ForestBank forest = use_case_fit_forest(kUseCaseFitStart, kUseCaseFitLength);
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, forest, use_case_fit(kUseCaseFitStart, kUseCaseFitLength));
    h.axi.max_run = 1000;
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, KP_COINC_WINDOW_MAX, false, "coincidence window");
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, first + int64_t(cycles), 0.4, 300, 3000);
    h.run(cycles + 500);
    finish_fit_checks(h);

    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    uint64_t rejected = 0;
    for (const Event& event : h.model.events())
        rejected += residual_rejects(event, forest, 7);
    std::printf("class latency max %u cycles, %llu triggers, %llu rejected by the residual tree\n", latency,
                (unsigned long long)h.model.triggers(), (unsigned long long)rejected);
    h.bench.check(latency <= 40, "CLASS_LATENCY_MAX %u above 40", latency);
}

void use_case_rate_fit(Harness& h) { use_case_rate_fit_run(h, 2000000); }
void use_case_rate_fit_short(Harness& h) { use_case_rate_fit_run(h, 40000); }

// TF6: the window ends last, at 227, with the residual tree. An event alone is classed within
// 29 + 5 * 2 = 39 cycles of the window's last sample. Every other round puts a second pulse in the window,
// which the residual tree tests twice.
void fit_latency(Harness& h) {
    constexpr int64_t kSpacing = 1000;
    constexpr int kRounds = 30;
    h.reset();
    start_fit(h, [](int, ChannelSetup&) {}, use_case_fit_forest(kFitFirst, kFitLength),
              use_case_fit(100, kFitLength));
    std::mt19937_64 random(named_seed("latency", h.seed));
    const int64_t base = h.model.index() + 300;
    for (int k = 0; k < kRounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const double start = double(base + kSpacing * k + 60 * c) + 0.01 * double(random() % 100);
            h.lanes[size_t(c)].add_pulse(make_pulse(start, 300 + double(random() % 2700), random() % 2 == 0));
            if (k % 2 == 1) h.lanes[size_t(c)].add_pulse(make_pulse(start + 130 + double(random() % 60), 800, false));
        }
    h.run(uint64_t(kSpacing) * kRounds + 800);
    finish_fit_checks(h);

    int both_tests = 0;
    for (const Event& event : h.model.events())
        both_tests += event.forest.tests[7] == 2;
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles, %d events with both residual tests\n", latency, both_tests);
    h.bench.check(latency <= 39, "CLASS_LATENCY_MAX %u above 39", latency);
    expect_corner(h, both_tests >= 100, "events that take both residual tests");
}

const TopTestEntry kTests[] = {
    {"fit_start_edges", fit_start_edges, 200000},
    {"fit_lengths", fit_lengths, 200000},
    {"fit_phase_boundaries", fit_phase_boundaries, 200000},
    {"fit_span_faults", fit_span_faults, 100000},
    {"fit_clear", fit_clear, 100000},
    {"fit_swap_edges", fit_swap_edges, 300000},
    {"fit_load_rules", fit_load_rules, 100000},
    {"fit_first_swap", fit_first_swap, 100000},
    {"fit_clear_walk", fit_clear_walk, 100000},
    {"fit_held_read", fit_held_read, 100000},
    {"fit_record_select", fit_record_select, 400000},
    {"fit_close_together", fit_close_together, 100000},
    {"fit_reset", fit_reset, 100000},
    {"fit_minimal", fit_minimal, 100000},
    {"use_case_rate_fit", use_case_rate_fit, 6000000},
    {"use_case_rate_fit_short", use_case_rate_fit_short, 200000},
    {"fit_latency", fit_latency, 200000},
};

}  // namespace
