#ifndef BZ_REGS_H
#define BZ_REGS_H

/* i2c target address, low three bits strapped on i2c_addr_i */
#define BZ_I2C_ADDR_BASE 0x48u
#define BZ_I2C_ADDR(strap) (BZ_I2C_ADDR_BASE | ((strap) & 0x7u))

/* register addresses, wide registers take two, low byte first, histogram words four */
#define BZ_REG_ID 0x00u
#define BZ_REG_VERSION 0x01u
#define BZ_REG_CTRL 0x02u
#define BZ_REG_STATUS 0x03u
#define BZ_REG_STICKY0 0x04u
#define BZ_REG_STICKY1 0x05u
#define BZ_REG_ANOMALY_MODE 0x06u
#define BZ_REG_STICKY2 0x07u
#define BZ_REG_LATENCY 0x08u
#define BZ_REG_ACT_SHIFT 0x09u
#define BZ_REG_CONV_SHIFT 0x0Au
#define BZ_REG_DENSE_SHIFT 0x0Bu
#define BZ_REG_ESUM_SHIFT 0x0Cu
#define BZ_REG_ALIGN_LEN 0x0Du
#define BZ_REG_PRBS_LEN 0x0Eu
#define BZ_REG_PERIOD_LEN 0x10u
#define BZ_REG_DEC_DENSE_SHIFT 0x12u
#define BZ_REG_DEC_CONV_SHIFT 0x13u
#define BZ_REG_PARAM_ADDR 0x14u
#define BZ_REG_PARAM_DATA 0x16u
#define BZ_REG_PARAM_STATUS 0x18u
#define BZ_REG_BAD_ADDR 0x1Au
#define BZ_REG_SNAP_CROSSING 0x1Cu
#define BZ_REG_SNAP_PERIOD 0x1Eu
#define BZ_REG_COUNTER_BASE 0x20u
#define BZ_REG_DEC_BAD_ADDR 0x50u
#define BZ_REG_SHAPE 0x52u
#define BZ_REG_DEAD_MASK(row) (0x54u + (unsigned)(row))
#define BZ_REG_HIST_COUNTER_BASE 0x5Cu
#define BZ_REG_HIST_SETUP 0x62u
#define BZ_REG_HIST_CTRL 0x63u
#define BZ_REG_HIST_LAST_SETUP 0x64u
#define BZ_REG_STICKY3 0x65u
#define BZ_REG_HIST_LAST_CROSSING 0x66u
#define BZ_REG_HIST_LAST_PERIOD 0x68u
#define BZ_REG_WD_COUNTER_BASE 0x6Au
#define BZ_REG_WATCHDOG 0x6Eu
#define BZ_REG_HIST_SEQ 0x6Fu
#define BZ_REG_HIST_BIN(i) (0x70u + 4u * (unsigned)(i))
#define BZ_REG_HIST_EXCLUDED 0xF0u
#define BZ_REG_TRIG_PAYLOAD 0xF4u

/* counters 0 to 21 from 0x20, 22 to 24 from 0x5C, 25 and 26 from 0x6A */
#define BZ_REG_COUNTER(i) \
  ((unsigned)(i) < BZ_FIRST_HIST_COUNTER \
       ? BZ_REG_COUNTER_BASE + 2u * (unsigned)(i) \
       : (unsigned)(i) < BZ_FIRST_WD_COUNTER \
             ? BZ_REG_HIST_COUNTER_BASE + 2u * ((unsigned)(i) - BZ_FIRST_HIST_COUNTER) \
             : BZ_REG_WD_COUNTER_BASE + 2u * ((unsigned)(i) - BZ_FIRST_WD_COUNTER))

/* identification values */
#define BZ_ID_VALUE 0xB2u
#define BZ_VERSION_VALUE 0x09u

