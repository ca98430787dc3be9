// Use cases with the LED pulser on, and the detector gain drift runs
#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <fstream>
#include <map>
#include <random>
#include <string>

#include "kp_count_host.h"
#include "kp_true_live.h"

using namespace kp;

namespace {

int bits(uint32_t word) { return __builtin_popcount(word); }

// The use cases' LED light on every lane and their LED settings. LED_REF is each channel's nominal TOTAL, the
// ideal TOTAL of the light the harness makes, so no reference is taken from the design's own LED_MEAN.
LedSetup light_every_lane(Harness& h, const LedLight& light) {
    h.set_led_light(light);
    h.set_lit(0xFFFF);
    LedSetup setup = use_case_led(h.led_nominal_total(0));
    for (int c = 0; c < kNumChannels; c++)
        setup.reference[c] = uint32_t(h.led_nominal_total(c));
    return setup;
}

// An LED event is REJECT with its LED bit set, whatever else it has
void check_led_records(Harness& h, size_t min_fires) {
    size_t led = 0, wrong = 0;
    for (const Record& record : h.received) {
        if (!KP_REC_LED(record.data())) continue;
        led++;
        wrong += KP_REC_CLASS(record.data()) != KP_CLASS_REJECT;
    }
    int good = 0, busy = 0, missed = 0, outliers = 0;
    for (const LedFire& fire : h.led().fires()) {
        good += bits(fire.good);
        busy += bits(fire.busy);
        missed += bits(fire.missed);
        outliers += bits(fire.outlier);
    }
    size_t updates = 0;
    for (const LedUpdate& update : h.led().updates())
        updates += !update.cancelled;
    std::printf("LED: %zu fires, %zu LED records, first LED events good %d, outliers %d, busy %d, missed %d, "
                "%zu gain updates\n",
                h.led().fires().size(), led, good, outliers, busy, missed, updates);
    h.bench.check(wrong == 0, "%zu LED records not REJECT", wrong);
    expect_corner(h, h.led().fires().size() >= min_fires && led >= min_fires * kNumChannels / 2,
                  "LED fires lighting every channel");
}

// Use case 1

// 1 Mcps Poisson pulses on every channel, AXI ready low half the time in runs of up to 1,000 cycles and the
// widest coincidence window on the full build, with the LED lighting every channel. Blocks of four fires
// let the gains move within the short run.
void led_use_case_rate_run(Harness& h, uint64_t cycles) {
    LedSetup setup = light_every_lane(h, LedLight{});
    setup.avg = 2;
    h.reset();
    h.led_setup(setup);
    h.standard_setup(0);
    h.start_ring(16384);
    h.set_run(true);
    h.axi.max_run = 1000;
    if (kFullBuild) h.expect_write(KP_COINC_WINDOW, KP_COINC_WINDOW_MAX, false, "coincidence window");
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[size_t(c)].poisson(1.0 / 500, first, first + int64_t(cycles), 0.4, 300, 3000);
    h.run(cycles + 500);
    finish_checks(h);

    const RingCounters ring = h.ring_counters();
    const uint64_t rob_drops = rob_drop_total(h);
    const uint32_t latency = h.read(KP_CLASS_LATENCY_MAX) & 0xFF;
    std::printf("use case 1 with the LED: %llu triggers, %zu records, ROB drops %llu, ring drops %u, "
                "CLASS_LATENCY_MAX %u cycles\n",
                (unsigned long long)h.model.triggers(), h.received.size(), (unsigned long long)rob_drops,
                ring.drop_full + ring.drop_error + ring.drop_disabled, latency);
    h.bench.check(rob_drops == 0 && ring.drop_full + ring.drop_error + ring.drop_disabled == 0,
                  "drops with the LED on");
    h.bench.check(latency <= 40, "CLASS_LATENCY_MAX %u above 40 with the LED on", latency);
    check_led_records(h, size_t(cycles / 8192) - 1);
}

void led_use_case_rate_short(Harness& h) { led_use_case_rate_run(h, 200000); }
void led_use_case_rate(Harness& h) { led_use_case_rate_run(h, 2000000); }

// Use case 2

// The fault mix of use case 2 as its own test runs it, with the LED set up after each of its resets. Its
// harm rules judge the LED light like any other pulse, so an event with LED light in its span must be REJECT.
void led_use_case_faults(Harness& h) {
    const LedSetup setup = light_every_lane(h, LedLight{});
    h.after_reset = [&h, setup]() { h.led_setup(setup); };
    extra_top_tests().at("use_case_faults").run(h);
    h.after_reset = nullptr;
    check_led_records(h, 20);

    // Physics events with LED light inside their gates
    const int lag = h.led_light[0].lag;
    std::map<std::pair<int, uint64_t>, const uint32_t*> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record.data();
    int lit = 0, lit_neutron = 0;
    for (const Event& event : h.model.events()) {
        if (event.led) continue;
        const auto found = by_event.find({event.channel, event.timestamp});
        if (found == by_event.end()) continue;
        bool inside = false;
        for (int64_t fire : h.fires_seen)
            inside |= fire + lag >= event.t - 8 && fire + lag <= event.t + 199;
        lit += inside;
        lit_neutron += inside && KP_REC_CLASS(found->second) == KP_CLASS_NEUTRON;
    }
    std::printf("physics events with LED light in their gates %d, NEUTRON %d\n", lit, lit_neutron);
    h.bench.check(lit_neutron == 0, "%d events with LED light in their gates NEUTRON", lit_neutron);
    expect_corner(h, lit >= 5, "LED light inside physics events");
}

// Use case 3, live time

// 2 Mcps per channel with STEP_ARM set, as in use case 3's own live-time run, and the LED on every channel.
// The harness's true live time leaves out every window index of a masked channel, which counts as dead.
void led_live_time_step(Harness& h) {
    constexpr int kIntervals = 2;
    constexpr int64_t kInterval = 50000;
    const LedSetup setup = light_every_lane(h, LedLight{});
    const size_t hooks = h.after_edge.size();
    h.reset();
    RateHost host(h);
    std::vector<std::vector<int16_t>> driven(kNumChannels);
    h.after_edge.push_back([&h, &driven]() {
        for (int c = 0; c < kNumChannels; c++)
            driven[size_t(c)].push_back(h.lane_sample(c).x);
    });
    h.led_setup(setup);
    start_with(
        h,
        [](int, ChannelSetup& s) {
            s.word[0] = KP_CH_CTRL_ENABLE | KP_CH_CTRL_BL_LOG2(8) | KP_CH_CTRL_TAIL_GUARD(128);
            s.word[1] = KP_CH_ARM_THR(40) | KP_CH_ARM_FREEZE(1024) | KP_CH_ARM_STEP;
            s.word[3] = KP_CH_TIMING_ARM_TMO(6) | KP_CH_TIMING_HOLDOFF(64);
        },
        65536);

    // PPS edges 200 samples into the pulses and every interval after
    const int64_t run_index = h.model.index();
    const int64_t pulses_end = run_index + kIntervals * kInterval + 600;
    for (Lane& lane : h.lanes)
        lane.poisson(1.0 / 250, run_index + 200, pulses_end, 0.4, 300, 3000);
    for (int64_t pps = run_index + 400; pps <= run_index + 400 + kIntervals * kInterval; pps += kInterval) {
        pps_pulse(h, pps);
        run_until(h, pps);
        host.read_after(pps);
    }
    run_until(h, pulses_end + 200);
    const int64_t end = h.model.index();
    host.check(~0ull);

    const auto& latches = host.model().latches();
    const int lag = RateModel::kLiveLag;
    double worst = 0;
    int over = 0, compared = 0, worst_channel = 0;
    int64_t window_indices = 0;
    for (int c = 0; c < kNumChannels; c++) {
        std::vector<double> samples;
        for (int64_t n = run_index - TrueLiveTime::kLead; n < end; n++)
            samples.push_back(64.0 * (double(driven[size_t(c)][size_t(n)]) - h.lanes[size_t(c)].true_offset()));
        const TrueLiveTime truth(samples, h.model.channel(c).config, run_index, end);
        auto true_live = [&](int64_t from, int64_t to) {
            int64_t live = int64_t(truth.live(from, to));
            for (int64_t fire : h.fires_seen) {
                const int64_t low = std::max(from, fire + setup.delay);
                const int64_t high = std::min(to, fire + setup.delay + setup.window);
                if (low >= high) continue;
                live -= int64_t(truth.live(low, high));
                window_indices += c == 0 ? high - low : 0;
            }
            return double(live);
        };
        for (const LatchedSet& set : host.sets()) {
            const size_t i = size_t(set.latches) - 1;
            if (set.latches < 2 || i >= latches.size()) continue;
            const double want = true_live(latches[i - 1].edge - lag, latches[i].edge - lag);
            const double seen = double(set.counts.live[c]);
            const double error = std::fabs(seen - want) / want;
            if (error > worst) {
                worst = error;
                worst_channel = c;
            }
            over += error > 0.001;
            compared++;
            h.bench.check(error <= 0.001, "interval %u channel %d: LIVE %.0f, true live %.0f (%.4f%%)", set.latches, c,
                          seen, want, 100 * error);
        }
    }
    h.after_edge.resize(hooks);
    finish_checks(h);
    std::printf("live time with the LED: worst error %.4f%% on channel %d, %d of %d channel intervals over 0.1%%, "
                "%lld window indices of channel 0 left out\n",
                100 * worst, worst_channel, over, compared, (long long)window_indices);
    expect_corner(h, compared == kIntervals * kNumChannels, "every interval of every channel read");
    expect_corner(h, window_indices >= 10 * setup.window, "LED windows inside the intervals");
    check_led_records(h, 10);
}

// Use case 4

// LED registers changed mid-run by an edge hook, around the test's own commits and swaps. Each change waits
// for its moment in the fire period, and the model decides every write.
class LedChanges {
  public:
    LedChanges(Harness& h, const LedSetup& setup) : h_(h), setup_(setup) {
        h.after_edge.push_back([this]() { edge(); });
    }

