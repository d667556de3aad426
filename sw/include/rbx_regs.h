/* Ratchaburi-XPDR register map for software */
#ifndef RBX_REGS_H
#define RBX_REGS_H

/* builds (ID.BUILD) */
#define RBX_BUILD_REGEN 0u
#define RBX_BUILD_TRANSP 1u
#define RBX_BUILD_CMDRX 2u

/* blocks: base = block * 0x100, config word k at base + 4k, status word k at base + 0x80 + 4k */
#define RBX_BLOCK_SIZE 0x100u
#define RBX_STAT_OFFSET 0x80u
#define RBX_CFG_ADDR(base, k) ((base) + 4u * (k))
#define RBX_STAT_ADDR(base, k) ((base) + RBX_STAT_OFFSET + 4u * (k))

/* block bases */
#define RBX_SYS_BASE 0x000u
#define RBX_DDC_BASE 0x100u
#define RBX_AGC_BASE 0x200u
#define RBX_ACQ_BASE 0x300u
#define RBX_CPLL_BASE 0x400u
#define RBX_XNCO_BASE 0x500u
#define RBX_TCD_BASE 0x600u
#define RBX_RACQ_BASE 0x700u
#define RBX_RDLL_BASE 0x800u
#define RBX_RGEN_BASE 0x900u
#define RBX_DLMOD_BASE 0xA00u
#define RBX_MEAS_BASE 0xB00u
#define RBX_REF_BASE 0xC00u

/* channel 1's copy of a channel-0 address, with CHANNELS = 2: its DDC, AGC, ACQ, CPLL and TCD
   blocks and COMMIT, FLAGS, IRQ_EN and IRQ_STATUS */
#define RBX_CH1_OFFSET 0x1000u
#define RBX_CH1_ADDR(addr) ((addr) + RBX_CH1_OFFSET)

/* system registers */
#define RBX_SYS_ID 0x000u
#define RBX_SYS_COMMIT 0x004u
#define RBX_SYS_FLAGS 0x008u
#define RBX_SYS_IRQ_EN 0x00Cu
#define RBX_SYS_IRQ_STATUS 0x010u
#define RBX_SYS_SCRATCH 0x014u
#define RBX_SYS_STATUS 0x018u
#define RBX_SYS_CHAN_RESET 0x01Cu

/* ID fields */
#define RBX_ID_MAGIC 0x5242u
#define RBX_ID_VERSION 0x11u
#define RBX_ID_MAGIC_SHIFT 16
#define RBX_ID_MAGIC_MASK 0xFFFF0000u
#define RBX_ID_VERSION_SHIFT 8
#define RBX_ID_VERSION_MASK 0x0000FF00u
#define RBX_ID_CHANNELS_SHIFT 4
#define RBX_ID_CHANNELS_MASK 0x00000030u
#define RBX_ID_BUILD_SHIFT 0
#define RBX_ID_BUILD_MASK 0x00000003u

/* STATUS fields */
#define RBX_STATUS_CORE_RESET (1u << 0)

/* CHAN_RESET bits: 1 holds the channel's receiver in reset (bit 1 reads 0 with CHANNELS = 1) */
#define RBX_CHAN_RESET_BIT(chan) (1u << (chan))

/* commit groups (bits of COMMIT) */
#define RBX_GRP_DDC 0
#define RBX_GRP_AGC 1
#define RBX_GRP_ACQ 2
#define RBX_GRP_CPLL 3
#define RBX_GRP_XNCO 4
#define RBX_GRP_TCD 5
#define RBX_GRP_RACQ 6
#define RBX_GRP_RDLL 7
#define RBX_GRP_RGEN 8
#define RBX_GRP_DLMOD 9
#define RBX_GRP_MEAS 10
#define RBX_GRP_REF 11
#define RBX_COMMIT_BIT(grp) (1u << (grp))

/* event flags (bits of FLAGS, IRQ_EN and IRQ_STATUS) */
#define RBX_FLAG_AGC_FULLSCALE 0
#define RBX_FLAG_AGC_SAT 1
#define RBX_FLAG_ACQ_DONE 2
#define RBX_FLAG_ACQ_FAIL 3
#define RBX_FLAG_CPLL_LOCK 4
#define RBX_FLAG_CPLL_LOSS 5
#define RBX_FLAG_CPLL_TIMEOUT 6
#define RBX_FLAG_CPLL_FALSE_LOCK 7
#define RBX_FLAG_CPLL_SAT 8
#define RBX_FLAG_DDC_SAT 9
#define RBX_FLAG_TCD_LOCK 10
#define RBX_FLAG_TCD_LOSS 11
#define RBX_FLAG_TCD_FIFO_OVF 12
#define RBX_FLAG_TCD_SAT 13
#define RBX_FLAG_RACQ_DONE 14
#define RBX_FLAG_RACQ_FAIL 15
#define RBX_FLAG_RDLL_LOCK 16
#define RBX_FLAG_RDLL_LOSS 17
#define RBX_FLAG_RDLL_SAT 18
#define RBX_FLAG_MEAS_LATCH 19
#define RBX_FLAG_MEAS_OVERRUN 20
#define RBX_FLAG_RACQ_SAT 21
#define RBX_FLAG_REF_CHANGE 22
#define RBX_FLAG_N 23
/* the flags of one receiver channel, the only ones in channel 1's FLAGS */
#define RBX_FLAG_RX_MASK 0x00003FFFu
#define RBX_FLAG_BIT(flag) (1u << (flag))

/* rbx_ddc, block 1 */
#define RBX_DDC_NCFG 2
#define RBX_DDC_NSTAT 4

/* word 0: control */
#define RBX_DDC_W_CTRL 0
#define RBX_DDC_CTRL_ADDR (RBX_DDC_BASE + 4u * 0u)
#define RBX_DDC_CTRL_EN 0
#define RBX_DDC_CTRL_DC_EN 1

/* word 1: DC removal time constant, 2^SHIFT ADC samples */
#define RBX_DDC_W_DC 1
#define RBX_DDC_DC_ADDR (RBX_DDC_BASE + 4u * 1u)
#define RBX_DDC_DC_SHIFT_LSB 0
#define RBX_DDC_DC_SHIFT_W 4

/* status words */
#define RBX_DDC_S_DC 0
#define RBX_DDC_S_DC_ADDR (RBX_DDC_BASE + 0x80u + 4u * 0u)
#define RBX_DDC_S_SAT_MAIN 1
#define RBX_DDC_S_SAT_MAIN_ADDR (RBX_DDC_BASE + 0x80u + 4u * 1u)
#define RBX_DDC_S_SAT_ACQ 2
#define RBX_DDC_S_SAT_ACQ_ADDR (RBX_DDC_BASE + 0x80u + 4u * 2u)
#define RBX_DDC_S_FULLSCALE 3
#define RBX_DDC_S_FULLSCALE_ADDR (RBX_DDC_BASE + 0x80u + 4u * 3u)

