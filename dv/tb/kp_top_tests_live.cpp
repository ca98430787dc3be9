// Top-level tests of live time and the step arm
#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <random>
#include <string>

#include "kp_count_host.h"
#include "kp_true_live.h"



using namespace kp;

namespace {

// A pulse triggers within five edges of its arm. An arm on noise riding the tail of a piled-up
// pulse never triggers, and a short timeout keeps the dead time it costs small.
constexpr int kArmTimeout = 6;

// A 256-sample average, held for 128 samples past each re-arm, keeps the baseline within half an
// LSB of the offset at 2 Mcps; a 64-sample average alone is 0.375 LSB rms from it
constexpr int kTailGuard = 128;

struct LiveRun {
    int intervals = 2;
    int64_t interval = 50000;
    bool fractional_offsets = false;
    bool step_arm = false;
};

struct LiveResult {
    double worst = 0;
    int over = 0;
    int compared = 0;
};

// Use case 3's live-time part: 2 Mcps per channel, PPS intervals of a fixed length, and every
// channel's live cycles within 0.1% of the live time the harness finds from its own stimulus. With
// fractional offsets, lane c sits 0.03 + 0.06c LSB above a whole LSB and the harness takes the
// exact offset.
LiveResult live_time_run(Harness& h, const LiveRun& run) {
    const size_t hooks = h.after_edge.size();
    h.reset();
    for (int c = 0; c < kNumChannels && run.fractional_offsets; c++)
        h.lanes[size_t(c)].set_offset_fraction(0.03 + 0.06 * c);
    RateHost host(h);
    std::vector<std::vector<int16_t>> driven(kNumChannels);
    h.after_edge.push_back([&h, &driven]() {
        for (int c = 0; c < kNumChannels; c++)
            driven[size_t(c)].push_back(h.lane_sample(c).x);
    });
    start_with(
        h,
        [&run](int, ChannelSetup& s) {
            s.word[0] = KP_CH_CTRL_ENABLE | KP_CH_CTRL_BL_LOG2(8) | KP_CH_CTRL_TAIL_GUARD(kTailGuard);
            s.word[1] = KP_CH_ARM_THR(40) | KP_CH_ARM_FREEZE(1024) | (run.step_arm ? KP_CH_ARM_STEP : 0);
            s.word[3] = KP_CH_TIMING_ARM_TMO(kArmTimeout) | KP_CH_TIMING_HOLDOFF(64);
        },
        65536);
    const int64_t run_index = h.model.index();

    const int64_t first = run_index + 200;
    const int64_t last = first + run.intervals * run.interval + 400;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 250, first, last, 0.4, 300, 3000);
    for (int i = 0; i <= run.intervals; i++) {
        const int64_t edge = first + 200 + i * run.interval;
        pps_pulse(h, edge);
        run_until(h, edge);
        host.read_after(edge);
    }
    run_until(h, last + 200);
    const int64_t end = h.model.index();
    host.check(~0ull);

    // The design's live count of every interval read, against the harness's own
    const auto& latches = host.model().latches();
    const int lag = RateModel::kLiveLag;
    LiveResult result;
    double worst_noise_free = 0, worst_model = 0;
    int worst_model_channel = 0, worst_channel = 0;
    uint64_t arms = 0, step_arms = 0, timeouts = 0;
    for (int c = 0; c < kNumChannels; c++) {
        const ChannelConfig& config = h.model.channel(c).config;
        std::vector<double> samples;
        for (int64_t n = run_index - TrueLiveTime::kLead; n < end; n++)
            samples.push_back(64.0 * (double(driven[size_t(c)][size_t(n)]) - h.lanes[c].true_offset()));
        const TrueLiveTime truth(samples, config, run_index, end);
        const TrueLiveTime noise_free(TrueLiveTime::pulse_signal(h.lanes[c], run_index, end), config, run_index, end);
        arms += truth.arms();
        step_arms += truth.step_arms();
        timeouts += truth.timeouts();
        for (size_t i = 1; i < latches.size(); i++) {
            const double model_live = double(latches[i].cycles.live[c]);
            const double true_live = double(truth.live(latches[i - 1].edge - lag, latches[i].edge - lag));
            const double model_error = std::fabs(model_live - true_live) / true_live;
            if (model_error > worst_model) {
                worst_model = model_error;
                worst_model_channel = c;
            }
        }
        for (const LatchedSet& set : host.sets()) {
            const size_t i = size_t(set.latches) - 1;
            if (set.latches < 2 || i >= latches.size()) continue;
            const int64_t from = latches[i - 1].edge - lag, to = latches[i].edge - lag;
            const double seen = double(set.counts.live[c]);
            const double true_live = double(truth.live(from, to));
            const double ideal = double(noise_free.live(from, to));
            const double error = std::fabs(seen - true_live) / true_live;
            if (error > result.worst) {
                result.worst = error;
                worst_channel = c;
            }
            result.over += error > 0.001;
            worst_noise_free = std::max(worst_noise_free, std::fabs(seen - ideal) / ideal);
            result.compared++;
            h.bench.check_named("live_time_accuracy", error <= 0.001,
                                "interval %u channel %d: LIVE %.0f, true live %.0f (%.4f%%)", set.latches, c, seen,
                                true_live, 100 * error);
        }
    }
    expect_corner(h, result.compared == run.intervals * kNumChannels, "every interval of every channel read");
    if (run.step_arm) expect_corner(h, step_arms > 0, "arms by the step rule alone");
    std::printf("live time: worst error %.4f%% on channel %d, %d of %d channel intervals over 0.1%%, %d intervals of "
                "%lld cycles, %llu arms (%llu by the step rule alone), %llu arm timeouts\n",
                100 * result.worst, worst_channel, result.over, result.compared, run.intervals,
                (long long)run.interval, (unsigned long long)arms, (unsigned long long)step_arms,
                (unsigned long long)timeouts);
    std::printf("live time against the noise-free pulse sum: worst error %.4f%%\n", 100 * worst_noise_free);
    std::printf("live time of the model against the harness: worst error %.4f%% on channel %d\n", 100 * worst_model,
                worst_model_channel);
    h.after_edge.resize(hooks);
    return result;
}