    void report() const {
        int cancelled = 0;
        for (const LedUpdate& update : h_.led().updates())
            cancelled += update.cancelled;
        std::printf("LED changes: %d steps, GAIN writes accepted %d and refused %d, TRACK cleared over queued updates "
                    "%d, LED_AVG changed mid-block %d, LED_REF written during an update %d, updates cancelled %d\n",
                    step_, count_[kGainAccepted], count_[kGainRefused], count_[kTrackCleared], count_[kAvgMidBlock],
                    count_[kReferenceInUpdate], cancelled);
        h_.bench.check(count_[kAgainstModel] == 0, "%d LED writes answered against the model", count_[kAgainstModel]);
        expect_corner(h_, count_[kGainAccepted] > 0 && count_[kGainRefused] > 0, "GAIN writes accepted and refused");
        expect_corner(h_, count_[kTrackCleared] > 0 && cancelled > 0, "TRACK cleared over queued updates");
        expect_corner(h_, count_[kAvgMidBlock] > 0 && count_[kReferenceInUpdate] > 0,
                      "LED_AVG changed mid-block and LED_REF during an update");
    }

  private:
    enum Tag { kPlain, kGain, kReference, kTrack, kAvg };
    enum Count { kAgainstModel, kGainAccepted, kGainRefused, kTrackCleared, kAvgMidBlock, kReferenceInUpdate, kCounts };

