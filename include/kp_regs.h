/* kieserite-PSD register map for software (see doc/interface.rst, Register map) */
#ifndef KP_REGS_H
#define KP_REGS_H

/* Address regions */
#define KP_GLOBAL_BASE          0x00000u
#define KP_CHANNEL_BASE         0x01000u
#define KP_CHANNEL_STRIDE       0x80u
#define KP_DMA_BASE             0x02000u
#define KP_WAVE_BASE            0x03000u
#define KP_COUNTER_BASE         0x04000u
#define KP_COUNTER_STRIDE       0x40u
#define KP_RATE_BASE            0x04400u
#define KP_COINC_BASE           0x05000u
#define KP_HIST_CTRL_BASE       0x08000u
#define KP_BOUNDARY_BASE        0x0C000u
#define KP_TREE_BASE            0x10000u
#define KP_FIT_BASE             0x20000u
#define KP_HIST_WINDOW_BASE     0x80000u

/* Global registers */
#define KP_ID                   0x000u
#define KP_BUILD                0x004u
#define KP_CTRL                 0x008u
#define KP_COMMIT               0x00Cu
#define KP_CLASS_LATENCY_MAX    0x014u
#define KP_ROB_STATUS           0x018u
#define KP_IRQ_STATUS           0x020u
#define KP_IRQ_ENABLE           0x024u
#define KP_TIME_LO              0x030u
#define KP_TIME_HI              0x034u
#define KP_TIME_LOAD_LO         0x038u
#define KP_TIME_LOAD_HI         0x03Cu
#define KP_TIME_CTRL            0x040u

#define KP_ID_VALUE             0x4B505344u
#define KP_BUILD_WAVE           (1u << 0)
#define KP_BUILD_PSD_MAP        (1u << 1)
#define KP_BUILD_COINC          (1u << 2)
#define KP_BUILD_FIT            (1u << 3)
#define KP_BUILD_CHANNELS(v)    (((v) >> 8) & 0xFFu)
#define KP_BUILD_VERSION(v)     (((v) >> 16) & 0xFFFFu)
#define KP_CTRL_RUN             (1u << 0)
#define KP_COMMIT_GO            (1u << 0)
#define KP_TIME_CTRL_ARM        (1u << 0)

/* Interrupt status and enable bits */
#define KP_IRQ_REC_THRESHOLD    (1u << 0)
#define KP_IRQ_REC_ERROR        (1u << 1)
#define KP_IRQ_TRC_THRESHOLD    (1u << 2)
#define KP_IRQ_TRC_ERROR        (1u << 3)
#define KP_IRQ_ALARM            (1u << 4)
#define KP_IRQ_PPS              (1u << 5)
#define KP_IRQ_LANE_FAULT       (1u << 6)
#define KP_IRQ_ROB_DROP         (1u << 7)
#define KP_IRQ_RING_DROP        (1u << 8)
#define KP_IRQ_TABLE_FAULT      (1u << 9)
#define KP_IRQ_HIST_CLEARED     (1u << 10)
#define KP_IRQ_TIME_LOADED      (1u << 11)
#define KP_IRQ_LED              (1u << 12)

/* Channel registers, offsets within a channel page */
#define KP_CH_ADDR(c, reg)      (KP_CHANNEL_BASE + KP_CHANNEL_STRIDE * (c) + (reg))
#define KP_CH_CTRL              0x00u
#define KP_CH_ARM               0x04u
#define KP_CH_CFD               0x08u
#define KP_CH_TIMING            0x0Cu
#define KP_CH_GATE_TOTAL        0x10u
#define KP_CH_GATE_SHORT        0x14u
#define KP_CH_GATE_TAIL1        0x18u
#define KP_CH_GATE_TAIL2        0x1Cu
#define KP_CH_GATE_TAIL3        0x20u
#define KP_CH_PEAK_WINDOW       0x24u
#define KP_CH_TOT               0x28u
#define KP_CH_PILEUP            0x2Cu
#define KP_CH_DRIFT             0x30u
#define KP_CH_BL_REF            0x34u
#define KP_CH_SHIFT             0x38u
#define KP_CH_FAULT             0x3Cu
#define KP_CH_RECOVER           0x40u
#define KP_CH_RECOVER_MARGIN    0x44u
#define KP_CH_RECOVER_FIT01     0x48u
#define KP_CH_RECOVER_FIT23     0x4Cu
#define KP_CH_RECOVER_CHECK     0x50u
#define KP_CH_LANE_STATUS       0x60u
#define KP_CH_BASELINE          0x64u

