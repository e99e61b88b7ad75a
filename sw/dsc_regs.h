#ifndef DSC_REGS_H
#define DSC_REGS_H

/* CONTROL AND STATUS */
#define DSC_ID                              0x0000u
#define DSC_ID_VALUE                        0x44534331u

#define DSC_PARAM0                          0x0004u
#define DSC_PARAM0_ONUS_SHIFT               0
#define DSC_PARAM0_ONUS_MASK                0x0000FFFFu
#define DSC_PARAM0_ALLOCS_SHIFT             16
#define DSC_PARAM0_ALLOCS_MASK              0xFFFF0000u

#define DSC_PARAM1                          0x0008u
#define DSC_PARAM1_FH_ALLOCS_SHIFT          0
#define DSC_PARAM1_FH_ALLOCS_MASK           0x000000FFu
#define DSC_PARAM1_MAX_SPLITS_SHIFT         8
#define DSC_PARAM1_MAX_SPLITS_MASK          0x0000FF00u
#define DSC_PARAM1_LOOKAHEAD_SHIFT          16
#define DSC_PARAM1_LOOKAHEAD_MASK           0x00FF0000u
#define DSC_PARAM1_OUTCOME_FRAMES_SHIFT     24
#define DSC_PARAM1_OUTCOME_FRAMES_MASK      0xFF000000u

#define DSC_PARAM2                          0x000Cu
#define DSC_PARAM2_MAX_RECORDS_SHIFT        0
#define DSC_PARAM2_MAX_RECORDS_MASK         0x0000FFFFu
#define DSC_PARAM2_REPORT_DEPTH_SHIFT       16
#define DSC_PARAM2_REPORT_DEPTH_MASK        0xFFFF0000u

#define DSC_CTRL                            0x0010u
#define DSC_CTRL_ENABLE_SHIFT               0
#define DSC_CTRL_ENABLE_MASK                0x00000001u
#define DSC_CTRL_CLEAR_COUNTERS_SHIFT       1
#define DSC_CTRL_CLEAR_COUNTERS_MASK        0x00000002u

#define DSC_STATUS                          0x0014u
#define DSC_STATUS_INIT_DONE_SHIFT          0
#define DSC_STATUS_INIT_DONE_MASK           0x00000001u
#define DSC_STATUS_RUNNING_SHIFT            1
#define DSC_STATUS_RUNNING_MASK             0x00000002u
#define DSC_STATUS_BUILD_BUSY_SHIFT         2
#define DSC_STATUS_BUILD_BUSY_MASK          0x00000004u

#define DSC_COMMIT                          0x0018u
#define DSC_COMMIT_FRAME_SHIFT              0
#define DSC_COMMIT_FRAME_MASK               0xFFFFFFFFu

#define DSC_COMMIT_STATUS                   0x001Cu
#define DSC_COMMIT_STATUS_PENDING_SHIFT     0
#define DSC_COMMIT_STATUS_PENDING_MASK      0x00000001u
#define DSC_COMMIT_STATUS_REFUSED_SHIFT     1
#define DSC_COMMIT_STATUS_REFUSED_MASK      0x00000002u
#define DSC_COMMIT_STATUS_PASSED_SHIFT      8
#define DSC_COMMIT_STATUS_PASSED_MASK       0x00000100u
#define DSC_COMMIT_STATUS_RATIO_SHIFT       9
#define DSC_COMMIT_STATUS_RATIO_MASK        0x00000200u
#define DSC_COMMIT_STATUS_FRAME_SHIFT       10
#define DSC_COMMIT_STATUS_FRAME_MASK        0x00000400u
#define DSC_COMMIT_STATUS_FRONTHAUL_SHIFT   11
#define DSC_COMMIT_STATUS_FRONTHAUL_MASK    0x00000800u
#define DSC_COMMIT_STATUS_ONU_SHIFT         12
#define DSC_COMMIT_STATUS_ONU_MASK          0x00001000u
#define DSC_COMMIT_STATUS_QUIET_SHIFT       13
#define DSC_COMMIT_STATUS_QUIET_MASK        0x00002000u
#define DSC_COMMIT_STATUS_SCALAR_SHIFT      14
#define DSC_COMMIT_STATUS_SCALAR_MASK       0x00004000u
#define DSC_COMMIT_STATUS_TUNING_SHIFT      15
#define DSC_COMMIT_STATUS_TUNING_MASK       0x00008000u
#define DSC_COMMIT_STATUS_EPOCH_SHIFT       16
#define DSC_COMMIT_STATUS_EPOCH_MASK        0xFFFF0000u