void live_time(Harness& h) { live_time_run(h, LiveRun{}); }

void live_time_long(Harness& h) { live_time_run(h, LiveRun{4, 1000000, false, false}); }

void live_time_offset(Harness& h) { live_time_run(h, LiveRun{2, 50000, true, false}); }

// The step-arm runs take the test's seed and then a second one, each on fresh lanes
void step_arm_runs(Harness& h, const LiveRun& run) {
    const uint64_t seeds[2] = {h.seed, named_seed("second", h.seed)};
    for (uint64_t seed : seeds) {
        h.seed_lanes(seed);
        std::printf("lanes from seed %016llx\n", (unsigned long long)seed);
        live_time_run(h, run);
    }
}

void live_time_step(Harness& h) { step_arm_runs(h, LiveRun{2, 50000, false, true}); }

void live_time_step_offset(Harness& h) { step_arm_runs(h, LiveRun{2, 50000, true, true}); }

void live_time_step_long(Harness& h) { live_time_run(h, LiveRun{4, 1000000, false, true}); }

// Step arm

// First channel of each group; channels 0 to 3 are the step-arm group
enum StepGroup { kStepOff = 4, kSlowOnTail = 8, kQuiet = 12 };

constexpr int kRounds = 4;
constexpr int64_t kRoundLength = 2000;

// Rises 15 LSB a sample at most, from 300 LSB over 20 samples, so noise never lifts a step to 40
Pulse slow_pulse(double start) {
    Pulse p;
    p.start = start;
    p.amplitude = 300;
    p.shape = PulseShape{20.0, 150.0, 400.0, 0.5};
    return p;
}