#define KP_CH_CTRL_ENABLE       (1u << 0)
#define KP_CH_CTRL_PADDLE       (1u << 1)
#define KP_CH_CTRL_CAPTURE      (1u << 2)
#define KP_CH_CTRL_BL_LOG2(k)   (((k) & 0xFu) << 4)
#define KP_CH_CTRL_TAIL_SEL(s)  (((s) & 0x3u) << 8)
#define KP_CH_CTRL_FIT_RECORD   (1u << 10)
#define KP_CH_CTRL_TAIL_GUARD(n) (((n) & 0x3FFu) << 16)
#define KP_CH_ARM_THR(t)        ((t) & 0x3FFFu)
#define KP_CH_ARM_FREEZE(n)     (((n) & 0xFFFu) << 16)
#define KP_CH_ARM_FREEZE_HALF   (1u << 30)
#define KP_CH_ARM_STEP          (1u << 31)
#define KP_CH_CFD_FRACTION(f)   ((f) & 0x3Fu)
#define KP_CH_CFD_DELAY(d)      ((((d) - 1) & 0x1Fu) << 8)
#define KP_CH_TIMING_ARM_TMO(n) ((n) & 0x3FFu)
#define KP_CH_TIMING_HOLDOFF(n) (((n) & 0x7FFu) << 16)
#define KP_GATE_ENABLE          (1u << 31)
#define KP_GATE_OFFSETS(start, end) ((((unsigned)(start)) & 0xFFFu) | ((((unsigned)(end)) & 0xFFFu) << 16))
#define KP_GATE(start, end)     (KP_GATE_OFFSETS(start, end) | KP_GATE_ENABLE)
#define KP_GATE_OFF             KP_GATE_OFFSETS(1, 0)
#define KP_CH_FAULT_NOISE_BITS(n) (((n) & 0x3u) << 24)
#define KP_CH_RECOVER_ENABLE    (1u << 0)
#define KP_CH_RECOVER_CUT_BACK(n) (((n) & 0xFu) << 4)
#define KP_CH_RECOVER_FIT_LOG2(k) (((k) & 0x7u) << 8)
#define KP_CH_RECOVER_MIN(n)    (((n) & 0x3FFu) << 16)
#define KP_CH_RECOVER_FIT_LOG2_MAX 4u
#define KP_CH_MARGIN(m)         ((m) & 0x3FFFu)
#define KP_CH_FRACTIONS(low, high) ((((unsigned)(low)) & 0xFFFFu) | ((((unsigned)(high)) & 0xFFFFu) << 16))
#define KP_CH_CHECK(margin, r32) ((((unsigned)(margin)) & 0x3FFFu) | ((((unsigned)(r32)) & 0xFFFFu) << 16))
#define KP_LANE_STUCK_MASK      0x3FFFu
#define KP_LANE_OVR_FAULT       (1u << 16)
#define KP_LANE_GAP_SEEN        (1u << 17)