    // The LED events of a fire are all admitted long before the engine starts at f + 4096, so writes at
    // f + 3000 or under an update never meet an admission and the model can order them. Pending bits
    // are set at the admissions, so they alone do not mark a quiet moment.
    static constexpr int64_t kQuiet = 3000;
    static constexpr int kSteps = 6;

    void edge() {
        const LedModel& led = h_.led();
        for (const auto& [access, tag] : posted_) {
            if (!access->done || access->aborted) continue;
            count_[kAgainstModel] += access->slverr == access->model_accepts;
            if (tag == kGain) count_[access->slverr ? kGainRefused : kGainAccepted]++;
            if (tag == kReference) count_[kReferenceInUpdate] += led.update_in_flight();
            bool mid_block = false;
            for (int c = 0; c < kNumChannels; c++)
                mid_block |= led.channel(c).count > 0;
            if (tag == kAvg) count_[kAvgMidBlock] += mid_block;
        }
        posted_.erase(std::remove_if(posted_.begin(), posted_.end(), [](const auto& p) { return p.first->done; }),
                      posted_.end());

        const int64_t n = h_.model.index() - 1;
        const int64_t fire = led.last_fire();
        if (!posted_.empty() || led.fires().empty() || fire == served_) return;
        const uint32_t control = KP_LED_CTRL_ENABLE | KP_LED_CTRL_SCALE;
        switch (step_ % kSteps) {
        case 0:
            // TRACK set: a GAIN write is refused, and LED_REF moves under an update in flight
            if (!led.update_in_flight()) return;
            post(KP_LED_GAIN(2), 0x4200, kGain);
            post(KP_LED_REF(5), setup_.reference[5] + setup_.reference[5] / 100, kReference);
            break;
        case 1:
            // TRACK cleared under an update with more queued, then GAIN written at once
            if (led.pending() == 0 || !led.update_in_flight()) return;
            post(KP_LED_CTRL, control, kTrack);
            post(KP_LED_GAIN(12), 0x4400, kGain);
            post(KP_LED_GAIN(3), 0x3C00, kGain);
            count_[kTrackCleared]++;
            break;
        case 2:
            if (n < fire + kQuiet) return;
            post(KP_LED_AVG, 2, kAvg);
            post(KP_LED_SMOOTH, 0, kPlain);
            break;
        case 3:
            if (n < fire + kQuiet) return;
            post(KP_LED_CTRL, control | KP_LED_CTRL_TRACK, kTrack);
            post(KP_LED_LOW, uint32_t(setup_.low + setup_.low / 4), kPlain);
            break;
        case 4:
            if (n < fire + kQuiet) return;
            post(KP_LED_DELAY, 18, kPlain);
            post(KP_LED_WINDOW, 8, kPlain);
            post(KP_LED_PERIOD, 9000, kPlain);
            break;
        default:
            if (n < fire + kQuiet) return;
            post(KP_LED_AVG, uint32_t(setup_.avg), kAvg);
            post(KP_LED_SMOOTH, uint32_t(setup_.smooth), kPlain);
            post(KP_LED_LOW, uint32_t(setup_.low), kPlain);
            post(KP_LED_DELAY, uint32_t(setup_.delay), kPlain);
            post(KP_LED_WINDOW, uint32_t(setup_.window), kPlain);
            post(KP_LED_PERIOD, setup_.period, kPlain);
            break;
        }
        served_ = fire;
        step_++;
    }

