// Transaction-level reference model of kp_top
#pragma once

#include <climits>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <functional>
#include <vector>

#include "kp_forest.h"
#include "kp_model_coinc.h"
#include "kp_model_led.h"

namespace kp {

constexpr int kNumChannels = 16;
constexpr int kSlotsPerChannel = 2;
constexpr int kGuard = 16;
constexpr int kBaselineLag = 4;
constexpr int kPreTrigger = 64;
constexpr int kRecordWords = 8;
constexpr int kStepArmBit = 31;
constexpr int kFreezeHalfBit = 30;
constexpr int kHoldWindow = 32;
constexpr int kConfigWords = 21;
constexpr int kFitLog2Max = 4;
constexpr int kFitRecordBit = 10;
constexpr int kFitPhases = 4;
constexpr int kFitEntries = 128;
constexpr int kFitCloseLag = 24;
constexpr int kFitWalkCycles = 256;
constexpr int kLedIrqBit = 12;

enum Reason {
    kStuck = 0,
    kGap,
    kOverrange,
    kDrift,
    kNonPositive,
    kNegativeTail,
    kPileupPre,
    kPileupIn,
    kShift,
    kForest,
    kTable,
    kPaddle
};

// Reasons known at close, which cancel the forest; SHIFT comes later and cancels nothing
constexpr uint16_t kCancelReasons = 0x8FF;

// SHIFT record field when the shift test abstains
constexpr int kShiftAbstain = -32768;
constexpr int kShiftSamples = 16;
constexpr int kShiftGuard = 2;

struct Gate {
    int start = 0;
    int end = 0;
    bool on = false;
    bool enabled() const { return on; }
};

// A fit setting of one channel in one bank: FIT_START [11:0], FIT_LEN [23:16] and FIT [31]
struct FitSetting {
    bool on = false;
    int start = 0;
    int length = 0;
    int end() const { return start + length - 1; }

    static constexpr uint32_t kFields = 0x80FF0FFFu;
    static FitSetting decode(uint32_t word);
    // FIT_START in -64..1023, FIT_LEN at most 128, and an enabled window of 1 to 128 samples ending by 1023
    static bool accepted(uint32_t word);
};

struct ChannelConfig {
    bool enable = false;
    bool paddle = false;
    bool capture = false;
    int bl_log2 = 4;
    int tail_sel = 0;
    int tail_guard = 0;
    int arm_thr = 0;
    int freeze_timeout = 0;
    int cfd_fraction = 0;
    int cfd_delay = 1;
    int arm_timeout = 0;
    int holdoff = 0;
    Gate gate[5];
    Gate peak;
    int tot_thr = 0;
    int pu_pre = 0;
    int pu_post = 0;
    int pu_thr = 0;
    int drift_dist = 0;
    int drift_slope = 0;
    int32_t bl_ref = 0;
    bool bl_ref_capture = false;
    int shift_limit = 0;
    int ovr_run_limit = 0;
    int stuck_window = 0;
    bool step_arm = false;
    bool freeze_half = false;
    int noise_bits = 0;

    // Pile-up recovery
    bool recover = false;
    int cut_back = 0;
    int fit_log2 = 0;
    int recover_min = 0;
    int recover_margin = 0;
    uint32_t fraction[3] = {};
    uint32_t decay3 = 0;
    int check_margin = 0;
    uint32_t decay32 = 0;
    bool fit_record = false;

    // The fit window an event latched with its bank, which the channel's own set never holds
    FitSetting fit;