#define DSC_CURRENT_FRAME                   0x0020u
#define DSC_TOD_OFFSET                      0x0024u
#define DSC_TOD_THRESHOLD                   0x0028u

#define DSC_BUILD_CYCLES                    0x002Cu
#define DSC_BUILD_CYCLES_LAST_SHIFT         0
#define DSC_BUILD_CYCLES_LAST_MASK          0x0000FFFFu
#define DSC_BUILD_CYCLES_MAX_SHIFT          16
#define DSC_BUILD_CYCLES_MAX_MASK           0xFFFF0000u

#define DSC_PARAM3                          0x0038u
#define DSC_PARAM3_WAVELENGTHS_SHIFT        0
#define DSC_PARAM3_WAVELENGTHS_MASK         0x000000FFu

/* IRQ_STATUS and IRQ_ENABLE share the bit layout */
#define DSC_IRQ_STATUS                      0x0030u
#define DSC_IRQ_ENABLE                      0x0034u
#define DSC_IRQ_ADV_DROP_SHIFT              0
#define DSC_IRQ_ADV_DROP_MASK               0x00000001u
#define DSC_IRQ_ADV_LATE_SHIFT              1
#define DSC_IRQ_ADV_LATE_MASK               0x00000002u
#define DSC_IRQ_STS_DROP_SHIFT              2
#define DSC_IRQ_STS_DROP_MASK               0x00000004u
#define DSC_IRQ_COLLISION_SHIFT             3
#define DSC_IRQ_COLLISION_MASK              0x00000008u
#define DSC_IRQ_DEADLINE_MISS_SHIFT         4
#define DSC_IRQ_DEADLINE_MISS_MASK          0x00000010u
#define DSC_IRQ_RECORD_CAP_SHIFT            5
#define DSC_IRQ_RECORD_CAP_MASK             0x00000020u
#define DSC_IRQ_COMMIT_REFUSED_SHIFT        6
#define DSC_IRQ_COMMIT_REFUSED_MASK         0x00000040u
#define DSC_IRQ_RESYNC_SHIFT                7
#define DSC_IRQ_RESYNC_MASK                 0x00000080u
#define DSC_IRQ_TOD_ALARM_SHIFT             8
#define DSC_IRQ_TOD_ALARM_MASK              0x00000100u
#define DSC_IRQ_COMMIT_DONE_SHIFT           9
#define DSC_IRQ_COMMIT_DONE_MASK            0x00000200u
#define DSC_IRQ_STROBE_EARLY_SHIFT          10
#define DSC_IRQ_STROBE_EARLY_MASK           0x00000400u
#define DSC_IRQ_IDLE_DROP_SHIFT             11
#define DSC_IRQ_IDLE_DROP_MASK              0x00000800u
#define DSC_IRQ_BLACKOUT_DROP_SHIFT         12
#define DSC_IRQ_BLACKOUT_DROP_MASK          0x00001000u
#define DSC_IRQ_SWITCH_SHIFT                13
#define DSC_IRQ_SWITCH_MASK                 0x00002000u

/* PROTECTION SWITCHING, not shadowed */
#define DSC_PROTECT_CTRL                    0x0070u
#define DSC_PROTECT_CTRL_AUTO_ENABLE_SHIFT  0
#define DSC_PROTECT_CTRL_AUTO_ENABLE_MASK   0x00000001u
#define DSC_PROTECT_CTRL_HOLD_OFF_SHIFT     8
#define DSC_PROTECT_CTRL_HOLD_OFF_MASK      0x0000FF00u

#define DSC_FORCE_FRAME                     0x0074u

#define DSC_FORCE                           0x0078u
#define DSC_FORCE_PORT_SHIFT                0
#define DSC_FORCE_PORT_MASK                 0x00000001u

#define DSC_PROTECT_STATUS                  0x007Cu
#define DSC_PROTECT_STATUS_ACTIVE_PORT_SHIFT    0
#define DSC_PROTECT_STATUS_ACTIVE_PORT_MASK     0x00000001u
#define DSC_PROTECT_STATUS_FORCE_PENDING_SHIFT  1
#define DSC_PROTECT_STATUS_FORCE_PENDING_MASK   0x00000002u
#define DSC_PROTECT_STATUS_FORCE_PORT_SHIFT     2
#define DSC_PROTECT_STATUS_FORCE_PORT_MASK      0x00000004u
#define DSC_PROTECT_STATUS_FORCE_REFUSED_SHIFT  3
#define DSC_PROTECT_STATUS_FORCE_REFUSED_MASK   0x00000008u
#define DSC_PROTECT_STATUS_FAULT_SHIFT          4
#define DSC_PROTECT_STATUS_FAULT_MASK           0x00000030u
#define DSC_PROTECT_STATUS_LAST_CAUSE_SHIFT     8
#define DSC_PROTECT_STATUS_LAST_CAUSE_MASK      0x00000300u
#define DSC_LAST_CAUSE_NONE                 0
#define DSC_LAST_CAUSE_AUTOMATIC            1
#define DSC_LAST_CAUSE_FORCED               2
#define DSC_LAST_CAUSE_BOTH                 3

