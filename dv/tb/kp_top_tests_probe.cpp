// Probes of kp_top: combined input faults, span edges, random channel settings and racing commands
#include <algorithm>
#include <climits>
#include <cmath>
#include <random>
#include <string>

#include "kp_count_host.h"
#include "kp_top_tests.h"

using namespace kp;

namespace {

// Port log

// Every sample driven at the ports, with the baseline the model held for it, and the sets each
// channel took; the span checks below read the samples back from here, not from the model
class PortLog {
  public:
    explicit PortLog(Harness& h) : h_(h) {
        restart();
        h.after_edge.push_back([this]() { edge(); });
    }
    ~PortLog() { h_.after_edge.clear(); }

    // After a reset of the block the indices start again from 0
    void restart() {
        for (int c = 0; c < kNumChannels; c++) {
            samples_[c].clear();
            baselines_[c].clear();
            taken_[c].assign(1, {INT64_MIN, h_.model.channel(c).config});
            take_[c] = h_.model.channel(c).take_index();
        }
    }

    bool known(int64_t index) const { return index >= 0 && index < int64_t(samples_[0].size()); }
    int64_t size() const { return int64_t(samples_[0].size()); }
    const std::vector<std::pair<int64_t, ChannelConfig>>& taken(int c) const { return taken_[c]; }
    const LaneSample& sample(int c, int64_t index) const { return samples_[c][size_t(index)]; }
    int32_t baseline(int c, int64_t index) const { return baselines_[c][size_t(index)]; }

    // The set in effect at an index; a channel takes a set only outside its events
    const ChannelConfig& config_at(int c, int64_t index) const {
        const auto& list = taken_[c];
        size_t i = list.size() - 1;
        while (i > 0 && list[i].first > index)
            i--;
        return list[i].second;
    }

  private:
    void edge() {
        const int64_t index = h_.model.index() - 1;
        for (int c = 0; c < kNumChannels; c++) {
            if (int64_t(samples_[c].size()) != index) {
                samples_[c].resize(size_t(index));
                baselines_[c].resize(size_t(index));
            }
            samples_[c].push_back(h_.lane_sample(c));
            baselines_[c].push_back(h_.model.channel(c).baseline_at(index));
            const int64_t take = h_.model.channel(c).take_index();
            if (take != take_[c]) {
                taken_[c].push_back({take, h_.model.channel(c).config});
                take_[c] = take;
            }
        }
    }

    Harness& h_;
    std::vector<LaneSample> samples_[kNumChannels];
    std::vector<int32_t> baselines_[kNumChannels];
    std::vector<std::pair<int64_t, ChannelConfig>> taken_[kNumChannels];
    int64_t take_[kNumChannels] = {};
};

// Span rules

// Rules for a bit that sticks or comes free inside the span; the sawtooth names the order of its steps
enum InsideRule {
    kStuckToEnd,
    kSawtoothFallFirst,
    kSawtoothRiseFirst,
    kSuddenFall,
    kSpike,
    kFlatTop,
    kOffsetStart,
    kShelf,
    kFallBetweenFlats,
    kSpikeBetweenFlats,
    kConcaveFall,
    kKinkInFall,
    kBelowBaseline,
    kFallToBaseline,
    kRiseBetweenFlats,
    kOddFall,
    kOffsetBeforePulse,
    kInsideRules
};

const char* const kInsideRuleNames[kInsideRules] = {
    "stuck to the end", "sawtooth, fall first", "sawtooth, rise first", "sudden fall",
    "spike", "flat top", "offset start", "shelf",
    "fall between flats", "spike between flats", "concave fall", "kink in the fall",
    "below the baseline", "fall to the baseline", "rise between flats", "odd fall",
    "offset before the pulse"};

std::string inside_rule_names(uint32_t rules) {
    std::string names;
    for (int rule = 0; rule < kInsideRules; rule++)
        if ((rules >> rule) & 1) names += (names.empty() ? "" : ", ") + std::string(kInsideRuleNames[rule]);
    return names;
}

struct SpanFacts {
    bool has_span = false;
    bool gap = false;
    bool overrange = false;
    uint16_t stuck_bits = 0;
    uint32_t inside_rules = 0;  // one bit per InsideRule that holds
};

int bit_of(int x, int i) { return (x >> i) & 1; }

// The rules for a bit that sticks or comes free inside the span [first, last] of the event triggered
// at t. They read only judged samples (valid and not over range), and every index a rule names lies
// in the span, which judged() checks.
uint32_t stuck_inside_span(const PortLog& log, int c, const ChannelConfig& config, int64_t t, int64_t first,
                           int64_t last) {
    const int thr = config.pu_thr;
    if (thr == 0) return 0;
    auto judged = [&](int64_t j) {
        if (j < first || j > last) return false;
        const LaneSample& s = log.sample(c, j);
        return s.valid && !s.overrange;
    };
    auto x = [&](int64_t j) { return int(log.sample(c, j).x); };
    auto y = [&](int64_t j) { return 64 * int32_t(log.sample(c, j).x) - log.baseline(c, j); };
    auto bit = [&](int64_t j, int i) { return bit_of(x(j) & 0x3FFF, i); };

    // Lowest and highest x of a group, and whether every index of it is judged
    struct Extent {
        bool judged = true;
        int low = INT_MAX;
        int high = INT_MIN;
    };
    auto extent = [&](int64_t from, int64_t to) {
        Extent e;
        for (int64_t j = from; j <= to; j++) {
            if (!judged(j)) return Extent{false, 0, 0};
            e.low = std::min(e.low, x(j));
            e.high = std::max(e.high, x(j));
        }
        return e;
    };
    auto flat = [&](const Extent& e) { return e.judged && 2 * (e.high - e.low) < thr; };

    uint32_t rules = 0;
    auto mark = [&rules](InsideRule rule) { rules |= 1u << rule; };

    for (int i = 0; i <= 12; i++) {
        if ((2 << i) <= thr) continue;

        // Stuck to the end
        int64_t u = last + 1, previous = last + 1;
        for (int64_t j = first; j <= last; j++) {
            if (!judged(j)) continue;
            if (previous > last || bit(j, i) != bit(previous, i)) u = j;
            previous = j;
        }
        Extent tail;
        for (int64_t j = u; j <= last; j++) {
            if (!judged(j)) continue;
            tail.low = std::min(tail.low, x(j));
            tail.high = std::max(tail.high, x(j));
        }
        if (u <= last && tail.high - tail.low > (2 << i)) mark(kStuckToEnd);

        // Sawtooth, each step between two adjacent judged indices, in either order while bit i holds
        bool fall_seen = false, rise_seen = false;
        previous = last + 1;
        for (int64_t j = first; j <= last; j++) {
            if (!judged(j)) continue;
            const bool holds = previous > last || bit(j, i) == bit(previous, i);
            previous = j;
            if (!holds) {
                fall_seen = rise_seen = false;
                continue;
            }
            if (!judged(j - 1)) continue;
            const int step = x(j) - x(j - 1);
            if (2 * std::abs(step) <= (1 << i) || 2 * std::abs(step) >= (3 << i)) continue;
            if (step > 0 && fall_seen) mark(kSawtoothFallFirst);
            if (step < 0 && rise_seen) mark(kSawtoothRiseFirst);
            if (step < 0) fall_seen = true;
            if (step > 0 && judged(j - 2) && x(j - 2) > x(j - 1) && y(j - 1) > 32 * thr) rise_seen = true;
        }
    }

    // Sudden fall
    for (int64_t j = first + 1; j <= last; j++) {
        if (!judged(j - 1) || !judged(j)) continue;
        const int drop = x(j - 1) - x(j);
        if (drop > thr && 128 * int64_t(drop) > y(j - 1)) mark(kSuddenFall);
    }

    // Spike
    auto near_baseline = [&](int64_t j) { return y(j) >= -32 * thr && y(j) < 32 * thr; };
    for (int64_t j = first + 1; j < last; j++) {
        if (!judged(j - 1) || !judged(j) || !judged(j + 1)) continue;
        if (!near_baseline(j - 1) || !near_baseline(j + 1)) continue;
        const int up = 8 * (x(j) - x(j - 1)), down = 8 * (x(j) - x(j + 1));
        if ((up > 5 * thr && down > 5 * thr) || (-up > 5 * thr && -down > 5 * thr)) mark(kSpike);
    }

    // Flat top
    for (int64_t j = first + 7; j <= last; j++) {
        bool high_enough = true;
        for (int64_t k = j - 7; k <= j && high_enough; k++)
            high_enough = judged(k) && y(k) > 1024 * thr;
        if (!high_enough) continue;
        bool close = true;
        for (int k = 1; k <= 7; k++)
            close = close && 4 * std::abs(x(j) - x(j - k)) < thr;
        if (close) mark(kFlatTop);
    }

    // Offset start. Each sample's y takes the baseline in effect for it, so a restorer update between the
    // span's start and the arm shifts the mean that the rule compares.
    int64_t count = 0, sum = 0;
    Extent before;
    for (int64_t j = first; j <= std::min(last, t - 5); j++) {
        if (!judged(j)) continue;
        count++;
        sum += y(j);
        before.low = std::min(before.low, x(j));
        before.high = std::max(before.high, x(j));
    }
    if (count > 0 && flat(before) && (sum > 16 * count * thr || sum < -16 * count * thr)) mark(kOffsetStart);

    // Shelf: a step from below half the threshold onto eight flat samples above it
    for (int64_t a = first + 1; a + 7 <= last; a++) {
        if (!judged(a - 1) || y(a - 1) >= 32 * thr || !flat(extent(a, a + 7))) continue;
        bool raised = true;
        for (int64_t j = a; j <= a + 7; j++)
            raised = raised && y(j) > 64 * thr;
        if (raised) mark(kShelf);
    }

    // Fall between flats, eight flat samples before it and four after
    for (int64_t j = first + 8; j + 3 <= last; j++) {
        if (!judged(j - 1) || !judged(j) || 8 * (x(j - 1) - x(j)) <= 5 * thr) continue;
        if (flat(extent(j - 8, j - 1)) && flat(extent(j, j + 3))) mark(kFallBetweenFlats);
    }

    // Spike between flats, one to eight middle samples and each group of four flat on its own. A lift of
    // three or more must leave the four after no higher than the four before, where a pulse leaves them higher.
    for (int64_t j = first + 4; j <= last; j++)
        for (int width = 1; width <= 8; width++) {
            const Extent middle = extent(j, j + width - 1);
            const Extent left = extent(j - 4, j - 1);
            const Extent right = extent(j + width, j + width + 3);
            if (!middle.judged || !flat(left) || !flat(right)) continue;
            const int low = std::min(left.low, right.low), high = std::max(left.high, right.high);
            const bool above = 8 * (middle.low - high) > 3 * thr && (width < 3 || right.high <= left.high);
            if (above || 8 * (low - middle.high) > 3 * thr) mark(kSpikeBetweenFlats);
        }

    // Concave fall, after the first index of the largest judged x
    int64_t peak = last + 1;
    for (int64_t j = first; j <= last; j++)
        if (judged(j) && (peak > last || x(j) > x(peak))) peak = j;
    for (int64_t j = peak + 3; j <= peak + 18 && peak <= last; j++) {
        if (!judged(j - 1) || !judged(j) || !judged(j + 1)) continue;
        if (x(j - 1) + x(j + 1) - 2 * x(j) < -thr) mark(kConcaveFall);
    }

    // Kink in the fall, the fourth difference over the same indices
    for (int64_t j = peak + 3; j <= peak + 18 && peak <= last; j++) {
        if (!extent(j - 2, j + 2).judged) continue;
        const int fourth = x(j - 2) - 4 * x(j - 1) + 6 * x(j) - 4 * x(j + 1) + x(j + 2);
        if (fourth > 4 * thr || fourth < -4 * thr) mark(kKinkInFall);
    }

    // Below the baseline and a fall onto it
    for (int64_t j = first; j <= last; j++) {
        if (!judged(j)) continue;
        if (y(j) < -40 * thr) mark(kBelowBaseline);
        if (judged(j - 1) && 8 * (x(j - 1) - x(j)) > 5 * thr && y(j) < 32 * thr) mark(kFallToBaseline);
    }

    // Rise between flats, eight flat samples before it and sixteen after
    for (int64_t j = first + 8; j + 15 <= last; j++) {
        if (!judged(j - 1) || !judged(j) || 8 * (x(j) - x(j - 1)) <= 5 * thr) continue;
        if (flat(extent(j - 8, j - 1)) && flat(extent(j, j + 15))) mark(kRiseBetweenFlats);
    }

    // Odd fall: the step at j against the eight steps around it
    for (int64_t j = first + 5; j + 4 <= last; j++) {
        if (!extent(j - 5, j + 4).judged) continue;
        int lowest = INT_MAX, highest = INT_MIN, sum = 0;
        for (int64_t k = j - 4; k <= j + 4; k++) {
            if (k == j) continue;
            const int step = x(k) - x(k - 1);
            lowest = std::min(lowest, step);
            highest = std::max(highest, step);
            sum += step;
        }
        if (2 * (highest - lowest) < thr && 8 * (x(j) - x(j - 1)) < sum - 5 * thr) mark(kOddFall);
    }

    // Offset before the pulse, the three samples from t - 7 to t - 5
    if (flat(extent(t - 7, t - 5))) {
        const int64_t sum = int64_t(y(t - 7)) + y(t - 6) + y(t - 5);
        if (sum > 48 * thr || sum < -48 * thr) mark(kOffsetBeforePulse);
    }
    return rules;
}

// GAP, OVERRANGE and the stuck verdict over an event's span, from the driven samples
SpanFacts span_facts(const PortLog& log, int c, const ChannelConfig& config, int64_t t) {
    SpanFacts facts;
    const int last_end = config.last_gate_end();
    if (last_end == INT_MIN) return facts;
    facts.has_span = true;
    const int64_t first = t + config.first_gate_start();
    const int64_t last = t + last_end;

    int ones = 0, zeros = 0, low = INT_MAX, high = INT_MIN;
    for (int64_t j = first; j <= last; j++) {
        const LaneSample& s = log.sample(c, j);
        if (!s.valid) {
            facts.gap = true;
            continue;
        }
        facts.overrange |= s.overrange;
        const int x = s.x & 0x3FFF;
        ones |= x;
        zeros |= ~x & 0x3FFF;
        low = std::min(low, int(s.x));
        high = std::max(high, int(s.x));
    }
    if (low > high) return facts;

    const int changed = ones & zeros;
    for (int i = 0; i <= 12; i++) {
        if (bit_of(changed, i)) continue;
        bool stuck = high - low > (1 << (i + 1)) || (changed >> (i + 1)) != 0;
        for (int64_t j = first + 1; j <= last && !stuck && config.pu_thr != 0; j++) {
            const LaneSample& before = log.sample(c, j - 1);
            const LaneSample& now = log.sample(c, j);
            if (!before.valid || !now.valid) continue;
            const int32_t y_before = 64 * before.x - log.baseline(c, j - 1);
            stuck = 2 * (before.x - now.x) > (1 << i) ||
                    (y_before < -32 * config.pu_thr && 2 * (now.x - before.x) > (1 << i));
        }
        if (stuck) facts.stuck_bits |= uint16_t(1u << i);
    }
    facts.inside_rules = stuck_inside_span(log, c, config, t, first, last);
    return facts;
}

// Pile-up edge detector, run over the logged samples of one channel, with steep edges marked; a set taken at
// index j reaches the detector at j + 2
std::vector<uint8_t> detector_marks(const PortLog& log, int c) {
    std::vector<uint8_t> marks(size_t(log.size()), 0);
    const auto& taken = log.taken(c);
    size_t set = 0;
    bool rising = false;
    int32_t level = 0;
    for (int64_t n = 0; n < log.size(); n++) {
        while (set + 1 < taken.size() && taken[set + 1].first <= n - 2)
            set++;
        const int32_t threshold = 64 * taken[set].second.pu_thr;
        const LaneSample& sample = log.sample(c, n);
        if (threshold == 0) {
            rising = false;
            level = 0;
            continue;
        }
        if (!sample.valid) continue;
        const int32_t y = 64 * sample.x - log.baseline(c, n);
        if (!rising && y >= level + threshold) {
            const bool earlier_valid = n >= 4 && log.sample(c, n - 4).valid;
            const int32_t earlier = earlier_valid ? 64 * log.sample(c, n - 4).x - log.baseline(c, n - 4) : 0;
            marks[size_t(n)] = uint8_t(kPileupEdge | (earlier < level + threshold / 2 ? kPileupSteep : 0));
            rising = true;
            level = y;
        } else if (!rising) {
            level = std::max(0, std::min(level, y));
        } else if (y <= level - threshold) {
            marks[size_t(n)] = kPileupPeak;
            rising = false;
            level = std::max(0, y);
        } else {
            level = std::max(level, y);
        }
    }
    return marks;
}

struct PileupFacts {
    bool known = false;
    uint32_t reasons = 0;
    bool post = false;
    int shift = kShiftAbstain;
};

// PU_PRE, PU_IN, SHIFT and PU_POST of one event from the detector's marks and the logged samples
PileupFacts pileup_facts(const PortLog& log, const std::vector<uint8_t>& marks, int c, const ChannelConfig& config,
                         int64_t t) {
    PileupFacts facts;
    const int last_end = config.last_gate_end();
    if (last_end == INT_MIN) {
        facts.known = true;
        return facts;
    }
    const int64_t first = t + config.first_gate_start();
    const int64_t last = t + last_end;
    const int64_t reach = last + std::max(config.pu_post, kShiftSamples + kShiftGuard);
    if (!log.known(first - config.pu_pre) || !log.known(std::min<int64_t>(first, t + std::min(config.first_gate_start(), 0))) ||
        !log.known(reach))
        return facts;
    facts.known = true;
    auto edge = [&marks](int64_t j) { return (marks[size_t(j)] & kPileupEdge) != 0; };

    for (int64_t j = first - config.pu_pre; j < first; j++)
        if (edge(j)) facts.reasons |= KP_REASON_PU_PRE;
    bool peak = false;
    for (int64_t j = t + std::min(config.first_gate_start(), 0); j <= last; j++) {
        if (j >= first && edge(j) && peak) facts.reasons |= KP_REASON_PU_IN;
        peak |= (marks[size_t(j)] & kPileupPeak) != 0;
    }
    for (int64_t j = last + 1; j <= last + config.pu_post; j++)
        facts.post |= edge(j);

    bool abstain = config.pu_thr == 0;
    int64_t sum = 0;
    for (int64_t j = last + 1; j <= last + kShiftSamples + kShiftGuard; j++) {
        abstain |= (marks[size_t(j)] & kPileupSteep) != 0;
        if (j > last + kShiftSamples) continue;
        abstain |= !log.sample(c, j).valid;
        sum += 64 * log.sample(c, j).x - log.baseline(c, j);
    }
    if (abstain) return facts;
    const int64_t mean = sum >= 0 ? sum / kShiftSamples : -((-sum + kShiftSamples - 1) / kShiftSamples);
    facts.shift = int(std::clamp<int64_t>(mean, -32767, 32767));
    if (config.shift_limit != 0 && std::llabs(mean) > config.shift_limit) facts.reasons |= KP_REASON_SHIFT;
    return facts;
}

// Records against the span rules and against their own fields, with the model's event of each; STUCK
// follows the span verdict exactly on the channels whose stuck windows stayed off since reset, for
// sets without the hold window (NOISE_BITS 0)
struct SpanTally {
    int records = 0;
    int gap = 0;
    int overrange = 0;
    int stuck = 0;
    int rejects = 0;
    int pileup = 0;
    int shift = 0;
    int inside[kInsideRules] = {};
};

SpanTally check_span_rules(Harness& h, const PortLog& log, uint32_t windows_off) {
    std::map<std::pair<int, uint64_t>, const Event*> by_stamp;
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events)
        by_stamp[{event.channel, event.timestamp}] = &event;

