#ifndef FG_DOA_REGS_H
#define FG_DOA_REGS_H

/* Register offsets */
#define FG_BUILD                0x000u
#define FG_CTRL                 0x004u
#define FG_STATUS               0x008u
#define FG_ERROR                0x00Cu
#define FG_IRQ_STATUS           0x010u
#define FG_IRQ_ENABLE           0x014u
#define FG_LATENCY              0x018u
#define FG_DESC_START_LO        0x020u
#define FG_DESC_START_HI        0x024u
#define FG_DESC_SNAPSHOTS       0x028u
#define FG_DESC_DECIM           0x02Cu
#define FG_DESC_RHO             0x030u
#define FG_DESC_MODE            0x034u
#define FG_DESC_ID              0x038u
#define FG_DESC_PUSH            0x03Cu
#define FG_PUSH_SEQ             0x040u
#define FG_LEVELS               0x044u
#define FG_TIME_LO              0x050u
#define FG_TIME_HI              0x054u
#define FG_PPS_TIME_LO          0x058u
#define FG_PPS_TIME_HI          0x05Cu
#define FG_PPS_ARM              0x060u
#define FG_AUTO_THRESH          0x070u
#define FG_NOISE_FLOOR          0x074u
#define FG_SIGNAL_FLOOR         0x078u
#define FG_DEAD_FLOOR           0x07Cu
#define FG_DEPTH_THRESH         0x080u
#define FG_COUNT_RULE           0x084u
#define FG_CFG_COMMIT           0x088u
#define FG_MERGE_SEP            0x08Cu
#define FG_RING_BASE_LO         0x090u
#define FG_RING_BASE_HI         0x094u
#define FG_RING_LOG2_SIZE       0x098u
#define FG_RING_HEAD            0x09Cu
#define FG_RING_TAIL            0x0A0u
#define FG_RING_ISSUE           0x0A4u
#define FG_DUMP_BASE_LO         0x0A8u
#define FG_DUMP_BASE_HI         0x0ACu
#define FG_DUMP_STRIDE          0x0B0u
#define FG_EXPORT_BASE_LO       0x0B4u
#define FG_EXPORT_BASE_HI       0x0B8u
#define FG_EXPORT_STRIDE        0x0BCu
#define FG_BUS_ERR_ADDR_LO      0x0C0u
#define FG_BUS_ERR_ADDR_HI      0x0C4u
#define FG_BUS_ERR_INFO         0x0C8u
#define FG_CNT_PUSH_REFUSED     0x0D0u
#define FG_CNT_LATE             0x0D4u
#define FG_CNT_OVERRUN          0x0D8u
#define FG_CNT_RATE_DROP        0x0DCu
#define FG_CNT_RECORDS          0x0E0u
#define FG_CNT_BUS_ERR          0x0E4u
#define FG_CNT_PROFILE          0x0E8u
#define FG_CNT_EXPORT_SKIP      0x0ECu
#define FG_POL_RATIO            0x0F0u
#define FG_POL_EL_MIN           0x0F4u
#define FG_COUPLE_STATUS        0x0F8u
#define FG_COUPLE_SEQ           0x0FCu

/* Grid profiles p = 0 to 3 */
#define FG_PROFILES             4u
#define FG_GRID_BASE(p)         (0x100u + 0x20u * (p))
#define FG_AZ_START(p)          (FG_GRID_BASE(p) + 0x00u)
#define FG_AZ_STEP(p)           (FG_GRID_BASE(p) + 0x04u)
#define FG_AZ_COUNT(p)          (FG_GRID_BASE(p) + 0x08u)
#define FG_EL_START(p)          (FG_GRID_BASE(p) + 0x0Cu)
#define FG_EL_STEP(p)           (FG_GRID_BASE(p) + 0x10u)
#define FG_EL_COUNT(p)          (FG_GRID_BASE(p) + 0x14u)
#define FG_FINE(p)              (FG_GRID_BASE(p) + 0x18u)
#define FG_MID(p)               (FG_GRID_BASE(p) + 0x1Cu)
#define FG_RECENTRE(p)          (0x180u + 4u * (p))

/* Pointing angles k < N/2, calibration n < N */
#define FG_ALPHA(k)             (0x200u + 4u * (k))
#define FG_CAL_RE(n)            (0x300u + 8u * (n))
#define FG_CAL_IM(n)            (0x304u + 8u * (n))

/* Coupling coefficients c_mn, m and n < N, pending set */
#define FG_COUPLE_BASE          0x800u
#define FG_COUPLE_RE(nb, m, n)  (FG_COUPLE_BASE + 8u * ((nb) * (m) + (n)))
#define FG_COUPLE_IM(nb, m, n)  (FG_COUPLE_RE(nb, m, n) + 4u)
#define FG_COUPLE_END(nb)       (FG_COUPLE_BASE + 8u * (nb) * (nb))   /* first unmapped */
#define FG_COUPLE_MASK          0x0003FFFFu
#define FG_COUPLE_FRAC          16
#define FG_COUPLE_UNITY         0x00010000u

