// Lane fault and input fault tests of kp_top
#include <algorithm>
#include <climits>
#include <cmath>
#include <random>

#include "kp_top_tests_fit.h"

using namespace kp;

namespace {

// What the stimulus did inside an event's span: invalid or saturated samples, a stuck bit that
// changed a sample, a level (baseline ramp or another pulse) more than 8 LSB off the frozen
// baseline, or undershoot that drove a tail integral negative. A pulse starting within 3 samples
// of the event's own pulse merges with it and is no pile-up, and pulses under 150 LSB are left out
// of the level, because their peak stays under the 40 LSB pile-up threshold.
enum Harm { kHarmGap = 1, kHarmSaturated = 2, kHarmStuck = 4, kHarmLevel = 8, kHarmUndershoot = 16 };
constexpr double kLevelTolerance = 8.0;
constexpr double kVisibleAmplitude = 150.0;
constexpr double kMerged = 3.0;

// The event's own pulse starts a few samples before its trigger at most
const Pulse* own_pulse(const std::vector<Pulse>& pulses, int64_t t) {
    const Pulse* own = nullptr;
    for (const Pulse& p : pulses)
        if (p.start >= double(t - 8) && p.start <= double(t + 1) && (own == nullptr || own->start < p.start - kMerged))
            own = &p;
    return own;
}

bool pile_up(const Pulse& pulse, const Pulse* own) {
    return own == nullptr || std::fabs(pulse.start - own->start) > kMerged;
}

// A recovered event uses the samples before its cut only, and the substitute after it
int harm(const Harness& h, const Event& event) {
    const ChannelConfig& config = h.model.channel(event.channel).config;
    const int last_end = config.last_gate_end();
    if (last_end == INT_MIN) return 0;
    const int64_t first = event.t + config.first_gate_start();
    const int64_t last = event.recovered() ? std::min(event.t + last_end, event.recovery.cut - 1) : event.t + last_end;
    const Lane& lane = h.lanes[size_t(event.channel)];

    int result = 0;
    for (const Fault& f : lane.faults()) {
        if (f.last < first || f.first > last) continue;
        if (f.kind == Fault::kValidGap) result |= kHarmGap;
        if (f.kind == Fault::kSaturate || f.kind == Fault::kOverrange) result |= kHarmSaturated;
    }
    if (lane.altered(first, last)) result |= kHarmStuck;
    bool undershoot = false;
    for (int64_t j = first; j <= last && !undershoot; j++)
        undershoot = lane.undershoot(j) > 0;
    for (int g = 2; g < 5 && undershoot; g++)
        if (config.gate[g].enabled() && event.feature[g] < 0) result |= kHarmUndershoot;

    // Pulses that reach the span, in start order
    const std::vector<Pulse>& pulses = lane.pulses();
    auto begin = std::lower_bound(pulses.begin(), pulses.end(), double(first) - 1000.0,
                                  [](const Pulse& p, double start) { return p.start < start; });
    auto end = std::upper_bound(pulses.begin(), pulses.end(), double(last),
                                [](double start, const Pulse& p) { return start < p.start; });
    const std::vector<Pulse> near(begin, end);
    const Pulse* own = own_pulse(near, event.t);
    for (int64_t j = first; j <= last; j++) {
        double level = lane.level(j);
        for (const Pulse& p : near)
            if (pile_up(p, own) && p.amplitude >= kVisibleAmplitude) level += Lane::pulse_value(p, double(j));
        if (std::fabs(level - event.baseline / 64.0) > kLevelTolerance) {
            result |= kHarmLevel;
            break;
        }
    }
    return result;
}

// No other pulse starts near the event's windows
bool quiet(const Harness& h, const Event& event) {
    const ChannelConfig& config = h.model.channel(event.channel).config;
    const int last_end = config.last_gate_end();
    if (last_end == INT_MIN) return false;
    const double first = double(event.t + config.first_gate_start() - config.pu_pre - 8);
    const double last = double(event.t + last_end + kShiftSamples + kShiftGuard + 8);
    const std::vector<Pulse>& pulses = h.lanes[size_t(event.channel)].pulses();
    const Pulse* own = own_pulse(pulses, event.t);
    for (const Pulse& p : pulses)
        if (pile_up(p, own) && p.start >= first && p.start <= last) return false;
    return true;
}

struct HarmCount {
    int harmed = 0;
    int good = 0;
    int good_flagged = 0;
};

// Every harmed event is REJECT in its record, and a good event (unharmed and quiet) carries no reason
HarmCount check_harm(Harness& h, bool good_unflagged) {
    std::map<std::pair<int, uint64_t>, Record> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;

    HarmCount count;
    int missed = 0, model_missed = 0, neutron = 0;
    for (const Event& event : h.model.events()) {
        const auto found = by_event.find({event.channel, event.timestamp});
        if (found == by_event.end()) continue;
        const uint32_t* w = found->second.data();
        const int damage = harm(h, event);
        if (damage != 0) {
            count.harmed++;
            neutron += KP_REC_CLASS(w) == KP_CLASS_NEUTRON;
            if (event.reasons == 0 && model_missed++ < 10)
                std::printf("  channel %d t %lld harm 0x%x: no reason in the model either\n", event.channel,
                            (long long)event.t, damage);
            if (KP_REC_CLASS(w) != KP_CLASS_REJECT && missed++ < 10)
                std::printf("  channel %d t %lld harm 0x%x: class %u reasons 0x%03x, model reasons 0x%03x\n",
                            event.channel, (long long)event.t, damage, KP_REC_CLASS(w), KP_REC_REASONS(w),
                            event.reasons);
            h.bench.check_named("harm", KP_REC_CLASS(w) != KP_CLASS_NEUTRON,
                                "channel %d t %lld harmed (0x%x) but NEUTRON", event.channel, (long long)event.t,
                                damage);
        } else if (quiet(h, event)) {
            count.good++;
            if (KP_REC_REASONS(w) != 0 || event.reasons != 0) {
                count.good_flagged++;
                if (good_unflagged && count.good_flagged <= 10)
                    std::printf("  channel %d t %lld good event with reasons 0x%03x, model 0x%03x\n", event.channel,
                                (long long)event.t, KP_REC_REASONS(w), event.reasons);
            }
        }
    }
    h.bench.check_named("harm", missed == 0, "%d harmed events not REJECT, %d of them without a reason in the model",
                        missed, model_missed);
    if (good_unflagged)
        h.bench.check(count.good_flagged == 0, "%d of %d good events flagged", count.good_flagged, count.good);
    std::printf("harmed events %d (%d not REJECT, %d NEUTRON, %d without a reason in the model), good events %d of "
                "which %d flagged\n",
                count.harmed, missed, neutron, model_missed, count.good, count.good_flagged);
    return count;
}

// Undershoot after the pulse drives the late tail gates negative: NEG_TAIL, never NEUTRON
void fault_undershoot(Harness& h) {
    start(h);
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++) {
        const double at = base + 700.0 * c;
        h.lanes[c].add_pulse(make_pulse(at, 800, true));
        h.lanes[c].add_fault(Fault{Fault::kUndershoot, int64_t(at) + 25, int64_t(at) + 400, 0, 0, 0, 40.0 + 10 * c});
    }
    h.run(700 * kNumChannels + 1000);
    finish_checks(h);
    int negative = 0;
    for (const Event& event : h.model.events()) {
        negative += (event.reasons >> kNegativeTail) & 1;
        h.bench.check(event.cls != kNeutron, "model classed an undershoot event NEUTRON");
    }
    expect_corner(h, negative >= 4, "tail integrals driven negative");
}

uint32_t fault_word(int overrange_run_limit, int stuck_window) {
    return uint32_t(overrange_run_limit & 0xFF) | uint32_t(stuck_window & 0xFFFF) << 8;
}

void check_lane_status(Harness& h, int channel, const char* when) {
    const uint32_t mask = KP_LANE_STUCK_MASK | KP_LANE_OVR_FAULT | KP_LANE_GAP_SEEN;
    auto access = h.post(KP_CH_ADDR(channel, KP_CH_LANE_STATUS), 0, false);
    while (!access->done)
        h.cycle();
    // The read returns the status as it stood before its own edge
    const uint32_t seen = access->rdata & mask;
    const uint32_t want = h.model.channel(channel).lane_status(access->index - 1) & mask;
    h.bench.check(seen == want, "%s: channel %d CH_LANE_STATUS 0x%05x at edge %lld, model 0x%05x", when, channel, seen,
                  (long long)access->index, want);
}

void check_lane_fault_irq(Harness& h, bool expected, const char* when) {
    const bool seen = h.read(KP_IRQ_STATUS) & KP_IRQ_LANE_FAULT;
    h.bench.check(seen == expected, "%s: LANE_FAULT %s, expected %s", when, seen ? "set" : "clear",
                  expected ? "set" : "clear");
}