/* Ring registers, offsets within a ring block */
#define KP_RING_RECORD          0x00u
#define KP_RING_TRACE           0x40u
#define KP_RING_ADDR(r, reg)    (KP_DMA_BASE + (r) + (reg))
#define KP_RING_BASE_LO         0x00u
#define KP_RING_BASE_HI         0x04u
#define KP_RING_SIZE            0x08u
#define KP_RING_HEAD            0x0Cu
#define KP_RING_TAIL            0x10u
#define KP_RING_CTRL            0x14u
#define KP_RING_STATUS          0x18u
#define KP_RING_FLUSH_TIMEOUT   0x1Cu
#define KP_RING_IRQ_THRESHOLD   0x20u
#define KP_RING_ERR_ADDR_LO     0x24u
#define KP_RING_ERR_ADDR_HI     0x28u
#define KP_RING_WRITTEN         0x2Cu
#define KP_RING_DROP_FULL       0x30u
#define KP_RING_DROP_ERROR      0x34u
#define KP_RING_DROP_DISABLED   0x38u
#define KP_DMA_PROTOCOL_ERRORS  0x02080u

#define KP_RING_CTRL_ENABLE     (1u << 0)
#define KP_RING_STATUS_IDLE     (1u << 0)
#define KP_RING_STATUS_STOPPED  (1u << 1)
#define KP_RING_STATUS_FULL     (1u << 2)
#define KP_RING_STATUS_INFLIGHT(v) (((v) >> 4) & 0xFu)

/* Waveform capture registers */
#define KP_WAVE_SHAPE           0x03000u
#define KP_WAVE_STATUS          0x03004u
#define KP_WAVE_SEQUENCE        0x03008u
#define KP_WAVE_TAKEN           0x0300Cu
#define KP_WAVE_SKIPPED         0x03010u
#define KP_WAVE_PRESCALE(c)     (0x03040u + 4u * (c))
#define KP_WAVE_PAGE_END        0x030FFu
#define KP_WAVE_SHAPE_WORD(length, pre) ((((unsigned)(length)) & 0x7FFu) | ((((unsigned)(pre)) & 0x7Fu) << 16))
#define KP_WAVE_MAX_LENGTH      1024u
#define KP_WAVE_MAX_PRE         64u
#define KP_WAVE_ENGINES         2u

/* Trace header, as four little-endian 32-bit words of its first beat */
#define KP_TRACE_HEADER_BYTES   32u
#define KP_TRACE_TIMESTAMP(w)   ((((unsigned long long)((w)[1] & 0xFFFFu)) << 32) | (w)[0])
#define KP_TRACE_CHANNEL(w)     (((w)[1] >> 16) & 0xFu)
#define KP_TRACE_LENGTH(w)      ((w)[2] & 0xFFFu)
#define KP_TRACE_PRE(w)         (((w)[2] >> 16) & 0x7Fu)
#define KP_TRACE_SEQUENCE(w)    ((w)[3] & 0xFFFFu)
#define KP_TRACE_SLOTS(length)  (1u + ((length) + 15u) / 16u)

/* Counter registers, offsets within a channel's counter page */
#define KP_COUNTER_ADDR(c, reg) (KP_COUNTER_BASE + KP_COUNTER_STRIDE * (c) + (reg))
#define KP_CNT_LIVE_LO          0x00u
#define KP_CNT_DEAD_LO          0x04u
#define KP_CNT_LIVE_DEAD_HI     0x08u
#define KP_CNT_GAMMA            0x0Cu
#define KP_CNT_NEUTRON          0x10u
#define KP_CNT_AMBIGUOUS        0x14u
#define KP_CNT_REJECT           0x18u
#define KP_CNT_VETOED           0x1Cu
#define KP_CNT_TRIGGERS         0x20u
#define KP_CNT_ROB_DROP         0x24u
#define KP_CNT_LIVE(lo, hi)     ((((unsigned long long)((hi) & 0xFFFFu)) << 32) | (lo))
#define KP_CNT_DEAD(lo, hi)     ((((unsigned long long)((hi) >> 16)) << 32) | (lo))

/* Rate registers */
#define KP_RATE_LATCHES         0x04400u
#define KP_RATE_SEQUENCE        0x04404u
#define KP_RATE_ELAPSED_LO      0x04408u
#define KP_RATE_ELAPSED_HI      0x0440Cu
#define KP_RATE_ROB_DROPS       0x04410u
#define KP_RATE_RING_DROPS      0x04414u
#define KP_RATE_ALARM_WINDOW    0x04420u
#define KP_RATE_ALARM_THRESHOLD 0x04424u
#define KP_RATE_ALARM_STATUS    0x04428u
#define KP_RATE_REASON(r)       (0x04440u + 4u * (r))
#define KP_RATE_RECOVERED(c)    (0x04480u + 4u * (c))
#define KP_RATE_LED(c)          (0x044C0u + 4u * (c))
#define KP_RATE_PAGE_END        0x044FFu
#define KP_RATE_ALARM           (1u << 0)

