// Directed corner tests of kp_top: close-time reasons, a zero total and triggers in a frozen restorer
#include <climits>

#include "kp_top_tests.h"

using namespace kp;

namespace {

enum ReasonChannel {
    kClean = 0,
    kStuckChannel,
    kGapChannel,
    kMuonChannel,
    kDriftChannel,
    kNoTotal,
    kUndershootChannel,
    kPrePileup,
    kInPileup,
    kShiftChannel,
    kForestChannel,
    kTableChannel,
    kPaddleChannel,
    kPostPileup
};

// Trees 0 to 5 of the shape forest; tree 6 rejects a peak over 1600 LSB, and tree 7 takes a peak
// from 1200 to 1600 LSB down three more tests on the total into a sixth test
ForestBank reason_forest() {
    ForestBank bank = shape_forest(8, false);
    for (int tree : {6, 7})
        for (uint64_t& word : bank.node[tree])
            word = 0;
    bank.node[6][0] = node_threshold(KP_FEAT_PEAK, 64 * 1600, child_reject(), child_leaf(0));
    bank.node[7][0] = node_threshold(KP_FEAT_PEAK, 64 * 1200, child_node(1), child_leaf(0));
    bank.node[7][1] = node_threshold(KP_FEAT_PEAK, 64 * 1600, child_leaf(0), child_node(2));
    for (int n = 2; n <= 4; n++)
        bank.node[7][n] = node_threshold(KP_FEAT_TOTAL, INT32_MIN, child_node(n + 1), child_leaf(0));
    bank.node[7][5] = node_leaf(child_leaf(0));
    return bank;
}

// Every close-time reason on a channel of its own, with PU_POST and the SHIFT field, three events each
void close_reasons(Harness& h) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup s = standard_channel(h.lanes[size_t(c)].offset());
        s.word[11] = 64u | 64u << 8 | 40u << 16;
        s.word[14] = 10 * 64;
        switch (c) {
        case kStuckChannel:
            s.word[15] = 64u << 8;
            break;
        case kDriftChannel:
            s.word[12] = 40 * 64;
            s.word[13] = uint32_t((h.lanes[size_t(c)].offset() + 100) * 64);
            break;
        case kNoTotal:
            s.word[4] = KP_GATE_OFF;
            break;
        case kShiftChannel:
            s.word[14] = 5 * 64;
            break;
        case kPaddleChannel:
            s.word[0] |= KP_CH_CTRL_PADDLE;
            break;
        default:
            break;
        }
        h.configure_channel(c, s);
    }
    h.commit();
    h.load_bank(1, reason_forest());
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(16384);
    h.set_run(true);

    const double base = double(h.model.index()) + 400;
    h.lanes[kStuckChannel].add_fault(Fault{Fault::kStuckBit, int64_t(base) - 300, int64_t(base) + 6000, 3, 0, 0, 0});
    for (int k = 0; k < 3; k++) {
        const double round = base + 1800.0 * k;
        for (int c = 0; c < kNumChannels; c++) {
            const double at = round + 41.0 * c + 0.37 * k;
            const int64_t t = int64_t(at);
            Lane& lane = h.lanes[size_t(c)];
            switch (c) {
            case kMuonChannel:
                lane.add_muon(at);
                break;
            case kForestChannel:
                lane.add_pulse(make_pulse(at, 4000, false));
                break;
            case kTableChannel:
                lane.add_pulse(make_pulse(at, 3000, true));
                break;
            case kPrePileup:
                // The first pulse ends its event as the second arrives, which cannot arm and sits
                // in the first one's post-gate window and the third one's pre-gate window
                lane.add_pulse(make_pulse(at, 1500, false));
                lane.add_pulse(make_pulse(at + 240, 900, false));
                lane.add_pulse(make_pulse(at + 300, 1500, true));
                break;
            default:
                lane.add_pulse(make_pulse(at, 1500, (c + k) & 1));
                break;
            }
            if (c == kGapChannel) lane.add_fault(Fault{Fault::kValidGap, t + 50, t + 54, 0, 0, 0, 0});
            if (c == kUndershootChannel)
                lane.add_fault(Fault{Fault::kUndershoot, t + 25, t + 500, 0, 0, 0, 150});
            if (c == kInPileup) lane.add_pulse(make_pulse(at + 100, 800, false));
            if (c == kShiftChannel && k == 0)
                lane.add_fault(Fault{Fault::kRamp, t + 21, t + 1021, 0, 0, 0.1, 0});
            if (c == kPostPileup) lane.add_pulse(make_pulse(at + 230, 800, false));
        }
    }
    h.run(1800 * 3 + 41 * kNumChannels + 1000);
    finish_checks(h);

    // Every reason and PU_POST somewhere in the records, on the channel meant for it
    const int expected[12] = {kStuckChannel, kGapChannel,     kMuonChannel,   kDriftChannel,
                              kNoTotal,      kUndershootChannel, kPrePileup,  kInPileup,
                              kShiftChannel, kForestChannel,  kTableChannel,  kPaddleChannel};
    uint32_t seen[kNumChannels] = {};
    bool post = false, shift_measured = false;
    for (const Record& record : h.received) {
        const int channel = int(KP_REC_CHANNEL(record.data()));
        seen[channel] |= KP_REC_REASONS(record.data());
        post |= channel == kPostPileup && KP_REC_PU_POST(record.data()) && KP_REC_CLASS(record.data()) != KP_CLASS_REJECT;
        shift_measured |= KP_REC_SHIFT(record.data()) != 0 && KP_REC_SHIFT(record.data()) != -32768;
    }
    for (int bit = 0; bit < 12; bit++)
        h.bench.check(seen[expected[bit]] & (1u << bit), "reason bit %d not seen on channel %d", bit, expected[bit]);
    h.bench.check(seen[kClean] == 0, "reasons 0x%03x on the clean channel", seen[kClean]);
    h.bench.check(post, "no PU_POST on an event left unflagged");
    h.bench.check(shift_measured, "no measured SHIFT field");
}