    SpanTally tally;
    std::vector<uint8_t> marks[kNumChannels];
    for (int c = 0; c < kNumChannels; c++)
        marks[c] = detector_marks(log, c);
    int reported = 0;
    auto fail = [&](bool ok, const Event& event, const char* what, uint32_t reasons) {
        h.bench.check(ok || reported >= 20, "channel %d t %lld: %s (reasons 0x%03x)", event.channel,
                      (long long)event.t, what, reasons);
        reported += !ok;
    };
    for (const Record& record : h.received) {
        const uint32_t* w = record.data();
        const auto found = by_stamp.find({int(KP_REC_CHANNEL(w)), KP_REC_TIMESTAMP(w)});
        if (found == by_stamp.end()) continue;
        const Event& event = *found->second;
        const int c = event.channel;
        const ChannelConfig& config = log.config_at(c, event.arm);
        const int64_t first = event.t + std::min(config.first_gate_start(), 0);
        const int64_t last = event.t + std::max(config.last_gate_end(), 0);
        if (!log.known(first) || !log.known(last)) continue;

        const uint32_t reasons = KP_REC_REASONS(w);
        const SpanFacts facts = span_facts(log, c, config, event.t);
        tally.records++;
        tally.gap += facts.gap;
        tally.overrange += facts.overrange;
        tally.stuck += facts.stuck_bits != 0;
        tally.rejects += KP_REC_CLASS(w) == KP_CLASS_REJECT;
        for (int rule = 0; rule < kInsideRules; rule++)
            tally.inside[rule] += (facts.inside_rules >> rule) & 1;

        fail(((reasons & KP_REASON_GAP) != 0) == facts.gap, event, "GAP against the samples of the span", reasons);
        fail(((reasons & KP_REASON_OVERRANGE) != 0) == facts.overrange, event,
             "OVERRANGE against the samples of the span", reasons);
        if (facts.stuck_bits) fail(reasons & KP_REASON_STUCK, event, "a bit held over the span without STUCK", reasons);
        if (facts.inside_rules) {
            const std::string what =
                "a bit stuck or free inside the span without STUCK (" + inside_rule_names(facts.inside_rules) + ")";
            fail(reasons & KP_REASON_STUCK, event, what.c_str(), reasons);
        }
        if (((windows_off >> c) & 1) && config.noise_bits == 0)
            fail(((reasons & KP_REASON_STUCK) != 0) == (facts.stuck_bits != 0 || facts.inside_rules != 0), event,
                 "STUCK against the span verdict", reasons);
        fail(((reasons & KP_REASON_PADDLE) != 0) == config.paddle, event, "PADDLE against CH_CTRL", reasons);
        fail((reasons != 0) == (KP_REC_CLASS(w) == KP_CLASS_REJECT), event, "REJECT exactly when a reason is set",
             reasons);
        fail(((reasons & KP_REASON_NONPOS) != 0) == (KP_REC_TOTAL(w) <= 0), event, "NONPOS against TOTAL", reasons);
        if (KP_REC_TAIL(w) < 0) fail(reasons & KP_REASON_NEG_TAIL, event, "negative TAIL without NEG_TAIL", reasons);
        if (reasons & kCancelReasons)
            fail(!(reasons & (KP_REASON_FOREST | KP_REASON_TABLE)), event, "forest reasons after a cancel", reasons);
        const PileupFacts pileup = pileup_facts(log, marks[c], c, config, event.t);
        if (pileup.known) {
            tally.pileup += (pileup.reasons & (KP_REASON_PU_PRE | KP_REASON_PU_IN)) != 0 || pileup.post;
            tally.shift += pileup.shift != kShiftAbstain;
            const uint32_t bits = KP_REASON_PU_PRE | KP_REASON_PU_IN | KP_REASON_SHIFT;
            fail((reasons & bits) == pileup.reasons, event, "PU_PRE, PU_IN or SHIFT against the detector", reasons);
            fail(bool(KP_REC_PU_POST(w)) == pileup.post, event, "PU_POST against the detector", reasons);
            fail(KP_REC_SHIFT(w) == pileup.shift, event, "SHIFT field against the logged samples", reasons);
        }
        if (!facts.has_span)
            fail(KP_REC_SHIFT(w) == kShiftAbstain && !KP_REC_PU_POST(w) &&
                     !(reasons & (KP_REASON_SHIFT | KP_REASON_PU_IN | KP_REASON_PU_PRE)),
                 event, "pile-up results without a span", reasons);

        // The windows before the arm and after the event may see another set's PU_THR, the shift test not
        if (config.pu_thr == 0)
            fail(KP_REC_SHIFT(w) == kShiftAbstain && !(reasons & KP_REASON_SHIFT), event,
                 "a shift verdict with PU_THR 0", reasons);
    }
    std::printf("span rules: %d records, %d with a gap, %d over range, %d with a held bit, %d with pile-up, %d with a "
                "SHIFT value, %d REJECT\n",
                tally.records, tally.gap, tally.overrange, tally.stuck, tally.pileup, tally.shift, tally.rejects);
    std::printf("inside-span stuck rules:");
    for (int rule = 0; rule < kInsideRules; rule++)
        std::printf("%s %s %d", rule ? "," : "", kInsideRuleNames[rule], tally.inside[rule]);
    std::printf("\n");
    return tally;
}