// Stuck bits found by the lane windows: by the range rule on a normal lane, and by the
// higher-order rule on a lane at -70 LSB whose bit 12 is stuck at 1 under 900 LSB pulses
void fault_stuck_bit(Harness& h) {
    constexpr int kWindow = 256;
    constexpr int kNegative = 3, kRange = 5, kClean = 7, kOff = 9;
    h.reset();
    h.lanes[kNegative] = Lane(named_seed("lane_negative", h.seed), -70, 3.0);
    start_with(h, [](int c, ChannelSetup& s) {
        if (c == kNegative || c == kRange || c == kClean) s.word[15] = fault_word(0, kWindow);
    });

    const int64_t base = h.model.index() + 400;
    const int64_t fault_start = base + 2000;
    const int64_t fault_end = base + 7000;
    h.lanes[kNegative].add_fault(Fault{Fault::kStuckBit, fault_start, fault_end, 12, 1, 0, 0});
    h.lanes[kRange].add_fault(Fault{Fault::kStuckBit, fault_start, fault_end, 3, 0, 0, 0});
    h.lanes[kOff].add_fault(Fault{Fault::kStuckBit, fault_start, fault_end, 3, 0, 0, 0});
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k < 10; k++) {
            const double at = double(base) + 700.0 * k + 23.0 * c + 0.37 * k;
            h.lanes[c].add_pulse(make_pulse(at, c == kNegative ? 900 : 1500, (k + c) & 1));
        }
    h.run(7400);
    for (int c : {kNegative, kRange, kClean, kOff})
        check_lane_status(h, c, "after the stuck window");
    check_lane_fault_irq(h, true, "stuck bits set");

    // Once the fault is gone a clear holds, and later pulses are clean
    for (int c : {kNegative, kRange})
        h.expect_write(KP_CH_ADDR(c, KP_CH_LANE_STATUS), KP_LANE_STUCK_MASK, false, "CH_LANE_STATUS clear");
    h.expect_write(KP_IRQ_STATUS, KP_IRQ_LANE_FAULT, false, "LANE_FAULT clear");
    h.run(3 * kWindow);
    for (int c : {kNegative, kRange})
        check_lane_status(h, c, "after the clear");
    check_lane_fault_irq(h, false, "stuck bits cleared");
    const double later = double(h.model.index()) + 200;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(later + 23.0 * c, c == kNegative ? 900 : 1500, c & 1));
    h.run(1200);

    // Windows restart where a plain commit is taken; polling shows where the first full window ends
    h.commit(false);
    const int64_t restart = h.model.index() + 50;
    h.lanes[kRange].add_fault(Fault{Fault::kStuckBit, restart, restart + 2000, 1, 0, 0, 0});
    while (h.model.index() < restart + 2 * kWindow + 100)
        check_lane_status(h, kRange, "polled after the commit");
    expect_corner(h, h.model.channel(kRange).lane_status(h.model.index()) & 2, "bit 1 seen stuck after the commit");
    finish_checks(h);

    // The design's records after the first window that saw bit 12 stuck
    const int64_t flagged = h.model.channel(kNegative).first_stuck_edge();
    expect_corner(h, flagged > fault_start && flagged <= fault_start + 2 * kWindow, "bit 12 seen stuck");
    expect_corner(h, h.model.channel(kRange).first_stuck_edge() > 0, "bit 3 seen stuck");
    expect_corner(h, h.model.channel(kClean).first_stuck_edge() < 0 && h.model.channel(kOff).first_stuck_edge() < 0,
                  "no stuck bit on the clean lane or with the window off");
    int stuck_records = 0;
    for (const auto& record : records_of(h, kNegative)) {
        const int64_t t = int64_t(KP_REC_TIMESTAMP(record.data()));
        if (t <= flagged || t > fault_end) continue;
        const bool stuck = KP_REC_REASONS(record.data()) & KP_REASON_STUCK;
        h.bench.check(stuck && KP_REC_CLASS(record.data()) == KP_CLASS_REJECT,
                      "channel %d event at %lld after the stuck window: class %u reasons 0x%03x", kNegative,
                      (long long)t, KP_REC_CLASS(record.data()), KP_REC_REASONS(record.data()));
        stuck_records += stuck;
    }
    for (const auto& record : h.received)
        if (KP_REC_REASONS(record.data()) & KP_REASON_STUCK)
            h.bench.check(KP_REC_CLASS(record.data()) != KP_CLASS_NEUTRON, "STUCK record classed NEUTRON");
    expect_corner(h, stuck_records >= 3, "records with STUCK after bit 12 stuck");
}

// Valid gaps of 1 to 100 samples before, inside and after each channel's event span
void fault_gap(Harness& h) {
    h.reset();
    start_with(h, [](int, ChannelSetup&) {});
    for (int c = 0; c < kNumChannels; c++)
        h.expect_write(KP_CH_ADDR(c, KP_CH_LANE_STATUS), KP_LANE_GAP_SEEN, false, "GAP_SEEN clear");
    h.run(20);
    for (int c = 0; c < kNumChannels; c++)
        check_lane_status(h, c, "after the GAP_SEEN clear");

    const int lengths[kNumChannels] = {1, 2, 3, 5, 8, 13, 20, 30, 50, 100, 1, 4, 16, 40, 64, 100};
    const int offsets[kNumChannels] = {-30, 0, 5, 40, 150, 195, -70, 120, 100, 230, 199, 200, -9, 60, 300, -120};
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++) {
        const double at = base + 700.0 * c;
        const int64_t first = int64_t(at) + offsets[c];
        h.lanes[c].add_pulse(make_pulse(at, 1500, c & 1));
        h.lanes[c].add_pulse(make_pulse(at + 350, 1200, !(c & 1)));
        h.lanes[c].add_fault(Fault{Fault::kValidGap, first, first + lengths[c] - 1, 0, 0, 0, 0});
    }
    h.run(700 * kNumChannels + 800);
    for (int c = 0; c < kNumChannels; c++)
        check_lane_status(h, c, "after the gaps");
    finish_checks(h);
    check_harm(h, false);

    int gap_events = 0, clean_events = 0;
    for (const Event& event : h.model.events()) {
        gap_events += (event.reasons >> kGap) & 1;
        clean_events += event.reasons == 0;
    }
    expect_corner(h, gap_events >= 8 && clean_events >= 8, "events with and without GAP");
}

// Over-range runs against OVR_RUN_LIMIT 20: at the limit, past it, split by a gap, and with the detector off
void fault_overrange_run(Harness& h) {
    constexpr int kLimit = 20;
    h.reset();
    start_with(h, [](int c, ChannelSetup& s) { s.word[15] = fault_word(c == 6 ? 0 : kLimit, 0); });

    const int64_t base = h.model.index() + 400;
    struct Run {
        int channel;
        int length;
        int gap_at;
    };
    const Run runs[] = {{0, 20, -1}, {1, 21, -1}, {2, 31, 15}, {3, 40, -1}, {4, 8, -1}, {6, 100, -1}};
    for (const Run& run : runs) {
        const int64_t first = base + 300 * run.channel;
        h.lanes[run.channel].add_fault(Fault{Fault::kOverrange, first, first + run.length - 1, 0, 0, 0, 0});
        if (run.gap_at >= 0)
            h.lanes[run.channel].add_fault(
                Fault{Fault::kValidGap, first + run.gap_at, first + run.gap_at, 0, 0, 0, 0});

        // A muon-like pulse under every run, so that some events carry OVERRANGE
        h.lanes[run.channel].add_pulse(make_pulse(double(first) + 2.4, 3000, false));
    }
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].add_pulse(make_pulse(double(base) + 2400 + 31.0 * c, 1500, c & 1));
    h.run(3400);
    uint32_t faulted = 0;
    for (int c = 0; c < 8; c++) {
        faulted |= ((h.model.channel(c).lane_status(h.model.index()) >> kLaneOverrangeBit) & 1) << c;
        check_lane_status(h, c, "after the over-range runs");
    }
    expect_corner(h, faulted == 0x0A, "OVR_FAULT on the runs of 21 and 40 samples only");
    check_lane_fault_irq(h, true, "over-range fault set");

    // Clearing every lane ends the level, so LANE_FAULT clears too
    for (int c = 0; c < kNumChannels; c++)
        h.expect_write(KP_CH_ADDR(c, KP_CH_LANE_STATUS), KP_LANE_OVR_FAULT | KP_LANE_GAP_SEEN, false,
                       "CH_LANE_STATUS clear");
    h.run(8);
    h.expect_write(KP_IRQ_STATUS, KP_IRQ_LANE_FAULT, false, "LANE_FAULT clear");
    h.run(8);
    check_lane_fault_irq(h, false, "over-range faults cleared");
    for (int c = 0; c < 8; c++)
        check_lane_status(h, c, "after the clear");
    finish_checks(h);

    int faults = 0, overrange_events = 0;
    for (int c = 0; c < kNumChannels; c++)
        faults += (h.model.channel(c).lane_status(h.model.index()) >> kLaneOverrangeBit) & 1;
    for (const Event& event : h.model.events())
        overrange_events += (event.reasons >> kOverrange) & 1;
    expect_corner(h, overrange_events >= 4, "events with OVERRANGE");
    expect_corner(h, faults == 0, "every OVR_FAULT cleared");
}

