/* Oberlin-LSU registers: byte offsets and fields of the 64-bit register port */

#ifndef OBL_REGS_H
#define OBL_REGS_H

#define OBL_CTRL                 0x00u
#define OBL_STATUS               0x08u
#define OBL_LOADS_RETIRED        0x10u
#define OBL_STORES_RETIRED       0x18u
#define OBL_LOADS_REEXEC         0x20u
#define OBL_MISSPEC              0x28u
#define OBL_REEXEC_MISS          0x30u
#define OBL_FLUSHES              0x38u
#define OBL_SB_FULL_CYCLES       0x40u
#define OBL_LOAD_REPLAYS         0x48u
#define OBL_BYPASS_DIRECT        0x50u
#define OBL_BYPASS_EXTRACT       0x58u
#define OBL_DELAYED              0x60u
#define OBL_RENAME_STALLS        0x68u
#define OBL_REEXEC_SSBF          0x70u
#define OBL_REEXEC_STAMP         0x78u
#define OBL_REEXEC_BYPASS        0x80u
#define OBL_REEXEC_AGED          0x88u

/* CTRL, read-write */
#define OBL_CTRL_REEXEC_ALL      (1ull << 0)
#define OBL_CTRL_PRED_ENABLE     (1ull << 1)
#define OBL_CTRL_COUNT_ENABLE    (1ull << 2)
#define OBL_CTRL_RESET_VALUE     (OBL_CTRL_PRED_ENABLE | OBL_CTRL_COUNT_ENABLE)

/* STATUS, read-only */
#define OBL_STATUS_SSN_COMMIT_SHIFT   0
#define OBL_STATUS_SSN_DRAINED_SHIFT  16
#define OBL_STATUS_EVENT_COUNT_SHIFT  32
#define OBL_STATUS_FIELD_MASK         0xffffull

#define OBL_STATUS_SSN_COMMIT(status) \
  (((status) >> OBL_STATUS_SSN_COMMIT_SHIFT) & OBL_STATUS_FIELD_MASK)
#define OBL_STATUS_SSN_DRAINED(status) \
  (((status) >> OBL_STATUS_SSN_DRAINED_SHIFT) & OBL_STATUS_FIELD_MASK)
#define OBL_STATUS_EVENT_COUNT(status) \
  (((status) >> OBL_STATUS_EVENT_COUNT_SHIFT) & OBL_STATUS_FIELD_MASK)

#endif