// The model's event of a channel whose trigger lies within a few samples of a pulse start
const Event* event_near(const std::vector<Event>& events, int c, double start) {
    for (const Event& event : events)
        if (event.channel == c && double(event.t) >= start - 8 && double(event.t) <= start + 8) return &event;
    return nullptr;
}

const Record* record_of(const Harness& h, const Event& event) {
    for (const Record& record : h.received)
        if (int(KP_REC_CHANNEL(record.data())) == event.channel && KP_REC_TIMESTAMP(record.data()) == event.timestamp)
            return &record;
    return nullptr;
}

double uniform(std::mt19937_64& random, double low, double high) {
    return low + (high - low) * double(random() >> 11) / double(uint64_t(1) << 53);
}

// Pulses of 300 to 3,000 LSB, 40 % neutron-like, on every lane at one rate per channel
void poisson_lanes(Harness& h, double rate, int64_t first, int64_t last) {
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(rate, first, last, 0.4, 300, 3000);
}

// The standard start with the inverted forest in bank 0 as well, so that every SWAP is accepted
void start_both_banks(Harness& h, uint32_t ring_bytes) {
    start(h, ring_bytes);
    h.run(60);
    h.load_bank(0, shape_forest(8, true));
}

// Faults combined in one event

enum Combo {
    kGapInPileup,
    kOverrangeOnRamp,
    kStuckUnderMuon,
    kUndershootAfterGap,
    kInvalidOverrange,
    kMuonInTail,
    kStuckWithPileup,
    kUndershootPileupGap,
    kGapInMuonTop,
    kRampAndUndershoot,
    kGapOnLeadingEdge,
    kRampAndPileup,
    kCombos
};

const char* const kComboNames[kCombos] = {
    "gap inside a pile-up",       "over-range on a ramp",    "stuck bit under a muon",
    "undershoot after a gap",     "invalid over-range",      "muon in the tail",
    "stuck bit with pile-up",     "undershoot, pile-up, gap", "gap in a muon's flat top",
    "ramp and undershoot",        "gap on the leading edge", "ramp and pile-up"};

struct Planned {
    int channel;
    Combo combo;
    double start;
};

// One combination per channel and round, on neutron-like pulses that the forest classes NEUTRON
// when they are clean; four pulses in sixteen stay clean. Every detector is on at the
// use-case levels.
void probe_fault_mix(Harness& h) {
    constexpr int kRounds = 8;
    constexpr double kSpacing = 1500;
    h.reset();
    PortLog log(h);
    start_with(h, [&h](int c, ChannelSetup& s) { s = use_case_channel(h.lanes[size_t(c)].offset()); });
    std::mt19937_64 random(named_seed("mix", h.seed));

    std::vector<Planned> planned;
    const double base = double(h.model.index()) + 500;
    for (int k = 0; k < kRounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const double at = base + kSpacing * k + 53.0 * c + uniform(random, 0, 1);
            const int64_t t = int64_t(at);
            Lane& lane = h.lanes[size_t(c)];
            const Combo combo = Combo((c + 5 * k) % (kCombos + 4));
            planned.push_back({c, std::min(combo, kCombos), at});
            lane.add_pulse(make_pulse(at, uniform(random, 1000, 2500), true));
            if (combo >= kCombos) continue;
            const int64_t d = int64_t(uniform(random, 40, 180));
            switch (combo) {
            case kGapInPileup: {
                lane.add_pulse(make_pulse(double(t + d), 800, false));
                const int64_t gap = t + d + int64_t(uniform(random, -2, 4));
                lane.add_fault(Fault{Fault::kValidGap, gap, gap + int64_t(uniform(random, 0, 12)), 0, 0, 0, 0});
                break;
            }
            case kOverrangeOnRamp: {
                const double slope = uniform(random, 0.02, 0.1) * (k & 1 ? -1 : 1);
                lane.add_fault(Fault{Fault::kRamp, t - 300, t + 300, 0, 0, slope, 0});
                lane.add_fault(Fault{Fault::kRamp, t + 300, t + 900, 0, 0, -slope, 0});
                lane.add_fault(Fault{Fault::kOverrange, t + d, t + d, 0, 0, 0, 0});
                break;
            }
            case kStuckUnderMuon:
                lane.add_muon(at + 0.5);
                lane.add_fault(Fault{Fault::kStuckBit, t - 400, t + 600, 4 + k % 5, k & 1, 0, 0});
                break;
            case kUndershootAfterGap: {
                const int64_t gap = t + 20 + d / 4;
                const int64_t length = int64_t(uniform(random, 1, 30));
                lane.add_fault(Fault{Fault::kValidGap, gap, gap + length - 1, 0, 0, 0, 0});
                lane.add_fault(Fault{Fault::kUndershoot, gap + length, gap + 400, 0, 0, 0, uniform(random, 60, 200)});
                break;
            }
            case kInvalidOverrange:
                lane.add_fault(Fault{Fault::kValidGap, t + d, t + d + 3, 0, 0, 0, 0});
                lane.add_fault(Fault{Fault::kOverrange, t + d, t + d + 3, 0, 0, 0, 0});
                break;
            case kMuonInTail:
                lane.add_muon(double(t + d) + 0.3);
                break;
            case kStuckWithPileup:
                lane.add_pulse(make_pulse(double(t + d), 900, false));
                lane.add_fault(Fault{Fault::kStuckBit, t - 400, t + 600, 3, 0, 0, 0});
                break;
            case kUndershootPileupGap:
                lane.add_fault(Fault{Fault::kUndershoot, t + 25, t + 400, 0, 0, 0, uniform(random, 60, 200)});
                lane.add_pulse(make_pulse(double(t + d), 700, false));
                lane.add_fault(Fault{Fault::kValidGap, t + d + 30, t + d + 32, 0, 0, 0, 0});
                break;
            case kGapInMuonTop:
                h.lanes[size_t(c)].add_muon(at + 0.5);
                lane.add_fault(Fault{Fault::kValidGap, t + 15, t + 15 + d / 20, 0, 0, 0, 0});
                break;
            case kRampAndUndershoot:
                lane.add_fault(Fault{Fault::kRamp, t + 20, t + 420, 0, 0, 0.1, 0});
                lane.add_fault(Fault{Fault::kRamp, t + 420, t + 820, 0, 0, -0.1, 0});
                lane.add_fault(Fault{Fault::kUndershoot, t + 25, t + 400, 0, 0, 0, uniform(random, 60, 200)});
                break;
            case kGapOnLeadingEdge:
                lane.add_fault(Fault{Fault::kValidGap, t + 1, t + 2, 0, 0, 0, 0});
                break;
            case kRampAndPileup:
                lane.add_fault(Fault{Fault::kRamp, t + 20, t + 420, 0, 0, -0.1, 0});
                lane.add_fault(Fault{Fault::kRamp, t + 420, t + 820, 0, 0, 0.1, 0});
                lane.add_pulse(make_pulse(double(t + d), 600, true));
                break;
            default:
                break;
            }
        }
    h.run(uint64_t(kSpacing * kRounds) + 1500);
    finish_checks(h);
    check_span_rules(h, log, 0xFFFF);
    check_reason_counts(h);

    // Every combination REJECT, never NEUTRON, with the fault that the span holds
    const std::vector<Event> events = h.model.events();
    int reached[kCombos] = {}, clean_neutron = 0;
    for (const Planned& p : planned) {
        const Event* event = event_near(events, p.channel, p.start);
        if (event == nullptr) continue;
        const Record* record = record_of(h, *event);
        if (record == nullptr) continue;
        const uint32_t* w = record->data();
        if (p.combo == kCombos) {
            clean_neutron += KP_REC_CLASS(w) == KP_CLASS_NEUTRON;
            continue;
        }
        h.bench.check(KP_REC_CLASS(w) == KP_CLASS_REJECT, "channel %d t %lld %s: class %u reasons 0x%03x",
                      p.channel, (long long)event->t, kComboNames[p.combo], KP_REC_CLASS(w), KP_REC_REASONS(w));
        h.bench.check(KP_REC_CLASS(w) != KP_CLASS_NEUTRON, "channel %d t %lld %s classed NEUTRON", p.channel,
                      (long long)event->t, kComboNames[p.combo]);
        const SpanFacts facts = span_facts(log, p.channel, log.config_at(p.channel, event->arm), event->t);
        bool hit = true;
        if (p.combo == kGapInPileup || p.combo == kUndershootAfterGap || p.combo == kUndershootPileupGap ||
            p.combo == kGapInMuonTop || p.combo == kGapOnLeadingEdge)
            hit = facts.gap;
        if (p.combo == kOverrangeOnRamp || p.combo == kMuonInTail) hit = facts.overrange;
        if (p.combo == kStuckUnderMuon) hit = facts.overrange && facts.stuck_bits != 0;
        if (p.combo == kStuckWithPileup) hit = facts.stuck_bits != 0;
        if (p.combo == kInvalidOverrange) hit = facts.gap && !facts.overrange;
        reached[p.combo] += hit;
    }
    for (int combo = 0; combo < kCombos; combo++) {
        std::printf("%-26s %d events reached\n", kComboNames[combo], reached[combo]);
        expect_corner(h, reached[combo] >= 3, kComboNames[combo]);
    }
    expect_corner(h, clean_neutron >= 4, "clean neutron-like pulses classed NEUTRON");
}

// A first 1500 LSB pulse on each channel, 40 samples apart, gives the trigger sample's place
// from the pulse start; noise-free lanes repeat it exactly for pulses of the same phase
void learn_trigger_leads(Harness& h, double phase, bool neutron, int64_t lead[kNumChannels]) {
    const double calibrate = std::floor(double(h.model.index()) + 400) + phase;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(make_pulse(calibrate + 40 * c, 1500, neutron));
    h.run(2200);
    const std::vector<Event> events = h.model.events();
    for (int c = 0; c < kNumChannels; c++) {
        const Event* event = event_near(events, c, calibrate + 40 * c);
        h.bench.check(event != nullptr, "channel %d: no trigger on the first pulse", c);
        if (event) lead[c] = event->t - int64_t(std::floor(calibrate + 40 * c));
    }
}

// Every planned pulse starts this far past a whole sample, so that noise-free lanes repeat its trigger
constexpr double kPhase = 0.37;

// A fault or a second pulse placed against the trigger sample of a planned event
struct Placement {
    int channel;
    int kind;
    int64_t t;
    int64_t index;
};

