// Top-level tests of use cases 3 and 4, and the bank swap and close corners
#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <fstream>

#include "kp_count_host.h"
#include "kp_top_tests_fit.h"

namespace kp {

// Scintillator populations of use case 3, with their own slow decay constants
PulseShape psd_gamma() { return PulseShape{1.0, 3.0, 30.0, 0.08}; }
PulseShape psd_neutron() { return PulseShape{1.0, 3.0, 40.0, 0.16}; }

// Tail-to-total cuts halfway between the two populations, in units of 1/10000
constexpr int kTailCut[3] = {4350, 2670, 1150};

// Peak splits two energy bands, then two levels of tail-to-total tests, so two tests after close
ForestBank psd_forest() {
    ForestBank bank{};
    bank.trees = 8;
    bank.neutron_thr = 6;
    bank.gamma_thr = -6;
    for (int t = 0; t < bank.trees; t++) {
        const int first = t % 3;
        const int second = (t + 1) % 3;
        const int wobble = 40 * (t % 4) - 60;
        const uint16_t a = 10000;
        bank.node[t][0] = node_threshold(5, 64 * (150 + 40 * t), child_node(1), child_node(2));

        // Upper band: cuts as computed; lower band: moved towards gamma, where noise widens both
        bank.node[t][1] = node_ratio(2 + first, 0, a, uint16_t(kTailCut[first] + wobble), child_node(3), child_node(4));
        bank.node[t][2] =
            node_ratio(2 + first, 0, a, uint16_t(kTailCut[first] + wobble + 150), child_node(5), child_node(6));
        bank.node[t][3] = node_ratio(2 + second, 0, a, uint16_t(kTailCut[second]), child_leaf(3), child_leaf(1));
        bank.node[t][4] = node_ratio(2 + second, 0, a, uint16_t(kTailCut[second]), child_leaf(-1), child_leaf(-3));
        bank.node[t][5] = node_ratio(2 + second, 0, a, uint16_t(kTailCut[second] + 100), child_leaf(2), child_leaf(0));
        bank.node[t][6] = node_ratio(2 + second, 0, a, uint16_t(kTailCut[second] + 100), child_leaf(-1), child_leaf(-3));
    }
    return bank;
}

// Standard channel with a 256-sample baseline, as a spectroscopy set-up would use
ChannelSetup psd_channel(int offset_lsb) {
    ChannelSetup setup = standard_channel(offset_lsb);
    setup.word[0] = (setup.word[0] & ~KP_CH_CTRL_BL_LOG2(15)) | KP_CH_CTRL_BL_LOG2(8);
    return setup;
}

namespace {

// Use case 2's set, with every detector on and PU_THR 40, so that the span's stuck rules judge use case 3's clean
// pulses. It keeps use case 3's CH_CTRL (BL_LOG2 8) and tail3 on [60, 199], which the forest tests.
ChannelSetup psd_guarded_channel(int offset_lsb) {
    const ChannelSetup use_case_3 = psd_channel(offset_lsb);
    ChannelSetup setup = use_case_channel(offset_lsb);
    setup.word[0] = use_case_3.word[0];
    setup.word[8] = use_case_3.word[8];
    return setup;
}

// Recovery extrapolates with the neutrons' slow decay of 40 samples. The forest tells the classes apart by
// the slow component, and a neutron's is twice a gamma's share, so a neutron tail extrapolated with the
// gammas' 30 samples loses more than a gamma tail gains with 40.
ChannelSetup psd_recovery_channel(int offset_lsb) {
    ChannelSetup setup = psd_channel(offset_lsb);
    setup.word[11] = kUseCasePileup;
    RecoverySettings settings;
    settings.decay = 40.0;
    set_recovery(setup, settings);
    return setup;
}

// Raw port samples of every channel, for the files the reference classifier reads. With second pulses the
// windows come from a copy of each lane that holds the first pulses alone and draws the same noise.
class SampleTap {
  public:
    static constexpr int kBefore = 320;
    static constexpr int kAfter = 256;
    static constexpr int kLength = kBefore + kAfter;

    struct Window {
        uint8_t channel;
        uint8_t neutron;
        uint16_t second_amplitude;
        uint32_t second_offset;
        double start;
        double amplitude;
        int64_t first;
        uint16_t samples[kLength];
    };

    SampleTap(Harness& h, const std::string& folder, bool separate = false)
        : h_(h), out_(folder + "/pulses.bin", std::ios::binary), separate_(separate) {
        h.bench.check(bool(out_), "cannot write %s/pulses.bin", folder.c_str());
        if (separate)
            for (int c = 0; c < kNumChannels; c++) {
                alone_.push_back(h.lanes[size_t(c)]);
                alone_.back().restart();
            }
        h.after_edge.push_back([this]() { edge(); });
    }