/* reset values */
#define BZ_CTRL_RESET 0x00u
#define BZ_LATENCY_RESET 64u
#define BZ_ACT_SHIFT_RESET 8u
#define BZ_CONV_SHIFT_RESET 8u
#define BZ_DENSE_SHIFT_RESET 10u
#define BZ_ESUM_SHIFT_RESET 12u
#define BZ_ALIGN_LEN_RESET 4u
#define BZ_PRBS_LEN_RESET 16u
#define BZ_PERIOD_LEN_RESET 0xFFFu
#define BZ_ANOMALY_MODE_RESET 0x00u
#define BZ_DEC_DENSE_SHIFT_RESET 6u
#define BZ_DEC_CONV_SHIFT_RESET 8u
#define BZ_SHAPE_RESET 0x07FFu
#define BZ_HIST_SETUP_RESET 0x40u
#define BZ_WATCHDOG_RESET 0x1Fu

/* CTRL */
#define BZ_CTRL_RUN_SHIFT 0u
#define BZ_CTRL_RUN_MASK 0x01u
#define BZ_CTRL_CLEAR_SHIFT 1u
#define BZ_CTRL_CLEAR_MASK 0x02u

/* STATUS */
#define BZ_STATUS_LOCKED_SHIFT 0u
#define BZ_STATUS_LOCKED_MASK 0x01u
#define BZ_STATUS_RUN_SHIFT 1u
#define BZ_STATUS_RUN_MASK 0x02u
#define BZ_STATUS_PENDING_SHIFT 2u
#define BZ_STATUS_PENDING_MASK 0x04u
#define BZ_STATUS_THROTTLE_SHIFT 3u
#define BZ_STATUS_THROTTLE_MASK 0x08u
#define BZ_STATUS_TRAINING_SHIFT 4u
#define BZ_STATUS_TRAINING_MASK 0x10u
#define BZ_STATUS_STORE_BUSY_SHIFT 5u
#define BZ_STATUS_STORE_BUSY_MASK 0x20u
#define BZ_STATUS_DEC_ENABLED_SHIFT 6u
#define BZ_STATUS_DEC_ENABLED_MASK 0x40u
#define BZ_STATUS_DEC_SWEPT_SHIFT 7u
#define BZ_STATUS_DEC_SWEPT_MASK 0x80u

/* ANOMALY_MODE, one 2-bit field per anomaly bit t; the decoder runs when either is not 0 */
#define BZ_ANOMALY_MODE_SHIFT(t) (2u * (t))
#define BZ_ANOMALY_MODE_MASK(t) (0x3u << BZ_ANOMALY_MODE_SHIFT(t))
#define BZ_ANOMALY_MODE(t, mode) (((mode) & 0x3u) << BZ_ANOMALY_MODE_SHIFT(t))
#define BZ_MODE_DISTANCE 0u
#define BZ_MODE_RECONSTRUCTION 1u
#define BZ_MODE_EITHER 2u
#define BZ_MODE_BOTH 3u

/* sticky flags, bit n of the 26-bit value STICKY3:STICKY2:STICKY1:STICKY0 */
#define BZ_STICKY_TMR 0u
#define BZ_STICKY_GOLDEN_CORRECTED 1u
#define BZ_STICKY_GOLDEN_UNCORRECTABLE 2u
#define BZ_STICKY_BUFFER_CORRECTED 3u
#define BZ_STICKY_BUFFER_UNCORRECTABLE 4u
#define BZ_STICKY_PARITY 5u
#define BZ_STICKY_SUSPECT 6u
#define BZ_STICKY_FC_CORRECTED 7u
#define BZ_STICKY_FC_ERROR 8u
#define BZ_STICKY_FRAMING 9u
#define BZ_STICKY_REFUSED 10u
#define BZ_STICKY_LATENCY_REFUSED 11u
#define BZ_STICKY_DROP 12u
#define BZ_STICKY_LOST 13u
#define BZ_STICKY_DEC_GOLDEN_CORRECTED 14u
#define BZ_STICKY_DEC_GOLDEN_UNCORRECTABLE 15u
#define BZ_STICKY_DEC_PARITY 16u
#define BZ_STICKY_SHAPE_REFUSED 17u
#define BZ_STICKY_HIST_CORRECTED 18u
#define BZ_STICKY_HIST_UNCORRECTABLE 19u
#define BZ_STICKY_HIST_PARITY 20u
#define BZ_STICKY_WD_FRAME 21u
#define BZ_STICKY_WD_LOCK 22u
#define BZ_STICKY_WD_SCRUB 23u
#define BZ_STICKY_WD_READOUT 24u
#define BZ_STICKY_WD_I2C 25u
#define BZ_NUM_STICKY 26u
#define BZ_STICKY0_MASK 0xFFu
#define BZ_STICKY1_MASK 0xFFu
#define BZ_STICKY2_MASK 0xFFu
#define BZ_STICKY3_MASK 0x03u