// Baseline ramps of +/-200 LSB, slow (0.01 LSB a sample) and fast (0.1 LSB a sample), with DRIFT_DIST
// 40 LSB and DRIFT_SLOPE 5 LSB; half the channels capture BL_REF as RUN rises
void fault_drift(Harness& h) {
    h.reset();
    start_with(h, [](int c, ChannelSetup& s) {
        s.word[12] = uint32_t(40 * 64) | uint32_t(5 * 64) << 16;
        if (c & 1) s.word[13] = 1u << 31;
    });

    const int64_t base = h.model.index() + 600;
    const double slopes[8] = {0.01, 0.01, -0.01, -0.01, 0.1, 0.1, -0.1, -0.1};
    for (int c = 0; c < 8; c++) {
        const int64_t length = int64_t(std::lround(200.0 / std::fabs(slopes[c])));
        h.lanes[c].add_fault(Fault{Fault::kRamp, base + 500, base + 500 + length, 0, 0, slopes[c], 0});
    }
    constexpr int kPulses = 32;
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k < kPulses; k++)
            h.lanes[c].add_pulse(make_pulse(double(base) + 700.0 * k + 29.0 * c + 0.41 * k, 1500, (k + c) & 1));
    h.run(700 * kPulses + 600);
    finish_checks(h);
    check_harm(h, false);

    int by_distance = 0, by_slope_only = 0, control = 0;
    for (const Event& event : h.model.events()) {
        if (event.channel >= 8) control += (event.reasons >> kDrift) & 1;
        by_distance += event.drift_distance;
        by_slope_only += event.drift_slope && !event.drift_distance;
    }
    for (const auto& record : h.received)
        if (KP_REC_REASONS(record.data()) & KP_REASON_DRIFT)
            h.bench.check(KP_REC_CLASS(record.data()) != KP_CLASS_NEUTRON, "DRIFT record classed NEUTRON");
    std::printf("DRIFT by distance %d, by slope alone %d\n", by_distance, by_slope_only);
    expect_corner(h, by_distance >= 8, "events beyond DRIFT_DIST");
    expect_corner(h, by_slope_only >= 2, "events flagged by the slope alone");
    expect_corner(h, control == 0, "no DRIFT on the channels without a ramp");
}

// A gamma with a 200-sample gate and a 200 LSB ramp at 0.1 LSB a sample from 20 samples after the
// trigger: the tail integrals look neutron-like, and only the post-gate SHIFT check rejects it
void fault_baseline_ramp_after_trigger(Harness& h) {
    h.reset();
    start_with(h, [](int, ChannelSetup& s) { s.word[14] = 5 * 64; });

    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++) {
        const double at = base + 700.0 * c;
        h.lanes[c].add_pulse(make_pulse(at, 1500, false));
        if (c < 8) {
            const int64_t first = int64_t(at) + 21;
            h.lanes[c].add_fault(Fault{Fault::kRamp, first, first + 2000, 0, 0, 0.1, 0});
        }
    }
    h.run(700 * kNumChannels + 1000);
    finish_checks(h);
    check_harm(h, false);

    int shifted = 0;
    for (const Event& event : h.model.events())
        if (event.channel < 8) shifted += (event.reasons >> kShift) & 1;
    expect_corner(h, shifted == 8, "SHIFT on every ramp channel in the model");
    for (int c = 0; c < 8; c++)
        for (const auto& record : records_of(h, c)) {
            h.bench.check(KP_REC_CLASS(record.data()) != KP_CLASS_NEUTRON, "channel %d ramp event classed NEUTRON",
                          c);
            h.bench.check(KP_REC_REASONS(record.data()) & KP_REASON_SHIFT, "channel %d ramp event without SHIFT", c);
        }
}

// Stuck windows of 256 samples on clean lanes whose window ends on the first sample of a 1500 LSB
// pulse (channels 0 to 7) or inside a muon's flat top (8 to 11): no bit is stuck, so neither
// CH_LANE_STATUS nor any record may show STUCK
void stuck_window_edges(Harness& h) {
    constexpr int kWindow = 256;
    h.reset();
    start_with(h, [](int c, ChannelSetup& s) {
        if (c < 12) s.word[15] = uint32_t(kWindow) << 8;
    });

    // A plain commit restarts every window at its take index j, so the first one ends at j + 255
    h.commit(false);
    int64_t window_end[kNumChannels] = {};
    for (int c = 0; c < 12; c++) {
        window_end[c] = h.model.channel(c).take_index() + kWindow - 1;
        if (c < 8)
            h.lanes[size_t(c)].add_pulse(make_pulse(double(window_end[c]) - 0.6, 1500, c & 1));
        else
            h.lanes[size_t(c)].add_muon(double(window_end[c]) - 20);
    }
    h.run(3 * kWindow + 600);
    for (int c = 0; c < kNumChannels; c++)
        check_lane_status(h, c, "after the windows");
    finish_checks(h);

    for (int c = 0; c < 12; c++) {
        const ChannelModel& channel = h.model.channel(c);
        const int32_t last = channel.conditioned_at(window_end[c]);
        if (c < 8)
            expect_corner(h, channel.over_threshold(window_end[c]) && !channel.over_threshold(window_end[c] - 1),
                          "the 256th sample of a window is a pulse's first over the arm threshold");
        else
            expect_corner(h, last >= 64 * 7000, "the 256th sample of a window is on a muon's flat top");
        h.bench.check(channel.first_stuck_edge() < 0, "channel %d: a window flagged a stuck bit at edge %lld", c,
                      (long long)channel.first_stuck_edge());
    }
    for (const Record& record : h.received)
        h.bench.check(!(KP_REC_REASONS(record.data()) & KP_REASON_STUCK), "channel %u record with STUCK",
                      KP_REC_CHANNEL(record.data()));
}

// Use case 2

// Muons held at full scale for 40 samples on channels 0 to 7 among ordinary pulses, at the
// use-case settings: every muon event OVERRANGE, and the isolated pulses around them clean
void fault_muon(Harness& h) {
    h.reset();
    start_use_case(h);
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++)
        for (int k = 0; k < 6; k++) {
            const double at = base + 900.0 * k + 37.0 * c + 0.29 * k;
            if (c < 8)
                h.lanes[size_t(c)].add_muon(at);
            else
                h.lanes[size_t(c)].add_pulse(make_pulse(at, 1500, (k + c) & 1));
            h.lanes[size_t(c)].add_pulse(make_pulse(at + 450, 300 + 400 * k, (k + c) & 1));
        }
    h.run(900 * 6 + 37 * kNumChannels + 800);
    finish_checks(h);
    check_harm(h, true);

    int muons = 0;
    for (const Event& event : h.model.events())
        if (event.channel < 8 && event.feature[5] > 64 * 5000) {
            muons++;
            h.bench.check(event.reasons & (1u << kOverrange), "channel %d muon at %lld without OVERRANGE",
                          event.channel, (long long)event.t);
        }
    expect_corner(h, muons == 48, "a trigger on every muon");
}

// A stuck bit that appears between two events at 1 Mcps, under small (60 to 200 LSB) and large (1000
// to 3000 LSB) pulses: bit 2 at 0 on channels 0 to 3, bit 5 at 1 on 4 to 7, bit 9 at 0 on 8 to 11
void fault_stuck_rate(Harness& h) {
    constexpr int64_t kCycles = 60000;
    h.reset();
    start_use_case(h);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++) {
        Lane& lane = h.lanes[size_t(c)];
        lane.poisson(1.0 / 1000, first, first + kCycles, 0.4, 60, 200);
        lane.poisson(1.0 / 1000, first, first + kCycles, 0.4, 1000, 3000);
        if (c >= 12) continue;

        // The bit sticks in the first wide gap between pulses after a third of the run
        const std::vector<Pulse>& pulses = lane.pulses();
        int64_t at = first + kCycles / 3;
        for (size_t i = 1; i < pulses.size(); i++)
            if (pulses[i - 1].start > double(at) && pulses[i].start - pulses[i - 1].start > 700) {
                at = int64_t(pulses[i - 1].start) + 330;
                break;
            }
        const int bit = c < 4 ? 2 : (c < 8 ? 5 : 9);
        lane.add_fault(Fault{Fault::kStuckBit, at, first + kCycles + 1000, bit, c >= 4 && c < 8, 0, 0});
    }
    h.run(uint64_t(kCycles) + 500);
    finish_checks(h);
    const HarmCount count = check_harm(h, false);

    int stuck = 0, before_window = 0;
    for (const Event& event : h.model.events()) {
        if (!(event.reasons & (1u << kStuck))) continue;
        stuck++;
        const int64_t window = h.model.channel(event.channel).first_stuck_edge();
        before_window += window < 0 || event.trigger_edge < window;
    }
    std::printf("STUCK events %d, %d of them before a window flagged the bit\n", stuck, before_window);
    expect_corner(h, count.harmed >= 40, "events changed by a stuck bit");
    expect_corner(h, before_window >= 12, "STUCK events before the first window flagged the bit");
}

// A second pulse swept across the tail gates, 13 to 199 samples after the first, over 64 events
void fault_pileup_tail(Harness& h) {
    h.reset();
    start_use_case(h);
    add_tail_pairs(h, double(h.model.index()) + 400, false);
    h.run(4000 + 61 * kNumChannels + 800);
    finish_checks(h);
    const HarmCount count = check_harm(h, true);

    int inside = 0;
    for (const Event& event : h.model.events())
        inside += (event.reasons >> kPileupIn) & 1;
    expect_corner(h, count.harmed == 64, "every pair harms its event");
    expect_corner(h, inside == 64, "PU_IN on every pair in the model");
}

// Poisson pulses at 1 Mcps with 3 LSB noise at the use-case settings and no fault: pile-up is flagged,
// and no event without another pulse near its windows carries a reason
void clean_use_case(Harness& h) {
    h.reset();
    start_use_case(h);
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, first + 60000, 0.4, 300, 3000);
    h.run(60500);
    finish_checks(h);
    const HarmCount count = check_harm(h, true);
    expect_corner(h, count.good >= 500, "good events");
    expect_corner(h, count.harmed >= 100, "piled-up events");
}

