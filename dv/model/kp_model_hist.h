// Reference histograms: class spectra per channel and the PSD map, in two banks
#pragma once

#include <cstdint>
#include <vector>

#include "kp_model.h"

namespace kp {

constexpr int kSpectrumBins = 2048;
constexpr int kSpectrumClasses = 3;
constexpr int kMapEnergyBins = 256;
constexpr int kMapRatioBins = 128;
constexpr int kBoundaries = kMapRatioBins - 1;
constexpr size_t kSpectrumWords = size_t(kNumChannels) * kSpectrumClasses * kSpectrumBins;
constexpr size_t kMapWords = size_t(kMapEnergyBins) * kMapRatioBins;

int spectrum_bin(int32_t total, int shift);
int map_ratio_bin(int32_t tail, int32_t total, const uint16_t boundary[kBoundaries]);

struct HistBank {
    std::vector<uint32_t> spectrum = std::vector<uint32_t>(kSpectrumWords, 0);
    std::vector<uint32_t> map = std::vector<uint32_t>(kMapWords, 0);
    bool known = false;
    uint64_t records = 0;

    static size_t spectrum_index(int channel, int cls, int bin) {
        return size_t((channel * kSpectrumClasses + cls) * kSpectrumBins + bin);
    }
    static size_t map_index(int energy, int ratio) { return size_t(energy * kMapRatioBins + ratio); }
};

// The host's operations replayed on the retired records, which are the model's events in close
// order when no event was dropped at the reorder buffer. A record's place in that order is its
// sequence number unwrapped.
class HistModel {
  public:
    HistModel(bool with_map, const std::vector<Event>* records) : with_map_(with_map), records_(records) {}

    void set_shift(int channel, int shift) { shift_[channel] = shift; }
    void set_boundary(int bank, int index, uint16_t value) { boundary_[bank][index] = value; }

    // Records before first_after (absolute) go to the live bank, then the banks swap
    void snapshot(uint64_t first_after);
    void swap_boundaries(uint64_t first_after);
    void clear() { clear_bank(1 - live_); }
    void clear_bank(int bank);

    // The frozen bank as the host reads it after the last snapshot
    const HistBank& frozen() const { return bank_[1 - live_]; }
    int live_bank() const { return live_; }
    uint64_t counted() const { return counted_; }

    // Absolute record number of a 16-bit sequence number at or after a previous one
    static uint64_t unwrap(uint64_t previous, uint32_t sequence) {
        return previous + ((uint64_t(sequence) - previous) & 0xFFFF);
    }

  private:
    void count(const Event& event, uint64_t number);

    bool with_map_;
    const std::vector<Event>* records_;
    int shift_[kNumChannels] = {};
    uint16_t boundary_[2][kBoundaries] = {};
    std::vector<uint64_t> swaps_;
    HistBank bank_[2];
    int live_ = 0;
    uint64_t next_ = 0;
    uint64_t counted_ = 0;
};

// Bin by bin over the words that were read; differing words are counted and the first few printed
struct HistDifference {
    uint64_t spectrum_words = 0;
    uint64_t map_words = 0;
};
HistDifference compare_hist(const HistBank& expected, const std::vector<uint32_t>& spectrum,
                            const std::vector<uint32_t>& map, const std::vector<uint8_t>& spectrum_read,
                            const std::vector<uint8_t>& map_read, int report_limit);

}  // namespace kp
