#ifndef UB_LLRF_REGS_H
#define UB_LLRF_REGS_H

/* BLOCK */
#define UB_ID_VALUE 0x55424C52u
#define UB_REVISION 0x0005u
#define UB_CAPTURE_WAIT_STATES 2u
#define UB_CAPTURE_WORDS 4096u
#define UB_FF_TABLE_WAIT_STATES 6u
#define UB_FF_TABLE_ENTRIES 1024u
#define UB_PULSE_TABLE_WAIT_STATES 5u
#define UB_PULSE_SEGMENTS 64u

/* REGIONS */
/* A register address is its region base plus its offset (UB_CHAN_BASE(2) + UB_REG_SP_AMP). */
#define UB_GLOBAL_BASE 0x00000u
#define UB_CTRL_BASE 0x01000u
#define UB_SYNTH_BASE 0x02000u
#define UB_CHAN_STRIDE 0x00400u
#define UB_CHAN_BASE(k) (0x04000u + UB_CHAN_STRIDE * (unsigned)(k))
#define UB_CHAN_LOCAL 0x00100u
#define UB_CAPTURE_STRIDE 0x04000u
#define UB_CAPTURE_BASE(k) (0x20000u + UB_CAPTURE_STRIDE * (unsigned)(k))
#define UB_FF_TABLE_STRIDE 0x02000u
#define UB_FF_TABLE_BASE(k) (0x10000u + UB_FF_TABLE_STRIDE * (unsigned)(k))
#define UB_PULSE_TABLE_STRIDE 0x00800u
#define UB_PULSE_TABLE_BASE(k) (0x1C000u + UB_PULSE_TABLE_STRIDE * (unsigned)(k))

/* FEEDFORWARD TABLE WINDOW */
/* Word offsets of entry e (UB_FF_TABLE_BASE(1) + UB_FF_TABLE_Q(5)). Reading the I word first
   makes the following Q word read return the same entry, even across a swap. */
#define UB_FF_TABLE_I(e) (8u * (unsigned)(e))
#define UB_FF_TABLE_Q(e) (8u * (unsigned)(e) + 4u)

/* PULSE TABLE WINDOW */
/* Word w of segment j of half h sits at UB_PULSE_TABLE_BASE(k) + UB_PULSE_TABLE_HALF(h)
   + UB_PULSE_TABLE_SEGMENT(j) + UB_PULSE_TABLE_WORD(w). Words 0 to 2 are held until word 3
   lands the whole segment, so word 3 goes last. Only the shadow half takes writes, and none
   while a swap is pending. */
#define UB_PULSE_TABLE_HALF(h) (0x400u * (unsigned)(h))
#define UB_PULSE_TABLE_SEGMENT(j) (0x010u * (unsigned)(j))
#define UB_PULSE_TABLE_WORD(w) (4u * (unsigned)(w))
#define UB_PULSE_WORDS 4u
#define UB_PULSE_LAST_WORD 3u

/* GLOBAL REGISTERS */
#define UB_REG_ID 0x000u
#define UB_REG_BUILD 0x004u
#define UB_REG_COMMIT 0x008u
#define UB_REG_STATUS 0x010u
#define UB_REG_IRQ_ENABLE 0x014u
#define UB_REG_OVR_STATUS 0x018u
#define UB_REG_OVR_IRQ_ENABLE 0x01Cu
#define UB_REG_TIMESTAMP_LO 0x020u
#define UB_REG_TIMESTAMP_HI 0x024u
#define UB_REG_DROPOUT_COUNT 0x028u
#define UB_REG_PLL_STATE 0x030u
#define UB_REG_PLL_FREQ_LO 0x034u
#define UB_REG_PLL_FREQ_HI 0x038u
#define UB_REG_PLL_DETECTOR 0x03Cu
#define UB_REG_REF_POWER 0x040u
#define UB_REG_ROT_STATE 0x044u
#define UB_REG_FF_TRIGGER 0x048u

