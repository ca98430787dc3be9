// Shared widths, field positions and encodings of kieserite-PSD
`ifndef KP_DEFS_VH
`define KP_DEFS_VH

// Sizes
`define KP_NUM_CH            16
`define KP_CH_IDX_W          4
`define KP_SAMPLE_W          14
`define KP_FRAC_W            6
`define KP_BASELINE_W        20
`define KP_Y_W               21
`define KP_SLOTS_PER_CH      2
`define KP_NUM_SLOTS         32
`define KP_SLOT_IDX_W        5
`define KP_TIME_W            48
`define KP_FINE_W            6

// Features, in slot feature-bus order: eight of the integrators, then four
// of the template fit
`define KP_FEAT_W            32
`define KP_NUM_FEAT          12
`define KP_FEAT_IDX_W        4
`define KP_SLOT_FEAT_W       384
`define KP_NUM_GATE_FEAT     8
`define KP_GATE_FEAT_W       256
`define KP_NUM_FIT_FEAT      4
`define KP_FIT_FEAT_W        128
`define KP_FEAT_TOTAL        3'd0
`define KP_FEAT_SHORT        3'd1
`define KP_FEAT_TAIL1        3'd2
`define KP_FEAT_TAIL2        3'd3
`define KP_FEAT_TAIL3        3'd4
`define KP_FEAT_PEAK         3'd5
`define KP_FEAT_RISE         3'd6
`define KP_FEAT_TOT          3'd7
`define KP_FEAT_FIT_A        4'd8
`define KP_FEAT_FIT_B        4'd9
`define KP_FEAT_FIT_ENERGY   4'd10
`define KP_FEAT_FIT_RESIDUAL 4'd11

// Gate offsets from the trigger sample
`define KP_OFFSET_W          12
`define KP_PRE_TRIGGER       64
`define KP_MAX_GATE_END      1023
`define KP_PEAK_WINDOW_MAX   32
`define KP_GUARD_SAMPLES     16
`define KP_TIME_LAG          10

// Channel pipeline, in edges after the port edge of sample n: the arm stage
// handles index n at ARM_LAG, live for index n leaves at LIVE_LAG, and the
// trigger for sample t reaches the integrators TRIG_LAG cycles after y[t]
`define KP_ARM_LAG           2
`define KP_LIVE_LAG          3
`define KP_TRIG_LAG          9

// Event classes
`define KP_CLASS_W           2
`define KP_CLASS_GAMMA       2'd0
`define KP_CLASS_NEUTRON     2'd1
`define KP_CLASS_AMBIGUOUS   2'd2
`define KP_CLASS_REJECT      2'd3

// Reject reasons
`define KP_REASON_W          12
`define KP_REASON_STUCK      0
`define KP_REASON_GAP        1
`define KP_REASON_OVERRANGE  2
`define KP_REASON_DRIFT      3
`define KP_REASON_NONPOS     4
`define KP_REASON_NEG_TAIL   5
`define KP_REASON_PU_PRE     6
`define KP_REASON_PU_IN      7
`define KP_REASON_SHIFT      8
`define KP_REASON_FOREST     9
`define KP_REASON_TABLE      10
`define KP_REASON_PADDLE     11

// Slot metadata bus, per slot
`define KP_META_TIME_LSB     0
`define KP_META_FINE_LSB     48
`define KP_META_REASON_LSB   54
`define KP_META_TAIL_SEL_LSB 66
`define KP_META_RECOVERED    68
`define KP_META_FIT_RECORD   69
`define KP_META_LED          70
`define KP_META_W            71

