/* =============================================================================
 * tk_irs_regs.h : register map and status record fields
 * ============================================================================= */
#ifndef TK_IRS_REGS_H
#define TK_IRS_REGS_H

/* -----------------------------------------------------------------------------
 * Register offsets
 * ----------------------------------------------------------------------------- */
#define TK_IRS_ID                       0x000u
#define TK_IRS_BUILD                    0x004u
#define TK_IRS_CTRL                     0x008u
#define TK_IRS_STATUS                   0x00Cu
#define TK_IRS_IRQ_STATUS               0x010u
#define TK_IRS_IRQ_ENABLE               0x014u
#define TK_IRS_STAGE_CFG                0x020u
#define TK_IRS_STAGE_DIM0               0x024u
#define TK_IRS_STAGE_DIM1               0x028u
#define TK_IRS_COMMIT                   0x02Cu
#define TK_IRS_HDR_CFG                  0x030u
#define TK_IRS_STAGE_TRIAL0             0x018u
#define TK_IRS_STAGE_TRIAL1             0x01Cu
#define TK_IRS_HDR_TRIAL0               0x034u
#define TK_IRS_HDR_TRIAL1               0x038u

#define TK_IRS_PROFILES                 16u
#define TK_IRS_PROF_BASE                0x100u
#define TK_IRS_PROF_STRIDE              0x010u
#define TK_IRS_PROF_CFG(p)              (TK_IRS_PROF_BASE + TK_IRS_PROF_STRIDE * (unsigned)(p))
#define TK_IRS_PROF_DIM0(p)             (TK_IRS_PROF_CFG(p) + 0x4u)
#define TK_IRS_PROF_DIM1(p)             (TK_IRS_PROF_CFG(p) + 0x8u)
#define TK_IRS_PROF_TRIAL_BASE          0x400u
#define TK_IRS_PROF_TRIAL0(p)           (TK_IRS_PROF_TRIAL_BASE + TK_IRS_PROF_STRIDE * (unsigned)(p))
#define TK_IRS_PROF_TRIAL1(p)           (TK_IRS_PROF_TRIAL0(p) + 0x4u)

/* Statistics */
#define TK_IRS_STATS_BASE               0x200u
#define TK_IRS_STATS_END                0x3FCu
#define TK_IRS_FRAMES_CLEAN             0x200u
#define TK_IRS_FRAMES_CORRECTED         0x204u
#define TK_IRS_FRAMES_FAILED            0x208u
#define TK_IRS_FRAMES_SHORT             0x20Cu
#define TK_IRS_FRAMES_LONG              0x210u
#define TK_IRS_FRAMES_PROFILE           0x214u
#define TK_IRS_SYMBOLS_CORRECTED        0x218u
#define TK_IRS_ERASURES                 0x21Cu
#define TK_IRS_ENC_FRAMES               0x220u
#define TK_IRS_ENC_LEN_ERR              0x224u
#define TK_IRS_FRAMES_HEADER            0x228u
#define TK_IRS_FRAMES_TRIAL             0x22Cu
#define TK_IRS_TRIALS_RUN               0x230u
#define TK_IRS_FAIL_CAUSE_FIRST         1u
#define TK_IRS_FAIL_CAUSE_LAST          11u
#define TK_IRS_FAIL_CAUSE(c)            (0x240u + 0x4u * (unsigned)(c))
#define TK_IRS_HIST_T_LAST              32u
#define TK_IRS_HIST_T(t)                (0x280u + 0x4u * (unsigned)(t))
#define TK_IRS_STATS_MAX                0xFFFFFFFFu

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */
#define TK_IRS_ID_VALUE                 0x54495253u
#define TK_IRS_VERSION_VALUE            0x0101u

/* -----------------------------------------------------------------------------
 * BUILD
 * ----------------------------------------------------------------------------- */