/* DC estimate fraction bits (status word 0 is the estimate in ADC LSB times 2^16) */
#define RBX_DDC_DC_FRAC 16

/* rbx_agc, block 2 */
#define RBX_AGC_NCFG 8
#define RBX_AGC_NSTAT 5

/* word 0: control */
#define RBX_AGC_W_CTRL 0
#define RBX_AGC_CTRL_ADDR (RBX_AGC_BASE + 4u * 0u)
#define RBX_AGC_CTRL_EN 0
#define RBX_AGC_CTRL_FREEZE 1

/* word 1: averaging window (2^WINDOW samples, 3 to 15) and loop shift */
#define RBX_AGC_W_LOOP 1
#define RBX_AGC_LOOP_ADDR (RBX_AGC_BASE + 4u * 1u)
#define RBX_AGC_LOOP_WINDOW_LSB 0
#define RBX_AGC_LOOP_WINDOW_W 4
#define RBX_AGC_LOOP_SHIFT_LSB 8
#define RBX_AGC_LOOP_SHIFT_W 4

/* word 2: power setpoint, log2 of mean I^2+Q^2, unsigned 6.10 */
#define RBX_AGC_W_SETPOINT 2
#define RBX_AGC_SETPOINT_ADDR (RBX_AGC_BASE + 4u * 2u)
#define RBX_AGC_SETPOINT_W 16

/* word 3: analog gain step, dB per agc_gain LSB, unsigned 1.12 */
#define RBX_AGC_W_STEP 3
#define RBX_AGC_STEP_ADDR (RBX_AGC_BASE + 4u * 3u)
#define RBX_AGC_STEP_W 13

/* word 4: initial and disabled analog gain word */
#define RBX_AGC_W_INIT 4
#define RBX_AGC_INIT_ADDR (RBX_AGC_BASE + 4u * 4u)

/* word 5: compensation delay in clocks */
#define RBX_AGC_W_DELAY 5
#define RBX_AGC_DELAY_ADDR (RBX_AGC_BASE + 4u * 5u)
#define RBX_AGC_DELAY_W 12

/* word 6: full-scale count that forces a fast attack (0 = off) */
#define RBX_AGC_W_FS_THRESHOLD 6
#define RBX_AGC_FS_THRESHOLD_ADDR (RBX_AGC_BASE + 4u * 6u)
#define RBX_AGC_FS_THRESHOLD_W 16

/* word 7: fast attack step in dB, unsigned 6.10 */
#define RBX_AGC_W_ATTACK 7
#define RBX_AGC_ATTACK_ADDR (RBX_AGC_BASE + 4u * 7u)
#define RBX_AGC_ATTACK_W 16

/* status words */
#define RBX_AGC_S_STATE 0
#define RBX_AGC_S_STATE_ADDR (RBX_AGC_BASE + 0x80u + 4u * 0u)
#define RBX_AGC_S_TOTAL_GAIN 1
#define RBX_AGC_S_TOTAL_GAIN_ADDR (RBX_AGC_BASE + 0x80u + 4u * 1u)
#define RBX_AGC_S_DIGITAL_GAIN 2
#define RBX_AGC_S_DIGITAL_GAIN_ADDR (RBX_AGC_BASE + 0x80u + 4u * 2u)
#define RBX_AGC_S_POWER 3
#define RBX_AGC_S_POWER_ADDR (RBX_AGC_BASE + 0x80u + 4u * 3u)
#define RBX_AGC_S_FULLSCALE 4
#define RBX_AGC_S_FULLSCALE_ADDR (RBX_AGC_BASE + 0x80u + 4u * 4u)

/* status word 0 fields */
#define RBX_AGC_STATE_WORD_LSB 0
#define RBX_AGC_STATE_RUN 8
#define RBX_AGC_STATE_FAST 9
#define RBX_AGC_STATE_PENDING 10
#define RBX_AGC_STATE_GAIN_LIMIT 11
#define RBX_AGC_STATE_DIGITAL_LIMIT 12
#define RBX_AGC_STATE_WORD_LIMIT 13

/* gain and power formats: log2 of amplitude with 16 fraction bits, log2 of power with 10 */
#define RBX_AGC_GAIN_FRAC 16
#define RBX_AGC_LOG_FRAC 10

/* shortest compensation delay the digital gain path can meet, in clocks */
#define RBX_AGC_DELAY_MIN 3

/* rbx_acq, block 3 */
#define RBX_ACQ_NCFG 3
#define RBX_ACQ_NSTAT 5

/* word 0: control */
#define RBX_ACQ_W_CTRL 0
#define RBX_ACQ_CTRL_ADDR (RBX_ACQ_BASE + 4u * 0u)
#define RBX_ACQ_CTRL_EN 0
#define RBX_ACQ_CTRL_CONT 1
#define RBX_ACQ_CTRL_RETRY 2

/* word 1: blocks per search minus one (0 = 1 block, 15 = 16 blocks) */
#define RBX_ACQ_W_BLOCKS 1
#define RBX_ACQ_BLOCKS_ADDR (RBX_ACQ_BASE + 4u * 1u)
#define RBX_ACQ_BLOCKS_LSB 0
#define RBX_ACQ_BLOCKS_W 4

/* word 2: detection threshold, multiple of the noise floor, unsigned 8.8 */
#define RBX_ACQ_W_THRESH 2
#define RBX_ACQ_THRESH_ADDR (RBX_ACQ_BASE + 4u * 2u)
#define RBX_ACQ_THRESH_LSB 0
#define RBX_ACQ_THRESH_W 16
#define RBX_ACQ_THRESH_FRAC 8
#define RBX_ACQ_THRESH_RESET 0xC00u

/* status words */
#define RBX_ACQ_S_STATE 0
#define RBX_ACQ_S_STATE_ADDR (RBX_ACQ_BASE + 0x80u + 4u * 0u)
#define RBX_ACQ_S_PEAK_BIN 1
#define RBX_ACQ_S_PEAK_BIN_ADDR (RBX_ACQ_BASE + 0x80u + 4u * 1u)
#define RBX_ACQ_S_PEAK_POWER 2
#define RBX_ACQ_S_PEAK_POWER_ADDR (RBX_ACQ_BASE + 0x80u + 4u * 2u)
#define RBX_ACQ_S_NOISE_LO 3
#define RBX_ACQ_S_NOISE_LO_ADDR (RBX_ACQ_BASE + 0x80u + 4u * 3u)
#define RBX_ACQ_S_NOISE_HI 4
#define RBX_ACQ_S_NOISE_HI_ADDR (RBX_ACQ_BASE + 0x80u + 4u * 4u)