/* CONTROL BANK */
#define UB_REG_CTRL 0x000u
#define UB_REG_PLL_KP 0x004u
#define UB_REG_PLL_KI 0x008u
#define UB_REG_PLL_CORR_LIMIT 0x00Cu
#define UB_REG_PLL_LOCK_THRESHOLD 0x010u
#define UB_REG_MON_LOW 0x014u
#define UB_REG_MON_HIGH 0x018u
#define UB_REG_MON_DEBOUNCE 0x01Cu
#define UB_REG_HOLD_HISTORY 0x020u
#define UB_REG_HOLD_QUALIFY 0x024u
#define UB_REG_REF_TAP_RE(t) (0x040u + 8u * (unsigned)(t))
#define UB_REG_REF_TAP_IM(t) (0x044u + 8u * (unsigned)(t))
#define UB_REG_FE_TRIM(i) (0x080u + 4u * (unsigned)(i))

/* SYNTHESIZER BANK */
#define UB_REG_FREQ_LO 0x000u
#define UB_REG_FREQ_HI 0x004u
#define UB_REG_ROT_STEP 0x008u
#define UB_REG_ROT_COUNT 0x00Cu
#define UB_REG_ROT_INTERVAL 0x010u
#define UB_REG_ROT_START 0x014u

/* CHANNEL BANK */
#define UB_REG_CH_CTRL 0x000u
#define UB_REG_SP_AMP 0x004u
#define UB_REG_SP_PHASE 0x008u
#define UB_REG_RAMP_AMP_STEP 0x00Cu
#define UB_REG_RAMP_PHASE_STEP 0x010u
#define UB_REG_KP_RE 0x014u
#define UB_REG_KP_IM 0x018u
#define UB_REG_KI_RE 0x01Cu
#define UB_REG_KI_IM 0x020u
#define UB_REG_AP_KP_AMP 0x024u
#define UB_REG_AP_KP_PHASE 0x028u
#define UB_REG_AP_KI_AMP 0x02Cu
#define UB_REG_AP_KI_PHASE 0x030u
#define UB_REG_INT_LIMIT 0x034u
#define UB_REG_OUT_LIMIT 0x038u
#define UB_REG_RATIO 0x03Cu
#define UB_REG_CAV_TAP_RE(t) (0x040u + 8u * (unsigned)(t))
#define UB_REG_CAV_TAP_IM(t) (0x044u + 8u * (unsigned)(t))
#define UB_REG_FWD_TAP_RE(t) (0x058u + 8u * (unsigned)(t))
#define UB_REG_FWD_TAP_IM(t) (0x05Cu + 8u * (unsigned)(t))
#define UB_REG_COLLAPSE_THRESHOLD 0x070u
#define UB_REG_COLLAPSE_FRAMES 0x074u
#define UB_REG_FWD_THRESHOLD 0x078u
#define UB_REG_FWD_FRAMES 0x07Cu
#define UB_REG_TUNER_CTRL 0x080u
#define UB_REG_TUNER_SETPOINT 0x084u
#define UB_REG_TUNER_DEADBAND 0x088u
#define UB_REG_TUNER_PULSE 0x08Cu
#define UB_REG_TUNER_MIN_AMP 0x090u
#define UB_REG_CAPTURE_CTRL 0x094u
#define UB_REG_SEL_PHASE 0x098u
#define UB_REG_SEL_DELAY 0x09Cu
#define UB_REG_SEL_MIN_AMP 0x0A0u
#define UB_REG_SEL_AVG_LOG2 0x0A4u
#define UB_REG_SEL_WINDOW 0x0A8u
#define UB_REG_SEL_TUNER_DEADBAND 0x0ACu
#define UB_REG_FF_CTRL 0x0B0u
#define UB_REG_FF_ENTRY_LOG2 0x0B4u
#define UB_REG_FF_LENGTH 0x0B8u
#define UB_REG_FF_DELAY 0x0BCu
#define UB_REG_FF_ADVANCE 0x0C0u
#define UB_REG_FF_GAIN_RE 0x0C4u
#define UB_REG_FF_GAIN_IM 0x0C8u
#define UB_REG_FF_LEAK 0x0CCu
#define UB_REG_FF_LIMIT 0x0D0u
#define UB_REG_FF_ERR_LIMIT 0x0D4u
#define UB_REG_VS_CTRL 0x0D8u
#define UB_REG_PULSE_CTRL 0x0DCu
#define UB_REG_PULSE_DELAY 0x0E0u

