// Host side of the histogram and rate tests: window reads, PPS pulses and the latched set
#pragma once

#include <cstdint>
#include <memory>
#include <vector>

#include "../model/kp_model_hist.h"
#include "../model/kp_model_rate.h"
#include "kp_top_tests.h"

namespace kp {

// Back-to-back reads of consecutive words; each access takes two cycles plus the wait states
std::vector<uint32_t> read_words(Harness& h, uint32_t address, size_t count, size_t* refused = nullptr);

// Cycles until the model has taken the given index; nothing when it already has
void run_until(Harness& h, int64_t index);

// PPS high for width cycles from an index; an edge is taken at the first of them
void pps_pulse(Harness& h, int64_t index, int width = 3);
bool pps_at(const Harness& h, int64_t index);

// HIST_SHIFT of a channel and the boundaries of a bank in the tests
int hist_shift(int channel);
uint16_t boundary(int bank, int index);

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
            if (a.slverr) continue;
            ops_.push_back({Op::kBoundary, uint64_t(bank * 256 + i), boundary(bank, i)});
            boundary_[bank][i] = boundary(bank, i);
        }
    }

    // Both return the number of the first record after the command
    uint64_t swap_boundaries() {
        return split(KP_PSD_CTRL, KP_PSD_CTRL_SWAP, KP_PSD_SWAP_SEQUENCE, Op::kSwap, "boundary SWAP");
    }
    uint64_t snapshot() {
        return split(KP_HIST_CTRL, KP_HIST_CMD_SNAPSHOT, KP_HIST_SNAP_SEQUENCE, Op::kSnapshot, "SNAPSHOT");
    }

    // CLEAR and wait for HIST_CLEARED; the result is the edge the command completed at
    int64_t clear() {
        h_.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS");
        const ApbAccess a = h_.write(KP_HIST_CTRL, KP_HIST_CMD_CLEAR);
        h_.bench.check(!a.slverr, "CLEAR refused");
        ops_.push_back({Op::kClear, 0, 0});
        h_.run(2048);
        h_.bench.check(h_.read(KP_IRQ_STATUS) & KP_IRQ_HIST_CLEARED, "HIST_CLEARED not set after the clear");
        h_.expect_write(KP_IRQ_STATUS, KP_IRQ_HIST_CLEARED, false, "IRQ_STATUS");
        return a.index;
    }

    // Clear both banks before counting
    void clear_both() {
        clear();
        snapshot();
        clear();
    }

    // Reads the frozen bank, spectra and map each with its own stride (below); a negative stride
    // leaves that part out
    void read_frozen(int spectrum_stride = 1, int map_stride = 1) {
        Op op{Op::kRead, 0, 0};
        op.spectrum_read = spectrum_mask(spectrum_stride);
        op.map_read = map_mask(map_stride);
        op.spectrum = read_marked(KP_HIST_SPECTRUM(0, 0, 0), op.spectrum_read, "spectrum");
        op.map = read_marked(KP_HIST_MAP(0, 0), op.map_read, "map");
        ops_.push_back(std::move(op));
    }

    // A stride of 1 marks every bin. A larger stride marks every bin that a record of the run so
    // far can reach, with either boundary bank, and every stride-th bin besides; 0 marks only the
    // bins that records can reach.
    std::vector<uint8_t> spectrum_mask(int stride) const {
        std::vector<uint8_t> mask(kSpectrumWords, stride == 1);
        if (stride < 0 || stride == 1) return mask;
        for (size_t i = 0; stride > 1 && i < kSpectrumWords; i += size_t(stride))
            mask[i] = 1;
        for (const Event& event : h_.model.events())
            if (event.cls != kReject)
                mask[HistBank::spectrum_index(event.channel, event.cls,
                                              spectrum_bin(event.feature[0], hist_shift(event.channel)))] = 1;
        return mask;
    }

    std::vector<uint8_t> map_mask(int stride) const {
        std::vector<uint8_t> mask(kMapWords, TB_ENABLE_PSD_MAP && stride == 1);
        if (!TB_ENABLE_PSD_MAP || stride < 0 || stride == 1) return mask;
        for (size_t i = 0; stride > 1 && i < kMapWords; i += size_t(stride))
            mask[i] = 1;
        for (const Event& event : h_.model.events()) {
            if (event.cls == kReject) continue;
            const int bin = spectrum_bin(event.feature[0], hist_shift(event.channel));
            const int32_t tail = event.feature[2 + std::min(event.tail_sel, 2)];
            for (int bank = 0; bank < 2; bank++)
                mask[HistBank::map_index(bin / 8, map_ratio_bin(tail, event.feature[0], boundary_[bank]))] = 1;
        }
        return mask;
    }

    // The marked words from a base address, back to back; unmarked words read as 0
    std::vector<uint32_t> read_marked(uint32_t base, const std::vector<uint8_t>& marked, const char* what) {
        std::vector<uint32_t> words(marked.size(), 0);
        std::vector<std::pair<size_t, std::shared_ptr<ApbAccess>>> accesses;
        size_t refused = 0;
        for (size_t i = 0; i <= marked.size(); i++) {
            if (i < marked.size() && marked[i]) accesses.push_back({i, h_.post(base + uint32_t(4 * i), 0, false)});
            if (accesses.empty() || (accesses.size() < 256 && i < marked.size())) continue;
            while (!accesses.back().second->done)
                h_.cycle();
            for (const auto& access : accesses) {
                words[access.first] = access.second->rdata;
                refused += access.second->slverr || access.second->aborted;
            }
            accesses.clear();
        }
        h_.bench.check(refused == 0, "%zu %s reads refused", refused, what);
        return words;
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
                const HistDifference d =
                    compare_hist(model.frozen(), op.spectrum, op.map, op.spectrum_read, op.map_read, 12);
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
        std::vector<uint8_t> map_read;
    };

    // Snapshots and swaps share one record count, which only grows
    uint64_t split(uint32_t address, uint32_t command, uint32_t sequence_register, Op::Kind kind, const char* what) {
        const ApbAccess a = h_.write(address, command);
        h_.bench.check(!a.slverr, "%s refused", what);
        last_ = HistModel::unwrap(last_, h_.read(sequence_register) & 0xFFFF);
        ops_.push_back({kind, last_, 0});
        return last_;
    }

    Harness& h_;
    std::vector<Op> ops_;
    uint16_t boundary_[2][kBoundaries] = {};
    uint64_t last_ = 0;
    uint64_t counted_ = 0;
};

