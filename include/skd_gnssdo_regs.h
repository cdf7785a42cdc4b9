/* Register map of the Skiddaw-GNSSDO timing block. */
#ifndef SKD_GNSSDO_REGS_H
#define SKD_GNSSDO_REGS_H

/* WINDOWS */
#define SKD_CSR_BASE                 0x0000u
#define SKD_TOD_BASE                 0x0400u
#define SKD_TSC_BASE                 0x0800u
#define SKD_DNL_BASE                 0x0C00u
#define SKD_LBK_BASE                 0x1000u
#define SKD_GREF_BASE                0x1400u
#define SKD_PM_BASE                  0x1800u
#define SKD_ALU_BASE                 0x1C00u
#define SKD_AVAR_BASE                0x2000u
#define SKD_ENS_BASE                 0x2400u
#define SKD_SRV_BASE                 0x2800u
#define SKD_TWT_BASE                 0x2C00u

/* HOST INTERFACE */
#define SKD_CSR_ID                   (SKD_CSR_BASE + 0x000u)
#define SKD_CSR_VERSION              (SKD_CSR_BASE + 0x004u)
#define SKD_CSR_BUILD                (SKD_CSR_BASE + 0x008u)
#define SKD_CSR_SCRATCH              (SKD_CSR_BASE + 0x00Cu)
#define SKD_CSR_IRQ_STATUS           (SKD_CSR_BASE + 0x010u)
#define SKD_CSR_IRQ_ENABLE           (SKD_CSR_BASE + 0x014u)
#define SKD_CSR_IRQ_PENDING          (SKD_CSR_BASE + 0x018u)
#define SKD_CSR_STREAM_CTRL          (SKD_CSR_BASE + 0x020u)
#define SKD_CSR_STREAM_LEVEL         (SKD_CSR_BASE + 0x024u)
#define SKD_CSR_STREAM_DROPS         (SKD_CSR_BASE + 0x028u)
#define SKD_CSR_STREAM_SEQ           (SKD_CSR_BASE + 0x02Cu)

#define SKD_ID_VALUE                 0x534B4430u
#define SKD_VERSION_VALUE            0x00010001u  /* 1.1 */
#define SKD_VERSION_MAJOR(word)      (((word) >> 16) & 0xFFFFu)
#define SKD_VERSION_MINOR(word)      ((word) & 0xFFFFu)
#define SKD_BUILD_N_IN(word)         ((word) & 0xFFu)
#define SKD_BUILD_N_OUT(word)        (((word) >> 8) & 0xFFu)
#define SKD_BUILD_N_TAU(word)        (((word) >> 16) & 0xFFu)
#define SKD_BUILD_N_FIB(word)        (((word) >> 24) & 0xFu)

/* Interrupt status bits */
#define SKD_IRQ_EPOCH                (1u << 0)
#define SKD_IRQ_CAL_DONE             (1u << 1)
#define SKD_IRQ_CAL_ERROR            (1u << 2)
#define SKD_IRQ_LOCK                 (1u << 3)
#define SKD_IRQ_HOLDOVER             (1u << 4)
#define SKD_IRQ_STREAM_LOSS          (1u << 5)
#define SKD_IRQ_CAPTURE_DROP         (1u << 6)
#define SKD_IRQ_SATURATION           (1u << 7)
#define SKD_IRQ_OVERRUN              (1u << 8)
#define SKD_IRQ_DAC_LIMIT            (1u << 9)
#define SKD_IRQ_STEP_DONE            (1u << 10)
#define SKD_IRQ_STEP_REFUSED         (1u << 11)
#define SKD_IRQ_PULSE_SKIPPED        (1u << 12)
#define SKD_IRQ_LBK_FAULT            (1u << 13)
#define SKD_IRQ_MEMBER_DROP          (1u << 14)
#define SKD_IRQ_CONFIG_ERROR         (1u << 15)
#define SKD_IRQ_FIBER                (1u << 16)

