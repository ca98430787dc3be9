// Reference rate counters: intervals between PPS latches, live and dead time, record counts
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
    uint32_t vetoed[kNumChannels] = {};
    uint32_t reason[kNumReasons] = {};
    uint32_t recovered[kNumChannels] = {};
    uint32_t led[kNumChannels] = {};
    uint32_t records = 0;
};

// Records first to last - 1 of the retired records in order, counted by class, veto, reason, recovery and LED
void rate_count_records(RateSet& set, const std::vector<Event>& records, uint64_t first, uint64_t last);

class RateModel {
  public:
    // A PPS edge at k latches at edge k + 2; live and dead lag the interval by three indices
    static constexpr int kLatchLag = 2;
    static constexpr int kLiveLag = 3;

    struct Latch {
        int64_t pps_edge;
        int64_t edge;
        RateSet cycles;
    };

    void reset();

    // After the block model took index n, with pps as sampled at edge n
    void edge(const BlockModel& model, int64_t n, bool pps);

    const std::vector<Latch>& latches() const { return latches_; }

  private:
    struct Cumulative {
        uint64_t live[kNumChannels];
        uint64_t dead[kNumChannels];
    };
    Cumulative through(int64_t index) const;

    bool pps_[2] = {};
    Cumulative recent_[8] = {};
    Cumulative start_{};
    int64_t start_edge_ = 0;
    std::vector<Latch> latches_;
};

}  // namespace kp