/* BUILD */
#define FG_BUILD_N_SHIFT        0
#define FG_BUILD_N_MASK         0x000000FFu
#define FG_BUILD_M_MAX_SHIFT    8
#define FG_BUILD_M_MAX_MASK     0x00000F00u
#define FG_BUILD_MAGIC_SHIFT    16
#define FG_BUILD_MAGIC_MASK     0xFFFF0000u
#define FG_BUILD_MAGIC          0x4647u

/* CTRL */
#define FG_CTRL_RING_EN         0x00000001u

/* STATUS */
#define FG_STATUS_DWELL         0x00000001u
#define FG_STATUS_STAGE_A       0x00000002u
#define FG_STATUS_STAGE_B       0x00000004u
#define FG_STATUS_PPS_ARMED     0x00000008u
#define FG_STATUS_SET_PENDING   0x00000010u

/* ERROR, write one to clear */
#define FG_ERROR_PUSH_FULL      0x00000001u
#define FG_ERROR_PUSH_NO_SLOT   0x00000002u
#define FG_ERROR_PUSH_RANGE     0x00000004u
#define FG_ERROR_LATE           0x00000008u
#define FG_ERROR_OVERRUN        0x00000010u
#define FG_ERROR_BUS            0x00000020u
#define FG_ERROR_RATE           0x00000040u
#define FG_ERROR_PROFILE        0x00000080u

/* IRQ_STATUS and IRQ_ENABLE, status is write one to clear */
#define FG_IRQ_RECORD           0x00000001u
#define FG_IRQ_LATE             0x00000002u
#define FG_IRQ_OVERRUN          0x00000004u
#define FG_IRQ_BUS              0x00000008u
#define FG_IRQ_PUSH             0x00000010u
#define FG_IRQ_RATE             0x00000020u
#define FG_IRQ_PROFILE          0x00000040u
#define FG_IRQ_ALL              0x0000007Fu

/* Descriptor staging */
#define FG_DESC_SNAPSHOTS_MASK  0x0001FFFFu
#define FG_DESC_SNAPSHOTS_MIN   64u
#define FG_DESC_SNAPSHOTS_MAX   65536u
#define FG_DESC_DECIM_MASK      0x000001FFu
#define FG_DESC_DECIM_MAX       256u
#define FG_DESC_RHO_MASK        0x0000FFFFu
#define FG_DESC_RHO_FRAC        12
#define FG_DESC_MODE_PROFILE_SHIFT 0
#define FG_DESC_MODE_PROFILE_MASK  0x00000003u
#define FG_DESC_MODE_SOURCES_SHIFT 4
#define FG_DESC_MODE_SOURCES_MASK  0x00000070u
#define FG_DESC_MODE_SWEEPS_SHIFT  8
#define FG_DESC_MODE_SWEEPS_MASK   0x00000F00u
#define FG_DESC_MODE_DUMP          0x00010000u
#define FG_DESC_MODE_EXPORT        0x00020000u
#define FG_DESC_MODE_TRACK         0x00040000u
#define FG_DESC_ID_MASK         0x0000FFFFu

/* DESC_PUSH read */
#define FG_PUSH_RESP_MASK       0x00000007u
#define FG_PUSH_RESP_OK         0u
#define FG_PUSH_RESP_FULL       1u
#define FG_PUSH_RESP_NO_SLOT    2u
#define FG_PUSH_RESP_RANGE      3u
#define FG_PUSH_DONE            0x00000100u

/* LEVELS */
#define FG_LEVELS_QUEUED_SHIFT  0
#define FG_LEVELS_QUEUED_MASK   0x0000001Fu
#define FG_LEVELS_FREE_SHIFT    16
#define FG_LEVELS_FREE_MASK     0x003F0000u

/* PPS_ARM */
#define FG_PPS_ARM_ARM          0x00000001u
#define FG_PPS_ARM_DISARM       0x00000002u
#define FG_PPS_ARM_ARMED        0x00000001u

/* Configuration set */
#define FG_AUTO_THRESH_MASK     0x0000FFFFu
#define FG_AUTO_THRESH_FRAC     8
#define FG_DEAD_FLOOR_MASK      0x0000FFFFu
#define FG_COUNT_RULE_WIDE      0x00000001u
#define FG_MERGE_SEP_MASK       0x0000003Fu
#define FG_POL_RATIO_MASK       0x0000FFFFu
#define FG_POL_RATIO_FRAC       16
#define FG_POL_RATIO_RESET      0x4000u     /* 0.25 */
#define FG_POL_EL_MIN_MASK      0x0000FFFFu
#define FG_POL_EL_MIN_RESET     500u        /* 0.01 degree */