/* Stream record fields (128-bit word, bit positions) */
#define SKD_REC_FRAC_LSB             0
#define SKD_REC_NS_LSB               16
#define SKD_REC_SEC_LSB              46
#define SKD_REC_CHANNEL_LSB          96
#define SKD_REC_FLAGS_LSB            104
#define SKD_REC_SEQ_LSB              112
#define SKD_REC_FLAG_UNCAL           (1u << 0)
#define SKD_REC_FLAG_COLLIDE         (1u << 1)
#define SKD_REC_FLAG_LOSS            (1u << 2)
#define SKD_REC_FLAG_LAT_RANGE       (1u << 3)

/* TIME OF DAY */
#define SKD_TOD_CONTROL              (SKD_TOD_BASE + 0x000u)
#define SKD_TOD_STATUS               (SKD_TOD_BASE + 0x004u)
#define SKD_TOD_EVENTS               (SKD_TOD_BASE + 0x008u)
#define SKD_TOD_SNAP_COARSE          (SKD_TOD_BASE + 0x010u)
#define SKD_TOD_SNAP_SEC_LO          (SKD_TOD_BASE + 0x014u)
#define SKD_TOD_SNAP_SEC_HI          (SKD_TOD_BASE + 0x018u)
#define SKD_TOD_SNAP_NS              (SKD_TOD_BASE + 0x01Cu)
#define SKD_TOD_SNAP_FRAC            (SKD_TOD_BASE + 0x020u)
#define SKD_TOD_INTERVAL             (SKD_TOD_BASE + 0x030u)
#define SKD_TOD_INTERVAL_ACTIVE      (SKD_TOD_BASE + 0x034u)
#define SKD_TOD_RATE                 (SKD_TOD_BASE + 0x038u)
#define SKD_TOD_RATE_ACTIVE          (SKD_TOD_BASE + 0x03Cu)
#define SKD_TOD_SLEW_BOUND_LO        (SKD_TOD_BASE + 0x040u)
#define SKD_TOD_SLEW_BOUND_HI        (SKD_TOD_BASE + 0x044u)
#define SKD_TOD_BOUND_ACTIVE_LO      (SKD_TOD_BASE + 0x048u)
#define SKD_TOD_BOUND_ACTIVE_HI      (SKD_TOD_BASE + 0x04Cu)
#define SKD_TOD_STEP_SEC_LO          (SKD_TOD_BASE + 0x050u)
#define SKD_TOD_STEP_SEC_HI          (SKD_TOD_BASE + 0x054u)
#define SKD_TOD_STEP_INTERVALS       (SKD_TOD_BASE + 0x058u)
#define SKD_TOD_STEP_NS              (SKD_TOD_BASE + 0x05Cu)
#define SKD_TOD_STEP_FRAC            (SKD_TOD_BASE + 0x060u)
#define SKD_TOD_SLEW_COUNT           (SKD_TOD_BASE + 0x068u)
#define SKD_TOD_SLEW_REM_LO          (SKD_TOD_BASE + 0x06Cu)
#define SKD_TOD_SLEW_REM_HI          (SKD_TOD_BASE + 0x070u)
#define SKD_TOD_SKIP_TOTAL           (SKD_TOD_BASE + 0x078u)
#define SKD_TOD_OUT_PERIOD(k)        (SKD_TOD_BASE + 0x100u + 32u * (k))
#define SKD_TOD_OUT_PHASE_NS(k)      (SKD_TOD_BASE + 0x104u + 32u * (k))
#define SKD_TOD_OUT_PHASE_FRAC(k)    (SKD_TOD_BASE + 0x108u + 32u * (k))
#define SKD_TOD_OUT_WIDTH(k)         (SKD_TOD_BASE + 0x10Cu + 32u * (k))
#define SKD_TOD_OUT_ENABLE(k)        (SKD_TOD_BASE + 0x110u + 32u * (k))
#define SKD_TOD_OUT_SKIPPED(k)       (SKD_TOD_BASE + 0x114u + 32u * (k))

#define SKD_TOD_CONTROL_SNAPSHOT     (1u << 0)
#define SKD_TOD_CONTROL_STEP         (1u << 1)
#define SKD_TOD_CONTROL_SLEW         (1u << 2)

