// Lane fault and input fault tests of kp_top
#include <cmath>

#include "kp_top_tests.h"

using namespace kp;

namespace {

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

// The specification gives no delay from a window's last sample to the status bit, and the
// design shows it 5 to 7 cycles later, so a bit set within the last 8 indices may or may not show
constexpr int kStatusSlack = 8;

void check_lane_status(Harness& h, int channel, const char* when) {
    const uint32_t mask = KP_LANE_STUCK_MASK | KP_LANE_OVR_FAULT | KP_LANE_GAP_SEEN;
    auto access = h.post(KP_CH_ADDR(channel, KP_CH_LANE_STATUS), 0, false);
    while (!access->done)
        h.cycle();
    const uint32_t seen = access->rdata & mask;
    bool match = false;
    for (int64_t index = access->index - kStatusSlack; index <= access->index; index++)
        match |= seen == (h.model.channel(channel).lane_status(index) & mask);
    h.bench.check(match, "%s: channel %d CH_LANE_STATUS 0x%05x at edge %lld, model 0x%05x", when, channel, seen,
                  (long long)access->index, h.model.channel(channel).lane_status(access->index) & mask);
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
    const int64_t flagged = h.model.channel(kNegative).first_stuck_index();
    expect_corner(h, flagged > fault_start && flagged <= fault_start + 2 * kWindow, "bit 12 seen stuck");
    expect_corner(h, h.model.channel(kRange).first_stuck_index() > 0, "bit 3 seen stuck");
    expect_corner(h, h.model.channel(kClean).first_stuck_index() < 0 && h.model.channel(kOff).first_stuck_index() < 0,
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

    // A trigger right at a flagging window end would make the stimulus ambiguous
    for (const Event& event : h.model.events())
        for (int c : {kNegative, kRange})
            if (event.channel == c &&
                std::llabs(event.trigger_edge - h.model.channel(c).first_stuck_index()) <= kStatusSlack)
                h.bench.check(false, "trigger of channel %d at edge %lld next to its first stuck window end", c,
                              (long long)event.trigger_edge);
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
    h.build.pileup = true;
    h.model.build = h.build;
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

const TopTestEntry kTests[] = {
    {"fault_undershoot", fault_undershoot, 300000},
    {"fault_stuck_bit", fault_stuck_bit, 200000},
    {"fault_overrange_run", fault_overrange_run, 200000},
    {"fault_gap", fault_gap, 200000},
    {"fault_drift", fault_drift, 200000},
    {"fault_baseline_ramp_after_trigger", fault_baseline_ramp_after_trigger, 200000},
};

}  // namespace