/* SHAPE fields, counts stored minus one, stride stored minus one */
#define BZ_SHAPE_CONV_FILTERS_SHIFT 0u
#define BZ_SHAPE_CONV_FILTERS_MASK 0x0007u
#define BZ_SHAPE_CONV_STRIDE_SHIFT 3u
#define BZ_SHAPE_CONV_STRIDE_MASK 0x0008u
#define BZ_SHAPE_LATENTS_SHIFT 4u
#define BZ_SHAPE_LATENTS_MASK 0x00F0u
#define BZ_SHAPE_DEC_FILTERS_SHIFT 8u
#define BZ_SHAPE_DEC_FILTERS_MASK 0x0700u
#define BZ_SHAPE_LATENT_BITS_SHIFT 11u
#define BZ_SHAPE_LATENT_BITS_MASK 0x3800u
#define BZ_SHAPE_LINK_HALF_SHIFT 14u
#define BZ_SHAPE_LINK_HALF_MASK 0x4000u
#define BZ_SHAPE(stride, filters, latents, dec_filters) \
  ((((unsigned)(filters) - 1u) << BZ_SHAPE_CONV_FILTERS_SHIFT) | \
   (((unsigned)(stride) - 1u) << BZ_SHAPE_CONV_STRIDE_SHIFT) | \
   (((unsigned)(latents) - 1u) << BZ_SHAPE_LATENTS_SHIFT) | \
   (((unsigned)(dec_filters) - 1u) << BZ_SHAPE_DEC_FILTERS_SHIFT))

/* latent width W of 2 to 6 bits stored as 6 - W; link_half selects the 16-bit link */
#define BZ_SHAPE_FORMAT(latent_width, link_half) \
  (((6u - (unsigned)(latent_width)) << BZ_SHAPE_LATENT_BITS_SHIFT) | \
   (((unsigned)(link_half) & 1u) << BZ_SHAPE_LINK_HALF_SHIFT))

/* settings */
#define BZ_LATENCY_MIN 32u
#define BZ_LATENCY_MAX 250u
#define BZ_ACT_SHIFT_MASK 0x1Fu
#define BZ_CONV_SHIFT_MASK 0x1Fu
#define BZ_DENSE_SHIFT_MASK 0x1Fu
#define BZ_ESUM_SHIFT_MASK 0x0Fu
#define BZ_ALIGN_LEN_MASK 0xFFu
#define BZ_PRBS_LEN_MASK 0xFFFFu
#define BZ_PERIOD_LEN_MASK 0x0FFFu
#define BZ_ANOMALY_MODE_REG_MASK 0x0Fu
#define BZ_DEC_DENSE_SHIFT_MASK 0x1Fu
#define BZ_DEC_CONV_SHIFT_MASK 0x1Fu
#define BZ_TRIG_PAYLOAD_MASK 0x03u
#define BZ_TRIG_PAYLOAD_LATENTS 0x00u
#define BZ_TRIG_PAYLOAD_BEST 0x01u
#define BZ_TRIG_PAYLOAD_SUPER 0x02u