    static ChannelConfig decode(const uint32_t words[kConfigWords]);
    static bool gate_word_accepted(uint32_t word);
    static bool recover_word_accepted(uint32_t word) { return ((word >> 8) & 7) <= kFitLog2Max; }
    int arm_threshold() const { return arm_thr == 0 ? 1 : arm_thr; }
    int arm_level() const { return 64 * arm_threshold(); }
    int window_log2() const { return bl_log2 < 4 ? 4 : (bl_log2 > 10 ? 10 : bl_log2); }
    // Eclose, Emax (-64 when nothing is enabled) and Elast
    int close_offset() const;
    int end_offset() const;
    int last_offset() const;
    // The span over the enabled gates and the fit window, with span_last() INT_MIN when there is none
    int span_first() const;
    int span_last() const;
    int gate_span_length() const;
    int last_gate_end() const;
    int first_gate_start() const;
};

// Pile-up recovery in the model. A test sets it through the channel registers, as the harness
// already forwards every APB write to apb_write(): CH_RECOVER, CH_RECOVER_MARGIN, CH_RECOVER_FIT01,
// CH_RECOVER_FIT23 and CH_RECOVER_CHECK at 0x40 to 0x50 of the channel page (KP_CH_RECOVER* in
// kp_regs.h, or words 16 to 20 of a ChannelSetup), then a COMMIT. recovery_fit() gives the fractions
// and R32 for a decay. A CH_RECOVER word with FIT_LOG2 above 4 is refused, so apb_write() returns
// false for it. Every event of events() carries its RecoveryResult: recovered() says whether the
// event was recovered, recovery.cut is its cut c and recovery.edge the PU_IN edge n, and an event
// that was not recovered names in recovery.verdict the first condition that failed, the decay test
// last.
//
// What the recovery made of an event's first PU_IN edge, the conditions in the specification's order
enum RecoveryVerdict {
    kNoPileupEdge = 0,
    kRecovered,
    kRecoverOff,
    kCutTooEarly,
    kPeakInLevelWindow,
    kInvalidInLevelWindow,
    kTailNotFalling,
    kDecayTestFailed
};

// Edge n, its qualifying peak p and the detector's reference m before it, the cut c, the level A, the
// check level K (14.6) and whether the event latched the decay test on; every field but the verdict is
// meaningful only when an edge was found
struct RecoveryResult {
    RecoveryVerdict verdict = kNoPileupEdge;
    int64_t edge = -1;
    int64_t peak = -1;
    int32_t reference = 0;
    int64_t cut = -1;
    int32_t level = 0;
    int32_t check_level = 0;
    bool decay_test = false;
};

// F0, F1, F2, R3 and R32 for a tail that decays by exp(-1/decay) a sample, as software writes them
struct RecoveryFit {
    uint32_t fraction[3];
    uint32_t decay3;
    uint32_t decay32;
};
RecoveryFit recovery_fit(double decay, int fit_log2);

// floor(K * R32 / 2^16), the level the decay test expects at the cut
int32_t predicted_level(int32_t check_level, uint32_t decay32);

// z[c] to z[c + count - 1] from the level A and the latched fractions
std::vector<int32_t> substitute_stream(int32_t level, const uint32_t fraction[3], uint32_t decay3, int64_t count);

// C1, C2, E, the shift s and the residual R of a fit, with the four features they give
struct FitResult {
    int64_t c1 = 0;
    int64_t c2 = 0;
    int64_t energy = 0;
    int shift = 0;
    int64_t residual = 0;
    int32_t feature[4] = {};
};

// The fit of one window: samples[i] is the stream at t + FIT_START + i and words[i] the weight word
// {w2, w1} of the event's phase
FitResult fit_window(const int32_t* samples, const uint32_t* words, int length);

// Fit setting and weights of one channel in one bank. RAM is not reset, so each word is known only
// once it has been written or cleared.
struct FitTable {
    uint32_t setting = 0;
    uint32_t weight[kFitPhases][kFitEntries] = {};
    bool known[kFitPhases][kFitEntries] = {};
};

// What a trigger of one channel latches from a table bank
struct BankView {
    const ForestBank* forest = nullptr;
    const FitTable* fit = nullptr;
    bool valid = false;
};

struct LaneSample {
    int16_t x = 0;
    bool valid = false;
    bool overrange = false;
};

struct Event {
    int channel = 0;
    int64_t arm = 0;
    int64_t trigger_edge = 0;
    int64_t t = 0;
    uint64_t timestamp = 0;
    int64_t close = 0;
    int fine = 0;
    int bank = 0;
    // Before the first SWAP after reset the latched bank is not valid
    bool bank_valid = true;
    int tail_sel = 0;
    int32_t baseline = 0;
    int32_t feature[kNumFeatures] = {};
    uint16_t reasons = 0;
    int cls = 0;
    int shift = 0;
    int mult = 0;
    bool veto = false;
    bool captured = false;
    bool pu_post = false;
    bool drift_distance = false;
    bool drift_slope = false;
    bool pu_off = false;
    bool fit_record = false;
    // The window latched with the bank, off when FIT was clear or the bank not valid
    FitSetting fit{};
    FitResult fit_result{};
    // The fit read a weight word that was never written or cleared
    bool fit_unknown = false;
    // Offset of the last sample, t + Elast, from which CLASS_LATENCY_MAX counts
    int last_offset = 0;
    RecoveryResult recovery{};
    bool recovered() const { return recovery.verdict == kRecovered; }
    // Armed by the step rule at an index where the level rule would not have armed
    bool step_only = false;
    uint8_t frozen_before_arm = 0;
    ForestResult forest{};
    // LED event, SCALE at the trigger, the gain the slot latched and the features before scaling
    bool led = false;
    bool scale = false;
    uint16_t gain = kGainOne;
    int32_t raw[kNumFeatures] = {};