    // Pulses of one channel in time order, each with its second pulse (amplitude 0 for none)
    void expect(int channel, const std::vector<Pulse>& pulses, const std::vector<Pulse>& seconds = {}) {
        pulses_[channel] = pulses;
        seconds_[channel] = seconds;
        if (separate_)
            for (const Pulse& p : pulses)
                alone_[size_t(channel)].add_pulse(p);
    }
    uint64_t written() const { return written_; }
    uint64_t compared() const { return compared_; }

    static uint16_t raw(const LaneSample& lane) {
        return uint16_t((lane.valid ? 0x8000 : 0) | (lane.overrange ? 0x4000 : 0) | (uint16_t(lane.x) & 0x3FFF));
    }

  private:
    void edge() {
        const int64_t n = h_.model.index() - 1;
        for (int c = 0; c < kNumChannels; c++) {
            uint16_t sample = raw(h_.lane_sample(c));
            if (separate_) {
                // Where no second pulse reaches, the copy must give the port's own sample
                const uint16_t alone = raw(alone_[size_t(c)].sample(n));
                if (!second_reaches(c, n)) {
                    h_.bench.check(alone == sample, "channel %d index %lld: lane copy 0x%04x, port 0x%04x", c,
                                   (long long)n, alone, sample);
                    compared_++;
                }
                sample = alone;
            }
            history_[c][size_t(n & (kHistory - 1))] = sample;
            auto& list = pulses_[c];
            while (next_[c] < list.size() && int64_t(std::floor(list[next_[c]].start)) + kAfter - 1 <= n) {
                write(c, list[next_[c]], n);
                next_[c]++;
            }
        }
    }

    // The lane drops a pulse 20 slow decays after its start, and not before the pulses ahead of it, so a
    // second pulse is taken to reach 1,000 samples past its start
    bool second_reaches(int channel, int64_t n) {
        const auto& list = seconds_[channel];
        size_t& first = live_second_[channel];
        while (first < list.size() && (list[first].amplitude == 0 || list[first].start + kReach < double(n)))
            first++;
        for (size_t i = first; i < list.size() && list[i].start < double(n); i++)
            if (list[i].amplitude > 0) return true;
        return false;
    }

    void write(int channel, const Pulse& pulse, int64_t n) {
        Window w{};
        w.channel = uint8_t(channel);
        w.neutron = pulse.neutron;
        if (next_[channel] < seconds_[channel].size()) {
            const Pulse& second = seconds_[channel][next_[channel]];
            w.second_amplitude = uint16_t(std::lround(second.amplitude));
            w.second_offset = second.amplitude > 0 ? uint32_t(std::lround(64 * (second.start - pulse.start))) : 0;
        }
        w.start = pulse.start;
        w.amplitude = pulse.amplitude;
        w.first = int64_t(std::floor(pulse.start)) - kBefore;
        h_.bench.check(w.first >= 0 && n - w.first < kHistory, "pulse window outside the sample history");
        for (int i = 0; i < kLength; i++)
            w.samples[i] = history_[channel][size_t((w.first + i) & (kHistory - 1))];
        out_.write(reinterpret_cast<const char*>(&w), sizeof w);
        written_++;
    }

