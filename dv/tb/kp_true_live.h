// Live time of a lane from the stimulus' own pulse times
#pragma once

#include <cstdint>
#include <vector>

#include "kp_stimulus.h"

namespace kp {

// The arm, re-arm, step-arm, trigger and event-end rules applied to the lane's signal above its
// offset, in 14.6, from index first on. The signal is either the noise-free pulse sum or the samples as
// driven; the difference between the two is the dead time that noise adds.
class TrueLiveTime {
  public:
    static constexpr int kLead = 40;

    // Signal from first - kLead up to last
    static std::vector<double> pulse_signal(const Lane& lane, int64_t first, int64_t last);

    TrueLiveTime(const std::vector<double>& signal, const ChannelConfig& config, int64_t first, int64_t last);

    // Live indices in [first, last)
    uint64_t live(int64_t first, int64_t last) const;
    uint64_t arms() const { return arms_; }
    uint64_t timeouts() const { return timeouts_; }
    // Arms where the level rule alone would not have armed
    uint64_t step_arms() const { return step_arms_; }

  private:
    int64_t first_;
    std::vector<uint8_t> live_;
    uint64_t arms_ = 0;
    uint64_t timeouts_ = 0;
    uint64_t step_arms_ = 0;
};

}  // namespace kp