/* CHANNEL LOCAL REGISTERS */
#define UB_REG_CH_STATUS 0x100u
#define UB_REG_CH_IRQ_ENABLE 0x104u
#define UB_REG_CH_STATE 0x108u
#define UB_REG_TRIP_CAUSE 0x10Cu
#define UB_REG_TRIP_TIME_LO 0x110u
#define UB_REG_TRIP_TIME_HI 0x114u
#define UB_REG_REARM 0x118u
#define UB_REG_CAPTURE_CMD 0x11Cu
#define UB_REG_CAPTURE_POINTER 0x120u
#define UB_REG_TUNER_STEPS 0x124u
#define UB_REG_CAV_AMP 0x128u
#define UB_REG_CAV_PHASE 0x12Cu
#define UB_REG_FWD_AMP 0x130u
#define UB_REG_FWD_PHASE 0x134u
#define UB_REG_DRIVE_I 0x138u
#define UB_REG_DRIVE_Q 0x13Cu
#define UB_REG_SEL_FREQ 0x140u
#define UB_REG_FF_CMD 0x144u
#define UB_REG_FF_STATE 0x148u
#define UB_REG_FF_COUNT 0x14Cu
#define UB_REG_FF_CAUSE 0x150u
#define UB_REG_VS_AMP 0x154u
#define UB_REG_VS_PHASE 0x158u
#define UB_REG_PULSE_CMD 0x15Cu
#define UB_REG_PULSE_STATE 0x160u
#define UB_REG_PULSE_COUNT 0x164u

/* BUILD */
#define UB_BUILD_CHANNELS_SHIFT 0u
#define UB_BUILD_CHANNELS_MASK 0x000000FFu
#define UB_BUILD_INPUTS_SHIFT 8u
#define UB_BUILD_INPUTS_MASK 0x0000FF00u
#define UB_BUILD_REVISION_SHIFT 16u
#define UB_BUILD_REVISION_MASK 0xFFFF0000u

/* COMMIT */
#define UB_COMMIT_CTRL (1u << 0)
#define UB_COMMIT_SYNTH (1u << 1)
#define UB_COMMIT_CHAN(k) (1u << (8u + (unsigned)(k)))

/* STATUS AND IRQ_ENABLE */
#define UB_STATUS_PLL_UNLOCK (1u << 0)
#define UB_STATUS_REF_LOSS (1u << 1)
#define UB_STATUS_REF_RETURN (1u << 2)
#define UB_STATUS_ROT_DONE (1u << 3)
#define UB_STATUS_ROT_REFUSED (1u << 4)

/* PLL_STATE */
#define UB_PLL_STATE_LOCKED (1u << 0)
#define UB_PLL_STATE_HOLD (1u << 1)
#define UB_PLL_STATE_REF_PRESENT (1u << 2)
#define UB_PLL_STATE_ENABLED (1u << 3)

/* ROT_STATE */
#define UB_ROT_STATE_BUSY (1u << 0)
#define UB_ROT_STATE_REMAINING_SHIFT 16u
#define UB_ROT_STATE_REMAINING_MASK 0xFFFF0000u

/* FF_TRIGGER */
#define UB_FF_TRIGGER (1u << 0)

