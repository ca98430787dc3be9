// Reference coincidence: multiplicity and paddle veto within +/-W samples of each trigger
#pragma once

#include <cstdint>
#include <utility>
#include <vector>

namespace kp {

struct Event;

class CoincModel {
  public:
    void reset() { writes_.clear(); }

    // A COINC_WINDOW write completing at edge w applies to triggers with t + 11 >= w
    void write_window(int64_t edge, uint32_t data) { writes_.emplace_back(edge, int(data & 0xFF)); }
    int window_for(int64_t t) const;
    int largest_window() const;

    // MULT and VETO of every event from the triggers of all of them, REJECT and dropped ones included.
    // An LED trigger counts for no event, its own included, but gets a result of its own.
    void apply(std::vector<Event>& events) const;

  private:
    static constexpr int kDecisionLag = 11;
    std::vector<std::pair<int64_t, int>> writes_;
};

}  // namespace kp