// A total gate that sums exactly zero: NONPOS, and the forest's table fault never counted. The
// lanes are noise-free, so the baseline is the lane offset exactly, and the gate [400, 500] sees
// none of a pulse's tail after rounding. Channels 8 to 15 keep the usual total and do reach the
// sixth test.
void zero_total(Harness& h) {
    h.reset();
    quiet_lanes(h);
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup s = standard_channel(h.lanes[size_t(c)].offset());
        if (c < 8) s.word[4] = KP_GATE(400, 500);
        h.configure_channel(c, s);
    }
    h.commit();
    ForestBank chain{};
    chain.trees = 2;
    chain.neutron_thr = 8;
    chain.gamma_thr = -8;
    for (int n = 0; n <= 4; n++)
        chain.node[0][n] = node_threshold(KP_FEAT_TOTAL, INT32_MIN, child_node(n + 1), child_leaf(0));
    chain.node[0][5] = node_leaf(child_leaf(0));
    chain.node[1][0] = node_ratio(KP_FEAT_TAIL1, KP_FEAT_TOTAL, 100, 45, child_leaf(4), child_leaf(-4));
    h.load_bank(1, chain);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(8192);
    h.set_run(true);

    const double base = double(h.model.index()) + 1000;
    for (int k = 0; k < 2; k++)
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[size_t(c)].add_pulse(make_pulse(base + 1000.0 * k + 43.0 * c, 1500, (c + k) & 1));
    h.run(2000 + 43 * kNumChannels + 1000);
    finish_checks(h);

    int zero = 0, faulted = 0;
    for (const Event& event : h.model.events()) {
        if (event.channel < 8) zero += event.feature[0] == 0 && (event.reasons & (1u << kNonPositive));
        if (event.channel >= 8) faulted += (event.reasons >> kTable) & 1;
    }
    expect_corner(h, zero == 16, "a total of exactly zero on every event of channels 0 to 7");
    expect_corner(h, faulted == 16, "a sixth test on every event of channels 8 to 15");
    h.bench.check(h.read(KP_TREE_FAULTS) == 16, "TREE_FAULTS counts the zero-total events too");
}