/* CAPTURE, MERGE AND REORDER */
#define SKD_TSC_CHANNEL_ENABLE       (SKD_TSC_BASE + 0x000u)
#define SKD_TSC_CONTROL              (SKD_TSC_BASE + 0x004u)
#define SKD_TSC_REORDER_LEVEL        (SKD_TSC_BASE + 0x008u)
#define SKD_TSC_STATUS               (SKD_TSC_BASE + 0x00Cu)
#define SKD_TSC_CONFIG               (SKD_TSC_BASE + 0x010u)
#define SKD_TSC_STREAM_COUNT         (SKD_TSC_BASE + 0x020u)
#define SKD_TSC_HIT_COUNT            (SKD_TSC_BASE + 0x024u)
#define SKD_TSC_BEDGE_COUNT          (SKD_TSC_BASE + 0x028u)
#define SKD_TSC_GNSS_COUNT           (SKD_TSC_BASE + 0x02Cu)
#define SKD_TSC_DISCARD_COUNT        (SKD_TSC_BASE + 0x030u)
#define SKD_TSC_SAMPLE_COUNT         (SKD_TSC_BASE + 0x034u)
#define SKD_TSC_COLLIDE_COUNT        (SKD_TSC_BASE + 0x038u)
#define SKD_TSC_MISSING_COUNT        (SKD_TSC_BASE + 0x03Cu)
#define SKD_TSC_DROP(ch)             (SKD_TSC_BASE + 0x100u + 4u * (ch))

#define SKD_TSC_CONTROL_GNSS_STREAM  (1u << 0)

/* CODE-DENSITY CALIBRATION */
#define SKD_DNL_CAL_CONFIG           (SKD_DNL_BASE + 0x000u)
#define SKD_DNL_CAL_START            (SKD_DNL_BASE + 0x004u)
#define SKD_DNL_CAL_ABORT            (SKD_DNL_BASE + 0x008u)
#define SKD_DNL_ERROR                (SKD_DNL_BASE + 0x00Cu)
#define SKD_DNL_CALIBRATING          (SKD_DNL_BASE + 0x010u)
#define SKD_DNL_BUILDING             (SKD_DNL_BASE + 0x014u)
#define SKD_DNL_CALIBRATED           (SKD_DNL_BASE + 0x018u)
#define SKD_DNL_UNCAL                (SKD_DNL_BASE + 0x01Cu)
#define SKD_DNL_BANK                 (SKD_DNL_BASE + 0x020u)
#define SKD_DNL_TABLE_CHANNEL        (SKD_DNL_BASE + 0x024u)
#define SKD_DNL_TABLE_CODE           (SKD_DNL_BASE + 0x028u)
#define SKD_DNL_TABLE_DATA           (SKD_DNL_BASE + 0x02Cu)
#define SKD_DNL_TABLE_SWAP           (SKD_DNL_BASE + 0x030u)
#define SKD_DNL_HIT_COUNT(ch)        (SKD_DNL_BASE + 0x040u + 4u * (ch))
#define SKD_DNL_DROP_COUNT           (SKD_DNL_BASE + 0x0C0u)
#define SKD_DNL_DONE_COUNT           (SKD_DNL_BASE + 0x0C4u)
#define SKD_DNL_FAIL_COUNT           (SKD_DNL_BASE + 0x0C8u)

#define SKD_DNL_CAL_CONFIG_K(k)      ((k) & 0x1Fu)
#define SKD_DNL_CAL_CONFIG_M(m)      (((m) & 0x1FFu) << 16)