/* Coincidence registers */
#define KP_COINC_WINDOW         0x05000u
#define KP_COINC_PAGE_END       0x050FFu

/* LED pulser and gain registers */
#define KP_LED_CTRL             0x06000u
#define KP_LED_FIRE             0x06004u
#define KP_LED_PERIOD           0x06008u
#define KP_LED_WIDTH            0x0600Cu
#define KP_LED_DELAY            0x06010u
#define KP_LED_WINDOW           0x06014u
#define KP_LED_MASK             0x06018u
#define KP_LED_AVG              0x0601Cu
#define KP_LED_SMOOTH           0x06020u
#define KP_LED_LOW              0x06024u
#define KP_LED_HIGH             0x06028u
#define KP_LED_GAIN_MIN         0x0602Cu
#define KP_LED_GAIN_MAX         0x06030u
#define KP_LED_MISS_LIMIT       0x06034u
#define KP_LED_FIRES            0x06038u
#define KP_LED_TIME_LO          0x0603Cu
#define KP_LED_TIME_HI          0x06040u
#define KP_LED_ALARM_MISS       0x06044u
#define KP_LED_ALARM_RANGE      0x06048u
#define KP_LED_STATUS           0x0604Cu
#define KP_LED_CH(c)            (0x06100u + 0x20u * (c))
#define KP_LED_GAIN(c)          (KP_LED_CH(c) + 0x00u)
#define KP_LED_REF(c)           (KP_LED_CH(c) + 0x04u)
#define KP_LED_MEAN(c)          (KP_LED_CH(c) + 0x08u)
#define KP_LED_MISS(c)          (KP_LED_CH(c) + 0x0Cu)
#define KP_LED_BUSY(c)          (KP_LED_CH(c) + 0x10u)
#define KP_LED_OUTLIER(c)       (KP_LED_CH(c) + 0x14u)
#define KP_LED_RUN(c)           (KP_LED_CH(c) + 0x18u)
#define KP_LED_BLOCK(c)         (KP_LED_CH(c) + 0x1Cu)
#define KP_LED_PAGE_END         0x062FFu
#define KP_LED_REGION_END       0x06FFFu
#define KP_LED_CTRL_ENABLE      (1u << 0)
#define KP_LED_CTRL_TRACK       (1u << 1)
#define KP_LED_CTRL_SCALE       (1u << 2)
#define KP_LED_FIRE_GO          (1u << 0)
#define KP_LED_STATUS_BUSY      (1u << 16)
#define KP_LED_GAIN_ONE         0x4000u
#define KP_COINC_WINDOW_MAX     255u

/* Histograms and PSD boundaries */
#define KP_HIST_CTRL            0x08000u
#define KP_HIST_STATUS          0x08004u
#define KP_HIST_SNAP_SEQUENCE   0x08008u
#define KP_HIST_SHIFT(c)        (0x08040u + 4u * (c))
#define KP_PSD_BOUNDARY(p, i)   (KP_BOUNDARY_BASE + 0x200u * (p) + 4u * (i))
#define KP_PSD_CTRL             0x0C400u
#define KP_PSD_STATUS           0x0C404u
#define KP_PSD_SWAP_SEQUENCE    0x0C408u

