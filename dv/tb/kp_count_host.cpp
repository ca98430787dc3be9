// Host side of the histogram and rate tests: window reads, PPS pulses and the latched set
#include "kp_count_host.h"

#include <algorithm>

namespace kp {

std::vector<uint32_t> read_words(Harness& h, uint32_t address, size_t count, size_t* refused) {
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

void run_until(Harness& h, int64_t index) {
    while (h.model.index() < index)
        h.cycle();
}

void pps_pulse(Harness& h, int64_t index, int width) { h.pps_pulses.push_back({index, width}); }

bool pps_at(const Harness& h, int64_t index) {
    for (const auto& pulse : h.pps_pulses)
        if (index >= pulse.first && index < pulse.first + pulse.second) return true;
    return false;
}

// The standard pulses spread over the spectrum, and the largest totals land in bin 2047
int hist_shift(int channel) { return 9 + channel % 3; }

// Even steps of the tail-to-total fraction from 2^-7 upwards; bank 0 halves every seventeenth
// boundary, so it decreases in places, which the search still defines
uint16_t boundary(int bank, int index) {
    const int step = bank == 0 ? 400 : 380;
    const uint32_t value = 512u + uint32_t(step * index);
    if (bank == 0 && index % 17 == 5) return uint16_t(value / 2);
    return uint16_t(std::min<uint32_t>(value, 0xFFFF));
}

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

LatchedSet read_latched(Harness& h) {
    LatchedSet set;
    size_t refused = 0;
    auto read = [&h, &refused](uint32_t address) {
        bool slverr = false;
        const uint32_t value = h.read(address, &slverr);
        refused += slverr;
        return value;
    };
    for (int attempt = 0; attempt < 4; attempt++) {
        auto first = h.post(KP_RATE_LATCHES, 0, false);
        while (!first->done)
            h.cycle();
        refused += first->slverr;
        set.first_edge = first->index;
        set.latches = first->rdata;
        set.sequence = read(KP_RATE_SEQUENCE) & 0xFFFF;
        set.counts.elapsed = read(KP_RATE_ELAPSED_LO) | uint64_t(read(KP_RATE_ELAPSED_HI) & 0xFFFF) << 32;
        set.rob_drops = read(KP_RATE_ROB_DROPS);
        set.ring_drops = read(KP_RATE_RING_DROPS);
        for (int r = 0; r < kNumReasons; r++)
            set.counts.reason[r] = read(KP_RATE_REASON(r));
        size_t recovered_refused = 0;
        const std::vector<uint32_t> recovered = read_words(h, KP_RATE_RECOVERED(0), kNumChannels, &recovered_refused);
        refused += recovered_refused;
        std::copy(recovered.begin(), recovered.end(), set.counts.recovered);
        size_t led_refused = 0;
        const std::vector<uint32_t> led = read_words(h, KP_RATE_LED(0), kNumChannels, &led_refused);
        refused += led_refused;
        std::copy(led.begin(), led.end(), set.counts.led);
        for (int c = 0; c < kNumChannels; c++) {
            size_t words_refused = 0;
            const std::vector<uint32_t> words = read_words(h, KP_COUNTER_ADDR(c, 0), 8, &words_refused);
            refused += words_refused;
            set.counts.live[c] = KP_CNT_LIVE(words[0], words[2]);
            set.counts.dead[c] = KP_CNT_DEAD(words[1], words[2]);
            for (int k = 0; k < 4; k++)
                set.counts.cls[c][k] = words[3 + size_t(k)];
            set.counts.vetoed[c] = words[7];
        }
        auto last = h.post(KP_RATE_LATCHES, 0, false);
        while (!last->done)
            h.cycle();
        set.last_edge = last->index;
        h.bench.check(refused == 0, "%zu reads of the latched set refused", refused);
        if (last->rdata == set.latches) return set;
        refused = 0;
    }
    h.bench.check(false, "RATE_LATCHES changed during four reads of the latched set in a row");
    return set;
}

void RateHost::latch_and_check() {
    const int64_t edge = h_.model.index() + 10;
    pps_pulse(h_, edge);
    read_after(edge);
    count_ring_drops_from_host();
    check(rob_drop_total(h_));
}

uint64_t rob_drop_total(Harness& h) {
    uint64_t total = 0;
    for (int c = 0; c < kNumChannels; c++)
        total += h.read(KP_COUNTER_ADDR(c, KP_CNT_ROB_DROP));
    return total;
}

}  // namespace kp
