// Registry and shared steps of the top-level tests
#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "kp_harness.h"

namespace kp {

constexpr bool kFullBuild = TB_ENABLE_COINC && TB_ENABLE_WAVE && TB_ENABLE_PSD_MAP;

// A file of tests registers each of its tests with one of these, at static initialization
struct TopTestEntry {
    TopTestEntry(const char* name, std::function<void(Harness&)> run, uint64_t max_cycles) {
        extra_top_tests()[name] = TopTest{std::move(run), max_cycles};
    }
};

using Record = std::array<uint32_t, kRecordWords>;

// Pile-up recovery as software sets it for the use cases, with the fractions and R32 of a tail that
// decays over `decay` samples
struct RecoverySettings {
    int cut_back = 2;
    int fit_log2 = 4;
    int recover_min = 64;
    int margin_lsb = 12;
    int check_margin_lsb = 4;
    double decay = 40.0;
};

// The use cases' pile-up threshold of 40 LSB with its pre-gate and post-gate windows, and recovery
constexpr uint32_t kUseCasePileup = 255u | 64u << 8 | 40u << 16;
void set_recovery(ChannelSetup& setup, const RecoverySettings& settings = {});

Pulse make_pulse(double start, double amplitude, bool neutron);

// Four pairs a channel from base, 1,000 samples apart and 61 samples later on each channel: a 1500 LSB
// gamma and a 300 to 1560 LSB pulse in its tail gates, gamma-like or, with alternate_neutron, every
// other one neutron-like
void add_tail_pairs(Harness& h, double base, bool alternate_neutron);
void quiet_lanes(Harness& h);
void start(Harness& h, uint32_t ring_bytes = 8192);
void start_with(Harness& h, const std::function<void(int, ChannelSetup&)>& change, uint32_t ring_bytes = 16384,
                const ForestBank& forest = shape_forest(8, false));
void finish_checks(Harness& h, const CheckOptions& options = {});
void expect_corner(Harness& h, bool reached, const char* corner);
std::vector<Record> records_of(const Harness& h, int channel);

// Latches the drained run with one PPS edge and checks the rate unit's reason and class counts;
// the result is the reason counts as read
std::array<uint32_t, 12> check_reason_counts(Harness& h);

// Use case 3: its two scintillator populations, its forest and its channel set (BL_LOG2 8)
PulseShape psd_gamma();
PulseShape psd_neutron();
ForestBank psd_forest();
ChannelSetup psd_channel(int offset_lsb);

// Use case 2: its channel set on every channel (each with the offset of its own lane), then the run
void start_use_case(Harness& h, uint32_t ring_bytes = 16384, const RecoverySettings* recovery = nullptr,
                    const ForestBank& forest = shape_forest(8, false));

// Eight trees, each a peak band and then tail1 against total, NEUTRON_THR 4 and GAMMA_THR -4
ForestBank band_forest();

// A gamma of 94% over 5 samples and 6% over 40, or a neutron with 25% over 40, rising over 0.8
Pulse fast_pulse(double start, double amplitude, bool neutron);

// A copy of the model stepped with the given lanes from now to `until`, with a call after every index; the
// result is the copy of the model at `until`, and the lanes are left there too
BlockModel run_ahead(const Harness& h, std::vector<Lane>& lanes, int64_t until,
                     const std::function<void(int64_t, const BlockModel&, const LaneSample*)>& each);

// The trigger t of the first event of each channel from now to `until`, -1 where there is none, from a run ahead
std::array<int64_t, kNumChannels> triggers_ahead(const Harness& h, std::vector<Lane> lanes, int64_t until);

// Harmed events by their records' outcome
struct Outcomes {
    int harmed = 0;
    int by_class[4] = {};
    int gamma_neutron = 0;
    int by_reason[12] = {};
};

// Counts a harmed event, which must be REJECT with a reason (named check "harm")
void judge_harmed(Harness& h, const Event& event, const uint32_t* w, bool gamma_pulse, const char* what,
                  Outcomes& out);
void print_outcomes(const char* what, const Outcomes& out);

std::map<std::pair<int, uint64_t>, Record> records_by_event(const Harness& h);

}  // namespace kp