// A baseline ramp that starts inside the tail of a chosen pulse, with or without a second pulse there
struct RampCase {
    int channel;
    double pulse;
    double slope;
    bool second;
};

// Ramps of +/-200 and +/-40 LSB over 400 samples, 10 to 60 samples after a pulse on channels 12 to 15, each
// undone 1,500 samples later; on channels 12 and 13 a second pulse starts in the tail gate from RECOVER_MIN on
std::vector<RampCase> ramps_after_trigger(Harness& h, int64_t first, int64_t last, const RecoverySettings& settings) {
    constexpr int64_t kLength = 400;
    constexpr double kSlopes[4] = {0.5, 0.1, -0.5, -0.1};
    std::mt19937_64 random(named_seed("ramps", h.seed));
    auto uniform = [&random](double low, double high) {
        return low + (high - low) * double(random() >> 11) / double(uint64_t(1) << 53);
    };
    std::vector<RampCase> cases;
    for (int c = 12; c < kNumChannels; c++) {
        Lane& lane = h.lanes[size_t(c)];
        const std::vector<Pulse> poisson = lane.pulses();
        int k = 0;
        for (int64_t at = first + 1000 + 250 * (c - 12); at < last - 4000; at += 5000 + int64_t(uniform(0, 2000))) {
            const auto pulse = std::lower_bound(poisson.begin(), poisson.end(), double(at),
                                                [](const Pulse& p, double start) { return p.start < start; });
            if (pulse == poisson.end()) break;
            const double slope = kSlopes[k++ % 4];
            const int64_t ramp = int64_t(pulse->start) + int64_t(uniform(10, 60));
            lane.add_fault(Fault{Fault::kRamp, ramp, ramp + kLength, 0, 0, slope, 0});
            lane.add_fault(Fault{Fault::kRamp, ramp + kLength + 1500, ramp + 2 * kLength + 1500, 0, 0, -slope, 0});
            const bool second = c < 14;
            if (second)
                lane.add_pulse(make_pulse(pulse->start + uniform(settings.recover_min, 199), uniform(300, 3000),
                                          uniform(0, 1) < 0.4));
            cases.push_back(RampCase{c, pulse->start, slope, second});
        }
    }
    return cases;
}

// Recovery in use case 2: every event with a PU_IN edge is REJECT or RECOVERED, and none whose cut falls
// before RECOVER_MIN is classified, by the model's edge and by where the stimulus put the pulses; a ramp
// after the trigger is counted by outcome
void check_recovery(Harness& h, const RecoverySettings& settings, const std::vector<RampCase>& ramps) {
    std::map<std::pair<int, uint64_t>, Record> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;

    int edges = 0, recovered = 0, too_early = 0, placed = 0, placed_early = 0, errors = 0;
    std::map<std::pair<double, bool>, std::array<int, 5>> ramp_count;
    for (const Event& event : h.model.events()) {
        const auto found = by_event.find({event.channel, event.timestamp});
        if (found == by_event.end()) continue;
        const uint32_t* w = found->second.data();
        const bool reject = KP_REC_CLASS(w) == KP_CLASS_REJECT;
        const bool rescued = KP_REC_RECOVERED(w);
        const ChannelConfig& config = h.model.channel(event.channel).config;
        const int last_end = config.last_gate_end();
        if (last_end == INT_MIN) continue;

        // By the model's edge
        if (event.recovery.verdict != kNoPileupEdge) {
            edges++;
            recovered += rescued;
            if (!reject && !rescued && errors++ < 10)
                std::printf("  channel %d t %lld: PU_IN edge at %lld, class %u without RECOVERED\n", event.channel,
                            (long long)event.t, (long long)event.recovery.edge, KP_REC_CLASS(w));
        }
        if (event.recovery.verdict == kCutTooEarly) {
            too_early++;
            h.bench.check(reject, "channel %d t %lld: cut %lld before RECOVER_MIN, class %u", event.channel,
                          (long long)event.t, (long long)event.recovery.cut, KP_REC_CLASS(w));
        }

        // By the stimulus: the first other pulse of the span, on a lane with no other fault there, that starts
        // in the tail gate and stands clear of the pile-up threshold gives an edge by its second sample
        const Lane& lane = h.lanes[size_t(event.channel)];
        const int64_t span_first = event.t + config.first_gate_start();
        const int64_t span_last = event.t + last_end;
        bool faulted = lane.altered(span_first, span_last);
        for (const Fault& f : lane.faults())
            faulted |= f.kind != Fault::kRamp && f.kind != Fault::kUndershoot && f.last >= span_first &&
                       f.first <= span_last;
        const std::vector<Pulse>& pulses = lane.pulses();
        const Pulse* own = own_pulse(pulses, event.t);
        const Pulse* other = nullptr;
        for (auto p = std::lower_bound(pulses.begin(), pulses.end(), double(event.t) - 8,
                                       [](const Pulse& q, double start) { return q.start < start; });
             p != pulses.end() && p->start <= double(span_last); ++p)
            if (pile_up(*p, own) && p->amplitude >= kVisibleAmplitude) {
                other = &*p;
                break;
            }
        if (!faulted && own != nullptr && other != nullptr && other->amplitude >= 300 &&
            other->start >= double(event.t + 13) && other->start <= double(span_last - 2)) {
            placed++;
            h.bench.check(reject || rescued, "channel %d t %lld: pulse at %.2f in the tail gate, class %u", event.channel,
                          (long long)event.t, other->start, KP_REC_CLASS(w));
            if (int64_t(std::ceil(other->start)) + 1 - settings.cut_back < event.t + settings.recover_min) {
                placed_early++;
                h.bench.check(reject, "channel %d t %lld: pulse at %.2f cuts before RECOVER_MIN, class %u",
                              event.channel, (long long)event.t, other->start, KP_REC_CLASS(w));
            }
        }

        // Ramps after the trigger
        for (const RampCase& ramp : ramps)
            if (ramp.channel == event.channel && own != nullptr && own->start == ramp.pulse) {
                std::array<int, 5>& count = ramp_count[{ramp.slope, ramp.second}];
                const bool harmed = harm(h, event) != 0;
                count[0]++;
                count[1] += harmed;
                count[2] += rescued;
                count[3] += harmed && !reject;
                count[4] += KP_REC_CLASS(w) == KP_CLASS_NEUTRON;
            }
    }
    h.bench.check(errors == 0, "%d events with a PU_IN edge neither REJECT nor RECOVERED", errors);
    std::printf("PU_IN edges %d, recovered %d, cut before RECOVER_MIN %d; pulses placed in the tail gate %d, %d of them "
                "cutting before RECOVER_MIN\n",
                edges, recovered, too_early, placed, placed_early);
    int ramp_harmed[2] = {};
    for (const auto& [key, count] : ramp_count) {
        std::printf("ramp of %+.1f LSB a sample after the trigger, %s second pulse: %d events, %d harmed, %d "
                    "recovered, %d harmed and not REJECT, %d NEUTRON\n",
                    key.first, key.second ? "with a" : "no", count[0], count[1], count[2], count[3], count[4]);
        ramp_harmed[key.second] += count[1];
    }
    expect_corner(h, recovered >= 100 && too_early >= 10 && placed_early >= 10,
                  "recovered events, and cuts before RECOVER_MIN");
    expect_corner(h, ramp_harmed[0] >= 10 && ramp_harmed[1] >= 10,
                  "ramps after the trigger harming events with and without a second pulse");
}