// Late fields, per slot
`define KP_LATE_PU_POST      0
`define KP_LATE_VETO         1
`define KP_LATE_CAPTURED     2
`define KP_LATE_MULT_LSB     3
`define KP_LATE_MULT_W       5
`define KP_LATE_SHIFT_LSB    8
`define KP_LATE_SHIFT_W      16
`define KP_LATE_W            24
`define KP_SHIFT_ABSTAIN     16'h8000

// List-mode record, 32 bytes
`define KP_REC_W             256
`define KP_REC_TIME_LSB      0
`define KP_REC_FINE_LSB      48
`define KP_REC_CH_LSB        54
`define KP_REC_CLASS_LSB     58
`define KP_REC_BANK          60
`define KP_REC_CAPTURED      61
`define KP_REC_VETO          62
`define KP_REC_PU_POST       63
`define KP_REC_TOTAL_LSB     64
`define KP_REC_SHORT_LSB     96
`define KP_REC_TAIL_LSB      128
`define KP_REC_PEAK_LSB      160
`define KP_REC_PEAK_W        21
`define KP_REC_RISE_LSB      181
`define KP_REC_RISE_W        11
`define KP_REC_TOT_LSB       192
`define KP_REC_TOT_W         11
`define KP_REC_MULT_LSB      203
`define KP_REC_REASON_LSB    208
`define KP_REC_SHIFT_LSB     220
`define KP_REC_RECOVERED     236
`define KP_REC_FIT_RECORD    237
`define KP_REC_LED           238
`define KP_REC_SEQ_LSB       240
`define KP_REC_SEQ_W         16

// Histograms and PSD map
`define KP_HIST_BINS         2048
`define KP_HIST_BIN_W        11
`define KP_HIST_CLASSES      3
`define KP_HIST_SPECTRA      48
`define KP_HIST_SPECTRUM_W   6
`define KP_HIST_SHIFT_W      5
`define KP_HIST_COUNT_W      32
`define KP_HIST_CMD_SNAPSHOT 2'd1
`define KP_HIST_CMD_CLEAR    2'd2
`define KP_PSD_ENERGY_W      8
`define KP_PSD_RATIO_W       7
`define KP_PSD_PIECES        16
`define KP_PSD_PIECE_W       4
`define KP_PSD_BOUNDARY_W    16
`define KP_PSD_BOUNDARIES    127
`define KP_PSD_STEPS         7

// Tree node word
`define KP_NODE_W            64
`define KP_NODE_TYPE_LSB     62
`define KP_NODE_X_LSB        59
`define KP_NODE_Y_LSB        56
`define KP_NODE_X3           55
`define KP_NODE_Y3           54
`define KP_NODE_TRUE_LSB     42
`define KP_NODE_FALSE_LSB    32
`define KP_NODE_CHILD_W      10
`define KP_NODE_T_LSB        0
`define KP_NODE_B_LSB        0
`define KP_NODE_A_LSB        16
`define KP_NODE_THRESHOLD    2'd0
`define KP_NODE_RATIO        2'd1
`define KP_NODE_LEAF         2'd2
`define KP_CHILD_NODE        2'd0
`define KP_CHILD_LEAF        2'd1
`define KP_CHILD_REJECT      2'd2
`define KP_TREE_NODES        31
`define KP_TREE_NODE_IDX_W   5
`define KP_NUM_TREES         8
`define KP_MAX_TESTS         5
`define KP_SCORE_W           8
`define KP_SCORE_SUM_W       11

// Channel configuration, twenty-one 32-bit words per channel
`define KP_CH_CFG_WORDS      21
`define KP_CH_CFG_W          672
`define KP_CFG_ENABLE        0
`define KP_CFG_PADDLE        1
`define KP_CFG_CAPTURE       2
`define KP_CFG_BL_LOG2_LSB   4
`define KP_CFG_TAIL_SEL_LSB  8
`define KP_CFG_FIT_RECORD    10
`define KP_CFG_TAIL_GUARD_LSB 16
`define KP_CFG_ARM_THR_LSB   32
`define KP_CFG_FREEZE_LSB    48
`define KP_CFG_FREEZE_HALF   62
`define KP_CFG_STEP_ARM      63
`define KP_CFG_CFD_FRAC_LSB  64
`define KP_CFG_CFD_DELAY_LSB 72
`define KP_CFG_ARM_TMO_LSB   96
`define KP_CFG_HOLDOFF_LSB   112
`define KP_CFG_GATE_TOTAL    128
`define KP_CFG_GATE_SHORT    160
`define KP_CFG_GATE_TAIL1    192
`define KP_CFG_GATE_TAIL2    224
`define KP_CFG_GATE_TAIL3    256
`define KP_CFG_PEAK_WINDOW   288
`define KP_CFG_GATE_END_OFS  16
`define KP_CFG_GATE_ENABLE_OFS 31
`define KP_CFG_TOT_THR_LSB   320
`define KP_CFG_PU_PRE_LSB    352
`define KP_CFG_PU_POST_LSB   360
`define KP_CFG_PU_THR_LSB    368
`define KP_PU_WINDOW_W       8
`define KP_PU_THR_W          14
`define KP_CFG_DRIFT_DIST_LSB  384
`define KP_CFG_DRIFT_SLOPE_LSB 400
`define KP_CFG_BL_REF_LSB    416
`define KP_CFG_BL_REF_CAPTURE 447
`define KP_CFG_SHIFT_LIM_LSB 448
`define KP_SHIFT_LIMIT_W     16
`define KP_CFG_OVR_RUN_LSB   480
`define KP_CFG_STUCK_WIN_LSB 488
`define KP_CFG_NOISE_BITS_LSB 504
`define KP_NOISE_BITS_W      2
`define KP_CFG_RECOVER       512
`define KP_CFG_CUT_BACK_LSB  516
`define KP_CUT_BACK_W        4
`define KP_CFG_FIT_LOG2_LSB  520
`define KP_FIT_LOG2_W        3
`define KP_FIT_LOG2_MAX      4
`define KP_CFG_RECOVER_MIN_LSB 528
`define KP_RECOVER_MIN_W     10
`define KP_CFG_MARGIN_LSB    544
`define KP_MARGIN_W          14
`define KP_CFG_F0_LSB        576
`define KP_CFG_F1_LSB        592
`define KP_CFG_F2_LSB        608
`define KP_CFG_R3_LSB        624
`define KP_FRACTION_W        16
`define KP_CFG_CHECK_MARGIN_LSB 640
`define KP_CFG_R32_LSB       656
// Samples from a peak to the pile-up edge that follows it, saturated
`define KP_PEAK_AGE_W        7