/* state word fields */
#define RBX_ACQ_STATE_LSB 0
#define RBX_ACQ_STATE_W 2
#define RBX_ACQ_STATE_ENGINE_BUSY 2
#define RBX_ACQ_STATE_FOUND 3
#define RBX_ACQ_STATE_DONE 4
#define RBX_ACQ_STATE_BLOCKS_LSB 8
#define RBX_ACQ_STATE_BLOCKS_W 5
#define RBX_ACQ_STATE_SEARCHES_LSB 16
#define RBX_ACQ_STATE_SEARCHES_W 16

/* search states */
#define RBX_ACQ_ST_IDLE 0u
#define RBX_ACQ_ST_SEARCH 1u
#define RBX_ACQ_ST_DECIDE 2u

/* transform geometry and timing */
#define RBX_ACQ_POINTS 1024
#define RBX_ACQ_ADDR_W 10
#define RBX_ACQ_SEARCH_BIN 410
#define RBX_ACQ_EDGE_BIN 412
#define RBX_ACQ_NOISE_BINS 820
#define RBX_ACQ_MIN_SPACING 32

/* rbx_cpll, block 4 */
#define RBX_CPLL_NCFG 24
#define RBX_CPLL_NSTAT 16

/* word 0: control */
#define RBX_CPLL_W_CTRL 0
#define RBX_CPLL_CTRL_ADDR (RBX_CPLL_BASE + 4u * 0u)
#define RBX_CPLL_CTRL_EN 0
#define RBX_CPLL_CTRL_PRESET_EN 1
#define RBX_CPLL_CTRL_FL_EN 2
#define RBX_CPLL_CTRL_FL_STEP 3

/* words 1 and 2: preset frequency word, signed 40 bits */
#define RBX_CPLL_W_PRESET_LO 1
#define RBX_CPLL_PRESET_LO_ADDR (RBX_CPLL_BASE + 4u * 1u)
#define RBX_CPLL_W_PRESET_HI 2
#define RBX_CPLL_PRESET_HI_ADDR (RBX_CPLL_BASE + 4u * 2u)

/* word 3: dump lengths and amplitude filter */
#define RBX_CPLL_W_LOOP 3
#define RBX_CPLL_LOOP_ADDR (RBX_CPLL_BASE + 4u * 3u)
#define RBX_CPLL_LOOP_WIDE_D_LSB 0
#define RBX_CPLL_LOOP_TRACK_D_LSB 4
#define RBX_CPLL_LOOP_AMP_SHIFT_LSB 8
#define RBX_CPLL_D_W 4
#define RBX_CPLL_D_MIN 3
#define RBX_CPLL_D_MAX 13

/* words 4 to 9: loop coefficients, wide set then tracking set */
#define RBX_CPLL_W_WIDE_K1 4
#define RBX_CPLL_WIDE_K1_ADDR (RBX_CPLL_BASE + 4u * 4u)
#define RBX_CPLL_W_WIDE_K2 5
#define RBX_CPLL_WIDE_K2_ADDR (RBX_CPLL_BASE + 4u * 5u)
#define RBX_CPLL_W_WIDE_K3 6
#define RBX_CPLL_WIDE_K3_ADDR (RBX_CPLL_BASE + 4u * 6u)
#define RBX_CPLL_W_TRACK_K1 7
#define RBX_CPLL_TRACK_K1_ADDR (RBX_CPLL_BASE + 4u * 7u)
#define RBX_CPLL_W_TRACK_K2 8
#define RBX_CPLL_TRACK_K2_ADDR (RBX_CPLL_BASE + 4u * 8u)
#define RBX_CPLL_W_TRACK_K3 9
#define RBX_CPLL_TRACK_K3_ADDR (RBX_CPLL_BASE + 4u * 9u)
#define RBX_CPLL_K_MANT_LSB 0
#define RBX_CPLL_K_MANT_W 16
#define RBX_CPLL_K_SHIFT_LSB 16
#define RBX_CPLL_K_SHIFT_W 6

/* A COMMIT of the carrier group is refused unless K1_track / 4 <= K1_wide <= 4^8 K1_track, with
   K1 = mantissa 2^-shift of WIDE_K1 and TRACK_K1 (both zero passes). */
#define RBX_CPLL_K1_WIDE_OVER_TRACK_LOG2 16
#define RBX_CPLL_K1_WIDE_OVER_TRACK_MAX 65536u
#define RBX_CPLL_K1_TRACK_OVER_WIDE_LOG2 2
#define RBX_CPLL_K1_TRACK_OVER_WIDE_MAX 4u

/* word 10: amplitude floor for the reciprocal */
#define RBX_CPLL_W_AMP_FLOOR 10
#define RBX_CPLL_AMP_FLOOR_ADDR (RBX_CPLL_BASE + 4u * 10u)
#define RBX_CPLL_AMP_W 24

/* words 11 and 12: lock detector */
#define RBX_CPLL_W_LOCK 11
#define RBX_CPLL_LOCK_ADDR (RBX_CPLL_BASE + 4u * 11u)
#define RBX_CPLL_LOCK_WIN_LSB 0
#define RBX_CPLL_LOCK_WIN_W 5
#define RBX_CPLL_LOCK_WIN_MIN 14
#define RBX_CPLL_LOCK_WIN_MAX 20
#define RBX_CPLL_LOCK_FRAC_LSB 16
#define RBX_CPLL_LOCK_FRAC_W 16
#define RBX_CPLL_W_LOCK_COUNT 12
#define RBX_CPLL_LOCK_COUNT_ADDR (RBX_CPLL_BASE + 4u * 12u)
#define RBX_CPLL_LOCK_CNT_LSB 0
#define RBX_CPLL_LOSS_CNT_LSB 8
#define RBX_CPLL_CNT_W 8

/* word 13: pull-in timeout in units of 2^16 clocks, zero waits for ever */
#define RBX_CPLL_W_TIMEOUT 13
#define RBX_CPLL_TIMEOUT_ADDR (RBX_CPLL_BASE + 4u * 13u)
#define RBX_CPLL_TIMEOUT_W 16
#define RBX_CPLL_TIMEOUT_TICK_W 16

/* word 14: false-lock detector */
#define RBX_CPLL_W_FL_CTRL 14
#define RBX_CPLL_FL_CTRL_ADDR (RBX_CPLL_BASE + 4u * 14u)
#define RBX_CPLL_FL_SEG_LSB 0
#define RBX_CPLL_FL_SEG_W 4
#define RBX_CPLL_FL_SEG_MAX 10
#define RBX_CPLL_FL_NSEG_LSB 8
#define RBX_CPLL_FL_NSEG_W 4
#define RBX_CPLL_FL_NSEG_MAX 8
#define RBX_CPLL_FL_RATIO_LSB 16
#define RBX_CPLL_FL_RATIO_W 16