/* LOOPBACK CALIBRATION */
#define SKD_LBK_ENABLE               (SKD_LBK_BASE + 0x000u)
#define SKD_LBK_GAIN                 (SKD_LBK_BASE + 0x004u)
#define SKD_LBK_GATE_HALF            (SKD_LBK_BASE + 0x008u)
#define SKD_LBK_GUARD                (SKD_LBK_BASE + 0x00Cu)
#define SKD_LBK_STATUS               (SKD_LBK_BASE + 0x010u)
#define SKD_LBK_LAT_MAX              (SKD_LBK_BASE + 0x014u)
#define SKD_LBK_SAMPLES              (SKD_LBK_BASE + 0x020u)
#define SKD_LBK_COLLISIONS           (SKD_LBK_BASE + 0x024u)
#define SKD_LBK_MISSING              (SKD_LBK_BASE + 0x028u)
#define SKD_LBK_SKIPPED              (SKD_LBK_BASE + 0x02Cu)
#define SKD_LBK_PATH(ch)             (SKD_LBK_BASE + 0x080u + 4u * (ch))
#define SKD_LBK_START(ch)            (SKD_LBK_BASE + 0x100u + 4u * (ch))
#define SKD_LBK_LENGTH(ch)           (SKD_LBK_BASE + 0x180u + 4u * (ch))
#define SKD_LBK_INIT(ch)             (SKD_LBK_BASE + 0x200u + 4u * (ch))
#define SKD_LBK_ESTIMATE(ch)         (SKD_LBK_BASE + 0x280u + 4u * (ch))
#define SKD_LBK_DRIFT(ch)            (SKD_LBK_BASE + 0x300u + 4u * (ch))
#define SKD_LBK_LAT_USE(ch)          (SKD_LBK_BASE + 0x380u + 4u * (ch))

#define SKD_LBK_GAIN_KA(ka)          ((ka) & 0xFu)
#define SKD_LBK_GAIN_KB(kb)          (((kb) & 0xFu) << 8)

/* GNSS REFERENCE */
#define SKD_GREF_CTRL                (SKD_GREF_BASE + 0x000u)
#define SKD_GREF_STATUS              (SKD_GREF_BASE + 0x004u)
#define SKD_GREF_CORRECTION          (SKD_GREF_BASE + 0x008u)
#define SKD_GREF_START               (SKD_GREF_BASE + 0x00Cu)
#define SKD_GREF_WINDOW              (SKD_GREF_BASE + 0x010u)
#define SKD_GREF_GATE                (SKD_GREF_BASE + 0x014u)
#define SKD_GREF_GROWTH              (SKD_GREF_BASE + 0x018u)
#define SKD_GREF_DEADLINE            (SKD_GREF_BASE + 0x01Cu)
#define SKD_GREF_LATENCY             (SKD_GREF_BASE + 0x020u)
#define SKD_GREF_COUNTS              (SKD_GREF_BASE + 0x024u)
#define SKD_GREF_EARLY               (SKD_GREF_BASE + 0x030u)
#define SKD_GREF_DUPLICATE           (SKD_GREF_BASE + 0x034u)
#define SKD_GREF_MISSING             (SKD_GREF_BASE + 0x038u)
#define SKD_GREF_NO_CORRECTION       (SKD_GREF_BASE + 0x03Cu)
#define SKD_GREF_OUTLIER             (SKD_GREF_BASE + 0x040u)
#define SKD_GREF_STALE               (SKD_GREF_BASE + 0x044u)
#define SKD_GREF_FULL                (SKD_GREF_BASE + 0x048u)
#define SKD_GREF_LOST                (SKD_GREF_BASE + 0x04Cu)
#define SKD_GREF_OFFSET_LO           (SKD_GREF_BASE + 0x050u)
#define SKD_GREF_OFFSET_HI           (SKD_GREF_BASE + 0x054u)
#define SKD_GREF_RESIDUAL_LO         (SKD_GREF_BASE + 0x058u)
#define SKD_GREF_RESIDUAL_HI         (SKD_GREF_BASE + 0x05Cu)

#define SKD_GREF_CORRECTION_WORD(tag, fine) \
    ((((unsigned)(tag) & 0xFFu) << 24) | ((unsigned)(fine) & 0xFFFFFFu))
#define SKD_GREF_MODE_TRACKING       0u
#define SKD_GREF_MODE_ACQUISITION    1u
#define SKD_GREF_MODE_HOLDOVER       2u

