/* Nyssa-VPU APB register map */
#ifndef NVP_REGS_H
#define NVP_REGS_H

/* Offsets */
#define NVP_REG_ID          0x000u
#define NVP_REG_CTRL        0x004u
#define NVP_REG_STATUS      0x008u
#define NVP_REG_ERROR       0x00Cu
#define NVP_REG_FLAGS       0x010u
#define NVP_REG_IRQ_EN      0x014u
#define NVP_REG_IRQ_STATUS  0x018u
#define NVP_REG_MODE        0x020u
#define NVP_REG_TRAP_CAUSE  0x030u
#define NVP_REG_TRAP_POS    0x034u
#define NVP_REG_TRAP_SCALAR 0x038u
#define NVP_REG_FILL        0x064u

#define NVP_LOOP_LEVELS      3u
#define NVP_AREGS            8u
#define NVP_PROT_REGIONS     4u
#define NVP_WATCHPOINTS      2u

#define NVP_REG_LOOP_REMAINING(n) (0x040u + 12u * (n))
#define NVP_REG_LOOP_START(n)     (0x044u + 12u * (n))
#define NVP_REG_LOOP_LAST(n)      (0x048u + 12u * (n))

#define NVP_REG_AREG_ADDR(n)   (0x100u + 12u * (n))
#define NVP_REG_AREG_BASE(n)   (0x104u + 12u * (n))
#define NVP_REG_AREG_LENGTH(n) (0x108u + 12u * (n))

#define NVP_REG_PROT_BASE(n)    (0x200u + 16u * (n))
#define NVP_REG_PROT_LIMIT(n)   (0x204u + 16u * (n))
#define NVP_REG_PROT_CONTROL(n) (0x208u + 16u * (n))

#define NVP_REG_WATCH_ADDR(n)    (0x240u + 16u * (n))
#define NVP_REG_WATCH_MASK(n)    (0x244u + 16u * (n))
#define NVP_REG_WATCH_CONTROL(n) (0x248u + 16u * (n))

#define NVP_REG_COUNT(n) (0x280u + 4u * (n))

/* ID */
#define NVP_ID_MAGIC         0x4E56u
#define NVP_ID_MAGIC_SHIFT   16
#define NVP_ID_MAGIC_MASK    0xFFFF0000u
#define NVP_ID_VERSION_SHIFT 12
#define NVP_ID_VERSION_MASK  0x0000F000u
#define NVP_ID_SLOTS_MASK    0x000000FFu

/* CTRL */
#define NVP_CTRL_HALT   (1u << 0)
#define NVP_CTRL_RESUME (1u << 1)
#define NVP_CTRL_ABORT  (1u << 2)

/* STATUS */
#define NVP_STATUS_BUSY        (1u << 0)
#define NVP_STATUS_IDLE        (1u << 1)
#define NVP_STATUS_TRAPPED     (1u << 2)
#define NVP_STATUS_HALTED      (1u << 3)
#define NVP_STATUS_QUIESCENT   (1u << 4)
#define NVP_STATUS_RESULT_WAIT (1u << 5)

/* ERROR */
#define NVP_ERROR_UNDEFINED (1u << 0)
#define NVP_ERROR_NESTING   (1u << 1)
#define NVP_ERROR_BODY      (1u << 2)
#define NVP_ERROR_OVERLAP   (1u << 3)

/* FLAGS */
#define NVP_FLAGS_INVALID    (1u << 0)
#define NVP_FLAGS_OVERFLOW   (1u << 1)
#define NVP_FLAGS_UNDERFLOW  (1u << 2)
#define NVP_FLAGS_INEXACT    (1u << 3)
#define NVP_FLAGS_SATURATION (1u << 4)

/* IRQ_EN and IRQ_STATUS */
#define NVP_IRQ_TRAP  (1u << 0)
#define NVP_IRQ_HALT  (1u << 1)
#define NVP_IRQ_IDLE  (1u << 2)
#define NVP_IRQ_ERROR (1u << 3)

/* MODE */
#define NVP_MODE_VL_MASK   0x0000007Fu
#define NVP_MODE_RND_SHIFT 7
#define NVP_MODE_RND_MASK  0x00000180u
#define NVP_MODE_SAT       (1u << 9)
#define NVP_MODE_FRM_SHIFT 10
#define NVP_MODE_FRM_MASK  0x00000C00u
#define NVP_MODE_FTZ       (1u << 12)
#define NVP_MODE_TRAP_OVF  (1u << 13)
#define NVP_MODE_TRAP_INV  (1u << 14)

/* TRAP_CAUSE */
#define NVP_TRAP_CAUSE_MASK          0x00000007u
#define NVP_CAUSE_PROTECTION         1u
#define NVP_CAUSE_BINARY32           2u
#define NVP_CAUSE_WATCHPOINT         3u
#define NVP_CAUSE_INTERRUPT          4u
#define NVP_CAUSE_HALT               5u
#define NVP_CAUSE_ABORT              6u
#define NVP_TRAP_CAUSE_DETAIL_SHIFT  4
#define NVP_TRAP_CAUSE_DETAIL_MASK   0x00000070u
#define NVP_TRAP_CAUSE_ELEMENT_SHIFT 8
#define NVP_TRAP_CAUSE_ELEMENT_MASK  0x00003F00u
#define NVP_TRAP_CAUSE_WATCH_TAKEN   (1u << 16)
#define NVP_TRAP_CAUSE_FP_TAKEN      (1u << 17)
#define NVP_TRAP_CAUSE_SCALAR_VALID  (1u << 20)

/* TRAP_POS */
#define NVP_TRAP_POS_BUFFER_MASK 0x0000003Fu
#define NVP_TRAP_POS_SLOT_SHIFT  8
#define NVP_TRAP_POS_SLOT_MASK   0x00000F00u
#define NVP_TRAP_POS_FROM_BUFFER (1u << 16)

/* LOOPn */
#define NVP_LOOP_REMAINING_MASK 0x0000FFFFu
#define NVP_LOOP_ACTIVE         (1u << 16)
#define NVP_LOOP_POSITION_MASK  0x0000003Fu

/* FILL */
#define NVP_FILL_POSITION_MASK 0x0000007Fu
#define NVP_FILL_FILLING       (1u << 8)

/* PROTn control */
#define NVP_PROT_ENABLE     (1u << 0)
#define NVP_PROT_DENY_LOAD  (1u << 1)
#define NVP_PROT_DENY_STORE (1u << 2)

/* WATCHn control */
#define NVP_WATCH_ENABLE   (1u << 0)
#define NVP_WATCH_ON_LOAD  (1u << 1)
#define NVP_WATCH_ON_STORE (1u << 2)

#endif
