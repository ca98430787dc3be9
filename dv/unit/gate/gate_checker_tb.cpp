// The kp_gate checker must flag each broken slot or gate rule it guards
#include <functional>

#include "Vdut.h"
#include "kp_tb.h"

namespace {

constexpr int kTrigLag = TB_TRIG_LAG;
constexpr int kCfgW = 512;
constexpr int kCfgGateTotal = 128;
constexpr int kCfgGateEnd = 16;
constexpr int kCfgGateEnable = 31;
constexpr int kNumWindows = 6;
constexpr uint64_t kMaxCycles = 2000;

// Events close this many cycles after their last sample reaches cond_y
constexpr int kCloseLag = kTrigLag + 71;

class Run {
 public:
  Run(int argc, char** argv) {
    context_.reset(new VerilatedContext);
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    context_->quiet(true);
    dut_.reset(new Vdut(context_.get()));
  }

  // Total gate [0, total_end], every other window disabled
  void configure(int total_end) {
    kp::Bits cfg(kCfgW / 32, 0);
    for (int index = 0; index < kNumWindows; ++index) {
      const bool total = index == 0 && total_end >= 0;
      const uint32_t start = total ? 0u : 5u;
      const uint32_t end = total ? static_cast<uint32_t>(total_end) : 4u;
      const uint32_t enable = total ? 1u << kCfgGateEnable : 0u;
      cfg[static_cast<size_t>((kCfgGateTotal + 32 * index) / 32)] =
          start | (end << kCfgGateEnd) | enable;
    }
    kp::put(dut_->cfg, cfg);
  }

  void reset() {
    dut_->trig_fit = 0;
    dut_->rst_n = 0;
    for (int i = 0; i < 4; ++i) tick();
    dut_->rst_n = 1;
  }

  void tick() {
    dut_->clk = 0;
    dut_->eval();
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
    dut_->clk = 0;
    dut_->eval();
    ++cycles_;
    dut_->trig_valid = 0;
    dut_->slot_release = 0;
    dut_->pu_reason = 0;
    dut_->sub_valid = 0;
    dut_->sub_y = 0;
  }

  void idle(int cycles) {
    for (int i = 0; i < cycles; ++i) tick();
  }

  void trigger() {
    dut_->trig_valid = 1;
    tick();
  }

  void release(unsigned slots) {
    dut_->slot_release = slots;
    tick();
  }

  bool flagged() const { return context_->gotError(); }
  uint64_t cycles() const { return cycles_; }

  void finish() { dut_->final(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vdut> dut_;
  uint64_t cycles_ = 0;
};

struct Case {
  const char* name;
  std::function<void(Run&)> legal;
  std::function<void(Run&)> broken;
};

}  // namespace

int main(int argc, char** argv) {
  const Case cases[] = {
      {"trigger with both slots busy",
       [](Run& run) {
         run.configure(-1);
         run.trigger();
         run.idle(3);
         run.trigger();
         run.idle(3);
       },
       [](Run& run) { run.trigger(); }},
      {"trigger inside the open gate",
       [](Run& run) {
         run.configure(200);
         run.trigger();
         run.idle(20);
       },
       [](Run& run) { run.trigger(); }},
      {"release of a free slot",
       [](Run& run) {
         run.configure(10);
         run.idle(5);
       },
       [](Run& run) { run.release(2); }},
      {"release before close",
       [](Run& run) {
         run.configure(100);
         run.trigger();
         run.idle(30);
       },
       [](Run& run) { run.release(1); }},
      {"legal close and release",
       [](Run& run) {
         run.configure(100);
         run.trigger();
         run.idle(100 + kCloseLag);
         run.release(1);
         run.idle(5);
         run.trigger();
         run.idle(10);
       },
       nullptr},
  };

  int failures = 0;
  for (const Case& test : cases) {
    Run run(argc, argv);
    run.reset();
    test.legal(run);
    const bool early = run.flagged();
    bool caught = true;
    if (test.broken) {
      test.broken(run);
      run.idle(2);
      caught = run.flagged();
    }
    run.finish();
    const bool ok = !early && caught && run.cycles() < kMaxCycles;
    std::printf("%s %s: %s\n", ok ? "ok" : "ERROR", test.name,
                early    ? "flagged during the legal part"
                : !caught ? "not flagged"
                          : "as expected");
    if (!ok) ++failures;
  }

  if (failures == 0) {
    std::printf("PASS gate_checker: %zu cases\n", sizeof cases / sizeof cases[0]);
    return 0;
  }
  std::printf("FAIL gate_checker: %d of %zu cases\n", failures, sizeof cases / sizeof cases[0]);
  return 1;
}