/* CONTROL BANK FIELDS */
#define UB_CTRL_PLL_ENABLE (1u << 0)
#define UB_FE_TRIM_OFFSET_SHIFT 0u
#define UB_FE_TRIM_OFFSET_MASK 0x0000FFFFu
#define UB_FE_TRIM_GAIN_SHIFT 16u
#define UB_FE_TRIM_GAIN_MASK 0xFFFF0000u

/* SYNTHESIZER BANK FIELDS */
#define UB_FREQ_HI_MASK 0x0000FFFFu
#define UB_ROT_START (1u << 0)

/* CHANNEL BANK FIELDS */
/* Mode value 3 is reserved, and a CH_CTRL write carrying it is refused. */
#define UB_CH_CTRL_MODE_SHIFT 0u
#define UB_CH_CTRL_MODE_MASK 0x00000003u
#define UB_CH_CTRL_MODE_IQ 0u
#define UB_CH_CTRL_MODE_AP 1u
#define UB_CH_CTRL_MODE_SEL 2u
#define UB_RATIO_P_SHIFT 0u
#define UB_RATIO_P_MASK 0x0000001Fu
#define UB_RATIO_Q_SHIFT 8u
#define UB_RATIO_Q_MASK 0x00001F00u
#define UB_RATIO_ALIGN_SHIFT 16u
#define UB_RATIO_ALIGN_MASK 0x001F0000u
#define UB_TUNER_CTRL_ENABLE (1u << 0)
#define UB_TUNER_CTRL_AVG_SHIFT 4u
#define UB_TUNER_CTRL_AVG_MASK 0x000000F0u
#define UB_TUNER_PULSE_WIDTH_SHIFT 0u
#define UB_TUNER_PULSE_WIDTH_MASK 0x0000FFFFu
#define UB_TUNER_PULSE_INTERVAL_SHIFT 16u
#define UB_TUNER_PULSE_INTERVAL_MASK 0xFFFF0000u
#define UB_CAPTURE_CTRL_SOURCE_SHIFT 0u
#define UB_CAPTURE_CTRL_SOURCE_MASK 0x00000003u
#define UB_CAPTURE_CTRL_SOURCE_CAVITY 0u
#define UB_CAPTURE_CTRL_SOURCE_FORWARD 1u
#define UB_CAPTURE_CTRL_SOURCE_DRIVE 2u
#define UB_CAPTURE_CTRL_SOURCE_SUM 3u
#define UB_CAPTURE_CTRL_DECIM_SHIFT 4u
#define UB_CAPTURE_CTRL_DECIM_MASK 0x000000F0u
#define UB_CAPTURE_CTRL_POST_SHIFT 16u
#define UB_CAPTURE_CTRL_POST_MASK 0x0FFF0000u
#define UB_FF_CTRL_ENABLE (1u << 0)
#define UB_FF_CTRL_LEARN (1u << 1)
#define UB_FF_CTRL_SMOOTH (1u << 2)
/* A write outside these limits is refused and leaves the register as it was. */
#define UB_FF_ENTRY_LOG2_MAX 7u
#define UB_FF_LENGTH_MIN 1u
#define UB_FF_LENGTH_MAX 1024u
#define UB_FF_ADVANCE_MAX 63u
#define UB_FF_LEAK_MAX 14u
/* A VS_CTRL write whose leader is not a channel of the build is refused whole. */
#define UB_VS_CTRL_LEADER_SHIFT 0u
#define UB_VS_CTRL_LEADER_MASK 0x00000007u
#define UB_VS_CTRL_SHIFT_SHIFT 4u
#define UB_VS_CTRL_SHIFT_MASK 0x00000030u
/* A bank never holds SEL with pulsed operation. A PULSE_CTRL write with enable set is refused
   while the shadow mode is SEL, and so is a CH_CTRL write of SEL while the shadow enable is set. */