// Reset, standard set-up, shifts and boundaries, both banks cleared, run started
void hist_start(Harness& h, HistHost& host);

// One latched set as the host reads it, between two reads of RATE_LATCHES that agree
struct LatchedSet {
    uint32_t latches = 0;
    uint32_t sequence = 0;
    uint32_t rob_drops = 0;
    uint32_t ring_drops = 0;
    RateSet counts;
    int64_t first_edge = 0;
    int64_t last_edge = 0;
};

LatchedSet read_latched(Harness& h);

// The sets the host read, checked against the model once every record of the run is known
class RateHost {
  public:
    explicit RateHost(Harness& h) : h_(h) {
        h_.after_edge.push_back([this]() {
            const int64_t n = h_.model.index() - 1;
            model_.edge(h_.model, n, pps_at(h_, n));
        });
    }

    // After a reset of the block, which loses the running interval and the latched set
    void restart() {
        model_.reset();
        sets_.clear();
    }

    void read() { sets_.push_back(read_latched(h_)); }

    // Waits for the latch of a PPS edge and reads its set
    void read_after(int64_t pps_index) {
        while (h_.model.index() < pps_index + 8)
            h_.cycle();
        read();
    }

    const RateModel& model() const { return model_; }
    const std::vector<LatchedSet>& sets() const { return sets_; }

    // Ring drops by sequence number, for runs whose host ring saw every written record
    void count_ring_drops_from_host() { ring_drops_from_host_ = true; }

    // Latches the drained run with a PPS edge ten cycles on, then checks every set read, with the
    // ring drops counted from the host
    void latch_and_check();