/* words 15 to 18: false-lock offsets, unsigned, 2^24 per 1 MHz, zero is off */
#define RBX_CPLL_W_FL_OFFSET0 15
#define RBX_CPLL_FL_OFFSET0_ADDR (RBX_CPLL_BASE + 4u * 15u)
#define RBX_CPLL_FL_N 4
#define RBX_CPLL_FL_OFFSET_W 24

/* word 19: lock floor, I^2 2^(w+8) > FLOOR P with P the window's mean total power */
#define RBX_CPLL_W_FLOOR 19
#define RBX_CPLL_FLOOR_ADDR (RBX_CPLL_BASE + 4u * 19u)
#define RBX_CPLL_FLOOR_LSB 0
#define RBX_CPLL_FLOOR_W 16

/* word 20: hand-over, settling wait per step in loop time constants */
#define RBX_CPLL_W_HANDOVER 20
#define RBX_CPLL_HANDOVER_ADDR (RBX_CPLL_BASE + 4u * 20u)
#define RBX_CPLL_SETTLE_LSB 0
#define RBX_CPLL_SETTLE_W 8
#define RBX_CPLL_SETTLE_MIN 16u /* smaller SETTLE is refused */

/* reset values of the words that do not reset to zero */
#define RBX_CPLL_LOCK_RESET 0x8000000Eu
#define RBX_CPLL_LOCK_COUNT_RESET 0x00000408u
#define RBX_CPLL_FLOOR_RESET 0x00000400u
#define RBX_CPLL_HANDOVER_RESET 0x00000010u

/* loop arithmetic */
#define RBX_CPLL_ERR_W 24
#define RBX_CPLL_ERR_FRAC 16
#define RBX_CPLL_DUMP_FRAC 8
#define RBX_CPLL_FRAC_W 32
#define RBX_CPLL_RATE_INT_W 24

/* carrier sequencer states */
#define RBX_CPLL_ST_IDLE 0u
#define RBX_CPLL_ST_SEARCH 1u
#define RBX_CPLL_ST_WAIT_ACQ 2u
#define RBX_CPLL_ST_PULL_IN 3u
#define RBX_CPLL_ST_LOCK 4u

/* status words */
#define RBX_CPLL_S_STATE 0
#define RBX_CPLL_S_STATE_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 0u)
#define RBX_CPLL_S_FREQ_LO 1
#define RBX_CPLL_S_FREQ_LO_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 1u)
#define RBX_CPLL_S_FREQ_HI 2
#define RBX_CPLL_S_FREQ_HI_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 2u)
#define RBX_CPLL_S_RATE_LO 3
#define RBX_CPLL_S_RATE_LO_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 3u)
#define RBX_CPLL_S_RATE_HI 4
#define RBX_CPLL_S_RATE_HI_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 4u)
#define RBX_CPLL_S_PHASE_ERR 5
#define RBX_CPLL_S_PHASE_ERR_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 5u)
#define RBX_CPLL_S_AMPLITUDE 6
#define RBX_CPLL_S_AMPLITUDE_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 6u)
#define RBX_CPLL_S_LOCK_IQ 7
#define RBX_CPLL_S_LOCK_IQ_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 7u)
#define RBX_CPLL_S_LOCK_RUN 8
#define RBX_CPLL_S_LOCK_RUN_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 8u)
#define RBX_CPLL_S_FL_POWER0 9
#define RBX_CPLL_S_FL_POWER0_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 9u)
#define RBX_CPLL_S_EVENTS 13
#define RBX_CPLL_S_EVENTS_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 13u)
#define RBX_CPLL_S_RECIP 14
#define RBX_CPLL_S_RECIP_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 14u)
#define RBX_CPLL_S_LOCK_POWER 15
#define RBX_CPLL_S_LOCK_POWER_ADDR (RBX_CPLL_BASE + 0x80u + 4u * 15u)

/* status word 0 fields */
#define RBX_CPLL_STATE_LSB 0
#define RBX_CPLL_STATE_LOCK 4
#define RBX_CPLL_STATE_TRACK_SET 5
#define RBX_CPLL_STATE_FALSE_LOCK 6
#define RBX_CPLL_STATE_D_LSB 8
#define RBX_CPLL_STATE_FL_SIDE_LSB 12
#define RBX_CPLL_STATE_FL_INDEX_LSB 16
#define RBX_CPLL_STATE_STEP_LSB 20

/* rbx_xnco, block 5 */
#define RBX_XNCO_NCFG 5
#define RBX_XNCO_NSTAT 4

/* word 0: control */
#define RBX_XNCO_W_CTRL 0
#define RBX_XNCO_CTRL_ADDR (RBX_XNCO_BASE + 4u * 0u)
#define RBX_XNCO_CTRL_EN 0
#define RBX_XNCO_CTRL_COHERENT 1

/* words 1 and 2: turnaround ratio M/N, 1 to 4095 (zero is refused) */
#define RBX_XNCO_W_M 1
#define RBX_XNCO_M_ADDR (RBX_XNCO_BASE + 4u * 1u)
#define RBX_XNCO_W_N 2
#define RBX_XNCO_N_ADDR (RBX_XNCO_BASE + 4u * 2u)
#define RBX_XNCO_MN_LSB 0

/* words 3 and 4: non-coherent frequency word, signed 40 bits */
#define RBX_XNCO_W_FREQ_LO 3
#define RBX_XNCO_FREQ_LO_ADDR (RBX_XNCO_BASE + 4u * 3u)
#define RBX_XNCO_W_FREQ_HI 4
#define RBX_XNCO_FREQ_HI_ADDR (RBX_XNCO_BASE + 4u * 4u)
#define RBX_XNCO_M_RESET 240u
#define RBX_XNCO_N_RESET 221u

/* status words */
#define RBX_XNCO_S_STATE 0
#define RBX_XNCO_S_STATE_ADDR (RBX_XNCO_BASE + 0x80u + 4u * 0u)
#define RBX_XNCO_S_Q_LO 1
#define RBX_XNCO_S_Q_LO_ADDR (RBX_XNCO_BASE + 0x80u + 4u * 1u)
#define RBX_XNCO_S_Q_HI 2
#define RBX_XNCO_S_Q_HI_ADDR (RBX_XNCO_BASE + 0x80u + 4u * 2u)
#define RBX_XNCO_S_REM 3
#define RBX_XNCO_S_REM_ADDR (RBX_XNCO_BASE + 0x80u + 4u * 3u)

/* state word bits */
#define RBX_XNCO_STATE_EN 0
#define RBX_XNCO_STATE_COHERENT 1
#define RBX_XNCO_STATE_EXACT 2
#define RBX_XNCO_STATE_BUSY 3
#define RBX_XNCO_STATE_READY 4

/* remainder word: accumulator R and per-clock remainder r, 12 bits each */
#define RBX_XNCO_REM_ACC_LSB 0
#define RBX_XNCO_REM_STEP_LSB 16