    // SHORT and TAIL of the record, which hold FIT_A and FIT_B with FIT_RECORD
    int32_t short_field() const { return fit_record ? feature[8] : feature[1]; }
    int32_t tail_field() const { return fit_record ? feature[9] : feature[2 + (tail_sel < 2 ? tail_sel : 2)]; }

    bool before(const Event& other) const {
        return close != other.close ? close < other.close : channel < other.channel;
    }
    void encode(uint32_t record[kRecordWords], uint32_t sequence) const;
};

// Coincidence is not in the design yet, so it is off by default
struct BuildOptions {
    bool coinc = false;
    int coinc_window = 0;
    bool rearm = true;
    bool quiet_window_end = true;
    // Restorer held after an event until TAIL_GUARD past the re-arm
    bool tail_hold = true;
    // Span verdict: a rise from below the baseline folded by a stuck bit
    bool stuck_fold = true;
    // Arm on a steep leading edge where CH_ARM.STEP_ARM is set, re-armed or not
    bool step_arm = true;
    // Level freeze from half the arm threshold where CH_ARM.FREEZE_HALF is set
    bool freeze_half = true;
    // CFD of a step-armed event measured from the sample before the arm
    bool step_cfd = true;
    // Span verdict: a noise bit held over a 32-sample window near the span (CH_FAULT.NOISE_BITS)
    bool stuck_hold = true;
    // Span verdict: the sixteen rules for a bit that sticks or comes free inside the span
    bool stuck_inside = true;
    // ENABLE_FIT: fit tables, features 8 to 11, CH_CTRL.FIT_RECORD and the CLEAR walk
    bool fit = true;
};

// Pile-up detector marks per index; only a steep edge makes the shift test abstain
constexpr int kPileupEdge = 1;
constexpr int kPileupPeak = 2;
constexpr int kPileupSteep = 4;

// Why an index was busy for the restorer
constexpr int kBusyInvalid = 1;
constexpr int kBusyEvent = 2;
constexpr int kBusyFreeze = 4;
constexpr int kBusyTail = 8;

// Arm state per index
constexpr int kArmRearmed = 1;
constexpr int kArmLive = 2;
constexpr int kArmStep = 4;

// CH_LANE_STATUS bits
constexpr int kLaneOverrangeBit = 16;
constexpr int kLaneGapBit = 17;
constexpr int kLaneStatusBits = 18;

// Edges from a window's last sample, or from the sample that passes the run limit, to the status bit
constexpr int kStuckLag = 6;
constexpr int kOverrangeLag = 4;

// Edges after the close index t + Eclose (+ S with SCALE) at which an event's slot may still fall due,
// the coincidence result aside
int slot_release_bound(const ChannelConfig& config);

// Edges a due slot may wait behind the other 31
constexpr int kFreeQueue = 31;

class ChannelModel {
  public:
    void reset(int channel, const BuildOptions& build);
    void step(int64_t n, const LaneSample& lane, bool run, int active_bank, const BankView banks[2],
              uint64_t previous_time, const LedModel& led, std::vector<Event>& done);

    int32_t baseline_at(int64_t index) const { return at(index).baseline; }
    int32_t conditioned_at(int64_t index) const { return y_at(index); }
    // Sample over the arm threshold, as the stuck windows see it
    bool over_threshold(int64_t index) const { return index >= 0 && at(index).valid && at_or_over(at(index).y); }
    int pileup_at(int64_t index) const { return index < 0 ? 0 : at(index).pileup; }
    int32_t pileup_reference_at(int64_t index) const { return index < 0 ? 0 : at(index).reference; }
    uint8_t busy_at(int64_t index) const { return index < 0 ? 0 : at(index).busy; }
    uint8_t arm_state_at(int64_t index) const { return index < 0 ? 0 : at(index).arm_state; }
    uint32_t lane_status(int64_t index) const;
    void clear_lane_status(int64_t edge, uint32_t bits);
    void late_shadow_write(int64_t edge);
    // Edge at which a window first set a STUCK bit, -1 if none has
    int64_t first_stuck_edge() const { return first_stuck_; }
    int64_t take_index() const { return take_index_; }

