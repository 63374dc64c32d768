#ifndef MTN_REGS_EGRESS_H
#define MTN_REGS_EGRESS_H

#include <stdint.h>

/* REGISTERS */
#define MTN_EGRESS_STATUS 0x140u
#define MTN_EGRESS_FREE_ENTRIES 0x144u
#define MTN_EGRESS_HOST_RX_FRAMES 0x148u
#define MTN_EGRESS_HOST_RX_ERRORS 0x14Cu
#define MTN_EGRESS_HOST_TX_FRAMES 0x150u

/* REGISTER ARRAYS */
/* LANE_MAP for line ports, CBS_ENABLE for every port with the host last */
#define MTN_EGRESS_LANE_MAP(port) (0x000u + 4u * (uint32_t)(port))
#define MTN_EGRESS_CBS_ENABLE(port) (0x040u + 4u * (uint32_t)(port))
#define MTN_EGRESS_PROJECTION(port) (0x080u + 4u * (uint32_t)(port))
#define MTN_EGRESS_SENT(port) (0x0C0u + 4u * (uint32_t)(port))
#define MTN_EGRESS_DROPPED(port) (0x100u + 4u * (uint32_t)(port))
/* Queue q of port p and class c is 8p + c */
#define MTN_EGRESS_QUEUE_LENGTH(queue) (0x200u + 4u * (uint32_t)(queue))
#define MTN_EGRESS_IDLE_SLOPE(queue) (0x400u + 16u * (uint32_t)(queue))
#define MTN_EGRESS_HI_CREDIT(queue) (0x404u + 16u * (uint32_t)(queue))
#define MTN_EGRESS_LO_CREDIT(queue) (0x408u + 16u * (uint32_t)(queue))
#define MTN_EGRESS_CREDIT(queue) (0x40Cu + 16u * (uint32_t)(queue))
/* Admission settings and counters of line ports */
#define MTN_EGRESS_PATH(port) (0xA00u + 4u * (uint32_t)(port))
#define MTN_EGRESS_ADMIT(port) (0xA40u + 4u * (uint32_t)(port))
#define MTN_EGRESS_LATE(port) (0xA80u + 4u * (uint32_t)(port))
#define MTN_EGRESS_TOO_LONG(port) (0xAC0u + 4u * (uint32_t)(port))
#define MTN_EGRESS_TX_OVERRUN(port) (0xB00u + 4u * (uint32_t)(port))
/* Maximum SDU of line queue 8p + c */
#define MTN_EGRESS_MAX_SDU(queue) (0xC00u + 4u * (uint32_t)(queue))

/* QUEUES */
#define MTN_EGRESS_QUEUE(port, class) (8u * (uint32_t)(port) + (uint32_t)(class))

/* RESET VALUES */
#define MTN_EGRESS_HOST_RX_FRAMES_RESET 0x00000000u
#define MTN_EGRESS_HOST_RX_ERRORS_RESET 0x00000000u
#define MTN_EGRESS_HOST_TX_FRAMES_RESET 0x00000000u
#define MTN_EGRESS_LANE_MAP_RESET 0x00000000u
#define MTN_EGRESS_CBS_ENABLE_RESET 0x00000000u
#define MTN_EGRESS_PROJECTION_RESET 0x00000000u
#define MTN_EGRESS_SENT_RESET 0x00000000u
#define MTN_EGRESS_DROPPED_RESET 0x00000000u
#define MTN_EGRESS_QUEUE_LENGTH_RESET 0x00000000u
#define MTN_EGRESS_IDLE_SLOPE_RESET 0x00000000u
#define MTN_EGRESS_HI_CREDIT_RESET 0x00000000u
#define MTN_EGRESS_LO_CREDIT_RESET 0x00000000u
#define MTN_EGRESS_CREDIT_RESET 0x00000000u
#define MTN_EGRESS_ADMIT_RESET 0x00000003u
#define MTN_EGRESS_LATE_RESET 0x00000000u
#define MTN_EGRESS_TOO_LONG_RESET 0x00000000u
#define MTN_EGRESS_TX_OVERRUN_RESET 0x00000000u
#define MTN_EGRESS_MAX_SDU_RESET 0x00000000u

/* FIELDS */
#define MTN_EGRESS_STATUS_SWEEP_DONE_MASK 0x00000001u
#define MTN_EGRESS_STATUS_SWEEP_DONE_SHIFT 0u

#define MTN_EGRESS_HI_CREDIT_BITS_MASK 0x007FFFFFu
#define MTN_EGRESS_HI_CREDIT_BITS_SHIFT 0u
#define MTN_EGRESS_LO_CREDIT_BITS_MASK 0x007FFFFFu
#define MTN_EGRESS_LO_CREDIT_BITS_SHIFT 0u

#define MTN_EGRESS_PATH_EXPRESS_MASK 0x0000FFFFu
#define MTN_EGRESS_PATH_EXPRESS_SHIFT 0u
#define MTN_EGRESS_PATH_PREEMPT_MASK 0xFFFF0000u
#define MTN_EGRESS_PATH_PREEMPT_SHIFT 16u
#define MTN_EGRESS_ADMIT_ADD_FRAG_SIZE_MASK 0x00000003u
#define MTN_EGRESS_ADMIT_ADD_FRAG_SIZE_SHIFT 0u
#define MTN_EGRESS_MAX_SDU_BYTES_MASK 0x00003FFFu
#define MTN_EGRESS_MAX_SDU_BYTES_SHIFT 0u

/* Path bounds after reset, ns, by port speed */
#define MTN_EGRESS_PATH_EXPRESS_GMII_RESET 815u
#define MTN_EGRESS_PATH_PREEMPT_GMII_RESET 3359u
#define MTN_EGRESS_PATH_EXPRESS_XGMII_RESET 137u
#define MTN_EGRESS_PATH_PREEMPT_XGMII_RESET 3348u

/* Fraction bits of IDLE_SLOPE and CREDIT */
#define MTN_EGRESS_IDLE_SLOPE_FRACTION_BITS 16u
#define MTN_EGRESS_CREDIT_FRACTION_BITS 8u

#endif /* MTN_REGS_EGRESS_H */