/* best-choice list: entry k at bits 16k+15:16k of the latent field */
#define BZ_BEST_ENTRIES_FULL 6u
#define BZ_BEST_ENTRIES_HALF 2u
#define BZ_BEST_ENTRY_CODE_MASK 0x03FFu
#define BZ_BEST_ENTRY_CHANNEL_SHIFT 10u
#define BZ_BEST_ENTRY_CHANNEL_MASK 0xFC00u
#define BZ_BEST_CODE_EXP_SHIFT 6u
#define BZ_BEST_CODE_MANT_MASK 0x3Fu

/* super cells: cell k at bits 24k+23:24k on the full link, its code at bits 8k+7:8k on the half link */
#define BZ_SUPER_CELLS 4u
#define BZ_SUPER_CELL_SUM_MASK 0x0FFFFFu
#define BZ_SUPER_CELL_PEAK_SHIFT 20u
#define BZ_SUPER_CELL_PEAK_MASK 0xF00000u
#define BZ_SUPER_CODE_EXP_SHIFT 3u
#define BZ_SUPER_CODE_MANT_MASK 0x07u

/* parameter load and readback */
#define BZ_PARAM_ADDR_MASK 0x1FFFu
#define BZ_PARAM_DATA_MASK 0xFFFFu
#define BZ_PARAM_STATUS_UNCORRECTABLE_SHIFT 0u
#define BZ_PARAM_STATUS_UNCORRECTABLE_MASK 0x01u
#define BZ_PARAM_STATUS_VALID_SHIFT 1u
#define BZ_PARAM_STATUS_VALID_MASK 0x02u
#define BZ_BAD_ADDR_ADDR_SHIFT 0u
#define BZ_BAD_ADDR_ADDR_MASK 0x0FFFu
#define BZ_BAD_ADDR_VALID_SHIFT 15u
#define BZ_BAD_ADDR_VALID_MASK 0x8000u
#define BZ_DEC_BAD_ADDR_ADDR_SHIFT 0u
#define BZ_DEC_BAD_ADDR_ADDR_MASK 0x1FFFu
#define BZ_DEC_BAD_ADDR_VALID_SHIFT 15u
#define BZ_DEC_BAD_ADDR_VALID_MASK 0x8000u

/* timing snapshot */
#define BZ_SNAP_CROSSING_MASK 0x0FFFu
#define BZ_SNAP_PERIOD_MASK 0xFFFFu

/* event counters, 16 bits, saturating */
#define BZ_COUNTER_TMR_CORRECTED 0u
#define BZ_COUNTER_GOLDEN_CORRECTED 1u
#define BZ_COUNTER_GOLDEN_UNCORRECTABLE 2u
#define BZ_COUNTER_BUFFER_CORRECTED 3u
#define BZ_COUNTER_BUFFER_UNCORRECTABLE 4u
#define BZ_COUNTER_PARITY_HITS 5u
#define BZ_COUNTER_SUSPECT_FRAMES 6u
#define BZ_COUNTER_FC_CORRECTED 7u
#define BZ_COUNTER_FC_UNCORRECTABLE 8u
#define BZ_COUNTER_FC_UNASSIGNED 9u
#define BZ_COUNTER_FC_REPLACED 10u
#define BZ_COUNTER_FC_PRELOCK 11u
#define BZ_COUNTER_FRAMING_ERRORS 12u
#define BZ_COUNTER_REFUSED_WRITES 13u
#define BZ_COUNTER_DROPPED_ACCEPTS 14u
#define BZ_COUNTER_LOST_RECORDS 15u
#define BZ_COUNTER_LINK_RESETS 16u
#define BZ_COUNTER_TRAINING_FRAMES 17u
#define BZ_COUNTER_ACCEPTS 18u
#define BZ_COUNTER_DEC_GOLDEN_CORRECTED 19u
#define BZ_COUNTER_DEC_GOLDEN_UNCORRECTABLE 20u
#define BZ_COUNTER_DEC_PARITY_HITS 21u
#define BZ_COUNTER_HIST_CORRECTED 22u
#define BZ_COUNTER_HIST_UNCORRECTABLE 23u
#define BZ_COUNTER_HIST_PARITY_HITS 24u
#define BZ_COUNTER_SEFI_RECOVERIES 25u
#define BZ_COUNTER_I2C_TIMEOUTS 26u
#define BZ_NUM_COUNTERS 27u
#define BZ_FIRST_HIST_COUNTER 22u
#define BZ_FIRST_WD_COUNTER 25u
#define BZ_COUNTER_MAX 0xFFFFu

