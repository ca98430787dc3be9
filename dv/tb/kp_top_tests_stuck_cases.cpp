// Use case 2: bits that stick or come free inside the span where the pulse hides the bit's own steps
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "kp_top_tests.h"

using namespace kp;

namespace {

constexpr int kSpanFirst = -8;
constexpr int kSpanLast = 199;

// Raw samples of every lane from now to `until`, with the model and the lanes left there, from a run ahead
struct Preview {
    int64_t from = 0;
    std::vector<std::vector<int>> x;
    std::vector<Lane> lanes;
    BlockModel model;
    int at(int channel, int64_t n) const { return x[size_t(channel)][size_t(n - from)]; }
};

Preview preview(const Harness& h, const std::vector<Lane>& lanes, int64_t until) {
    Preview p;
    p.from = h.model.index();
    p.x.resize(kNumChannels);
    p.lanes = lanes;
    p.model = run_ahead(h, p.lanes, until, [&p](int64_t, const BlockModel&, const LaneSample* samples) {
        for (int c = 0; c < kNumChannels; c++)
            p.x[size_t(c)].push_back(samples[c].x);
    });
    return p;
}

bool bit_set(int x, int bit) { return (x >> bit) & 1; }

// A quiet lane at its own level, whose offset the use-case set also takes as BL_REF
Lane level_lane(const Harness& h, int channel, int level) {
    return Lane(named_seed("stuck_case" + std::to_string(channel), h.seed), level, 3.0);
}

// Each lane at its level, then the use-case set with the band forest. The result is where the pulses may begin.
double start_levels(Harness& h, const std::function<int(int channel)>& level) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)] = level_lane(h, c, level(c));
    start_use_case(h, 16384, nullptr, band_forest());
    return double(h.model.index()) + 400;
}

// Candidate pulses of a round lie 3 samples apart from channel to channel, each at its own fraction of a sample
double candidate_start(double base, int channel, int round) {
    return base + 29.0 * round + 3.0 * channel + double((channel + round) % 16) / 16;
}

// The event a case is after: its channel, trigger, pulse and stuck-bit episode
struct Case {
    int channel = 0;
    int64_t t = -1;
    Pulse pulse;
    Fault fault{};
};

void place(Harness& h, const Case& c) {
    h.lanes[size_t(c.channel)].add_pulse(c.pulse);
    h.lanes[size_t(c.channel)].add_fault(c.fault);
}

// Read samples from first to last relative to t, with the true sample beside each one the bit changed
void print_samples(const Case& c, const Preview& read, const Preview& clean, int first, int last) {
    std::printf("channel %d t %lld, bit %d at %d from t %+lld to t %+lld:", c.channel, (long long)c.t, c.fault.bit,
                c.fault.value, (long long)(c.fault.first - c.t), (long long)(c.fault.last - c.t));
    for (int k = first; k <= last; k++) {
        const int x = read.at(c.channel, c.t + k);
        const int truth = clean.at(c.channel, c.t + k);
        if (x != truth)
            std::printf(" t%+d %d (%d)", k, x, truth);
        else
            std::printf(" t%+d %d", k, x);
    }
    std::printf("\n");
}

// Triggers found again with the faults placed relative to them, until they hold. A channel whose trigger
// still moves after eight rounds is -1.
std::array<int64_t, kNumChannels> settled_triggers(
    const Harness& h, const std::vector<Lane>& lanes, int64_t until,
    const std::function<void(std::vector<Lane>&, const std::array<int64_t, kNumChannels>&)>& add_faults) {
    std::array<int64_t, kNumChannels> t = triggers_ahead(h, lanes, until);
    for (int round = 0; round < 8; round++) {
        std::vector<Lane> faulted = lanes;
        add_faults(faulted, t);
        const auto again = triggers_ahead(h, faulted, until);
        if (again == t) return t;
        t = again;
    }
    std::vector<Lane> faulted = lanes;
    add_faults(faulted, t);
    const auto again = triggers_ahead(h, faulted, until);
    for (int c = 0; c < kNumChannels; c++)
        if (again[size_t(c)] != t[size_t(c)]) t[size_t(c)] = -1;
    return t;
}