// Every round and channel: the pulse start, 40 samples apart on the channels, and the trigger
// sample it will have
void for_each_place(Harness& h, double phase, int rounds, double spacing, const int64_t lead[kNumChannels],
                    const std::function<void(int, int, double, int64_t)>& place) {
    const double base = std::floor(double(h.model.index()) + 400) + phase;
    for (int k = 0; k < rounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            const double at = base + spacing * k + 40 * c;
            place(k, c, at, int64_t(std::floor(at)) + lead[c]);
        }
}

// Faults on the first and last sample of a span

enum EdgeCase { kGapBefore, kGapFirst, kGapLast, kGapAfter, kOvrBefore, kOvrFirst, kOvrLast, kOvrAfter, kEdgeCases };

// Channels 0 to 5 have the standard gates, 6 to 11 the widest span (-64 to 1,023, with a tail gate of
// the one sample 1,023), and 12 to 15 a span of -8 to 100 with the peak window at 110 to 141, past
// the span, where a gap or an over-range sample must not flag the event
ChannelSetup edge_channel(int c, int offset) {
    ChannelSetup s = standard_channel(offset);
    if (c >= 6 && c < 12) {
        s.word[4] = KP_GATE(-64, 1023);
        s.word[5] = KP_GATE(-64, 12);
        s.word[6] = KP_GATE(13, 1023);
        s.word[7] = KP_GATE(30, 1023);
        s.word[8] = KP_GATE(1023, 1023);
    } else if (c >= 12) {
        s.word[4] = KP_GATE(-8, 100);
        s.word[6] = KP_GATE(13, 100);
        s.word[7] = KP_GATE(30, 100);
        s.word[8] = KP_GATE(60, 100);
        s.word[9] = KP_GATE(110, 141);
    }
    return s;
}

void probe_span_edges(Harness& h) {
    constexpr int kRounds = 10;
    constexpr double kSpacing = 1600;
    h.reset();
    quiet_lanes(h);
    PortLog log(h);
    start_with(h, [&h](int c, ChannelSetup& s) { s = edge_channel(c, h.lanes[size_t(c)].offset()); });

    int64_t lead[kNumChannels] = {};
    learn_trigger_leads(h, kPhase, true, lead);

    std::vector<Placement> placed;
    for_each_place(h, kPhase, kRounds, kSpacing, lead, [&](int k, int c, double at, int64_t t) {
        const ChannelConfig config = log.config_at(c, h.model.index());
        const int kind = (c + k) % (c >= 12 ? 10 : kEdgeCases);
        const int64_t first = t + config.first_gate_start();
        const int64_t last = t + config.last_gate_end();
        int64_t index = 0;
        switch (kind % 4) {
        case 0:
            index = first - 1;
            break;
        case 1:
            index = first;
            break;
        case 2:
            index = last;
            break;
        default:
            index = last + 1;
            break;
        }
        if (kind >= kEdgeCases) index = t + 110 + 15 * k % 32;
        const bool gap = kind < 4 || kind == 8;
        h.lanes[size_t(c)].add_pulse(make_pulse(at, 1500, true));
        h.lanes[size_t(c)].add_fault(Fault{gap ? Fault::kValidGap : Fault::kOverrange, index, index, 0, 0, 0, 0});
        placed.push_back({c, kind, t, index});
    });
    h.run(uint64_t(kSpacing * kRounds) + 1500);
    finish_checks(h);
    check_span_rules(h, log, 0xFFFF);

    // Each fault on its planned sample, GAP and OVERRANGE exactly for the samples inside the span
    const std::vector<Event> events = h.model.events();
    int reached[10] = {};
    for (const Placement& p : placed) {
        const Event* event = event_near(events, p.channel, double(p.t));
        const Record* record = event ? record_of(h, *event) : nullptr;
        if (record == nullptr || event->t != p.t) continue;
        reached[p.kind]++;
        const ChannelConfig& config = log.config_at(p.channel, event->arm);
        const bool inside = p.index >= p.t + config.first_gate_start() && p.index <= p.t + config.last_gate_end();
        const bool gap = p.kind < 4 || p.kind == 8;
        const uint32_t reasons = KP_REC_REASONS(record->data());
        const uint32_t want = inside ? (gap ? KP_REASON_GAP : KP_REASON_OVERRANGE) : 0;
        h.bench.check((reasons & (KP_REASON_GAP | KP_REASON_OVERRANGE)) == want,
                      "channel %d t %lld edge case %d: reasons 0x%03x, expected GAP/OVERRANGE 0x%03x", p.channel,
                      (long long)p.t, p.kind, reasons, want);
    }
    for (int kind = 0; kind < 10; kind++)
        expect_corner(h, reached[kind] >= 4, "a fault on every edge of the span and in the peak window");
}

// Random settings across the legal register space

// A gate word with offsets in -64..1023 and end >= start, or a disabled one
uint32_t random_gate(std::mt19937_64& random, int latest_start, int longest) {
    if (random() % 8 == 0) return KP_GATE_OFFSETS(int(random() % 1088) - 64, int(random() % 1088) - 64);
    const int start = random() % 6 == 0 ? -64 : -64 + int(random() % uint64_t(latest_start + 65));
    const int end = random() % 6 == 0 ? 1023 : std::min(1023, start + int(random() % uint64_t(longest + 1)));
    return KP_GATE(start, end);
}

// Extremes that every segment puts on a channel of its own, on top of the random words
enum Extreme {
    kWidestGate,
    kLastSampleGate,
    kDelayOne,
    kDelayMax,
    kFractionZero,
    kFractionMax,
    kHoldoffZero,
    kWindowSmallest,
    kWindowLargest,
    kThresholdZero,
    kThresholdTop,
    kTimeoutZero,
    kExtremes
};

const char* const kExtremeNames[kExtremes] = {
    "gate from -64 to 1023", "gate on sample 1023 alone", "CFD delay 1",        "CFD delay 32",
    "CFD fraction 0",        "CFD fraction 63",          "HOLDOFF 0",          "BL_LOG2 below 4",
    "BL_LOG2 above 10",      "ARM_THR 0",                "ARM_THR 16383",      "ARM_TIMEOUT 0"};

ChannelSetup random_channel(std::mt19937_64& random, int offset, int extreme) {
    auto pick = [&random](std::initializer_list<uint32_t> values) {
        return *(values.begin() + random() % values.size());
    };
    ChannelSetup s;
    s.word[0] = KP_CH_CTRL_ENABLE | (random() % 10 == 0 ? KP_CH_CTRL_PADDLE : 0) |
                KP_CH_CTRL_BL_LOG2(4 + random() % 7) | KP_CH_CTRL_TAIL_SEL(random() % 4) |
                KP_CH_CTRL_TAIL_GUARD(pick({0, 0, 128, uint32_t(random() % 1024)}));
    s.word[1] = KP_CH_ARM_THR(20 + random() % 400) | KP_CH_ARM_FREEZE(pick({0, 256, 1024, 4095, uint32_t(random() % 4096)}));
    s.word[2] = KP_CH_CFD_FRACTION(random() % 64) | KP_CH_CFD_DELAY(1 + random() % 32);
    s.word[3] = KP_CH_TIMING_ARM_TMO(pick({8, 32, 1023, uint32_t(1 + random() % 64)})) |
                KP_CH_TIMING_HOLDOFF(pick({0, 64, 300, 2047, uint32_t(random() % 600)}));
    s.word[4] = random_gate(random, 0, 400);
    for (int g = 5; g < 10; g++)
        s.word[g] = random_gate(random, 200, 300);
    s.word[10] = KP_CH_ARM_THR(pick({0, 40, 16383, uint32_t(random() % 600)}));
    s.word[11] = uint32_t(random() % 256) | uint32_t(random() % 256) << 8 |
                 pick({0, 40, 16383, uint32_t(15 + random() % 200)}) << 16;
    s.word[12] = pick({0, 40 * 64, uint32_t(random() % 65536)}) | pick({0, 4 * 64, uint32_t(random() % 65536)}) << 16;
    s.word[13] = (random() % 3 == 0 ? 1u << 31 : 0) | (uint32_t(offset * 64 + int(random() % 640) - 320) & 0xFFFFF);
    s.word[14] = pick({0, 10 * 64, uint32_t(random() % 65536)});
    s.word[15] = uint32_t(random() % 256) | pick({0, 0, 256, uint32_t(16 + random() % 4096)}) << 8 |
                 KP_CH_FAULT_NOISE_BITS(random() % 4);
    if (random() % 3 == 0) s.word[1] |= KP_CH_ARM_STEP;

    switch (extreme) {
    case kWidestGate:
        s.word[4] = KP_GATE(-64, 1023);
        break;
    case kLastSampleGate:
        s.word[6 + random() % 3] = KP_GATE(1023, 1023);
        break;
    case kDelayOne:
        s.word[2] = KP_CH_CFD_FRACTION(random() % 64) | KP_CH_CFD_DELAY(1);
        break;
    case kDelayMax:
        s.word[2] = KP_CH_CFD_FRACTION(random() % 64) | KP_CH_CFD_DELAY(32);
        break;
    case kFractionZero:
        s.word[2] = KP_CH_CFD_FRACTION(0) | KP_CH_CFD_DELAY(1 + random() % 32);
        break;
    case kFractionMax:
        s.word[2] = KP_CH_CFD_FRACTION(63) | KP_CH_CFD_DELAY(1 + random() % 32);
        break;
    case kHoldoffZero:
        s.word[3] &= ~KP_CH_TIMING_HOLDOFF(0x7FF);
        break;
    case kWindowSmallest:
        s.word[0] = (s.word[0] & ~KP_CH_CTRL_BL_LOG2(15)) | KP_CH_CTRL_BL_LOG2(random() % 5);
        break;
    case kWindowLargest:
        s.word[0] = (s.word[0] & ~KP_CH_CTRL_BL_LOG2(15)) | KP_CH_CTRL_BL_LOG2(10 + random() % 6);
        break;
    case kThresholdZero:
        // Noise arms the channel all the time, so a long holdoff keeps a third trigger away from
        // a slot whose release is still open
        s.word[1] &= ~KP_CH_ARM_THR(0x3FFF);
        s.word[3] = (s.word[3] & ~KP_CH_TIMING_HOLDOFF(0x7FF)) | KP_CH_TIMING_HOLDOFF(600);
        s.word[11] &= ~0xFF00u;
        break;
    case kThresholdTop:
        s.word[1] |= KP_CH_ARM_THR(0x3FFF);
        break;
    case kTimeoutZero:
        s.word[3] &= ~KP_CH_TIMING_ARM_TMO(0x3FF);
        break;
    default:
        break;
    }
    return s;
}

// A random forest that obeys the load rules: node children come from a counter that only rises,
// so every child index lies above its parent. Now and then a fifth test has a node child, which
// makes a sixth test.
ForestBank random_forest(std::mt19937_64& random) {
    ForestBank bank{};
    bank.trees = 1 + int(random() % 8);
    bank.neutron_thr = int16_t(int(random() % 17) - 2);
    bank.gamma_thr = int16_t(-int(random() % 17) + 2);
    const int32_t scales[] = {0, 64, 64 * 100, 64 * 1000, 64 * 10000, 64 * 100000, -64 * 100};
    for (int t = 0; t < bank.trees; t++) {
        int next = 0;
        std::function<uint16_t(int)> child = [&](int depth) -> uint16_t {
            const bool internal = depth <= kMaxTests ? random() % 10 < 6 : random() % 20 == 0;
            if (!internal || next > 30) return random() % 30 == 0 ? child_reject() : child_leaf(int(random() % 11) - 5);
            const int index = next++;
            if (depth > kMaxTests) {
                bank.node[t][index] = node_leaf(child_leaf(int(random() % 11) - 5));
                return child_node(index);
            }
            const int x = int(random() % 8);
            if (random() % 2) {
                const int32_t scale = scales[random() % 7];
                bank.node[t][index] = node_threshold(x, scale + int32_t(random() % 4096) * (scale / 64 + 1) / 64, 0, 0);
            } else {
                bank.node[t][index] = node_ratio(x, int(random() % 8), uint16_t(random()), uint16_t(random()), 0, 0);
            }
            const uint16_t if_true = child(depth + 1);
            const uint16_t if_false = child(depth + 1);
            bank.node[t][index] |= uint64_t(if_true) << 42 | uint64_t(if_false) << 32;
            return child_node(index);
        };
        if (random() % 12 == 0) {
            bank.node[t][0] = node_leaf(child_leaf(int(random() % 11) - 5));
            continue;
        }
        const uint16_t root = child(1);
        if ((root >> 8) != 0) bank.node[t][0] = node_leaf(root);
    }
    return bank;
}