/* HIST_SETUP, written in the configuration state only */
#define BZ_HIST_SOURCE_SHIFT 0u
#define BZ_HIST_SOURCE_MASK 0x01u
#define BZ_HIST_SOURCE_SCORE 0u
#define BZ_HIST_SOURCE_ERROR 1u
#define BZ_HIST_SHIFT_SHIFT 1u
#define BZ_HIST_SHIFT_MASK 0x3Eu
#define BZ_HIST_SNAPSHOT_SHIFT 6u
#define BZ_HIST_SNAPSHOT_MASK 0x40u
#define BZ_HIST_SETUP(source, shift, snapshot) \
  ((((unsigned)(source) & 1u) << BZ_HIST_SOURCE_SHIFT) | \
   (((unsigned)(shift) & 0x1Fu) << BZ_HIST_SHIFT_SHIFT) | \
   (((unsigned)(snapshot) & 1u) << BZ_HIST_SNAPSHOT_SHIFT))

/* HIST_CTRL, taken in both states */
#define BZ_HIST_CTRL_SWAP_SHIFT 0u
#define BZ_HIST_CTRL_SWAP_MASK 0x01u

/* frozen bank, 32 bins and EXCLUDED, each read as four bytes from its first */
#define BZ_HIST_BINS 32u
#define BZ_HIST_WORDS 33u
#define BZ_HIST_COUNT_MASK 0x00FFFFFFu
#define BZ_HIST_COUNT_MAX 0x00FFFFFFu
#define BZ_HIST_UNCORRECTABLE_SHIFT 31u
#define BZ_HIST_UNCORRECTABLE_MASK 0x80000000u
#define BZ_HIST_LAST_CROSSING_MASK 0x0FFFu
#define BZ_HIST_LAST_PERIOD_MASK 0xFFFFu

/* WATCHDOG, monitor enables written in the configuration state only, bits 6:5 read only */
#define BZ_WATCHDOG_FRAME_SHIFT 0u
#define BZ_WATCHDOG_FRAME_MASK 0x01u
#define BZ_WATCHDOG_LOCK_SHIFT 1u
#define BZ_WATCHDOG_LOCK_MASK 0x02u
#define BZ_WATCHDOG_SCRUB_SHIFT 2u
#define BZ_WATCHDOG_SCRUB_MASK 0x04u
#define BZ_WATCHDOG_READOUT_SHIFT 3u
#define BZ_WATCHDOG_READOUT_MASK 0x08u
#define BZ_WATCHDOG_I2C_SHIFT 4u
#define BZ_WATCHDOG_I2C_MASK 0x10u
#define BZ_WATCHDOG_ENABLE_MASK 0x1Fu
#define BZ_WATCHDOG_TAG_UNSYNC_SHIFT 5u
#define BZ_WATCHDOG_TAG_UNSYNC_MASK 0x20u
#define BZ_WATCHDOG_RESTORING_SHIFT 6u
#define BZ_WATCHDOG_RESTORING_MASK 0x40u

/* parameter space of PARAM_ADDR, bit 12 selects the decoder's store */
#define BZ_PARAM_SPACE_WORDS 8192u
#define BZ_PARAM_STORE_BIT 12u
#define BZ_PARAM_DEC_SPACE_BASE 4096u

