// Shared steps of the top-level LED pulser and gain tests
#pragma once

#include <functional>
#include <vector>

#include "kp_top_tests.h"

namespace kp {

// Every planned pulse starts this far past a whole sample
constexpr double kLedPhase = 0.37;

// A write answered as the model answers it and as the test expects
ApbAccess led_expect(Harness& h, uint32_t address, uint32_t data, bool refused, const char* what);

// A read against a value the test worked out from the specification
uint32_t expect_read(Harness& h, uint32_t address, uint32_t want, const char* what);

// LED settings with nothing enabled, tracked or scaled, at the register reset values but for the fire
LedSetup led_idle_setup(int width = 1, int delay = 0, int window = 1, uint16_t mask = 0);

// led_fire as the port shows it after every edge: the edge of each rise and the width of each fire
class FireLog {
  public:
    struct Fire {
        int64_t edge = 0;
        int width = 0;
    };
    explicit FireLog(Harness& h);
    ~FireLog();
    FireLog(const FireLog&) = delete;
    FireLog& operator=(const FireLog&) = delete;

    const std::vector<Fire>& fires() const { return fires_; }
    // After a reset of the block, which the hook does not see
    void restart();
    // The fires seen so far against the edges and widths the test expects; a width of 0 is not checked
    void expect(const std::vector<int64_t>& edges, const std::vector<int>& widths, const char* when);

  private:
    Harness& h_;
    size_t hook_;
    bool level_ = false;
    std::vector<Fire> fires_;
};

// Accesses that complete at a chosen edge. The host ring's polling is held off meanwhile, so that
// nothing queues ahead, and the lag from posting to completion is measured once on the LED page.
class TimedAccess {
  public:
    explicit TimedAccess(Harness& h);
    ~TimedAccess();
    TimedAccess(const TimedAccess&) = delete;
    TimedAccess& operator=(const TimedAccess&) = delete;

    ApbAccess write(int64_t edge, uint32_t address, uint32_t data);
    ApbAccess read(int64_t edge, uint32_t address);
    // Edges from posting an access to its completion
    int lag(bool write) const { return write ? write_lag_ : read_lag_; }

  private:
    ApbAccess at(int64_t edge, uint32_t address, uint32_t data, bool write);

    Harness& h_;
    bool consume_;
    int write_lag_ = 0;
    int read_lag_ = 0;
};

// Runs until a channel's next trigger and gives its sample t
int64_t next_trigger(Harness& h, int channel, uint64_t limit = 2000);

// Samples from a pulse's start to its trigger sample on a quiet lane, measured on one pulse that
// starts kLedPhase past a whole sample; every later pulse of the same shape and height on a quiet
// lane triggers the same number of samples after its start
int trigger_lag(Harness& h, int channel, double amplitude, bool neutron);

// A pulse whose trigger sample is t, for a lag from trigger_lag()
Pulse pulse_at(int64_t t, int lag, double amplitude, bool neutron);

// Gain arithmetic worked out from the specification, apart from the model's
int32_t scaled_feature(int32_t value, uint32_t gain, bool peak);
uint16_t expected_target(uint32_t mean, uint32_t reference);
uint16_t expected_gain(uint16_t gain, uint32_t mean, uint32_t reference, int smooth, uint16_t gain_min,
                       uint16_t gain_max);

// Records of the host ring with bit 238 set on one channel, or on every channel for -1
std::vector<Record> led_records(const Harness& h, int channel);

}  // namespace kp