    static constexpr int kHistory = 1024;
    static constexpr double kReach = 1000;
    Harness& h_;
    std::ofstream out_;
    bool separate_;
    std::vector<Lane> alone_;
    std::vector<Pulse> pulses_[kNumChannels];
    std::vector<Pulse> seconds_[kNumChannels];
    size_t next_[kNumChannels] = {};
    size_t live_second_[kNumChannels] = {};
    uint16_t history_[kNumChannels][kHistory] = {};
    uint64_t written_ = 0;
    uint64_t compared_ = 0;
};
static_assert(sizeof(SampleTap::Window) == 32 + 2 * SampleTap::kLength, "window record layout");

// Output folder from +out=FOLDER
std::string test_folder(Harness& h) {
    const std::string match = h.bench.dut->contextp()->commandArgsPlusMatch("out=");
    h.bench.check(!match.empty(), "no +out=FOLDER for the use-case-3 files");
    return match.empty() ? "." : match.substr(5);
}

// Node words as a JSON list of lists of hex strings, one tree a line
void write_trees(std::ostream& out, const ForestBank& forest, const std::string& indent) {
    out << "[\n";
    for (int t = 0; t < forest.trees; t++) {
        out << indent << "  [";
        for (int n = 0; n < kTreeNodes; n++) {
            char word[24];
            std::snprintf(word, sizeof word, "\"0x%016" PRIx64 "\"", forest.node[t][n]);
            out << (n ? ", " : "") << word;
        }
        out << (t + 1 < forest.trees ? "],\n" : "]\n");
    }
    out << indent << "]";
}

void write_settings(const std::string& folder, const ChannelConfig& config, const ForestBank& forest, uint64_t seed,
                    int pulses) {
    std::ofstream out(folder + "/settings.json");
    const char* names[6] = {"total", "short", "tail1", "tail2", "tail3", "peak"};
    out << "{\n  \"seed\": " << seed << ",\n  \"pulses\": " << pulses << ",\n";
    out << "  \"window_before\": " << SampleTap::kBefore << ",\n  \"window_length\": " << SampleTap::kLength << ",\n";
    out << "  \"arm_thr\": " << config.arm_thr << ",\n  \"bl_log2\": " << config.window_log2() << ",\n";
    out << "  \"cfd_fraction\": " << config.cfd_fraction << ",\n  \"cfd_delay\": " << config.cfd_delay << ",\n";
    out << "  \"arm_timeout\": " << config.arm_timeout << ",\n";
    for (int g = 0; g < 5; g++)
        out << "  \"gate_" << names[g] << "\": [" << config.gate[g].start << ", " << config.gate[g].end << "],\n";
    out << "  \"gate_peak\": [" << config.peak.start << ", " << config.peak.end << "],\n";
    out << "  \"recover\": " << (config.recover ? "true" : "false") << ",\n  \"cut_back\": " << config.cut_back
        << ",\n  \"fit_log2\": " << config.fit_log2 << ",\n  \"recover_min\": " << config.recover_min
        << ",\n  \"recover_margin\": " << config.recover_margin << ",\n  \"fractions\": [" << config.fraction[0] << ", "
        << config.fraction[1] << ", " << config.fraction[2] << ", " << config.decay3 << "],\n";
    out << "  \"check_margin\": " << config.check_margin << ",\n  \"r32\": " << config.decay32 << ",\n";
    out << "  \"neutron_thr\": " << forest.neutron_thr << ",\n  \"gamma_thr\": " << forest.gamma_thr << ",\n";
    out << "  \"trees\": ";
    write_trees(out, forest, "  ");
    out << "\n}\n";
}

// Second pulses in the tail gate of some first pulses, with recovery on
struct PairOptions {
    double share = 0;
    double neutron_share = 0.4;
};

// Use case 3 with the fit. Its templates are the two populations' shapes, sampled over 0 to 127 for the
// standard CFD. Bank 1 holds a forest on the fit features alone and bank 0 the combined forest, whose
// first four trees are those of psd_forest(), with the same window and weights. The run swaps them every
// 20,000 cycles, and every record tells by its BANK which forest classed it.
class PsdFit {
  public:
    static constexpr int kStart = kUseCaseFitStart;
    static constexpr int kLength = kUseCaseFitLength;
    static constexpr int kResidualTree = 7;

    PsdFit() {
        const ChannelConfig config = ChannelConfig::decode(psd_channel(0).word);
        const FitTemplate gamma = use_case_template(psd_gamma(), config.cfd_fraction, config.cfd_delay);
        const FitTemplate neutron = use_case_template(psd_neutron(), config.cfd_fraction, config.cfd_delay);
        plan_ = FitPlan{fit_setting_word(true, kStart, kLength), fit_weights(gamma, neutron, kStart, kLength)};

        // FIT_A of a gamma of 1 LSB and FIT_B / FIT_A of a neutron, at the centre of phase 0
        double gamma_a = 0, neutron_a = 0, neutron_b = 0;
        for (int i = 0; i < kLength; i++) {
            const double x = kStart + i - 1.0 / 8;
            const uint32_t word = plan_.weights.word[0][i];
            gamma_a += 64 * gamma(x) * int16_t(word & 0xFFFF) / 256;
            neutron_a += neutron(x) * int16_t(word & 0xFFFF);
            neutron_b += neutron(x) * int16_t(word >> 16);
        }

        // Seven trees split two energy bands at 250 to 490 LSB, then test FIT_B against FIT_A halfway
        // between the populations, a little towards the neutrons in the lower band where noise widens
        // both; the residual tree comes last
        fit_ = ForestBank{};
        fit_.trees = 8;
        fit_.neutron_thr = 6;
        fit_.gamma_thr = -6;
        for (int t = 0; t < 7; t++)
            fit_tree(fit_, t, t, gamma_a, neutron_b / neutron_a);
        add_residual_tree(fit_, kResidualTree, kStart, kLength);
        combined_ = psd_forest();
        for (int t = 4; t < 7; t++)
            fit_tree(combined_, t, t - 4, gamma_a, neutron_b / neutron_a);
        add_residual_tree(combined_, kResidualTree, kStart, kLength);
    }

    const ForestBank& fit_forest() const { return fit_; }
    void load(Harness& h) const { load_fit_bank(h, 1, fit_, plan_); }

    // Called before every 10,000 cycles of the run: bank 0 is loaded first, then the banks swap every other
    // time
    void step(Harness& h, int count) const {
        if (count == 0) {
            wait_until_free(h, 0);
            load_fit_bank(h, 0, combined_, plan_);
        } else if (count % 2 == 0) {
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap of the forests");
        }
    }

