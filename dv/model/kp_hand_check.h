// Failure count and check of the hand-worked model cases
#pragma once

#include <cstdio>

namespace kp {

inline int hand_failures = 0;

inline void expect(bool condition, const char* name, const char* what) {
    if (!condition) {
        std::printf("  %s: %s\n", name, what);
        hand_failures++;
    }
}

// Prints the verdict line and gives the exit code
inline int hand_verdict(const char* test) {
    std::printf("%s %s\n", hand_failures ? "FAIL" : "PASS", test);
    return hand_failures ? 1 : 0;
}

}  // namespace kp