// Use case 2 acceptance: the six faults mixed into Poisson pulses at 1 Mcps on every channel. With recovery,
// ramps after the trigger are added on the channels that have no fault of their own. With the fit, the
// use-case table takes the residual tree over a window from 0 to 127.
void use_case_faults(Harness& h, int64_t cycles, bool recover = false, bool fit = false) {
    const RecoverySettings settings;
    const ForestBank fit_forest = use_case_fit_forest(kUseCaseFitStart, kUseCaseFitLength);
    h.reset();
    start_use_case(h, 16384, recover ? &settings : nullptr);
    if (fit) swap_to_fit_bank(h, fit_forest, use_case_fit(kUseCaseFitStart, kUseCaseFitLength));
    const int64_t first = h.model.index() + 300;
    const int64_t last = first + cycles;
    std::mt19937_64 random(named_seed("faults", h.seed));
    auto uniform = [&random](double low, double high) {
        return low + (high - low) * double(random() >> 11) / double(uint64_t(1) << 53);
    };
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, last, 0.4, 300, 3000);

    for (int64_t at = first + 1000; at < last - 1000; at += 2000 + int64_t(uniform(0, 2000))) {
        // Muons, valid gaps and undershoot
        h.lanes[0].add_muon(double(at) + uniform(0, 1));
        h.lanes[1].add_muon(double(at) + uniform(500, 900));
        for (int c : {4, 5}) {
            const int64_t gap = at + int64_t(uniform(0, 1500));
            h.lanes[size_t(c)].add_fault(Fault{Fault::kValidGap, gap, gap + int64_t(uniform(1, 101)) - 1, 0, 0, 0, 0});
        }
        for (int c : {8, 9}) {
            const double pulse = double(at) + uniform(0, 1500);
            h.lanes[size_t(c)].add_pulse(make_pulse(pulse, 800, true));
            h.lanes[size_t(c)].add_fault(Fault{Fault::kUndershoot, int64_t(pulse) + 25, int64_t(pulse) + 400, 0, 0, 0,
                                               uniform(40, 200)});
        }

        // Pile-up inside the tail gate of a pulse
        for (int c : {10, 11}) {
            const double pulse = double(at) + uniform(0, 1500);
            h.lanes[size_t(c)].add_pulse(make_pulse(pulse, uniform(800, 2500), c & 1));
            h.lanes[size_t(c)].add_pulse(make_pulse(pulse + uniform(13, 199), uniform(300, 2000), false));
        }
    }

    // Stuck bits from a third of the run, ramps of +/-200 LSB from a half
    h.lanes[2].add_fault(Fault{Fault::kStuckBit, first + cycles / 3, last + 1000, 3, 0, 0, 0});
    h.lanes[3].add_fault(Fault{Fault::kStuckBit, first + cycles / 3 + 777, last + 1000, 6, 1, 0, 0});
    h.lanes[6].add_fault(Fault{Fault::kRamp, first + cycles / 2, first + cycles / 2 + 2000, 0, 0, 0.1, 0});
    h.lanes[7].add_fault(Fault{Fault::kRamp, first + cycles / 2, first + cycles / 2 + 20000, 0, 0, -0.01, 0});
    const std::vector<RampCase> ramps = recover ? ramps_after_trigger(h, first, last, settings) : std::vector<RampCase>();

    h.run(uint64_t(cycles) + 500);
    if (fit)
        finish_fit_checks(h);
    else
        finish_checks(h);
    const HarmCount count = check_harm(h, false);
    check_reason_counts(h);
    if (recover) check_recovery(h, settings, ramps);
    if (fit) {
        int residual = 0, harmed = 0, only = 0;
        size_t good = 0;
        std::vector<double> shares;
        const int32_t floor = residual_cut(kUseCaseFitStart, kUseCaseFitLength).floor;
        for (const Event& event : h.model.events()) {
            const int32_t energy = event.feature[KP_FEAT_FIT_ENERGY];
            const int32_t left = event.feature[KP_FEAT_FIT_RESIDUAL];
            const double share = energy > 0 ? double(left) / energy : 0;
            const int damage = harm(h, event);
            if (damage == 0 && quiet(h, event)) {
                good++;
                if (energy > 0 && left >= floor) shares.push_back(share);
            }
            if (damage != 0 && event.cls != kReject)
                std::printf("  channel %d t %lld harmed (0x%x) and class %d: FIT_RESIDUAL %d, FIT_ENERGY %d, %.2f "
                            "%% of it\n",
                            event.channel, (long long)event.t, damage, event.cls, left, energy, 100 * share);
            if (!residual_rejects(event, fit_forest, 7)) continue;
            residual++;
            harmed += damage != 0;
            only += event.reasons == KP_REASON_FOREST;
            if (damage != 0 && event.reasons == KP_REASON_FOREST)
                std::printf("  channel %d t %lld harmed (0x%x) and rejected by the residual tree alone: FIT_RESIDUAL "
                            "%d, FIT_ENERGY %d, %.2f %% of it\n",
                            event.channel, (long long)event.t, damage, left, energy, 100 * share);
        }
        std::printf("residual tree rejects %d events, %d of them harmed, %d with no other reason; largest residual "
                    "share of a good event %.2f %%\n",
                    residual, harmed, only,
                    shares.empty() ? 0.0 : 100 * *std::max_element(shares.begin(), shares.end()));
        print_residual_shares("good events", shares, good);
        expect_corner(h, only > 0, "events that only the residual tree rejects");
    }

    uint64_t reasons[12] = {};
    for (const Event& event : h.model.events())
        for (int bit = 0; bit < 12; bit++)
            reasons[bit] += (event.reasons >> bit) & 1;
    std::printf("reasons in the model:");
    for (int bit = 0; bit < 12; bit++)
        std::printf(" %llu", (unsigned long long)reasons[bit]);
    std::printf("\n");
    for (int bit : {kStuck, kGap, kOverrange, kDrift, kNegativeTail, kPileupIn, kShift})
        expect_corner(h, reasons[bit] > 0, "every fault reason in the run");
    expect_corner(h, count.harmed >= 200, "harmed events");
}

// Stuck bits across the weights that pulses reach

struct StuckCase {
    int bit;
    int value;
    double large_low;
    double large_high;
};

// Channel c has case c, with the lane offset 100 + 7c; channels 12 to 15 stay clean. Bits 11 and 12
// need pulses past 2,048 and 4,096 LSB to move, so their large pulses are larger.
constexpr int kStuckCases = 12;
const StuckCase kStuckSweep[kStuckCases] = {
    {2, 0, 1000, 3000},  {2, 1, 1000, 3000},  {5, 0, 1000, 3000},   {5, 1, 1000, 3000},
    {7, 0, 1000, 3000},  {7, 1, 1000, 3000},  {9, 0, 1000, 3000},   {9, 1, 1000, 3000},
    {11, 0, 4000, 12000}, {11, 1, 4000, 12000}, {12, 0, 4000, 12000}, {12, 1, 4000, 12000}};

// A stuck bit harms an event when it changed some samples of the span and not others, so that the
// pulse is clipped or shifted in part. When it changed every sample, the event is shifted as a
// whole, which harms it only while the baseline has not followed the shift.
bool stuck_harms(const Harness& h, const Event& event, const StuckCase& fault) {
    const ChannelConfig& config = h.model.channel(event.channel).config;
    if (config.last_gate_end() == INT_MIN) return false;
    const int64_t first = event.t + config.first_gate_start();
    const int64_t last = event.t + config.last_gate_end();
    const Lane& lane = h.lanes[size_t(event.channel)];
    const int64_t changed = lane.altered_count(first, last);
    if (changed == 0) return false;
    if (changed < last - first + 1) return true;
    const double shift = fault.value ? double(1 << fault.bit) : -double(1 << fault.bit);
    return std::fabs(event.baseline / 64.0 - (lane.level(first) + shift)) > kLevelTolerance;
}

// Noise-free peak of the event's own pulse above the lane offset, 0 when it has none
double own_peak(const Harness& h, const Event& event) {
    const Pulse* own = own_pulse(h.lanes[size_t(event.channel)].pulses(), event.t);
    if (own == nullptr) return 0;
    double peak = 0;
    for (int k = 0; k < 16; k++)
        peak = std::max(peak, Lane::pulse_value(*own, std::ceil(own->start) + k));
    return peak;
}