// Where a case is looked for: its channels, its pulse in each round of candidates, its stuck-bit episode for a
// trigger, and the situation it must show, judged on the lane with the episode, the true samples and the model
struct Search {
    const char* what = "";
    std::vector<int> channels;
    int rounds = 1;
    int print_first = kSpanFirst;
    int print_last = 8;
    std::function<Pulse(int channel, int round)> pulse;
    std::function<Fault(int channel, int64_t t, const Preview& clean)> fault;
    std::function<bool(const Case& c, const Lane& lane, const Preview& clean, const BlockModel& model)> holds;
};

struct Found {
    Case c;
    Preview read;
    Preview clean;
};

// The first candidate that shows the situation, with t of -1 when none does
Found find_case(const Harness& h, const Search& search) {
    Found found;
    for (int round = 0; round < search.rounds; round++) {
        std::vector<Lane> lanes = h.lanes;
        Pulse pulses[kNumChannels];
        int64_t until = h.model.index();
        for (int c : search.channels) {
            pulses[c] = search.pulse(c, round);
            lanes[size_t(c)].add_pulse(pulses[c]);
            until = std::max(until, int64_t(pulses[c].start) + kSpanLast + 100);
        }
        found.clean = preview(h, lanes, until);

        // A trigger without room for the episode and the span in the run ahead gets no episode
        auto usable = [&h, until](int64_t t) { return t >= h.model.index() + 100 && t + kSpanLast < until; };
        auto add_faults = [&](std::vector<Lane>& faulted, const std::array<int64_t, kNumChannels>& t) {
            for (int c : search.channels)
                if (usable(t[size_t(c)])) faulted[size_t(c)].add_fault(search.fault(c, t[size_t(c)], found.clean));
        };
        const auto t = settled_triggers(h, lanes, until, add_faults);
        add_faults(lanes, t);
        found.read = preview(h, lanes, until);
        for (int c : search.channels) {
            if (!usable(t[size_t(c)])) continue;
            found.c = Case{c, t[size_t(c)], pulses[c], search.fault(c, t[size_t(c)], found.clean)};
            if (search.holds(found.c, found.read.lanes[size_t(c)], found.clean, found.read.model)) return found;
        }
    }
    found.c.t = -1;
    return found;
}

// Runs the cases, then every event whose span holds a sample that the stuck bit changed must be REJECT with a
// reason, and each case's own event must be one of them
void judge_cases(Harness& h, const std::vector<Case>& cases, const char* what) {
    int64_t end = h.model.index();
    for (const Case& c : cases)
        end = std::max(end, c.t + kSpanLast + 100);
    h.run(uint64_t(end - h.model.index()));
    finish_checks(h);

    const auto by_event = records_by_event(h);
    Outcomes out;
    size_t found = 0;
    for (const Event& event : h.model.events()) {
        const auto record = by_event.find({event.channel, event.timestamp});
        if (record == by_event.end()) continue;
        const ChannelConfig& config = h.model.channel(event.channel).config;
        if (!h.lanes[size_t(event.channel)].altered(event.t + config.first_gate_start(),
                                                     event.t + config.last_gate_end()))
            continue;
        bool gamma = false;
        for (const Case& c : cases)
            if (c.channel == event.channel && c.t == event.t) {
                found++;
                gamma = !c.pulse.neutron;
            }
        judge_harmed(h, event, record->second.data(), gamma, what, out);
    }
    expect_corner(h, found == cases.size(), "the stuck bit changes samples of every case's span");
    print_outcomes(what, out);
}

