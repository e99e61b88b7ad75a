#include "dsc_regs.h"

/* A negative array size stops the compiler when an address is wrong */
#define DSC_CHECK(name, condition) typedef char name[(condition) ? 1 : -1]

DSC_CHECK(check_id, DSC_ID == 0x0000u && DSC_ID_VALUE == 0x44534331u);
DSC_CHECK(check_commit, DSC_COMMIT == 0x0018u && DSC_COMMIT_STATUS == 0x001Cu);
DSC_CHECK(check_irq, DSC_IRQ_STATUS == 0x0030u && DSC_IRQ_ENABLE == 0x0034u &&
                         DSC_IRQ_IDLE_DROP_MASK == (1u << 11) &&
                         DSC_IRQ_BLACKOUT_DROP_MASK == (1u << 12) &&
                         DSC_IRQ_SWITCH_MASK == (1u << 13));
DSC_CHECK(check_epoch, (0xABCD0000u & DSC_COMMIT_STATUS_EPOCH_MASK) >>
                               DSC_COMMIT_STATUS_EPOCH_SHIFT == 0xABCDu);
DSC_CHECK(check_wait_bin, DSC_WAIT_BIN == 0x0060u);
DSC_CHECK(check_counters, DSC_ERROR_COUNTER(DSC_CNT_FLUSHED_REPORTS) == 0x0158u &&
                              DSC_ERROR_COUNTER(DSC_CNT_BLACKOUT_DROP) == 0x015Cu &&
                              DSC_ERROR_COUNTER(DSC_CNT_SWITCH) == 0x0164u &&
                              DSC_CNT_STS_WRONG_PORT == 24 && DSC_CNT_COUNT == 26);
DSC_CHECK(check_fronthaul, DSC_FH_ENTRY(31) + DSC_FH_REGRANT_OFFSET == 0x05FCu);
DSC_CHECK(check_onu, DSC_ONU_ENTRY(127) == 0x09FCu && DSC_ONU_RANGED0_MASK == (1u << 29) &&
                         DSC_ONU_RANGED1_MASK == (1u << 30) && DSC_ONU_ACTIVE_MASK == (1u << 31));
DSC_CHECK(check_port1, DSC_PORT1_ENTRY(127) == 0x15FCu && DSC_PORT1_EQD1_MASK == 0xFFFFu);
DSC_CHECK(check_protect, DSC_PROTECT_CTRL == 0x0070u && DSC_FORCE_FRAME == 0x0074u &&
                             DSC_FORCE == 0x0078u && DSC_PROTECT_STATUS == 0x007Cu &&
                             DSC_SWITCH_FRAME == 0x0080u &&
                             DSC_PROTECT_CTRL_HOLD_OFF_MASK == 0xFF00u &&
                             DSC_PROTECT_STATUS_FAULT_MASK == 0x30u &&
                             DSC_PROTECT_STATUS_LAST_CAUSE_MASK == 0x300u);
DSC_CHECK(check_quiet, DSC_QUIET_ENTRY(3) + DSC_QUIET_ALLOC_OFFSET == 0x0A5Cu);
DSC_CHECK(check_ledger, DSC_LEDGER_ENTRY(31) + DSC_LEDGER_OUTSTANDING_OFFSET == 0x0DFCu);
DSC_CHECK(check_histogram, DSC_HISTOGRAM_BIN(15) == 0x0E3Cu);
DSC_CHECK(check_alloc, DSC_ALLOC_ENTRY(511) + DSC_ALLOC_WEIGHT_OFFSET == 0x3FF8u);
DSC_CHECK(check_stats, DSC_STATS_ENTRY(511) + DSC_STATS_UNUSED_HI_OFFSET == 0xBFF4u);
DSC_CHECK(check_param3, DSC_PARAM3 == 0x0038u && DSC_PARAM3_WAVELENGTHS_MASK == 0xFFu);
DSC_CHECK(check_tuning, DSC_COMMIT_STATUS_TUNING_MASK == (1u << 15) &&
                            DSC_ONU_WAVELENGTH_MASK == 0x00030000u &&
                            DSC_QUIET_WAVELENGTH_MASK == 0x00030000u);
DSC_CHECK(check_tune_table, DSC_TUNE_ENTRY(127) == 0x11FCu);
DSC_CHECK(check_load, DSC_LOAD_ENTRY(3) + DSC_LOAD_UNSERVED_WORDS_OFFSET == 0x123Cu &&
                          DSC_LOAD_FRAME == 0x1240u);
