// Reference coincidence: multiplicity and paddle veto within +/-W samples of each trigger
#include "kp_model_coinc.h"

#include <algorithm>

#include "kp_model.h"

namespace kp {

int CoincModel::window_for(int64_t t) const {
    int window = 0;
    for (const auto& write : writes_)
        if (t + kDecisionLag >= write.first) window = write.second;
    return window;
}

int CoincModel::largest_window() const {
    int window = 0;
    for (const auto& write : writes_)
        window = std::max(window, write.second);
    return window;
}

void CoincModel::apply(std::vector<Event>& events) const {
    std::vector<size_t> order(events.size());
    for (size_t i = 0; i < order.size(); i++)
        order[i] = i;
    std::sort(order.begin(), order.end(), [&](size_t a, size_t b) { return events[a].t < events[b].t; });

    // Every trigger looks up to the largest window each side, then keeps those inside its own
    const int64_t reach = largest_window();
    size_t low = 0;
    for (size_t k = 0; k < order.size(); k++) {
        Event& event = events[order[k]];
        const int64_t window = window_for(event.t);
        while (events[order[low]].t < event.t - reach)
            low++;
        uint32_t channels = 0;
        bool veto = false;
        for (size_t j = low; j < order.size() && events[order[j]].t <= event.t + reach; j++) {
            const Event& other = events[order[j]];
            if (other.led || other.t < event.t - window || other.t > event.t + window) continue;
            if (other.reasons & (1u << kPaddle))
                veto = true;
            else
                channels |= 1u << other.channel;
        }
        event.mult = __builtin_popcount(channels);
        event.veto = veto;
    }
}

}  // namespace kp
