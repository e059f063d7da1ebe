/* Helvellyn-FEC register map and profile table layout */
#ifndef HV_FEC_REGS_H
#define HV_FEC_REGS_H

#include <stdint.h>

/* Register offsets */
#define HV_FEC_ID 0x000u
#define HV_FEC_BUILD 0x004u
#define HV_FEC_CTRL 0x008u
#define HV_FEC_STATUS 0x00Cu
#define HV_FEC_IRQ_STATUS 0x010u
#define HV_FEC_IRQ_ENABLE 0x014u
#define HV_FEC_DEC_FRAMES 0x020u
#define HV_FEC_DEC_UNCORRECT 0x024u
#define HV_FEC_DEC_INVALID 0x028u
#define HV_FEC_DEC_EARLY 0x02Cu
#define HV_FEC_DEC_MISSING 0x030u
#define HV_FEC_ENC_FRAMES 0x034u
#define HV_FEC_ENC_INVALID 0x038u
#define HV_FEC_ENC_EARLY 0x03Cu
#define HV_FEC_ENC_MISSING 0x040u
#define HV_FEC_CORRECTED_ONES 0x044u
#define HV_FEC_CORRECTED_ZEROS 0x048u
#define HV_FEC_STAGES_SKIPPED 0x04Cu
#define HV_FEC_ECC_CORRECTED 0x060u
#define HV_FEC_ECC_UNCORRECT 0x064u
#define HV_FEC_ECC_CAPTURE 0x068u
#define HV_FEC_ECC_INJECT 0x06Cu
#define HV_FEC_TABLE_BANK0 0x800u
#define HV_FEC_TABLE_BANK1 0xC00u

/* ID */
#define HV_FEC_ID_VALUE 0x48564643u

/* BUILD */
#define HV_FEC_BUILD_SYMBOLS_SHIFT 0
#define HV_FEC_BUILD_SYMBOLS_MASK 0x000000FFu
#define HV_FEC_BUILD_MAX_MEMORY_SHIFT 8
#define HV_FEC_BUILD_MAX_MEMORY_MASK 0x0000FF00u
#define HV_FEC_BUILD_STAGES_SHIFT 16
#define HV_FEC_BUILD_STAGES_MASK 0x000F0000u
#define HV_FEC_BUILD_ENCODER 0x00100000u
#define HV_FEC_BUILD_STATISTICS 0x00200000u
#define HV_FEC_BUILD_SHORTENING 0x00400000u
#define HV_FEC_BUILD_SOFT_OUTPUT 0x00800000u
#define HV_FEC_BUILD_SUPPORTED_K_SHIFT 24
#define HV_FEC_BUILD_SUPPORTED_K_MASK 0x0F000000u
#define HV_FEC_BUILD_ABSENT_ENTRIES 0x10000000u
#define HV_FEC_BUILD_ECC 0x20000000u
#define HV_FEC_BUILD_STAGE_GATING 0x40000000u

/* CTRL */
#define HV_FEC_CTRL_COMMIT 0x00000001u
#define HV_FEC_CTRL_CLEAR_COUNTERS 0x00000002u
#define HV_FEC_CTRL_CLEAR_ECC_CAPTURE 0x00000004u

/* STATUS */
#define HV_FEC_STATUS_ACTIVE_BANK 0x00000001u
#define HV_FEC_STATUS_COMMIT_PENDING 0x00000002u
#define HV_FEC_STATUS_INACTIVE_LOCKED 0x00000004u
#define HV_FEC_STATUS_COMMIT_ERROR 0x00000008u
#define HV_FEC_STATUS_ECC_FATAL 0x00000010u
#define HV_FEC_STATUS_ERROR_PROFILE_SHIFT 8
#define HV_FEC_STATUS_ERROR_PROFILE_MASK 0x00000700u
#define HV_FEC_STATUS_ERROR_RULE_SHIFT 12
#define HV_FEC_STATUS_ERROR_RULE_MASK 0x00007000u

