// Shared pieces of the C++ testbenches
#pragma once

#include <verilated.h>
#if VM_COVERAGE
#include <verilated_cov.h>
#endif

#include <cinttypes>
#include <cstdarg>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "kp_fit_monitor.h"

namespace kp {

// A value of any width as 32-bit words, least significant first
using Bits = std::vector<uint32_t>;

inline size_t words_for(int width) { return static_cast<size_t>((width + 31) / 32); }

inline Bits mask_bits(Bits value, int width) {
  value.resize(words_for(width), 0);
  const int top = width % 32;
  if (top != 0) value.back() &= (1u << top) - 1u;
  return value;
}

inline std::string hex(const Bits& value) {
  std::string text;
  char part[9];
  for (size_t i = value.size(); i-- > 0;) {
    std::snprintf(part, sizeof part, "%08x", value[i]);
    text += part;
  }
  return text;
}

// Port access for Verilator's narrow and wide types
template <typename T>
inline void put(T& port, const Bits& value) {
  uint64_t word = value.empty() ? 0 : value[0];
  if (value.size() > 1) word |= static_cast<uint64_t>(value[1]) << 32;
  port = static_cast<T>(word);
}
template <std::size_t N>
inline void put(VlWide<N>& port, const Bits& value) {
  for (std::size_t i = 0; i < N; ++i) port[i] = i < value.size() ? value[i] : 0;
}
template <typename T>
inline Bits get(const T& port, int width) {
  const uint64_t word = static_cast<uint64_t>(port);
  return mask_bits({static_cast<uint32_t>(word), static_cast<uint32_t>(word >> 32)}, width);
}
template <std::size_t N>
inline Bits get(const VlWide<N>& port, int width) {
  Bits value(N);
  for (std::size_t i = 0; i < N; ++i) value[i] = port[i];
  return mask_bits(value, width);
}

// Clock, cycle watchdog, seed and error count around one model. The
// watchdog is the testbench's own limit: a test that runs past max_cycles
// fails, which the mutant runs count as a kill.
template <typename Model>
class Bench {
  // Declared first so that it outlives the model
  std::unique_ptr<VerilatedContext> context_;

 public:
  Bench(int argc, char** argv, const char* name, uint64_t max_cycles)
      : name_(name), max_cycles_(max_cycles) {
    context_.reset(new VerilatedContext);
    context_->commandArgs(argc, argv);
    context_->fatalOnError(false);
    const char* seed_arg = context_->commandArgsPlusMatch("seed=");
    if (seed_arg[0] != '\0') seed_ = std::strtoull(seed_arg + 6, nullptr, 0);
    rng_.seed(seed_);
    dut.reset(new Model(context_.get()));
    std::printf("%s: seed %" PRIu64 "\n", name_, seed_);
  }

  // One rising edge; inputs set before the call are sampled by it
  void tick() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
    context_->timeInc(1);
    dut->clk = 0;
    dut->eval();
    ++cycle_;
    if (context_->gotError()) fatal("assertion failed in the design");
    if (cycle_ > max_cycles_) fatal("watchdog: no end within %" PRIu64 " cycles", max_cycles_);
  }

  // Combinational outputs after the inputs change
  void settle() { dut->eval(); }

  void check(bool condition, const char* format, ...) {
    if (condition) return;
    ++errors_;
    if (errors_ <= kMaxReports) {
      std::va_list args;
      va_start(args, format);
      report("ERROR", nullptr, format, args);
      va_end(args);
    }
  }

  // A named check tags its error lines with [name] and gets a CHECK line of counts at finish().
  // A known failure is pinned to the name, and its count against the total also covers the
  // errors past kMaxReports that are not printed.
  void check_named(const char* check_name, bool condition, const char* format, ...) {
    NamedCount& count = named_[check_name];
    ++count.checked;
    if (condition) return;
    ++count.failed;
    ++errors_;
    if (errors_ <= kMaxReports) {
      std::va_list args;
      va_start(args, format);
      report("ERROR", check_name, format, args);
      va_end(args);
    }
  }

  [[noreturn]] void fatal(const char* format, ...) {
    std::va_list args;
    va_start(args, format);
    report("FAIL", nullptr, format, args);
    va_end(args);
    std::fflush(stdout);
    std::exit(1);
  }

  // Prints the verdict; the result is the exit code
  int finish() {
    dut->final();
    if (context_->gotError()) ++errors_;
#if VM_COVERAGE
    // Only a run that names its file writes one, so runs by hand leave none
    if (context_->commandArgsPlusMatch("verilator+coverage+file+")[0] != '\0')
      context_->coveragep()->write(context_->coverageFilename());
#endif
    for (const auto& named : named_)
      std::printf("CHECK %s: %" PRIu64 " of %" PRIu64 " failed\n", named.first.c_str(), named.second.failed,
                  named.second.checked);
    if (errors_ == 0) {
      std::printf("PASS %s: %" PRIu64 " cycles\n", name_, cycle_);
      return 0;
    }
    std::printf("FAIL %s: %d errors in %" PRIu64 " cycles\n", name_, errors_, cycle_);
    return 1;
  }

  uint64_t random() { return rng_(); }
  uint64_t below(uint64_t limit) { return rng_() % limit; }
  bool chance(unsigned percent) { return below(100) < percent; }
  Bits random_bits(int width) {
    Bits value(words_for(width));
    for (auto& word : value) word = static_cast<uint32_t>(rng_());
    return mask_bits(value, width);
  }

  uint64_t cycle() const { return cycle_; }
  int errors() const { return errors_; }

  std::unique_ptr<Model> dut;

 private:
  static constexpr int kMaxReports = 10;

  struct NamedCount {
    uint64_t checked = 0;
    uint64_t failed = 0;
  };

  void report(const char* kind, const char* check_name, const char* format, std::va_list args) {
    std::printf("%s %s cycle %" PRIu64 ": ", kind, name_, cycle_);
    if (check_name != nullptr) std::printf("[%s] ", check_name);
    std::vprintf(format, args);
    std::printf("\n");
  }

  const char* name_;
  uint64_t max_cycles_;
  uint64_t cycle_ = 0;
  uint64_t seed_ = 1;
  int errors_ = 0;
  std::map<std::string, NamedCount> named_;
  std::mt19937_64 rng_;
};

// Named tests of one testbench. The +test=NAME plusarg picks one, and without
// it the first runs. Each prints its own verdict, with the note's text added.
using TestList = std::vector<std::pair<std::string, std::function<void()>>>;

template <typename Model>
int run_tests(Bench<Model>& bench, const TestList& tests,
              const std::function<std::string()>& note = nullptr) {
  const char* arg = bench.dut->contextp()->commandArgsPlusMatch("test=");
  const std::string wanted = arg[0] != '\0' ? std::string(arg + 6) : tests.front().first;
  bool found = false;
  for (const auto& test : tests) {
    if (test.first != wanted) continue;
    found = true;
    const int before = bench.errors();
    test.second();
    const int errors = bench.errors() - before;
    std::printf("%s %s: %d errors%s\n", errors == 0 ? "PASS" : "FAIL", test.first.c_str(), errors,
                note ? note().c_str() : "");
  }
  bench.check(found, "no test named %s", wanted.c_str());
  return bench.finish();
}

}  // namespace kp