    void post(uint32_t address, uint32_t data, Tag tag) { posted_.emplace_back(h_.post(address, data, true), tag); }

    Harness& h_;
    LedSetup setup_;
    std::vector<std::pair<std::shared_ptr<ApbAccess>, Tag>> posted_;
    int64_t served_ = -1;
    int step_ = 0;
    int count_[kCounts] = {};
};

// Use case 4 as its own test runs it, with blocks of two fires so that updates come often, and the LED
// registers changed under it
void led_reconfigure(Harness& h) {
    LedSetup setup = light_every_lane(h, LedLight{});
    setup.avg = 1;
    h.after_reset = [&h, setup]() { h.led_setup(setup); };
    const size_t hooks = h.after_edge.size();
    LedChanges changes(h, setup);
    extra_top_tests().at("reconfigure").run(h);
    h.after_reset = nullptr;
    changes.report();
    h.after_edge.resize(hooks);
    check_led_records(h, 15);
}

// Drift runs

// Detector gains ramp by +ramp on channels 0 to 7 and -ramp on the rest over the ramp's updates, counted in
// whole blocks of fires from the first fire, and one channel steps by +step in the middle of a block. The
// targets are checked over the updates after the first `before`.
struct DriftPlan {
    int avg = 4;
    int before = 10;
    int ramp = 60;
    int after = 2;
    int step_update = 40;
    double ramp_size = 0.10;
    double step_size = 0.05;
    int step_channel = 3;
    int settle = 4;
    // Physics pulses: 600 samples apart at least plus an exponential gap, so the mean spacing is this
    double spacing = 10000;
    double line_share = 0.25;
    double line_amplitude = 1500;
    double led_amplitude = 2500;
    // Limits: line peak and rms gain error as fractions, the step's error below settle_limit within `settle`
    // updates, and the change of gammas classed NEUTRON against the run without drift, in events
    double line_limit = 0.01;
    double rms_limit = 0.005;
    double settle_limit = 0.01;
    int neutron_events = 0;
    bool drift = true;
};

// 72 updates of 16 fires (9,437,184 cycles): 10 before the ramp, the ramp of 10 % over 60, and 2 after, with
// the step at update 40. At 50 kcps a channel about 5 % of the fires find a physics pulse near the LED (the
// pile-up windows reach 255 samples before the gate and 64 after it), so each channel completes about 68
// blocks in the run.
DriftPlan long_drift() { return DriftPlan{}; }

// Blocks of two fires: one update before a 2 % ramp over two, two after it, and the step in the second block,
// so 10 fires a pass. A block averages the LED's spread to 1.4 %, which LED_SMOOTH 1 leaves at about 0.8 % rms
// in the gain, the step's transient fills most of the short accumulation on its channel, and a channel's line
// holds about six pulses. A physics pulse that starts within a few samples of the LED light merges with it,
// so the pile-up inspector cannot flag it, and it moves a block of two by up to 10 %. The limits are looser
// for that: 5 % for the line, 2 % rms, and the step below 3 % within three updates. Pulses come every 5,000
// samples, half of them on the line, and with about 80 gammas a pass the run without drift may class at most
// two more or fewer NEUTRON.
DriftPlan short_drift() {
    DriftPlan plan;
    plan.avg = 1;
    plan.before = 1;
    plan.ramp = 2;
    plan.after = 2;
    plan.step_update = 1;
    plan.settle = 3;
    plan.ramp_size = 0.02;
    plan.spacing = 5000;
    plan.line_share = 0.5;
    plan.line_limit = 0.05;
    plan.rms_limit = 0.02;
    plan.settle_limit = 0.03;
    plan.neutron_events = 2;
    return plan;
}

enum PulseKind : uint8_t { kGammaPulse, kNeutronPulse, kLinePulse };

struct PhysicsPulse {
    double start;
    PulseKind kind;
};

// Mean TOTAL over the gate from -8 to 199, in 1/64 LSB, of a pulse whose start falls anywhere between two
// samples. Sampling a 1-sample rise at whole indices moves a single pulse's TOTAL by up to 1.5 %.
double average_total(Pulse pulse) {
    constexpr int kPhases = 64;
    double sum = 0;
    for (int k = 0; k < kPhases; k++) {
        pulse.start = -double(k) / kPhases;
        for (int n = 0; n < 208; n++)
            sum += Lane::pulse_value(pulse, double(n));
    }
    return 64.0 * sum / kPhases;
}

// Centroid within 4 % of the estimate, from a start, until it settles
double line_peak(const std::vector<double>& values, double start) {
    double peak = start;
    for (int pass = 0; pass < 8; pass++) {
        double sum = 0;
        size_t count = 0;
        for (double v : values)
            if (std::fabs(v / peak - 1) <= 0.04) {
                sum += v;
                count++;
            }
        if (count == 0) return 0;
        peak = sum / double(count);
    }
    return peak;
}

double quantile(std::vector<double> values, double q) {
    if (values.empty()) return 0;
    std::sort(values.begin(), values.end());
    return values[size_t(q * double(values.size() - 1))];
}

struct DriftResult {
    // Class of every use-case-3 gamma in pulse order, 255 where it has no record of its own
    std::vector<uint8_t> gamma_class;
    int gammas = 0;
    int gammas_neutron = 0;
};

// One pass: set-up, the physics pulses, the fires, the model checks, then the figures
DriftResult drift_pass(Harness& h, const DriftPlan& plan) {
    const auto wall_start = std::chrono::steady_clock::now();
    LedLight light;
    light.shape = psd_gamma();
    light.amplitude = plan.led_amplitude;
    light.spread = 0.02;
    LedSetup setup = light_every_lane(h, light);
    setup.avg = plan.avg;
    setup.smooth = 1;

    h.seed_lanes(h.seed);
    h.reset();
    h.received.clear();
    h.led_setup(setup);
    const int64_t first_fire = h.model.index() - 1 + int64_t(setup.period);
    const int64_t update_cycles = int64_t(setup.period) << plan.avg;
    const int64_t ramp_first = first_fire + plan.before * update_cycles - int64_t(setup.period) / 4;
    const int64_t ramp_last = ramp_first + plan.ramp * update_cycles;
    const int64_t step_index = first_fire + plan.step_update * update_cycles + update_cycles / 2;
    for (int c = 0; c < kNumChannels; c++) {
        std::function<double(int64_t)> gain;
        if (plan.drift) {
            const double sign = c < 8 ? 1.0 : -1.0;
            const double step = c == plan.step_channel ? plan.step_size : 0.0;
            gain = [=](int64_t n) {
                const double part =
                    std::clamp(double(n - ramp_first) / double(ramp_last - ramp_first), 0.0, 1.0);
                return (1.0 + sign * plan.ramp_size * part) * (n >= step_index ? 1.0 + step : 1.0);
            };
        }
        h.set_gain_drift(c, gain);
    }

    // Use case 3's channel set and forest, with the pile-up inspector on so that a physics pulse near the
    // LED spoils that fire's LED event instead of entering the sum
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup s = psd_channel(h.lanes[size_t(c)].offset());
        s.word[11] = kUseCasePileup;
        h.configure_channel(c, s);
    }
    h.commit();
    h.load_bank(1, psd_forest());
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(65536);
    h.set_run(true);