/* encoder words, 16 bits each */
#define BZ_PARAM_PED_BASE 0u
#define BZ_PARAM_GAIN_BASE 64u
#define BZ_PARAM_ZS_BASE 128u
#define BZ_PARAM_SCALE 192u
#define BZ_PARAM_CW_BASE 193u
#define BZ_PARAM_CB_BASE 265u
#define BZ_PARAM_DW_BASE 273u
#define BZ_PARAM_DB_BASE 2321u
#define BZ_PARAM_MEAN_BASE 2337u
#define BZ_PARAM_IV_BASE 2353u
#define BZ_PARAM_THR_BASE 2369u
#define BZ_PARAM_WORDS 2373u
#define BZ_PARAM_LAST 2372u

#define BZ_PARAM_PED(c) (BZ_PARAM_PED_BASE + (c))
#define BZ_PARAM_GAIN(c) (BZ_PARAM_GAIN_BASE + (c))
#define BZ_PARAM_ZS(c) (BZ_PARAM_ZS_BASE + (c))
#define BZ_PARAM_CW(f, u, v) (BZ_PARAM_CW_BASE + 9u * (f) + 3u * (u) + (v))
#define BZ_PARAM_CB(f) (BZ_PARAM_CB_BASE + (f))
#define BZ_PARAM_DW(k, n) (BZ_PARAM_DW_BASE + 128u * (k) + (n))
#define BZ_PARAM_DB(k) (BZ_PARAM_DB_BASE + (k))
#define BZ_PARAM_MEAN(k) (BZ_PARAM_MEAN_BASE + (k))
#define BZ_PARAM_IV(k) (BZ_PARAM_IV_BASE + (k))
#define BZ_PARAM_THR_LOW(t) (BZ_PARAM_THR_BASE + 2u * (t))
#define BZ_PARAM_THR_HIGH(t) (BZ_PARAM_THR_BASE + 2u * (t) + 1u)

/* used width of each word, the upper bits are stored but not used */
#define BZ_PARAM_PED_WIDTH 12u
#define BZ_PARAM_GAIN_WIDTH 10u
#define BZ_PARAM_ZS_WIDTH 16u
#define BZ_PARAM_SCALE_WIDTH 8u
#define BZ_PARAM_CW_WIDTH 8u
#define BZ_PARAM_CB_WIDTH 16u
#define BZ_PARAM_DW_WIDTH 8u
#define BZ_PARAM_DB_WIDTH 16u
#define BZ_PARAM_MEAN_WIDTH 6u
#define BZ_PARAM_IV_WIDTH 8u
#define BZ_PARAM_THR_LOW_WIDTH 16u
#define BZ_PARAM_THR_HIGH_WIDTH 8u

/* decoder words, 16 bits each, at BZ_PARAM_DEC_SPACE_BASE and up */
#define BZ_PARAM_EW_BASE 4096u
#define BZ_PARAM_EB_BASE 6144u
#define BZ_PARAM_TW_BASE 6272u
#define BZ_PARAM_TB 6344u
#define BZ_PARAM_RTHR_BASE 6345u
#define BZ_PARAM_DEC_WORDS 2253u
#define BZ_PARAM_DEC_LAST 6348u

#define BZ_PARAM_EW(n, k) (BZ_PARAM_EW_BASE + 16u * (n) + (k))
#define BZ_PARAM_EB(n) (BZ_PARAM_EB_BASE + (n))
#define BZ_PARAM_TW(f, u, v) (BZ_PARAM_TW_BASE + 9u * (f) + 3u * (u) + (v))
#define BZ_PARAM_RTHR_LOW(t) (BZ_PARAM_RTHR_BASE + 2u * (t))
#define BZ_PARAM_RTHR_HIGH(t) (BZ_PARAM_RTHR_BASE + 2u * (t) + 1u)

#define BZ_PARAM_EW_WIDTH 8u
#define BZ_PARAM_EB_WIDTH 16u
#define BZ_PARAM_TW_WIDTH 8u
#define BZ_PARAM_TB_WIDTH 16u
#define BZ_PARAM_RTHR_LOW_WIDTH 16u
#define BZ_PARAM_RTHR_HIGH_WIDTH 8u

#endif