#define TK_IRS_BUILD_ENCODER_EN_SHIFT   0u
#define TK_IRS_BUILD_ENCODER_EN_MASK    0x00000001u
#define TK_IRS_BUILD_ERASURE_EN_SHIFT   1u
#define TK_IRS_BUILD_ERASURE_EN_MASK    0x00000002u
#define TK_IRS_BUILD_ENGINES_SHIFT      4u
#define TK_IRS_BUILD_ENGINES_MASK       0x000000F0u
#define TK_IRS_BUILD_FIELD_POLY_SHIFT   8u
#define TK_IRS_BUILD_FIELD_POLY_MASK    0x0000FF00u
#define TK_IRS_BUILD_VERSION_SHIFT      16u
#define TK_IRS_BUILD_VERSION_MASK       0xFFFF0000u

/* -----------------------------------------------------------------------------
 * CTRL, STATUS and COMMIT
 * ----------------------------------------------------------------------------- */
#define TK_IRS_CTRL_STATS_CLEAR_SHIFT   0u
#define TK_IRS_CTRL_STATS_CLEAR_MASK    0x00000001u

#define TK_IRS_STATUS_COMMIT_BUSY_SHIFT 0u
#define TK_IRS_STATUS_COMMIT_BUSY_MASK  0x00000001u
#define TK_IRS_STATUS_REFUSED_SHIFT     1u
#define TK_IRS_STATUS_REFUSED_MASK      0x00000002u
#define TK_IRS_STATUS_REASON_SHIFT      4u
#define TK_IRS_STATUS_REASON_MASK       0x000000F0u

#define TK_IRS_COMMIT_PROFILE_SHIFT     0u
#define TK_IRS_COMMIT_PROFILE_MASK      0x0000000Fu

/* Commit refusal reasons */
#define TK_IRS_REASON_NONE              0u
#define TK_IRS_REASON_ROWS              1u
#define TK_IRS_REASON_LENGTH            2u
#define TK_IRS_REASON_DIM               3u
#define TK_IRS_REASON_PARITY            4u
#define TK_IRS_REASON_CAP_SUM           5u
#define TK_IRS_REASON_CAP_MAX           6u
#define TK_IRS_REASON_POLICY            7u
#define TK_IRS_REASON_BUSY              8u
#define TK_IRS_REASON_TRIAL             9u

/* -----------------------------------------------------------------------------
 * IRQ_STATUS and IRQ_ENABLE
 * ----------------------------------------------------------------------------- */
#define TK_IRS_IRQ_DEC_FAIL_SHIFT       0u
#define TK_IRS_IRQ_DEC_FAIL_MASK        0x00000001u
#define TK_IRS_IRQ_LEN_ERR_SHIFT        1u
#define TK_IRS_IRQ_LEN_ERR_MASK         0x00000002u
#define TK_IRS_IRQ_PROF_ERR_SHIFT       2u
#define TK_IRS_IRQ_PROF_ERR_MASK        0x00000004u
#define TK_IRS_IRQ_REFUSED_SHIFT        3u
#define TK_IRS_IRQ_REFUSED_MASK         0x00000008u
#define TK_IRS_IRQ_ENC_LEN_ERR_SHIFT    4u
#define TK_IRS_IRQ_ENC_LEN_ERR_MASK     0x00000010u
#define TK_IRS_IRQ_SATURATED_SHIFT      5u
#define TK_IRS_IRQ_SATURATED_MASK       0x00000020u
#define TK_IRS_IRQ_HDR_ERR_SHIFT        6u
#define TK_IRS_IRQ_HDR_ERR_MASK         0x00000040u
#define TK_IRS_IRQ_ALL_MASK             0x0000007Fu

/* -----------------------------------------------------------------------------
 * STAGE_CFG and PROF_CFG
 * ----------------------------------------------------------------------------- */
#define TK_IRS_CFG_ROWS_SHIFT           0u
#define TK_IRS_CFG_ROWS_MASK            0x0000000Fu
#define TK_IRS_CFG_LENGTH_SHIFT         8u
#define TK_IRS_CFG_LENGTH_MASK          0x0000FF00u
#define TK_IRS_CFG_CAP_SHIFT            16u
#define TK_IRS_CFG_CAP_MASK             0x003F0000u
#define TK_IRS_CFG_ERASURE_EN_SHIFT     24u
#define TK_IRS_CFG_ERASURE_EN_MASK      0x01000000u
#define TK_IRS_CFG_POLICY_SHIFT         25u
#define TK_IRS_CFG_POLICY_MASK          0x06000000u
#define TK_IRS_CFG_VALID_SHIFT          31u
#define TK_IRS_CFG_VALID_MASK           0x80000000u