/* rbx_tcd, block 6 */
#define RBX_TCD_NCFG 16
#define RBX_TCD_NSTAT 12

/* word 0: control */
#define RBX_TCD_W_CTRL 0
#define RBX_TCD_CTRL_ADDR (RBX_TCD_BASE + 4u * 0u)
#define RBX_TCD_CTRL_EN 0
#define RBX_TCD_CTRL_AID_EN 1
#define RBX_TCD_CTRL_LOCK_CNT_LSB 8
#define RBX_TCD_CTRL_LOSS_CNT_LSB 16
#define RBX_TCD_CNT_W 8
#define RBX_TCD_CTRL_AMP_SHIFT_LSB 24
#define RBX_TCD_AMP_SHIFT_W 4

/* words 1 to 4: subcarrier and symbol-rate words, unsigned 40 bits, 2^40 per 64 MHz */
#define RBX_TCD_W_SC_FREQ_LO 1
#define RBX_TCD_SC_FREQ_LO_ADDR (RBX_TCD_BASE + 4u * 1u)
#define RBX_TCD_W_SC_FREQ_HI 2
#define RBX_TCD_SC_FREQ_HI_ADDR (RBX_TCD_BASE + 4u * 2u)
#define RBX_TCD_W_SYM_FREQ_LO 3
#define RBX_TCD_SYM_FREQ_LO_ADDR (RBX_TCD_BASE + 4u * 3u)
#define RBX_TCD_W_SYM_FREQ_HI 4
#define RBX_TCD_SYM_FREQ_HI_ADDR (RBX_TCD_BASE + 4u * 4u)
#define RBX_TCD_NCO_W 40

/* word 5: subcarrier aid ratio to the carrier word, signed, LSB 2^-32 */
#define RBX_TCD_W_SC_AID 5
#define RBX_TCD_SC_AID_ADDR (RBX_TCD_BASE + 4u * 5u)
#define RBX_TCD_AID_W 24
#define RBX_TCD_AID_FRAC 32

/* words 6 to 9: Costas and DTTL gains, mantissa and shift */
#define RBX_TCD_W_COSTAS_K1 6
#define RBX_TCD_COSTAS_K1_ADDR (RBX_TCD_BASE + 4u * 6u)
#define RBX_TCD_W_COSTAS_K2 7
#define RBX_TCD_COSTAS_K2_ADDR (RBX_TCD_BASE + 4u * 7u)
#define RBX_TCD_W_DTTL_K1 8
#define RBX_TCD_DTTL_K1_ADDR (RBX_TCD_BASE + 4u * 8u)
#define RBX_TCD_W_DTTL_K2 9
#define RBX_TCD_DTTL_K2_ADDR (RBX_TCD_BASE + 4u * 9u)
#define RBX_TCD_K_MANT_LSB 0
#define RBX_TCD_K_MANT_W 16
#define RBX_TCD_K_SHIFT_LSB 16
#define RBX_TCD_K_SHIFT_W 6

/* word 10: bit-lock threshold (LSB 2^-16), lock window and Eb/N0 window (log2 symbols) */
#define RBX_TCD_W_LOCK_THR 10
#define RBX_TCD_LOCK_THR_ADDR (RBX_TCD_BASE + 4u * 10u)
#define RBX_TCD_THR_LSB 0
#define RBX_TCD_THR_W 16
#define RBX_TCD_LOCK_WIN_LSB 16
#define RBX_TCD_EBN0_WIN_LSB 20
#define RBX_TCD_WIN_W 4
#define RBX_TCD_LOCK_WIN_MAX 8
#define RBX_TCD_EBN0_WIN_MIN 4
#define RBX_TCD_EBN0_WIN_MAX 12

/* word 11: amplitude floor of both loops, dump LSB */
#define RBX_TCD_W_AMP_FLOOR 11
#define RBX_TCD_AMP_FLOOR_ADDR (RBX_TCD_BASE + 4u * 11u)
#define RBX_TCD_AMP_W 24
#define RBX_TCD_AMP_FLOOR_MIN 64

/* ranges of the rate words (4 bit/s to 32 kbit/s, 2 kHz to 64 kHz, subcarrier at least twice the rate) */
#define RBX_TCD_SYM_MIN 68719ull
#define RBX_TCD_SYM_MAX 549755814ull
#define RBX_TCD_SC_MIN 34359738ull
#define RBX_TCD_SC_MAX 1099511628ull

/* status words */
#define RBX_TCD_S_STATE 0
#define RBX_TCD_S_STATE_ADDR (RBX_TCD_BASE + 0x80u + 4u * 0u)
#define RBX_TCD_S_SC_FREQ_LO 1
#define RBX_TCD_S_SC_FREQ_LO_ADDR (RBX_TCD_BASE + 0x80u + 4u * 1u)
#define RBX_TCD_S_SC_FREQ_HI 2
#define RBX_TCD_S_SC_FREQ_HI_ADDR (RBX_TCD_BASE + 0x80u + 4u * 2u)
#define RBX_TCD_S_SYM_FREQ_LO 3
#define RBX_TCD_S_SYM_FREQ_LO_ADDR (RBX_TCD_BASE + 0x80u + 4u * 3u)
#define RBX_TCD_S_SYM_FREQ_HI 4
#define RBX_TCD_S_SYM_FREQ_HI_ADDR (RBX_TCD_BASE + 0x80u + 4u * 4u)
#define RBX_TCD_S_EBN0 5
#define RBX_TCD_S_EBN0_ADDR (RBX_TCD_BASE + 0x80u + 4u * 5u)
#define RBX_TCD_S_BITS 6
#define RBX_TCD_S_BITS_ADDR (RBX_TCD_BASE + 0x80u + 4u * 6u)
#define RBX_TCD_S_DROPS 7
#define RBX_TCD_S_DROPS_ADDR (RBX_TCD_BASE + 0x80u + 4u * 7u)
#define RBX_TCD_S_FIFO 8
#define RBX_TCD_S_FIFO_ADDR (RBX_TCD_BASE + 0x80u + 4u * 8u)
#define RBX_TCD_S_AMPLITUDE 9
#define RBX_TCD_S_AMPLITUDE_ADDR (RBX_TCD_BASE + 0x80u + 4u * 9u)
#define RBX_TCD_S_LOCK_METRIC 10
#define RBX_TCD_S_LOCK_METRIC_ADDR (RBX_TCD_BASE + 0x80u + 4u * 10u)
#define RBX_TCD_S_EVENTS 11
#define RBX_TCD_S_EVENTS_ADDR (RBX_TCD_BASE + 0x80u + 4u * 11u)