// A bit of each weight from 2 to 12 sticks at 0 on one channel and at 1 on another, each in the
// first wide gap between two events after a third of the run, under Poisson pulses at 1 Mcps of
// 60 to 200 LSB and of a large band. Every harmed event must be REJECT, never NEUTRON, and STUCK
// unless another close-time reason or SHIFT rejects it. A STUCK flag on a clean channel, or before
// the fault, is an error unless the event also has PU_IN. An intermittent bit instead sticks and
// comes free every 500 to 3,000 samples from a third of the run on, wherever the pulses are.
void fault_stuck_sweep(Harness& h, bool intermittent) {
    constexpr int64_t kCycles = 60000;
    h.reset();
    start_use_case(h);
    const int64_t first = h.model.index() + 300;
    const int64_t fault_end = first + kCycles + 1000;
    int64_t fault_at[kNumChannels] = {};
    std::vector<int64_t> edges[kNumChannels];
    std::mt19937_64 random(named_seed("loose", h.seed));
    auto length = [&random]() { return 500 + int64_t(random() % 2501); };
    for (int c = 0; c < kNumChannels; c++) {
        Lane& lane = h.lanes[size_t(c)];
        const bool faulted = c < kStuckCases;
        lane.poisson(1.0 / 1000, first, first + kCycles, 0.4, 60, 200);
        lane.poisson(1.0 / 1000, first, first + kCycles, 0.4, faulted ? kStuckSweep[c].large_low : 1000,
                     faulted ? kStuckSweep[c].large_high : 3000);
        fault_at[c] = INT64_MAX;
        if (!faulted) continue;

        const std::vector<Pulse>& pulses = lane.pulses();
        fault_at[c] = first + kCycles / 3;
        for (size_t i = 1; i < pulses.size() && !intermittent; i++)
            if (pulses[i - 1].start > double(fault_at[c]) && pulses[i].start - pulses[i - 1].start > 700) {
                fault_at[c] = int64_t(pulses[i - 1].start) + 330;
                break;
            }
        const StuckCase& sweep = kStuckSweep[c];
        if (!intermittent) {
            lane.add_fault(Fault{Fault::kStuckBit, fault_at[c], fault_end, sweep.bit, sweep.value, 0, 0});
            continue;
        }
        for (int64_t at = fault_at[c]; at < fault_end;) {
            const int64_t last = std::min(fault_end, at + length());
            lane.add_fault(Fault{Fault::kStuckBit, at, last, sweep.bit, sweep.value, 0, 0});
            edges[c].push_back(at);
            edges[c].push_back(last + 1);
            at = last + 1 + length();
        }
    }
    h.run(uint64_t(kCycles) + 500);
    finish_checks(h);

    std::map<std::pair<int, uint64_t>, Record> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;

    int harmed[kNumChannels] = {}, harmed_small[kNumChannels] = {}, unflagged[kNumChannels] = {};
    int model_unflagged[kNumChannels] = {}, otherwise_rejected[kNumChannels] = {};
    int harmed_total = 0, must_be_stuck = 0, missed = 0, model_missed = 0;
    int later_clean = 0, later_clean_stuck = 0, later_clean_neutron = 0;
    int good = 0, good_flagged = 0;
    bool low_peak_bit9 = false;
    int straddled = 0;
    for (const Event& event : h.model.events()) {
        const auto found = by_event.find({event.channel, event.timestamp});
        if (found == by_event.end()) continue;
        const uint32_t* w = found->second.data();
        const uint32_t reasons = KP_REC_REASONS(w);
        const int c = event.channel;
        const ChannelConfig& config = h.model.channel(c).config;
        const int64_t span_first = event.t + config.first_gate_start();
        const int64_t span_last = event.t + config.last_gate_end();
        const bool after = c < kStuckCases && span_last >= fault_at[c];

        // The bit comes free in the drain, after the last pulse. Events that meet it there are not judged.
        if (after && span_last >= fault_end) continue;

        // Nothing open when the bit sticks
        h.bench.check(intermittent || !after || event.arm >= fault_at[c],
                      "channel %d event armed at %lld still open when the bit stuck at %lld", c, (long long)event.arm,
                      (long long)fault_at[c]);

        if (after && stuck_harms(h, event, kStuckSweep[c])) {
            harmed[c]++;
            harmed_total++;
            for (int64_t edge : edges[c])
                straddled += edge > span_first && edge <= span_last;
            const double peak = own_peak(h, event);
            if (peak > 0 && peak < 200) harmed_small[c]++;
            if (kStuckSweep[c].bit == 9 && kStuckSweep[c].value == 0 && peak > 0 &&
                peak + h.lanes[size_t(c)].offset() < 1024)
                low_peak_bit9 = true;
            h.bench.check(KP_REC_CLASS(w) == KP_CLASS_REJECT, "channel %d t %lld harmed by bit %d at %d: class %u",
                          c, (long long)event.t, kStuckSweep[c].bit, kStuckSweep[c].value, KP_REC_CLASS(w));

            // STUCK is owed unless another reason already rejects the event. SHIFT counts too: it
            // catches a bit that sticks in the last samples of the span or steps the level by its
            // weight, and the event is then rejected and counted by reason all the same.
            const bool stuck = reasons & KP_REASON_STUCK;
            unflagged[c] += !stuck;
            model_unflagged[c] += !(event.reasons & (1u << kStuck));
            if (reasons & (kCancelReasons | 1u << kShift) & ~KP_REASON_STUCK) {
                otherwise_rejected[c] += !stuck;
                continue;
            }
            must_be_stuck++;
            if (!stuck && missed++ < 10)
                std::printf("  channel %d t %lld bit %d at %d, peak %.0f LSB: class %u reasons 0x%03x, model 0x%03x\n",
                            c, (long long)event.t, kStuckSweep[c].bit, kStuckSweep[c].value, peak, KP_REC_CLASS(w),
                            reasons, event.reasons);
            model_missed += !(event.reasons & (1u << kStuck));
            continue;
        }

        // A fault that changed no sample of the span leaves the event sound, and a STUCK flag on it
        // is allowed once the fault has shown on the lane
        if (after && h.lanes[size_t(c)].altered(fault_at[c], span_first)) {
            later_clean++;
            later_clean_stuck += (reasons & KP_REASON_STUCK) != 0;
            later_clean_neutron += KP_REC_CLASS(w) == KP_CLASS_NEUTRON;
            continue;
        }
        // The span rules for a bit that changes inside the span can take a second pulse for one: a pulse
        // that starts in the span, or the tail of an earlier one under the span's first samples. So STUCK
        // is allowed beside PU_IN or PU_PRE, and where another pulse starts in the span.
        const std::vector<Pulse>& pulses = h.lanes[size_t(c)].pulses();
        const Pulse* own = own_pulse(pulses, event.t);
        const bool second_pulse = std::any_of(pulses.begin(), pulses.end(), [&](const Pulse& p) {
            return pile_up(p, own) && p.start > double(span_first - 1) && p.start <= double(span_last);
        });
        const bool pileup = (reasons & (KP_REASON_PU_IN | KP_REASON_PU_PRE)) != 0 || second_pulse;
        h.bench.check(!(reasons & KP_REASON_STUCK) || pileup,
                      "channel %d t %lld: STUCK with no stuck bit (reasons 0x%03x)", c, (long long)event.t, reasons);
        if (harm(h, event) == 0 && quiet(h, event)) {
            good++;
            if (reasons != 0 && good_flagged++ < 10)
                std::printf("  channel %d t %lld good event with reasons 0x%03x, peak %.0f LSB\n", c,
                            (long long)event.t, reasons, own_peak(h, event));
        }
    }
    h.bench.check(missed == 0, "%d harmed events with no other reason lack STUCK, %d in the model", missed,
                  model_missed);
    std::printf("harmed events %d; after the fault %d sound events, %d of them STUCK and %d NEUTRON; good events %d, "
                "%d flagged\n",
                harmed_total, later_clean, later_clean_stuck, later_clean_neutron, good, good_flagged);

    const std::array<uint32_t, 12> counted = check_reason_counts(h);
    size_t stuck_records = 0;
    for (const Record& record : h.received)
        stuck_records += (KP_REC_REASONS(record.data()) & KP_REASON_STUCK) != 0;
    h.bench.check(counted[kStuck] == stuck_records, "REASON_STUCK %u for %zu STUCK records", counted[kStuck],
                  stuck_records);
    h.bench.check(counted[kStuck] >= uint32_t(must_be_stuck), "REASON_STUCK %u under the %d harmed events that owe it",
                  counted[kStuck], must_be_stuck);

    for (int c = 0; c < kStuckCases; c++) {
        std::printf("channel %2d bit %2d at %d: %d harmed, %d under small pulses, %d without STUCK (%d in the model), "
                    "%d of them rejected by another reason\n",
                    c, kStuckSweep[c].bit, kStuckSweep[c].value, harmed[c], harmed_small[c], unflagged[c],
                    model_unflagged[c], otherwise_rejected[c]);
        expect_corner(h, h.lanes[size_t(c)].altered(fault_at[c], fault_at[c] + 1000000), "the stuck bit showed");
        expect_corner(h, harmed[c] >= 2, "events harmed on every faulted channel");
        if (kStuckSweep[c].bit <= 5) expect_corner(h, harmed_small[c] >= 1, "small pulses harmed by bits 2 and 5");
    }
    expect_corner(h, low_peak_bit9, "bit 9 at 0 harms a pulse that peaks below 1,024 LSB");
    if (intermittent) {
        std::printf("harmed events with the bit sticking or coming free inside the span: %d\n", straddled);
        expect_corner(h, straddled >= 20, "an intermittent bit changing inside harmed spans");
    }
    expect_corner(h, good >= 100, "good events");
}

}  // namespace

// Steps of use case 2 that other files share

