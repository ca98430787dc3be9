// Top-level tests of the edge at which a slot is freed after long late fields
#include <algorithm>
#include <cstdio>
#include <vector>

#include "kp_count_host.h"

using namespace kp;

namespace {

// Short events beside their late fields: every gate and the peak window end by sample 23, so the
// span's last sample is also the last one the close waits for
constexpr int kGateEnd = 23;
constexpr int kHoldoff = 125;
constexpr double kAmplitude = 1000;

// Cases follow each other this far apart, so that no trigger of one lies in another's coincidence
// window and no slot of one falls due beside a slot of the next
constexpr int64_t kCaseSpacing = 720;

// The third pulses of a post-gate window P arm from P + 29 to P + 113 edges past the first close,
// which covers the edges the figures allow for PU_POST and the wait behind other slots
constexpr int kSweepFirst = 29;
constexpr int kSweepLast = 113;

// Coincidence alone comes last with no post-gate window, and frees the slot at t + W + 17
constexpr int kCoincFree = KP_COINC_WINDOW_MAX + 17;

struct Case {
    int channel = 0;
    int group = 0;
    double first = 0;
    double third = 0;
    // Arm index of the third pulse, its offset from the first event's close, and the first
    // event's slot as the model had it there
    int64_t arm = 0;
    int64_t offset = 0;
    int64_t held_until = 0;
    int64_t maybe_until = 0;
    bool model_armed = false;
    bool design_armed = false;
};

struct Timing {
    double arm_lag = 0;
    double trigger_lag = 0;
    int64_t stamp_offset = 0;
};

void short_channels(Harness& h, int post_low, int post_high) {
    start_with(h, [&](int c, ChannelSetup& s) {
        s.word[3] = KP_CH_TIMING_ARM_TMO(32) | KP_CH_TIMING_HOLDOFF(kHoldoff);
        s.word[4] = KP_GATE(-8, kGateEnd);
        s.word[5] = KP_GATE(-8, 7);
        s.word[6] = KP_GATE(8, kGateEnd);
        s.word[7] = KP_GATE_OFF;
        s.word[8] = KP_GATE_OFF;
        s.word[9] = KP_GATE(-4, 20);
        s.word[11] = uint32_t(c < 8 ? post_low : post_high) << 8 | 40u << 16;
    });
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, KP_COINC_WINDOW_MAX, false, "COINC_WINDOW");
}

const Event* event_near(const std::vector<Event>& events, int channel, double start) {
    for (const Event& event : events)
        if (event.channel == channel && double(event.arm) >= start - 2 && double(event.arm) <= start + 8) return &event;
    return nullptr;
}

// One lone pulse on channel 0 gives the arm and trigger lags of the pulse the cases use
Timing calibrate(Harness& h) {
    const double start = double(h.model.index()) + 300.3;
    h.lanes[0].add_pulse(make_pulse(start, kAmplitude, false));
    run_until(h, int64_t(start) + 800);
    Timing timing;
    const std::vector<Event> events = h.model.events();
    const Event* event = event_near(events, 0, start);
    h.bench.check(event != nullptr, "no trigger on the calibration pulse");
    if (event == nullptr) return timing;
    timing.arm_lag = double(event->arm) - start;
    timing.trigger_lag = double(event->t) - start;
    timing.stamp_offset = int64_t(event->timestamp) - event->t;
    return timing;
}

// First and second pulse, the second arming two indices after the first event ends, and a third
// that arms at the given offset from the first event's close index
void place_case(Harness& h, Case& c, const Timing& timing, int64_t offset, bool from_close) {
    const double trigger = c.first + timing.trigger_lag;
    const double second = trigger + kHoldoff + 2 - timing.arm_lag;
    c.arm = int64_t(std::llround(trigger + (from_close ? kGateEnd : 0) + double(offset)));
    c.third = double(c.arm) - timing.arm_lag;
    h.lanes[size_t(c.channel)].add_pulse(make_pulse(c.first, kAmplitude, false));
    h.lanes[size_t(c.channel)].add_pulse(make_pulse(second, 0.8 * kAmplitude, true));
    h.lanes[size_t(c.channel)].add_pulse(make_pulse(c.third, kAmplitude, false));
}