    // The residual tree may reject at most 1 % of the clean pulses, all of which stand above the arm
    // threshold. fit.json gives the reference the window, templates, weights and both forests.
    void finish(Harness& h, const std::string& folder) const {
        uint64_t events = 0, rejected = 0, per_bank[2] = {};
        std::vector<double> shares;
        const int32_t floor = residual_cut(kStart, kLength).floor;
        for (const Event& event : h.model.events()) {
            events++;
            per_bank[event.bank]++;
            rejected += residual_rejects(event, event.bank == 1 ? fit_ : combined_, kResidualTree);
            if (event.feature[KP_FEAT_FIT_RESIDUAL] >= floor && event.feature[KP_FEAT_FIT_ENERGY] > 0)
                shares.push_back(double(event.feature[KP_FEAT_FIT_RESIDUAL]) / event.feature[KP_FEAT_FIT_ENERGY]);
        }
        const double share = 100.0 * double(rejected) / double(std::max<uint64_t>(events, 1));
        const double largest = shares.empty() ? 0.0 : *std::max_element(shares.begin(), shares.end());
        std::printf("residual tree rejects %llu of %llu events (%.3f %%), %llu on the fit forest, %llu combined; "
                    "largest share of FIT_ENERGY in a residual above the floor %.2f %%\n",
                    (unsigned long long)rejected, (unsigned long long)events, share, (unsigned long long)per_bank[1],
                    (unsigned long long)per_bank[0], 100 * largest);
        print_residual_shares("clean pulses", shares, size_t(events));
        h.bench.check(share <= 1.0, "the residual tree rejects %.3f %% of the clean pulses", share);
        expect_corner(h, per_bank[0] > 0 && per_bank[1] > 0, "events on both forests");

        std::ofstream out(folder + "/fit.json");
        auto shape = [](const PulseShape& s) {
            return "{\"rise\": " + std::to_string(s.rise) + ", \"fast\": " + std::to_string(s.fast) +
                   ", \"slow\": " + std::to_string(s.slow) + ", \"slow_fraction\": " + std::to_string(s.slow_fraction) +
                   "}";
        };
        out << "{\n  \"fit_start\": " << kStart << ",\n  \"fit_len\": " << kLength << ",\n";
        out << "  \"gamma_template\": " << shape(psd_gamma()) << ",\n";
        out << "  \"neutron_template\": " << shape(psd_neutron()) << ",\n  \"weights\": [";
        for (int phase = 0; phase < kFitPhases; phase++)
            for (int half = 0; half < 2; half++)
                for (int i = 0; i < kLength; i++)
                    out << (phase + half + i ? ", " : "") << int16_t(plan_.weights.word[phase][i] >> (16 * half));
        out << "],\n  \"forests\": {\n";
        const char* descriptions[2] = {"both discriminants", "the fit features"};
        for (int bank = 1; bank >= 0; bank--) {
            const ForestBank& forest = bank == 1 ? fit_ : combined_;
            out << "    \"" << (bank == 1 ? "fit" : "combined") << "\": {\"bank\": " << bank << ", \"description\": \""
                << descriptions[bank] << "\", \"residual_tree\": " << kResidualTree
                << ", \"neutron_thr\": " << forest.neutron_thr << ", \"gamma_thr\": " << forest.gamma_thr
                << ", \"trees\": ";
            write_trees(out, forest, "    ");
            out << (bank == 1 ? "},\n" : "}\n");
        }
        out << "  }\n}\n";
        h.bench.check(bool(out), "cannot write %s/fit.json", folder.c_str());
    }

  private:
    static void fit_tree(ForestBank& bank, int tree, int variant, double gamma_a, double neutron_ratio) {
        const uint16_t a = 10000;
        const int cut = int(std::lround(5000 * neutron_ratio)) + 40 * (variant % 4) - 60;
        std::fill(std::begin(bank.node[tree]), std::end(bank.node[tree]), 0);
        bank.node[tree][0] =
            node_threshold(KP_FEAT_FIT_A, int32_t(gamma_a * (250 + 40 * variant)), child_node(1), child_node(2));
        bank.node[tree][1] =
            node_ratio(KP_FEAT_FIT_B, KP_FEAT_FIT_A, a, uint16_t(cut), child_leaf(2), child_leaf(-2));
        bank.node[tree][2] =
            node_ratio(KP_FEAT_FIT_B, KP_FEAT_FIT_A, a, uint16_t(cut + 200), child_leaf(2), child_leaf(-2));
    }

