// Top-level tests of the histograms, the rate counters and coincidence
#include <algorithm>
#include <cmath>
#include <functional>
#include <memory>

#include "../model/kp_model_hist.h"
#include "../model/kp_model_rate.h"
#include "kp_top_tests.h"
#include "kp_true_live.h"

using namespace kp;

namespace {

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
    expect_corner(h, int(latches.size()) == intervals + 1, "every PPS edge latched");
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

// Histograms

// Shifts that put the standard pulses across the spectrum, with the largest totals in bin 2047
int hist_shift(int channel) { return 9 + channel % 3; }

// Boundaries from 2^-7 upwards in even steps of the tail-to-total fraction; the inverted set
// decreases in places, which the search still defines
uint16_t boundary(int bank, int index) {
    const int step = bank == 0 ? 400 : 380;
    const uint32_t value = 512u + uint32_t(step * index);
    if (bank == 0 && index % 17 == 5) return uint16_t(value / 2);
    return uint16_t(std::min<uint32_t>(value, 0xFFFF));
}

// The host's histogram operations, logged as they happen and replayed on the model at the end,
// once every record of the run is known
class HistHost {
  public:
    explicit HistHost(Harness& h) : h_(h) {}

    void set_shifts() {
        for (int c = 0; c < kNumChannels; c++) {
            h_.expect_write(KP_HIST_SHIFT(c), uint32_t(hist_shift(c)), false, "HIST_SHIFT");
            ops_.push_back({Op::kShift, uint64_t(c), hist_shift(c)});
        }
    }

    // Only the inactive bank can be written; bank 0 is active after reset
    void load_boundaries(int bank, bool expect_refused = false) {
        for (int i = 0; i < kBoundaries; i++) {
            const ApbAccess a = h_.write(KP_PSD_BOUNDARY(bank, i), boundary(bank, i));
            h_.bench.check(a.slverr == expect_refused, "boundary %d of bank %d %s", i, bank,
                           a.slverr ? "refused" : "accepted");
            if (!a.slverr) ops_.push_back({Op::kBoundary, uint64_t(bank * 256 + i), boundary(bank, i)});
        }
    }

    uint64_t swap_boundaries() {
        const ApbAccess a = h_.write(KP_PSD_CTRL, KP_PSD_CTRL_SWAP);
        h_.bench.check(!a.slverr, "boundary SWAP refused");
        const uint32_t sequence = h_.read(KP_PSD_SWAP_SEQUENCE) & 0xFFFF;
        last_ = HistModel::unwrap(last_, sequence);
        ops_.push_back({Op::kSwap, last_, 0});
        return last_;
    }

    uint64_t snapshot() {
        const ApbAccess a = h_.write(KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT);
        h_.bench.check(!a.slverr, "SNAPSHOT refused");
        const uint32_t sequence = h_.read(KP_HIST_SNAP_SEQUENCE) & 0xFFFF;
        last_ = HistModel::unwrap(last_, sequence);
        ops_.push_back({Op::kSnapshot, last_, 0});
        return last_;
    }

    // CLEAR and wait for HIST_CLEARED; the result is the edge the command completed at
    int64_t clear() {
        h_.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS");
        const ApbAccess a = h_.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
        h_.bench.check(!a.slverr, "CLEAR refused");
        ops_.push_back({Op::kClear, 0, 0});
        h_.run(2048);
        h_.bench.check(h_.read(KP_IRQ_STATUS) & KP_IRQ_HIST_CLEARED, "HIST_CLEARED not set after the clear");
        return a.index;
    }

    // Clear both banks before counting
    void clear_both() {
        clear();
        snapshot();
        clear();
    }

    // Reads the frozen bank bin by bin
    void read_frozen(bool spectra = true) {
        Op op{Op::kRead, 0, 0};
        size_t refused = 0;
        if (spectra) op.spectrum = read_words(h_, KP_HIST_SPECTRUM(0, 0, 0), kSpectrumWords, &refused);
        h_.bench.check(refused == 0, "%zu spectrum reads refused", refused);
        if (TB_ENABLE_PSD_MAP) {
            op.map = read_words(h_, KP_HIST_MAP(0, 0), kMapWords, &refused);
            h_.bench.check(refused == 0, "%zu map reads refused", refused);
        }
        ops_.push_back(std::move(op));
    }

    // Only the spectrum bins that the model's events so far can reach
    void read_frozen_bins() {
        Op op{Op::kRead, 0, 0};
        op.spectrum.assign(kSpectrumWords, 0);
        op.spectrum_read.assign(kSpectrumWords, 0);
        std::vector<std::shared_ptr<ApbAccess>> accesses;
        std::vector<size_t> words;
        for (const Event& event : h_.model.events()) {
            if (event.cls == kReject) continue;
            const size_t word =
                HistBank::spectrum_index(event.channel, event.cls, spectrum_bin(event.feature[0], hist_shift(event.channel)));
            if (op.spectrum_read[word]) continue;
            op.spectrum_read[word] = 1;
            words.push_back(word);
            accesses.push_back(h_.post(KP_HIST_SPECTRUM(0, 0, 0) + uint32_t(4 * word), 0, false));
        }
        while (!accesses.empty() && !accesses.back()->done)
            h_.cycle();
        for (size_t i = 0; i < words.size(); i++) {
            h_.bench.check(!accesses[i]->slverr, "spectrum read refused");
            op.spectrum[words[i]] = accesses[i]->rdata;
        }
        ops_.push_back(std::move(op));
    }