/* PHASE MEASUREMENT */
#define SKD_PM_STATUS                (SKD_PM_BASE + 0x000u)
#define SKD_PM_AB_STEP               (SKD_PM_BASE + 0x004u)
#define SKD_PM_AG_RESTART            (SKD_PM_BASE + 0x008u)
#define SKD_PM_B_OLD                 (SKD_PM_BASE + 0x00Cu)
#define SKD_PM_X_AG_LO               (SKD_PM_BASE + 0x010u)
#define SKD_PM_X_AG_HI               (SKD_PM_BASE + 0x014u)
#define SKD_PM_X_AB_LO               (SKD_PM_BASE + 0x018u)
#define SKD_PM_X_AB_HI               (SKD_PM_BASE + 0x01Cu)
#define SKD_PM_X_BG_LO               (SKD_PM_BASE + 0x020u)
#define SKD_PM_X_BG_HI               (SKD_PM_BASE + 0x024u)
#define SKD_PM_E_T_LO                (SKD_PM_BASE + 0x028u)
#define SKD_PM_E_T_HI                (SKD_PM_BASE + 0x02Cu)

/* SEQUENCER */
#define SKD_ALU_STATUS               (SKD_ALU_BASE + 0x000u)
#define SKD_ALU_SAT_FLAGS            (SKD_ALU_BASE + 0x004u)
#define SKD_ALU_OVERRUN_COUNT        (SKD_ALU_BASE + 0x008u)
#define SKD_ALU_RUN_COUNT            (SKD_ALU_BASE + 0x00Cu)
#define SKD_ALU_LAST_CYCLES          (SKD_ALU_BASE + 0x010u)
#define SKD_ALU_WORST_CYCLES         (SKD_ALU_BASE + 0x014u)
#define SKD_ALU_TIMEOUT_COUNT        (SKD_ALU_BASE + 0x018u)

/* ALLAN ESTIMATOR */
#define SKD_AVAR_CONTROL             (SKD_AVAR_BASE + 0x000u)
#define SKD_AVAR_STATUS              (SKD_AVAR_BASE + 0x004u)
#define SKD_AVAR_FLOOR               (SKD_AVAR_BASE + 0x008u)
#define SKD_AVAR_BUILD               (SKD_AVAR_BASE + 0x00Cu)
#define SKD_AVAR_INVALID_EPOCHS      (SKD_AVAR_BASE + 0x010u)
#define SKD_AVAR_MISSED_EPOCHS       (SKD_AVAR_BASE + 0x014u)
#define SKD_AVAR_DUE                 (SKD_AVAR_BASE + 0x018u)
#define SKD_AVAR_RESULT(k, j)        (SKD_AVAR_BASE + 0x100u + 32u * (k) + 4u * (j))

/* ENSEMBLE */
#define SKD_ENS_CAP                  (SKD_ENS_BASE + 0x000u)
#define SKD_ENS_KSIGMA2              (SKD_ENS_BASE + 0x004u)
#define SKD_ENS_GAINS                (SKD_ENS_BASE + 0x008u)
#define SKD_ENS_DROP_EPOCHS          (SKD_ENS_BASE + 0x00Cu)
#define SKD_ENS_MIN_PAIRS            (SKD_ENS_BASE + 0x010u)
#define SKD_ENS_STATUS               (SKD_ENS_BASE + 0x018u)
#define SKD_ENS_WEIGHT_ERRORS        (SKD_ENS_BASE + 0x01Cu)
#define SKD_ENS_CHECK_SUM            (SKD_ENS_BASE + 0x020u)
#define SKD_ENS_PHASE_LO             (SKD_ENS_BASE + 0x024u)
#define SKD_ENS_PHASE_HI             (SKD_ENS_BASE + 0x028u)
#define SKD_ENS_DEFAULT_AVAR(j)      (SKD_ENS_BASE + 0x040u + 4u * (j))
#define SKD_ENS_DROPS(j)             (SKD_ENS_BASE + 0x060u + 4u * (j))
#define SKD_ENS_MEMBER(j)            (SKD_ENS_BASE + 0x100u + 32u * (j))