/* ERROR_RULE values */
#define HV_FEC_RULE_SUPPORTED 1u
#define HV_FEC_RULE_PARITY 2u
#define HV_FEC_RULE_SPACING 3u
#define HV_FEC_RULE_BANKING 4u
#define HV_FEC_RULE_PARITY_PRESENT 5u
#define HV_FEC_RULE_COLUMN_DEGREE 6u
#define HV_FEC_RULE_ROW_DEGREE 7u

/* IRQ_STATUS and IRQ_ENABLE */
#define HV_FEC_IRQ_COMMIT_DONE 0x00000001u
#define HV_FEC_IRQ_COMMIT_FAIL 0x00000002u
#define HV_FEC_IRQ_DEC_INVALID 0x00000004u
#define HV_FEC_IRQ_DEC_EARLY 0x00000008u
#define HV_FEC_IRQ_DEC_MISSING 0x00000010u
#define HV_FEC_IRQ_DEC_UNCORRECTABLE 0x00000020u
#define HV_FEC_IRQ_ENC_INVALID 0x00000040u
#define HV_FEC_IRQ_ENC_EARLY 0x00000080u
#define HV_FEC_IRQ_ENC_MISSING 0x00000100u
#define HV_FEC_IRQ_ECC_CORRECTED 0x00000200u
#define HV_FEC_IRQ_ECC_UNCORRECTABLE 0x00000400u
#define HV_FEC_IRQ_ECC_FATAL 0x00000800u
#define HV_FEC_IRQ_ALL 0x00000FFFu
#define HV_FEC_IRQ_ENABLE_RESET 0x00000DDEu
#define HV_FEC_IRQ_ENABLE_RESET_NO_ECC 0x000001DEu

/* ECC_CAPTURE */
#define HV_FEC_ECC_CAPTURE_VALID 0x00000001u
#define HV_FEC_ECC_CAPTURE_MEMORY_SHIFT 1
#define HV_FEC_ECC_CAPTURE_MEMORY_MASK 0x00000006u
#define HV_FEC_ECC_CAPTURE_STAGE_SHIFT 4
#define HV_FEC_ECC_CAPTURE_STAGE_MASK 0x000000F0u
#define HV_FEC_ECC_CAPTURE_BANK_SHIFT 8
#define HV_FEC_ECC_CAPTURE_BANK_MASK 0x0000FF00u
#define HV_FEC_ECC_CAPTURE_ADDRESS_SHIFT 16
#define HV_FEC_ECC_CAPTURE_ADDRESS_MASK 0x007F0000u

/* ECC_INJECT */
#define HV_FEC_ECC_INJECT_ARM 0x00000001u
#define HV_FEC_ECC_INJECT_DOUBLE 0x00000002u
#define HV_FEC_ECC_INJECT_MEMORY_SHIFT 2
#define HV_FEC_ECC_INJECT_MEMORY_MASK 0x0000000Cu
#define HV_FEC_ECC_INJECT_STAGE_SHIFT 4
#define HV_FEC_ECC_INJECT_STAGE_MASK 0x000000F0u
#define HV_FEC_ECC_INJECT_BANK_SHIFT 8
#define HV_FEC_ECC_INJECT_BANK_MASK 0x0000FF00u
#define HV_FEC_ECC_INJECT_BIT0_SHIFT 16
#define HV_FEC_ECC_INJECT_BIT0_MASK 0x003F0000u
#define HV_FEC_ECC_INJECT_BIT1_SHIFT 24
#define HV_FEC_ECC_INJECT_BIT1_MASK 0x3F000000u

/* MEMORY values of ECC_CAPTURE and ECC_INJECT, and the banks of each */
#define HV_FEC_ECC_MEMORY_WINDOW 0u
#define HV_FEC_ECC_MEMORY_RECORD 1u
#define HV_FEC_ECC_MEMORY_CONTROL 2u
#define HV_FEC_ECC_WINDOW_BANKS 144u
#define HV_FEC_ECC_WINDOW_BANKS_LAYOUT 96u
#define HV_FEC_ECC_RECORD_BANKS 28u
#define HV_FEC_ECC_RECORD_BANKS_LAYOUT 16u
#define HV_FEC_ECC_CONTROL_BANKS 1u