    void log_clear() { ops_.push_back({Op::kClear, 0, 0}); }

    // Replays the log; every read must equal the model's frozen bank
    void check() {
        const std::vector<Event> records = h_.model.events();
        HistModel model(TB_ENABLE_PSD_MAP, &records);
        int read = 0;
        for (const Op& op : ops_) {
            switch (op.kind) {
            case Op::kShift:
                model.set_shift(int(op.value), op.extra);
                break;
            case Op::kBoundary:
                model.set_boundary(int(op.value / 256), int(op.value % 256), uint16_t(op.extra));
                break;
            case Op::kSwap:
                model.swap_boundaries(op.value);
                break;
            case Op::kSnapshot:
                model.snapshot(op.value);
                break;
            case Op::kClear:
                model.clear();
                break;
            case Op::kRead: {
                read++;
                h_.bench.check(model.frozen().known, "read %d of a bank the model does not know", read);
                const HistDifference d = compare_hist(model.frozen(), op.spectrum, op.map, 12,
                                                      op.spectrum_read.empty() ? nullptr : &op.spectrum_read);
                h_.bench.check(d.spectrum_words == 0 && d.map_words == 0,
                               "read %d: %llu spectrum and %llu map words differ from the model", read,
                               (unsigned long long)d.spectrum_words, (unsigned long long)d.map_words);
                uint64_t in_spectra = 0;
                for (uint32_t bin : op.spectrum)
                    in_spectra += bin;
                std::printf("histogram read %d: %llu records in the frozen bank, %llu in the read spectra\n", read,
                            (unsigned long long)model.frozen().records, (unsigned long long)in_spectra);
                break;
            }
            }
        }
        counted_ = model.counted();
    }

    uint64_t counted() const { return counted_; }

  private:
    struct Op {
        enum Kind { kShift, kBoundary, kSwap, kSnapshot, kClear, kRead } kind;
        uint64_t value;
        int extra;
        std::vector<uint32_t> spectrum;
        std::vector<uint32_t> map;
        std::vector<uint8_t> spectrum_read;
    };

    Harness& h_;
    std::vector<Op> ops_;
    uint64_t last_ = 0;
    uint64_t counted_ = 0;
};

void hist_start(Harness& h, HistHost& host) {
    h.reset();
    h.standard_setup(0);
    host.set_shifts();
    if (TB_ENABLE_PSD_MAP) {
        host.load_boundaries(0, true);
        host.load_boundaries(1);
        host.swap_boundaries();
    }
    host.clear_both();
    h.start_ring(16384);
    h.set_run(true);
}

void poisson_pulses(Harness& h, int64_t cycles, double rate = 1.0 / 500) {
    const int64_t first = h.model.index() + 300;
    for (int c = 0; c < kNumChannels; c++)
        h.lanes[c].poisson(rate, first, first + cycles, 0.4, 300, 3000);
}

// A Poisson run, then one snapshot read back bin by bin
void hist_poisson(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 40000);
    h.run(40500);
    h.drain();
    const uint64_t first_after = host.snapshot();
    host.read_frozen();
    finish_checks(h);
    host.check();
    expect_corner(h, first_after == h.model.events().size() && first_after > 500, "every record in the snapshot");
    expect_corner(h, host.counted() > 300, "records counted by class");
}

// Use case 4's histogram part: the boundary banks swap mid-run and every record is searched with
// exactly one complete bank, the split being the sequence number PSD_SWAP_SEQUENCE gives
void hist_boundary_swap(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 30000);
    h.run(12000);
    host.load_boundaries(1, true);
    host.load_boundaries(0);
    const uint64_t swap = host.swap_boundaries();
    h.bench.check(!(h.read(KP_PSD_STATUS) & KP_PSD_STATUS_ACTIVE), "boundary bank 0 not active after the swap");
    h.run(18500);
    h.drain();
    const uint64_t last = host.snapshot();
    host.read_frozen(false);
    finish_checks(h);
    host.check();
    expect_corner(h, swap > 100 && last > swap + 100, "records searched with each boundary bank");
}