    ChannelConfig config;
    uint32_t shadow[kConfigWords] = {};
    bool commit_pending = false;
    int32_t baseline = 0;
    uint64_t triggers = 0;
    uint64_t live = 0;
    uint64_t dead = 0;
    uint64_t ambiguous = 0;
    int64_t last_trigger_edge = -1;

    // A slot falls due at an edge from due_first to due_last and is freed then or behind other due
    // slots. It is surely held through held_until and may be held through maybe_until.
    struct Slot {
        bool used = false;
        int bank = 0;
        int64_t t = 0;
        int64_t own_first = 0;
        int64_t own_last = -1;
        int64_t due_first = 0;
        int64_t due_last = -1;
        int64_t held_until = -1;
        int64_t maybe_until = -1;
    };
    Slot slot[kSlotsPerChannel];

  private:
    static constexpr int kHistory = 4096;

    struct Past {
        int32_t y = 0;
        int32_t baseline = 0;
        int16_t x = 0;
        bool valid = false;
        bool overrange = false;
        uint8_t busy = 0;
        uint8_t pileup = 0;
        uint8_t arm_state = 0;
        // Edge detector's reference as it stood before this index
        int32_t reference = 0;
    };

    const Past& at(int64_t index) const { return history_[std::size_t(index & (kHistory - 1))]; }
    int32_t y_at(int64_t index) const { return index < 0 ? 0 : at(index).y; }
    int64_t cfd(int64_t index) const;
    bool at_or_over(int32_t y) const;
    bool under_half(int32_t y) const;
    bool tail_hold_on(int64_t n) const;
    void end_event(int64_t end);
    bool slot_free(int64_t n, bool& uncertain) const;
    void take_config(int64_t n);
    void lane_detectors(int64_t n, const LaneSample& lane, bool over);
    void set_lane_status(int bit, int64_t n);
    bool drift_slope_exceeded(int64_t t, const ChannelConfig& latched) const;
    void pileup_detector(int64_t n, const Past& now);
    uint16_t stuck_over_span(const ChannelConfig& latched, int64_t t, int64_t last) const;
    uint16_t stuck_hold_window(const ChannelConfig& latched, int64_t t) const;
    bool stuck_inside_span(const ChannelConfig& latched, int64_t t, int64_t last) const;
    void close_event(Event& event, const ChannelConfig& latched, const std::vector<uint32_t>& weights,
                     const BankView banks[2], const LedModel& led);
    void inspect_pileup(Event& event, const ChannelConfig& latched) const;
    RecoveryResult recover_event(const ChannelConfig& latched, int64_t t) const;

    int channel_ = 0;
    BuildOptions build_;
    Past history_[kHistory];

    // Baseline restorer
    int64_t sum_ = 0;
    int count_ = 0;
    std::deque<std::pair<int64_t, int32_t>> pending_baseline_;
    int64_t last_busy_ = -1;
    int64_t last_over_ = INT64_MIN / 2;
    int freeze_run_ = 0;

    // Baseline updates since reset or the last commit, the first entry being the value before them
    std::deque<std::pair<int64_t, int32_t>> updates_;
    int update_count_ = 0;
    // B at the last RUN rise, whatever CH_BL_REF[31] was then
    int32_t captured_baseline_ = 0;
    bool run_before_ = false;

    // Lane detectors and CH_LANE_STATUS
    int window_count_ = 0;
    uint32_t window_ones_ = 0;
    uint32_t window_zeros_ = 0;
    int window_min_ = 0;
    int window_max_ = 0;
    int overrange_run_ = 0;
    int64_t status_first_[kLaneStatusBits] = {};
    int64_t status_last_[kLaneStatusBits] = {};
    int64_t first_stuck_ = -1;

    // Indices at which the channel cannot arm or take a set
    int64_t take_index_ = INT64_MIN / 2;
    int64_t last_t_ = INT64_MIN / 2;

    // Pile-up edge detector, with the PU_THR of a taken set from two indices on
    bool rising_ = false;
    int32_t level_ = 0;
    int pu_thr_ = 0;
    std::deque<std::pair<int64_t, int>> pending_pu_thr_;

    // Arm and event
    bool armed_ = false;
    bool rearmed_ = true;
    int64_t arm_index_ = 0;
    bool arm_step_only_ = false;
    bool arm_chained_ = false;
    int32_t arm_reference_ = 0;
    int64_t event_end_ = -1;

