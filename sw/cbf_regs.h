/* Colonia-BF registers, descriptor and completion record layout */
#ifndef CBF_REGS_H
#define CBF_REGS_H

#include <stdint.h>

/*
 * Fields are given as a shift and a mask in place, so a field reads as
 * (value & MASK) >> SHIFT. Descriptor and record fields are given by the byte
 * offset of their 32-bit little-endian word. Single-bit fields have a mask only.
 */
#define CBF_FIELD_GET(value, field) (((value) & field##_MASK) >> field##_SHIFT)
#define CBF_FIELD_PUT(value, field) (((uint32_t)(value) << field##_SHIFT) & field##_MASK)

/* Register offsets in the 4 KiB APB region */
#define CBF_REG_ID 0x000u
#define CBF_REG_PARAM 0x004u
#define CBF_REG_CTRL 0x008u
#define CBF_REG_STATUS 0x00Cu
#define CBF_REG_IRQ_STATUS 0x010u
#define CBF_REG_IRQ_ENABLE 0x014u
#define CBF_REG_ACQ_LENGTH 0x018u
#define CBF_REG_ACQ_BASE_LOW 0x020u
#define CBF_REG_ACQ_BASE_HIGH 0x024u
#define CBF_REG_DESC_BASE_LOW 0x028u
#define CBF_REG_DESC_BASE_HIGH 0x02Cu
#define CBF_REG_DESC_SIZE 0x030u
#define CBF_REG_DESC_HEAD 0x034u
#define CBF_REG_DESC_TAIL 0x038u
#define CBF_REG_CPL_BASE_LOW 0x040u
#define CBF_REG_CPL_BASE_HIGH 0x044u
#define CBF_REG_CPL_SIZE 0x048u
#define CBF_REG_CPL_HEAD 0x04Cu
#define CBF_REG_CPL_TAIL 0x050u
#define CBF_REG_ACQ_FREE 0x058u
#define CBF_REG_CNT_CAPTURED 0x060u
#define CBF_REG_CNT_DROP_RING 0x064u
#define CBF_REG_CNT_DROP_FIFO 0x068u
#define CBF_REG_CNT_WRITE_ERR 0x06Cu
#define CBF_REG_CNT_DISCARDED 0x070u
#define CBF_REG_CNT_IGNORED_FRAMES 0x074u
#define CBF_REG_CNT_CAPTURE_SAT 0x078u
#define CBF_REG_CNT_OUT_SAT 0x07Cu
#define CBF_REG_CNT_ENSEMBLES 0x080u
#define CBF_REG_CNT_ABORTED 0x084u
#define CBF_REG_PERF_CYCLES 0x090u
#define CBF_REG_PERF_BUSY 0x094u
#define CBF_REG_PERF_STARVED 0x098u
#define CBF_REG_PERF_ANGLES 0x09Cu
#define CBF_REG_PERF_STALL_ROWS 0x0A0u
#define CBF_REG_PERF_STALL_OUT 0x0A4u
#define CBF_REG_PERF_STALL_DELAY 0x0A8u
#define CBF_REG_PERF_IDLE 0x0ACu
#define CBF_REG_OFFSET(channel) (0x100u + 4u * (unsigned)(channel))
#define CBF_REG_MASK(word) (0x300u + 4u * (unsigned)(word))
#define CBF_REG_EQ_COEF(index) (0x310u + 4u * (unsigned)(index))
#define CBF_REG_INTERP_COEF(phase, tap) \
  (0x400u + 32u * (unsigned)(phase) + 4u * (unsigned)(tap))

/* ID; software checks the coefficient map before it writes INTERP_COEF */
#define CBF_ID_VALUE 0xCBF00311u
#define CBF_ID_RELEASE_SHIFT 0
#define CBF_ID_RELEASE_MASK 0x000000FFu
#define CBF_ID_COEF_MAP_SHIFT 8
#define CBF_ID_COEF_MAP_MASK 0x0000FF00u
#define CBF_ID_BLOCK_SHIFT 16
#define CBF_ID_BLOCK_MASK 0xFFFF0000u
#define CBF_ID_BLOCK 0xCBF0u
#define CBF_ID_COEF_MAP 3u

/* PARAM */
#define CBF_PARAM_CHANNELS_SHIFT 0
#define CBF_PARAM_CHANNELS_MASK 0x000000FFu
#define CBF_PARAM_DEPTHS_SHIFT 8
#define CBF_PARAM_DEPTHS_MASK 0x0000FF00u
#define CBF_PARAM_SLOTS_SHIFT 16
#define CBF_PARAM_SLOTS_MASK 0x00FF0000u
#define CBF_PARAM_ANGLES_SHIFT 24
#define CBF_PARAM_ANGLES_MASK 0x7F000000u
#define CBF_PARAM_HALF_PITCH_SHIFT 31
#define CBF_PARAM_HALF_PITCH_MASK 0x80000000u