// Finds a case for every search, runs them and judges their events, then checks that the run showed each
// situation as the run ahead did
void run_cases(Harness& h, const std::vector<Search>& searches, const char* what) {
    std::vector<Found> found;
    std::vector<Case> cases;
    for (const Search& search : searches) {
        found.push_back(find_case(h, search));
        const Case& c = found.back().c;
        expect_corner(h, c.t >= 0, search.what);
        if (c.t < 0) continue;
        print_samples(c, found.back().read, found.back().clean, search.print_first, search.print_last);
        cases.push_back(c);
        place(h, c);
    }
    judge_cases(h, cases, what);
    for (size_t i = 0; i < searches.size(); i++) {
        const Case& c = found[i].c;
        if (c.t >= 0)
            expect_corner(h, searches[i].holds(c, h.lanes[size_t(c.channel)], found[i].clean, h.model),
                          searches[i].what);
    }
}

// The sample the lane gives where a stuck bit may have changed the true one
int read_at(const Case& c, const Lane& lane, const Preview& clean, int64_t n) {
    return clean.at(c.channel, n) ^ (lane.altered(n, n) ? 1 << c.fault.bit : 0);
}

// Case A. Bit 9 sticks at 1 at t - 2 on a quiet lane, whose step of 512 LSB arms the event. A gamma later in
// the span has its samples with bit 9 clear lifted by the same bit until its fall reaches samples that have
// bit 9 set of their own, and the bit comes free there unseen.
void stuck_span_a(Harness& h) {
    // A gamma delay samples after t, of which the bit lifts `lifted` samples, the last at t + last_lifted
    struct Shelf {
        int channel;
        int level;
        double amplitude;
        double delay;
        int lifted;
        int last_lifted;
    };

    // Each pulse starts where its first sample lies at or above the shelf, or is lifted onto it. A first sample
    // 40 LSB under the shelf would mark a peak in the pile-up inspector and make the pulse a PU_IN edge.
    constexpr Shelf kShelves[] = {{3, 172, 1559, 26.65, 2, 29}, {11, 123, 2497, 31.9, 4, 37}};
    constexpr int kBit = 9;
    const int64_t step = int64_t(start_levels(h, [&h, &kShelves](int c) {
        for (const Shelf& s : kShelves)
            if (s.channel == c) return s.level;
        return h.lanes[size_t(c)].offset();
    }));
    const int64_t until = step + 300;
    std::vector<Lane> lanes = h.lanes;
    Pulse pulses[kNumChannels];
    for (const Shelf& s : kShelves) {
        pulses[s.channel] = fast_pulse(double(step + 2) + s.delay, s.amplitude, false);
        lanes[size_t(s.channel)].add_pulse(pulses[s.channel]);
    }
    const Preview clean = preview(h, lanes, until);
    for (const Shelf& s : kShelves)
        lanes[size_t(s.channel)].add_fault(Fault{Fault::kStuckBit, step, until, kBit, 1, 0, 0});
    const auto t = triggers_ahead(h, lanes, until);

    // The bit comes free at the last sample of the fall with bit 9 set of its own
    std::vector<Case> cases;
    for (const Shelf& s : kShelves) {
        Case c;
        c.channel = s.channel;
        c.t = t[size_t(s.channel)];
        c.pulse = pulses[s.channel];
        expect_corner(h, c.t == step + 2, "the step arms an event with its trigger two samples later");
        if (c.t != step + 2) return;
        int64_t release = c.t + s.last_lifted + 1;
        while (release + 1 < until && bit_set(clean.at(c.channel, release + 1), kBit))
            release++;
        c.fault = Fault{Fault::kStuckBit, step, release - 1, kBit, 1, 0, 0};
        cases.push_back(c);
    }
    std::vector<Lane> faulted = h.lanes;
    for (const Case& c : cases) {
        faulted[size_t(c.channel)].add_pulse(c.pulse);
        faulted[size_t(c.channel)].add_fault(c.fault);
    }
    const Preview read = preview(h, faulted, until);

    for (size_t i = 0; i < cases.size(); i++) {
        const Case& c = cases[i];
        const Shelf& s = kShelves[i];
        print_samples(c, read, clean, -3, int(c.fault.last - c.t) + 2);
        bool flat = true;
        for (int64_t n = step; n < int64_t(std::ceil(c.pulse.start)); n++)
            flat = flat && std::abs(read.at(c.channel, n) - (s.level + 512)) <= 12;
        expect_corner(h, flat, "the lane flat at its level plus 512 LSB from the step to the pulse");
        const int64_t release = c.fault.last + 1;
        expect_corner(h,
                      bit_set(clean.at(c.channel, release), kBit) &&
                          clean.at(c.channel, release) < clean.at(c.channel, release - 1),
                      "the bit comes free on the fall where the true sample has it set");
        place(h, c);
    }
    judge_cases(h, cases, "bit 9 stuck at 1 from t - 2 over a gamma");

    // Only the pulse's samples under the first block with bit 9 set are lifted
    for (size_t i = 0; i < cases.size(); i++) {
        const Case& c = cases[i];
        const Shelf& s = kShelves[i];
        const Lane& lane = h.lanes[size_t(c.channel)];
        const int64_t pulse_first = int64_t(std::ceil(c.pulse.start));
        expect_corner(h, lane.altered_count(step, pulse_first - 1) == pulse_first - step,
                      "the stuck bit lifts every sample of the quiet lane up to the pulse");
        expect_corner(h,
                      lane.altered_count(pulse_first, c.t + kSpanLast) == s.lifted &&
                          lane.altered(c.t + s.last_lifted, c.t + s.last_lifted),
                      "the stuck bit lifts the pulse's samples with bit 9 clear up to the last one expected");
    }
}