/* Spectrum code: P = 2^(E - 160) (1 + F 2^-24), code 0 is P = 0 */
#define FG_PCODE_EXP_SHIFT      24
#define FG_PCODE_EXP_MASK       0xFF000000u
#define FG_PCODE_FRAC_MASK      0x00FFFFFFu
#define FG_PCODE_BIAS           160u
#define FG_CFG_COMMIT_ARM       0x00000001u
#define FG_CFG_COMMIT_CANCEL    0x00000002u   /* alone; with ARM it arms */
#define FG_CFG_COMMIT_PENDING   0x00000001u

/* COUPLE_STATUS */
#define FG_COUPLE_STATUS_ARMED      0x00000001u
#define FG_COUPLE_STATUS_CLAIMED    0x00000002u   /* claimed set not yet loaded */
#define FG_COUPLE_STATUS_REFUSING   0x00000004u   /* coupling writes get SLVERR */
#define FG_COUPLE_STATUS_EVER       0x00000100u   /* a set has been claimed since reset */
#define FG_ANGLE_MASK           0x0000FFFFu
#define FG_AZ_COUNT_MASK        0x000003FFu
#define FG_EL_COUNT_MASK        0x0000007Fu
#define FG_EL_COUNT_MAX         64u
#define FG_WINDOW_STEP_SHIFT    0
#define FG_WINDOW_STEP_MASK     0x0000FFFFu
#define FG_WINDOW_SIZE_SHIFT    16
#define FG_WINDOW_SIZE_MASK     0x007F0000u
#define FG_RECENTRE_ALONG_SHIFT  0
#define FG_RECENTRE_ALONG_MASK   0x0000007Fu   /* 0 skips the re-centre pass */
#define FG_RECENTRE_ACROSS_SHIFT 16
#define FG_RECENTRE_ACROSS_MASK  0x007F0000u
#define FG_CAL_MASK             0x0003FFFFu
#define FG_CAL_FRAC             16
#define FG_FULL_CIRCLE          36000u

/* Ring and dump */
#define FG_RING_BASE_LO_MASK    0xFFFFFF00u
#define FG_RING_BASE_HI_MASK    0x000000FFu
#define FG_RING_LOG2_SIZE_MASK  0x0000001Fu
#define FG_RING_LOG2_SIZE_MAX   16u
#define FG_RING_SLOT_BYTES      256u
#define FG_DUMP_BASE_LO_MASK    0xFFFFF000u
#define FG_DUMP_BASE_HI_MASK    0x000000FFu
#define FG_DUMP_STRIDE_MASK     0xFFFFF000u
#define FG_EXPORT_BASE_LO_MASK  0xFFFFF000u
#define FG_EXPORT_BASE_HI_MASK  0x000000FFu
#define FG_EXPORT_STRIDE_MASK   0xFFFFF000u

/* BUS_ERR_INFO */
#define FG_BUS_ERR_ID_SHIFT     0
#define FG_BUS_ERR_ID_MASK      0x0000FFFFu
#define FG_BUS_ERR_RESP_SHIFT   16
#define FG_BUS_ERR_RESP_MASK    0x00030000u
#define FG_BUS_RESP_SLVERR      2u
#define FG_BUS_RESP_DECERR      3u

/* Record: B beats of 16 bytes, byte offsets from the ring slot */
#define FG_RECORD_BEAT_BYTES    16u
#define FG_RECORD_BEATS(n, m)   (3u + 2u * (((m) + 1u) / 2u) + ((n) + 3u) / 4u)
#define FG_REC_SEQ              0x00u   /* 32 bits */
#define FG_REC_DWELL_ID         0x04u   /* 16 bits */
#define FG_REC_FLAGS            0x06u   /* 16 bits */
#define FG_REC_COUNTS           0x08u   /* 64 bits, fields below */
#define FG_REC_SOURCES_SHIFT    0
#define FG_REC_SOURCES_MASK     0xFull
#define FG_REC_DIM_SHIFT        4
#define FG_REC_DIM_MASK         0xF0ull
#define FG_REC_EXPONENT_SHIFT   8
#define FG_REC_EXPONENT_MASK    0x3F00ull
#define FG_REC_SNAPSHOTS_SHIFT  16
#define FG_REC_SNAPSHOTS_MASK   0x1FFFF0000ull
#define FG_REC_DUMP_BEATS_SHIFT 48
#define FG_REC_DUMP_BEATS_MASK  0xFFFF000000000000ull
#define FG_REC_START_TIME       0x10u   /* 64 bits */
#define FG_REC_END_TIME         0x18u   /* 64 bits */
#define FG_REC_SOURCE(j)        (0x20u + 8u * (j))
#define FG_REC_SOURCE_AZ        0x0u    /* 16 bits, 0.01 degree */
#define FG_REC_SOURCE_EL        0x2u    /* 16 bits, 0.01 degree */
#define FG_REC_SOURCE_DEPTH     0x4u    /* 32 bits, spectrum code */
#define FG_REC_EIG(m, k)        (0x20u + 16u * (((m) + 1u) / 2u) + 4u * (k))
#define FG_REC_POL(n, m, j)     (0x20u + 16u * (((m) + 1u) / 2u) + 16u * (((n) + 3u) / 4u) + 8u * (j))
#define FG_REC_SEED_SEQ(n, m)   (FG_RECORD_BEAT_BYTES * (FG_RECORD_BEATS(n, m) - 1u))   /* 32 bits */

