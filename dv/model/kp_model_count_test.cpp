// Hand-worked cases for the histogram, rate and coincidence models
#include <cstdio>
#include <vector>

#include "kp_hand_check.h"
#include "kp_model.h"
#include "kp_model_coinc.h"
#include "kp_model_hist.h"
#include "kp_model_rate.h"

using namespace kp;

namespace {

Event record(int channel, int cls, int32_t total, int32_t tail, bool veto = false) {
    Event e;
    e.channel = channel;
    e.cls = cls;
    e.feature[0] = total;
    e.feature[2] = tail;
    e.veto = veto;
    return e;
}

// Bin of a total in whole LSB-samples with SHIFT 6, and the top bin for everything above
void spectrum_bins() {
    expect(spectrum_bin(64 * 100, 6) == 100, "spectrum_bins", "100 LSB-samples");
    expect(spectrum_bin(64 * 100 + 63, 6) == 100, "spectrum_bins", "rounded down");
    expect(spectrum_bin(64 * 2047, 6) == 2047, "spectrum_bins", "last bin");
    expect(spectrum_bin(64 * 2048, 6) == 2047, "spectrum_bins", "clamped");
    expect(spectrum_bin(-5, 0) == 0, "spectrum_bins", "negative total");
    expect(spectrum_bin(0x7FFFFFFF, 31) == 0, "spectrum_bins", "shift 31");
}

// Every boundary at one half: a tail of at least half the total is bin 127, any other bin 0
void ratio_bins() {
    uint16_t half[kBoundaries];
    for (uint16_t& b : half)
        b = 0x8000;
    expect(map_ratio_bin(500, 1000, half) == 127, "ratio_bins", "exactly one half");
    expect(map_ratio_bin(499, 1000, half) == 0, "ratio_bins", "just below one half");
    expect(map_ratio_bin(-1, 1000, half) == 0, "ratio_bins", "negative tail");

    // Even steps: the bin counts the boundaries at or below the ratio
    uint16_t steps[kBoundaries];
    for (int i = 0; i < kBoundaries; i++)
        steps[i] = uint16_t(512 * (i + 1));
    expect(map_ratio_bin(0, 1000, steps) == 0, "ratio_bins", "zero tail");
    expect(map_ratio_bin(1, 128, steps) == 1, "ratio_bins", "on the first boundary");
    expect(map_ratio_bin(5, 128, steps) == 5, "ratio_bins", "on the fifth boundary");
    expect(map_ratio_bin(127, 128, steps) == 127, "ratio_bins", "on the last boundary");
    expect(map_ratio_bin(128, 128, steps) == 127, "ratio_bins", "ratio 1");

    // A dip below the search path: the first step compares P[63] only and goes up, so the low
    // boundary at index 10 is never seen
    steps[10] = 0;
    expect(map_ratio_bin(70, 128, steps) == 70, "ratio_bins", "dip off the path");

    // A dip on the path: P[63] high sends the search down, past a ratio that lies above it
    steps[63] = 0xFFFF;
    expect(map_ratio_bin(100, 128, steps) == 63, "ratio_bins", "dip on the path");
}

// Snapshot splits, bank order after reset, saturation and veto
void banks() {
    std::vector<Event> records = {record(1, kGamma, 6400, 100), record(1, kGamma, 6400, 100),
                                  record(2, kNeutron, 64 * 3000, 0), record(3, kReject, 6400, 0),
                                  record(4, kAmbiguous, 6400, 0, true), record(5, kAmbiguous, 640, 0)};
    HistModel model(true, &records);
    for (int c = 0; c < kNumChannels; c++)
        model.set_shift(c, 6);

    // Clear, snapshot, clear: both banks known, bank 1 live
    model.clear();
    model.snapshot(0);
    model.clear();
    expect(model.live_bank() == 1 && model.frozen().known, "banks", "both banks cleared, bank 1 live");

    model.snapshot(3);
    const HistBank& frozen = model.frozen();
    expect(frozen.spectrum[HistBank::spectrum_index(1, kGamma, 100)] == 2, "banks", "two records in one bin");
    expect(frozen.spectrum[HistBank::spectrum_index(2, kNeutron, 2047)] == 1, "banks", "clamped neutron");
    expect(frozen.records == 3, "banks", "three records before the split");
    model.snapshot(6);
    expect(model.frozen().records == 1, "banks", "REJECT and vetoed records left out");
    expect(model.frozen().spectrum[HistBank::spectrum_index(5, kAmbiguous, 10)] == 1, "banks", "later record");
    expect(model.frozen().map[HistBank::map_index(1, 127)] == 1, "banks", "map bin of bin 10 with boundaries 0");
}

// MULT and VETO, W taken at t + 11 of each trigger
void coincidence() {
    std::vector<Event> events;
    auto trigger = [&events](int channel, int64_t t, bool paddle) {
        Event e;
        e.channel = channel;
        e.t = t;
        if (paddle) e.reasons = 1u << kPaddle;
        events.push_back(e);
    };
    for (int c = 0; c < kNumChannels; c++)
        trigger(c, 1000, false);
    trigger(0, 2000, false);
    trigger(1, 2010, false);
    trigger(1, 2005, false);
    trigger(2, 2011, false);
    trigger(15, 3000, true);
    trigger(3, 2990, false);
    trigger(4, 3011, false);

    CoincModel model;
    model.write_window(0, 10);
    model.apply(events);
    bool sixteen = true;
    for (int c = 0; c < kNumChannels; c++)
        sixteen = sixteen && events[size_t(c)].mult == 16 && !events[size_t(c)].veto;
    expect(sixteen, "coincidence", "sixteen channels in one cycle");
    expect(events[16].mult == 2, "coincidence", "a channel with two triggers in the window counts once");
    expect(events[19].mult == 2, "coincidence", "W + 1 outside");
    expect(events[20].veto && events[20].mult == 1, "coincidence", "paddle vetoes itself, counts the others");
    expect(events[21].veto && events[21].mult == 1, "coincidence", "paddle at -W");
    expect(!events[22].veto, "coincidence", "paddle at W + 1");

    // A write at edge w applies to triggers with t + 11 >= w
    model.write_window(2021, 0);
    model.apply(events);
    expect(events[18].mult == 3 && events[19].mult == 1, "coincidence", "new W from t + 11 = w on");
}

// A PPS edge at k latches at k + 2; live and dead cover the indices three edges earlier
void latches() {
    BlockModel block;
    RateModel rate;
    LaneSample lanes[kNumChannels] = {};
    const std::vector<int64_t> high = {10, 11, 12, 30, 31, 33, 34};
    for (int64_t n = 0; n < 60; n++) {
        bool pps = false;
        for (int64_t h : high)
            pps |= h == n;
        block.step(lanes, pps);
        rate.edge(block, n, pps);
    }
    const auto& l = rate.latches();
    expect(l.size() == 3, "latches", "three PPS edges");
    if (l.size() != 3) return;
    expect(l[0].pps_edge == 10 && l[0].edge == 12 && l[0].cycles.elapsed == 12, "latches", "first from edge 0");
    expect(l[1].edge == 32 && l[1].cycles.elapsed == 20, "latches", "second");
    expect(l[2].edge == 35 && l[2].cycles.elapsed == 3, "latches", "edges three apart");
    bool sums = true;
    for (const auto& latch : l)
        for (int c = 0; c < kNumChannels; c++)
            sums = sums && latch.cycles.live[c] + latch.cycles.dead[c] == latch.cycles.elapsed;
    expect(sums, "latches", "live plus dead equals elapsed");

    RateSet set;
    std::vector<Event> records = {record(1, kGamma, 100, 0), record(1, kReject, 100, 0, true),
                                  record(2, kReject, 100, 0)};
    records[1].reasons = (1u << kGap) | (1u << kOverrange);
    records[2].reasons = 1u << kGap;
    rate_count_records(set, records, 0, 3);
    expect(set.cls[1][kGamma] == 1 && set.vetoed[1] == 1 && set.cls[1][kReject] == 0, "latches", "veto before class");
    expect(set.reason[kGap] == 2 && set.reason[kOverrange] == 1, "latches", "vetoed records count by reason");
}

// RECOVERED counts on the record's channel whatever its class and veto
void recovered_counts() {
    std::vector<Event> records = {record(3, kGamma, 100, 0), record(3, kNeutron, 100, 0, true),
                                  record(3, kReject, 100, -5), record(3, kGamma, 100, 0), record(7, kReject, 100, 0)};
    for (size_t i : {0, 1, 2})
        records[i].recovery.verdict = kRecovered;
    records[2].reasons = 1u << kNegativeTail;
    records[3].recovery.verdict = kTailNotFalling;
    records[4].recovery.verdict = kRecoverOff;
    records[4].reasons = 1u << kPileupIn;

    RateSet set;
    rate_count_records(set, records, 0, 5);
    expect(set.recovered[3] == 3, "recovered_counts", "a plain, a vetoed and a REJECT recovered record");
    expect(set.vetoed[3] == 1 && set.cls[3][kReject] == 1 && set.cls[3][kGamma] == 2, "recovered_counts",
           "class and veto counts as before");
    bool others = true;
    for (int c = 0; c < kNumChannels; c++)
        others = others && (c == 3 || set.recovered[c] == 0);
    expect(others, "recovered_counts", "records not recovered add nothing");

    RateSet split;
    rate_count_records(split, records, 1, 3);
    expect(split.recovered[3] == 2, "recovered_counts", "records 1 and 2 of the interval only");
}

}  // namespace

int main() {
    spectrum_bins();
    ratio_bins();
    banks();
    coincidence();
    latches();
    recovered_counts();
    return hand_verdict("count_model");
}