/* STATE word fields */
#define RBX_TCD_STATE_EN 0
#define RBX_TCD_STATE_BIT_LOCK 1
#define RBX_TCD_STATE_RANGE 2
#define RBX_TCD_STATE_PASS_RUN_LSB 8
#define RBX_TCD_STATE_FAIL_RUN_LSB 16

/* EBN0 word: signed estimate in bits 15:0 (LSB 2^-8 dB), VALID in bit 31 */
#define RBX_TCD_EBN0_W 16
#define RBX_TCD_EBN0_VALID 31

/* EVENTS word: bit-lock gains, losses and saturations, 8 bits each */
#define RBX_TCD_EVENTS_LOCK_LSB 0
#define RBX_TCD_EVENTS_LOSS_LSB 8
#define RBX_TCD_EVENTS_SAT_LSB 16

/* soft bits: 6-bit two's complement in tc_tdata[5:0], limited to plus or minus 31 */
#define RBX_TCD_SOFT_W 6
#define RBX_TCD_SOFT_MAX 31
#define RBX_TCD_FIFO_DEPTH 16
#define RBX_TCD_DROP_W 16

/* rbx_racq, block 7 */
#define RBX_RACQ_NCFG 4
#define RBX_RACQ_NSTAT 6

/* word 0: control */
#define RBX_RACQ_W_CTRL 0
#define RBX_RACQ_CTRL_ADDR (RBX_RACQ_BASE + 4u * 0u)
#define RBX_RACQ_CTRL_EN 0
#define RBX_RACQ_CTRL_SHIFT_LSB 4
#define RBX_RACQ_SHIFT_W 4
#define RBX_RACQ_CTRL_LOSS_WIN_LSB 8
#define RBX_RACQ_LOSS_WIN_W 4
#define RBX_RACQ_LOSS_WIN_DEFAULT 3

/* word 1: window length in chips, at least RBX_RACQ_WINDOW_MIN */
#define RBX_RACQ_W_WINDOW 1
#define RBX_RACQ_WINDOW_ADDR (RBX_RACQ_BASE + 4u * 1u)
#define RBX_RACQ_WINDOW_W 24
#define RBX_RACQ_WINDOW_MIN 64

/* word 2: runner-up ratio, unsigned with 8 fraction bits */
#define RBX_RACQ_W_RATIO 2
#define RBX_RACQ_RATIO_ADDR (RBX_RACQ_BASE + 4u * 2u)
#define RBX_RACQ_RATIO_W 16
#define RBX_RACQ_RATIO_FRAC 8

/* word 3: range clock threshold, compared with its best correlation */
#define RBX_RACQ_W_CLK_THR 3
#define RBX_RACQ_CLK_THR_ADDR (RBX_RACQ_BASE + 4u * 3u)
#define RBX_RACQ_THR_W 29

/* fold RAM and correlation widths */
#define RBX_RACQ_BIN_W 24
#define RBX_RACQ_CORR_W 30
#define RBX_RACQ_DEPTH 384

/* status words */
#define RBX_RACQ_S_STATE 0
#define RBX_RACQ_S_STATE_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 0u)
#define RBX_RACQ_S_OFFSET_A 1
#define RBX_RACQ_S_OFFSET_A_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 1u)
#define RBX_RACQ_S_OFFSET_B 2
#define RBX_RACQ_S_OFFSET_B_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 2u)
#define RBX_RACQ_S_COUNTS 3
#define RBX_RACQ_S_COUNTS_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 3u)
#define RBX_RACQ_S_CLOCK_CORR 4
#define RBX_RACQ_S_CLOCK_CORR_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 4u)
#define RBX_RACQ_S_CHIPS 5
#define RBX_RACQ_S_CHIPS_ADDR (RBX_RACQ_BASE + 0x80u + 4u * 5u)

/* status word 0 fields */
#define RBX_RACQ_STATE_LSB 0
#define RBX_RACQ_STATE_OK 4
#define RBX_RACQ_STATE_SAT 5
#define RBX_RACQ_STATE_PASS_LSB 8
#define RBX_RACQ_STATE_MISS_LSB 16

/* sequencer states */
#define RBX_RACQ_ST_IDLE 0u
#define RBX_RACQ_ST_SKIP 1u
#define RBX_RACQ_ST_FOLD 2u
#define RBX_RACQ_ST_EVAL 3u
#define RBX_RACQ_ST_REPORT 4u

/* rbx_rdll, block 8 */
#define RBX_RDLL_NCFG 26
#define RBX_RDLL_NSTAT 12

/* components */
#define RBX_RDLL_NCOMP 6
#define RBX_RDLL_PHASE_W 6
#define RBX_RDLL_LEN_W 7
#define RBX_RDLL_WEIGHT_W 8
#define RBX_RDLL_SEQ_W 64
#define RBX_RDLL_SEL_W 3

/* word 0: control */
#define RBX_RDLL_W_CTRL 0
#define RBX_RDLL_CTRL_ADDR (RBX_RDLL_BASE + 4u * 0u)
#define RBX_RDLL_CTRL_EN 0
#define RBX_RDLL_CTRL_QUARTER 1
#define RBX_RDLL_CTRL_AID_EN 2
#define RBX_RDLL_CTRL_RCLK_LSB 4
#define RBX_RDLL_RCLK_MAX 5u /* RCLK 6 and 7 are refused */
#define RBX_RDLL_CTRL_D_LSB 8
#define RBX_RDLL_D_W 4
#define RBX_RDLL_D_MIN 3
#define RBX_RDLL_D_MAX 10
#define RBX_RDLL_CTRL_AMP_SHIFT_LSB 12
#define RBX_RDLL_AMP_SHIFT_W 4
#define RBX_RDLL_CTRL_LOCK_CNT_LSB 16
#define RBX_RDLL_CTRL_LOSS_CNT_LSB 24
#define RBX_RDLL_CNT_W 8

/* words 1 and 2: nominal code frequency word, unsigned 40 bits */
#define RBX_RDLL_W_FREQ_LO 1
#define RBX_RDLL_FREQ_LO_ADDR (RBX_RDLL_BASE + 4u * 1u)
#define RBX_RDLL_W_FREQ_HI 2
#define RBX_RDLL_FREQ_HI_ADDR (RBX_RDLL_BASE + 4u * 2u)

/* words 3 and 4: loop coefficients */
#define RBX_RDLL_W_K1 3
#define RBX_RDLL_K1_ADDR (RBX_RDLL_BASE + 4u * 3u)
#define RBX_RDLL_W_K2 4
#define RBX_RDLL_K2_ADDR (RBX_RDLL_BASE + 4u * 4u)
#define RBX_RDLL_K_MANT_LSB 0
#define RBX_RDLL_K_MANT_W 16
#define RBX_RDLL_K_SHIFT_LSB 16
#define RBX_RDLL_K_SHIFT_W 6