// In each round a pulse A triggers and a neutron-like pulse B piles up 240 samples later, inside A's
// event, so B cannot arm and its tail holds the channel above half the threshold for about 60
// samples after A's event ends. A steep pulse C then arrives on that tail before the re-arm.
// Channels 0 to 3 have the step arm and must arm on C; channels 4 to 7 do not and must stay dead
// through C. Channels 8 to 11 have the step arm and get a slow pulse instead of C, which must not
// arm. Channels 12 to 15 have the step arm, A alone and a slow pulse on a quiet baseline, which
// still arms by the level rule and then holds off the re-arm with its own tail.
void step_arm(Harness& h) {
    h.reset();
    RateHost host(h);
    std::vector<std::vector<int16_t>> driven(kNumChannels);
    std::vector<std::vector<uint8_t>> state(kNumChannels);
    h.after_edge.push_back([&h, &driven, &state]() {
        for (int c = 0; c < kNumChannels; c++) {
            driven[size_t(c)].push_back(h.lane_sample(c).x);
            state[size_t(c)].push_back(h.model.channel(c).arm_state_at(h.model.index() - 1));
        }
    });
    start_with(h, [&h](int c, ChannelSetup& s) {
        s = use_case_channel(h.lanes[size_t(c)].offset());
        if (c < kStepOff || c >= kSlowOnTail) s.word[1] |= KP_CH_ARM_STEP;
    });
    host.read();
    for (int c = 0; c < kNumChannels; c++) {
        const uint32_t word = h.read(KP_CH_ADDR(c, KP_CH_ARM));
        h.bench.check(word == h.model.channel(c).shadow[1], "channel %d: CH_ARM reads 0x%08x, model 0x%08x", c, word,
                      h.model.channel(c).shadow[1]);
    }

    const int64_t first = h.model.index() + 1500;
    std::vector<int64_t> second_pulse[kNumChannels];
    for (int k = 0; k < kRounds; k++)
        for (int c = 0; c < kNumChannels; c++) {
            Lane& lane = h.lanes[size_t(c)];
            const double base = double(first + kRoundLength * k) + 11.0 * c + 0.29 * k;
            lane.add_pulse(make_pulse(base, 1500, c & 1));
            if (c >= kQuiet) {
                lane.add_pulse(slow_pulse(base + 1000));
                second_pulse[c].push_back(int64_t(base) + 1000);
                continue;
            }
            lane.add_pulse(make_pulse(base + 240, 1500, true));
            const double at = base + 310 + 6 * k;
            if (c >= kSlowOnTail)
                lane.add_pulse(slow_pulse(at));
            else
                lane.add_pulse(make_pulse(at, 900 + 600 * k, k & 1));
            second_pulse[c].push_back(int64_t(at));
        }
    for (int k = 1; k <= kRounds; k++) {
        const int64_t edge = first + kRoundLength * k - 100;
        pps_pulse(h, edge);
        host.read_after(edge);
    }
    finish_checks(h);
    host.check(rob_drop_total(h));

    // The arm nearest after each second pulse, if one came within 40 samples
    const std::vector<Event> events = h.model.events();
    auto arm_after = [&events](int c, int64_t at) -> const Event* {
        for (const Event& e : events)
            if (e.channel == c && e.arm >= at && e.arm <= at + 40) return &e;
        return nullptr;
    };
    auto largest_step = [&driven](int c, int64_t from, int64_t to) {
        int step = INT32_MIN;
        for (int64_t n = from; n <= to; n++)
            step = std::max(step, driven[size_t(c)][size_t(n)] - driven[size_t(c)][size_t(n - 1)]);
        return step;
    };
    int step_only = 0, dead_through = 0, slow_held = 0, slow_level = 0, flagged = 0;
    for (int c = 0; c < kNumChannels; c++) {
        for (int64_t at : second_pulse[c]) {
            const bool waiting = !(state[size_t(c)][size_t(at)] & kArmRearmed);
            const Event* event = arm_after(c, at);
            if (c < kStepOff) {
                const bool one = event != nullptr && event->step_only && waiting;
                step_only += one;
                if (one && (event->reasons & (1u << kPileupPre)) && event->cls != kNeutron) flagged++;
                h.bench.check(event == nullptr || event->cls != kNeutron, "channel %d: a pulse armed on a tail at %lld "
                              "classed NEUTRON", c, (long long)at);
            } else if (c < kSlowOnTail) {
                dead_through += event == nullptr && waiting && largest_step(c, at, at + 3) >= 40;
            } else if (c < kQuiet) {
                slow_held += event == nullptr && waiting && largest_step(c, at - 5, at + 60) < 40;
            } else {
                slow_level += event != nullptr && !event->step_only && !waiting;
            }
        }
    }

    // Live while waiting for the re-arm with the step arm, dead without it
    bool live_waiting[kNumChannels] = {};
    for (int c = 0; c < kNumChannels; c++)
        for (int64_t n = first; n < first + kRounds * kRoundLength; n++) {
            const uint8_t at = state[size_t(c)][size_t(n)];
            live_waiting[c] = live_waiting[c] || ((at & kArmLive) && !(at & kArmRearmed));
        }

    const int rounds = kRounds * 4;
    expect_corner(h, step_only == rounds, "a steep pulse before the re-arm armed by the step rule alone");
    expect_corner(h, flagged == rounds, "every pulse armed on a tail flagged PILEUP_PRE");
    expect_corner(h, dead_through == rounds, "the same steep pulse left alone with the step arm off");
    expect_corner(h, slow_held == rounds, "a slow pulse before the re-arm left alone with the step arm on");
    expect_corner(h, slow_level == rounds, "a slow pulse on a re-armed channel armed by the level rule");
    for (int c = 0; c < kNumChannels; c++)
        expect_corner(h, live_waiting[c] == (c < kStepOff || c >= kSlowOnTail),
                      "the wait for the re-arm live exactly where the step arm is on");
    expect_corner(h, host.intervals_checked() == kRounds, "every latched set read");
    int live_mask = 0;
    for (int c = 0; c < kNumChannels; c++)
        live_mask |= int(live_waiting[c]) << c;
    std::printf("step arm: %d arms by the step rule alone, %d flagged PILEUP_PRE, %d steep and %d slow pulses left "
                "alone, %d slow pulses armed by level, channels live before the re-arm 0x%04x\n",
                step_only, flagged, dead_through, slow_held, slow_level, live_mask);
}