// Case B. Bit 5 sticks at 1 from t - 60 on a lane whose level has it clear, which lifts the lane by 32 LSB, and
// comes free on a neutron's fall at t + 6 or just before a gamma at t - 4. The baseline must have taken in
// none of the lifted samples by the trigger, or DRIFT and SHIFT would reject the event for another reason.
void stuck_span_b(Harness& h) {
    struct Edge {
        int level;
        bool neutron;
        int last;
        const char* what;
    };
    constexpr Edge kEdges[2] = {{264, true, 5, "bit 5 at 1 from t - 60 to t + 5 under a neutron"},
                                {218, false, -5, "bit 5 at 1 from t - 60 to t - 5 before a gamma"}};
    constexpr int kBit = 5;
    constexpr double kAmplitude = 1467;
    const double base = start_levels(h, [&kEdges](int c) { return kEdges[c / 8].level; });

    std::vector<Search> searches;
    for (int i = 0; i < 2; i++) {
        const Edge& edge = kEdges[i];
        Search search;
        search.what = edge.what;
        for (int c = 8 * i; c < 8 * i + 8; c++)
            search.channels.push_back(c);
        search.rounds = 12;
        search.pulse = [base, edge](int c, int round) {
            return fast_pulse(candidate_start(base, c, round), kAmplitude, edge.neutron);
        };
        search.fault = [edge](int, int64_t t, const Preview&) {
            return Fault{Fault::kStuckBit, t - 60, t + edge.last, kBit, 1, 0, 0};
        };

        // The span's samples lifted up to the release, the trigger on the pulse, and the baseline unmoved
        search.holds = [edge](const Case& c, const Lane& lane, const Preview& clean, const BlockModel& model) {
            const int64_t lifted_last = std::min(c.t + edge.last, c.t - 3);
            bool holds = lane.altered_count(c.t + kSpanFirst, lifted_last) == lifted_last - c.t - kSpanFirst + 1 &&
                         c.t - c.pulse.start > 2 && c.t - c.pulse.start < 4 &&
                         std::abs(model.channel(c.channel).baseline_at(c.t + 1) - 64 * edge.level) <= 2 * 64;
            if (edge.neutron)
                return holds && lane.altered_count(c.t + 2, c.t + 5) == 4 &&
                       read_at(c, lane, clean, c.t + 6) < read_at(c, lane, clean, c.t + 5);
            return holds && read_at(c, lane, clean, c.t - 4) < read_at(c, lane, clean, c.t - 5) - 16;
        };
        searches.push_back(search);
    }
    run_cases(h, searches, "bit 5 at 1 coming free at the pulse");
}