// The first event's slot as it stands at the third pulse's arm index
void watch_slots(Harness& h, std::vector<Case>& cases, size_t& next) {
    h.after_edge.push_back([&h, &cases, &next]() {
        while (next < cases.size() && cases[next].arm <= h.model.index() - 1) {
            Case& c = cases[next++];
            const ChannelModel::Slot* first = nullptr;
            for (const ChannelModel::Slot& slot : h.model.channel(c.channel).slot)
                if (slot.used && (first == nullptr || slot.held_until < first->held_until)) first = &slot;
            if (first == nullptr) continue;
            c.held_until = first->held_until;
            c.maybe_until = first->maybe_until;
        }
    });
}

// What the model and the design did with each third pulse, and every record of the model's events
void settle_cases(Harness& h, std::vector<Case>& cases, const Timing& timing) {
    const std::vector<Event> events = h.model.events();
    std::vector<bool> matched(events.size(), false);
    int differ = 0;
    for (const Record& record : h.received) {
        const int channel = int(KP_REC_CHANNEL(record.data()));
        const int64_t t = int64_t(KP_REC_TIMESTAMP(record.data())) - timing.stamp_offset;
        size_t found = events.size();
        for (size_t i = 0; i < events.size() && found == events.size(); i++)
            if (events[i].channel == channel && events[i].t == t) found = i;
        if (found == events.size()) {
            bool third = false;
            for (Case& c : cases)
                if (c.channel == channel && t >= c.arm && t <= c.arm + 8) c.design_armed = third = true;
            h.bench.check(third, "record of channel %d at %lld is neither an event of the model nor a third pulse",
                          channel, (long long)t);
            continue;
        }
        matched[found] = true;
        uint32_t words[kRecordWords];
        events[found].encode(words, KP_REC_SEQUENCE(record.data()));
        for (int w = 0; w < kRecordWords; w++)
            if (words[w] != record[size_t(w)] && differ++ < 20)
                std::printf("  channel %d t %lld word %d: expected %08x, seen %08x\n", channel, (long long)t, w,
                            words[w], record[size_t(w)]);
        for (Case& c : cases)
            if (c.channel == channel && t >= c.arm && t <= c.arm + 8) c.design_armed = c.model_armed = true;
    }
    h.bench.check(differ == 0, "%d record words differ from the model's", differ);
    for (size_t i = 0; i < events.size(); i++)
        h.bench.check(matched[i], "no record for the event of channel %d at %lld", events[i].channel,
                      (long long)events[i].t);
    for (Case& c : cases)
        for (const Event& event : events)
            c.model_armed = c.model_armed || (event.channel == c.channel && event.t >= c.arm && event.t <= c.arm + 8);

    // Every trigger gives a record
    const RingCounters ring = h.ring_counters();
    h.bench.check(ring.written == h.received.size(), "WRITTEN %u, host read %zu records", ring.written,
                  h.received.size());
    for (int channel = 0; channel < kNumChannels; channel++) {
        const uint32_t triggers = h.read(KP_COUNTER_ADDR(channel, KP_CNT_TRIGGERS));
        const uint32_t drops = h.read(KP_COUNTER_ADDR(channel, KP_CNT_ROB_DROP));
        const size_t records = records_of(h, channel).size();
        h.bench.check(triggers == records && drops == 0, "channel %d: %u triggers, %u drops, %zu records", channel,
                      triggers, drops, records);
    }
}