#define UB_PULSE_CTRL_ENABLE (1u << 0)
#define UB_PULSE_CTRL_CAPTURE (1u << 1)
#define UB_PULSE_DELAY_MASK 0x0000FFFFu

/* CHANNEL LOCAL FIELDS */
#define UB_CH_STATUS_TRIP (1u << 0)
#define UB_CH_STATUS_REARM_REFUSED (1u << 1)
#define UB_CH_STATUS_RATIO_REFUSED (1u << 2)
#define UB_CH_STATUS_CAPTURE_FROZEN (1u << 3)
#define UB_CH_STATUS_TUNER_LIMIT (1u << 4)
#define UB_CH_STATUS_SEL_IN_WINDOW (1u << 5)
#define UB_CH_STATUS_FF_LEARNED (1u << 6)
#define UB_CH_STATUS_FF_DROPPED (1u << 7)
#define UB_CH_STATUS_FF_REFUSED (1u << 8)
#define UB_CH_STATUS_VS_OVERFLOW (1u << 9)
#define UB_CH_STATUS_GROUP_TRIP (1u << 10)
#define UB_CH_STATUS_REARM_GROUP (1u << 11)
#define UB_CH_STATUS_PULSE_ENDED (1u << 12)
#define UB_CH_STATUS_PULSE_STOPPED (1u << 13)
#define UB_CH_STATUS_PULSE_REFUSED (1u << 14)
#define UB_CH_STATUS_CAPTURE_REPLACED (1u << 15)
#define UB_CH_STATE_TRIPPED (1u << 0)
#define UB_CH_STATE_ESTABLISHED (1u << 1)
#define UB_CH_STATE_MODE (1u << 2)
#define UB_CH_STATE_CAPTURE_FROZEN (1u << 3)
#define UB_CH_STATE_TUNER_MOVING (1u << 4)
#define UB_CH_STATE_RATIO_PENDING (1u << 5)
/* The active mode is the pair (UB_CH_STATE_MODE_HIGH, UB_CH_STATE_MODE), high bit first. */
#define UB_CH_STATE_MODE_HIGH (1u << 6)
#define UB_CH_STATE_SEL_VALID (1u << 7)
#define UB_CH_STATE_SEL_IN_WINDOW (1u << 8)
#define UB_CH_STATE_ROLE_SHIFT 9u
#define UB_CH_STATE_ROLE_MASK 0x00000600u
#define UB_CH_STATE_ROLE_STANDALONE 0u
#define UB_CH_STATE_ROLE_LEADER 1u
#define UB_CH_STATE_ROLE_FOLLOWER 2u
#define UB_CH_STATE_ROLE_INVALID 3u
#define UB_TRIP_CAUSE_FIRST_SHIFT 0u
#define UB_TRIP_CAUSE_FIRST_MASK 0x0000000Fu
#define UB_TRIP_CAUSE_ALL_SHIFT 4u
#define UB_TRIP_CAUSE_ALL_MASK 0x000000F0u
#define UB_TRIP_CAUSE_INTERLOCK 1u
#define UB_TRIP_CAUSE_COLLAPSE 2u
#define UB_TRIP_CAUSE_FORWARD 4u
#define UB_TRIP_CAUSE_GROUP 8u
#define UB_REARM (1u << 0)
#define UB_CAPTURE_CMD_TRIGGER (1u << 0)
#define UB_CAPTURE_CMD_REARM (1u << 1)
#define UB_CAPTURE_POINTER_MASK 0x00000FFFu
#define UB_FF_CMD_CLEAR (1u << 0)
#define UB_FF_STATE_SHIFT 0u
#define UB_FF_STATE_MASK 0x00000007u
#define UB_FF_STATE_IDLE 0u
#define UB_FF_STATE_DELAY 1u
#define UB_FF_STATE_PLAY 2u
#define UB_FF_STATE_OBSERVE 3u
#define UB_FF_STATE_TAIL 4u
#define UB_FF_STATE_ACTIVE_HALF (1u << 4)
#define UB_FF_STATE_PENDING (1u << 5)
#define UB_FF_STATE_BUSY (1u << 6)
#define UB_FF_COUNT_PULSES_SHIFT 0u
#define UB_FF_COUNT_PULSES_MASK 0x0000FFFFu
#define UB_FF_COUNT_LEARNED_SHIFT 16u
#define UB_FF_COUNT_LEARNED_MASK 0xFFFF0000u
#define UB_FF_CAUSE_TRIP (1u << 0)
#define UB_FF_CAUSE_MODE (1u << 1)
#define UB_FF_CAUSE_HOLD (1u << 2)
#define UB_FF_CAUSE_ERR_LIMIT (1u << 3)
#define UB_FF_CAUSE_CLEAR (1u << 4)
#define UB_FF_CAUSE_DISABLE (1u << 5)
#define UB_FF_CAUSE_RATIO (1u << 6)
#define UB_FF_CAUSE_PULSE (1u << 7)
#define UB_PULSE_CMD_SWAP (1u << 0)
/* UB_PULSE_STATE_SEGMENT is a state value. Its _SHIFT and _MASK pair holds the segment index. */
#define UB_PULSE_STATE_SHIFT 0u
#define UB_PULSE_STATE_MASK 0x00000003u
#define UB_PULSE_STATE_IDLE 0u
#define UB_PULSE_STATE_DELAY 1u
#define UB_PULSE_STATE_SEGMENT 2u
#define UB_PULSE_STATE_SEGMENT_SHIFT 8u
#define UB_PULSE_STATE_SEGMENT_MASK 0x00003F00u
#define UB_PULSE_STATE_ACTIVE_HALF (1u << 16)
#define UB_PULSE_STATE_VALID (1u << 17)
#define UB_PULSE_STATE_PENDING (1u << 18)
#define UB_PULSE_STATE_BUSY (1u << 19)

