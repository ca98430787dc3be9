// Reference rate counters: intervals between PPS latches, live and dead time, record counts
#include "kp_model_rate.h"

namespace kp {

void rate_count_records(RateSet& set, const std::vector<Event>& records, uint64_t first, uint64_t last) {
    for (uint64_t i = first; i < last && i < records.size(); i++) {
        const Event& event = records[size_t(i)];
        set.records++;
        if (event.veto)
            set.vetoed[event.channel]++;
        else
            set.cls[event.channel][event.cls]++;
        for (int r = 0; r < kNumReasons; r++)
            set.reason[r] += (event.reasons >> r) & 1;
        set.recovered[event.channel] += event.recovered();
        set.led[event.channel] += event.led;
    }
}

void RateModel::reset() { *this = RateModel(); }

// Indices -3 to -1 before reset count as dead
RateModel::Cumulative RateModel::through(int64_t index) const {
    if (index >= 0) return recent_[index & 7];
    Cumulative before{};
    for (int c = 0; c < kNumChannels; c++)
        before.dead[c] = uint64_t(index + 1 + kLiveLag);
    return before;
}

void RateModel::edge(const BlockModel& model, int64_t n, bool pps) {
    Cumulative& now = recent_[n & 7];
    for (int c = 0; c < kNumChannels; c++) {
        now.live[c] = model.channel(c).live;
        now.dead[c] = model.channel(c).dead + kLiveLag;
    }

    // Edge at k when low at k-1 and high at k and k+1, seen once edge k+1 is taken
    const bool pps_edge = !pps_[0] && pps_[1] && pps;
    pps_[0] = pps_[1];
    pps_[1] = pps;
    if (!pps_edge) return;

    Latch latch;
    latch.pps_edge = n - 1;
    latch.edge = latch.pps_edge + kLatchLag;
    latch.cycles.elapsed = uint64_t(latch.edge - start_edge_);
    const Cumulative end = through(latch.edge - 1 - kLiveLag);
    for (int c = 0; c < kNumChannels; c++) {
        latch.cycles.live[c] = end.live[c] - start_.live[c];
        latch.cycles.dead[c] = end.dead[c] - start_.dead[c];
    }
    latches_.push_back(latch);
    start_ = end;
    start_edge_ = latch.edge;
}

}  // namespace kp
