/* Helvellyn-FEC bonded block: address windows and shell registers */
#ifndef HV_FEC_BOND_REGS_H
#define HV_FEC_BOND_REGS_H

#include <stdint.h>

#include "hv_fec_regs.h"

/* Address windows, each holding the register map of hv_fec_regs.h or the shell registers */
#define HV_FEC_BOND_BROADCAST 0x0000u
#define HV_FEC_BOND_LANE0 0x1000u
#define HV_FEC_BOND_LANE1 0x2000u
#define HV_FEC_BOND_SHELL 0x3000u
#define HV_FEC_BOND_WINDOW_BYTES 0x1000u
#define HV_FEC_BOND_LANES 2u

/*
 * A broadcast write reaches both lanes, except one to ECC_INJECT, which is refused. A broadcast
 * read returns lane 0's value, except STATUS and IRQ_STATUS, which return the OR of both lanes.
 * A lane window takes writes to ECC_INJECT and IRQ_STATUS only and refuses every other write.
 * Refused writes return PSLVERR and have no effect.
 */

/* Shell register offsets, from HV_FEC_BOND_SHELL */
#define HV_FEC_BOND_SHELL_STATUS 0x000u
#define HV_FEC_BOND_SHELL_FAULT 0x004u
#define HV_FEC_BOND_SHELL_IRQ_STATUS 0x008u
#define HV_FEC_BOND_SHELL_IRQ_ENABLE 0x00Cu
#define HV_FEC_BOND_LANE0_EARLY 0x010u
#define HV_FEC_BOND_LANE0_MISSING 0x014u
#define HV_FEC_BOND_LANE1_EARLY 0x018u
#define HV_FEC_BOND_LANE1_MISSING 0x01Cu

/* SHELL_STATUS */
#define HV_FEC_BOND_STATUS_LOCKSTEP_FAULT 0x00000001u
#define HV_FEC_BOND_STATUS_LANE0_IRQ 0x00000002u
#define HV_FEC_BOND_STATUS_LANE1_IRQ 0x00000004u

/* SHELL_FAULT: the groups that differed in the first cycle of difference */
#define HV_FEC_BOND_FAULT_DEC_DESC 0x00000001u
#define HV_FEC_BOND_FAULT_LLR 0x00000002u
#define HV_FEC_BOND_FAULT_DEC_OUT 0x00000004u
#define HV_FEC_BOND_FAULT_SOFT_OUT 0x00000008u
#define HV_FEC_BOND_FAULT_ENC_DESC 0x00000010u
#define HV_FEC_BOND_FAULT_ENC_IN 0x00000020u
#define HV_FEC_BOND_FAULT_ENC_OUT 0x00000040u
#define HV_FEC_BOND_FAULT_APB 0x00000080u

/* SHELL_IRQ_STATUS and SHELL_IRQ_ENABLE */
#define HV_FEC_BOND_IRQ_LOCKSTEP 0x00000001u
#define HV_FEC_BOND_IRQ_LANE0_EARLY 0x00000002u
#define HV_FEC_BOND_IRQ_LANE0_MISSING 0x00000004u
#define HV_FEC_BOND_IRQ_LANE1_EARLY 0x00000008u
#define HV_FEC_BOND_IRQ_LANE1_MISSING 0x00000010u
#define HV_FEC_BOND_IRQ_ALL 0x0000001Fu
#define HV_FEC_BOND_IRQ_ENABLE_RESET 0x0000001Fu

/* Frame status of a pair on dec_out_tuser: lane 0 in bits 47:0, lane 1 in bits 95:48 */
#define HV_FEC_BOND_STATUS_BITS 48u

/* Window of lane 0 or 1 */
static inline uint32_t hv_fec_bond_lane_window(unsigned lane)
{
  return HV_FEC_BOND_LANE0 + lane * HV_FEC_BOND_WINDOW_BYTES;
}

/* Address of a shell register */
static inline uint32_t hv_fec_bond_shell_address(uint32_t offset)
{
  return HV_FEC_BOND_SHELL + offset;
}

#endif