/* PULSE TABLE WORDS */
/* Word 0 holds the amplitude target and duration bits 13:0, word 1 the phase target, duration
   bits 19:14 and the flags, word 2 the amplitude step and word 3 the phase step. A segment lasts
   1 to UB_PULSE_DURATION_MAX frames, and a word 3 write that would land a zero duration is
   refused. */
#define UB_PULSE_VALUE_SHIFT 0u
#define UB_PULSE_VALUE_MASK 0x0003FFFFu
#define UB_PULSE_DURATION_SHIFT 18u
#define UB_PULSE_DURATION_LOW_BITS 14u
#define UB_PULSE_DURATION_LOW_MASK 0xFFFC0000u
#define UB_PULSE_DURATION_HIGH_MASK 0x00FC0000u
#define UB_PULSE_DURATION_MAX 0x000FFFFFu
#define UB_PULSE_COLLAPSE (1u << 24)
#define UB_PULSE_TUNER (1u << 25)
#define UB_PULSE_LAST (1u << 26)

/* RESET VALUES THAT ARE NOT ZERO */
/* Taps reset to unity in the real part of tap 0. */
#define UB_MON_DEBOUNCE_RESET 16u
#define UB_HOLD_HISTORY_RESET 2u
#define UB_TAP_RE0_RESET 0x00010000u
#define UB_FE_TRIM_RESET 0x80000000u
#define UB_ROT_INTERVAL_RESET 1u
#define UB_INT_LIMIT_RESET 0x0001FFFFu
#define UB_OUT_LIMIT_RESET 0x0001FFFFu
#define UB_RATIO_RESET 0x00000101u
#define UB_FWD_THRESHOLD_RESET 0x0003FFFFu
#define UB_FF_LENGTH_RESET 1u
#define UB_FF_LIMIT_RESET 0x0001FFFFu
/* Channel k resets as its own leader. */
#define UB_VS_CTRL_RESET(k) ((unsigned)(k) << UB_VS_CTRL_LEADER_SHIFT)

#endif