#define SKD_ENS_WEIGHT_ONE           0x40000000u

/* SERVO AND DAC */
#define SKD_SRV_CTRL                 (SKD_SRV_BASE + 0x000u)
#define SKD_SRV_LOOP                 (SKD_SRV_BASE + 0x004u)
#define SKD_SRV_EFC_GAIN             (SKD_SRV_BASE + 0x008u)
#define SKD_SRV_DAC_MIN              (SKD_SRV_BASE + 0x00Cu)
#define SKD_SRV_DAC_MAX              (SKD_SRV_BASE + 0x010u)
#define SKD_SRV_DAC_BASE             (SKD_SRV_BASE + 0x014u)
#define SKD_SRV_SLEW_BOUND_LOW       (SKD_SRV_BASE + 0x018u)
#define SKD_SRV_SLEW_BOUND_HIGH      (SKD_SRV_BASE + 0x01Cu)
#define SKD_SRV_ACQ_THRESHOLD        (SKD_SRV_BASE + 0x020u)
#define SKD_SRV_SPI_DIV              (SKD_SRV_BASE + 0x024u)
#define SKD_SRV_STATUS               (SKD_SRV_BASE + 0x030u)
#define SKD_SRV_DAC_CODE             (SKD_SRV_BASE + 0x034u)
#define SKD_SRV_RATE                 (SKD_SRV_BASE + 0x038u)
#define SKD_SRV_DAC_LIMIT_COUNT      (SKD_SRV_BASE + 0x03Cu)
#define SKD_SRV_DAC_UPDATE_COUNT     (SKD_SRV_BASE + 0x040u)
#define SKD_SRV_STEP_COUNT           (SKD_SRV_BASE + 0x044u)
#define SKD_SRV_SLEW_COUNT           (SKD_SRV_BASE + 0x048u)

#define SKD_SRV_LOOP_TC_LOG2(m)      ((m) & 0xFu)
#define SKD_SRV_LOOP_FIT_LOG2(f)     (((f) & 0xFu) << 8)