    FitPlan plan_;
    ForestBank fit_{};
    ForestBank combined_{};
};

// Use case 3: the samples and records for the floating-point reference, and every record against the model
void use_case_psd_run(Harness& h, int pulses_per_channel, const PairOptions& pairs = {},
                      const PsdFit* fit = nullptr, bool guarded = false) {
    const std::string folder = test_folder(h);
    const bool recover = pairs.share > 0;
    auto channel_setup = [recover, guarded](int offset) {
        if (guarded) return psd_guarded_channel(offset);
        return recover ? psd_recovery_channel(offset) : psd_channel(offset);
    };
    h.reset();
    for (int c = 0; c < kNumChannels; c++)
        h.configure_channel(c, channel_setup(h.lanes[c].offset()));
    h.commit();
    const ForestBank forest = fit ? fit->fit_forest() : psd_forest();
    if (fit)
        fit->load(h);
    else
        h.load_bank(1, forest);
    h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to bank 1");
    h.start_ring(65536);
    h.set_run(true);

    // Arrivals at least 600 samples apart plus an exponential gap of mean 200 (625 kcps a channel), so that
    // no pulse piles up in another's gates or baseline; 40 % neutrons, amplitudes from 100 LSB on a falling
    // spectrum. A second pulse of 300 to 3,000 LSB, drawn from a stream of its own, starts at a uniform
    // point of the tail gate from RECOVER_MIN on. The pulse after a pair comes at least 1,000 samples after
    // the first, because the restorer takes in the part of a large second pulse's tail that falls after the
    // event, and 600 samples on the tail still moves the next baseline by a few LSB.
    const ChannelConfig config = ChannelConfig::decode(channel_setup(0).word);
    SampleTap tap(h, folder, recover);
    const int64_t first = h.model.index() + 400;
    int64_t last = first;
    const double scale = 1.0 / 18446744073709551616.0;
    for (int c = 0; c < kNumChannels; c++) {
        std::mt19937_64 random(named_seed("psd" + std::to_string(c), h.seed));
        std::mt19937_64 second_random(named_seed("psd_pair" + std::to_string(c), h.seed));
        auto uniform = [&second_random, scale](double low, double high) {
            return low + (high - low) * double(second_random()) * scale;
        };
        std::vector<Pulse> list, seconds;
        double time = double(first);
        double spacing = 600.0;
        for (int i = 0; i < pulses_per_channel; i++) {
            time += spacing - std::log((double(random()) + 1.0) * scale) * 200.0;
            Pulse p;
            p.start = time;
            p.neutron = double(random()) * scale < pairs.neutron_share;
            p.shape = p.neutron ? psd_neutron() : psd_gamma();
            p.amplitude = std::min(3000.0, 100.0 - 400.0 * std::log((double(random()) + 1.0) * scale));
            list.push_back(p);
            h.lanes[c].add_pulse(p);

            Pulse second;
            second.start = time;
            second.amplitude = 0;
            if (recover && uniform(0, 1) < pairs.share) {
                second.start = time + uniform(config.recover_min, config.gate[2].end);
                second.neutron = uniform(0, 1) < 0.4;
                second.shape = second.neutron ? psd_neutron() : psd_gamma();
                second.amplitude = uniform(300, 3000);
                h.lanes[c].add_pulse(second);
            }
            seconds.push_back(second);
            spacing = second.amplitude > 0 ? 1000.0 : 600.0;
        }
        tap.expect(c, list, seconds);
        last = std::max(last, int64_t(time));
    }
    write_settings(folder, config, forest, h.seed, pulses_per_channel * kNumChannels);

    for (int step = 0; h.model.index() < last + SampleTap::kAfter + 100; step++) {
        if (fit) fit->step(h, step);
        h.run(10000);
    }
    h.drain();
    CheckOptions options;
    options.fit_features = fit != nullptr;
    h.check_records(options);
    h.check_counters(options);

    std::ofstream records(folder + "/records.bin", std::ios::binary);
    for (const auto& record : h.received)
        records.write(reinterpret_cast<const char*>(record.data()), sizeof record);
    h.bench.check(bool(records), "cannot write %s/records.bin", folder.c_str());
    std::printf("use case 3: %llu pulse windows, %zu records, files in %s\n", (unsigned long long)tap.written(),
                h.received.size(), folder.c_str());
    h.bench.check(tap.written() == uint64_t(pulses_per_channel) * kNumChannels, "pulse windows missing");
    if (fit) fit->finish(h, folder);
    if (!recover) return;

    // Recovered events come only from pairs, and the lane copies kept step with the port
    size_t recovered = 0, without_second = 0;
    for (const Event& event : h.model.events()) {
        if (!event.recovered()) continue;
        recovered++;
        const std::vector<Pulse>& pulses = h.lanes[size_t(event.channel)].pulses();
        const auto after = std::upper_bound(pulses.begin(), pulses.end(), double(event.t),
                                            [](double start, const Pulse& p) { return start < p.start; });
        without_second += after == pulses.end() || after->start > double(event.recovery.edge);
    }
    std::printf("recovered events %zu, %llu samples compared with the lane copies\n", recovered,
                (unsigned long long)tap.compared());
    h.bench.check(without_second == 0, "%zu recovered events with no pulse between trigger and edge", without_second);
    expect_corner(h, recovered > 0 && tap.compared() > 0, "recovered events, and samples compared with the copies");
}

void use_case_psd(Harness& h) { use_case_psd_run(h, 6500); }
void use_case_psd_short(Harness& h) { use_case_psd_run(h, 120); }

// Use case 3 on the guarded set, with the reason counts of the rate unit and the share of clean events that the
// span's stuck verdict rejects. The stuck windows are off in this set, so every STUCK comes from the span.
void use_case_psd_guarded_run(Harness& h, int pulses_per_channel) {
    use_case_psd_run(h, pulses_per_channel, PairOptions{}, nullptr, true);
    const std::array<uint32_t, 12> counts = check_reason_counts(h);
    size_t rejected = 0;
    for (const Record& record : h.received)
        rejected += KP_REC_CLASS(record.data()) == KP_CLASS_REJECT;
    const size_t events = h.received.size();
    std::printf("REJECT %zu of %zu clean events, by reason bit 0 to 11:", rejected, events);
    for (uint32_t count : counts)
        std::printf(" %u", count);
    std::printf("\n");
    std::printf("clean events rejected by the span's stuck verdict (STUCK): %u of %zu (%.3f %%)\n", counts[0], events,
                100.0 * counts[0] / double(std::max<size_t>(events, 1)));
}

void use_case_psd_guarded(Harness& h) { use_case_psd_guarded_run(h, 6500); }
void use_case_psd_guarded_short(Harness& h) { use_case_psd_guarded_run(h, 120); }

// Use case 3 with recovery: a second pulse on half the first pulses, and on every one of a run with equal
// populations for the recovered-pair figures
void use_case_psd_recover(Harness& h) { use_case_psd_run(h, 6500, PairOptions{0.5, 0.4}); }
void recover_pairs(Harness& h) { use_case_psd_run(h, 3400, PairOptions{1.0, 0.5}); }

// Use case 3 with the fit, for the floating-point fit of dv/uc3/fit_reference.py
void use_case_psd_fit(Harness& h) {
    const PsdFit fit;
    use_case_psd_run(h, 6500, PairOptions{}, &fit);
}

void use_case_psd_fit_short(Harness& h) {
    const PsdFit fit;
    use_case_psd_run(h, 60, PairOptions{}, &fit);
}

// Corner tests

const uint32_t* record_of(const Harness& h, const Event& event) {
    for (const auto& record : h.received)
        if (int(KP_REC_CHANNEL(record.data())) == event.channel &&
            KP_REC_TIMESTAMP(record.data()) == (event.timestamp & 0xFFFFFFFFFFFFull))
            return record.data();
    return nullptr;
}

// SWAP completing at edge w against triggers at edges w - 1, w and w + 1: the first two keep the old bank
void bank_swap_edges(Harness& h) {
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);
    h.run(400);
    h.load_bank(0, shape_forest(8, true));
    h.start_ring(8192);
    h.set_run(true);