// Every segment gives each channel new random settings, some at an extreme, with a plain COMMIT
// under traffic and a SWAP to a random forest; refused gate words leave the shadow alone
void probe_random_settings(Harness& h) {
    constexpr int kSegments = 3;
    constexpr int64_t kSegment = 16000;
    std::mt19937_64 random(named_seed("settings", h.seed));
    h.build.coinc_window = int(random() % 41);
    h.model.build = h.build;
    h.reset();
    PortLog log(h);
    start_with(h, [&](int c, ChannelSetup& s) { s = random_channel(random, h.lanes[size_t(c)].offset(), -1); });
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, uint32_t(h.build.coinc_window), false, "COINC_WINDOW");

    int reached[kExtremes] = {};
    int bank = 1;
    for (int segment = 0; segment < kSegments; segment++) {
        // New sets: the extremes rotate over the channels
        int extreme_of[kNumChannels];
        for (int c = 0; c < kNumChannels; c++) {
            extreme_of[c] = (c + 5 * segment) % (kExtremes + 4);
            if (extreme_of[c] >= kExtremes) extreme_of[c] = -1;
            h.configure_channel(c, random_channel(random, h.lanes[size_t(c)].offset(), extreme_of[c]));
        }
        const int c = int(random() % kNumChannels);
        const uint32_t kept = h.read(KP_CH_ADDR(c, KP_CH_GATE_TAIL1));
        for (uint32_t refused : {KP_GATE(20, 19), KP_GATE(0, 1024), KP_GATE_OFFSETS(-65, 0), 0x80000400u})
            h.bench.check(!h.model_write(KP_CH_ADDR(c, KP_CH_GATE_TAIL1), refused, "refused gate word"),
                          "gate word 0x%08x accepted by the model", refused);
        h.bench.check(h.read(KP_CH_ADDR(c, KP_CH_GATE_TAIL1)) == kept, "a refused gate word changed the shadow");
        h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");

        // The other bank is free long after the last swap
        h.run(3000);
        h.load_bank(bank ^ 1, random_forest(random));
        h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP");
        bank ^= 1;

        uint64_t before[kNumChannels];
        for (int k = 0; k < kNumChannels; k++)
            before[k] = h.model.channel(k).triggers;
        const int64_t first = h.model.index() + 100;
        for (int k = 0; k < kNumChannels; k++) {
            h.lanes[size_t(k)].poisson(1.0 / 2500, first, first + kSegment - 3000, 0.4, 30, 600);
            h.lanes[size_t(k)].poisson(1.0 / 5000, first, first + kSegment - 3000, 0.4, 600, 8000);
        }
        h.run(uint64_t(kSegment - 3000));
        for (int k = 0; k < kNumChannels; k++) {
            const uint64_t triggers = h.model.channel(k).triggers - before[k];
            if (extreme_of[k] < 0) continue;
            if (extreme_of[k] == kThresholdTop)
                h.bench.check(triggers == 0, "channel %d with ARM_THR 16383 triggered %llu times", k,
                              (unsigned long long)triggers);
            else if (extreme_of[k] != kTimeoutZero)
                reached[extreme_of[k]] += triggers > 0;
            else
                reached[kTimeoutZero]++;
        }
    }

    // A channel at ARM_THR 0 arms on noise, so arming stops before the drain
    h.set_run(false);
    finish_checks(h);
    check_span_rules(h, log, 0);
    check_reason_counts(h);
    for (int e = 0; e < kExtremes; e++)
        if (e != kThresholdTop && e != kTimeoutZero) expect_corner(h, reached[e] >= 1, kExtremeNames[e]);
}

// Commands racing the traffic

// A second set for every channel: other arm threshold, CFD, gates, ToT threshold and tail choice
ChannelSetup other_channel(int offset) {
    ChannelSetup s = standard_channel(offset, 150);
    s.word[0] = (s.word[0] & ~KP_CH_CTRL_TAIL_SEL(3)) | KP_CH_CTRL_TAIL_SEL(1);
    s.word[1] = KP_CH_ARM_THR(60) | KP_CH_ARM_FREEZE(256);
    s.word[2] = KP_CH_CFD_FRACTION(24) | KP_CH_CFD_DELAY(5);
    s.word[3] = KP_CH_TIMING_ARM_TMO(24) | KP_CH_TIMING_HOLDOFF(100);
    s.word[7] = KP_GATE(40, 149);
    s.word[10] = 80;
    return s;
}

// SWAPs between two valid banks and COMMITs of alternating sets every 20 to 320 cycles, among
// Poisson pulses at 1 Mcps a channel with back-pressure, so that both meet triggers, closes and
// retires at every phase. Shadow writes also land between a COMMIT and the channel's take.
void probe_swap_commit_race(Harness& h) {
    constexpr int64_t kCycles = 60000;
    std::mt19937_64 random(named_seed("race", h.seed));
    h.reset();
    PortLog log(h);
    start_both_banks(h, 16384);
    h.axi.max_run = 300;
    const int64_t first = h.model.index() + 200;
    poisson_lanes(h, 1.0 / 500, first, first + kCycles);

    std::vector<int64_t> swap_edges, commit_edges;
    int late_shadows = 0;
    while (h.model.index() < first + kCycles) {
        h.run(20 + random() % 300);
        const uint64_t action = random() % 4;
        if (action == 0 || action == 3) {
            const ApbAccess swap = h.write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
            h.bench.check(!swap.slverr, "SWAP between two valid banks refused");
            swap_edges.push_back(swap.index);
        }
        if (action >= 1) {
            const int channels = 1 + int(random() % 4);
            for (int i = 0; i < channels; i++) {
                const int c = int(random() % kNumChannels);
                const int offset = h.lanes[size_t(c)].offset();
                h.configure_channel(c, random() % 2 ? other_channel(offset) : standard_channel(offset));
            }
            const ApbAccess commit = h.write(KP_COMMIT, KP_COMMIT_GO);
            h.bench.check(!commit.slverr, "COMMIT refused");
            commit_edges.push_back(commit.index);
            if (action == 2) {
                const int c = int(random() % kNumChannels);
                const int offset = h.lanes[size_t(c)].offset();
                const ChannelSetup s = random() % 2 ? other_channel(offset) : standard_channel(offset);
                h.expect_write(KP_CH_ADDR(c, KP_CH_CFD), s.word[2], false, "shadow after COMMIT");
                late_shadows++;
            }
        }
    }
    h.run(600);
    finish_checks(h);
    check_span_rules(h, log, 0xFFFF);
    check_reason_counts(h);

    // Triggers on both sides of a swap, commits met by arms, and events on both sets and banks
    int at_swap = 0, after_swap = 0, arm_at_commit = 0, other_set = 0, standard_set = 0, bank_count[2] = {};
    for (const Event& event : h.model.events()) {
        at_swap += std::binary_search(swap_edges.begin(), swap_edges.end(), event.trigger_edge);
        after_swap += std::binary_search(swap_edges.begin(), swap_edges.end(), event.trigger_edge - 1);
        arm_at_commit += std::binary_search(commit_edges.begin(), commit_edges.end(), event.arm);
        (log.config_at(event.channel, event.arm).tail_sel == 1 ? other_set : standard_set)++;
        bank_count[event.bank & 1]++;
    }
    std::printf("%zu swaps, %zu commits, %d shadow writes after a COMMIT; triggers at a swap edge %d, the edge after "
                "%d; arms at a COMMIT edge %d; events on the two sets %d and %d, on the banks %d and %d\n",
                swap_edges.size(), commit_edges.size(), late_shadows, at_swap, after_swap, arm_at_commit,
                standard_set, other_set, bank_count[0], bank_count[1]);
    expect_corner(h, swap_edges.size() >= 100 && commit_edges.size() >= 100, "a hundred swaps and commits");
    expect_corner(h, at_swap >= 2 && after_swap >= 2, "triggers at a swap edge and at the edge after");
    expect_corner(h, arm_at_commit >= 1, "an arm at the edge of a COMMIT");
    expect_corner(h, other_set >= 100 && standard_set >= 100 && bank_count[0] >= 100 && bank_count[1] >= 100,
                  "events on both sets and both banks");
}

// Resets at random phases of the traffic

// A register access started in the first cycle after a reset, and what it must return
struct FirstAccess {
    uint32_t address;
    uint32_t data;
    bool write;
    const char* name;
};

const FirstAccess kFirstAccesses[] = {
    {KP_ID, 0, false, "ID"},
    {KP_RATE_LATCHES, 0, false, "RATE_LATCHES"},
    {KP_TIME_LO, 0, false, "TIME_LO"},
    {KP_RING_ADDR(KP_RING_RECORD, KP_RING_HEAD), 0, false, "record HEAD"},
    {KP_COMMIT, KP_COMMIT_GO, true, "COMMIT"},
    {KP_TREE_STATUS, 0, false, "TREE_STATUS"},
    {KP_CH_ADDR(3, KP_CH_GATE_SHORT), KP_GATE(-8, 12), true, "GATE_SHORT"},
    {KP_COINC_WINDOW, 0, false, "COINC_WINDOW"},
    {KP_COUNTER_ADDR(5, KP_CNT_LIVE_LO), 0, false, "LIVE_LO"},
};

void first_access(Harness& h, const FirstAccess& a) {
    auto access = h.post(a.address, a.data, a.write);
    h.cycle();
    h.bench.check(h.bench.dut->s_apb_psel, "%s: no APB setup in the first cycle after reset", a.name);
    while (!access->done)
        h.cycle();
    const bool refused = a.address == KP_COINC_WINDOW && !kFullBuild;
    h.bench.check(access->slverr == refused && !access->aborted, "%s right after reset: PSLVERR %d", a.name,
                  access->slverr);
    uint32_t want = 0;
    if (a.address == KP_ID) want = KP_ID_VALUE;
    if (a.address == KP_TIME_LO) want = uint32_t(access->index);
    if (a.write) {
        h.bench.check(access->model_accepts, "%s right after reset refused by the model", a.name);
        return;
    }
    h.bench.check(access->rdata == want, "%s right after reset reads 0x%08x, expected 0x%08x", a.name, access->rdata,
                  want);
}

// The state a reset must leave, read back after the first access
void check_after_reset(Harness& h, int epoch) {
    const struct {
        uint32_t address;
        uint32_t value;
        const char* name;
    } table[] = {
        {KP_CTRL, 0, "CTRL"},
        {KP_ROB_STATUS, 0, "ROB_STATUS"},
        {KP_IRQ_STATUS, 0, "IRQ_STATUS"},
        {KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL), 0, "record RING_CTRL"},
        {KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS), KP_RING_STATUS_IDLE, "record RING_STATUS"},
        {KP_RING_ADDR(KP_RING_RECORD, KP_RING_WRITTEN), 0, "record WRITTEN"},
        {KP_DMA_PROTOCOL_ERRORS, 0, "DMA_PROTOCOL_ERRORS"},
        {KP_RATE_ELAPSED_LO, 0, "ELAPSED_LO"},
        {KP_TREE_FAULTS, 0, "TREE_FAULTS"},
        {KP_CLASS_LATENCY_MAX, 0, "CLASS_LATENCY_MAX"},
    };
    for (const auto& row : table) {
        const uint32_t value = h.read(row.address);
        h.bench.check(value == row.value, "epoch %d: %s 0x%08x after reset, expected 0x%08x", epoch, row.name, value,
                      row.value);
    }
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t triggers = h.read(KP_COUNTER_ADDR(c, KP_CNT_TRIGGERS));
        h.bench.check(triggers == 0, "epoch %d: channel %d TRIGGERS %u after reset", epoch, c, triggers);
    }
}