#define DSC_SWITCH_FRAME                    0x0080u

/* SCALARS */
#define DSC_FRAME_LENGTH                    0x0040u
#define DSC_FRAME_LENGTH_FL_SHIFT           0
#define DSC_FRAME_LENGTH_FL_MASK            0x0000FFFFu

#define DSC_RATIO_NUM                       0x0044u
#define DSC_RATIO_NUM_NUM_SHIFT             0
#define DSC_RATIO_NUM_NUM_MASK              0x00FFFFFFu

#define DSC_RATIO_DEN                       0x0048u
#define DSC_RATIO_DEN_DEN_SHIFT             0
#define DSC_RATIO_DEN_DEN_MASK              0x00FFFFFFu

#define DSC_ANCHOR_TICK_LO                  0x004Cu
#define DSC_ANCHOR_TICK_HI                  0x0050u
#define DSC_ANCHOR_FRAME                    0x0054u

#define DSC_MIN_GRANT                       0x0058u
#define DSC_MIN_GRANT_WORDS_SHIFT           0
#define DSC_MIN_GRANT_WORDS_MASK            0x0000FFFFu

#define DSC_POLL                            0x005Cu
#define DSC_POLL_WORDS_SHIFT                0
#define DSC_POLL_WORDS_MASK                 0x0000FFFFu
#define DSC_POLL_INTERVAL_SHIFT             16
#define DSC_POLL_INTERVAL_MASK              0xFFFF0000u

#define DSC_WAIT_BIN                        0x0060u
#define DSC_WAIT_BIN_WORDS_SHIFT            0
#define DSC_WAIT_BIN_WORDS_MASK             0x0000FFFFu

/* ERROR COUNTERS */
#define DSC_ERROR_COUNTER_BASE              0x0100u
#define DSC_ERROR_COUNTER_STRIDE            4u
#define DSC_ERROR_COUNTER(k)                (DSC_ERROR_COUNTER_BASE + DSC_ERROR_COUNTER_STRIDE * (k))

#define DSC_CNT_ADV_MALFORMED               0
#define DSC_CNT_ADV_UNKNOWN                 1
#define DSC_CNT_ADV_ONU_MISMATCH            2
#define DSC_CNT_ADV_ONU_INACTIVE            3
#define DSC_CNT_ADV_OUT_OF_WINDOW           4
#define DSC_CNT_ADV_LATE                    5
#define DSC_CNT_ADV_BANK_FULL               6
#define DSC_CNT_STS_MALFORMED               7
#define DSC_CNT_STS_UNKNOWN                 8
#define DSC_CNT_STS_STALE                   9
#define DSC_CNT_OUT_DUPLICATE               10
#define DSC_CNT_OUT_STALE                   11
#define DSC_CNT_OUT_UNKNOWN                 12
#define DSC_CNT_OUT_TIMEOUT                 13
#define DSC_CNT_COLLISION                   14
#define DSC_CNT_DEADLINE_MISS               15
#define DSC_CNT_RECORD_CAP                  16
#define DSC_CNT_COMMIT_REFUSED              17
#define DSC_CNT_RESYNC                      18
#define DSC_CNT_TOD_ALARM                   19
#define DSC_CNT_IDLE_DROP                   20
#define DSC_CNT_STROBE_EARLY                21
#define DSC_CNT_FLUSHED_REPORTS             22
#define DSC_CNT_BLACKOUT_DROP               23
#define DSC_CNT_STS_WRONG_PORT              24
#define DSC_CNT_SWITCH                      25
#define DSC_CNT_COUNT                       26

/* FRONTHAUL TABLE, entries 0 to FH_ALLOCS - 1 */
#define DSC_FH_BASE                         0x0400u
#define DSC_FH_STRIDE                       16u
#define DSC_FH_ENTRY(i)                     (DSC_FH_BASE + DSC_FH_STRIDE * (i))

#define DSC_FH_ALLOC_OFFSET                 0x0u
#define DSC_FH_ALLOC_ID_SHIFT               0
#define DSC_FH_ALLOC_ID_MASK                0x00003FFFu
#define DSC_FH_ONU_SHIFT                    16
#define DSC_FH_ONU_MASK                     0x00FF0000u
#define DSC_FH_ENABLE_SHIFT                 31
#define DSC_FH_ENABLE_MASK                  0x80000000u