// Case C. Bit 5 sticks at 0 from t + 20 to t + 41 under a neutron's tail, which crosses from a block of 32
// codes with bit 5 set into one with it clear and on into the next with it set. The lane rises where the tail
// enters the clear block and falls where it leaves it, so the rise comes before the fall.
void stuck_span_c(Harness& h) {
    constexpr int kLevel = 286;
    constexpr int kBit = 5;
    const double base = start_levels(h, [](int) { return kLevel; });

    Search search;
    search.what = "bit 5 at 0 from t + 20 to t + 41 over a rise and then a fall";
    for (int c = 0; c < kNumChannels; c++)
        search.channels.push_back(c);
    search.rounds = 8;
    search.print_first = 17;
    search.print_last = 44;
    search.pulse = [base](int c, int round) { return fast_pulse(candidate_start(base, c, round), 931, true); };
    search.fault = [](int, int64_t t, const Preview&) {
        return Fault{Fault::kStuckBit, t + 20, t + 41, kBit, 0, 0, 0};
    };

    // Bit 5 of the true tail goes from set to clear and back to set once each inside the episode, with the
    // steps in the band of the sawtooth
    search.holds = [](const Case& c, const Lane& lane, const Preview& clean, const BlockModel&) {
        int64_t changes[2] = {};
        int count = 0;
        for (int64_t n = c.fault.first + 1; n <= c.fault.last; n++) {
            if (bit_set(clean.at(c.channel, n), kBit) == bit_set(clean.at(c.channel, n - 1), kBit)) continue;
            if (count < 2) changes[count] = n;
            count++;
        }
        if (count != 2 || !lane.altered(c.fault.first, c.fault.first)) return false;
        const int rise = read_at(c, lane, clean, changes[0]) - read_at(c, lane, clean, changes[0] - 1);
        const int fall = read_at(c, lane, clean, changes[1] - 1) - read_at(c, lane, clean, changes[1]);
        return rise > 16 && rise < 48 && fall > 16 && fall < 48;
    };
    run_cases(h, {search}, "bit 5 at 0 under a neutron's tail");
}

// Case D. Bit 5 sticks at 1 from the quiet end of a gamma's span on a lane at 164 LSB, whose level has the bit
// set, so only a noise sample under 160 LSB is lifted. It stands 20 to 25 LSB above both neighbours.
void stuck_span_d(Harness& h) {
    constexpr int kLevel = 164;
    constexpr int kBit = 5;
    const double base = start_levels(h, [](int) { return kLevel; });

    Search search;
    search.what = "one noise sample lifted by bit 5 at 1 at the quiet end of the span";
    for (int c = 0; c < kNumChannels; c++)
        search.channels.push_back(c);
    search.rounds = 8;
    search.print_first = 120;
    search.print_last = kSpanLast;
    search.pulse = [base](int c, int round) { return fast_pulse(candidate_start(base, c, round), 1323, false); };

    // From just after the last noise sample before the lifted one, or from t + 100
    search.fault = [](int c, int64_t t, const Preview& clean) {
        int64_t lifted = t + kSpanLast;
        while (lifted > t + 100 && bit_set(clean.at(c, lifted), kBit))
            lifted--;
        int64_t first = lifted - 1;
        while (first > t + 100 && bit_set(clean.at(c, first - 1), kBit))
            first--;
        return Fault{Fault::kStuckBit, first, t + kSpanLast + 60, kBit, 1, 0, 0};
    };
    search.holds = [](const Case& c, const Lane& lane, const Preview& clean, const BlockModel&) {
        if (lane.altered_count(c.t + kSpanFirst, c.t + kSpanLast) != 1) return false;
        int64_t lifted = c.fault.first;
        while (!lane.altered(lifted, lifted))
            lifted++;
        const int x = read_at(c, lane, clean, lifted);
        const int above_before = x - read_at(c, lane, clean, lifted - 1);
        const int above_after = x - read_at(c, lane, clean, lifted + 1);
        return lifted >= c.t + 120 && lifted <= c.t + kSpanLast - 2 && above_before >= 20 && above_before <= 25 &&
               above_after >= 20 && above_after <= 25;
    };
    run_cases(h, {search}, "bit 5 at 1 over a gamma's quiet end");
}