    // Channels start one sample apart, so that triggers fall on consecutive edges around the swap
    std::vector<std::pair<int64_t, int>> swaps;
    for (int round = 0; round < 6; round++) {
        const int64_t base = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(base + c) + 0.25 * (round % 4), 1500, c & 1));
        const int old_bank = h.model.active_bank();
        while (h.model.index() < base + 4 + round)
            h.cycle();
        const ApbAccess swap = h.write(KP_TREE_CTRL, KP_TREE_CMD_SWAP);
        h.bench.check(!swap.slverr, "SWAP refused");
        swaps.emplace_back(swap.index, old_bank);
        h.run(900);
    }
    h.drain();
    h.check_records(CheckOptions{});
    h.check_counters(CheckOptions{});

    // The rule of section Bank use, checked on the records as well as through the model
    int hits[3] = {};
    for (const Event& event : h.model.events())
        for (const auto& swap : swaps) {
            const int64_t offset = event.trigger_edge - swap.first;
            if (offset < -1 || offset > 1) continue;
            hits[offset + 1]++;
            const uint32_t* record = record_of(h, event);
            h.bench.check(record != nullptr, "no record for the trigger at swap edge %+lld", (long long)offset);
            if (!record) continue;
            const int want = offset <= 0 ? swap.second : 1 - swap.second;
            h.bench.check(int(KP_REC_BANK(record)) == want, "trigger at swap edge %+lld on channel %d took bank %u",
                          (long long)offset, event.channel, KP_REC_BANK(record));
        }
    std::printf("triggers at swap edge -1, 0, +1: %d, %d, %d\n", hits[0], hits[1], hits[2]);
    for (int i = 0; i < 3; i++)
        expect_corner(h, hits[i] >= 3, "triggers at each of the swap edges -1, 0 and +1");
}