    // Use case 3's populations and amplitudes, and the line
    const int fires = (plan.before + plan.ramp + plan.after) << plan.avg;
    const int64_t last_fire = first_fire + int64_t(fires - 1) * int64_t(setup.period);
    const double scale = 1.0 / 18446744073709551616.0;
    std::vector<PhysicsPulse> physics[kNumChannels];
    for (int c = 0; c < kNumChannels; c++) {
        std::mt19937_64 random(named_seed("led_drift" + std::to_string(c), h.seed));
        auto uniform = [&random, scale]() { return (double(random()) + 1.0) * scale; };
        double time = double(h.model.index() + 500);
        for (;;) {
            time += 600.0 - std::log(uniform()) * (plan.spacing - 600.0);
            if (time > double(last_fire + 4000)) break;
            Pulse p;
            p.start = time;
            PulseKind kind = kLinePulse;
            if (uniform() < plan.line_share) {
                p.amplitude = plan.line_amplitude;
                p.shape = psd_gamma();
            } else {
                p.neutron = uniform() < 0.4;
                kind = p.neutron ? kNeutronPulse : kGammaPulse;
                p.shape = p.neutron ? psd_neutron() : psd_gamma();
                p.amplitude = std::min(3000.0, 100.0 - 400.0 * std::log(uniform()));
            }
            h.lanes[size_t(c)].add_pulse(p);
            physics[c].push_back(PhysicsPulse{time, kind});
        }
    }