// Post-gate windows of 255 and 223 (coincidence window 255 on the full build): the third pulse
// sweeps across every edge the model allows for the first slot's release. The design must hold the
// slot where the model is sure it is held and free it where the model is sure it is free, free it
// at one edge, and free it exactly 32 edges later for the longer window, because PU_POST comes last
// in both. The model does not know that edge, so these runs are ambiguous and their live time is
// not compared.
void post_window_sweep(Harness& h) {
    h.reset();
    h.received.clear();
    quiet_lanes(h);
    const int post[2] = {223, 255};
    short_channels(h, post[0], post[1]);
    const Timing timing = calibrate(h);

    std::vector<Case> cases;
    double at = double(h.model.index()) + 300.3;
    for (int step = 0; step <= kSweepLast - kSweepFirst; step++)
        for (int group = 0; group < 2; group++) {
            Case c;
            c.group = group;
            c.channel = 8 * group + step % 8;
            c.first = at;
            place_case(h, c, timing, post[group] + kSweepFirst + step, true);
            c.offset = post[group] + kSweepFirst + step;
            cases.push_back(c);
            at += double(kCaseSpacing);
        }
    size_t next = 0;
    const size_t hooks = h.after_edge.size();
    watch_slots(h, cases, next);
    run_until(h, int64_t(at) + 1000);
    h.after_edge.resize(hooks);
    h.drain();
    settle_cases(h, cases, timing);

    // Each case against the model's band
    int switch_at[2] = {-1, -1};
    for (int group = 0; group < 2; group++) {
        bool armed_before = false;
        for (const Case& c : cases) {
            if (c.group != group) continue;
            const int64_t seen = c.arm + 2;
            h.bench.check(!c.design_armed || seen > c.held_until,
                          "post %d offset %lld: armed with the slot surely held to %lld", post[group],
                          (long long)c.offset, (long long)(c.held_until - (c.arm - c.offset)));
            h.bench.check(c.design_armed || seen <= c.maybe_until,
                          "post %d offset %lld: not armed with the slot surely free after %lld", post[group],
                          (long long)c.offset, (long long)(c.maybe_until - (c.arm - c.offset)));
            h.bench.check(!c.model_armed || c.design_armed, "post %d offset %lld: the model armed, the design not",
                          post[group], (long long)c.offset);
            h.bench.check(c.design_armed || !armed_before, "post %d offset %lld: not armed after an earlier arm",
                          post[group], (long long)c.offset);
            if (c.design_armed && !armed_before) switch_at[group] = int(c.offset);
            armed_before = armed_before || c.design_armed;
        }
        std::printf("post-gate window %d: first arm %d edges past the close\n", post[group], switch_at[group]);
        expect_corner(h, switch_at[group] > post[group] + kSweepFirst, "third pulses on both sides of the free edge");
    }
    h.bench.check(switch_at[1] - switch_at[0] == post[1] - post[0],
                  "free edges %d apart for post-gate windows %d apart", switch_at[1] - switch_at[0],
                  post[1] - post[0]);
}

// No post-gate window and a coincidence window of 255: the coincidence result comes last and the
// model knows the free edge, so the third pulse in each index around it, and every record, drop and
// live and dead count, must match the model's
void coincidence_free_edge(Harness& h) {
    h.reset();
    h.received.clear();
    quiet_lanes(h);
    const size_t hooks = h.after_edge.size();
    {
        RateHost host(h);
        short_channels(h, 0, 0);
        host.read();
        const Timing timing = calibrate(h);

        std::vector<Case> cases;
        double at = double(h.model.index()) + 300.3;
        for (int step = 0; step < 13; step++) {
            Case c;
            c.channel = step;
            c.first = at;
            place_case(h, c, timing, kCoincFree - 8 + step, false);
            cases.push_back(c);
            at += double(kCaseSpacing);
        }
        run_until(h, int64_t(at) + 1000);
        finish_checks(h);
        host.latch_and_check();

        int armed = 0;
        for (const Case& c : cases)
            armed += event_near(h.model.events(), c.channel, c.third) != nullptr;
        expect_corner(h, armed > 0 && armed < int(cases.size()), "third pulses on both sides of the free edge");
    }
    h.after_edge.resize(hooks);
}

void slot_free_late(Harness& h) {
    if (kFullBuild) coincidence_free_edge(h);
    post_window_sweep(h);
}

const TopTestEntry kTests[] = {
    {"slot_free_late", slot_free_late, 400000},
};

}  // namespace