// Pairs whose gates close in one cycle, and pairs a cycle apart with the higher channel first
void close_order(Harness& h) {
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);
    h.start_ring(8192);
    h.set_run(true);
    const int pairs[6][2] = {{4, 11}, {0, 1}, {14, 15}, {2, 13}, {5, 6}, {9, 10}};
    const double shift[6] = {0.0, 0.0, -1.0, -1.0, 1.0, 0.0};
    double at = double(h.model.index()) + 400;
    for (int i = 0; i < 6; i++) {
        h.lanes[pairs[i][0]].add_pulse(make_pulse(at, 1300, i & 1));
        h.lanes[pairs[i][1]].add_pulse(make_pulse(at + shift[i], 1300, !(i & 1)));
        at += 600;
    }
    h.run(6 * 600 + 800);
    h.drain();
    h.check_records(CheckOptions{});
    h.check_counters(CheckOptions{});

    // Same-cycle pairs must leave lowest channel first, the others in close order
    int together = 0, apart = 0;
    const std::vector<Event> events = h.model.events();
    for (size_t i = 0; i + 1 < events.size(); i++) {
        if (events[i].close == events[i + 1].close) together++;
        if (events[i + 1].close == events[i].close + 1 && events[i + 1].channel < events[i].channel) apart++;
    }
    for (size_t i = 0; i + 1 < h.received.size() && i + 1 < events.size(); i++) {
        h.bench.check(int(KP_REC_CHANNEL(h.received[i].data())) == events[i].channel,
                      "record %zu from channel %u, model's close order has channel %d", i,
                      KP_REC_CHANNEL(h.received[i].data()), events[i].channel);
    }
    std::printf("pairs closing together %d, a cycle apart with the higher channel first %d\n", together, apart);
    expect_corner(h, together == 3 && apart == 2, "three pairs closing together and two a cycle apart");
}

// Use case 4

// Channel sets taken in turn by the commits: arm threshold, CFD, tail gate, ToT threshold and tail choice
ChannelSetup variant_channel(int offset_lsb, int variant) {
    ChannelSetup setup = standard_channel(offset_lsb);
    if (variant & 1) {
        setup.word[1] = KP_CH_ARM_THR(55) | KP_CH_ARM_FREEZE(256);
        setup.word[2] = KP_CH_CFD_FRACTION(22) | KP_CH_CFD_DELAY(4);
        setup.word[10] = 70;
    }
    if (variant & 2) {
        setup.word[6] = KP_GATE(16, 199) | 1u << 31;
        setup.word[0] = (setup.word[0] & ~KP_CH_CTRL_TAIL_SEL(3)) | KP_CH_CTRL_TAIL_SEL(1);
    }
    return setup;
}

// A forest whose neutron and gamma sides depend on the variant, so that a record classified by a mix of
// two tables, or by the wrong one, differs from the model
ForestBank variant_forest(int variant) {
    ForestBank bank = shape_forest(8, variant & 1);
    if (variant & 2) {
        bank.trees = 5;
        bank.neutron_thr = 6;
        bank.gamma_thr = -2;
    }
    return bank;
}

void wait_bank_free(Harness& h, int bank) {
    for (int i = 0; i < 5000 && h.model.bank_held(bank) != 0; i++)
        h.cycle();
    h.bench.check(h.model.bank_held(bank) == 0, "bank %d still held 5,000 cycles after a swap", bank);
}

// With counters, the boundary banks also swap mid-run, PPS latches fall among the changes, and the
// histograms and latched sets are checked against their models at the end
// Windows that the fit banks take in turn, the last one ending after the gates
const int kFitWindows[5][2] = {{kUseCaseFitStart, kUseCaseFitLength}, {0, 64}, {-20, 100}, {30, 128}, {100, 128}};

ForestBank variant_fit_forest(int variant) {
    ForestBank bank = variant_forest(variant);
    add_residual_tree(bank, std::min(bank.trees, 7), kFitWindows[variant % 5][0], kFitWindows[variant % 5][1]);
    return bank;
}

// The variant's forest with the residual tree, and its window with the use cases' templates
BankLoad load_fit_variant(Harness& h, int bank, int variant) {
    const int* window = kFitWindows[variant % 5];
    load_fit_bank(h, bank, variant_fit_forest(variant), use_case_fit(window[0], window[1]));
    return BankLoad{h.model.index() - 1, bank, window[0], window[1]};
}