    // Fires, with the LED page against the model after every block. The LED goes off after the last
    // block's updates, before the next fire.
    const int block = 1 << plan.avg;
    int blocks_checked = 0;
    while (h.model.index() < last_fire + 5800) {
        h.run(1000);
        const int count = int(h.led().fires().size());
        if (count % block == 0 && count / block > blocks_checked && h.model.index() >= h.led().last_fire() + 5800) {
            h.check_led("after a block");
            blocks_checked = count / block;
        }
    }
    h.bench.check(h.led_write(KP_LED_CTRL, KP_LED_CTRL_TRACK | KP_LED_CTRL_SCALE, "LED off"), "LED off refused");
    finish_checks(h);
    h.bench.check(h.fires_seen.size() == size_t(fires) && h.fires_seen.front() == first_fire,
                  "%zu fires from edge %lld, planned %d from %lld", h.fires_seen.size(),
                  (long long)(h.fires_seen.empty() ? -1 : h.fires_seen.front()), fires, (long long)first_fire);
    check_led_records(h, size_t(fires));

    // Records by event
    std::map<std::pair<int, uint64_t>, const uint32_t*> by_event;
    for (const Record& record : h.received)
        by_event[{int(KP_REC_CHANNEL(record.data())), KP_REC_TIMESTAMP(record.data())}] = record.data();

    // Gain error at every update, from its write edge, per channel
    std::vector<std::pair<int64_t, double>> errors[kNumChannels];
    for (const LedUpdate& update : h.led().updates())
        if (!update.cancelled)
            errors[update.channel].emplace_back(
                update.write_edge(), h.true_gain(update.channel, update.write_edge()) * update.result / 16384.0 - 1);
    double square = 0, mean = 0, worst_channel_rms = 0;
    int counted = 0, fewest = INT32_MAX;
    for (int c = 0; c < kNumChannels; c++) {
        fewest = std::min(fewest, int(errors[c].size()));
        double channel_square = 0;
        int channel_count = 0;
        for (size_t k = size_t(plan.before); k < errors[c].size(); k++) {
            square += errors[c][k].second * errors[c][k].second;
            mean += errors[c][k].second;
            channel_square += errors[c][k].second * errors[c][k].second;
            channel_count++;
        }
        counted += channel_count;
        worst_channel_rms = std::max(worst_channel_rms, std::sqrt(channel_square / std::max(channel_count, 1)));
    }
    const double rms = std::sqrt(square / std::max(counted, 1));
    std::printf("gain error over %d updates after the first %d of each channel: rms %.3f %%, mean %+.3f %%, worst "
                "channel rms %.3f %%; fewest updates on a channel %d\n",
                counted, plan.before, 100 * rms, 100 * mean / std::max(counted, 1), 100 * worst_channel_rms, fewest);