// The trigger lies on the case's own pulse, two to four samples after it starts
bool on_pulse(const Case& c) { return c.t - c.pulse.start > 2 && c.t - c.pulse.start < 4; }

// The stuck bit changed exactly the samples at the given offsets from t among those from first to last
bool changed_exactly(const Case& c, const Lane& lane, int first, int last, const std::vector<int>& offsets) {
    bool each = true;
    for (int k : offsets)
        each = each && lane.altered(c.t + k, c.t + k);
    return each && lane.altered_count(c.t + first, c.t + last) == int64_t(offsets.size());
}

// Offset from t of the first largest sample of the span as the lane gives it
int peak_offset(const Case& c, const Lane& lane, const Preview& clean) {
    int peak = kSpanFirst;
    for (int k = kSpanFirst + 1; k <= kSpanLast; k++)
        if (read_at(c, lane, clean, c.t + k) > read_at(c, lane, clean, c.t + peak)) peak = k;
    return peak;
}

// A candidate start late in its sample, an eighth or less before the next, so that the pulse's first rising
// sample lies three samples before the trigger
double late_start(double base, int channel, int round) {
    return std::floor(candidate_start(base, channel, round)) + 0.875 + double((channel + 3 * round) % 8) / 64;
}

// Candidate amplitudes spread over 2% either side, so that the bit's pattern on the pulse differs between them
double spread(double amplitude, int channel, int round) {
    return amplitude * (1 + 0.004 * ((channel + 7 * round) % 11 - 5));
}

// Case E. A bit sticks at 0 before the span on a lane whose level has it set and comes free at t - 5, so the
// span's first samples sink by the bit's weight just before the pulse: bit 7 on a lane at 142 LSB before a
// gamma, and bit 5 on one at 187 LSB before a neutron, where a noise sample at t - 8 already has bit 5 clear.
// The restorer must have taken none of the sunk samples, or the level would no longer stand off the baseline.
void stuck_span_e(Harness& h) {
    struct Sink {
        int level;
        int bit;
        int first;
        double amplitude;
        bool neutron;
        std::vector<int> changed;
        const char* what;
    };
    const Sink kSinks[2] = {{142, 7, -38, 2581, false, {-8, -7, -6}, "bit 7 at 0 from t - 38 to t - 6 before a gamma"},
                            {187, 5, -34, 727, true, {-7, -6}, "bit 5 at 0 from t - 34 to t - 6 before a neutron"}};
    const double base = start_levels(h, [&kSinks](int c) { return kSinks[c / 8].level; });

    std::vector<Search> searches;
    for (int i = 0; i < 2; i++) {
        const Sink& sink = kSinks[i];
        Search search;
        search.what = sink.what;
        for (int c = 8 * i; c < 8 * i + 8; c++)
            search.channels.push_back(c);
        search.rounds = 16;
        search.print_last = 1;
        search.pulse = [base, &sink](int c, int round) {
            return fast_pulse(candidate_start(base, c, round), sink.amplitude, sink.neutron);
        };
        search.fault = [&sink](int, int64_t t, const Preview&) {
            return Fault{Fault::kStuckBit, t + sink.first, t - 6, sink.bit, 0, 0, 0};
        };
        search.holds = [&sink](const Case& c, const Lane& lane, const Preview&, const BlockModel& model) {
            const ChannelModel& channel = model.channel(c.channel);
            bool unmoved = bit_set(sink.level, sink.bit);
            for (int k = kSpanFirst; k <= -5; k++)
                unmoved = unmoved && std::abs(channel.baseline_at(c.t + k) - 64 * sink.level) <= 2 * 64;
            return unmoved && on_pulse(c) && changed_exactly(c, lane, kSpanFirst, kSpanLast, sink.changed);
        };
        searches.push_back(search);
    }
    run_cases(h, searches, "a bit at 0 coming free before the pulse");
}