#define KP_HIST_CMD_SNAPSHOT    1u
#define KP_HIST_CMD_CLEAR       2u
#define KP_HIST_STATUS_LIVE     (1u << 0)
#define KP_HIST_STATUS_CLEARING (1u << 1)
#define KP_PSD_CTRL_SWAP        (1u << 0)
#define KP_PSD_STATUS_ACTIVE    (1u << 0)
#define KP_PSD_STATUS_HELD(p)   (1u << (1 + (p)))
#define KP_HIST_BINS            2048u
#define KP_HIST_CLASSES         3u
#define KP_PSD_BOUNDARIES       127u
#define KP_PSD_ENERGY_BINS      256u
#define KP_PSD_RATIO_BINS       128u
#define KP_HIST_SPECTRUM(c, k, b) \
  (KP_HIST_WINDOW_BASE + 0x2000u * (3u * (c) + (k)) + 4u * (b))
#define KP_HIST_MAP(e, r)       (0xE0000u + 0x200u * (e) + 4u * (r))

/* Tree tables and control */
#define KP_TREE_NODE_LO(b, t, n) (KP_TREE_BASE + 0x1000u * (b) + 0x100u * (t) + 8u * (n))
#define KP_TREE_NODE_HI(b, t, n) (KP_TREE_NODE_LO(b, t, n) + 4u)
#define KP_TREE_CTRL            0x12000u
#define KP_TREE_STATUS          0x12004u
#define KP_TREE_FAULTS          0x12008u
#define KP_TREE_BANK_TREES(b)   (0x12010u + 0x10u * (b))
#define KP_TREE_BANK_NEUTRON(b) (0x12014u + 0x10u * (b))
#define KP_TREE_BANK_GAMMA(b)   (0x12018u + 0x10u * (b))

#define KP_TREE_CMD_SWAP        1u
#define KP_TREE_CMD_VALIDATE    2u
#define KP_TREE_CMD_CLEAR       3u
#define KP_TREE_CMD_BANK(b)     (((b) & 1u) << 4)
#define KP_TREE_STATUS_ACTIVE   (1u << 0)
#define KP_TREE_STATUS_VALID(b) (1u << (1 + (b)))
#define KP_TREE_STATUS_HELD(b)  (1u << (3 + (b)))
#define KP_TREE_STATUS_FAILED(b) (1u << (5 + (b)))
#define KP_TREE_STATUS_CLEARED(b) (1u << (7 + (b)))
#define KP_TREE_STATUS_WALK     (1u << 9)

/* Template fit tables */
#define KP_FIT_WEIGHT(b, c, p, i) (KP_FIT_BASE + 0x8000u * (b) + 0x800u * (c) + 0x200u * (p) + 4u * (i))
#define KP_FIT_WEIGHT_ALL(b, p, i) (0x30000u + 0x1000u * (b) + 0x200u * (p) + 4u * (i))
#define KP_FIT_SETTING(b, c)    (0x32000u + 0x100u * (b) + 4u * (c))
#define KP_FIT_SETTING_ALL(b)   (0x32040u + 0x100u * (b))
#define KP_FIT_WORD(w1, w2)     ((((unsigned)(w2) & 0xFFFFu) << 16) | ((unsigned)(w1) & 0xFFFFu))
#define KP_FIT_SETTING_WORD(on, start, len) \
  ((((unsigned)(on) & 1u) << 31) | (((unsigned)(len) & 0xFFu) << 16) | ((unsigned)(start) & 0xFFFu))
#define KP_FIT_PHASES           4u
#define KP_FIT_MAX_LEN          128u
#define KP_FIT_CLOSE_LAG        24

/* Tree node word */
#define KP_NODE_THRESHOLD       0u
#define KP_NODE_RATIO           1u
#define KP_NODE_LEAF            2u
#define KP_CHILD_NODE(i)        ((0u << 8) | ((i) & 0x1Fu))
#define KP_CHILD_LEAF(score)    ((1u << 8) | (((unsigned)(score)) & 0xFFu))
#define KP_CHILD_REJECT         (2u << 8)
#define KP_NODE_WORD(type, x, y, on_true, on_false, low) \
  ((((unsigned long long)(type)) << 62) | (((unsigned long long)((x) & 7u)) << 59) | \
   (((unsigned long long)((y) & 7u)) << 56) | (((unsigned long long)(((x) >> 3) & 1u)) << 55) | \
   (((unsigned long long)(((y) >> 3) & 1u)) << 54) | (((unsigned long long)(on_true)) << 42) | \
   (((unsigned long long)(on_false)) << 32) | ((unsigned long long)(unsigned)(low)))