/* Polarization field of a source, 64 bits */
#define FG_POL_TILT_SHIFT       0
#define FG_POL_TILT_MASK        (0xFFFFull << FG_POL_TILT_SHIFT)   /* 0.01 degree, 0 to 17999 */
#define FG_POL_MARKS_SHIFT      16
#define FG_POL_MARK_RATIO       (0x1ull << FG_POL_MARKS_SHIFT)
#define FG_POL_MARK_SPREAD      (0x2ull << FG_POL_MARKS_SHIFT)
#define FG_POL_MARK_ELEVATION   (0x4ull << FG_POL_MARKS_SHIFT)
#define FG_POL_MARKS_MASK       (0x7ull << FG_POL_MARKS_SHIFT)
#define FG_POL_MU1_SHIFT        32
#define FG_POL_MU2_SHIFT        48
#define FG_POL_MU_MASK          0xFFFFull

/* Pencil eigenvalue code: 2^(E - 63) (1 + F 2^-10), code 0 is below 2^-62 */
#define FG_MU_EXP_SHIFT         10
#define FG_MU_EXP_MASK          0xFC00u
#define FG_MU_FRAC_MASK         0x03FFu
#define FG_MU_BIAS              63u

/* Record flags */
#define FG_FLAG_LATE            0x0001u
#define FG_FLAG_OVERRUN         0x0002u
#define FG_FLAG_GAP             0x0004u
#define FG_FLAG_OVERRANGE       0x0008u
#define FG_FLAG_TIME_LOAD       0x0010u
#define FG_FLAG_RATE            0x0020u
#define FG_FLAG_DEAD            0x0040u
#define FG_FLAG_ZERO            0x0080u
#define FG_FLAG_DUMP_CUT        0x0100u
#define FG_FLAG_DETG_LOW        0x0200u
#define FG_FLAG_NOISE_FORM      0x0400u
#define FG_FLAG_PROFILE         0x0800u
#define FG_FLAG_EXPORT_SKIP     0x1000u
#define FG_FLAG_EXPORT_ERROR    0x2000u
#define FG_FLAG_TRACK           0x4000u
#define FG_FLAG_SEEDS_EMPTY     0x8000u

/* Covariance export: X beats of 16 bytes, byte offsets from the export slot */
#define FG_EXPORT_BEAT_BYTES    16u
#define FG_EXPORT_ENTRIES(n)    ((n) * ((n) + 1u) / 2u)
#define FG_EXPORT_BEATS(n)      (2u + (FG_EXPORT_ENTRIES(n) + 1u) / 2u)
#define FG_EXP_SEQ              0x00u   /* 32 bits */
#define FG_EXP_DWELL_ID         0x04u   /* 16 bits */
#define FG_EXP_FLAGS            0x06u   /* 16 bits, gap to zero */
#define FG_EXP_FLAGS_MASK       (FG_FLAG_GAP | FG_FLAG_OVERRANGE | FG_FLAG_TIME_LOAD | \
                                 FG_FLAG_RATE | FG_FLAG_DEAD | FG_FLAG_ZERO)
#define FG_EXP_SCALE            0x08u   /* 64 bits, fields below */
#define FG_EXP_EXPONENT_SHIFT   8
#define FG_EXP_EXPONENT_MASK    (0x3Full << FG_EXP_EXPONENT_SHIFT)
#define FG_EXP_SNAPSHOTS_SHIFT  16
#define FG_EXP_SNAPSHOTS_MASK   (0x1FFFFull << FG_EXP_SNAPSHOTS_SHIFT)
#define FG_EXP_START_TIME       0x10u   /* 64 bits */
#define FG_EXP_END_TIME         0x18u   /* 64 bits */
#define FG_EXP_ENTRY(k)         (0x20u + 8u * (k))   /* 64 bits, sign-extended R_ij */

#endif