#define TK_IRS_POLICY_RAW               0u
#define TK_IRS_POLICY_MARKED            1u
#define TK_IRS_POLICY_DROP              2u

/* -----------------------------------------------------------------------------
 * HDR_CFG
 * ----------------------------------------------------------------------------- */
#define TK_IRS_HDR_ENABLE_SHIFT         0u
#define TK_IRS_HDR_ENABLE_MASK          0x00000001u
#define TK_IRS_HDR_CAP_SHIFT            16u
#define TK_IRS_HDR_CAP_MASK             0x003F0000u
#define TK_IRS_HDR_ERASURE_EN_SHIFT     24u
#define TK_IRS_HDR_ERASURE_EN_MASK      0x01000000u
#define TK_IRS_HDR_POLICY_SHIFT         25u
#define TK_IRS_HDR_POLICY_MASK          0x06000000u

/* K of row r: DIM register r / 4, byte r % 4 */
#define TK_IRS_DIM_ROWS_PER_REG         4u
#define TK_IRS_STAGE_DIM(r)             (TK_IRS_STAGE_DIM0 + 0x4u * ((unsigned)(r) / 4u))
#define TK_IRS_PROF_DIM(p, r)           (TK_IRS_PROF_DIM0(p) + 0x4u * ((unsigned)(r) / 4u))
#define TK_IRS_DIM_SHIFT(r)             (8u * ((unsigned)(r) % 4u))
#define TK_IRS_DIM_MASK(r)              (0xFFu << TK_IRS_DIM_SHIFT(r))

/* TRIAL0 and TRIAL1, staged, committed and header words. Trial k is 1 to 3. */
#define TK_IRS_TRIAL0_TRIALS_SHIFT      0u
#define TK_IRS_TRIAL0_TRIALS_MASK       0x00000003u
#define TK_IRS_TRIAL0_E_SHIFT(k)        (8u * (unsigned)(k))
#define TK_IRS_TRIAL0_E_MASK(k)         (0x3Fu << TK_IRS_TRIAL0_E_SHIFT(k))
#define TK_IRS_TRIAL1_C_SHIFT(k)        (8u * ((unsigned)(k) - 1u))
#define TK_IRS_TRIAL1_C_MASK(k)         (0x3Fu << TK_IRS_TRIAL1_C_SHIFT(k))

/* -----------------------------------------------------------------------------
 * Status record, 64 bits
 * ----------------------------------------------------------------------------- */
#define TK_IRS_STS_SEQ_SHIFT            0u
#define TK_IRS_STS_SEQ_MASK             0x000000000000FFFFull
#define TK_IRS_STS_PROFILE_SHIFT        16u
#define TK_IRS_STS_PROFILE_MASK         0x00000000000F0000ull
#define TK_IRS_STS_OUTCOME_SHIFT        20u
#define TK_IRS_STS_OUTCOME_MASK         0x0000000000700000ull
#define TK_IRS_STS_HEADER_SHIFT         23u
#define TK_IRS_STS_HEADER_MASK          0x0000000000800000ull
#define TK_IRS_STS_CAUSE_SHIFT          24u
#define TK_IRS_STS_CAUSE_MASK           0x000000000F000000ull
#define TK_IRS_STS_T_SHIFT              28u
#define TK_IRS_STS_T_MASK               0x00000003F0000000ull
#define TK_IRS_STS_ERASURES_SHIFT       36u
#define TK_IRS_STS_ERASURES_MASK        0x00001FF000000000ull
#define TK_IRS_STS_CORRECTED_SHIFT      48u
#define TK_IRS_STS_CORRECTED_MASK       0x01FF000000000000ull
#define TK_IRS_STS_HDR_FIXED_SHIFT      57u
#define TK_IRS_STS_HDR_FIXED_MASK       0x1E00000000000000ull
#define TK_IRS_STS_TRIAL_SHIFT          61u
#define TK_IRS_STS_TRIAL_MASK           0x6000000000000000ull
#define TK_IRS_STS_RESERVED_MASK        0x8000E00C00000000ull

