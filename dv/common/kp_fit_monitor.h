// Reports of the fit monitor bound into kp_tree
#pragma once

#include <svdpi.h>

#include <cstdint>
#include <functional>

namespace kp {

// The twelve features of a closing slot and their final bits
struct SlotReport {
    int slot = 0;
    int32_t feature[12] = {};
    unsigned final_bits = 0;
};

inline bool fit_monitor_attached = false;
inline std::function<void(const SlotReport&)> fit_monitor_sink;

}  // namespace kp

// Every testbench that elaborates kp_tree links the monitor's imports, and only the top-level one sets a
// sink. The definitions are weak because each file that includes this one carries a copy.
extern "C" __attribute__((weak)) void kp_fit_monitor_attach() { kp::fit_monitor_attached = true; }

extern "C" __attribute__((weak)) void kp_fit_monitor_close(int slot, const svBitVecVal* features, int final_bits) {
    if (!kp::fit_monitor_sink) return;
    kp::SlotReport report;
    report.slot = slot;
    for (int i = 0; i < 12; i++)
        report.feature[i] = int32_t(features[i]);
    report.final_bits = unsigned(final_bits);
    kp::fit_monitor_sink(report);
}
