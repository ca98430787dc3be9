// kp_mul32x16 against 64-bit C++ arithmetic: value, latency and tag
#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kTagWidth = TB_TAG_W;
constexpr int kLatency = 3;
constexpr int kRandomCycles = 50000;
constexpr int kProductWidth = 48;

constexpr int32_t kCornerA[] = {0, -1, 1, INT32_MIN, INT32_MAX, INT32_MIN + 1, 0x55555555};
constexpr uint16_t kCornerB[] = {0, 1, 0xFFFF, 0x8000, 0x7FFF, 0x00FF, 0xFF00};

struct Issue {
  bool valid = false;
  int32_t a = 0;
  uint16_t b = 0;
  uint32_t tag = 0;
};

int64_t sign_extend(uint64_t value, int width) {
  const uint64_t sign = 1ull << (width - 1);
  value &= (sign << 1) - 1;
  return static_cast<int64_t>((value ^ sign) - sign);
}

}  // namespace

int main(int argc, char** argv) {
  kp::Bench<Vdut> bench(argc, argv, "mul32x16", kRandomCycles + 1000);
  Vdut& dut = *bench.dut;

  // Operands: every pair of corners back to back, then random traffic
  std::vector<Issue> plan;
  for (int32_t a : kCornerA) {
    for (uint16_t b : kCornerB) plan.push_back({true, a, b, 0});
  }
  for (int step = 0; step < kRandomCycles; ++step) {
    Issue issue;
    issue.valid = bench.chance(70);
    issue.a = bench.chance(10) ? kCornerA[bench.below(7)] : static_cast<int32_t>(bench.random());
    issue.b = bench.chance(10) ? kCornerB[bench.below(7)] : static_cast<uint16_t>(bench.random());
    plan.push_back(issue);
  }

  std::vector<Issue> history;
  int checked = 0;

  dut.rst_n = 0;
  dut.in_valid = 0;
  bench.tick();
  bench.tick();

  for (size_t step = 0; step < plan.size() + kLatency; ++step) {
    Issue issue = step < plan.size() ? plan[step] : Issue{};
    issue.tag = static_cast<uint32_t>(bench.random_bits(kTagWidth)[0]);
    // A short reset now and then empties the pipeline
    const bool reset = step > 100 && bench.chance(1) && bench.chance(10);

    dut.rst_n = !reset;
    dut.in_valid = issue.valid;
    dut.in_a = static_cast<uint32_t>(issue.a);
    dut.in_b = issue.b;
    dut.in_tag = issue.tag;
    bench.tick();

    history.push_back(issue);
    if (reset) {
      for (size_t back = 0; back < kLatency && back <= step; ++back) history[step - back].valid = false;
    }

    // The issue of kLatency edges ago is at the output now
    if (step + 1 < kLatency) {
      bench.check(!dut.out_valid, "out_valid before any issue could arrive");
      continue;
    }
    const Issue& expected = history[step + 1 - kLatency];
    bench.check(dut.out_valid == expected.valid, "out_valid %u, expected %u", dut.out_valid,
                expected.valid);
    if (!expected.valid || !dut.out_valid) continue;
    const int64_t product = static_cast<int64_t>(expected.a) * static_cast<int64_t>(expected.b);
    const int64_t seen = sign_extend(dut.out_product, kProductWidth);
    bench.check(seen == product, "%d * %u gave %lld, expected %lld", expected.a, expected.b,
                static_cast<long long>(seen), static_cast<long long>(product));
    bench.check(dut.out_tag == expected.tag, "tag %u, expected %u", dut.out_tag, expected.tag);
    ++checked;
  }

  bench.check(checked > kRandomCycles / 2, "only %d products checked", checked);
  return bench.finish();
}
