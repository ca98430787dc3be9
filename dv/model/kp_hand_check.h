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

// A one-leaf forest in bank 1, validated and made active, so that events latch a valid bank and the
// forest adds no reason of its own
inline void load_leaf_bank(BlockModel& model) {
    const uint64_t leaf = uint64_t{2} << 62 | uint64_t{0x100} << 42;
    model.apb_write(0x12020, 1);
    model.apb_write(0x11000, uint32_t(leaf));
    model.apb_write(0x11004, uint32_t(leaf >> 32));
    model.apb_write(0x12000, 2u | 1u << 4);
    model.apb_write(0x12000, 1u);
}

// Prints the verdict line and gives the exit code
inline int hand_verdict(const char* test) {
    std::printf("%s %s\n", hand_failures ? "FAIL" : "PASS", test);
    return hand_failures ? 1 : 0;
}

}  // namespace kp