/* word 5: carrier aiding ratio, signed, LSB 2^-32 */
#define RBX_RDLL_W_AID 5
#define RBX_RDLL_AID_ADDR (RBX_RDLL_BASE + 4u * 5u)
#define RBX_RDLL_AID_W 24
#define RBX_RDLL_AID_FRAC 32

/* words 6 and 7: prompt amplitude floor and lock threshold */
#define RBX_RDLL_W_AMP_FLOOR 6
#define RBX_RDLL_AMP_FLOOR_ADDR (RBX_RDLL_BASE + 4u * 6u)
#define RBX_RDLL_W_LOCK_THR 7
#define RBX_RDLL_LOCK_THR_ADDR (RBX_RDLL_BASE + 4u * 7u)
#define RBX_RDLL_AMP_W 20
#define RBX_RDLL_AMP_FLOOR_MIN 64

/* words 8 to 13: component length and weight */
#define RBX_RDLL_W_COMP0 8
#define RBX_RDLL_COMP0_ADDR (RBX_RDLL_BASE + 4u * 8u)
#define RBX_RDLL_COMP_LEN_LSB 0
#define RBX_RDLL_COMP_WEIGHT_LSB 8

/* words 14 to 25: component sequences, two words each, chip 0 in bit 0 */
#define RBX_RDLL_W_SEQ0 14
#define RBX_RDLL_SEQ0_ADDR (RBX_RDLL_BASE + 4u * 14u)

/* sample path and loop arithmetic */
#define RBX_RDLL_POS_W 15
#define RBX_RDLL_REP_FRAC 13
#define RBX_RDLL_REP_W 15
#define RBX_RDLL_DUMP_W 20
#define RBX_RDLL_DUMP_FRAC 2
#define RBX_RDLL_ERR_W 24
#define RBX_RDLL_ERR_FRAC 16
#define RBX_RDLL_RECIP_W 24
#define RBX_RDLL_RECIP_NUM_W 30
#define RBX_RDLL_AMP_FRAC 8
#define RBX_RDLL_INT_W 64
#define RBX_RDLL_INT_FRAC 24
#define RBX_RDLL_FOLD_W 24

/* ranging sequencer states */
#define RBX_RDLL_ST_CLOCK 0u
#define RBX_RDLL_ST_ACQ 1u
#define RBX_RDLL_ST_TRACK 2u

/* status words */
#define RBX_RDLL_S_STATE 0
#define RBX_RDLL_S_STATE_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 0u)
#define RBX_RDLL_S_FREQ_LO 1
#define RBX_RDLL_S_FREQ_LO_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 1u)
#define RBX_RDLL_S_FREQ_HI 2
#define RBX_RDLL_S_FREQ_HI_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 2u)
#define RBX_RDLL_S_INT_LO 3
#define RBX_RDLL_S_INT_LO_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 3u)
#define RBX_RDLL_S_INT_HI 4
#define RBX_RDLL_S_INT_HI_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 4u)
#define RBX_RDLL_S_AMPLITUDE 5
#define RBX_RDLL_S_AMPLITUDE_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 5u)
#define RBX_RDLL_S_ERROR 6
#define RBX_RDLL_S_ERROR_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 6u)
#define RBX_RDLL_S_RECIP 7
#define RBX_RDLL_S_RECIP_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 7u)
#define RBX_RDLL_S_PHASE_A 8
#define RBX_RDLL_S_PHASE_A_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 8u)
#define RBX_RDLL_S_PHASE_B 9
#define RBX_RDLL_S_PHASE_B_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 9u)
#define RBX_RDLL_S_COUNT_LO 10
#define RBX_RDLL_S_COUNT_LO_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 10u)
#define RBX_RDLL_S_COUNT_HI 11
#define RBX_RDLL_S_COUNT_HI_ADDR (RBX_RDLL_BASE + 0x80u + 4u * 11u)

/* status word 0 fields */
#define RBX_RDLL_STATE_LSB 0
#define RBX_RDLL_STATE_LOCK 2
#define RBX_RDLL_STATE_LOAD_PENDING 3
#define RBX_RDLL_STATE_LOCK_RUN_LSB 8
#define RBX_RDLL_STATE_LOSS_RUN_LSB 16

/* rbx_rgen, block 9 */
#define RBX_RGEN_NCFG 2
#define RBX_RGEN_NSTAT 3

/* word 0: control */
#define RBX_RGEN_W_CTRL 0
#define RBX_RGEN_CTRL_ADDR (RBX_RGEN_BASE + 4u * 0u)
#define RBX_RGEN_CTRL_EN 0

/* word 1: transparent gain, rng_data = phase x GAIN / 2^14 with the phase in 2^-16 cycle */
#define RBX_RGEN_W_GAIN 1
#define RBX_RGEN_GAIN_ADDR (RBX_RGEN_BASE + 4u * 1u)
#define RBX_RGEN_GAIN_LSB 0
#define RBX_RGEN_GAIN_W 16

/* pipeline delay from the DLL outputs to rng_data, clocks */
#define RBX_RGEN_LAT 14

/* edge arithmetic */
#define RBX_RGEN_RECIP_SHIFT 56
#define RBX_RGEN_RECIP_W 26
#define RBX_RGEN_PHASE_DROP 14
#define RBX_RGEN_FRAC_W 12
#define RBX_RGEN_FULL 2047

/* status words */
#define RBX_RGEN_S_STATE 0
#define RBX_RGEN_S_STATE_ADDR (RBX_RGEN_BASE + 0x80u + 4u * 0u)
#define RBX_RGEN_S_COUNT_LO 1
#define RBX_RGEN_S_COUNT_LO_ADDR (RBX_RGEN_BASE + 0x80u + 4u * 1u)
#define RBX_RGEN_S_COUNT_HI 2
#define RBX_RGEN_S_COUNT_HI_ADDR (RBX_RGEN_BASE + 0x80u + 4u * 2u)

/* status word 0 fields */
#define RBX_RGEN_STATE_EN 0
#define RBX_RGEN_STATE_GATE 1
#define RBX_RGEN_STATE_SAT 2
#define RBX_RGEN_STATE_BUILD_LSB 4

/* transparent turnaround: wipe-off sample to rng_data, and to rng_data with every group delay,
   clocks */
#define RBX_RGEN_T_LAT 101
#define RBX_RGEN_T_DELAY 448

/* rbx_dlmod, block 10 */
#define RBX_DLMOD_NCFG 8
#define RBX_DLMOD_NSTAT 2

/* word 0: control */
#define RBX_DLMOD_W_CTRL 0
#define RBX_DLMOD_CTRL_ADDR (RBX_DLMOD_BASE + 4u * 0u)
#define RBX_DLMOD_CTRL_EN 0
#define RBX_DLMOD_CTRL_TM_EN 1
#define RBX_DLMOD_CTRL_TM_SUBCARRIER 2
#define RBX_DLMOD_CTRL_RNG_EN 3