void reconfigure_run(Harness& h, bool counters, int64_t length, bool fit = false) {
    h.reset();
    HistHost hist(h);
    RateHost rate(h);
    h.standard_setup(0);
    std::vector<BankLoad> loads;
    if (fit) {
        wait_until_free(h, 0);
        loads.push_back(load_fit_variant(h, 0, 0));
        h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "swap to the fit bank");
    }
    if (counters) {
        hist.set_shifts();
        if (TB_ENABLE_PSD_MAP) {
            hist.load_boundaries(0, true);
            hist.load_boundaries(1);
            hist.swap_boundaries();
        }
        hist.clear_both();
    }
    h.start_ring(16384);
    h.axi.max_run = 200;
    h.set_run(true);
    if (counters) rate.read();
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(1.0 / 500, first, first + length, 0.4, 300, 3000);

    // A tree bank swap every 9,000 cycles with the idle bank reloaded in between, a commit of new channel
    // sets every 13,000 cycles, each on all channels at once, and with counters a boundary bank swap every
    // 11,000 cycles and a PPS latch every 17,000
    int swaps = 0, commits = 0, boundary_swaps = 0, latches = 0, variant = 1;
    int64_t next_swap = first + 4000, next_commit = first + 8500;
    int64_t next_boundary = first + 6000, next_pps = first + 2500;
    while (h.model.index() < first + length) {
        if (h.model.index() >= next_swap) {
            const int idle = 1 - h.model.active_bank();
            wait_bank_free(h, idle);
            if (fit)
                loads.push_back(load_fit_variant(h, idle, variant++));
            else
                h.load_bank(idle, variant_forest(variant++));
            h.expect_write(KP_TREE_CTRL, KP_TREE_CMD_SWAP, false, "SWAP");
            swaps++;
            next_swap += 9000;
        } else if (h.model.index() >= next_commit) {
            for (int c = 0; c < kNumChannels; c++)
                h.configure_channel(c, variant_channel(h.lanes[c].offset(), commits + 1));
            h.expect_write(KP_COMMIT, KP_COMMIT_GO, false, "COMMIT");
            commits++;
            next_commit += 13000;
        } else if (counters && TB_ENABLE_PSD_MAP && h.model.index() >= next_boundary) {
            hist.load_boundaries(boundary_swaps & 1);
            hist.swap_boundaries();
            boundary_swaps++;
            next_boundary += 11000;
        } else if (counters && h.model.index() >= next_pps - 50) {
            pps_pulse(h, next_pps);
            rate.read_after(next_pps);
            latches++;
            next_pps += 17000;
        } else {
            h.run(50);
        }
    }
    h.run(500);
    if (fit)
        finish_fit_checks(h);
    else
        finish_checks(h);
    h.bench.check((h.read(KP_COMMIT) & 0xFFFF) == 0, "channels still pending a set after the run");

    // Histograms of the whole run and a last latched set
    if (counters) {
        hist.snapshot();
        hist.read_frozen(0, 1);
        hist.check();
        const int64_t edge = h.model.index() + 10;
        pps_pulse(h, edge);
        rate.read_after(edge);
        rate.count_ring_drops_from_host();
        rate.check(rob_drop_total(h));
    }

    // Every bank and channel set in use
    int per_bank[2] = {}, per_tail[2] = {};
    for (const Event& event : h.model.events()) {
        per_bank[event.bank]++;
        per_tail[event.tail_sel & 1]++;
    }
    std::printf("%d swaps, %d commits, %d boundary swaps, %d latches, %llu triggers, bank 0 %d, bank 1 %d, "
                "tail1 %d, tail2 %d\n",
                swaps, commits, boundary_swaps, latches, (unsigned long long)h.model.triggers(), per_bank[0],
                per_bank[1], per_tail[0], per_tail[1]);
    const int want = int(length / 12000);
    const int many = int(std::min<int64_t>(1000, length / 125));
    expect_corner(h,
                  swaps >= want && commits >= want * 2 / 3 && per_bank[0] > many && per_bank[1] > many &&
                      per_tail[0] > many && per_tail[1] > many,
                  "swaps, commits and events on both banks and both channel sets");
    if (counters) {
        expect_corner(h, latches >= want / 2 && (boundary_swaps >= want / 2 || !TB_ENABLE_PSD_MAP),
                      "boundary swaps and PPS latches among the changes");
        expect_corner(h, hist.counted() > 1000, "records counted in the histograms");
    }
    if (!fit) return;

    // Every event fitted with the window of the bank it latched, and every window in use
    const int wrong = events_off_their_bank(h, loads);
    h.bench.check(wrong == 0, "%d events took a window their bank did not hold", wrong);
    int per_window[5] = {};
    for (const Event& event : h.model.events())
        for (int w = 0; w < 5; w++)
            per_window[w] += event.fit.start == kFitWindows[w][0] && event.fit.length == kFitWindows[w][1];
    std::printf("events per window: %d %d %d %d %d\n", per_window[0], per_window[1], per_window[2], per_window[3],
                per_window[4]);
    for (int count : per_window)
        expect_corner(h, count >= 100, "events on every window");
}

// The minimal build has no map, and its run stays without the histogram and rate units until they are built
void reconfigure(Harness& h) { reconfigure_run(h, kFullBuild, kFullBuild ? 150000 : 240000); }

// Use case 4 with fit windows, weights and residual trees changed by the swaps; the histograms and rates
// are left to reconfigure
void reconfigure_fit(Harness& h) { reconfigure_run(h, false, 80000, true); }

const TopTestEntry kTests[] = {
    {"use_case_psd", use_case_psd, 8000000},
    {"use_case_psd_short", use_case_psd_short, 400000},
    {"use_case_psd_guarded", use_case_psd_guarded, 8000000},
    {"use_case_psd_guarded_short", use_case_psd_guarded_short, 400000},
    {"use_case_psd_recover", use_case_psd_recover, 8000000},
    {"recover_pairs", recover_pairs, 5000000},
    {"use_case_psd_fit", use_case_psd_fit, 8000000},
    {"use_case_psd_fit_short", use_case_psd_fit_short, 400000},
    {"bank_swap_edges", bank_swap_edges, 300000},
    {"close_order", close_order, 200000},
    {"reconfigure", reconfigure, 1500000},
    {"reconfigure_fit", reconfigure_fit, 1500000},
};

}  // namespace

}  // namespace kp