// FREEZE_HALF

// Bumps peaking at about 30 to 40 LSB, between half and all of ARM_THR 50, that fall away within
// the 64-sample holdoff, every 150 samples on every lane, and then one ordinary pulse. Channels 0 to 7 set FREEZE_HALF and must keep
// the bumps out of the baseline; channels 8 to 15 average them in. CH_BASELINE of every channel is
// read every 500 cycles and must equal the model's.
void freeze_half(Harness& h) {
    constexpr int kHalfChannels = 8;
    h.reset();
    start_with(h, [](int c, ChannelSetup& s) {
        s.word[1] = KP_CH_ARM_THR(50) | KP_CH_ARM_FREEZE(1024) | (c < kHalfChannels ? KP_CH_ARM_FREEZE_HALF : 0);
    });
    const int64_t first = h.model.index() + 500;
    constexpr int64_t kLength = 30000;
    std::mt19937_64 random(named_seed("bumps", h.seed));
    for (int64_t at = first; at < first + kLength; at += 150)
        for (int c = 0; c < kNumChannels; c++) {
            Pulse bump;
            bump.start = double(at) + 7.0 * c + double(random() % 1000) / 1000;
            bump.amplitude = 60 + double(random() % 19);
            bump.shape = PulseShape{2.0, 6.0, 20.0, 0.2};
            h.lanes[size_t(c)].add_pulse(bump);
        }
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].add_pulse(make_pulse(double(first + kLength + 100 + 11 * c), 1500, c & 1));

    int reads = 0, mismatches = 0, late_reads = 0;
    double distance[kNumChannels] = {};
    while (h.model.index() < first + kLength) {
        std::vector<std::shared_ptr<ApbAccess>> accesses;
        for (int c = 0; c < kNumChannels; c++)
            accesses.push_back(h.post(KP_CH_ADDR(c, KP_CH_BASELINE), 0, false));
        while (!accesses.back()->done)
            h.cycle();
        for (int c = 0; c < kNumChannels; c++) {
            const uint32_t want = uint32_t(h.model.channel(c).baseline_at(accesses[size_t(c)]->index - 1)) & 0xFFFFF;
            reads++;

            // Distance from the lane's true offset over the second half of the run
            if (accesses[size_t(c)]->index > first + kLength / 2) {
                const int32_t read = int32_t(accesses[size_t(c)]->rdata << 12) >> 12;
                distance[c] += read / 64.0 - h.lanes[size_t(c)].true_offset();
                late_reads += c == 0;
            }
            if (accesses[size_t(c)]->rdata != want && mismatches++ < 8)
                h.bench.check(false, "channel %d: CH_BASELINE 0x%05x at edge %lld, model 0x%05x", c,
                              accesses[size_t(c)]->rdata, (long long)accesses[size_t(c)]->index, want);
        }
        h.run(500);
    }
    h.bench.check(mismatches == 0, "%d of %d CH_BASELINE reads differ from the model", mismatches, reads);
    h.run(1000);
    finish_checks(h);

    double worst_half = 0, least_plain = 1e9;
    for (int c = 0; c < kNumChannels; c++) {
        distance[c] /= std::max(late_reads, 1);
        if (c < kHalfChannels)
            worst_half = std::max(worst_half, std::fabs(distance[c]));
        else
            least_plain = std::min(least_plain, distance[c]);
    }
    h.bench.check(worst_half < 1.0, "FREEZE_HALF: baseline %.2f LSB from the offset", worst_half);
    expect_corner(h, least_plain > 2.0, "the bumps pull up a baseline without FREEZE_HALF");
    expect_corner(h, reads >= 50 * kNumChannels, "CH_BASELINE read through the run");
    std::printf("freeze half: baseline from the offset %.2f LSB at worst with FREEZE_HALF, %.2f LSB at least "
                "without, %d reads\n",
                worst_half, least_plain, reads);
}

const TopTestEntry kTests[] = {
    {"freeze_half", freeze_half, 100000},
    {"step_arm", step_arm, 200000},
    {"live_time", live_time, 400000},
    {"live_time_long", live_time_long, 5000000},
    {"live_time_offset", live_time_offset, 400000},
    {"live_time_step", live_time_step, 800000},
    {"live_time_step_offset", live_time_step_offset, 800000},
    {"live_time_step_long", live_time_step_long, 5000000},
};

}  // namespace