// Case F. Bit 5 sticks at 1 from t + 87 to t + 128 under a neutron's tail on a lane at 151 LSB, while the tail
// still lies in the block of 192 to 223 codes. It lifts four samples by 32 LSB, and from t + 91 the true tail
// has the bit set of its own, so the lane shows four lifted samples between two flat fours.
void stuck_span_f(Harness& h) {
    constexpr int kLevel = 151;
    constexpr int kBit = 5;
    constexpr int kThreshold = 40;
    const double base = start_levels(h, [](int) { return kLevel; });

    Search search;
    search.what = "four tail samples lifted by bit 5 at 1 from t + 87, between flat fours";
    for (int c = 0; c < kNumChannels; c++)
        search.channels.push_back(c);
    search.rounds = 24;
    search.print_first = 81;
    search.print_last = 94;
    search.pulse = [base](int c, int round) { return fast_pulse(candidate_start(base, c, round), 1675, true); };
    search.fault = [](int, int64_t t, const Preview&) {
        return Fault{Fault::kStuckBit, t + 87, t + 128, kBit, 1, 0, 0};
    };

    // Both fours within half the threshold, the lifted samples 3/8 of it above every sample of both, and the
    // four after no higher than the four before, as a decaying tail leaves them
    search.holds = [](const Case& c, const Lane& lane, const Preview& clean, const BlockModel&) {
        if (!on_pulse(c) || !changed_exactly(c, lane, kSpanFirst, kSpanLast, {87, 88, 89, 90})) return false;
        auto read = [&](int k) { return read_at(c, lane, clean, c.t + k); };
        int before_low = read(83), before_high = read(83), after_low = read(91), after_high = read(91);
        int lifted_low = read(87);
        for (int k = 0; k < 4; k++) {
            before_low = std::min(before_low, read(83 + k));
            before_high = std::max(before_high, read(83 + k));
            after_low = std::min(after_low, read(91 + k));
            after_high = std::max(after_high, read(91 + k));
            lifted_low = std::min(lifted_low, read(87 + k));
        }
        return 2 * (before_high - before_low) < kThreshold && 2 * (after_high - after_low) < kThreshold &&
               8 * (lifted_low - std::max(before_high, after_high)) > 3 * kThreshold && after_high <= before_high;
    };
    run_cases(h, {search}, "bit 5 at 1 over four tail samples");
}