    // The step, from the first update after it
    const auto& stepped = errors[plan.step_channel];
    size_t after_step = 0;
    while (after_step < stepped.size() && stepped[after_step].first <= step_index)
        after_step++;
    std::printf("channel %d after its %+.0f %% step:", plan.step_channel, 100 * plan.step_size);
    for (size_t k = after_step; k < std::min(stepped.size(), after_step + 6); k++)
        std::printf(" %+.2f", 100 * stepped[k].second);
    std::printf(" %%\n");
    size_t settled = after_step;
    while (settled < stepped.size() && std::fabs(stepped[settled].second) >= plan.settle_limit)
        settled++;
    const int settle_updates = int(settled - after_step) + 1;

    // Spectra: the line's records after each channel's first updates, scaled by the block and unscaled from
    // the model's raw features
    Pulse line;
    line.amplitude = plan.line_amplitude;
    line.shape = psd_gamma();
    const double nominal = average_total(line);
    double worst_line = 0;
    int fewest_lines = INT32_MAX;
    DriftResult result;
    std::vector<std::pair<double, const Event*>> matched[kNumChannels];
    const std::vector<Event> events = h.model.events();
    for (const Event& event : events) {
        if (event.led) continue;
        const auto& list = physics[event.channel];
        const auto low = std::lower_bound(list.begin(), list.end(), double(event.t - 8),
                                          [](const PhysicsPulse& p, double at) { return std::floor(p.start) < at; });
        if (low == list.end() || std::floor(low->start) > double(event.t + 1)) continue;
        const auto next = low + 1;
        if (next != list.end() && std::floor(next->start) <= double(event.t + 1)) continue;
        matched[event.channel].emplace_back(low->start, &event);
    }
    std::printf("channel  lines  peak  unscaled: mean  5 to 95 %%\n");
    for (int c = 0; c < kNumChannels; c++) {
        const int64_t from = errors[c].size() >= size_t(plan.before) && plan.before > 0
                                 ? errors[c][size_t(plan.before) - 1].first
                                 : INT64_MAX;
        std::vector<double> scaled, raw;
        std::map<double, uint8_t> classes;
        for (const auto& [start, event] : matched[c]) {
            const auto record = by_event.find({c, event->timestamp});
            if (record == by_event.end()) continue;
            const auto kind = std::lower_bound(physics[c].begin(), physics[c].end(), start,
                                               [](const PhysicsPulse& p, double at) { return p.start < at; })
                                  ->kind;
            const uint32_t cls = KP_REC_CLASS(record->second);
            if (kind == kGammaPulse) classes[start] = uint8_t(cls);
            if (kind != kLinePulse || event->t < from || cls == KP_CLASS_REJECT || KP_REC_VETO(record->second))
                continue;
            scaled.push_back(double(int32_t(KP_REC_TOTAL(record->second))));
            raw.push_back(double(event->raw[0]));
        }
        for (const PhysicsPulse& p : physics[c]) {
            if (p.kind != kGammaPulse) continue;
            const auto found = classes.find(p.start);
            const uint8_t cls = found == classes.end() ? 255 : found->second;
            result.gamma_class.push_back(cls);
            result.gammas += cls != 255;
            result.gammas_neutron += cls == KP_CLASS_NEUTRON;
        }
        const double peak = line_peak(scaled, nominal) / nominal - 1;
        double raw_mean = 0;
        for (double v : raw)
            raw_mean += v / nominal - 1;
        raw_mean /= double(std::max<size_t>(raw.size(), 1));
        std::printf("%7d %6zu %+6.2f%% %+14.2f%% %+6.2f to %+.2f%%\n", c, scaled.size(), 100 * peak, 100 * raw_mean,
                    100 * (quantile(raw, 0.05) / nominal - 1), 100 * (quantile(raw, 0.95) / nominal - 1));
        worst_line = std::max(worst_line, std::fabs(peak));
        fewest_lines = std::min(fewest_lines, int(scaled.size()));
    }
    const double gamma_share = 100.0 * result.gammas_neutron / std::max(result.gammas, 1);
    const double wall = std::chrono::duration<double>(std::chrono::steady_clock::now() - wall_start).count();
    std::printf("%s: line peak worst %.2f %% from nominal (limit %.1f %%), rms gain error %.3f %% (limit %.2f %%), "
                "channel %d below %.1f %% from the %d. update after the step (limit %d), gammas classed NEUTRON %d of %d "
                "(%.3f %%), %lld cycles in %.0f s\n",
                plan.drift ? "drift" : "no drift", 100 * worst_line, 100 * plan.line_limit, 100 * rms,
                100 * plan.rms_limit, plan.step_channel, 100 * plan.settle_limit, settle_updates, plan.settle,
                result.gammas_neutron, result.gammas, gamma_share, (long long)h.model.index(), wall);

