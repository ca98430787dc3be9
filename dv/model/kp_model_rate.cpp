// Reference rate counters: live, dead and elapsed cycles, class and reason counts, PPS latching
#include "kp_model_rate.h"

namespace kp {

void rate_count(RateSet& set, const Event& event) {
    const int c = event.channel;
    if (event.veto) {
        set.veto[c]++;
        return;
    }
    set.cls[c][event.cls]++;
    for (int r = 0; r < kNumReasons; r++)
        if ((event.reasons >> r) & 1) set.reason[c][r]++;
}

void RateModel::reset() { *this = RateModel(); }

void RateModel::edge(const BlockModel& model, int64_t n, bool pps) {
    now_.elapsed = uint64_t(n + 1);
    for (int c = 0; c < kNumChannels; c++) {
        now_.live[c] = model.channel(c).live;
        now_.dead[c] = model.channel(c).dead;
    }

    // Edge at k when low at k-1 and high at k and k+1, seen once edge k+1 is taken
    if (!pps_[0] && pps_[1] && pps) {
        pps_edges_++;
        latch_due_ = n - 1 + kLatchLag;
    }
    pps_[0] = pps_[1];
    pps_[1] = pps;

    // The set latched at edge L covers indices up to L - 1
    if (n + 1 == latch_due_) {
        RateSet set;
        set.elapsed = now_.elapsed - start_.elapsed;
        for (int c = 0; c < kNumChannels; c++) {
            set.live[c] = now_.live[c] - start_.live[c];
            set.dead[c] = now_.dead[c] - start_.dead[c];
        }
        cycles_.push_back(set);
        latch_index_.push_back(latch_due_);
        start_ = now_;
        start_index_ = latch_due_;
        latch_due_ = -1;
    }
}

RateSet RateModel::running_cycles() const {
    RateSet set;
    set.elapsed = now_.elapsed - start_.elapsed;
    for (int c = 0; c < kNumChannels; c++) {
        set.live[c] = now_.live[c] - start_.live[c];
        set.dead[c] = now_.dead[c] - start_.dead[c];
    }
    return set;
}

}  // namespace kp