enum ResetPhase {
    kAnyCycle,
    kBurstOpen,
    kCommitPending,
    kAfterSwap,
    kAtLatch,
    kHalfNodeWritten,
    kReadOpen,
    kResetPhases
};

const char* const kPhaseNames[kResetPhases] = {"any cycle",  "a burst open",       "a COMMIT pending",
                                               "a SWAP",     "a PPS latch",        "half a node written",
                                               "a register read open"};

// Seven epochs of Poisson traffic, each cut by a reset of the block and the AXI slave at a phase of
// its own, then one clean epoch checked to the end. Every record received before a reset must match
// the model's events in order.
void probe_reset_phases(Harness& h) {
    std::mt19937_64 random(named_seed("resets", h.seed));
    h.reset();
    bool reached[kResetPhases] = {};
    int rob_busy = 0;
    for (int epoch = 0; epoch <= kResetPhases; epoch++) {
        h.standard_setup(0);
        h.start_ring(16384);
        h.set_run(true);
        h.axi.max_run = random() % 2 ? 0 : 200;
        h.axi.b_delay_max = 24 + int(random() % 200);
        const int64_t first = h.model.index() + 100;
        poisson_lanes(h, 1.0 / 400, first, first + 30000);
        if (epoch == kResetPhases) {
            h.run(12000);
            h.set_run(false);
            break;
        }

        h.run(3000 + random() % 4000);
        const ResetPhase phase = ResetPhase(epoch);
        std::shared_ptr<ApbAccess> open;
        switch (phase) {
        case kBurstOpen:
            for (int i = 0; i < 20000 && !(h.axi.outstanding() > 0 && h.axi.busy()); i++)
                h.cycle();
            reached[phase] = h.axi.outstanding() > 0;
            break;
        case kCommitPending:
            h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");
            h.run(random() % 3);
            reached[phase] = h.read(KP_COMMIT) != 0;
            break;
        case kAfterSwap:
            h.load_bank(0, shape_forest(8, true));
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP back to bank 0");
            h.run(random() % 4);
            reached[phase] = (h.read(KP_TREE_STATUS) & KP_TREE_STATUS_HELD(1)) != 0;
            break;
        case kAtLatch: {
            const int64_t edge = h.model.index() + 20;
            pps_pulse(h, edge);
            run_until(h, edge + 1 + int64_t(random() % 4));
            reached[phase] = true;
            break;
        }
        case kHalfNodeWritten:
            h.expect_write(KP_TREE_NODE_LO(0, 0, 0), 0x12345678u, false, "node low word");
            reached[phase] = true;
            break;
        case kReadOpen:
            open = h.post(KP_RATE_ELAPSED_LO, 0, false);
            h.cycle();
            h.cycle();
            reached[phase] = !open->done;
            break;
        default:
            reached[phase] = true;
            break;
        }

        // The records so far against the model, before the reset takes the model back too
        rob_busy += h.model.events().size() > h.received.size() + 2;
        h.check_records(CheckOptions{false, false});
        h.bench.check(!h.received.empty(), "epoch %d: no record before the reset", epoch);
        h.reset(1 + int(random() % 8));
        if (open) h.bench.check(open->aborted, "the read open at the reset was not dropped");
        h.received.clear();
        const FirstAccess& access = kFirstAccesses[size_t(epoch) % (sizeof kFirstAccesses / sizeof kFirstAccesses[0])];
        first_access(h, access);
        check_after_reset(h, epoch);
    }
    finish_checks(h);
    for (int phase = 0; phase < kResetPhases; phase++)
        expect_corner(h, reached[phase], kPhaseNames[phase]);
    expect_corner(h, rob_busy >= 3, "resets with events still on their way to the host");
}

// Back-pressure and the latched set

// Use case 1 for 150,000 cycles with ready low half the time in runs of up to 1,000 cycles and write
// responses up to 300 cycles late, with a PPS edge every 37,000 cycles and each latched set read:
// no drop, every record, every latched count, and CLASS_LATENCY_MAX within 40
void probe_backpressure_long(Harness& h) {
    constexpr int64_t kCycles = 150000;
    h.reset();
    RateHost host(h);
    host.count_ring_drops_from_host();
    start(h, 16384);
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, KP_COINC_WINDOW_MAX, false, "COINC_WINDOW");
    h.axi.max_run = 1000;
    h.axi.b_delay_max = 300;
    const int64_t first = h.model.index() + 300;
    poisson_lanes(h, 1.0 / 500, first, first + kCycles);
    for (int64_t edge = first + 20000; edge < first + kCycles; edge += 37000) {
        pps_pulse(h, edge);
        host.read_after(edge);
    }
    run_until(h, first + kCycles + 500);
    finish_checks(h);
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    host.read_after(edge);
    host.check(rob_drop_total(h));
    std::printf("class latency max %u cycles, %llu triggers, %llu bursts\n", latency,
                (unsigned long long)h.model.triggers(), (unsigned long long)h.axi.bursts(0));
    h.bench.check(latency <= 40, "CLASS_LATENCY_MAX %u above 40", latency);
    expect_corner(h, host.intervals_checked() == 5 && h.model.triggers() >= 3000, "five intervals of traffic");
}

// Drops at a full reorder buffer among swaps and latches: ready low for up to 20,000 cycles at a
// time fills the buffer, SWAPs between two valid banks and PPS edges keep coming, and the host
// ring is large enough never to drop. Per channel TRIGGERS must equal the records received plus
// ROB_DROP, SEQUENCE must run without a gap (a reorder-buffer drop takes no number), and the
// latched ROB_DROPS must add up to the channels' counters.
void probe_rob_pressure(Harness& h) {
    constexpr int64_t kCycles = 80000;
    h.reset();
    RateHost host(h);
    start_both_banks(h, 65536);
    const int64_t first = h.model.index() + 300;
    poisson_lanes(h, 1.0 / 500, first, first + kCycles);
    h.axi.max_run = 20000;
    int swaps = 0;
    for (int64_t edge = first + 7000; edge < first + kCycles; edge += 13000) {
        while (h.model.index() < edge - 1000) {
            h.run(900);
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP");
            swaps++;
        }
        pps_pulse(h, edge);
        host.read_after(edge);
    }
    run_until(h, first + kCycles + 500);
    h.axi.max_run = 0;
    CheckOptions options;
    options.expect_no_drops = false;
    options.rob_drops = true;
    finish_checks(h, options);

    uint64_t drops = 0;
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t triggers = h.read(KP_COUNTER_ADDR(c, KP_CNT_TRIGGERS));
        const uint32_t dropped = h.read(KP_COUNTER_ADDR(c, KP_CNT_ROB_DROP));
        const size_t received = records_of(h, c).size();
        h.bench.check(triggers == received + dropped, "channel %d: TRIGGERS %u, %zu records and ROB_DROP %u", c,
                      triggers, received, dropped);
        drops += dropped;
    }
    for (size_t i = 1; i < h.received.size(); i++) {
        const uint32_t before = KP_REC_SEQUENCE(h.received[i - 1].data());
        const uint32_t now = KP_REC_SEQUENCE(h.received[i].data());
        h.bench.check(now == ((before + 1) & 0xFFFF), "SEQUENCE %u after %u", now, before);
    }
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_ROB_DROP, "ROB_DROP interrupt status clear after %llu drops",
                  (unsigned long long)drops);
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    host.read_after(edge);

    // The retired records are the received ones, numbered from 0, so each interval's class and reason
    // counts come from the records between two RATE_SEQUENCE values
    std::vector<Event> retired;
    for (const Record& record : h.received) {
        Event event;
        event.channel = int(KP_REC_CHANNEL(record.data()));
        event.cls = int(KP_REC_CLASS(record.data()));
        event.veto = KP_REC_VETO(record.data());
        event.reasons = uint16_t(KP_REC_REASONS(record.data()));
        if (KP_REC_RECOVERED(record.data())) event.recovery.verdict = kRecovered;
        retired.push_back(event);
    }
    const auto& latches = host.model().latches();
    uint64_t previous = 0, latched_drops = 0;
    uint32_t previous_latches = 0;
    int checked = 0;
    for (const LatchedSet& set : host.sets()) {
        if (set.latches == 0 || set.latches > latches.size()) continue;
        const uint64_t next = HistModel::unwrap(previous, set.sequence);
        latched_drops += set.rob_drops;
        const RateSet& cycles = latches[set.latches - 1].cycles;
        bool times = set.counts.elapsed == cycles.elapsed;
        for (int c = 0; c < kNumChannels; c++)
            times = times && set.counts.live[c] == cycles.live[c] && set.counts.dead[c] == cycles.dead[c];
        h.bench.check(times && set.ring_drops == 0, "latch %u: elapsed, live or dead against the model, RING_DROPS %u",
                      set.latches, set.ring_drops);
        if (set.latches == previous_latches + 1) {
            RateSet want;
            rate_count_records(want, retired, previous, next);
            bool same = std::equal(&want.reason[0], &want.reason[kNumReasons], &set.counts.reason[0]);
            for (int c = 0; c < kNumChannels; c++)
                same = same && std::equal(&want.cls[c][0], &want.cls[c][4], &set.counts.cls[c][0]) &&
                       want.vetoed[c] == set.counts.vetoed[c] && want.recovered[c] == set.counts.recovered[c];
            h.bench.check(same, "latch %u: class, veto, reason or recovered counts differ from records %llu to %llu",
                          set.latches, (unsigned long long)previous, (unsigned long long)next);
            checked++;
        }
        previous = next;
        previous_latches = set.latches;
    }
    h.bench.check(latched_drops == drops, "ROB_DROPS over the intervals %llu, ROB_DROP counters %llu",
                  (unsigned long long)latched_drops, (unsigned long long)drops);
    std::printf("%llu reorder-buffer drops of %llu triggers, %d swaps, %d intervals checked\n",
                (unsigned long long)drops, (unsigned long long)h.model.triggers(), swaps, checked);
    expect_corner(h, drops >= 100 && h.records_checked >= 500, "drops and records");
    expect_corner(h, checked >= 6, "latched sets across the drops");
}

// COMMIT writes timed to the edge of an arm or of a take

enum CommitCase { kAtArm, kBeforeArm, kAtTake, kBeforeTake, kTakeDecided, kTakeCycle, kCommitCases };