// Case G. Bit 5 sticks at 1 from t - 13 to t + 6 on a lane at 120 LSB, whose level has the bit set, under a
// gamma that starts just after t - 4 and has its largest sample at t - 1. It lifts t - 2, t to t + 3, t + 5 and
// t + 6 but not t + 4, whose true sample has the bit set, so the first fall bends against its own curve there by
// six times 32 LSB.
void stuck_span_g(Harness& h) {
    constexpr int kLevel = 120;
    constexpr int kBit = 5;
    const double base = start_levels(h, [](int) { return kLevel; });

    Search search;
    search.what = "bit 5 at 1 from t - 13 to t + 6 lifting the first fall around t + 4";
    for (int c = 0; c < kNumChannels; c++)
        search.channels.push_back(c);
    search.rounds = 48;
    search.print_first = -3;
    search.print_last = 7;
    search.pulse = [base](int c, int round) {
        return fast_pulse(late_start(base, c, round), spread(1404, c, round), false);
    };
    search.fault = [](int, int64_t t, const Preview&) {
        return Fault{Fault::kStuckBit, t - 13, t + 6, kBit, 1, 0, 0};
    };
    search.holds = [](const Case& c, const Lane& lane, const Preview& clean, const BlockModel&) {
        return bit_set(kLevel, kBit) && on_pulse(c) && peak_offset(c, lane, clean) == -1 &&
               changed_exactly(c, lane, kSpanFirst, kSpanLast, {-2, 0, 1, 2, 3, 5, 6});
    };
    run_cases(h, {search}, "bit 5 at 1 coming free on the first fall");
}

// Case H. A bit stuck at 1 on a lane whose level has it set comes free just after the pulse's top, so it
// changes samples of the rise and top alone: bit 5 from t - 39 to t + 3 on a lane at 117 LSB under a neutron
// that starts just after t - 4, which it lifts at t - 3 to t - 1, and bit 6 from t - 57 to t + 2 on a lane at
// 102 LSB under a neutron, which it lifts at t - 2 and t. A clean pulse of slightly other height or start gives
// the same samples within the noise, so these events keep the class of their pulse and fail the harm check.
void stuck_span_h(Harness& h) {
    struct Top {
        int level;
        int bit;
        int first;
        int last;
        double amplitude;
        std::vector<int> changed;
        const char* what;
    };
    const Top kTops[2] = {{117, 5, -39, 3, 2896, {-3, -2, -1}, "bit 5 at 1 from t - 39 to t + 3 over a neutron's top"},
                          {102, 6, -57, 2, 2200, {-2, 0}, "bit 6 at 1 from t - 57 to t + 2 over a neutron's top"}};
    const double base = start_levels(h, [&kTops](int c) { return kTops[c / 8].level; });

    std::vector<Search> searches;
    for (int i = 0; i < 2; i++) {
        const Top& top = kTops[i];
        Search search;
        search.what = top.what;
        for (int c = 8 * i; c < 8 * i + 8; c++)
            search.channels.push_back(c);
        search.rounds = 32;
        search.print_first = -4;
        search.print_last = 4;
        search.pulse = [base, &top, i](int c, int round) {
            return fast_pulse(i == 0 ? late_start(base, c, round) : candidate_start(base, c, round),
                              spread(top.amplitude, c, round), true);
        };
        search.fault = [&top](int, int64_t t, const Preview&) {
            return Fault{Fault::kStuckBit, t + top.first, t + top.last, top.bit, 1, 0, 0};
        };

        // Every changed sample lies at most two samples past the largest
        search.holds = [&top](const Case& c, const Lane& lane, const Preview& clean, const BlockModel&) {
            return bit_set(top.level, top.bit) && on_pulse(c) &&
                   changed_exactly(c, lane, kSpanFirst, kSpanLast, top.changed) &&
                   top.changed.back() <= peak_offset(c, lane, clean) + 2;
        };
        searches.push_back(search);
    }
    run_cases(h, searches, "a bit at 1 over the pulse's rise and top");
}

const TopTestEntry kTests[] = {
    {"fault_stuck_span_a", stuck_span_a, 100000},
    {"fault_stuck_span_b", stuck_span_b, 100000},
    {"fault_stuck_span_c", stuck_span_c, 100000},
    {"fault_stuck_span_d", stuck_span_d, 100000},
    {"fault_stuck_span_e", stuck_span_e, 100000},
    {"fault_stuck_span_f", stuck_span_f, 100000},
    {"fault_stuck_span_g", stuck_span_g, 100000},
    {"fault_stuck_span_h", stuck_span_h, 100000},
};

}  // namespace