// Snapshots while sixteen channels close together, so records retire back to back at the full
// rate; the records of every burst are split between the two banks by HIST_SNAP_SEQUENCE and none
// is lost or counted twice
void hist_snapshot_rate(Harness& h) {
    HistHost host(h);
    h.reset();
    quiet_lanes(h);
    h.standard_setup(0);
    host.set_shifts();
    host.clear_both();
    h.start_ring(16384);
    h.set_run(true);

    // Bursts of sixteen noise-free pulses, the snapshot landing a few cycles later each round
    std::vector<uint64_t> splits;
    const int rounds = 8;
    for (int round = 0; round < rounds; round++) {
        const int64_t at = h.model.index() + 300;
        for (int c = 0; c < kNumChannels; c++)
            h.lanes[c].add_pulse(make_pulse(double(at), 900 + 150 * (c % 5), c & 1));
        while (h.model.index() < at + 199 + 16 + 6 * round)
            h.cycle();
        splits.push_back(host.snapshot());
        host.read_frozen_bins();
        h.run(400);
    }
    h.drain();
    splits.push_back(host.snapshot());
    host.read_frozen();
    finish_checks(h);
    host.check();

    // A split inside a burst
    bool inside = false;
    for (uint64_t split : splits)
        inside |= split % kNumChannels != 0;
    expect_corner(h, inside, "a snapshot between two records of one burst");
    expect_corner(h, h.model.events().size() == size_t(rounds * kNumChannels), "sixteen records in every burst");
}

// CLEAR: refusals and CLEARING while it runs, HIST_CLEARED at w + 2048, every bin 0 after it.
// Window reads are issued back to back through the clear and each is judged by its own edge.
void hist_clear(Harness& h) {
    HistHost host(h);
    hist_start(h, host);
    poisson_pulses(h, 8000);
    h.run(8500);
    h.drain();
    host.snapshot();

    h.expect_write(KP_IRQ_ENABLE, KP_IRQ_HIST_CLEARED, false, "IRQ_ENABLE");
    const ApbAccess clear = h.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
    h.bench.check(!clear.slverr, "CLEAR refused");
    const int64_t w = clear.index;
    const uint32_t probe = KP_HIST_SPECTRUM(3, 0, 100);
    int refused_reads = 0, accepted_reads = 0, wrong = 0, clearing_seen = 0;
    bool snapshot_tried = false, clear_tried = false;
    int64_t irq_first = -1;
    while (h.model.index() < w + 2100) {
        auto access = h.post(probe, 0, false);
        while (!access->done) {
            h.cycle();
            if (irq_first < 0 && h.bench.dut->irq) irq_first = h.model.index() - 1;
        }
        const bool in_clear = access->index >= w + 1 && access->index <= w + 2050;
        if (access->slverr != in_clear || (access->slverr && access->rdata != 0)) wrong++;
        (access->slverr ? refused_reads : accepted_reads)++;

        // One SNAPSHOT and one CLEAR attempt while the clear runs, both refused
        if (!snapshot_tried && access->index > w + 500) {
            const ApbAccess a = h.write(KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT);
            h.bench.check(a.slverr || a.index > w + 2048, "SNAPSHOT at edge %lld during the clear accepted",
                          (long long)a.index);
            snapshot_tried = true;
        }
        if (!clear_tried && access->index > w + 1000) {
            const ApbAccess a = h.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
            h.bench.check(a.slverr || a.index > w + 2048, "CLEAR at edge %lld during the clear accepted",
                          (long long)a.index);
            clear_tried = true;
        }
        if (access->index > w + 1200 && access->index < w + 1300)
            clearing_seen += (h.read(KP_HIST_STATUS) & KP_HIST_STATUS_CLEARING) != 0;
    }
    h.bench.check(wrong == 0, "%d window reads against the refusal window [w+1, w+2050]", wrong);
    h.bench.check(clearing_seen > 0, "HIST_STATUS.CLEARING not seen during the clear");
    h.bench.check(!(h.read(KP_HIST_STATUS) & KP_HIST_STATUS_CLEARING), "CLEARING still set after the clear");

    // The irq output rises one edge after the status bit is set at w + 2048
    h.bench.check(irq_first >= w + 2048 && irq_first <= w + 2049, "irq for HIST_CLEARED first seen at w + %lld",
                  (long long)(irq_first - w));
    h.bench.check(h.read(KP_IRQ_STATUS) & KP_IRQ_HIST_CLEARED, "HIST_CLEARED not set");
    h.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS clear");
    h.run(2);
    h.bench.check(!h.bench.dut->irq, "irq high after HIST_CLEARED was cleared");

    // The whole frozen bank reads 0
    host.log_clear();
    host.read_frozen();
    finish_checks(h);
    host.check();
    std::printf("clear: %d window reads refused, %d answered\n", refused_reads, accepted_reads);
    expect_corner(h, refused_reads > 900 && accepted_reads > 10, "reads on both sides of the clear");
}


const TopTestEntry kTests[] = {
    {"live_time", live_time, 400000},
    {"live_time_long", live_time_long, 5000000},
    {"hist_poisson", hist_poisson, 900000},
    {"hist_boundary_swap", hist_boundary_swap, 600000},
    {"hist_snapshot_rate", hist_snapshot_rate, 1500000},
    {"hist_clear", hist_clear, 800000},
};

}  // namespace
