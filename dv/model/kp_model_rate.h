// Reference rate counters: live, dead and elapsed cycles, class and reason counts, PPS latching
#pragma once

#include <cstdint>
#include <vector>

#include "kp_model.h"

namespace kp {

constexpr int kNumReasons = 12;

struct RateSet {
    uint64_t elapsed = 0;
    uint64_t live[kNumChannels] = {};
    uint64_t dead[kNumChannels] = {};
    uint32_t cls[kNumChannels][4] = {};
    uint32_t reason[kNumChannels][kNumReasons] = {};
    uint32_t veto[kNumChannels] = {};
    uint32_t rob_drop[kNumChannels] = {};
};

// Class and reason counts of one retired event; vetoed events count as vetoes, not by class
void rate_count(RateSet& set, const Event& event);

class RateModel {
  public:
    // Edges from a PPS edge at k to the edge that latches
    static constexpr int kLatchLag = 2;

    void reset();

    // After the block model took index n, with pps as sampled at edge n
    void edge(const BlockModel& model, int64_t n, bool pps);

    // Latches so far, as the index of the latching edge; a set covers the indices from the
    // previous latch (or reset) up to the one before its own latch
    const std::vector<int64_t>& latches() const { return latch_index_; }
    const RateSet& cycles_of(size_t latch) const { return cycles_[latch]; }
    RateSet running_cycles() const;
    int64_t pps_edges() const { return pps_edges_; }

  private:
    bool pps_[2] = {};
    int64_t pps_edges_ = 0;
    int64_t latch_due_ = -1;
    RateSet start_{};
    int64_t start_index_ = 0;
    RateSet now_{};
    std::vector<int64_t> latch_index_;
    std::vector<RateSet> cycles_;
};

}  // namespace kp