// A trigger while the restorer is frozen: by a pulse that could not arm because RUN was clear
// (channels 0 to 3, and 4 and 5 with the level freeze off), by a valid gap (6 to 9), and by the
// previous event's holdoff of 300 samples (10 to 13), whose second pulse arms 4 to 13 samples after
// the first event's end. The second pulse starts after a quiet sample, so the channel is re-armed.
void trigger_in_freeze(Harness& h) {
    h.reset();
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup s = standard_channel(h.lanes[size_t(c)].offset());
        if (c == 4 || c == 5) s.word[1] = KP_CH_ARM_THR(40);
        if (c >= 10 && c <= 13) s.word[3] = KP_CH_TIMING_ARM_TMO(32) | KP_CH_TIMING_HOLDOFF(300);
        h.configure_channel(c, s);
    }
    h.commit();
    h.load_bank(1, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(8192);
    h.run(600);

    // Pulses that cannot arm, then RUN, then the triggers 70 samples on, inside the 64-sample
    // freeze that follows the first pulse's last sample over the arm threshold
    const int64_t first = h.model.index() + 100;
    for (int c = 0; c < 6; c++) {
        h.lanes[size_t(c)].add_pulse(make_pulse(double(first + 7 * c), 1200, false));
        h.lanes[size_t(c)].add_pulse(make_pulse(double(first + 7 * c + 70), 1500, c & 1));
    }
    while (h.model.index() < first + 60)
        h.cycle();
    h.set_run(true);

    // Gaps ending 1 to 10 samples before a pulse, and pulses just after an event's end
    const int gaps[4] = {1, 5, 10, 30};
    const int after[4] = {5, 8, 11, 14};
    const int64_t second = first + 600;
    for (int c = 6; c < 10; c++) {
        const int64_t pulse = second + 50 * c;
        const int64_t gap_end = pulse - 1 - 3 * (c - 6);
        h.lanes[size_t(c)].add_fault(Fault{Fault::kValidGap, gap_end - gaps[c - 6] + 1, gap_end, 0, 0, 0, 0});
        h.lanes[size_t(c)].add_pulse(make_pulse(double(pulse), 1500, c & 1));
    }
    for (int c = 10; c < 14; c++) {
        const double pulse = double(second + 50 * c);
        h.lanes[size_t(c)].add_pulse(make_pulse(pulse, 1500, false));
        h.lanes[size_t(c)].add_pulse(make_pulse(pulse + 300 + after[c - 10], 1300, true));
    }
    h.run(2500);
    finish_checks(h);

    // Why the restorer was frozen in the 16 candidates before each arm
    int frozen_by[kNumChannels] = {};
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events)
        frozen_by[event.channel] |= event.frozen_before_arm;
    for (int c = 0; c < 4; c++)
        expect_corner(h, frozen_by[c] & kBusyFreeze, "a trigger in the level freeze of a pulse that could not arm");
    for (int c = 6; c < 10; c++)
        expect_corner(h, frozen_by[c] & kBusyInvalid, "a trigger in the freeze of a valid gap");
    int after_holdoff = 0;
    for (size_t i = 1; i < events.size(); i++)
        for (size_t j = 0; j < i; j++)
            if (events[i].channel == events[j].channel && events[i].channel >= 10 && events[i].channel < 14 &&
                events[i].arm > events[j].t + 300 && events[i].arm <= events[j].t + 300 + kGuard)
                after_holdoff++;
    expect_corner(h, after_holdoff == 4, "a trigger within 16 samples of the previous event's holdoff end");
    for (int c = 0; c < 6; c++)
        expect_corner(h, h.model.channel(c).triggers == 1, "no trigger on a pulse while RUN was clear");
}

const TopTestEntry kTests[] = {
    {"close_reasons", close_reasons, 200000},
    {"zero_total", zero_total, 200000},
    {"trigger_in_freeze", trigger_in_freeze, 100000},
};

}  // namespace