// Template fit. A setting is packed as {FIT, FIT_LEN, FIT_START}; the close
// lag is the samples added to the window's end in Emax and Eclose. A weight
// memory address is {phase, entry}.
`define KP_FIT_SET_W         21
`define KP_FIT_SET_START_LSB 0
`define KP_FIT_START_W       12
`define KP_FIT_SET_LEN_LSB   12
`define KP_FIT_LEN_W         8
`define KP_FIT_SET_ENABLE    20
`define KP_FIT_MAX_LEN       128
`define KP_FIT_CLOSE_LAG     24
`define KP_FIT_PHASES        4
`define KP_FIT_PHASE_W       2
`define KP_FIT_ENTRY_W       7
`define KP_FIT_ADDR_W        9
`define KP_FIT_WEIGHT_W      16
`define KP_FIT_WORD_W        32
`define KP_FIT_WALK_WORDS    256
`define KP_FIT_SUM_W         43
`define KP_FIT_ENERGY_W      48
`define KP_FIT_AB_SHIFT      8
`define KP_FIT_ENERGY_SHIFT  16
`define KP_FIT_SHORT_W       26

// Channel status, per channel
`define KP_CH_STATUS_W       32
`define KP_STATUS_STUCK_LSB  0
`define KP_STATUS_OVR_FAULT  16
`define KP_STATUS_GAP_SEEN   17

// Unit register ports
`define KP_REG_ADDR_W        20
`define KP_APB_ADDR_W        20

// APB address map
`define KP_ADDR_GLOBAL       20'h00000
`define KP_ADDR_CHANNEL      20'h01000
`define KP_ADDR_DMA          20'h02000
`define KP_ADDR_WAVE         20'h03000
`define KP_ADDR_RATE         20'h04000
`define KP_ADDR_COINC        20'h05000
`define KP_ADDR_LED          20'h06000
`define KP_ADDR_HIST_CTRL    20'h08000
`define KP_ADDR_BOUNDARY     20'h0C000
`define KP_ADDR_TREE         20'h10000
`define KP_ADDR_FIT          20'h20000
`define KP_ADDR_FIT_ALL      20'h30000
`define KP_ADDR_FIT_SETTING  20'h32000
`define KP_ADDR_HIST_WINDOW  20'h80000
`define KP_CH_PAGE_BYTES     12'h080

// AXI
`define KP_AXI_ADDR_W        40
`define KP_AXI_DATA_W        128
`define KP_AXI_STRB_W        16
`define KP_AXI_ID_W          4
`define KP_AXI_ID_RECORD     4'd0
`define KP_AXI_ID_TRACE      4'd1
`define KP_MAX_OUTSTANDING   8

// Interrupt status bits
`define KP_IRQ_W             13
`define KP_IRQ_REC_THRESHOLD 0
`define KP_IRQ_REC_ERROR     1
`define KP_IRQ_TRC_THRESHOLD 2
`define KP_IRQ_TRC_ERROR     3
`define KP_IRQ_ALARM         4
`define KP_IRQ_PPS           5
`define KP_IRQ_LANE_FAULT    6
`define KP_IRQ_ROB_DROP      7
`define KP_IRQ_RING_DROP     8
`define KP_IRQ_TABLE_FAULT   9
`define KP_IRQ_HIST_CLEARED  10
`define KP_IRQ_TIME_LOADED   11
`define KP_IRQ_LED           12

// Waveform capture. A sample word is {valid, over-range, data}. The trigger
// lag counts edges from the port edge of trigger sample t to the edge that
// samples its slot trigger, and the history lag from a sample's port edge to
// the edge at which an engine takes it from the history.
`define KP_WAVE_SAMPLE_W     16
`define KP_WAVE_LEN_W        11
`define KP_WAVE_PRE_W        7
`define KP_WAVE_MAX_LEN      1024
`define KP_WAVE_MAX_PRE      64
`define KP_WAVE_ENGINES      2
`define KP_WAVE_PRESCALE_W   16
`define KP_WAVE_HISTORY_DEPTH 128
`define KP_WAVE_TRIGGER_LAG  11
`define KP_WAVE_HISTORY_LAG  131

// LED pulser and gains. A slot trigger of sample t is sampled at edge
// t + KP_TAKE_LAG + 1, and live of index n at edge n + KP_LIVE_LAG. The gain
// scaler adds KP_SCALE_LAG cycles to the close while scaling is on.
`define KP_GAIN_W            16
`define KP_GAIN_FRAC         14
`define KP_GAIN_ONE          16'h4000
`define KP_TAKE_LAG          10
`define KP_SCALE_LAG         14
`define KP_PEAK_SAT_W        21
`define KP_LED_MIN_GAP       8192
`define KP_LED_SERVICE       4096
`define KP_LED_UPDATE_LAG    96
`define KP_LED_DECIDE_LAG    11
`define KP_LED_REASONS       8
`define KP_LED_AVG_MAX       10
`define KP_LED_COUNT_W       16
`define KP_LED_SUM_W         42

`endif
