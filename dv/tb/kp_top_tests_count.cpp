// Top-level tests of the histograms, the rate counters and coincidence
#include <algorithm>
#include <cmath>
#include <functional>
#include <memory>

#include "../model/kp_model_hist.h"
#include "../model/kp_model_rate.h"
#include "kp_harness.h"
#include "kp_true_live.h"

using namespace kp;

namespace {

constexpr bool kFullBuild = TB_ENABLE_COINC && TB_ENABLE_WAVE && TB_ENABLE_PSD_MAP;

void check_corner(Harness& h, bool reached, const char* corner) {
    h.bench.check(reached, "stimulus missed its corner: %s", corner);
}

// Back-to-back reads of consecutive words; each access takes two cycles plus the wait states
std::vector<uint32_t> read_words(Harness& h, uint32_t address, size_t count, size_t* refused = nullptr) {
    std::vector<std::shared_ptr<ApbAccess>> accesses;
    accesses.reserve(count);
    std::vector<uint32_t> words(count, 0);
    size_t errors = 0;
    const size_t batch = 256;
    for (size_t first = 0; first < count; first += batch) {
        accesses.clear();
        for (size_t i = first; i < std::min(count, first + batch); i++)
            accesses.push_back(h.post(address + uint32_t(4 * i), 0, false));
        while (!accesses.back()->done)
            h.cycle();
        for (size_t i = 0; i < accesses.size(); i++) {
            words[first + i] = accesses[i]->rdata;
            errors += accesses[i]->slverr || accesses[i]->aborted;
        }
    }
    if (refused) *refused = errors;
    return words;
}

uint64_t read48(Harness& h, uint32_t address) {
    const uint64_t low = h.read(address);
    const uint64_t high = h.read(address + 4) & 0xFFFF;
    return high << 32 | low;
}

// PPS high for width cycles from an index; an edge is taken at the first of them
void pps_pulse(Harness& h, int64_t index, int width = 3) { h.pps_pulses.push_back({index, width}); }

bool pps_at(const Harness& h, int64_t index) {
    for (const auto& pulse : h.pps_pulses)
        if (index >= pulse.first && index < pulse.first + pulse.second) return true;
    return false;
}

// The rate model follows every edge the block model takes
void attach_rate_model(Harness& h, RateModel& rate) {
    rate.reset();
    h.after_edge.push_back([&h, &rate]() {
        const int64_t n = h.model.index() - 1;
        rate.edge(h.model, n, pps_at(h, n));
    });
}

// The standard set-up with changes to the channel words, run started
void start_with(Harness& h, const std::function<void(int, ChannelSetup&)>& change, uint32_t ring_bytes = 16384) {
    for (int c = 0; c < kNumChannels; c++) {
        ChannelSetup setup = standard_channel(h.lanes[c].offset());
        change(c, setup);
        h.configure_channel(c, setup);
    }
    h.commit();
    h.load_bank(1, shape_forest(8, false));
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(ring_bytes);
    h.set_run(true);
}

void start(Harness& h, uint32_t ring_bytes = 16384) {
    start_with(h, [](int, ChannelSetup&) {}, ring_bytes);
}

void finish_checks(Harness& h, const CheckOptions& options = {}) {
    h.drain();
    h.check_records(options);
    h.check_counters(options);
}

// Live time

// A pulse triggers within five edges of its arm. An arm on noise riding the tail of a piled-up
// pulse never triggers, and a short timeout keeps the dead time it costs small.
constexpr int kArmTimeout = 6;

// Use case 3's live-time part: 2 Mcps per channel, PPS intervals of a fixed length, and every
// channel's live cycles within 0.1% of the live time the harness finds from its own stimulus
void live_time_run(Harness& h, int intervals, int64_t interval) {
    RateModel rate;
    h.reset();
    attach_rate_model(h, rate);
    std::vector<std::vector<int16_t>> driven(kNumChannels);
    h.after_edge.push_back([&h, &driven]() {
        for (int c = 0; c < kNumChannels; c++)
            driven[size_t(c)].push_back(h.lane_sample(c).x);
    });
    start_with(h, [](int, ChannelSetup& s) { s.word[3] = KP_CH_TIMING_ARM_TMO(kArmTimeout) | KP_CH_TIMING_HOLDOFF(64); },
               65536);
    const int64_t run_index = h.model.index();

    const int64_t first = run_index + 200;
    const int64_t last = first + intervals * interval + 400;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 250, first, last, 0.4, 300, 3000);
    for (int i = 0; i <= intervals; i++)
        pps_pulse(h, first + 200 + i * interval);
    h.run(uint64_t(last - h.model.index()) + 200);
    const int64_t end = h.model.index();
    const auto& latches = rate.latches();
    check_corner(h, int(latches.size()) == intervals + 1, "every PPS edge latched");
    double worst = 0, worst_noise_free = 0;
    uint64_t arms = 0, timeouts = 0, noise_free_timeouts = 0;
    for (int c = 0; c < kNumChannels; c++) {
        const ChannelConfig& config = h.model.channel(c).config;
        std::vector<double> samples;
        for (int64_t n = run_index - TrueLiveTime::kLead; n < end; n++)
            samples.push_back(64.0 * (double(driven[size_t(c)][size_t(n)]) - h.lanes[c].offset()));
        const TrueLiveTime truth(samples, config, run_index, end);
        const TrueLiveTime noise_free(TrueLiveTime::pulse_signal(h.lanes[c], run_index, end), config, run_index, end);
        arms += truth.arms();
        timeouts += truth.timeouts();
        noise_free_timeouts += noise_free.timeouts();
        for (size_t i = 1; i < latches.size(); i++) {
            const uint64_t model_live = rate.cycles_of(i).live[c];
            const uint64_t true_live = truth.live(latches[i - 1], latches[i]);
            const double error = std::fabs(double(model_live) - double(true_live)) / double(true_live);
            worst = std::max(worst, error);
            const double ideal = double(noise_free.live(latches[i - 1], latches[i]));
            worst_noise_free = std::max(worst_noise_free, std::fabs(double(model_live) - ideal) / ideal);
            h.bench.check(error <= 0.001, "interval %zu channel %d: model live %llu, true live %llu (%.4f%%)", i, c,
                          (unsigned long long)model_live, (unsigned long long)true_live, 100 * error);
        }
    }
    std::printf("live time: worst error %.4f%% over %d intervals of %lld cycles, %llu arms, %llu arm timeouts\n",
                100 * worst, intervals, (long long)interval, (unsigned long long)arms, (unsigned long long)timeouts);
    std::printf("live time against the noise-free pulse sum: worst error %.4f%%, %llu arm timeouts there\n",
                100 * worst_noise_free, (unsigned long long)noise_free_timeouts);
}

void live_time(Harness& h) { live_time_run(h, 2, 50000); }

void live_time_long(Harness& h) { live_time_run(h, 4, 1000000); }

struct Registrar {
    Registrar() {
        auto& table = extra_top_tests();
        table["live_time"] = {live_time, 400000};
        table["live_time_long"] = {live_time_long, 5000000};
    }
} registrar;

}  // namespace