/* Frame status on dec_out_tuser, 48 bits */
#define HV_FEC_STATUS_TAG_MASK 0x00000000FFFFull
#define HV_FEC_STATUS_UNCORRECTABLE 0x000000010000ull
#define HV_FEC_STATUS_DESC_INVALID 0x000000020000ull
#define HV_FEC_STATUS_TLAST_EARLY 0x000000040000ull
#define HV_FEC_STATUS_TLAST_MISSING 0x000000080000ull
#define HV_FEC_STATUS_ECC_CORRECTED 0x000000100000ull
#define HV_FEC_STATUS_ECC_UNCORRECTABLE 0x000000200000ull
#define HV_FEC_STATUS_SYNDROME_WEIGHT_SHIFT 24
#define HV_FEC_STATUS_SYNDROME_WEIGHT_MASK 0x07FFFF000000ull
#define HV_FEC_STATUS_STAGES_SHIFT 44
#define HV_FEC_STATUS_STAGES_MASK 0xF00000000000ull

/* Table banks */
#define HV_FEC_BANKS 2u
#define HV_FEC_PROFILES 8u
#define HV_FEC_PROFILE_WORDS 32u
#define HV_FEC_ROWS 3u
#define HV_FEC_MAX_COLUMNS 24u
#define HV_FEC_BANK_BYTES 0x400u
#define HV_FEC_PROFILE_BYTES 0x80u

/* Profile words */
#define HV_FEC_CFG_WORD 0u
#define HV_FEC_DELAY_FIRST_WORD 1u
#define HV_FEC_DELAY_WORDS 18u
#define HV_FEC_DELAYS_PER_WORD 4u
#define HV_FEC_ROTATION_FIRST_WORD 19u
#define HV_FEC_ROTATION_WORDS 12u
#define HV_FEC_ROTATIONS_PER_WORD 6u

/* CFG word */
#define HV_FEC_CFG_ENABLE 0x00000001u
#define HV_FEC_CFG_KSEL_SHIFT 4
#define HV_FEC_CFG_KSEL_MASK 0x00000030u
#define HV_FEC_CFG_MODULUS_SHIFT 8
#define HV_FEC_CFG_MODULUS_MASK 0x00007F00u
#define HV_FEC_CFG_OFFSET_SHIFT 16
#define HV_FEC_CFG_OFFSET_MASK 0x00070000u
#define HV_FEC_CFG_SOFT_SHIFT_SHIFT 20
#define HV_FEC_CFG_SOFT_SHIFT_MASK 0x00700000u
/*
 * GATE lets later stages skip a frame that a stage has found settled. Settled in stage s, a frame
 * of N slots is skipped from stage s + ceil((N + 10) / 80) on in the full build, so short frames
 * save most and frames of 871 slots or more save nothing. For the 5/6 profile at N = 256 the model
 * measured 11.69 stages run per frame at its FER 1e-2 point (3.26 dB) and 9.86 at 3.50 dB, with
 * no change in FER.
 */
#define HV_FEC_CFG_GATE 0x01000000u
#define HV_FEC_SOFT_SHIFT_MAX 4u

/* KSEL values */
#define HV_FEC_KSEL_6 0u
#define HV_FEC_KSEL_12 1u
#define HV_FEC_KSEL_18 2u
#define HV_FEC_KSEL_24 3u

/* Delay byte and rotation field */
#define HV_FEC_DELAY_MASK 0xFFu
#define HV_FEC_ROTATION_MASK 0x1Fu
#define HV_FEC_ROTATION_ABSENT 0x1Fu

/* Byte offset of a profile word from the start of the register space */
static inline uint32_t hv_fec_table_offset(unsigned bank, unsigned profile, unsigned word)
{
  return HV_FEC_TABLE_BANK0 + bank * HV_FEC_BANK_BYTES + profile * HV_FEC_PROFILE_BYTES + word * 4u;
}