// Noise-free pulses whose arm and trigger samples are learned from a first pulse. Each round
// writes a new ToT threshold and CFD fraction into one channel's shadows and a COMMIT completing
// inside its event, which the channel takes at the index j after the event's end, then a second
// COMMIT completing at the arm of the next pulse, the edge before it, or at j - 1, j, j + 2 or
// j + 3. The records'
// ToT and fine time show which set each event used, and a PPS latch after the run checks the dead
// cycles of every take against the model.
void probe_commit_edges(Harness& h) {
    constexpr int kRounds = 18;
    constexpr double kSpacing = 700;
    h.reset();
    quiet_lanes(h);
    RateHost host(h);
    start(h, 16384);
    int64_t lead[kNumChannels] = {};
    learn_trigger_leads(h, kPhase, true, lead);
    int64_t arm_lead[kNumChannels] = {};
    for (const Event& event : h.model.events())
        arm_lead[event.channel] = event.arm - event.t;

    // Host polling off, so that nothing delays the timed writes
    h.consume = false;
    h.run(40);
    auto latency = [&h]() {
        const int64_t posted = h.model.index();
        const ApbAccess a = h.write(KP_CH_ADDR(0, KP_CH_TOT), 40);
        return a.index - posted;
    };
    const int64_t write_latency = latency();

    int reached[kCommitCases] = {};
    double at = std::floor(double(h.model.index()) + 300) + kPhase;
    for (int round = 0; round < kRounds; round++) {
        const int c = (5 * round) % kNumChannels;
        const CommitCase kind = CommitCase(round % kCommitCases);
        const int64_t t = int64_t(std::floor(at)) + lead[c];
        const int64_t end = t + 264;
        const double next = at + 300;
        const int64_t next_arm = int64_t(std::floor(next)) + lead[c] + arm_lead[c];
        h.lanes[size_t(c)].add_pulse(make_pulse(at, 1500, true));
        h.lanes[size_t(c)].add_pulse(make_pulse(next, 1500, true));

        // A new set, committed while the first event runs
        run_until(h, t + 100);
        ChannelSetup s = standard_channel(h.lanes[size_t(c)].offset());
        s.word[2] = KP_CH_CFD_FRACTION(8 + 4 * (round % 5)) | KP_CH_CFD_DELAY(3);
        s.word[10] = uint32_t(60 + 25 * (round % 7));
        h.expect_write(KP_CH_ADDR(c, KP_CH_CFD), s.word[2], false, "CFD shadow");
        h.expect_write(KP_CH_ADDR(c, KP_CH_TOT), s.word[10], false, "TOT shadow");
        h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT inside the event");

        // The second COMMIT, with one more change to its shadows
        const int64_t targets[kCommitCases] = {next_arm, next_arm - 1, end + 1, end, end + 3, end + 4};
        const int64_t target = targets[kind];
        run_until(h, target - write_latency - 2);
        h.expect_write(KP_CH_ADDR(c, KP_CH_TOT), s.word[10] + 15, false, "TOT shadow");
        run_until(h, target - write_latency);
        const ApbAccess commit = h.write(KP_COMMIT, KP_COMMIT_GO);
        h.bench.check(!commit.slverr, "timed COMMIT refused");
        reached[kind] += commit.index == target;
        std::printf("channel %2d: trigger at %lld, event end %lld, COMMIT at edge %lld (case %d)\n", c, (long long)t,
                    (long long)end, (long long)commit.index, kind);
        at = next + kSpacing;
        run_until(h, int64_t(next) + 400);
    }
    h.consume = true;
    h.run(1000);
    finish_checks(h);
    const int64_t edge = h.model.index() + 10;
    pps_pulse(h, edge);
    host.read_after(edge);
    host.check(rob_drop_total(h));
    for (int kind = 0; kind < kCommitCases; kind++)
        expect_corner(h, reached[kind] >= 3, "a COMMIT completing at an arm, a take or the edge before");
}

// Latched registers read as PPS latches: a read completing at k + 5 or later returns the new set,
// an earlier one the previous set, and IRQ_STATUS.PPS is seen from k + 3. Elapsed comes from the
// PPS edges the test placed, live time from the rate model.
void probe_pps_read_edges(Harness& h) {
    constexpr int kEdges = 40;
    h.reset();
    RateHost host(h);
    start(h, 16384);
    const int64_t first = h.model.index() + 300;
    poisson_lanes(h, 1.0 / 3000, first, first + 2000 * kEdges);

    // Host polling off, so that nothing delays the timed reads
    h.consume = false;
    h.run(40);
    auto latency_of = [&h](uint32_t address) {
        const int64_t posted = h.model.index();
        auto access = h.post(address, 0, false);
        while (!access->done)
            h.cycle();
        return access->index - posted;
    };
    const int64_t rate_latency = latency_of(KP_RATE_ELAPSED_LO);
    const int64_t plain_latency = latency_of(KP_IRQ_STATUS);

    struct Timed {
        std::shared_ptr<ApbAccess> access;
        int kind;
        int channel;
    };
    int64_t previous_latch = 0, elapsed_before = 0;
    int seen_offsets[4][10] = {};
    for (int i = 0; i < kEdges; i++) {
        const int64_t k = first + 1500 + 2000 * i + 7 * (i % 5);
        const int kind = i % 4;
        const int target = 1 + (i / 4) % 7;
        const uint32_t address = kind == 0   ? KP_RATE_ELAPSED_LO
                                 : kind == 1 ? KP_RATE_LATCHES
                                 : kind == 2 ? KP_COUNTER_ADDR(i % kNumChannels, KP_CNT_LIVE_LO)
                                             : KP_IRQ_STATUS;
        h.expect_write(KP_IRQ_STATUS, KP_IRQ_PPS, false, "PPS status clear");
        pps_pulse(h, k);
        run_until(h, k + target - (kind == 3 ? plain_latency : rate_latency));
        auto access = h.post(address, 0, false);
        while (!access->done)
            h.cycle();
        const int64_t offset = access->index - k;
        const bool new_set = offset >= 5;
        const int64_t latch = k + 2;
        uint64_t want = 0;
        if (kind == 0) want = new_set ? uint64_t(latch - previous_latch) : uint64_t(elapsed_before);
        if (kind == 1) want = uint64_t(new_set ? i + 1 : i);
        if (kind == 2) {
            const auto& latches = host.model().latches();
            const size_t set = size_t(new_set ? i : i - 1);
            want = (new_set || i > 0) && set < latches.size() ? uint32_t(latches[set].cycles.live[i % kNumChannels]) : 0;
        }
        uint32_t seen = access->rdata;
        if (kind == 3) {
            want = offset >= 3;
            seen = (seen & KP_IRQ_PPS) != 0;
        }
        h.bench.check(seen == uint32_t(want), "PPS edge %d at %lld, kind %d read completing at k + %lld: "
                      "0x%08x, expected 0x%08llx", i, (long long)k, kind, (long long)offset, seen,
                      (unsigned long long)want);
        if (offset >= 0 && offset < 10) seen_offsets[kind][offset]++;
        elapsed_before = latch - previous_latch;
        previous_latch = latch;
        run_until(h, k + 20);
    }
    h.consume = true;
    run_until(h, first + 2000 * kEdges + 500);
    finish_checks(h);
    for (int kind = 0; kind < 3; kind++)
        expect_corner(h, seen_offsets[kind][4] && seen_offsets[kind][5], "latched reads completing at k + 4 and k + 5");
    expect_corner(h, seen_offsets[3][2] && seen_offsets[3][3], "IRQ_STATUS reads completing at k + 2 and k + 3");
}

// Random settings with every input fault

// Random sets as above with the pile-up and drift detectors kept in reach, and a fault of a random
// kind every few hundred samples on every lane. The stuck windows stay off on the even channels, so
// STUCK there follows the span verdict exactly.
void probe_random_faults(Harness& h) {
    constexpr int kSegments = 2;
    constexpr int64_t kSegment = 24000;
    std::mt19937_64 random(named_seed("random faults", h.seed));
    h.reset();
    PortLog log(h);
    auto setup = [&](int c, int extreme) {
        ChannelSetup s = random_channel(random, h.lanes[size_t(c)].offset(), extreme);
        if (c % 2 == 0) s.word[15] &= 0xFFu;
        return s;
    };
    start_with(h, [&](int c, ChannelSetup& s) { s = setup(c, -1); });

    int kinds[6] = {};
    for (int segment = 0; segment < kSegments; segment++) {
        if (segment > 0) {
            for (int c = 0; c < kNumChannels; c++)
                h.configure_channel(c, setup(c, (c + 7 * segment) % (kExtremes + 4) < kExtremes ? (c + 7 * segment) % (kExtremes + 4) : -1));
            h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");
            h.run(3000);
            h.load_bank(0, random_forest(random));
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP");
        }
        const int64_t first = h.model.index() + 100;
        const int64_t last = first + kSegment - 3000;
        for (int c = 0; c < kNumChannels; c++) {
            Lane& lane = h.lanes[size_t(c)];
            lane.poisson(1.0 / 1500, first, last, 0.5, 40, 4000);
            for (int64_t at = first + int64_t(random() % 500); at < last; at += 300 + int64_t(random() % 900)) {
                const int kind = int(random() % 6);
                kinds[kind]++;
                const int64_t length = 1 + int64_t(random() % 100);
                switch (kind) {
                case 0:
                    lane.add_fault(Fault{Fault::kValidGap, at, at + length - 1, 0, 0, 0, 0});
                    break;
                case 1:
                    lane.add_fault(Fault{Fault::kOverrange, at, at + length - 1, 0, 0, 0, 0});
                    break;
                case 2:
                    lane.add_muon(double(at) + uniform(random, 0, 1), 20 + int(random() % 40));
                    break;
                case 3:
                    lane.add_fault(Fault{Fault::kStuckBit, at, at + 200 + int64_t(random() % 2000), int(random() % 13),
                                         int(random() % 2), 0, 0});
                    break;
                case 4: {
                    const double slope = uniform(random, -0.1, 0.1);
                    lane.add_fault(Fault{Fault::kRamp, at, at + 400, 0, 0, slope, 0});
                    lane.add_fault(Fault{Fault::kRamp, at + 400, at + 800, 0, 0, -slope, 0});
                    break;
                }
                default:
                    lane.add_pulse(make_pulse(double(at) + uniform(random, 0, 1), uniform(random, 500, 3000), true));
                    lane.add_fault(Fault{Fault::kUndershoot, at + 25, at + 400, 0, 0, 0, uniform(random, 40, 200)});
                    break;
                }
            }
        }
        h.run(uint64_t(kSegment - 3000));
    }
    h.set_run(false);
    finish_checks(h);
    const SpanTally tally = check_span_rules(h, log, 0x5555);
    check_reason_counts(h);
    expect_corner(h, tally.gap >= 20 && tally.overrange >= 50 && tally.stuck >= 20, "records with each span fault");
}

// The record ring toggled under traffic