#define DSC_FH_SLOT_OFFSET                  0x4u
#define DSC_FH_PHASE_SHIFT                  0
#define DSC_FH_PHASE_MASK                   0x0000FFFFu
#define DSC_FH_SPACING_SHIFT                16
#define DSC_FH_SPACING_MASK                 0xFFFF0000u

#define DSC_FH_GRANT_OFFSET                 0x8u
#define DSC_FH_SPLITS_SHIFT                 0
#define DSC_FH_SPLITS_MASK                  0x0000001Fu
#define DSC_FH_PROFILE_SHIFT                8
#define DSC_FH_PROFILE_MASK                 0x00000300u
#define DSC_FH_FIXED_WORDS_SHIFT            16
#define DSC_FH_FIXED_WORDS_MASK             0xFFFF0000u

#define DSC_FH_REGRANT_OFFSET               0xCu
#define DSC_FH_REGRANT_BOUND_SHIFT          0
#define DSC_FH_REGRANT_BOUND_MASK           0x00FFFFFFu

/* ONU TABLE, entries 0 to ONUS - 1 */
#define DSC_ONU_BASE                        0x0800u
#define DSC_ONU_STRIDE                      4u
#define DSC_ONU_ENTRY(o)                    (DSC_ONU_BASE + DSC_ONU_STRIDE * (o))
#define DSC_ONU_EQD0_SHIFT                  0
#define DSC_ONU_EQD0_MASK                   0x0000FFFFu
#define DSC_ONU_WAVELENGTH_SHIFT            16
#define DSC_ONU_WAVELENGTH_MASK             0x00030000u
#define DSC_ONU_RANGED0_SHIFT               29
#define DSC_ONU_RANGED0_MASK                0x20000000u
#define DSC_ONU_RANGED1_SHIFT               30
#define DSC_ONU_RANGED1_MASK                0x40000000u
#define DSC_ONU_ACTIVE_SHIFT                31
#define DSC_ONU_ACTIVE_MASK                 0x80000000u

/* BURST PROFILES */
#define DSC_PROFILES                        4
#define DSC_PROFILE_BASE                    0x0A00u
#define DSC_PROFILE_STRIDE                  4u
#define DSC_PROFILE_ENTRY(p)                (DSC_PROFILE_BASE + DSC_PROFILE_STRIDE * (p))
#define DSC_PROFILE_GUARD_SHIFT             0
#define DSC_PROFILE_GUARD_MASK              0x000000FFu
#define DSC_PROFILE_PREAMBLE_SHIFT          8
#define DSC_PROFILE_PREAMBLE_MASK           0x0000FF00u
#define DSC_PROFILE_DELIMITER_SHIFT         16
#define DSC_PROFILE_DELIMITER_MASK          0x00FF0000u

/* QUIET WINDOWS */
#define DSC_QUIET_WINDOWS                   4
#define DSC_QUIET_BASE                      0x0A40u
#define DSC_QUIET_STRIDE                    8u
#define DSC_QUIET_ENTRY(q)                  (DSC_QUIET_BASE + DSC_QUIET_STRIDE * (q))

#define DSC_QUIET_SPAN_OFFSET               0x0u
#define DSC_QUIET_START_SHIFT               0
#define DSC_QUIET_START_MASK                0x0000FFFFu
#define DSC_QUIET_LENGTH_SHIFT              16
#define DSC_QUIET_LENGTH_MASK               0xFFFF0000u

#define DSC_QUIET_ALLOC_OFFSET              0x4u
#define DSC_QUIET_ALLOC_ID_SHIFT            0
#define DSC_QUIET_ALLOC_ID_MASK             0x00003FFFu
#define DSC_QUIET_WAVELENGTH_SHIFT          16
#define DSC_QUIET_WAVELENGTH_MASK           0x00030000u
#define DSC_QUIET_ENABLE_SHIFT              31
#define DSC_QUIET_ENABLE_MASK               0x80000000u

/* LEDGER, read only, entries 0 to FH_ALLOCS - 1 */
#define DSC_LEDGER_BASE                     0x0C00u
#define DSC_LEDGER_STRIDE                   16u
#define DSC_LEDGER_ENTRY(i)                 (DSC_LEDGER_BASE + DSC_LEDGER_STRIDE * (i))
#define DSC_LEDGER_REPORTED_OFFSET          0x0u
#define DSC_LEDGER_DELIVERED_OFFSET         0x4u
#define DSC_LEDGER_FLUSHED_OFFSET           0x8u
#define DSC_LEDGER_OUTSTANDING_OFFSET       0xCu