/* words 1 and 2: modulation indices, 10 bits, LSB 2^-9 rad */
#define RBX_DLMOD_W_RNG_INDEX 1
#define RBX_DLMOD_RNG_INDEX_ADDR (RBX_DLMOD_BASE + 4u * 1u)
#define RBX_DLMOD_W_TM_INDEX 2
#define RBX_DLMOD_TM_INDEX_ADDR (RBX_DLMOD_BASE + 4u * 2u)
#define RBX_DLMOD_INDEX_W 10

/* words 3 and 4: telemetry bit and subcarrier NCO words, rate = word * 64 MHz / 2^32 */
#define RBX_DLMOD_W_TM_BIT_FREQ 3
#define RBX_DLMOD_TM_BIT_FREQ_ADDR (RBX_DLMOD_BASE + 4u * 3u)
#define RBX_DLMOD_W_TM_SC_FREQ 4
#define RBX_DLMOD_TM_SC_FREQ_ADDR (RBX_DLMOD_BASE + 4u * 4u)

/* word 5: peak DAC code, 1 to 8191; zero selects full scale */
#define RBX_DLMOD_W_AMPLITUDE 5
#define RBX_DLMOD_AMPLITUDE_ADDR (RBX_DLMOD_BASE + 4u * 5u)
#define RBX_DLMOD_AMPLITUDE_W 13

/* status words */
#define RBX_DLMOD_S_STATE 0
#define RBX_DLMOD_S_STATE_ADDR (RBX_DLMOD_BASE + 0x80u + 4u * 0u)
#define RBX_DLMOD_S_TM_BITS 1
#define RBX_DLMOD_S_TM_BITS_ADDR (RBX_DLMOD_BASE + 0x80u + 4u * 1u)
#define RBX_DLMOD_STATE_EN 0
#define RBX_DLMOD_STATE_TM_BIT 1
#define RBX_DLMOD_STATE_TM_CLK 2

/* clocks from xnco_phase and rng_data to dac_data, and from the applied telemetry bit */
#define RBX_DLMOD_LAT 13
#define RBX_DLMOD_TM_LAT 13

/* rbx_meas, block 11 */
#define RBX_MEAS_NCFG 1
#define RBX_MEAS_NSTAT 16

/* word 0: control */
#define RBX_MEAS_W_CTRL 0
#define RBX_MEAS_CTRL_ADDR (RBX_MEAS_BASE + 4u * 0u)
#define RBX_MEAS_CTRL_EN 0
#define RBX_MEAS_CTRL_PPS_EN 1
#define RBX_MEAS_CTRL_SW_LATCH 2

/* snapshot words */
#define RBX_MEAS_S_SEQ 0
#define RBX_MEAS_S_SEQ_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 0u)
#define RBX_MEAS_S_CARR_CYCLES 1
#define RBX_MEAS_S_CARR_CYCLES_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 1u)
#define RBX_MEAS_S_CARR_FRAC_LO 2
#define RBX_MEAS_S_CARR_FRAC_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 2u)
#define RBX_MEAS_S_CARR_FRAC_HI 3
#define RBX_MEAS_S_CARR_FRAC_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 3u)
#define RBX_MEAS_S_CODE_PHASE_LO 4
#define RBX_MEAS_S_CODE_PHASE_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 4u)
#define RBX_MEAS_S_CODE_PHASE_HI 5
#define RBX_MEAS_S_CODE_PHASE_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 5u)
#define RBX_MEAS_S_CHIP_FRAC 6
#define RBX_MEAS_S_CHIP_FRAC_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 6u)
#define RBX_MEAS_S_CHIPS_LO 7
#define RBX_MEAS_S_CHIPS_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 7u)
#define RBX_MEAS_S_CHIPS_HI 8
#define RBX_MEAS_S_CHIPS_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 8u)
#define RBX_MEAS_S_DOPPLER_LO 9
#define RBX_MEAS_S_DOPPLER_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 9u)
#define RBX_MEAS_S_DOPPLER_HI 10
#define RBX_MEAS_S_DOPPLER_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 10u)
#define RBX_MEAS_S_RATE_LO 11
#define RBX_MEAS_S_RATE_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 11u)
#define RBX_MEAS_S_RATE_HI 12
#define RBX_MEAS_S_RATE_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 12u)
#define RBX_MEAS_S_TAG_LO 13
#define RBX_MEAS_S_TAG_LO_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 13u)
#define RBX_MEAS_S_TAG_HI 14
#define RBX_MEAS_S_TAG_HI_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 14u)
#define RBX_MEAS_S_STATE 15
#define RBX_MEAS_S_STATE_ADDR (RBX_MEAS_BASE + 0x80u + 4u * 15u)

/* SEQ word fields; a read of SEQ marks the snapshot as read */
#define RBX_MEAS_SEQ_NUM_LSB 0
#define RBX_MEAS_SEQ_NUM_W 16
#define RBX_MEAS_SEQ_PPS 16
#define RBX_MEAS_SEQ_SW 17
#define RBX_MEAS_SEQ_LOST 18

/* STATE word fields */
#define RBX_MEAS_STATE_EN 0
#define RBX_MEAS_STATE_PPS_EN 1
#define RBX_MEAS_STATE_UNREAD 2
#define RBX_MEAS_STATE_BUILD_LSB 4

/* clocks from the edge that samples pps high to the latch clock */
#define RBX_MEAS_PPS_DELAY 2

/* reference selection, block 12, with CHANNELS = 2 only */
#define RBX_REF_NCFG 1
#define RBX_REF_NSTAT 2

/* word 0: policy, no EN bit; MODE 3 is refused */
#define RBX_REF_W_POLICY 0
#define RBX_REF_POLICY_ADDR (RBX_REF_BASE + 4u * 0u)
#define RBX_REF_POLICY_MODE_LSB 0
#define RBX_REF_POLICY_MODE_W 2
#define RBX_REF_POLICY_PREF 4
#define RBX_REF_MODE_CH0 0u
#define RBX_REF_MODE_CH1 1u
#define RBX_REF_MODE_AUTO 2u

/* status words */
#define RBX_REF_S_STATE 0
#define RBX_REF_S_STATE_ADDR (RBX_REF_BASE + 0x80u + 4u * 0u)
#define RBX_REF_S_CHANGES 1
#define RBX_REF_S_CHANGES_ADDR (RBX_REF_BASE + 0x80u + 4u * 1u)

/* STATE word fields */
#define RBX_REF_STATE_ACTIVE 0
#define RBX_REF_STATE_LOCK0 1
#define RBX_REF_STATE_LOCK1 2
#define RBX_REF_STATE_MODE_LSB 4
#define RBX_REF_STATE_PREF 6
#endif /* RBX_REGS_H */
