// Reference histograms: class spectra per channel and the PSD map, in two banks
#include "kp_model_hist.h"

#include <algorithm>
#include <cstdio>

namespace kp {

int spectrum_bin(int32_t total, int shift) {
    const int64_t bin = total < 0 ? 0 : int64_t(total) >> shift;
    return int(std::min<int64_t>(bin, kSpectrumBins - 1));
}

// Seven steps from the top weight; decreasing boundaries are allowed and still decide the bin
int map_ratio_bin(int32_t tail, int32_t total, const uint16_t boundary[kBoundaries]) {
    int r = 0;
    for (int m = 64; m >= 1; m >>= 1)
        if (int64_t(tail) * 65536 >= int64_t(boundary[r + m - 1]) * int64_t(total)) r += m;
    return r;
}

void HistModel::count(const Event& event, uint64_t number) {
    if (event.cls == kReject || event.veto) return;
    HistBank& bank = bank_[live_];
    bank.records++;
    counted_++;
    auto bump = [](uint32_t& bin) {
        if (bin != 0xFFFFFFFFu) bin++;
    };
    const int32_t total = event.feature[0];
    const int32_t tail = event.tail_field();
    const int bin = spectrum_bin(total, shift_[event.channel]);
    bump(bank.spectrum[HistBank::spectrum_index(event.channel, event.cls, bin)]);
    if (!with_map_) return;

    // Boundary bank active at the handover
    int active = 0;
    for (uint64_t swap : swaps_)
        if (number >= swap) active ^= 1;
    bump(bank.map[HistBank::map_index(bin / 8, map_ratio_bin(tail, total, boundary_[active]))]);
}

void HistModel::snapshot(uint64_t first_after) {
    for (; next_ < first_after && next_ < records_->size(); next_++)
        count((*records_)[size_t(next_)], next_);
    live_ ^= 1;
}

void HistModel::swap_boundaries(uint64_t first_after) { swaps_.push_back(first_after); }

void HistModel::clear_bank(int bank) {
    std::fill(bank_[bank].spectrum.begin(), bank_[bank].spectrum.end(), 0u);
    std::fill(bank_[bank].map.begin(), bank_[bank].map.end(), 0u);
    bank_[bank].known = true;
    bank_[bank].records = 0;
}

HistDifference compare_hist(const HistBank& expected, const std::vector<uint32_t>& spectrum,
                            const std::vector<uint32_t>& map, const std::vector<uint8_t>& spectrum_read,
                            const std::vector<uint8_t>& map_read, int report_limit) {
    HistDifference difference;
    int reported = 0;
    for (size_t i = 0; i < spectrum.size() && i < expected.spectrum.size(); i++) {
        if (!spectrum_read[i] || spectrum[i] == expected.spectrum[i]) continue;
        difference.spectrum_words++;
        if (reported++ < report_limit)
            std::printf("  spectrum channel %zu class %zu bin %zu: expected %u, seen %u\n",
                        i / (kSpectrumClasses * kSpectrumBins), i / kSpectrumBins % kSpectrumClasses,
                        i % kSpectrumBins, expected.spectrum[i], spectrum[i]);
    }
    for (size_t i = 0; i < map.size() && i < expected.map.size(); i++) {
        if (!map_read[i] || map[i] == expected.map[i]) continue;
        difference.map_words++;
        if (reported++ < report_limit)
            std::printf("  map energy %zu ratio %zu: expected %u, seen %u\n", i / kMapRatioBins, i % kMapRatioBins,
                        expected.map[i], map[i]);
    }
    return difference;
}

}  // namespace kp
