// Failure count, checks and lanes of the hand-worked model cases
#pragma once

#include <cstdio>
#include <functional>

#include "kp_model.h"

namespace kp {

inline int hand_failures = 0;

inline void expect(bool condition, const char* name, const char* what) {
    if (!condition) {
        std::printf("  %s: %s\n", name, what);
        hand_failures++;
    }
}

// Lanes from the model's index to end, with a sample each for up to 16 channels
inline void run_lanes(BlockModel& model, int64_t end, const std::function<LaneSample(int, int64_t)>& lane) {
    while (model.index() < end) {
        LaneSample lanes[kNumChannels];
        for (int c = 0; c < kNumChannels; c++)
            lanes[c] = lane(c, model.index());
        model.step(lanes);
    }
}

// Prints the verdict line and gives the exit code
inline int hand_verdict(const char* test) {
    std::printf("%s %s\n", hand_failures ? "FAIL" : "PASS", test);
    return hand_failures ? 1 : 0;
}

}  // namespace kp
