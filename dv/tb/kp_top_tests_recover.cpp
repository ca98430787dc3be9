// Directed tests of pile-up recovery
#include <algorithm>
#include <climits>
#include <cmath>
#include <functional>
#include <map>
#include <random>

#include "kp_count_host.h"
#include "kp_top_tests_fit.h"

using namespace kp;

namespace {

// Recovery registers of a channel page and the bits their fields name
constexpr uint32_t kRecoverRegisters[4] = {KP_CH_RECOVER, KP_CH_RECOVER_MARGIN, KP_CH_RECOVER_FIT01,
                                           KP_CH_RECOVER_FIT23};
constexpr uint32_t kRecoverFieldBits[4] = {0x03FF07F1u, 0x3FFFu, 0xFFFFFFFFu, 0xFFFFFFFFu};
constexpr uint32_t kFitLog2Bits = KP_CH_RECOVER_FIT_LOG2(7);

// Span of the standard gates (kp_harness.cpp), the end of the short gate, the start of tail1 and
// the peak window, all from t
constexpr int kFirst = -8, kLast = 199, kShortEnd = 12, kTailStart = 13, kPeakStart = -4, kPeakEnd = 20;

// ARM_THR, TOT_THR and PU_THR in LSB
constexpr int kArmLsb = 40, kTotLsb = 40, kPileupLsb = 40;

// Every planned pulse starts this far past a whole sample
constexpr double kPhase = 0.37;

int64_t floor_div(int64_t value, int64_t divisor) {
    return value >= 0 ? value / divisor : -((-value + divisor - 1) / divisor);
}

// Settings

// Recovery settings of a channel, with the fractions of a 40-sample decay; the decay test is off
// unless a test sets CHECK_MARGIN and R32
struct Recover {
    bool on = true;
    int cut_back = 2;
    int fit_log2 = 3;
    int min_offset = 30;
    int margin = 2000;
    int check_margin = 0;
    uint32_t decay32 = 0;

    int length() const { return 1 << fit_log2; }
    uint32_t control() const {
        return (on ? KP_CH_RECOVER_ENABLE : 0u) | KP_CH_RECOVER_CUT_BACK(uint32_t(cut_back)) |
               KP_CH_RECOVER_FIT_LOG2(uint32_t(fit_log2)) | KP_CH_RECOVER_MIN(uint32_t(min_offset));
    }
    uint32_t check() const { return KP_CH_CHECK(uint32_t(check_margin), decay32); }

    // The decay of a 40-sample tail over a number of samples, in units of 2^-16
    static int64_t decay_over(double samples) {
        return std::min<int64_t>(65535, std::llround(65536.0 * std::exp(-samples / 40.0)));
    }

    // F0, F1 and F2 for j of 0 to 2, R3 for j of 3
    int64_t fraction(int j) const { return decay_over(j < 3 ? (length() + 1) / 2.0 + j : 3.0); }
    uint32_t words(int index) const {
        switch (index) {
        case 0:
            return control();
        case 1:
            return KP_CH_MARGIN(uint32_t(margin));
        case 2:
            return KP_CH_FRACTIONS(fraction(0), fraction(1));
        default:
            return KP_CH_FRACTIONS(fraction(2), fraction(3));
        }
    }
};

void write_recover(Harness& h, int c, const Recover& r) {
    for (int i = 0; i < 4; i++)
        h.expect_write(KP_CH_ADDR(c, kRecoverRegisters[i]), r.words(i), false, "recovery shadow");
}

// Standard channel with PU_THR 40 LSB, a pre-gate window of 32 and a post-gate window of 64
void pileup_channel(int, ChannelSetup& s) { s.word[11] = 32u | 64u << 8 | uint32_t(kPileupLsb) << 16; }

// The standard start with the recovery words in the set; the result is the first index of the run
int64_t start_recovery(Harness& h, const std::function<Recover(int)>& recover,
                       const std::function<void(int, ChannelSetup&)>& change = pileup_channel) {
    start_with(h, [&](int c, ChannelSetup& s) {
        pileup_channel(c, s);
        change(c, s);
        for (int i = 0; i < 4; i++)
            s.word[KP_CH_RECOVER / 4 + i] = recover(c).words(i);
        s.word[KP_CH_RECOVER_CHECK / 4] = recover(c).check();
    });
    return h.model.index();
}

// Samples

// A sample as driven, with y from the baseline the model held for it
struct Point {
    int16_t x = 0;
    bool valid = false;
    bool overrange = false;
    int32_t y = 0;
};
using Trace = std::vector<Point>;

Point point_of(const LaneSample& s, int32_t baseline) {
    return Point{s.x, s.valid, s.overrange, s.valid ? 64 * s.x - baseline : 0};
}

// Every sample of every lane since the last reset
class Recorder {
  public:
    explicit Recorder(Harness& h) : h_(h) {
        h.after_edge.push_back([this]() {
            const int64_t n = h_.model.index() - 1;
            for (int c = 0; c < kNumChannels; c++) {
                traces_[c].resize(size_t(n));
                traces_[c].push_back(point_of(h_.lane_sample(c), h_.model.channel(c).baseline_at(n)));
            }
        });
    }
    ~Recorder() { h_.after_edge.clear(); }
    const Trace& trace(int c) const { return traces_[c]; }