/* WAIT HISTOGRAM, read only */
#define DSC_HISTOGRAM_BINS                  16
#define DSC_HISTOGRAM_BASE                  0x0E00u
#define DSC_HISTOGRAM_STRIDE                4u
#define DSC_HISTOGRAM_BIN(b)                (DSC_HISTOGRAM_BASE + DSC_HISTOGRAM_STRIDE * (b))

/* ONU TUNING TABLE, entries 0 to ONUS - 1 */
#define DSC_TUNE_BASE                       0x1000u
#define DSC_TUNE_STRIDE                     4u
#define DSC_TUNE_ENTRY(o)                   (DSC_TUNE_BASE + DSC_TUNE_STRIDE * (o))
#define DSC_TUNE_WORDS_SHIFT                0
#define DSC_TUNE_WORDS_MASK                 0x0000FFFFu

/* ONU PORT 1 TABLE, entries 0 to ONUS - 1 */
#define DSC_PORT1_BASE                      0x1400u
#define DSC_PORT1_STRIDE                    4u
#define DSC_PORT1_ENTRY(o)                  (DSC_PORT1_BASE + DSC_PORT1_STRIDE * (o))
#define DSC_PORT1_EQD1_SHIFT                0
#define DSC_PORT1_EQD1_MASK                 0x0000FFFFu

/* LOAD REPORT, read only, wavelengths 0 to WAVELENGTHS - 1 */
#define DSC_LOAD_BASE                       0x1200u
#define DSC_LOAD_STRIDE                     16u
#define DSC_LOAD_ENTRY(w)                   (DSC_LOAD_BASE + DSC_LOAD_STRIDE * (w))
#define DSC_LOAD_PINNED_WORDS_OFFSET        0x0u
#define DSC_LOAD_BE_WORDS_OFFSET            0x4u
#define DSC_LOAD_IDLE_WORDS_OFFSET          0x8u
#define DSC_LOAD_UNSERVED_WORDS_OFFSET      0xCu
#define DSC_LOAD_FRAME                      0x1240u

/* ALLOC-ID TABLE, entries 0 to ALLOCS - 1 */
#define DSC_ALLOC_BASE                      0x2000u
#define DSC_ALLOC_STRIDE                    16u
#define DSC_ALLOC_ENTRY(a)                  (DSC_ALLOC_BASE + DSC_ALLOC_STRIDE * (a))

#define DSC_ALLOC_ID_OFFSET                 0x0u
#define DSC_ALLOC_ALLOC_ID_SHIFT            0
#define DSC_ALLOC_ALLOC_ID_MASK             0x00003FFFu
#define DSC_ALLOC_ONU_SHIFT                 16
#define DSC_ALLOC_ONU_MASK                  0x00FF0000u
#define DSC_ALLOC_CLASS_SHIFT               24
#define DSC_ALLOC_CLASS_MASK                0x03000000u
#define DSC_ALLOC_PROFILE_SHIFT             26
#define DSC_ALLOC_PROFILE_MASK              0x0C000000u
#define DSC_ALLOC_ENABLE_SHIFT              31
#define DSC_ALLOC_ENABLE_MASK               0x80000000u

#define DSC_ALLOC_WORDS_OFFSET              0x4u
#define DSC_ALLOC_ASSURED_SHIFT             0
#define DSC_ALLOC_ASSURED_MASK              0x0000FFFFu
#define DSC_ALLOC_MAXIMUM_SHIFT             16
#define DSC_ALLOC_MAXIMUM_MASK              0xFFFF0000u

#define DSC_ALLOC_WEIGHT_OFFSET             0x8u
#define DSC_ALLOC_WEIGHT_SHIFT              0
#define DSC_ALLOC_WEIGHT_MASK               0x000000FFu

/* STATISTICS, read only, 48-bit counters as low and high words */
#define DSC_STATS_BASE                      0x8000u
#define DSC_STATS_STRIDE                    32u
#define DSC_STATS_ENTRY(a)                  (DSC_STATS_BASE + DSC_STATS_STRIDE * (a))
#define DSC_STATS_GRANTED_LO_OFFSET         0x00u
#define DSC_STATS_GRANTED_HI_OFFSET         0x04u
#define DSC_STATS_USED_LO_OFFSET            0x08u
#define DSC_STATS_USED_HI_OFFSET            0x0Cu
#define DSC_STATS_UNUSED_LO_OFFSET          0x10u
#define DSC_STATS_UNUSED_HI_OFFSET          0x14u
#define DSC_STATS_HI_MASK                   0x0000FFFFu

#endif
