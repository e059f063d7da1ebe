/* Helvellyn-FEC BCH outer codec: register map and msg_out_tuser fields */
#ifndef HV_BCH_REGS_H
#define HV_BCH_REGS_H

#include <stdint.h>

/* Register offsets */
#define HV_BCH_ID 0x000u
#define HV_BCH_BUILD 0x004u
#define HV_BCH_STATUS 0x008u
#define HV_BCH_CONTROL 0x00Cu
#define HV_BCH_IRQ_STATUS 0x010u
#define HV_BCH_IRQ_ENABLE 0x014u
#define HV_BCH_MESSAGES 0x020u
#define HV_BCH_CODEWORDS 0x024u
#define HV_BCH_CORRECTED 0x028u
#define HV_BCH_FAILED 0x02Cu
#define HV_BCH_FRAMING 0x030u

/* ID */
#define HV_BCH_ID_VALUE 0x48564243u

/* BUILD */
#define HV_BCH_BUILD_MAX_INFO_WORDS_MASK 0x000000FFu
#define HV_BCH_BUILD_MAX_INFO_WORDS_SHIFT 0u
#define HV_BCH_BUILD_T_MASK 0x00000F00u
#define HV_BCH_BUILD_T_SHIFT 8u
#define HV_BCH_BUILD_BUFFER_DELAY_MASK 0x01FF0000u
#define HV_BCH_BUILD_BUFFER_DELAY_SHIFT 16u
#define HV_BCH_BUILD_VALUE 0x012008FFu

/* STATUS */
#define HV_BCH_STATUS_ENC_ACTIVE 0x00000001u
#define HV_BCH_STATUS_DEC_ACTIVE 0x00000002u

/* CONTROL, write only, reads 0 */
#define HV_BCH_CONTROL_CLEAR_COUNTERS 0x00000001u

/* IRQ_STATUS (write 1 to clear) and IRQ_ENABLE */
#define HV_BCH_IRQ_FAIL 0x00000001u
#define HV_BCH_IRQ_FRAMING 0x00000002u
#define HV_BCH_IRQ_ALL 0x00000003u

/* Counters saturate at this value */
#define HV_BCH_COUNTER_MAX 0xFFFFFFFFu

/* msg_out_tuser on a codeword's last information word, zero on other words */
#define HV_BCH_USER_COUNT_MASK 0x0Fu
#define HV_BCH_USER_COUNT_SHIFT 0u
#define HV_BCH_USER_FAIL 0x10u
#define HV_BCH_USER_FRAMING 0x20u
#define HV_BCH_USER_BITS 6u

/* Bits flipped in a codeword, from its msg_out_tuser */
static inline unsigned hv_bch_user_count(uint32_t user)
{
  return (user & HV_BCH_USER_COUNT_MASK) >> HV_BCH_USER_COUNT_SHIFT;
}

#endif