  private:
    Harness& h_;
    Trace traces_[kNumChannels];
};

// Noise-free samples of a lane at offset 0, whose restorer holds B = 0
Trace rehearse_lane(Lane& lane, int64_t length) {
    Trace trace;
    for (int64_t n = 0; n < length; n++)
        trace.push_back(point_of(lane.sample(n), 0));
    return trace;
}

// Level arm at ARM_THR, then the constant-fraction crossing with fraction 16/64 and delay 3
int64_t trigger_of(const Trace& trace, int64_t from) {
    const int64_t size = int64_t(trace.size());
    auto cfd = [&trace](int64_t n) { return 64 * int64_t(trace[size_t(n - 3)].y) - 16 * int64_t(trace[size_t(n)].y); };
    for (int64_t a = std::max<int64_t>(from, 4); a < size; a++) {
        if (trace[size_t(a - 1)].y >= 64 * kArmLsb || trace[size_t(a)].y < 64 * kArmLsb) continue;
        for (int64_t n = a; n <= a + 32 && n < size; n++)
            if (cfd(n - 1) < 0 && cfd(n) >= 0) return n - 1;
        return -1;
    }
    return -1;
}

// Pile-up inspector and recovery, from the specification

// Edge and peak marks per index, and the reference r as it stands before each index
struct Marks {
    std::vector<uint8_t> kind;
    std::vector<int32_t> before;
};

Marks detect(const Trace& trace, int64_t from) {
    const int32_t step = 64 * kPileupLsb;
    Marks marks{std::vector<uint8_t>(trace.size(), 0), std::vector<int32_t>(trace.size(), 0)};
    bool rising = false;
    int32_t reference = 0;
    for (size_t n = size_t(std::max<int64_t>(from, 0)); n < trace.size(); n++) {
        marks.before[n] = reference;
        if (!trace[n].valid) continue;
        const int32_t y = trace[n].y;
        const bool edge = !rising && y >= reference + step;
        const bool peak = rising && y <= reference - step;
        if (edge || peak) {
            marks.kind[n] = uint8_t(edge ? kPileupEdge : kPileupPeak);
            rising = edge;
            reference = edge ? y : std::max(0, y);
            continue;
        }
        reference = rising ? std::max(reference, y) : std::max(0, std::min(reference, y));
    }
    return marks;
}

// The first PU_IN edge of an event, the last peak before it and the lowest level since that peak
struct Cut {
    bool found = false;
    int64_t edge = 0;
    int64_t peak = 0;
    int32_t lowest = 0;
};

Cut first_cut(const Marks& marks, int64_t t) {
    int64_t peak = -1;
    for (int64_t j = t + std::min(kFirst, 0); j <= t + kLast && j < int64_t(marks.kind.size()); j++) {
        const uint8_t kind = marks.kind[size_t(j)];
        if (j >= t + kFirst && (kind & kPileupEdge) && peak >= 0) return Cut{true, j, peak, marks.before[size_t(j)]};
        if (kind & kPileupPeak) peak = j;
    }
    return Cut{};
}

// The level and the decay test's check level K with its prediction P, and which conditions hold
struct Outcome {
    Cut cut;
    bool recovered = false;
    int64_t cut_index = 0;
    int64_t level = 0;
    int64_t check_level = 0;
    int64_t predicted = 0;
    bool falling = false;
    bool check_peak = false;
    bool check_valid = false;
    bool check_within = false;
    std::vector<int64_t> z;
};

Outcome judge(const Trace& trace, const Marks& marks, int64_t t, const Recover& r) {
    Outcome o;
    o.cut = first_cut(marks, t);
    if (!o.cut.found) return o;
    o.cut_index = o.cut.edge - r.cut_back;
    int64_t sum = 0;
    bool valid = true;
    for (int64_t j = o.cut_index - r.length(); j < o.cut_index; j++) {
        valid = valid && trace[size_t(j)].valid;
        sum += trace[size_t(j)].y;
    }
    o.level = floor_div(sum, r.length());
    o.falling = o.level <= o.cut.lowest + 64 * int64_t(r.margin);

    // Decay test over the L samples that end 32 before the level window
    const int64_t check_first = o.cut_index - r.length() - 32;
    int64_t check_sum = 0;
    o.check_valid = true;
    for (int64_t j = check_first; j < check_first + r.length(); j++) {
        o.check_valid = o.check_valid && trace[size_t(j)].valid;
        check_sum += trace[size_t(j)].y;
    }
    o.check_level = floor_div(check_sum, r.length());
    o.predicted = floor_div(o.check_level * int64_t(r.decay32), 65536);
    o.check_peak = o.cut.peak < check_first;
    o.check_within = std::llabs(o.level - o.predicted) <= 64 * int64_t(r.check_margin);
    const bool decay = r.check_margin == 0 || (o.check_peak && o.check_valid && o.check_within);

    o.recovered = r.on && o.cut_index >= t + r.min_offset && o.cut.peak < o.cut_index - r.length() && valid &&
                  o.falling && decay;
    if (!o.recovered) return o;
    for (int64_t j = 0; o.cut_index + j <= t + std::max(kLast, kPeakEnd); j++)
        o.z.push_back(j < 3 ? floor_div(o.level * r.fraction(int(j)), 65536)
                            : floor_div(o.z[size_t(j - 3)] * r.fraction(3), 65536));
    return o;
}

// TOTAL, SHORT, TAIL (tail1), PEAK, RISE and TOT of the standard gates, with z from the cut on
struct Features {
    int64_t value[6] = {};
};
const char* const kFeatureMismatch[6] = {
    "TOTAL %lld, the samples give %lld", "SHORT %lld, the samples give %lld", "TAIL %lld, the samples give %lld",
    "PEAK %lld, the samples give %lld",  "RISE %lld, the samples give %lld",  "TOT %lld, the samples give %lld"};

Features features_of(const Trace& trace, const Outcome& o, int64_t t) {
    auto y = [&](int64_t k) -> int64_t {
        if (o.recovered && k >= o.cut_index) return o.z[size_t(k - o.cut_index)];
        return k < 0 ? 0 : trace[size_t(k)].y;
    };
    Features f;
    for (int64_t k = t + kFirst; k <= t + kLast; k++) {
        f.value[0] += y(k);
        f.value[1] += k <= t + kShortEnd ? y(k) : 0;
        f.value[2] += k >= t + kTailStart ? y(k) : 0;
        f.value[5] += y(k) >= 64 * kTotLsb;
    }

    // Peak window of 25 samples, all of them searched
    int64_t top = t + kPeakStart;
    for (int64_t k = top; k <= t + kPeakEnd; k++)
        if (y(k) > y(top)) top = k;
    if (y(top) <= 0) return f;
    f.value[3] = y(top);
    const int64_t low = y(top) * 26 / 256;
    const int64_t high = y(top) * 230 / 256;
    int64_t t10 = top, t90 = top;
    for (int64_t k = top; k >= t + kPeakStart; k--) {
        if (y(k) >= low) t10 = k;
        if (y(k) >= high) t90 = k;
    }
    f.value[4] = t90 - t10;
    return f;
}

Features record_features(const uint32_t* w) {
    Features f;
    const int64_t fields[6] = {KP_REC_TOTAL(w), KP_REC_SHORT(w), KP_REC_TAIL(w),
                               KP_REC_PEAK(w),  KP_REC_RISE(w),  KP_REC_TOT(w)};
    std::copy(std::begin(fields), std::end(fields), f.value);
    return f;
}

// Planned events

// First pulse kPhase past a whole sample; later pulses and faults are placed against its trigger
struct Stimulus {
    double amplitude = 1500;
    bool neutron = false;
    std::vector<Pulse> later;
    std::vector<Fault> faults;
};

// A 400 LSB gamma-like pulse whose first sample, t + edge, stands T above the tail before it
Pulse pulse_at(int edge, double amplitude = 400) { return make_pulse(edge - 1 + kPhase, amplitude, false); }

Fault fault_at(Fault::Kind kind, int64_t first, int64_t last) { return Fault{kind, first, last, 0, 0, 0, 0}; }

// Trigger sample of a first pulse, counted from the whole sample before its start
int64_t lead_of(double amplitude, bool neutron) {
    static std::map<std::pair<double, bool>, int64_t> leads;
    const auto key = std::make_pair(amplitude, neutron);
    if (!leads.count(key)) {
        Lane lane(0, 0, 0.0);
        lane.add_pulse(make_pulse(1000 + kPhase, amplitude, neutron));
        leads[key] = trigger_of(rehearse_lane(lane, 1100), 990) - 1000;
    }
    return leads[key];
}

int64_t place(Lane& lane, int64_t whole, const Stimulus& s) {
    lane.add_pulse(make_pulse(double(whole) + kPhase, s.amplitude, s.neutron));
    const int64_t t = whole + lead_of(s.amplitude, s.neutron);
    for (Pulse p : s.later) {
        p.start += double(t);
        lane.add_pulse(p);
    }
    for (Fault f : s.faults) {
        f.first += t;
        f.last += t;
        lane.add_fault(f);
    }
    return t;
}

// The event alone on a noise-free lane, judged as the channel would judge it
struct Rehearsal {
    int64_t t = 0;
    Outcome outcome;
    int64_t first_peak = -1;
};

Rehearsal rehearse(const Stimulus& s, const Recover& r) {
    Lane lane(0, 0, 0.0);
    Rehearsal result;
    result.t = place(lane, 1000, s);
    const Trace trace = rehearse_lane(lane, result.t + 400);
    const Marks marks = detect(trace, 0);
    result.outcome = judge(trace, marks, result.t, r);
    for (int64_t j = result.t + kFirst; j < int64_t(trace.size()) && result.first_peak < 0; j++)
        if (marks.kind[size_t(j)] & kPileupPeak) result.first_peak = j - result.t;
    return result;
}

// What the stimulus was built for: recovered, kept with PU_IN or none, or left to the recorder
enum Intent { kRecovered, kNotRecovered, kEither };

struct Planned {
    int channel = 0;
    int64_t t = 0;
    Recover settings;
    Intent intent = kEither;
    int64_t edge = -1;
    uint32_t set = 0;
    uint32_t clear = 0;
    int bank = -1;
    int64_t third = -1;
    int kind = 0;
};

// Places one event and checks on a noise-free rehearsal that its stimulus gives what it was built for.
// edge is the planned PU_IN edge from t, or -1 for none, or INT_MIN where it is not planned.
Planned plan_event(Harness& h, int c, int64_t whole, const Stimulus& s, const Recover& r, Intent intent,
                   int64_t edge, int kind, bool rehearsed = true) {
    Planned plan;
    plan.channel = c;
    plan.t = place(h.lanes[size_t(c)], whole, s);
    plan.settings = r;
    plan.intent = intent;
    plan.kind = kind;
    plan.edge = edge == INT_MIN ? INT_MIN : (edge < 0 ? -1 : plan.t + edge);
    if (!rehearsed || intent == kEither) return plan;
    const Rehearsal rehearsal = rehearse(s, r);
    const Outcome& o = rehearsal.outcome;
    const bool edge_ok = edge == INT_MIN || (edge < 0 ? !o.cut.found : o.cut.found && o.cut.edge == rehearsal.t + edge);
    h.bench.check(edge_ok && o.recovered == (intent == kRecovered),
                  "channel %d kind %d: the rehearsal gives edge %+lld and recovered %d, planned %+lld and %d",
                  c, kind, o.cut.found ? (long long)(o.cut.edge - rehearsal.t) : -1LL, o.recovered, (long long)edge,
                  intent == kRecovered);
    return plan;
}

// Planned events checked, by kind, and how many were recovered, had a negative level, a level
// exactly on the margin or, with the decay test on, exactly CHECK_MARGIN from its prediction
struct Tally {
    std::map<int, int> kinds;
    int checked = 0, recovered = 0, negative_level = 0, exact_margin = 0, exact_check = 0;
};

// Each planned event against the specification: the trigger and edge it was built for, RECOVERED
// and the pile-up results it must have, the reasons the plan names, and every feature against
// the samples with z from the cut on
Tally check_planned(Harness& h, const Recorder& log, const std::vector<Planned>& plans, int64_t from) {
    std::map<std::pair<int, uint64_t>, Record> records;
    for (const Record& record : h.received)
        records[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;
    const std::vector<Event> events = h.model.events();
    Marks marks[kNumChannels];
    for (int c = 0; c < kNumChannels; c++)
        marks[c] = detect(log.trace(c), from);

    // The first failures of each plan are reported, and every failure counts
    Tally tally;
    std::map<const Planned*, int> reported;
    int failures = 0, printed = 0;
    auto fail = [&](bool ok, const Planned& plan, const char* format, long long a, long long b) {
        if (ok) return;
        failures++;
        if (reported[&plan]++ >= 2 || printed++ >= 300) return;
        char what[200];
        std::snprintf(what, sizeof what, format, a, b);
        std::printf("  channel %d t %lld kind %d: %s\n", plan.channel, (long long)plan.t, plan.kind, what);
    };
    for (const Planned& plan : plans) {
        const Event* event = nullptr;
        for (const Event& e : events)
            if (e.channel == plan.channel && std::llabs(e.t - plan.t) <= 3) event = &e;
        const auto found = event ? records.find({plan.channel, event->timestamp}) : records.end();
        fail(found != records.end(), plan, "no record of a trigger within 3 samples of the plan", 0, 0);
        if (found == records.end()) continue;
        const uint32_t* w = found->second.data();
        const uint32_t reasons = KP_REC_REASONS(w);
        const int64_t t = event->t;
        const Outcome o = judge(log.trace(plan.channel), marks[plan.channel], t, plan.settings);
        tally.checked++;
        tally.recovered += o.recovered;
        tally.negative_level += o.recovered && o.level < 0;
        tally.exact_margin += o.cut.found && o.level == o.cut.lowest + 64 * int64_t(plan.settings.margin);
        tally.exact_check += o.cut.found && plan.settings.check_margin != 0 &&
                             std::llabs(o.level - o.predicted) == 64 * int64_t(plan.settings.check_margin);
        tally.kinds[plan.kind] += 1;

        // The stimulus as built
        if (plan.edge != INT_MIN)
            fail(plan.edge < 0 ? !o.cut.found : o.cut.found && o.cut.edge == plan.edge, plan,
                 "stimulus missed its corner: PU_IN edge at %+lld, planned %+lld", o.cut.found ? o.cut.edge - t : -1,
                 plan.edge < 0 ? -1 : plan.edge - t);
        if (plan.intent != kEither)
            fail(o.recovered == (plan.intent == kRecovered), plan,
                 "stimulus missed its corner: the samples give recovered %lld, planned %lld", o.recovered,
                 plan.intent == kRecovered);
        if (plan.third >= 0)
            fail(marks[plan.channel].kind[size_t(plan.third)] & kPileupEdge, plan,
                 "no edge of the third pulse at %+lld", plan.third - t, 0);

        // The model's recovery of the event against the rules applied here to the same samples
        const RecoveryResult& model = event->recovery;
        fail((model.verdict != kNoPileupEdge) == o.cut.found && event->recovered() == o.recovered, plan,
             "the model finds a PU_IN edge %lld and recovers %lld, unlike the samples", model.verdict != kNoPileupEdge,
             event->recovered());
        if (o.cut.found && model.verdict != kNoPileupEdge) {
            fail(model.edge == o.cut.edge && model.peak == o.cut.peak, plan,
                 "the model's edge or peak at %+lld, the samples' edge at %+lld", model.edge - t, o.cut.edge - t);
            fail(model.reference == o.cut.lowest && model.level == o.level, plan,
                 "the model's level %lld over a reference differs from the samples' level %lld", model.level, o.level);
            fail(plan.settings.check_margin == 0 || model.check_level == o.check_level, plan,
                 "the model's check level %lld differs from the samples' %lld", model.check_level, o.check_level);
        }

        // RECOVERED and the pile-up results
        const bool recovered = plan.intent == kEither ? o.recovered : plan.intent == kRecovered;
        fail(KP_REC_RECOVERED(w) == recovered, plan, "RECOVERED %lld, expected %lld", KP_REC_RECOVERED(w), recovered);
        if (recovered) {
            fail(!(reasons & (KP_REASON_PU_IN | KP_REASON_SHIFT)), plan, "recovered with reasons 0x%03llx", reasons, 0);
            fail(KP_REC_SHIFT(w) == kShiftAbstain, plan, "recovered with SHIFT field %lld, expected %lld",
                 KP_REC_SHIFT(w), kShiftAbstain);
        } else if (o.cut.found) {
            fail(reasons & KP_REASON_PU_IN, plan, "a PU_IN edge at %+lld left without PU_IN (reasons 0x%03llx)",
                 o.cut.edge - t, reasons);
        } else {
            fail(!(reasons & KP_REASON_PU_IN), plan, "PU_IN without an edge after a peak (reasons 0x%03llx)", reasons,
                 0);
        }
        fail((reasons & plan.set) == plan.set && !(reasons & plan.clear), plan,
             "reasons 0x%03llx, planned set 0x%03llx", reasons, plan.set);
        fail((reasons != 0) == (KP_REC_CLASS(w) == KP_CLASS_REJECT), plan, "reasons 0x%03llx with class %lld",
             reasons, KP_REC_CLASS(w));
        if (plan.bank >= 0) fail(KP_REC_BANK(w) == uint32_t(plan.bank), plan, "BANK %lld, expected %lld",
                                 KP_REC_BANK(w), plan.bank);

        // Features, z included, in the record and in the model
        const Features want = features_of(log.trace(plan.channel), o, t);
        const Features seen = record_features(w);
        const int32_t* feature = event->feature;
        const int64_t modelled[6] = {feature[0], feature[1], feature[2 + std::min(event->tail_sel, 2)],
                                     feature[5], feature[6], feature[7]};
        for (int i = 0; i < 6; i++) {
            fail(want.value[i] == modelled[i], plan, "the model's feature %lld differs from the samples' (%lld)", i,
                 modelled[i]);
            if (want.value[i] != seen.value[i]) {
                fail(false, plan, kFeatureMismatch[i], seen.value[i], want.value[i]);
                break;
            }
        }
    }
    std::printf("%d planned events checked, %d recovered, %d with a negative level, %d on the margin exactly\n",
                tally.checked, tally.recovered, tally.negative_level, tally.exact_margin);
    h.bench.check(failures == 0, "%d failed checks of planned events", failures);
    expect_corner(h, tally.checked == int(plans.size()), "a record of every planned event");
    return tally;
}

// One PPS latch after the drained run, then RECOVERED_c of every channel against the records of
// the model and the events the test planned as recovered
void check_recovered_counts(Harness& h, const int planned[kNumChannels]) {
    int model[kNumChannels] = {};
    for (const Event& event : h.model.events())
        model[event.channel] += event.recovered();
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    run_until(h, edge + 8);
    for (int c = 0; c < kNumChannels; c++) {
        bool slverr = false;
        const uint32_t seen = h.read(KP_RATE_RECOVERED(c), &slverr);
        h.bench.check(!slverr && seen == uint32_t(model[c]) && seen == uint32_t(planned[c]),
                      "channel %d RECOVERED_c %u%s, model %d, planned %d", c, seen, slverr ? " with PSLVERR" : "",
                      model[c], planned[c]);
    }
}

// The harness's checks at the end of a run, then the planned events
Tally finish_recovery(Harness& h, const Recorder& log, const std::vector<Planned>& plans, int64_t from) {
    finish_checks(h);
    return check_planned(h, log, plans, from);
}

// Cut placement

// Channel settings of recover_cut: CUT_BACK, FIT_LOG2 and RECOVER_MIN. Recovery is off on channel
// 13, RECOVER_MIN lies past the span on 14, and on 15 the qualifying peak gives the earliest cut.
Recover cut_settings(int c) {
    static const int table[kNumChannels][3] = {{2, 3, 40},  {0, 3, 40}, {15, 3, 40}, {2, 0, 40},  {0, 0, 40},
                                               {15, 0, 40}, {2, 4, 40}, {0, 4, 40},  {15, 4, 40}, {7, 1, 100},
                                               {1, 2, 150}, {0, 3, 183}, {3, 4, 25}, {2, 3, 40},  {2, 3, 1023},
                                               {0, 4, 0}};
    Recover r;
    r.cut_back = table[c][0];
    r.fit_log2 = table[c][1];
    r.min_offset = table[c][2];
    r.on = c != 13;
    return r;
}

enum CutRound {
    kBeforeEarliest,
    kEarliest,
    kLastSample,
    kNeutron,
    kThirdBefore,
    kThirdAfter,
    kSaturated,
    kMerged,
    kCutRounds
};

void recover_cut(Harness& h) {
    constexpr int64_t kSpacing = 1500;
    h.reset();
    quiet_lanes(h);
    Recorder log(h);
    const int64_t from = start_recovery(h, cut_settings);
    const int64_t base = h.model.index() + 400;

    std::vector<Planned> plans;
    int planned_recovered[kNumChannels] = {};
    for (int k = 0; k < kCutRounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const Recover r = cut_settings(c);
            Stimulus s;
            s.neutron = k == kNeutron;
            s.amplitude = k == kMerged ? 3000 : 1500;

            // Earliest cut that meets RECOVER_MIN and lies L + 1 past the qualifying peak
            const int64_t peak = rehearse(s, r).first_peak;
            const int64_t earliest = std::max<int64_t>(r.min_offset > kLast ? 40 : r.min_offset, peak + r.length() + 1);
            const int64_t cuts[kCutRounds] = {earliest - 1, earliest, kLast - r.cut_back, earliest, earliest - 1,
                                              earliest + 10, earliest + 5, 0};
            const int64_t edge = cuts[k] + r.cut_back;
            const bool qualifies = r.on && r.min_offset <= kLast && k != kBeforeEarliest && k != kThirdBefore;

            Planned plan;
            const int64_t whole = base + kSpacing * k + 40 * c;
            if (k == kMerged) {
                // A 300 LSB pulse three samples after a 3000 LSB one gives no edge after a peak
                s.later.push_back(make_pulse(3 + kPhase - double(lead_of(s.amplitude, false)), 300, false));
                plan = plan_event(h, c, whole, s, r, kNotRecovered, -1, k);
                plan.clear = KP_REASON_PU_IN;
            } else {
                if (k == kSaturated) {
                    s.later.push_back(pulse_at(int(edge), 7000));
                    s.faults.push_back(fault_at(Fault::kSaturate, edge + 1, edge + 40));
                } else {
                    s.later.push_back(pulse_at(int(edge)));
                }
                if (k == kThirdBefore || k == kThirdAfter)
                    s.later.push_back(pulse_at(int(std::min<int64_t>(edge + 40, kLast))));
                plan = plan_event(h, c, whole, s, r, qualifies ? kRecovered : kNotRecovered, edge, k);
                if (k == kThirdBefore || k == kThirdAfter) plan.third = plan.t + std::min<int64_t>(edge + 40, kLast);
                plan.set = qualifies ? 0 : KP_REASON_PU_IN | (k == kSaturated ? KP_REASON_OVERRANGE : 0);
                plan.clear = qualifies ? KP_REASON_PU_IN | KP_REASON_OVERRANGE | KP_REASON_SHIFT : 0;
            }
            planned_recovered[c] += plan.intent == kRecovered;
            plans.push_back(plan);
        }
    h.run(uint64_t(kSpacing * kCutRounds) + 1200);
    const Tally tally = finish_recovery(h, log, plans, from);
    check_recovered_counts(h, planned_recovered);

    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("class latency max %u cycles\n", latency);
    h.bench.check(latency <= 40, "CLASS_LATENCY_MAX %u above 40", latency);
    expect_corner(h, tally.recovered >= 60, "recovered events on every setting");
}

// Faults around the cut

// Cut at t + 60 with CUT_BACK 2 and FIT_LOG2 3, so the level window is t + 52 to t + 59
constexpr int kFaultCut = 60;
constexpr int kFaultWindow = 8;

// A gap or over-range fault from first to last, what it must do to the event, and how far it moves
// the edge: an invalid sample on the edge itself moves the edge, and so the cut, one sample on
struct FaultCase {
    Fault::Kind kind;
    int first;
    int last;
    bool recovered;
    uint32_t set;
    uint32_t clear;
    int edge_shift;
};

constexpr uint32_t kGap = KP_REASON_GAP, kOver = KP_REASON_OVERRANGE, kPileup = KP_REASON_PU_IN;
const FaultCase kFaultCases[] = {
    {Fault::kValidGap, kFaultCut - 1, kFaultCut - 1, false, kGap | kPileup, 0, 0},
    {Fault::kValidGap, kFaultCut - kFaultWindow, kFaultCut - kFaultWindow, false, kGap | kPileup, 0, 0},
    {Fault::kValidGap, kFaultCut - kFaultWindow - 1, kFaultCut - kFaultWindow - 1, true, kGap, kPileup, 0},
    {Fault::kValidGap, kFaultCut, kFaultCut, true, 0, kGap | kPileup, 0},
    {Fault::kValidGap, kLast, kLast, true, 0, kGap | kPileup, 0},
    {Fault::kValidGap, kFaultCut + 5, kFaultCut + 30, true, 0, kGap | kPileup, 0},
    {Fault::kValidGap, kFaultCut + 2, kFaultCut + 2, true, 0, kGap | kPileup, 1},
    {Fault::kOverrange, kFaultCut - 1, kFaultCut - 1, true, kOver, kPileup, 0},
    {Fault::kOverrange, kFaultCut - kFaultWindow, kFaultCut - kFaultWindow, true, kOver, kPileup, 0},
    {Fault::kOverrange, kFaultCut, kFaultCut, true, 0, kOver | kPileup, 0},
    {Fault::kOverrange, kFaultCut + 3, kLast, true, 0, kOver | kPileup, 0},
    {Fault::kOverrange, kLast, kLast, true, 0, kOver | kPileup, 0},
};
constexpr int kFaultCaseCount = int(sizeof kFaultCases / sizeof kFaultCases[0]);

// Channels 0 to 11 take one fault case each, on a gamma and then a neutron. Channels 12 to 15 have
// undershoot of 40 to 250 LSB from t + 20 under a gamma, which takes the level below the baseline.
void recover_faults(Harness& h) {
    constexpr int64_t kSpacing = 1500;
    const Recover r;
    Recorder log(h);
    h.reset();
    quiet_lanes(h);
    const int64_t from = start_recovery(h, [&r](int) { return r; });
    const int64_t base = h.model.index() + 400;

    std::vector<Planned> plans;
    for (int k = 0; k < 2; k++)
        for (int c = 0; c < kNumChannels; c++) {
            Stimulus s;
            s.later.push_back(pulse_at(kFaultCut + r.cut_back));
            const int64_t whole = base + kSpacing * k + 40 * c;
            if (c >= kFaultCaseCount) {
                Fault undershoot = fault_at(Fault::kUndershoot, 20, 700);
                undershoot.depth = 40 + 30 * (c - kFaultCaseCount) + 120 * k;
                s.faults.push_back(undershoot);
                Planned plan = plan_event(h, c, whole, s, r, kRecovered, kFaultCut + r.cut_back, kFaultCaseCount);
                plan.clear = kPileup | KP_REASON_SHIFT;
                plans.push_back(plan);
                continue;
            }
            const FaultCase& f = kFaultCases[c];
            s.neutron = k == 1;
            s.faults.push_back(fault_at(f.kind, f.first, f.last));
            const int edge = kFaultCut + r.cut_back + f.edge_shift;
            Planned plan = plan_event(h, c, whole, s, r, f.recovered ? kRecovered : kNotRecovered, edge, c);
            plan.set = f.set;
            plan.clear = f.clear;
            plans.push_back(plan);
        }
    h.run(uint64_t(kSpacing * 2) + 1200);
    const Tally tally = finish_recovery(h, log, plans, from);
    expect_corner(h, tally.negative_level >= 6, "recovered events whose level lies below the baseline");
}

// A stuck bit before the cut (RC2)

// Noisy lanes with NOISE_BITS 3. Bit 2 sticks at 0 or 1 from 1 to 32 samples before the cut at t + 78
// of a recovered event until well past the hold windows' reach; a third round has no stuck bit.
void recover_stuck(Harness& h) {
    constexpr int64_t kSpacing = 1500;
    constexpr int kCut = 78;
    h.reset();
    Recorder log(h);
    Recover r;
    r.margin = 30;
    const int64_t from = start_recovery(h, [&r](int) { return r; },
                                        [](int, ChannelSetup& s) { s.word[15] = KP_CH_FAULT_NOISE_BITS(3); });
    const int64_t base = h.model.index() + 400;

    std::vector<Planned> plans;
    for (int k = 0; k < 3; k++)
        for (int c = 0; c < kNumChannels; c++) {
            Stimulus s;
            s.later.push_back(pulse_at(kCut + r.cut_back, 600));
            const int before = 1 + c + kNumChannels * k;
            if (k < 2) s.faults.push_back(Fault{Fault::kStuckBit, kCut - before, kLast + 60, 2, c & 1, 0, 0});
            Planned plan =
                plan_event(h, c, base + kSpacing * k + 40 * c, s, r, kRecovered, INT_MIN, k < 2 ? before : 0, false);
            plan.edge = plan.t + kCut + r.cut_back;
            plan.set = k < 2 ? KP_REASON_STUCK : 0;
            plan.clear = k < 2 ? 0 : KP_REASON_STUCK;
            plans.push_back(plan);
        }
    h.run(uint64_t(kSpacing * 3) + 1200);
    const Tally tally = finish_recovery(h, log, plans, from);
    int stuck_before[33] = {};
    for (const auto& kind : tally.kinds)
        stuck_before[std::min(kind.first, 32)] += kind.second;
    for (int before = 1; before <= 32; before++)
        expect_corner(h, stuck_before[before] == 1, "a bit stuck at every index of the 32 before the cut");
}

// The falling-tail margin (RC1)

struct MarginPair {
    int cut_back;
    int fit_log2;
    bool neutron;
    int cut;
};

// Eight channel pairs, each with its own cut and level window, on noise-free lanes. One channel of a
// pair has the smallest RECOVER_MARGIN that passes its level and the other one LSB less; the second
// round swaps them.
void recover_margin(Harness& h) {
    constexpr int64_t kSpacing = 1500;
    const MarginPair pairs[kNumChannels / 2] = {{8, 0, false, 60},  {15, 0, true, 80}, {2, 3, false, 50},
                                                {2, 3, true, 50},   {0, 4, true, 40},  {15, 4, true, 100},
                                                {5, 2, false, 35},  {10, 1, true, 120}};
    h.reset();
    quiet_lanes(h);
    Recorder log(h);

    // The level above the lowest point, in 1/64 LSB, from a rehearsal with the margin out of the way
    Stimulus stimulus[kNumChannels];
    Recover settings[kNumChannels];
    int passing[kNumChannels] = {};
    for (int c = 0; c < kNumChannels; c++) {
        const MarginPair& p = pairs[c / 2];
        settings[c].cut_back = p.cut_back;
        settings[c].fit_log2 = p.fit_log2;
        settings[c].min_offset = 20;
        stimulus[c].neutron = p.neutron;
        stimulus[c].later.push_back(pulse_at(p.cut + p.cut_back));
        const Outcome o = rehearse(stimulus[c], settings[c]).outcome;
        const int64_t above = o.level - o.cut.lowest;
        h.bench.check(o.recovered && above > 0, "channel %d: the rehearsal gives level %lld over lowest %d", c,
                      (long long)o.level, o.cut.lowest);
        passing[c] = int(std::max<int64_t>(1, floor_div(above + 63, 64)));
    }

    const int64_t from = start_recovery(h, [&](int c) {
        Recover r = settings[c];
        r.margin = passing[c] - (c & 1);
        return r;
    });
    std::vector<Planned> plans;
    for (int k = 0; k < 2; k++) {
        if (k == 1) {
            for (int c = 0; c < kNumChannels; c++)
                h.expect_write(KP_CH_ADDR(c, KP_CH_RECOVER_MARGIN), uint32_t(passing[c] - (~c & 1)), false, "margin");
            h.commit();
        }
        const int64_t base = h.model.index() + 400;
        for (int c = 0; c < kNumChannels; c++) {
            const bool inside = (c & 1) == k;
            Recover r = settings[c];
            r.margin = passing[c] - (inside ? 0 : 1);
            const int edge = pairs[c / 2].cut + pairs[c / 2].cut_back;
            Planned plan =
                plan_event(h, c, base + 40 * c, stimulus[c], r, inside ? kRecovered : kNotRecovered, edge, c);
            plan.set = inside ? 0 : KP_REASON_PU_IN;
            plans.push_back(plan);
        }
        h.run(uint64_t(kSpacing));
    }
    h.run(1200);
    const Tally tally = finish_recovery(h, log, plans, from);
    expect_corner(h, tally.exact_margin >= 4, "levels exactly on the margin");
}

// A baseline ramp after the trigger (RC1)

// Noisy lanes, a 300 LSB gamma, SHIFT_LIMIT 10 LSB and RECOVER_MARGIN 10 LSB. In two rounds a +200 LSB
// ramp of 0.5 LSB a sample starts 10 samples after the trigger, alone on channels 0 to 7 and with a
// second pulse from t + 60 to t + 130 on 8 to 15; the ramp holds its level, and the restorer follows it
// before the next round. A third round has the second pulses without a ramp, which the recorder judges.
void recover_ramp(Harness& h) {
    constexpr int64_t kSpacing = 3000;
    h.reset();
    Recorder log(h);
    Recover r;
    r.margin = 10;
    const int64_t from =
        start_recovery(h, [&r](int) { return r; }, [](int, ChannelSetup& s) { s.word[14] = 10 * 64; });
    const int64_t base = h.model.index() + 400;

    std::vector<Planned> plans;
    for (int k = 0; k < 3; k++)
        for (int c = 0; c < kNumChannels; c++) {
            Stimulus s;
            s.amplitude = 300;
            if (k < 2) s.faults.push_back(Fault{Fault::kRamp, 10, 410, 0, 0, 0.5, 0});
            if (c >= 8 || k == 2) s.later.push_back(pulse_at(60 + 10 * (c % 8), 300 + 100 * (c % 8)));
            Planned plan = plan_event(h, c, base + kSpacing * k + 40 * c, s, r, k < 2 ? kNotRecovered : kEither,
                                      INT_MIN, k < 2 ? 0 : 1, false);
            plan.set = k < 2 ? KP_REASON_PU_IN : 0;
            plans.push_back(plan);
        }
    h.run(uint64_t(kSpacing * 3) + 1200);
    const Tally tally = finish_recovery(h, log, plans, from);

    std::map<std::pair<int, uint64_t>, const Record*> records;
    for (const Record& record : h.received)
        records[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = &record;
    int ramps = 0;
    for (const Event& event : h.model.events())
        for (const Planned& plan : plans) {
            if (plan.kind != 0 || plan.channel != event.channel || std::llabs(event.t - plan.t) > 3) continue;
            const auto found = records.find({event.channel, event.timestamp});
            if (found == records.end()) continue;
            ramps++;
            h.bench.check(KP_REC_CLASS(found->second->data()) == KP_CLASS_REJECT,
                          "channel %d t %lld: ramp event of class %u", event.channel, (long long)event.t,
                          KP_REC_CLASS(found->second->data()));
        }
    expect_corner(h, ramps == 32, "every ramp event recorded");
    expect_corner(h, tally.recovered >= 8, "second pulses without a ramp recovered");
}

// Commit, swap and reset while a recovered event is open

void recover_meets(Harness& h) {
    constexpr int kEdge = 60;
    h.reset();
    quiet_lanes(h);
    Recorder log(h);
    const Recover standard;
    Recover off = standard;
    off.on = false;
    Recover deep = standard;
    deep.cut_back = 15;
    deep.fit_log2 = 1;
    auto changed = [&](int c) { return c & 1 ? deep : off; };
    int64_t from = start_recovery(h, [&](int) { return standard; });
    h.run(400);
    h.load_bank(0, shape_forest(8, true));

    // Every channel's event two samples after the previous channel's; the result is channel 0's t
    std::vector<Planned> plans;
    auto round = [&](const std::function<Recover(int)>& latched, int bank, int kind) {
        const int64_t base = h.model.index() + 300;
        int64_t first = 0;
        for (int c = 0; c < kNumChannels; c++) {
            Stimulus s;
            s.neutron = c % 3 == 0;
            s.later.push_back(pulse_at(kEdge));
            const Recover r = latched(c);
            Planned plan = plan_event(h, c, base + 2 * c, s, r, r.on ? kRecovered : kNotRecovered, kEdge, kind);
            plan.set = r.on ? 0 : KP_REASON_PU_IN;
            plan.bank = bank;
            plans.push_back(plan);
            if (c == 0) first = plan.t;
        }
        return first;
    };

    // COMMIT after every trigger and before every cut: the open events keep their set
    for (int c = 0; c < kNumChannels; c++)
        write_recover(h, c, changed(c));
    int64_t t0 = round([&](int) { return standard; }, 1, 0);
    run_until(h, t0 + 36);
    const ApbAccess commit = h.write(KP_COMMIT, KP_COMMIT_GO);
    const uint32_t pending = h.read(KP_COMMIT) & 0xFFFF;
    expect_corner(h, commit.index > t0 + 32 && commit.index < t0 + kEdge - 2, "COMMIT inside every open event");
    h.bench.check(pending == 0xFFFF, "COMMIT reads 0x%04x with every channel inside an event", pending);
    h.run(1000);
    h.bench.check((h.read(KP_COMMIT) & 0xFFFF) == 0, "COMMIT still pending after the events ended");

    // The new set, then a COMMIT after every cut that brings the standard set back
    for (int c = 0; c < kNumChannels; c++)
        write_recover(h, c, standard);
    t0 = round(changed, 1, 1);
    run_until(h, t0 + 96);
    const ApbAccess late = h.write(KP_COMMIT, KP_COMMIT_GO);
    expect_corner(h, late.index > t0 + 30 + kEdge && late.index < t0 + kLast, "COMMIT after every cut");
    h.run(1000);

    // SWAP while the events are open: they keep bank 1, and the next ones take bank 0
    t0 = round([&](int) { return standard; }, 1, 2);
    run_until(h, t0 + 36);
    const ApbAccess swap = h.write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
    h.bench.check(!swap.slverr, "SWAP refused");
    expect_corner(h, swap.index > t0 + 32 && swap.index < t0 + kEdge - 2, "SWAP inside every open event");
    h.run(1000);
    round([&](int) { return standard; }, 0, 3);
    h.run(1000);
    h.drain();
    h.check_records(CheckOptions{});
    check_planned(h, log, plans, from);

    // Reset after every cut and before the first close, with an access in the first cycle after it
    plans.clear();
    t0 = round([&](int) { return standard; }, 0, 4);
    run_until(h, t0 + 100);
    h.check_records(CheckOptions{false, false});
    h.reset(4);
    h.received.clear();
    auto first = h.post(KP_CH_ADDR(5, KP_CH_RECOVER), 0, false);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "no APB setup in the first cycle after reset");
    while (!first->done)
        h.cycle();
    h.bench.check(first->rdata == 0 && !first->slverr && !first->aborted, "CH_RECOVER 0x%08x%s right after reset",
                  first->rdata, first->slverr ? " with PSLVERR" : "");
    for (int c = 0; c < kNumChannels; c++) {
        for (uint32_t reg : kRecoverRegisters) {
            const uint32_t value = h.read(KP_CH_ADDR(c, reg));
            h.bench.check(value == 0, "channel %d register 0x%02x reads 0x%08x after reset", c, reg, value);
        }
        h.bench.check(h.read(KP_RATE_RECOVERED(c)) == 0, "channel %d RECOVERED_c not 0 after reset", c);
        h.bench.check(h.read(KP_COUNTER_ADDR(c, KP_CNT_TRIGGERS)) == 0, "channel %d TRIGGERS not 0 after reset", c);
    }

    // A checked epoch after the reset
    plans.clear();
    from = start_recovery(h, [&](int) { return standard; });
    round([&](int) { return standard; }, 1, 5);
    h.run(1000);
    finish_recovery(h, log, plans, from);
}

// Registers

// Reset values, read-back of the shadows, FIT_LOG2 5 to 7 refused, and RECOVERED_c after a PPS latch
// over a run where channel c has (c % 5) + 1 events with a second pulse and recovery is off on every
// fourth channel
void recover_registers(Harness& h) {
    h.reset();
    quiet_lanes(h);
    for (int c = 0; c < kNumChannels; c++) {
        for (uint32_t reg : kRecoverRegisters) {
            bool slverr = false;
            const uint32_t value = h.read(KP_CH_ADDR(c, reg), &slverr);
            h.bench.check(value == 0 && !slverr, "channel %d register 0x%02x reads 0x%08x%s after reset", c, reg,
                          value, slverr ? " with PSLVERR" : "");
        }
        bool slverr = false;
        const uint32_t count = h.read(KP_RATE_RECOVERED(c), &slverr);
        h.bench.check(count == 0 && !slverr, "RECOVERED_%d reads 0x%08x%s after reset", c, count,
                      slverr ? " with PSLVERR" : "");
    }

    // Random words with FIT_LOG2 0 to 4, read back with the unnamed bits clear
    std::mt19937_64 random(named_seed("recovery registers", h.seed));
    uint32_t shadow[kNumChannels][4] = {};
    auto read_back = [&](const char* when) {
        for (int c = 0; c < kNumChannels; c++)
            for (int i = 0; i < 4; i++) {
                const uint32_t value = h.read(KP_CH_ADDR(c, kRecoverRegisters[i]));
                h.bench.check(value == shadow[c][i], "%s: channel %d register 0x%02x reads 0x%08x, shadow 0x%08x", when,
                              c, kRecoverRegisters[i], value, shadow[c][i]);
            }
    };
    for (int c = 0; c < kNumChannels; c++)
        for (int i = 0; i < 4; i++) {
            uint32_t word = uint32_t(random());
            if (i == 0) word = (word & ~kFitLog2Bits) | uint32_t(c % 5) << 8;
            const ApbAccess a = h.write(KP_CH_ADDR(c, kRecoverRegisters[i]), word);
            h.bench.check(!a.slverr && a.model_accepts, "channel %d register 0x%02x <- 0x%08x: PSLVERR %d, model %s", c,
                          kRecoverRegisters[i], word, a.slverr, a.model_accepts ? "accepts" : "refuses");
            shadow[c][i] = word & kRecoverFieldBits[i];
        }
    read_back("after the writes");

    // FIT_LOG2 above 4 is refused and leaves the shadow as it was
    for (int c = 0; c < kNumChannels; c++)
        for (uint32_t fit_log2 = 5; fit_log2 <= 7; fit_log2++) {
            const uint32_t word = (uint32_t(random()) & ~kFitLog2Bits) | fit_log2 << 8;
            const ApbAccess a = h.write(KP_CH_ADDR(c, KP_CH_RECOVER), word);
            h.bench.check(a.slverr && !a.model_accepts, "channel %d CH_RECOVER <- 0x%08x: PSLVERR %d, model %s", c,
                          word, a.slverr, a.model_accepts ? "accepts" : "refuses");
        }
    read_back("after the refused writes");
    h.commit();
    read_back("after a COMMIT");

    // Counted recovered events
    Recorder log(h);
    auto settings = [](int c) {
        Recover r;
        r.on = c % 4 != 0;
        return r;
    };
    const int64_t from = start_recovery(h, settings);
    const int64_t base = h.model.index() + 400;
    std::vector<Planned> plans;
    int planned[kNumChannels] = {};
    for (int k = 0; k < 6; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const Recover r = settings(c);
            const bool second = k <= c % 5;
            Stimulus s;
            s.neutron = k & 1;
            if (second) s.later.push_back(pulse_at(50 + 7 * k));
            const bool recovered = second && r.on;
            Planned plan = plan_event(h, c, base + 1500 * k + 40 * c, s, r, recovered ? kRecovered : kNotRecovered,
                                      second ? 50 + 7 * k : -1, k);
            plan.set = second && !r.on ? KP_REASON_PU_IN : 0;
            planned[c] += recovered;
            plans.push_back(plan);
        }
    h.run(1500 * 6 + 1200);
    finish_recovery(h, log, plans, from);
    check_recovered_counts(h, planned);

    // The next interval has no record
    const int64_t edge = h.model.index() + 100;
    pps_pulse(h, edge);
    run_until(h, edge + 8);
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t count = h.read(KP_RATE_RECOVERED(c));
        h.bench.check(count == 0, "RECOVERED_%d reads %u for an interval without records", c, count);
    }
}

// The decay test

// Use-case recovery with the decay test on: CUT_BACK 2, FIT_LOG2 4, RECOVER_MIN 64, RECOVER_MARGIN
// 12 LSB, CHECK_MARGIN 4 LSB and R32 of a 40-sample decay
Recover use_case_check() {
    Recover r;
    r.fit_log2 = 4;
    r.min_offset = 64;
    r.margin = 12;
    r.check_margin = 4;
    r.decay32 = uint32_t(Recover::decay_over(32.0));
    return r;
}

// One case a channel, and the conditions its rehearsal must show with the test on
enum CheckCase {
    kCleanGamma,
    kCleanNeutron,
    kAboveInside,
    kAboveOutside,
    kBelowInside,
    kBelowOutside,
    kFallingRamp,
    kRisingRamp,
    kGapFirst,
    kGapLast,
    kGapBefore,
    kPeakBefore,
    kPeakFirst,
    kShortWindow,
    kFallingRampNeutron,
    kRisingRampNeutron
};

// The margin cases put the level this far (1/64 LSB) above or below the prediction
constexpr int64_t kCheckDistance[4] = {256, 257, -256, -257};

bool margin_case(int c) { return c >= kAboveInside && c <= kBelowOutside; }
bool ramp_case(int c) { return c == kFallingRamp || c == kRisingRamp || c >= kFallingRampNeutron; }

struct CheckPlan {
    Stimulus stimulus;
    Recover on;
    Recover off;
    int edge = 0;
    bool recovered = true;
    uint32_t set = 0;
};

// A ramp from t + 10 that is taken back slowly from t + 400, so that the restorer follows it long before
// the next round
void add_ramp(Stimulus& s, double slope, int length) {
    Fault ramp = fault_at(Fault::kRamp, 10, 10 + length);
    ramp.slope = slope;
    Fault back = fault_at(Fault::kRamp, 400, 2400);
    back.slope = -slope * length / 2000.0;
    s.faults.push_back(ramp);
    s.faults.push_back(back);
}

// Rehearsal of a stimulus with the decay test out of the way
Outcome rehearse_without_check(const Stimulus& s, Recover r) {
    r.check_margin = 0;
    return rehearse(s, r).outcome;
}

std::vector<CheckPlan> check_plans(Harness& h) {
    std::vector<CheckPlan> plans(kNumChannels);
    for (int c = 0; c < kNumChannels; c++) {
        CheckPlan& p = plans[size_t(c)];
        p.on = use_case_check();
        p.edge = 102;
        p.stimulus.neutron = c == kCleanNeutron || c == kShortWindow || c >= kFallingRampNeutron;
        if (margin_case(c)) {
            // R32 chosen so that the prediction lies exactly where the case wants it
            p.edge = 82;
            p.stimulus.later.push_back(pulse_at(p.edge));
            const Outcome o = rehearse_without_check(p.stimulus, p.on);
            const int64_t target = o.level - kCheckDistance[c - kAboveInside];
            const int64_t r32 = o.check_level > 0 ? (target * 65536 + o.check_level - 1) / o.check_level : -1;
            h.bench.check(target >= 0 && r32 >= 0 && r32 <= 65535 && floor_div(o.check_level * r32, 65536) == target,
                          "channel %d: no R32 predicts %lld from K = %lld", c, (long long)target,
                          (long long)o.check_level);
            p.on.decay32 = uint32_t(std::clamp<int64_t>(r32, 0, 65535));
            p.recovered = c == kAboveInside || c == kBelowInside;
        } else if (ramp_case(c)) {
            const bool falling = c == kFallingRamp || c == kFallingRampNeutron;
            add_ramp(p.stimulus, c == kFallingRamp ? -0.5 : (falling ? -0.1 : 0.1), c == kFallingRamp ? 200 : 300);
            p.edge = 122;
            p.recovered = false;
        } else if (c == kGapFirst || c == kGapLast || c == kGapBefore) {
            // The cut is t + 100, so the check window is t + 52 to t + 67
            const int64_t gap = c == kGapFirst ? 52 : (c == kGapLast ? 67 : 51);
            p.stimulus.faults.push_back(fault_at(Fault::kValidGap, gap, gap));
            p.recovered = c == kGapBefore;
            p.set = KP_REASON_GAP;
        } else if (c == kPeakBefore || c == kPeakFirst) {
            // The qualifying peak on c - L - 33 or c - L - 32, with a margin that passes both levels
            p.on.min_offset = 30;
            const int64_t peak = rehearse(p.stimulus, p.on).first_peak;
            int64_t needed = 0;
            for (int64_t back : {48, 49}) {
                Stimulus s = p.stimulus;
                s.later.push_back(pulse_at(int(peak + back + p.on.cut_back)));
                const Outcome o = rehearse_without_check(s, p.on);
                needed = std::max<int64_t>(needed, (std::llabs(o.level - o.predicted) + 63) / 64);
            }
            p.on.check_margin = int(std::max<int64_t>(needed, 1));
            p.edge = int(peak + (c == kPeakBefore ? 49 : 48) + p.on.cut_back);
            p.recovered = c == kPeakBefore;
        } else if (c == kShortWindow) {
            p.on.fit_log2 = 3;
            p.on.cut_back = 5;
            p.edge = 150;
        }
        if (p.stimulus.later.empty()) p.stimulus.later.push_back(pulse_at(p.edge));
        if (!p.recovered) p.set |= KP_REASON_PU_IN;
        p.off = p.on;
        p.off.check_margin = 0;
    }
    return plans;
}

// The rehearsal meets the case: with the test on, only the condition of the decay test that the case is
// about fails, and on the other channels all of them hold
void expect_case(Harness& h, int c, const CheckPlan& p) {
    const Outcome o = rehearse(p.stimulus, p.on).outcome;
    const int64_t distance = o.level - o.predicted;
    const int64_t peak_back = o.cut_index - p.on.length() - o.cut.peak;
    const bool peak_before = c != kPeakFirst;
    const bool valid = c != kGapFirst && c != kGapLast;
    const bool within = !ramp_case(c) && c != kAboveOutside && c != kBelowOutside;
    bool met = o.cut.found && o.falling && o.check_peak == peak_before && o.check_valid == valid &&
               o.check_within == within;
    if (margin_case(c)) met = met && distance == kCheckDistance[c - kAboveInside];
    if (c == kPeakBefore || c == kPeakFirst) met = met && peak_back == (c == kPeakBefore ? 33 : 32);
    h.bench.check(met, "channel %d: the rehearsal gives A - P = %lld, peak at c - L - %lld, check window valid %d",
                  c, (long long)distance, (long long)peak_back, o.check_valid);
}

// CH_RECOVER_CHECK: reset value 0, random words read back with bits 14 and 15 clear, before and after a
// COMMIT, which the model takes
void check_register(Harness& h) {
    std::mt19937_64 random(named_seed("recovery check register", h.seed));
    uint32_t shadow[kNumChannels] = {};
    auto read_back = [&](const char* when) {
        for (int c = 0; c < kNumChannels; c++) {
            bool slverr = false;
            const uint32_t value = h.read(KP_CH_ADDR(c, KP_CH_RECOVER_CHECK), &slverr);
            h.bench.check(value == shadow[c] && !slverr,
                          "%s: channel %d CH_RECOVER_CHECK reads 0x%08x%s, shadow 0x%08x", when, c, value,
                          slverr ? " with PSLVERR" : "", shadow[c]);
        }
    };
    read_back("after reset");
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t word = uint32_t(random());
        h.bench.check(h.model_write(KP_CH_ADDR(c, KP_CH_RECOVER_CHECK), word, "CH_RECOVER_CHECK"),
                      "channel %d CH_RECOVER_CHECK <- 0x%08x refused", c, word);
        shadow[c] = word & 0xFFFF3FFFu;
        h.bench.check(h.model.channel(c).config.check_margin == 0, "channel %d: the model took the shadow early", c);
    }
    read_back("after the writes");
    h.commit();
    read_back("after a COMMIT");
    for (int c = 0; c < kNumChannels; c++) {
        const ChannelConfig& config = h.model.channel(c).config;
        h.bench.check(config.check_margin == int(shadow[c] & 0x3FFF) && config.decay32 == shadow[c] >> 16,
                      "channel %d: the model did not take CH_RECOVER_CHECK at the COMMIT", c);
    }
}