    h.bench.check(worst_line <= plan.line_limit, "line peak %.2f %% from nominal", 100 * worst_line);
    h.bench.check(rms <= plan.rms_limit, "rms gain error %.3f %%", 100 * rms);
    if (plan.drift)
        h.bench.check(settle_updates <= plan.settle && settled < stepped.size(),
                      "channel %d falls below %.1f %% only at the %d. update after its step", plan.step_channel,
                      100 * plan.settle_limit, settle_updates);
    expect_corner(h, fewest > plan.before + 1, "updates after the first ones on every channel");
    expect_corner(h, fewest_lines >= 2, "line records after the first updates on every channel");
    expect_corner(h, blocks_checked >= 2, "the LED page read against the model after the blocks");
    return result;
}

// The short run: the same pulses without drift, then with it, every record, gain and count against the model
void led_drift_short(Harness& h) {
    DriftPlan plan = short_drift();
    plan.drift = false;
    const DriftResult steady = drift_pass(h, plan);
    plan.drift = true;
    const DriftResult drift = drift_pass(h, plan);
    std::printf("gammas classed NEUTRON: %d of %d without drift, %d of %d with it (limit %d more or fewer)\n",
                steady.gammas_neutron, steady.gammas, drift.gammas_neutron, drift.gammas, plan.neutron_events);
    h.bench.check(std::abs(drift.gammas_neutron - steady.gammas_neutron) <= plan.neutron_events,
                  "gammas classed NEUTRON %d with drift, %d without", drift.gammas_neutron, steady.gammas_neutron);
    expect_corner(h, steady.gammas >= 50, "use-case-3 gammas in the short run");
}

// The long runs, one with drift and one without, each leaving the class of every use-case-3 gamma in
// FOLDER/gammas.bin for dv/uc3/led_drift_compare.py
void write_gammas(Harness& h, const DriftResult& result) {
    const std::string match = h.bench.dut->contextp()->commandArgsPlusMatch("out=");
    h.bench.check(!match.empty(), "no +out=FOLDER for the gamma classes");
    if (match.empty()) return;
    std::ofstream out(match.substr(5) + "/gammas.bin", std::ios::binary);
    out.write(reinterpret_cast<const char*>(result.gamma_class.data()), std::streamsize(result.gamma_class.size()));
    h.bench.check(bool(out), "cannot write %s/gammas.bin", match.substr(5).c_str());
}

void led_drift(Harness& h) { write_gammas(h, drift_pass(h, long_drift())); }

void led_drift_steady(Harness& h) {
    DriftPlan plan = long_drift();
    plan.drift = false;
    write_gammas(h, drift_pass(h, plan));
}

const TopTestEntry kTests[] = {
    {"led_use_case_rate_short", led_use_case_rate_short, 600000},
    {"led_use_case_rate", led_use_case_rate, 6000000},
    {"led_use_case_faults", led_use_case_faults, 800000},
    {"led_live_time_step", led_live_time_step, 400000},
    {"led_reconfigure", led_reconfigure, 1500000},
    {"led_drift_short", led_drift_short, 400000},
    {"led_drift", led_drift, 11000000},
    {"led_drift_steady", led_drift_steady, 11000000},
};

}  // namespace