    // Tail hold: the end of the last event armed while re-armed, the re-arm index after it, and
    // whether a take or reset ended the hold
    int64_t hold_end_ = -1;
    int64_t rearm_index_ = INT64_MAX / 2;
    bool hold_ended_ = true;
    struct Open {
        Event event;
        ChannelConfig config;
        bool closed = false;
        int64_t emit = 0;
        // The weight words of the event's phase over its window
        std::vector<uint32_t> weights;
    };
    std::vector<Open> open_;
};

class BlockModel {
  public:
    explicit BlockModel(const BuildOptions& build = {});

    void reset();
    void step(const LaneSample lanes[kNumChannels], bool pps = false);
    bool apb_write(uint32_t address, uint32_t data);

    int64_t index() const { return index_; }
    uint64_t time() const { return time_; }
    int active_bank() const { return active_bank_; }
    bool bank_valid(int bank) const { return tree_[bank].valid; }
    bool bank_failed(int bank) const { return tree_[bank].failed; }
    int bank_held(int bank) const;
    const ChannelModel& channel(int c) const { return channel_[c]; }
    const LedModel& led() const { return led_; }
    // IRQ_STATUS.LED as it stands
    bool irq_led() const { return irq_led_; }
    // Writes whose outcome the model cannot tell: a SCALE change while a slot may or may not be
    // held, and tracking settings changed close to an LED event's admission
    uint64_t led_ambiguous() const { return led_ambiguous_ + led_.ambiguous(); }

    // Template fit. CLEAR of a bank at edge w walks at edges w + 1 to w + 256, and a fit access,
    // VALIDATE or CLEAR that waits_for_walk() must not complete at one of them. fit_read() gives what
    // a read of the fit region returns, and false where it answers PSLVERR. known is false for a
    // weight word that was never written or cleared, whose value no test may expect.
    const FitTable& fit_table(int bank, int c) const { return fit_[bank][c]; }
    bool fit_read(uint32_t address, uint32_t& data, bool& known) const;
    bool waits_for_walk(uint32_t address, bool write, uint32_t data) const;
    bool walk_running(int64_t edge) const { return edge > walk_edge_ && edge <= walk_edge_ + kFitWalkCycles; }
    int64_t walk_end() const { return walk_edge_ + kFitWalkCycles; }
    // TREE_STATUS bits 7 to 9 (CLEARED and WALK) of a read that completes at an edge
    uint32_t tree_status_fit(int64_t edge) const;

    // Every trigger so far, in close order once sorted
    std::vector<Event> events() const;
    uint64_t triggers() const;
    uint64_t ambiguous() const;
    // A tree of a cancelled event may count its sixth test before the cancel or never reach it, so
    // TREE_FAULTS lies between the faults of the events that end with TABLE and all sixth tests
    uint64_t table_faults() const { return table_faults_; }
    uint64_t table_faults_max() const { return table_faults_max_; }

    BuildOptions build;
    CoincModel coinc;

    // CAPTURED of an event, from the capture model when a test runs one
    std::function<bool(const Event&)> captured_bit;

  private:
    struct TreeBank {
        ForestBank table{};
        bool valid = false;
        bool failed = false;
        uint32_t written[8] = {};
        uint32_t referenced[8] = {};
        uint32_t low_word[8][32] = {};
    };

    bool tree_write(uint32_t address, uint32_t data);
    bool led_write(uint32_t address, uint32_t data);
    void led_window_index(int64_t n);
    bool tree_command(uint32_t data);
    void clear_bank(int bank);
    bool fit_write(uint32_t address, uint32_t data);
    bool writable(int bank) const { return bank != active_bank_ && bank_held(bank) == 0; }
    void bound_slot(ChannelModel::Slot& slot) const;
    void settle_releases();
    int64_t swap_edge_ = INT64_MIN / 2;

    ChannelModel channel_[kNumChannels];
    TreeBank tree_[2];

    // Fit tables outlive a reset, as RAM does, but a walk that a reset cuts leaves its bank unknown
    FitTable fit_[2][kNumChannels];
    int64_t walk_edge_ = INT64_MIN / 2;
    int walk_bank_ = 0;
    int64_t cleared_from_[2] = {INT64_MAX, INT64_MAX};
    int active_bank_ = 0;
    bool run_ = false;
    int64_t index_ = 0;
    uint64_t table_faults_ = 0;
    uint64_t table_faults_max_ = 0;

    // Time base: C of the current edge, the load value and PPS at the last three edges
    uint64_t time_ = 0;
    uint64_t previous_time_ = 0;
    uint64_t time_load_ = 0;
    bool time_armed_ = false;
    bool pps_[3] = {};
    std::vector<Event> done_;

    LedModel led_;
    bool irq_led_ = false;
    uint64_t led_ambiguous_ = 0;
};

}  // namespace kp