/* CTRL; ARM, DISARM and RESUME act when written as 1 and read 0 */
#define CBF_CTRL_ENABLE_MASK 0x00000001u
#define CBF_CTRL_ARM_MASK 0x00000002u
#define CBF_CTRL_DISARM_MASK 0x00000004u
#define CBF_CTRL_RESUME_MASK 0x00000008u

/* STATUS */
#define CBF_STATUS_ARMED_MASK 0x00000001u
#define CBF_STATUS_ARMING_MASK 0x00000002u
#define CBF_STATUS_HALTED_MASK 0x00000004u
#define CBF_STATUS_HALT_CAUSE_SHIFT 3
#define CBF_STATUS_HALT_CAUSE_MASK 0x00000038u
#define CBF_STATUS_BUSY_MASK 0x00000040u
#define CBF_STATUS_EPOCH_SHIFT 8
#define CBF_STATUS_EPOCH_MASK 0x0000FF00u

/* STATUS.HALT_CAUSE values */
#define CBF_HALT_NONE 0u
#define CBF_HALT_BAD_COUNT 1u
#define CBF_HALT_READ_ERROR 2u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define CBF_IRQ_RECORD_MASK 0x00000001u
#define CBF_IRQ_HALT_MASK 0x00000002u
#define CBF_IRQ_DROP_MASK 0x00000004u
#define CBF_IRQ_DISCARD_MASK 0x00000008u
#define CBF_IRQ_ERROR_MASK 0x00000010u
#define CBF_IRQ_ALL_MASK 0x0000001Fu

/* ACQ_LENGTH; 0 and values above 4096 are taken as 4096 */
#define CBF_ACQ_LENGTH_SHIFT 0
#define CBF_ACQ_LENGTH_MASK 0x00001FFFu
#define CBF_ACQ_LENGTH_RESET 2560u

/* Base registers: the low word holds the aligned address bits in place */
#define CBF_ACQ_BASE_LOW_MASK 0xFFF00000u
#define CBF_RING_BASE_LOW_MASK 0xFFFFF000u
#define CBF_BASE_HIGH_SHIFT 0
#define CBF_BASE_HIGH_MASK 0x000000FFu

/* DESC_SIZE, DESC_HEAD, DESC_TAIL, CPL_SIZE, CPL_HEAD, CPL_TAIL */
#define CBF_RING_INDEX_SHIFT 0
#define CBF_RING_INDEX_MASK 0x0000FFFFu

/* ACQ_FREE; a read restarts FREE_MIN */
#define CBF_ACQ_FREE_SHIFT 0
#define CBF_ACQ_FREE_MASK 0x0000007Fu
#define CBF_ACQ_FREE_MIN_SHIFT 8
#define CBF_ACQ_FREE_MIN_MASK 0x00007F00u
#define CBF_ACQ_FREE_RESET 0x00004040u

/* OFFSET, two's complement */
#define CBF_OFFSET_SHIFT 0
#define CBF_OFFSET_MASK 0x00003FFFu

/* EQ_COEF and INTERP_COEF, signed Q1.10 */
#define CBF_COEF_SHIFT 0
#define CBF_COEF_MASK 0x00000FFFu
#define CBF_COEF_ONE 1024u
#define CBF_EQ_COEFS 3u

/*
 * Interpolation filter: 64 phases of 6 taps, of which phases 0 to 32 are stored.
 * Phase p above 32 uses the taps of phase 64 - p in reverse order. Tap j of a
 * phase weighs row n - 2 + j. A stored set spans eight register words, and the
 * words of j = 6 and 7 are reserved: they read 0 and writes to them are ignored.
 */
#define CBF_INTERP_PHASES 64u
#define CBF_INTERP_SETS 33u
#define CBF_INTERP_TAPS 6u
#define CBF_INTERP_TAP_LEAD 2u
#define CBF_INTERP_SET_WORDS 8u

/* Build sizes; channels as read from PARAM */
#define CBF_MASK_WORDS(channels) (((unsigned)(channels) + 31u) / 32u)
#define CBF_NUM_SLOTS 64u
#define CBF_MAX_ANGLES 32u
#define CBF_MAX_SAMPLES 4096u

/* Memory layout */
#define CBF_SLOT_BYTES 0x00100000u
#define CBF_RF_ROW_BYTES(channels) ((((unsigned)(channels) + 31u) / 32u) * 64u)
#define CBF_IMAGE_ROW_BYTES(channels) (2u * (unsigned)(channels))
#define CBF_ACQ_BASE_ALIGN 0x00100000u
#define CBF_RING_BASE_ALIGN 0x00001000u
#define CBF_IMAGE_BASE_ALIGN 0x00001000u