#define TK_IRS_STS_FIELD(rec, name) \
  ((unsigned)(((rec) & TK_IRS_STS_##name##_MASK) >> TK_IRS_STS_##name##_SHIFT))

/* Outcomes */
#define TK_IRS_OUTCOME_CLEAN            0u
#define TK_IRS_OUTCOME_CORRECTED        1u
#define TK_IRS_OUTCOME_FAILED           2u
#define TK_IRS_OUTCOME_SHORT            3u
#define TK_IRS_OUTCOME_LONG             4u
#define TK_IRS_OUTCOME_PROFILE          5u
#define TK_IRS_OUTCOME_HEADER           6u

/* Failure causes */
#define TK_IRS_CAUSE_NONE               0u
#define TK_IRS_CAUSE_CAPACITY           1u
#define TK_IRS_CAUSE_RADIUS             2u
#define TK_IRS_CAUSE_EQUATIONS          3u
#define TK_IRS_CAUSE_DEGREE             4u
#define TK_IRS_CAUSE_BEYOND             5u
#define TK_IRS_CAUSE_ROOTS              6u
#define TK_IRS_CAUSE_ERRATA             7u
#define TK_IRS_CAUSE_ZERO               8u
#define TK_IRS_CAUSE_OVERFLOW           9u
#define TK_IRS_CAUSE_AMBIGUOUS          10u
#define TK_IRS_CAUSE_CONSISTENT         11u

/* Header check causes, outcome header only */
#define TK_IRS_HDR_CAUSE_LENGTH         2u
#define TK_IRS_HDR_CAUSE_DIM            3u
#define TK_IRS_HDR_CAUSE_POLICY         7u
#define TK_IRS_HDR_CAUSE_HEADER         12u
#define TK_IRS_HDR_CAUSE_SPARE          13u

/* T of a frame that failed on capacity */
#define TK_IRS_T_CAPACITY               33u

/* -----------------------------------------------------------------------------
 * Stream sideband
 * ----------------------------------------------------------------------------- */
#define TK_IRS_DEC_IN_ERASE_MASK        0x0FFFFu
#define TK_IRS_DEC_IN_PROFILE_SHIFT     16u
#define TK_IRS_DEC_IN_PROFILE_MASK      0xF0000u
#define TK_IRS_DEC_IN_HEADER_SHIFT      20u
#define TK_IRS_DEC_IN_HEADER_MASK       0x100000u
#define TK_IRS_DEC_IN_REL_SHIFT         21u
#define TK_IRS_DEC_IN_REL_W             3u
#define TK_IRS_DEC_OUT_ERASE_MASK       0x0FFFFu
#define TK_IRS_DEC_OUT_MARK_SHIFT       16u
#define TK_IRS_DEC_OUT_MARK_MASK        0x10000u
#define TK_IRS_DEC_OUT_HEADER_SHIFT     17u
#define TK_IRS_DEC_OUT_HEADER_MASK      0x20000u
#define TK_IRS_ENC_IN_PROFILE_MASK      0x0000Fu
#define TK_IRS_ENC_IN_HEADER_SHIFT      4u
#define TK_IRS_ENC_IN_HEADER_MASK       0x00010u
#define TK_IRS_ENC_OUT_ERASE_MASK       0x0FFFFu
#define TK_IRS_ENC_OUT_PROFILE_SHIFT    16u
#define TK_IRS_ENC_OUT_PROFILE_MASK     0xF0000u
#define TK_IRS_ENC_OUT_HEADER_SHIFT     20u
#define TK_IRS_ENC_OUT_HEADER_MASK      0x100000u
#define TK_IRS_ENC_OUT_REL_SHIFT        21u

#endif /* TK_IRS_REGS_H */