namespace kp {

// Use-case settings on every channel, then the run
void start_use_case(Harness& h, uint32_t ring_bytes, const RecoverySettings* recovery, const ForestBank& forest) {
    start_with(
        h,
        [&h, recovery](int c, ChannelSetup& s) {
            s = use_case_channel(h.lanes[size_t(c)].offset());
            if (recovery != nullptr) set_recovery(s, *recovery);
        },
        ring_bytes, forest);
}

// Eight trees, each a peak band and then tail1 against total with leaves of +1 and -1
ForestBank band_forest() {
    ForestBank bank{};
    bank.trees = kNumTrees;
    bank.neutron_thr = 4;
    bank.gamma_thr = -4;
    for (int i = 0; i < kNumTrees; i++) {
        bank.node[i][0] = node_threshold(5, 64 * (100 + 10 * i), child_node(1), child_leaf(0));
        bank.node[i][1] = node_ratio(2, 0, uint16_t(200 + 3 * i), 100, child_leaf(1), child_leaf(-1));
    }
    return bank;
}

// Pulses that fall faster than the harness's own: a gamma of 94% over 5 samples and 6% over 40, rising over
// 0.8, and a neutron with 25% over 40
Pulse fast_pulse(double start, double amplitude, bool neutron) {
    Pulse pulse;
    pulse.start = start;
    pulse.amplitude = amplitude;
    pulse.shape = PulseShape{0.8, 5.0, 40.0, neutron ? 0.25 : 0.06};
    pulse.neutron = neutron;
    return pulse;
}

// A copy of the model runs ahead on the lanes, which is exact because the harness's ring polling touches no
// channel. Each index goes to `each` once the copy has taken it.
BlockModel run_ahead(const Harness& h, std::vector<Lane>& lanes, int64_t until,
                     const std::function<void(int64_t, const BlockModel&, const LaneSample*)>& each) {
    BlockModel model = h.model;
    LaneSample samples[kNumChannels];
    while (model.index() < until) {
        const int64_t n = model.index();
        for (int c = 0; c < kNumChannels; c++)
            samples[c] = lanes[size_t(c)].sample(n);
        model.step(samples);
        each(n, model, samples);
    }
    return model;
}

std::array<int64_t, kNumChannels> triggers_ahead(const Harness& h, std::vector<Lane> lanes, int64_t until) {
    std::array<int64_t, kNumChannels> t;
    int64_t before[kNumChannels];
    for (int c = 0; c < kNumChannels; c++) {
        t[size_t(c)] = -1;
        before[c] = h.model.channel(c).last_trigger_edge;
    }
    run_ahead(h, lanes, until, [&t, &before](int64_t, const BlockModel& model, const LaneSample*) {
        for (int c = 0; c < kNumChannels; c++)
            if (t[size_t(c)] < 0 && model.channel(c).last_trigger_edge != before[c])
                t[size_t(c)] = model.channel(c).last_trigger_edge - 1;
    });
    return t;
}

// A harmed event must be REJECT with a reason, so never NEUTRON
void judge_harmed(Harness& h, const Event& event, const uint32_t* w, bool gamma_pulse, const char* what,
                  Outcomes& out) {
    const unsigned cls = KP_REC_CLASS(w);
    const uint32_t reasons = KP_REC_REASONS(w);
    out.harmed++;
    out.by_class[cls]++;
    out.gamma_neutron += cls == KP_CLASS_NEUTRON && gamma_pulse;
    if (cls == KP_CLASS_REJECT)
        for (int bit = 0; bit < 12; bit++)
            out.by_reason[bit] += (reasons >> bit) & 1;
    h.bench.check_named("harm", cls == KP_CLASS_REJECT && reasons != 0,
                        "channel %d t %lld %s: class %u reasons 0x%03x PU_POST %u SHIFT 0x%04x TOTAL %d, %s pulse",
                        event.channel, (long long)event.t, what, cls, reasons, KP_REC_PU_POST(w),
                        KP_REC_SHIFT(w) & 0xFFFF, KP_REC_TOTAL(w), gamma_pulse ? "gamma" : "no gamma");
}

void print_outcomes(const char* what, const Outcomes& out) {
    static const char* const kNames[12] = {"STUCK",  "GAP",   "OVERRANGE", "DRIFT",  "NONPOS", "NEG_TAIL",
                                           "PU_PRE", "PU_IN", "SHIFT",     "FOREST", "TABLE",  "PADDLE"};
    std::printf("%s: %d harmed, REJECT %d, NEUTRON %d (%d of them gamma pulses), GAMMA %d, AMBIGUOUS %d\n", what,
                out.harmed, out.by_class[KP_CLASS_REJECT], out.by_class[KP_CLASS_NEUTRON], out.gamma_neutron,
                out.by_class[KP_CLASS_GAMMA], out.by_class[KP_CLASS_AMBIGUOUS]);
    std::printf("%s: REJECT by reason", what);
    for (int bit = 0; bit < 12; bit++)
        if (out.by_reason[bit] != 0) std::printf(" %s %d", kNames[bit], out.by_reason[bit]);
    std::printf("\n");
}

std::map<std::pair<int, uint64_t>, Record> records_by_event(const Harness& h) {
    std::map<std::pair<int, uint64_t>, Record> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record;
    return by_event;
}

}  // namespace kp