#define KP_RATIO_AB(a, b)       ((((unsigned)(a)) << 16) | ((unsigned)(b) & 0xFFFFu))

/* Features */
#define KP_FEAT_TOTAL           0
#define KP_FEAT_SHORT           1
#define KP_FEAT_TAIL1           2
#define KP_FEAT_TAIL2           3
#define KP_FEAT_TAIL3           4
#define KP_FEAT_PEAK            5
#define KP_FEAT_RISE            6
#define KP_FEAT_TOT             7
#define KP_FEAT_FIT_A           8
#define KP_FEAT_FIT_B           9
#define KP_FEAT_FIT_ENERGY      10
#define KP_FEAT_FIT_RESIDUAL    11

/* Classes and reject reasons */
#define KP_CLASS_GAMMA          0
#define KP_CLASS_NEUTRON        1
#define KP_CLASS_AMBIGUOUS      2
#define KP_CLASS_REJECT         3
#define KP_REASON_STUCK         (1u << 0)
#define KP_REASON_GAP           (1u << 1)
#define KP_REASON_OVERRANGE     (1u << 2)
#define KP_REASON_DRIFT         (1u << 3)
#define KP_REASON_NONPOS        (1u << 4)
#define KP_REASON_NEG_TAIL      (1u << 5)
#define KP_REASON_PU_PRE        (1u << 6)
#define KP_REASON_PU_IN         (1u << 7)
#define KP_REASON_SHIFT         (1u << 8)
#define KP_REASON_FOREST        (1u << 9)
#define KP_REASON_TABLE         (1u << 10)
#define KP_REASON_PADDLE        (1u << 11)

/* List-mode record, as eight little-endian 32-bit words */
#define KP_RECORD_BYTES         32u
#define KP_REC_TIMESTAMP(w)     ((((unsigned long long)((w)[1] & 0xFFFFu)) << 32) | (w)[0])
#define KP_REC_FINE(w)          (((w)[1] >> 16) & 0x3Fu)
#define KP_REC_CHANNEL(w)       (((w)[1] >> 22) & 0xFu)
#define KP_REC_CLASS(w)         (((w)[1] >> 26) & 0x3u)
#define KP_REC_BANK(w)          (((w)[1] >> 28) & 0x1u)
#define KP_REC_CAPTURED(w)      (((w)[1] >> 29) & 0x1u)
#define KP_REC_VETO(w)          (((w)[1] >> 30) & 0x1u)
#define KP_REC_PU_POST(w)       (((w)[1] >> 31) & 0x1u)
#define KP_REC_TOTAL(w)         ((int)(w)[2])
#define KP_REC_SHORT(w)         ((int)(w)[3])
#define KP_REC_TAIL(w)          ((int)(w)[4])
#define KP_REC_PEAK(w)          (((int)((w)[5] << 11)) >> 11)
#define KP_REC_RISE(w)          (((w)[5] >> 21) & 0x7FFu)
#define KP_REC_TOT(w)           ((w)[6] & 0x7FFu)
#define KP_REC_MULT(w)          (((w)[6] >> 11) & 0x1Fu)
#define KP_REC_REASONS(w)       (((w)[6] >> 16) & 0xFFFu)
#define KP_REC_SHIFT(w)         ((int)(short)((((w)[6] >> 28) & 0xFu) | (((w)[7] & 0xFFFu) << 4)))
#define KP_REC_RECOVERED(w)     (((w)[7] >> 12) & 0x1u)
#define KP_REC_FIT_RECORD(w)    (((w)[7] >> 13) & 0x1u)
#define KP_REC_LED(w)           (((w)[7] >> 14) & 0x1u)
#define KP_REC_SEQUENCE(w)      (((w)[7] >> 16) & 0xFFFFu)

#endif