static inline uint32_t hv_fec_cfg_word(unsigned enable, unsigned ksel, unsigned modulus,
                                       unsigned offset, unsigned soft_shift)
{
  return (enable ? HV_FEC_CFG_ENABLE : 0u) |
         (((uint32_t)ksel << HV_FEC_CFG_KSEL_SHIFT) & HV_FEC_CFG_KSEL_MASK) |
         (((uint32_t)modulus << HV_FEC_CFG_MODULUS_SHIFT) & HV_FEC_CFG_MODULUS_MASK) |
         (((uint32_t)offset << HV_FEC_CFG_OFFSET_SHIFT) & HV_FEC_CFG_OFFSET_MASK) |
         (((uint32_t)soft_shift << HV_FEC_CFG_SOFT_SHIFT_SHIFT) & HV_FEC_CFG_SOFT_SHIFT_MASK);
}

/* Mother delay e_M(row, column): word and bit position within the profile */
static inline unsigned hv_fec_delay_word(unsigned row, unsigned column)
{
  return HV_FEC_DELAY_FIRST_WORD + (row * HV_FEC_MAX_COLUMNS + column) / HV_FEC_DELAYS_PER_WORD;
}

static inline unsigned hv_fec_delay_shift(unsigned row, unsigned column)
{
  return 8u * ((row * HV_FEC_MAX_COLUMNS + column) % HV_FEC_DELAYS_PER_WORD);
}

/* Rotation r(row, column): word and bit position within the profile */
static inline unsigned hv_fec_rotation_word(unsigned row, unsigned column)
{
  return HV_FEC_ROTATION_FIRST_WORD +
         (row * HV_FEC_MAX_COLUMNS + column) / HV_FEC_ROTATIONS_PER_WORD;
}

static inline unsigned hv_fec_rotation_shift(unsigned row, unsigned column)
{
  return 5u * ((row * HV_FEC_MAX_COLUMNS + column) % HV_FEC_ROTATIONS_PER_WORD);
}

/* ECC_INJECT word; arm is 0 or 1, double_flip 0 or 1 */
static inline uint32_t hv_fec_ecc_inject_word(unsigned arm, unsigned double_flip, unsigned memory,
                                              unsigned stage, unsigned bank, unsigned bit0,
                                              unsigned bit1)
{
  return (arm ? HV_FEC_ECC_INJECT_ARM : 0u) | (double_flip ? HV_FEC_ECC_INJECT_DOUBLE : 0u) |
         (((uint32_t)memory << HV_FEC_ECC_INJECT_MEMORY_SHIFT) & HV_FEC_ECC_INJECT_MEMORY_MASK) |
         (((uint32_t)stage << HV_FEC_ECC_INJECT_STAGE_SHIFT) & HV_FEC_ECC_INJECT_STAGE_MASK) |
         (((uint32_t)bank << HV_FEC_ECC_INJECT_BANK_SHIFT) & HV_FEC_ECC_INJECT_BANK_MASK) |
         (((uint32_t)bit0 << HV_FEC_ECC_INJECT_BIT0_SHIFT) & HV_FEC_ECC_INJECT_BIT0_MASK) |
         (((uint32_t)bit1 << HV_FEC_ECC_INJECT_BIT1_SHIFT) & HV_FEC_ECC_INJECT_BIT1_MASK);
}

/* STATUS fields after a refused commit */
static inline unsigned hv_fec_error_profile(uint32_t status)
{
  return (status & HV_FEC_STATUS_ERROR_PROFILE_MASK) >> HV_FEC_STATUS_ERROR_PROFILE_SHIFT;
}

static inline unsigned hv_fec_error_rule(uint32_t status)
{
  return (status & HV_FEC_STATUS_ERROR_RULE_MASK) >> HV_FEC_STATUS_ERROR_RULE_SHIFT;
}

#endif