    void check(uint64_t rob_drops_total = 0) {
        const std::vector<Event> records = h_.model.events();
        std::vector<uint8_t> received;
        if (ring_drops_from_host_) {
            received.assign(records.size() + 1, 0);
            for (const auto& record : h_.received) {
                const uint64_t number = HistModel::unwrap(0, KP_REC_SEQUENCE(record.data()));
                if (number < received.size()) received[size_t(number)] = 1;
            }
        }
        const auto& latches = model_.latches();
        uint64_t previous = 0;
        uint32_t previous_latches = 0;
        uint64_t rob_drops = 0;
        int mismatches = 0;
        for (const LatchedSet& seen : sets_) {
            if (seen.latches == 0) {
                expect_zero(seen);
                continue;
            }
            const size_t i = size_t(seen.latches - 1);
            if (i >= latches.size()) {
                h_.bench.check(false, "RATE_LATCHES %u, the model latched %zu times", seen.latches, latches.size());
                continue;
            }
            const RateSet& cycles = latches[i].cycles;
            const uint64_t first = previous;
            const uint64_t next = HistModel::unwrap(previous, seen.sequence);
            rob_drops += seen.rob_drops;

            // Elapsed, live and dead on every latch the host read
            h_.bench.check(seen.counts.elapsed == cycles.elapsed, "latch %u: ELAPSED %llu, model %llu", seen.latches,
                           (unsigned long long)seen.counts.elapsed, (unsigned long long)cycles.elapsed);
            for (int c = 0; c < kNumChannels; c++) {
                h_.bench.check(seen.counts.live[c] + seen.counts.dead[c] == seen.counts.elapsed,
                               "latch %u channel %d: live %llu + dead %llu != elapsed %llu", seen.latches, c,
                               (unsigned long long)seen.counts.live[c], (unsigned long long)seen.counts.dead[c],
                               (unsigned long long)seen.counts.elapsed);
                if (seen.counts.live[c] != cycles.live[c] || seen.counts.dead[c] != cycles.dead[c])
                    if (mismatches++ < 8)
                        h_.bench.check(false, "latch %u channel %d: live %llu dead %llu, model %llu and %llu",
                                       seen.latches, c, (unsigned long long)seen.counts.live[c],
                                       (unsigned long long)seen.counts.dead[c], (unsigned long long)cycles.live[c],
                                       (unsigned long long)cycles.dead[c]);
            }

            // Record counts only where the previous latch was read too, so the interval's records are known
            if (seen.latches == previous_latches + 1) check_records(seen, records, first, next, received);
            previous = next;
            previous_latches = seen.latches;
            intervals_checked_++;
        }
        h_.bench.check(mismatches == 0, "%d live or dead counts differ from the model", mismatches);

        // Every drop in exactly one interval, once the last interval has closed
        if (rob_drops_total != ~0ull)
            h_.bench.check(rob_drops == rob_drops_total, "ROB_DROPS over the intervals %llu, ROB_DROP counters %llu",
                           (unsigned long long)rob_drops, (unsigned long long)rob_drops_total);
    }

    int intervals_checked() const { return intervals_checked_; }
    uint64_t ring_drops_seen() const { return ring_drops_seen_; }

  private:
    void expect_zero(const LatchedSet& seen) {
        bool zero = seen.sequence == 0 && seen.counts.elapsed == 0 && seen.rob_drops == 0 && seen.ring_drops == 0;
        for (int c = 0; c < kNumChannels; c++)
            zero = zero && seen.counts.live[c] == 0 && seen.counts.dead[c] == 0 && seen.counts.vetoed[c] == 0 &&
                   seen.counts.recovered[c] == 0 && seen.counts.led[c] == 0;
        h_.bench.check(zero, "latched set not 0 before the first PPS edge");
    }

    void check_records(const LatchedSet& seen, const std::vector<Event>& records, uint64_t first, uint64_t next,
                       const std::vector<uint8_t>& received) {
        RateSet want;
        rate_count_records(want, records, first, next);
        for (int c = 0; c < kNumChannels; c++) {
            for (int k = 0; k < 4; k++)
                h_.bench.check(seen.counts.cls[c][k] == want.cls[c][k], "latch %u channel %d class %d: %u, model %u",
                               seen.latches, c, k, seen.counts.cls[c][k], want.cls[c][k]);
            h_.bench.check(seen.counts.vetoed[c] == want.vetoed[c], "latch %u channel %d VETOED %u, model %u",
                           seen.latches, c, seen.counts.vetoed[c], want.vetoed[c]);
            h_.bench.check(seen.counts.recovered[c] == want.recovered[c], "latch %u channel %d RECOVERED %u, model %u",
                           seen.latches, c, seen.counts.recovered[c], want.recovered[c]);
            h_.bench.check(seen.counts.led[c] == want.led[c], "latch %u channel %d LED %u, model %u", seen.latches, c,
                           seen.counts.led[c], want.led[c]);
        }
        for (int r = 0; r < kNumReasons; r++)
            h_.bench.check(seen.counts.reason[r] == want.reason[r], "latch %u REASON_%d %u, model %u", seen.latches,
                           r, seen.counts.reason[r], want.reason[r]);
        if (!received.empty()) {
            uint32_t dropped = 0;
            for (uint64_t i = first; i < next && i < received.size(); i++)
                dropped += !received[size_t(i)];
            h_.bench.check(seen.ring_drops == dropped, "latch %u RING_DROPS %u, %u records missing from the host",
                           seen.latches, seen.ring_drops, dropped);
            ring_drops_seen_ += dropped;
        }
    }

    Harness& h_;
    RateModel model_;
    std::vector<LatchedSet> sets_;
    bool ring_drops_from_host_ = false;
    int intervals_checked_ = 0;
    uint64_t ring_drops_seen_ = 0;
};

// ROB_DROP summed over the channels
uint64_t rob_drop_total(Harness& h);

}  // namespace kp