// Every channel has one case of the decay test, placed on quiet lanes with the use-case settings, and
// the sixteen events of a round trigger two samples apart. Rounds: the test on; CHECK_MARGIN 0 with a
// COMMIT between (every event recovered); the test written to the shadows before the round and a
// COMMIT inside every open event before its cut (the events keep the test off); the reverse, keeping it
// on; and a last round off, as the second COMMIT left it.
void recover_check(Harness& h) {
    constexpr int64_t kSpacing = 3000;
    h.reset();
    quiet_lanes(h);
    check_register(h);
    Recorder log(h);

    const std::vector<CheckPlan> cases = check_plans(h);
    for (int c = 0; c < kNumChannels; c++)
        expect_case(h, c, cases[size_t(c)]);
    const int64_t from = start_recovery(h, [&cases](int c) { return cases[size_t(c)].on; });

    std::vector<Planned> plans;
    int planned_recovered[kNumChannels] = {};
    int64_t last_trigger = 0, first_cut = 0;
    auto round = [&](bool test_on, int kind) {
        const int64_t base = h.model.index() + 300;
        last_trigger = 0;
        first_cut = INT64_MAX;
        for (int c = 0; c < kNumChannels; c++) {
            const CheckPlan& p = cases[size_t(c)];
            const Recover& r = test_on ? p.on : p.off;
            const bool recovered = !test_on || p.recovered;
            Planned plan = plan_event(h, c, base + 2 * c, p.stimulus, r, recovered ? kRecovered : kNotRecovered,
                                      p.edge, kind);
            plan.set = test_on ? p.set : p.set & ~KP_REASON_PU_IN;
            plan.clear = recovered ? KP_REASON_PU_IN | KP_REASON_SHIFT : 0;
            planned_recovered[c] += recovered;
            plans.push_back(plan);
            last_trigger = std::max(last_trigger, plan.t);
            first_cut = std::min(first_cut, plan.t + p.edge - r.cut_back);
        }
    };
    auto write_check = [&](bool test_on) {
        for (int c = 0; c < kNumChannels; c++) {
            const CheckPlan& p = cases[size_t(c)];
            h.expect_write(KP_CH_ADDR(c, KP_CH_RECOVER_CHECK), (test_on ? p.on : p.off).check(), false,
                           "CH_RECOVER_CHECK");
        }
    };
    auto commit_inside = [&](const char* what) {
        run_until(h, last_trigger + 10);
        const ApbAccess commit = h.write(KP_COMMIT, KP_COMMIT_GO);
        const uint32_t pending = h.read(KP_COMMIT) & 0xFFFF;
        expect_corner(h, commit.index > last_trigger + 8 && commit.index < first_cut, what);
        h.bench.check(pending == 0xFFFF, "COMMIT reads 0x%04x with every channel inside an event", pending);
    };

    round(true, 0);
    h.run(kSpacing);
    write_check(false);
    h.commit();
    round(false, 1);
    h.run(kSpacing);
    write_check(true);
    round(false, 2);
    commit_inside("COMMIT of the test on inside every event before its cut");
    h.run(kSpacing);
    write_check(false);
    round(true, 3);
    commit_inside("COMMIT of the test off inside every event before its cut");
    h.run(kSpacing);
    round(false, 4);
    h.run(kSpacing);
    const Tally tally = finish_recovery(h, log, plans, from);
    check_recovered_counts(h, planned_recovered);

    // With the test on, a ramp after the trigger is REJECT with PU_IN, never NEUTRON
    std::map<std::pair<int, uint64_t>, const Record*> records;
    for (const Record& record : h.received)
        records[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = &record;
    int ramps = 0;
    for (const Event& event : h.model.events()) {
        const auto found = records.find({event.channel, event.timestamp});
        if (!ramp_case(event.channel) || found == records.end() || event.recovery.verdict == kNoPileupEdge ||
            event.recovered())
            continue;
        const uint32_t* w = found->second->data();
        ramps++;
        h.bench.check(KP_REC_CLASS(w) == KP_CLASS_REJECT && (KP_REC_REASONS(w) & KP_REASON_PU_IN) &&
                          !KP_REC_RECOVERED(w),
                      "channel %d t %lld: ramp event of class %u, reasons 0x%03x", event.channel, (long long)event.t,
                      KP_REC_CLASS(w), KP_REC_REASONS(w));
    }
    std::printf("decay test: %d of %d planned events recovered, %d levels exactly CHECK_MARGIN from the "
                "prediction, %d ramp events kept out\n",
                tally.recovered, tally.checked, tally.exact_check, ramps);
    expect_corner(h, ramps == 8, "the four ramps of the two rounds with the test on kept out");
    expect_corner(h, tally.exact_check == 4, "levels exactly CHECK_MARGIN above and below the prediction");
    expect_corner(h, tally.kinds.size() == 5 && tally.checked == 5 * kNumChannels, "every event of five rounds");
}

// The fit reads the substitute from the cut on. The even channels fit -8 to 119 and the odd ones 60 to
// 187, and a 400 LSB pulse in the tail gate gives edges from t + 35 to t + 189, so cuts fall before,
// inside and after each window.
void recover_fit(Harness& h) {
    constexpr int64_t kSpacing = 1200;
    constexpr int kRounds = 8;
    static const FitPlan kPlans[2] = {use_case_fit(-8, 128), use_case_fit(60, 128)};
    const Recover r;
    h.reset();
    quiet_lanes(h);
    Recorder log(h);
    const int64_t from = start_recovery(h, [](int) { return Recover(); });
    wait_until_free(h, 0);
    load_fit_bank(h, 0, shape_forest(8, false), [](int c) { return kPlans[c & 1]; });
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to the fit bank");

    const int64_t base = h.model.index() + 400;
    std::vector<Planned> plans;
    for (int k = 0; k < kRounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            Stimulus s;
            s.neutron = (k + c) & 1;
            s.later.push_back(pulse_at(35 + (16 * k + 5 * c) % 155));
            plans.push_back(plan_event(h, c, base + kSpacing * k + 23 * c, s, r, kEither, INT_MIN, k));
        }
    h.run(uint64_t(kSpacing) * kRounds + 1000);
    finish_fit_checks(h);
    check_planned(h, log, plans, from);

    // The four features from the samples, with z from the cut on, against the model's
    const std::vector<Event> events = h.model.events();
    int wrong = 0, past_cut = 0, substitute_counts = 0;
    for (const Planned& plan : plans) {
        const Event* event = nullptr;
        for (const Event& e : events)
            if (e.channel == plan.channel && std::llabs(e.t - plan.t) <= 3) event = &e;
        if (event == nullptr) continue;
        const Trace& trace = log.trace(plan.channel);
        const Outcome o = judge(trace, detect(trace, from), event->t, r);
        const FitPlan& fit = kPlans[plan.channel & 1];
        std::vector<int32_t> stream, raw;
        for (int i = 0; i < fit.weights.length; i++) {
            const int64_t k = event->t + fit.weights.start + i;
            raw.push_back(trace[size_t(k)].y);
            stream.push_back(o.recovered && k >= o.cut_index ? int32_t(o.z[size_t(k - o.cut_index)]) : raw.back());
        }
        const uint32_t* words = fit.weights.word[event->fine >> 4];
        const FitResult want = fit_window(stream.data(), words, fit.weights.length);
        const FitResult unrecovered = fit_window(raw.data(), words, fit.weights.length);
        const bool read_past = o.recovered && o.cut_index <= event->t + fit.weights.start + fit.weights.length - 1;
        past_cut += read_past;
        substitute_counts += read_past && unrecovered.feature[0] != want.feature[0];
        if (!std::equal(want.feature, want.feature + 4, event->feature + 8) && wrong++ < 10)
            std::printf("  channel %d t %lld: FIT_A %d, the samples give %d\n", event->channel, (long long)event->t,
                        event->feature[8], want.feature[0]);
    }
    std::printf("%d recovered events whose window reaches past the cut, %d where the substitute moves FIT_A\n",
                past_cut, substitute_counts);
    h.bench.check(wrong == 0, "%d events whose fit features differ from the samples'", wrong);
    expect_corner(h, substitute_counts >= 20, "windows that read the substitute");
}

const TopTestEntry kTests[] = {
    {"recover_cut", recover_cut, 200000},         {"recover_faults", recover_faults, 100000},
    {"recover_stuck", recover_stuck, 100000},     {"recover_margin", recover_margin, 100000},
    {"recover_ramp", recover_ramp, 100000},       {"recover_meets", recover_meets, 200000},
    {"recover_registers", recover_registers, 100000}, {"recover_check", recover_check, 100000},
    {"recover_fit", recover_fit, 200000},
};

}  // namespace