namespace {

// Use case 2: ramps that start after the trigger, and bits that stick or come free inside the span

bool gamma_pulse(const Harness& h, const Event& event) {
    const Pulse* own = own_pulse(h.lanes[size_t(event.channel)].pulses(), event.t);
    return own != nullptr && !own->neutron;
}

// A ramp from t + 5 at 0.363 LSB a sample up to +200 LSB and back, after a 2,033 LSB gamma on every channel
void ramp_after_trigger_case(Harness& h) {
    constexpr double kSlope = 0.363;
    h.reset();
    start_use_case(h, 16384, nullptr, band_forest());
    const double base = double(h.model.index()) + 400;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(fast_pulse(base + 1500.0 * c + 0.17 * c, 2033, false));
    const auto t = triggers_ahead(h, h.lanes, int64_t(base) + 1500 * kNumChannels);
    const int64_t length = std::lround(200 / kSlope);
    for (int c = 0; c < kNumChannels; c++) {
        expect_corner(h, t[size_t(c)] >= 0, "a trigger on every pulse ahead of the run");
        const int64_t first = t[size_t(c)] + 5;
        h.lanes[size_t(c)].add_fault(Fault{Fault::kRamp, first, first + length, 0, 0, kSlope, 0});
        h.lanes[size_t(c)].add_fault(Fault{Fault::kRamp, first + length, first + 2 * length, 0, 0, -kSlope, 0});
    }
    h.run(1500 * kNumChannels + 1000);
    finish_checks(h);

    const auto by_event = records_by_event(h);
    Outcomes out;
    int found = 0;
    for (const Event& event : h.model.events()) {
        const auto record = by_event.find({event.channel, event.timestamp});
        if (record == by_event.end() || event.t != t[size_t(event.channel)]) continue;
        found++;
        judge_harmed(h, event, record->second.data(), true, "ramp from t + 5", out);
    }
    expect_corner(h, found == kNumChannels, "a record for every ramp case");
    print_outcomes("ramps from t + 5", out);
}

double draw(std::mt19937_64& random, double low, double high) {
    return low + (high - low) * double(random() >> 11) / double(uint64_t(1) << 53);
}

// Gamma and neutron pulses of 300 to 3,000 LSB on every channel at the use-case settings with the band forest,
// the first 300 to 800 samples from now. faults(channel, start) adds the faults of the pulse at start and
// returns the start of the next one. The run then drains and the reason counts are checked.
void band_pulses(Harness& h, std::mt19937_64& random, int per_channel,
                 const std::function<double(int, double)>& faults) {
    h.reset();
    start_use_case(h, 16384, nullptr, band_forest());
    int64_t end = 0;
    for (int c = 0; c < kNumChannels; c++) {
        double at = double(h.model.index()) + 300 + draw(random, 0, 500);
        for (int k = 0; k < per_channel; k++) {
            const bool neutron = draw(random, 0, 1) < 0.5;
            h.lanes[size_t(c)].add_pulse(fast_pulse(at, draw(random, 300, 3000), neutron));
            at = faults(c, at);
        }
        end = std::max(end, int64_t(at));
    }
    h.run(uint64_t(end - h.model.index()) + 500);
    finish_checks(h);
    check_reason_counts(h);
}

// 112 pulses, each followed 0 to 40 samples after its start by a ramp of 0.1 to 1 LSB a sample to +200 or
// -200 LSB and back; every harmed event REJECT with a reason
void ramp_after_trigger_random(Harness& h) {
    std::mt19937_64 random(named_seed("ramp_after_trigger", h.seed));
    std::vector<RampCase> cases;
    band_pulses(h, random, 7, [&](int c, double at) {
        const double magnitude = draw(random, 0.1, 1.0);
        const double slope = draw(random, 0, 1) < 0.5 ? magnitude : -magnitude;
        const int64_t first = int64_t(std::ceil(at)) + int64_t(draw(random, 0, 41));
        const int64_t length = std::lround(200 / std::fabs(slope));
        h.lanes[size_t(c)].add_fault(Fault{Fault::kRamp, first, first + length, 0, 0, slope, 0});
        h.lanes[size_t(c)].add_fault(Fault{Fault::kRamp, first + length, first + 2 * length, 0, 0, -slope, 0});
        cases.push_back(RampCase{c, at, slope, false});
        return double(first + 2 * length) + draw(random, 1500, 2000);
    });

    const auto by_event = records_by_event(h);
    Outcomes ramp_events, other_events;
    int found = 0, rising_neutron = 0, falling_neutron = 0;
    for (const Event& event : h.model.events()) {
        const auto record = by_event.find({event.channel, event.timestamp});
        if (record == by_event.end()) continue;
        const Pulse* own = own_pulse(h.lanes[size_t(event.channel)].pulses(), event.t);
        const RampCase* ramp = nullptr;
        for (const RampCase& candidate : cases)
            if (own != nullptr && candidate.channel == event.channel && candidate.pulse == own->start)
                ramp = &candidate;
        if (ramp != nullptr) found++;
        if (harm(h, event) == 0) continue;
        const uint32_t* w = record->second.data();
        judge_harmed(h, event, w, gamma_pulse(h, event), ramp != nullptr ? "ramp after the pulse" : "during a ramp",
                     ramp != nullptr ? ramp_events : other_events);
        if (ramp != nullptr && KP_REC_CLASS(w) == KP_CLASS_NEUTRON)
            (ramp->slope > 0 ? rising_neutron : falling_neutron)++;
    }
    print_outcomes("events with a ramp after their pulse", ramp_events);
    print_outcomes("other events harmed by a ramp", other_events);
    std::printf("NEUTRON with a rising ramp %d, with a falling ramp %d\n", rising_neutron, falling_neutron);
    expect_corner(h, found == int(cases.size()), "a record for every pulse with a ramp");
    expect_corner(h, ramp_events.harmed == int(cases.size()), "every ramp harms its event");
}

// An episode of a stuck bit in a lane
struct StuckEpisode {
    int channel;
    int64_t first;
    int64_t last;
    int bit;
    int value;
};

// A stuck bit harms the event as the stuck sweep judges it, and the baseline it leaves behind as use case 2 does
bool stuck_episode_harms(const Harness& h, const Event& event, const std::vector<StuckEpisode>& episodes) {
    const ChannelConfig& config = h.model.channel(event.channel).config;
    const int64_t first = event.t + config.first_gate_start();
    const int64_t last = event.t + config.last_gate_end();
    for (const StuckEpisode& episode : episodes)
        if (episode.channel == event.channel && episode.first <= last && episode.last >= first &&
            stuck_harms(h, event, StuckCase{episode.bit, episode.value, 0, 0}))
            return true;
    return (harm(h, event) & ~kHarmStuck) != 0;
}

// Bit 5 at 1 from t - 52 to t + 177 under a 1,253 LSB gamma, and bit 12 at 1 for 146 samples from 20 samples
// before a 2,900 LSB neutron, whose step arms the event. The gammas go to the lanes whose level keeps bit 5 set,
// because elsewhere the stuck bit lifts the level by 32 LSB and noise arms the channel before the pulse.
void stuck_inside_span_case(Harness& h) {
    constexpr int kGammaChannels[8] = {0, 1, 2, 3, 9, 10, 11, 12};
    constexpr int kStepChannels[8] = {4, 5, 6, 7, 8, 13, 14, 15};
    h.reset();
    start_use_case(h, 16384, nullptr, band_forest());
    const double base = double(h.model.index()) + 400;
    std::vector<StuckEpisode> episodes;
    for (int c : kGammaChannels)
        h.lanes[size_t(c)].add_pulse(fast_pulse(base + 97.0 * c + 0.31, 1253, false));
    for (int c : kStepChannels) {
        const int64_t first = int64_t(base) + 97 * c;
        h.lanes[size_t(c)].add_pulse(fast_pulse(double(first) + 20.0, 2900, true));
        h.lanes[size_t(c)].add_fault(Fault{Fault::kStuckBit, first, first + 145, 12, 1, 0, 0});
        episodes.push_back(StuckEpisode{c, first, first + 145, 12, 1});
    }

    // The fault starts before the trigger and can move it, so the trigger is found again until it holds
    std::array<int64_t, kNumChannels> t = triggers_ahead(h, h.lanes, int64_t(base) + 2000);
    for (int round = 0; round < 8; round++) {
        std::vector<Lane> lanes = h.lanes;
        for (int c : kGammaChannels)
            lanes[size_t(c)].add_fault(Fault{Fault::kStuckBit, t[size_t(c)] - 52, t[size_t(c)] + 177, 5, 1, 0, 0});
        const auto again = triggers_ahead(h, lanes, int64_t(base) + 2000);
        bool same = true;
        for (int c : kGammaChannels)
            same = same && again[size_t(c)] == t[size_t(c)];
        t = again;
        if (same) break;
    }
    for (int c : kGammaChannels) {
        const int64_t at = t[size_t(c)];
        expect_corner(h, at >= 0 && at - 52 > h.model.index(), "each gamma's trigger found ahead of its fault");
        h.lanes[size_t(c)].add_fault(Fault{Fault::kStuckBit, at - 52, at + 177, 5, 1, 0, 0});
        episodes.push_back(StuckEpisode{c, at - 52, at + 177, 5, 1});
    }
    h.run(97 * kNumChannels + 2000);
    finish_checks(h);

    const auto by_event = records_by_event(h);
    Outcomes gamma_case, step_case;
    int gamma_found = 0, step_found = 0;
    for (const Event& event : h.model.events()) {
        const auto record = by_event.find({event.channel, event.timestamp});
        if (record == by_event.end()) continue;
        const uint32_t* w = record->second.data();
        const bool is_gamma = std::find(std::begin(kGammaChannels), std::end(kGammaChannels), event.channel) !=
                              std::end(kGammaChannels);
        if (is_gamma && event.t == t[size_t(event.channel)]) {
            gamma_found++;
            expect_corner(h, h.lanes[size_t(event.channel)].altered(event.t - 8, event.t + 177),
                          "bit 5 changes samples of the gamma's span");
            judge_harmed(h, event, w, true, "bit 5 free from t + 178", gamma_case);
            continue;
        }
        bool step = false;
        for (const StuckEpisode& episode : episodes)
            if (!is_gamma && episode.channel == event.channel && event.arm == episode.first) {
                step = true;
                step_found++;
                expect_corner(h, event.t + 199 > episode.last, "bit 12 comes free inside the span");
                std::printf("channel %d t %lld: raw TOTAL %.0f LSB-samples\n", event.channel, (long long)event.t,
                            event.raw[0] / 64.0);
                judge_harmed(h, event, w, false, "armed by bit 12", step_case);
            }
        if (!step && stuck_episode_harms(h, event, episodes))
            h.bench.check(KP_REC_CLASS(w) == KP_CLASS_REJECT, "channel %d t %lld harmed: class %u", event.channel,
                          (long long)event.t, KP_REC_CLASS(w));
    }
    expect_corner(h, gamma_found == 8 && step_found == 8, "a record for every case");
    print_outcomes("gamma with bit 5 coming free in the span", gamma_case);
    print_outcomes("neutron armed by bit 12 that comes free in the span", step_case);
}

// At every pulse, 1,000 to 1,400 samples apart, one bit of 5 to 12 sticks at 0 or 1 for 20 to 400 samples from
// 60 samples before the pulse to 150 after it; every harmed event REJECT with a reason
void stuck_inside_span_random(Harness& h) {
    constexpr int kPerChannel = 23;
    std::mt19937_64 random(named_seed("stuck_inside_span", h.seed));
    auto integer = [&random](int low, int high) { return low + int(random() % uint64_t(high - low + 1)); };
    std::vector<StuckEpisode> episodes;
    band_pulses(h, random, kPerChannel, [&](int c, double at) {
        const int64_t first = int64_t(std::floor(at)) + integer(-60, 150);
        const StuckEpisode episode{c, first, first + integer(20, 400) - 1, integer(5, 12), integer(0, 1)};
        h.lanes[size_t(c)].add_fault(
            Fault{Fault::kStuckBit, episode.first, episode.last, episode.bit, episode.value, 0, 0});
        episodes.push_back(episode);
        return at + draw(random, 1000, 1400);
    });

    const auto by_event = records_by_event(h);
    Outcomes out;
    int events = 0;
    for (const Event& event : h.model.events()) {
        const auto record = by_event.find({event.channel, event.timestamp});
        if (record == by_event.end()) continue;
        events++;
        if (!stuck_episode_harms(h, event, episodes)) continue;
        const uint32_t* w = record->second.data();
        judge_harmed(h, event, w, gamma_pulse(h, event), "stuck bit", out);
        if (KP_REC_CLASS(w) == KP_CLASS_REJECT) continue;

        // The episode and the pulse behind a miss, relative to the trigger
        const Pulse* own = own_pulse(h.lanes[size_t(event.channel)].pulses(), event.t);
        for (const StuckEpisode& episode : episodes)
            if (episode.channel == event.channel && episode.last >= event.t - 100 && episode.first <= event.t + 250)
                std::printf("  channel %d t %lld: bit %d at %d from t %+lld to t %+lld, lane %d LSB, %s pulse of %.0f "
                            "LSB, model reasons 0x%03x\n",
                            event.channel, (long long)event.t, episode.bit, episode.value,
                            (long long)(episode.first - event.t), (long long)(episode.last - event.t),
                            h.lanes[size_t(event.channel)].offset(),
                            own == nullptr ? "no own" : (own->neutron ? "neutron" : "gamma"),
                            own == nullptr ? 0.0 : own->amplitude, event.reasons);
    }
    std::printf("%d events from %d pulses\n", events, kPerChannel * kNumChannels);
    print_outcomes("events harmed by a stuck bit", out);
    expect_corner(h, out.harmed >= 200, "harmed events");
}

const TopTestEntry kTests[] = {
    {"stuck_window_edges", stuck_window_edges, 100000},
    {"fault_muon", fault_muon, 200000},
    {"fault_stuck_rate", fault_stuck_rate, 300000},
    {"fault_stuck_sweep", [](Harness& h) { fault_stuck_sweep(h, false); }, 300000},
    {"fault_stuck_loose", [](Harness& h) { fault_stuck_sweep(h, true); }, 300000},
    {"fault_pileup_tail", fault_pileup_tail, 200000},
    {"clean_use_case", clean_use_case, 300000},
    {"use_case_faults", [](Harness& h) { use_case_faults(h, 200000); }, 800000},
    {"use_case_faults_recover", [](Harness& h) { use_case_faults(h, 200000, true); }, 800000},
    {"use_case_faults_fit", [](Harness& h) { use_case_faults(h, 200000, true, true); }, 800000},
    {"fault_undershoot", fault_undershoot, 300000},
    {"fault_stuck_bit", fault_stuck_bit, 200000},
    {"fault_overrange_run", fault_overrange_run, 200000},
    {"fault_gap", fault_gap, 200000},
    {"fault_drift", fault_drift, 200000},
    {"fault_baseline_ramp_after_trigger", fault_baseline_ramp_after_trigger, 200000},
    {"fault_ramp_after_trigger_case", ramp_after_trigger_case, 100000},
    {"fault_ramp_after_trigger_1", ramp_after_trigger_random, 200000},
    {"fault_ramp_after_trigger_2", ramp_after_trigger_random, 200000},
    {"fault_ramp_after_trigger_3", ramp_after_trigger_random, 200000},
    {"fault_ramp_after_trigger_4", ramp_after_trigger_random, 200000},
    {"fault_stuck_inside_span_case", stuck_inside_span_case, 100000},
    {"fault_stuck_inside_span_1", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_2", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_3", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_4", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_5", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_6", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_7", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_8", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_9", stuck_inside_span_random, 200000},
    {"fault_stuck_inside_span_10", stuck_inside_span_random, 200000},
};

}  // namespace