// A slow host on a 1 KiB ring, ENABLE cleared and set again at random, and error responses on
// some bursts, after which the ring is re-enabled once its bursts are back. Every received record
// matches the model in order, and the SEQUENCE numbers the host never saw are exactly the drops.
void probe_ring_toggle(Harness& h) {
    constexpr int64_t kCycles = 60000;
    const uint32_t ctrl = KP_RING_ADDR(KP_RING_RECORD, KP_RING_CTRL);
    const uint32_t status_address = KP_RING_ADDR(KP_RING_RECORD, KP_RING_STATUS);
    std::mt19937_64 random(named_seed("ring", h.seed));
    for (uint64_t burst : {20, 21, 50, 80, 110, 140})
        h.axi.inject[{0, burst}] = burst % 2 ? kDecerr : kSlverr;
    h.axi.b_delay_max = 120;
    h.axi.max_run = 100;
    start(h, 1024);
    const int64_t first = h.model.index() + 200;
    poisson_lanes(h, 1.0 / 500, first, first + kCycles);

    int toggles = 0, stops = 0, early_refused = 0;
    uint64_t errors_seen = 0;
    int64_t next_action = h.model.index() + 200;
    while (h.model.index() < first + kCycles) {
        h.cycle();

        // ENABLE right after an error response, while the ring's later bursts are still out. Once
        // none is out none can be issued, so a burst counted after the write was out at its edge.
        if (h.axi.error_responses() != errors_seen) {
            stops++;
            const ApbAccess early = h.write(ctrl, KP_RING_CTRL_ENABLE);
            if (h.axi.outstanding() > 0) {
                h.bench.check(early.slverr, "ENABLE accepted with %d bursts in flight after an error",
                              h.axi.outstanding());
                early_refused += early.slverr;
            }
            if (early.slverr) {
                for (int i = 0; i < 200 && (h.axi.outstanding() > 0 || !(h.read(status_address) & KP_RING_STATUS_IDLE));
                     i++)
                    h.run(10);
                h.expect_write(ctrl, KP_RING_CTRL_ENABLE, false, "ENABLE once the bursts are back");
            }
            h.bench.check(!(h.read(status_address) & KP_RING_STATUS_STOPPED), "STOPPED still set after ENABLE");
            errors_seen = h.axi.error_responses();
            continue;
        }
        if (h.model.index() < next_action) continue;
        next_action = h.model.index() + 200 + int64_t(random() % 1500);
        h.poll_period = 100 + int(random() % 1500);
        if (random() % 3 == 0) {
            h.expect_write(ctrl, 0, false, "ENABLE clear");
            h.run(random() % 300);
            // An error response while ENABLE is clear stops the ring, which then refuses the set
            const ApbAccess on = h.write(ctrl, KP_RING_CTRL_ENABLE);
            h.bench.check(!on.slverr || h.axi.error_responses() != errors_seen, "ENABLE refused with no error");
            toggles++;
        }
    }
    h.set_run(false);
    if (h.read(status_address) & KP_RING_STATUS_STOPPED) {
        for (int i = 0; i < 200 && h.axi.outstanding() > 0; i++)
            h.run(10);
        h.expect_write(ctrl, KP_RING_CTRL_ENABLE, false, "ENABLE at the end");
    }
    h.poll_period = 200;
    h.drain();
    h.check_records(CheckOptions{false, false});
    h.check_counters(CheckOptions{false, false});

    // SEQUENCE rises with each record, and the numbers the host never saw are the ring drops
    const RingCounters r = h.ring_counters();
    const uint64_t handed = uint64_t(r.written) + r.drop_full + r.drop_error + r.drop_disabled;
    std::vector<uint8_t> seen(size_t(handed), 0);
    uint64_t previous = 0, missing = 0;
    bool rising = true;
    for (const Record& record : h.received) {
        const uint64_t number = HistModel::unwrap(previous, KP_REC_SEQUENCE(record.data()));
        rising = rising && (number > previous || (&record == &h.received.front()));
        previous = number;
        if (number < seen.size()) seen[size_t(number)] = 1;
    }
    for (uint8_t s : seen)
        missing += !s;
    h.bench.check(rising, "SEQUENCE of the received records does not rise");
    h.bench.check(missing == uint64_t(r.drop_full) + r.drop_error + r.drop_disabled,
                  "%llu sequence numbers missing at the host, drops full %u error %u disabled %u",
                  (unsigned long long)missing, r.drop_full, r.drop_error, r.drop_disabled);
    std::printf("%d toggles, %d stops, %d early ENABLE refused; written %u, full %u, error %u, disabled %u\n", toggles,
                stops, early_refused, r.written, r.drop_full, r.drop_error, r.drop_disabled);
    expect_corner(h, r.drop_full > 0 && r.drop_error > 0 && r.drop_disabled > 0, "drops of every kind");
    expect_corner(h, toggles >= 5 && stops >= 3 && early_refused >= 1, "toggles, stops and an early ENABLE");
}

// Pile-up windows at their edges

enum PileupCase {
    kBeforePre,
    kPreFirst,
    kPreLast,
    kSpanLast,
    kPostFirst,
    kShiftLast,
    kGuardLast,
    kPastGuard,
    kPostLast,
    kPastPost,
    kPileupCases
};

// Noise-free gamma pulses whose trigger sample is learned from a first pulse, and one small pulse
// per event that stands above PU_THR but under ARM_THR, placed so that its edge falls on the first
// or last index of a window or one index outside it. The outcomes follow from the windows alone.
void probe_pileup_edges(Harness& h) {
    constexpr int kThreshold = 20;
    constexpr int kPre = 32;
    constexpr int kPost = 64;
    constexpr int kRounds = 6;
    constexpr double kSpacing = 1500;
    h.reset();
    quiet_lanes(h);
    PortLog log(h);
    start_with(h, [&h](int c, ChannelSetup& s) {
        s = standard_channel(h.lanes[size_t(c)].offset());
        s.word[11] = uint32_t(kPre) | uint32_t(kPost) << 8 | uint32_t(kThreshold) << 16;
        s.word[14] = 5 * 64;
    });
    const ChannelConfig& config = log.config_at(0, h.model.index());
    const int first = config.first_gate_start();
    const int last = config.last_gate_end();

    // A small pulse peaking near 30 LSB, and the samples from its start to its edge
    Pulse unit = make_pulse(kPhase, 1, false);
    double top = 0;
    for (int n = 0; n < 20; n++)
        top = std::max(top, Lane::pulse_value(unit, n));
    const double small = 30.0 / top;
    unit.amplitude = small;
    int edge_lead = 0;
    while (std::lround(Lane::pulse_value(unit, edge_lead)) < kThreshold)
        edge_lead++;

    int64_t lead[kNumChannels] = {};
    learn_trigger_leads(h, kPhase, false, lead);

    std::vector<Placement> placed;
    for_each_place(h, kPhase, kRounds, kSpacing, lead, [&](int k, int c, double at, int64_t t) {
        const PileupCase kind = PileupCase((c + 3 * k) % kPileupCases);
        const int64_t offsets[kPileupCases] = {first - kPre - 1, first - kPre, first - 1, last, last + 1,
                                               last + kShiftSamples, last + kShiftSamples + kShiftGuard,
                                               last + kShiftSamples + kShiftGuard + 1, last + kPost,
                                               last + kPost + 1};
        const int64_t edge = t + offsets[kind];
        h.lanes[size_t(c)].add_pulse(make_pulse(at, 1500, false));
        h.lanes[size_t(c)].add_pulse(make_pulse(double(edge - edge_lead) + kPhase, small, false));
        placed.push_back({c, kind, t, edge});
    });
    h.run(uint64_t(kSpacing * kRounds) + 1500);
    finish_checks(h);
    check_span_rules(h, log, 0xFFFF);

    // The small pulse's edge on its planned index, then the outcome its window gives
    const std::vector<Event> events = h.model.events();
    int reached[kPileupCases] = {};
    for (const Placement& p : placed) {
        const std::vector<uint8_t> marks = detector_marks(log, p.channel);
        const Event* event = event_near(events, p.channel, double(p.t));
        const Record* record = event ? record_of(h, *event) : nullptr;
        if (record == nullptr || event->t != p.t || !(marks[size_t(p.index)] & kPileupEdge)) continue;
        reached[p.kind]++;
        const uint32_t* w = record->data();
        const uint32_t reasons = KP_REC_REASONS(w);
        const bool abstain = KP_REC_SHIFT(w) == kShiftAbstain;
        bool ok = true;
        switch (p.kind) {
        case kBeforePre:
            ok = !(reasons & KP_REASON_PU_PRE);
            break;
        case kPreFirst:
        case kPreLast:
            ok = reasons & KP_REASON_PU_PRE;
            break;
        case kSpanLast:
            ok = (reasons & KP_REASON_PU_IN) && !KP_REC_PU_POST(w);
            break;
        case kPostFirst:
            ok = KP_REC_PU_POST(w) && abstain;
            break;
        case kShiftLast:
        case kGuardLast:
            ok = abstain;
            break;
        case kPastGuard:
            ok = !abstain;
            break;
        case kPostLast:
            ok = KP_REC_PU_POST(w);
            break;
        default:
            ok = !KP_REC_PU_POST(w);
            break;
        }
        h.bench.check(ok, "channel %d t %lld: pulse edge at t %+lld gives reasons 0x%03x, PU_POST %u, SHIFT %d",
                      p.channel, (long long)p.t, (long long)(p.index - p.t), reasons, KP_REC_PU_POST(w),
                      KP_REC_SHIFT(w));
    }
    for (int kind = 0; kind < kPileupCases; kind++) {
        std::printf("pile-up case %d: %d events with the edge on its index\n", kind, reached[kind]);
        expect_corner(h, reached[kind] >= 5, "a pulse edge on every window edge");
    }
}

// The drift reference captured as RUN rises

// Noise-free lanes and DRIFT_DIST 20 LSB. Channels 0 to 3 keep the lane's level as BL_REF,
// channels 4 to 7 a BL_REF 50 LSB off, channels 8 to 11 take the captured value from the start,
// and channels 12 to 15 take a set with bit 31 and a far BL_REF only after RUN has risen, so their
// reference is the value captured at that rise. Then RUN falls, lanes 0 to 3 and 8 to 15 rise by
// 40 LSB, and RUN rises again, which captures the new level. DRIFT is judged from the lane levels.
void probe_bl_ref_capture(Harness& h) {
    constexpr int kDriftLsb = 20;
    h.reset();
    quiet_lanes(h);
    auto setup = [&h](int c, bool capture, int ref_lsb) {
        ChannelSetup s = standard_channel(h.lanes[size_t(c)].offset());
        s.word[12] = uint32_t(kDriftLsb * 64);
        s.word[13] = (capture ? 1u << 31 : 0) | uint32_t((h.lanes[size_t(c)].offset() + ref_lsb) * 64);
        return s;
    };
    start_with(h, [&](int c, ChannelSetup& s) { s = setup(c, c >= 8 && c < 12, c >= 4 && c < 8 ? 50 : 0); });
    h.run(200);
    for (int c = 12; c < kNumChannels; c++)
        h.configure_channel(c, setup(c, true, -70));
    h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");

    struct Placed {
        int channel;
        double start;
        bool drift;
    };
    std::vector<Placed> placed;
    double at = double(h.model.index()) + 300;
    for (int c = 0; c < kNumChannels; c++)
        placed.push_back({c, at + 60.0 * c, c >= 4 && c < 8});
    for (const Placed& p : placed)
        h.lanes[size_t(p.channel)].add_pulse(make_pulse(p.start, 1500, true));
    h.run(60 * kNumChannels + 600);

    // The lanes move while RUN is clear, and the restorer follows them before RUN rises again
    h.set_run(false);
    const int64_t ramp = h.model.index() + 20;
    for (int c = 0; c < kNumChannels; c++)
        if (c < 4 || c >= 8) h.lanes[size_t(c)].add_fault(Fault{Fault::kRamp, ramp, ramp + 400, 0, 0, 0.1, 0});
    h.run(800);
    h.set_run(true);
    at = double(h.model.index()) + 300;
    for (int c = 0; c < kNumChannels; c++) {
        placed.push_back({c, at + 60.0 * c, c < 8});
        h.lanes[size_t(c)].add_pulse(make_pulse(at + 60.0 * c, 1500, true));
    }
    h.run(60 * kNumChannels + 600);
    finish_checks(h);

    const std::vector<Event> events = h.model.events();
    int checked = 0;
    for (const Placed& p : placed) {
        const Event* event = event_near(events, p.channel, p.start);
        const Record* record = event ? record_of(h, *event) : nullptr;
        if (record == nullptr) continue;
        checked++;
        const bool drift = KP_REC_REASONS(record->data()) & KP_REASON_DRIFT;
        h.bench.check(drift == p.drift, "channel %d t %lld: DRIFT %s, expected %s", p.channel, (long long)event->t,
                      drift ? "set" : "clear", p.drift ? "set" : "clear");
    }
    expect_corner(h, checked == 2 * kNumChannels, "a record of every pulse");
}

const TopTestEntry kTests[] = {
    {"probe_fault_mix", probe_fault_mix, 200000},
    {"probe_span_edges", probe_span_edges, 200000},
    {"probe_random_settings", probe_random_settings, 400000},
    {"probe_swap_commit_race", probe_swap_commit_race, 400000},
    {"probe_reset_phases", probe_reset_phases, 400000},
    {"probe_backpressure_long", probe_backpressure_long, 600000},
    {"probe_pps_read_edges", probe_pps_read_edges, 300000},
    {"probe_random_faults", probe_random_faults, 300000},
    {"probe_ring_toggle", probe_ring_toggle, 400000},
    {"probe_bl_ref_capture", probe_bl_ref_capture, 100000},
    {"probe_pileup_edges", probe_pileup_edges, 100000},
    {"probe_rob_pressure", probe_rob_pressure, 400000},
    {"probe_commit_edges", probe_commit_edges, 100000},
};

}  // namespace