/* FIBER PORTS (port p at 0x100 p) */
#define SKD_TWT_PORT(p)              (SKD_TWT_BASE + 0x100u * (p))
#define SKD_TWT_CONTROL(p)           (SKD_TWT_PORT(p) + 0x000u)
#define SKD_TWT_STATUS(p)            (SKD_TWT_PORT(p) + 0x004u)
#define SKD_TWT_IRQ_STATUS(p)        (SKD_TWT_PORT(p) + 0x008u)
#define SKD_TWT_IRQ_ENABLE(p)        (SKD_TWT_PORT(p) + 0x00Cu)
#define SKD_TWT_PHASE(p)             (SKD_TWT_PORT(p) + 0x010u)
#define SKD_TWT_TX_DELAY(p)          (SKD_TWT_PORT(p) + 0x014u)
#define SKD_TWT_R(p)                 (SKD_TWT_PORT(p) + 0x018u)
#define SKD_TWT_GNSS_BIAS(p)         (SKD_TWT_PORT(p) + 0x01Cu)
#define SKD_TWT_A0_LO(p)             (SKD_TWT_PORT(p) + 0x020u)
#define SKD_TWT_A0_HI(p)             (SKD_TWT_PORT(p) + 0x024u)
#define SKD_TWT_WIN_BEFORE(p)        (SKD_TWT_PORT(p) + 0x028u)
#define SKD_TWT_WIN_AFTER(p)         (SKD_TWT_PORT(p) + 0x02Cu)
#define SKD_TWT_RTT_GATE(p)          (SKD_TWT_PORT(p) + 0x030u)
#define SKD_TWT_CAL_GATE(p)          (SKD_TWT_PORT(p) + 0x034u)
#define SKD_TWT_LINK_TIMEOUT(p)      (SKD_TWT_PORT(p) + 0x038u)
#define SKD_TWT_RESULT_TAG(p)        (SKD_TWT_PORT(p) + 0x040u)
#define SKD_TWT_THETA_LO(p)          (SKD_TWT_PORT(p) + 0x044u)
#define SKD_TWT_THETA_HI(p)          (SKD_TWT_PORT(p) + 0x048u)
#define SKD_TWT_D_MS_LO(p)           (SKD_TWT_PORT(p) + 0x04Cu)
#define SKD_TWT_D_MS_HI(p)           (SKD_TWT_PORT(p) + 0x050u)
#define SKD_TWT_RTT_LO(p)            (SKD_TWT_PORT(p) + 0x054u)
#define SKD_TWT_RTT_HI(p)            (SKD_TWT_PORT(p) + 0x058u)
#define SKD_TWT_A_LO(p)              (SKD_TWT_PORT(p) + 0x05Cu)
#define SKD_TWT_A_HI(p)              (SKD_TWT_PORT(p) + 0x060u)
#define SKD_TWT_TX_FRAMES(p)         (SKD_TWT_PORT(p) + 0x080u)
#define SKD_TWT_TX_SKIP(p)           (SKD_TWT_PORT(p) + 0x084u)
#define SKD_TWT_RX_FRAMES(p)         (SKD_TWT_PORT(p) + 0x088u)
#define SKD_TWT_RX_CRC(p)            (SKD_TWT_PORT(p) + 0x08Cu)
#define SKD_TWT_RX_LENGTH(p)         (SKD_TWT_PORT(p) + 0x090u)
#define SKD_TWT_RX_TYPE(p)           (SKD_TWT_PORT(p) + 0x094u)
#define SKD_TWT_RX_PHY(p)            (SKD_TWT_PORT(p) + 0x098u)
#define SKD_TWT_RX_RESTART(p)        (SKD_TWT_PORT(p) + 0x09Cu)
#define SKD_TWT_QUEUE_FULL(p)        (SKD_TWT_PORT(p) + 0x0A0u)
#define SKD_TWT_STALE(p)             (SKD_TWT_PORT(p) + 0x0A4u)
#define SKD_TWT_DUPLICATE(p)         (SKD_TWT_PORT(p) + 0x0A8u)
#define SKD_TWT_NO_MARK(p)           (SKD_TWT_PORT(p) + 0x0ACu)
#define SKD_TWT_MULTI_MARK(p)        (SKD_TWT_PORT(p) + 0x0B0u)
#define SKD_TWT_MARK_UNPAIR(p)       (SKD_TWT_PORT(p) + 0x0B4u)
#define SKD_TWT_STEPPED(p)           (SKD_TWT_PORT(p) + 0x0B8u)
#define SKD_TWT_OUTLIER(p)           (SKD_TWT_PORT(p) + 0x0BCu)
#define SKD_TWT_ACCEPTED(p)          (SKD_TWT_PORT(p) + 0x0C0u)
#define SKD_TWT_SAMPLES(p)           (SKD_TWT_PORT(p) + 0x0C4u)
#define SKD_TWT_CAL_REJECT(p)        (SKD_TWT_PORT(p) + 0x0C8u)

#define SKD_TWT_CONTROL_ENABLE       (1u << 0)
#define SKD_TWT_CONTROL_CAL          (1u << 1)
#define SKD_TWT_CONTROL_K(k)         (((k) & 0x1Fu) << 8)
#define SKD_TWT_STATUS_LINK_UP       (1u << 0)
#define SKD_TWT_STATUS_CALIBRATED    (1u << 1)
#define SKD_TWT_STATUS_SUM_PHASE     (1u << 2)
#define SKD_TWT_IRQ_LINK_UP          (1u << 0)
#define SKD_TWT_IRQ_LINK_DOWN        (1u << 1)
#define SKD_TWT_IRQ_CAL_DONE         (1u << 2)
#define SKD_TWT_IRQ_CAL_RESTART      (1u << 3)
#define SKD_TWT_RESULT_VALID         (1u << 16)
#define SKD_TWT_RESULT_SAT           (1u << 17)
#define SKD_TWT_RESULT_CAL           (1u << 18)

#endif