/* Descriptor: 512 bytes, word offsets in bytes */
#define CBF_DESC_BYTES 512u
#define CBF_DESC_WORD_ANGLES 0x000u
#define CBF_DESC_NUM_ANGLES_SHIFT 0
#define CBF_DESC_NUM_ANGLES_MASK 0x0000003Fu
#define CBF_DESC_WORD_SCALE 0x004u
#define CBF_DESC_K_SHIFT 0
#define CBF_DESC_K_MASK 0x0000FFFFu
#define CBF_DESC_FNUM_SHIFT 16
#define CBF_DESC_FNUM_MASK 0x00FF0000u
#define CBF_DESC_OUT_SHIFT_SHIFT 24
#define CBF_DESC_OUT_SHIFT_MASK 0x0F000000u
#define CBF_DESC_WORD_T0 0x008u
#define CBF_DESC_T0_SHIFT 0
#define CBF_DESC_T0_MASK 0x001FFFFFu
#define CBF_DESC_WORD_ROWS 0x00Cu
#define CBF_DESC_FIRST_ROW_SHIFT 0
#define CBF_DESC_FIRST_ROW_MASK 0x00000FFFu
#define CBF_DESC_ROW_COUNT_SHIFT 16
#define CBF_DESC_ROW_COUNT_MASK 0x1FFF0000u
#define CBF_DESC_PITCH_SHIFT 30
#define CBF_DESC_PITCH_MASK 0xC0000000u
#define CBF_DESC_PITCH_FULL 0u
#define CBF_DESC_PITCH_HALF 1u
#define CBF_DESC_WORD_IMAGE_BASE_LOW 0x010u
#define CBF_DESC_WORD_IMAGE_BASE_HIGH 0x014u
#define CBF_DESC_WORD_FLAGS 0x018u
#define CBF_DESC_IRQ_MASK 0x00000001u
#define CBF_DESC_WORD_USER 0x01Cu
#define CBF_DESC_WORD_SIN(angle) (0x040u + 8u * (unsigned)(angle))
#define CBF_DESC_WORD_COS(angle) (0x044u + 8u * (unsigned)(angle))
#define CBF_DESC_TRIG_SHIFT 0
#define CBF_DESC_TRIG_MASK 0x00FFFFFFu
#define CBF_DESC_WINDOW_TAPS 64u
#define CBF_DESC_HALF_WINDOW(entry) (0x140u + 2u * (unsigned)(entry))
#define CBF_DESC_WINDOW_SHIFT 0
#define CBF_DESC_WINDOW_MASK 0x03FFu

/* Completion record: 64 bytes, word offsets in bytes; words 7 to 15 are 0 */
#define CBF_RECORD_BYTES 64u
#define CBF_RECORD_WORD_ENSEMBLE 0x000u
#define CBF_RECORD_WORD_INDEX 0x004u
#define CBF_RECORD_DESC_INDEX_SHIFT 0
#define CBF_RECORD_DESC_INDEX_MASK 0x0000FFFFu
#define CBF_RECORD_EPOCH_SHIFT 16
#define CBF_RECORD_EPOCH_MASK 0x00FF0000u
#define CBF_RECORD_NUM_ANGLES_SHIFT 24
#define CBF_RECORD_NUM_ANGLES_MASK 0x3F000000u
#define CBF_RECORD_WORD_STATUS 0x008u
#define CBF_RECORD_FIRST_SEQ_SHIFT 0
#define CBF_RECORD_FIRST_SEQ_MASK 0x0000FFFFu
#define CBF_RECORD_STATUS_SHIFT 16
#define CBF_RECORD_STATUS_MASK 0x000F0000u
#define CBF_RECORD_WORD_DROPPED 0x00Cu
#define CBF_RECORD_WORD_SATURATED 0x010u
#define CBF_RECORD_WORD_CYCLES 0x014u
#define CBF_RECORD_WORD_USER 0x018u

/* Completion status; 3 to 7 count as aborted */
#define CBF_CPL_OK 0u
#define CBF_CPL_DROPPED 1u
#define CBF_CPL_ALL_DROPPED 2u
#define CBF_CPL_RF_READ_ERR 3u
#define CBF_CPL_IMG_WRITE_ERR 4u
#define CBF_CPL_CAP_WRITE_ERR 5u
#define CBF_CPL_INVALID 6u
#define CBF_CPL_EPOCH_END 7u

#endif /* CBF_REGS_H */
