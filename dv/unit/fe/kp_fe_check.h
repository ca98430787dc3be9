// Conditioned outputs of the front end as a testbench sees them, and their check
#pragma once

#include "kp_lane_stimulus.h"

namespace kp {

struct Conditioned {
  int64_t cond_y = 0;
  bool cond_valid = false;
  bool cond_gap = false;
  bool cond_ovr = false;
  bool level_over = false;
  bool level_quiet = false;
  int64_t baseline = 0;
};

// Registered outputs, after an edge
template <typename Dut>
void capture_conditioned(const Dut& dut, Conditioned& now) {
  now.cond_y = sign_extend(dut.cond_y, kYWidth);
  now.cond_valid = dut.cond_valid;
  now.cond_gap = dut.cond_gap;
  now.cond_ovr = dut.cond_ovr;
  now.baseline = sign_extend(dut.baseline, kBaselineWidth);
}

// Index n against the model: y and the lane flags leave in cycle n + 1, the
// baseline for sample n is in the register in cycle n, the level in cycle n + 2
template <typename BenchType>
void check_conditioned(BenchType& bench, const FeModel& model, int64_t n, const Conditioned& at_sample,
                       const Conditioned& at_output, const Conditioned& at_level) {
  const Sample& sample = model.sample(n);
  bench.check(at_output.cond_y == model.y(n), "y[%" PRId64 "] = %" PRId64 ", expected %" PRId64, n,
              at_output.cond_y, model.y(n));
  bench.check(at_output.cond_valid == sample.valid && at_output.cond_gap == !sample.valid &&
                  at_output.cond_ovr == (sample.valid && sample.overrange),
              "valid, gap, over-range of index %" PRId64, n);
  bench.check(at_sample.baseline == model.baseline_at(n),
              "baseline for sample %" PRId64 " is %" PRId64 ", expected %d", n, at_sample.baseline,
              model.baseline_at(n));
  bench.check(at_level.level_over == model.over(n), "level of index %" PRId64, n);
  bench.check(at_level.level_quiet == model.quiet(n), "quiet level of index %" PRId64, n);
}

}  // namespace kp
