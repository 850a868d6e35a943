#ifndef MO_UFSHC_REGS_H
#define MO_UFSHC_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define MO_REG_ID           0x0000u
#define MO_REG_VERSION      0x0004u
#define MO_REG_CAPS         0x0008u
#define MO_REG_CTRL         0x0010u
#define MO_REG_STATUS       0x0014u
#define MO_REG_TAG_LIMIT    0x0018u
#define MO_REG_DOUT_SEG     0x001Cu
#define MO_REG_GRANT_LIMIT  0x0020u
#define MO_REG_TM_CQ        0x0024u
#define MO_REG_INT_CAUSE    0x0028u
#define MO_REG_INT_MASK     0x002Cu
#define MO_REG_ERR_COUNT    0x0030u
#define MO_REG_ERR_LOG      0x0034u
#define MO_REG_ERR_LOST     0x0038u
#define MO_REG_LATE_COUNT   0x003Cu
#define MO_REG_TICK         0x0040u
#define MO_REG_CMD_TIMEOUT  0x0044u
#define MO_REG_TM_TIMEOUT   0x0048u

#define MO_ID_VALUE         0x4D4F5546u
#define MO_VERSION_VALUE    0x00010001u

/* CAPS */
#define MO_CAPS_TAGS_SHIFT    0
#define MO_CAPS_TAGS_MASK     0x0000FFFFu
#define MO_CAPS_QUEUES_SHIFT  16
#define MO_CAPS_QUEUES_MASK   0x00FF0000u
#define MO_CAPS_GRANTS_SHIFT  24
#define MO_CAPS_GRANTS_MASK   0xFF000000u

/* CTRL and STATUS */
#define MO_CTRL_ENABLE        0x00000001u
#define MO_STATUS_IDLE        0x00000001u
#define MO_STATUS_FATAL       0x00000002u

/* Limits */
#define MO_TAG_LIMIT_MASK     0x000001FFu
#define MO_DOUT_SEG_MASK      0x0001FFFFu
#define MO_DOUT_SEG_MIN       64u
#define MO_DOUT_SEG_MAX       65536u
#define MO_GRANT_LIMIT_MASK   0x00000007u
#define MO_TM_CQ_MASK         0x0000001Fu

/* INT_CAUSE and INT_MASK (INT_CAUSE is write 1 to clear) */
#define MO_INT_ERROR          0x00000001u
#define MO_INT_FATAL          0x00000002u
#define MO_INT_HALT           0x00000004u
#define MO_INT_TM             0x00000008u

/* Timers */
#define MO_TICK_MASK          0x0000FFFFu
#define MO_TICK_MIN           256u
#define MO_TICK_RESET         4096u
#define MO_CMD_TIMEOUT_MASK   0x00007FFFu
#define MO_TM_TIMEOUT_MASK    0x00007FFFu
#define MO_TM_TIMEOUT_RESET   1024u

/* ERR_LOG */
#define MO_ERR_LOG_CODE_SHIFT     0
#define MO_ERR_LOG_CODE_MASK      0x000000FFu
#define MO_ERR_LOG_TAG_SHIFT      8
#define MO_ERR_LOG_TAG_MASK       0x0000FF00u
#define MO_ERR_LOG_TAG_VALID      0x00010000u
#define MO_ERR_LOG_SOURCE_SHIFT   17
#define MO_ERR_LOG_SOURCE_MASK    0x000E0000u
#define MO_ERR_LOG_VALID          0x80000000u

/* Error log sources */
#define MO_ERR_SRC_FETCHER    0u
#define MO_ERR_SRC_RECEIVE    1u
#define MO_ERR_SRC_DMA        2u
#define MO_ERR_SRC_COMPLETION 3u
#define MO_ERR_SRC_RTT        4u
#define MO_ERR_SRC_REGISTERS  5u
#define MO_ERR_SRC_RECOVERY   6u

/* Doorbell errors name the queue in the log's tag field, plus this for a CQ */
#define MO_ERR_LOG_CQ_OFFSET  0x20u

/* TASK MANAGEMENT SLOTS (0 to 6 for software, 7 for escalation) */
#define MO_TM_SLOTS           8u
#define MO_TM_ESC_SLOT        7u
#define MO_TM_SLOT_BASE(s)    (0x0100u + 0x10u * (uint32_t)(s))

#define MO_TM_REQ(s)          (MO_TM_SLOT_BASE(s) + 0x00u)
#define MO_TM_CMD_ID(s)       (MO_TM_SLOT_BASE(s) + 0x04u)
#define MO_TM_DOORBELL(s)     (MO_TM_SLOT_BASE(s) + 0x08u)
#define MO_TM_STATUS(s)       (MO_TM_SLOT_BASE(s) + 0x0Cu)

/* TM_REQ */
#define MO_TM_REQ_FUNC_SHIFT  0
#define MO_TM_REQ_FUNC_MASK   0x000000FFu
#define MO_TM_REQ_LUN_SHIFT   8
#define MO_TM_REQ_LUN_MASK    0x0000FF00u
#define MO_TM_REQ_SQ_SHIFT    16
#define MO_TM_REQ_SQ_MASK     0x001F0000u

#define MO_TM_CMD_ID_MASK     0x0000FFFFu
#define MO_TM_DOORBELL_GO     0x00000001u

/* TM_STATUS */
#define MO_TM_STATUS_BUSY          0x00000001u
#define MO_TM_STATUS_OUTCOME_SHIFT 1
#define MO_TM_STATUS_OUTCOME_MASK  0x0000000Eu
#define MO_TM_STATUS_SERVICE_SHIFT 8
#define MO_TM_STATUS_SERVICE_MASK  0x0000FF00u

/* OUTCOME values */
#define MO_TM_OUT_DEVICE      1u
#define MO_TM_OUT_NOT_FOUND   2u
#define MO_TM_OUT_REJECTED    3u
#define MO_TM_OUT_TIMED_OUT   4u
#define MO_TM_OUT_DEVICE_LOST 5u
#define MO_TM_OUT_INVALID     6u

/* Task management functions, in our own encoding */
#define MO_TM_ABORT_TASK      0x01u
#define MO_TM_CLEAR_TASK_SET  0x04u
#define MO_TM_LU_RESET        0x08u
#define MO_TM_TARGET_RESET    0x10u
#define MO_TM_QUERY_TASK      0x80u

/* Service responses; FUNCTION COMPLETE and FUNCTION SUCCEEDED are success */
#define MO_TM_FUNCTION_COMPLETE  0x00u
#define MO_TM_FUNCTION_SUCCEEDED 0x08u

/* QUEUE REGISTERS */
#define MO_SQ_BASE(n)         (0x1000u + 0x40u * (uint32_t)(n))
#define MO_CQ_BASE(n)         (0x2000u + 0x40u * (uint32_t)(n))

#define MO_SQ_BASE_LO(n)      (MO_SQ_BASE(n) + 0x00u)
#define MO_SQ_BASE_HI(n)      (MO_SQ_BASE(n) + 0x04u)
#define MO_SQ_SIZE(n)         (MO_SQ_BASE(n) + 0x08u)
#define MO_SQ_CTRL(n)         (MO_SQ_BASE(n) + 0x0Cu)
#define MO_SQ_TAIL(n)         (MO_SQ_BASE(n) + 0x10u)
#define MO_SQ_HEAD(n)         (MO_SQ_BASE(n) + 0x14u)

#define MO_CQ_BASE_LO(n)      (MO_CQ_BASE(n) + 0x00u)
#define MO_CQ_BASE_HI(n)      (MO_CQ_BASE(n) + 0x04u)
#define MO_CQ_SIZE(n)         (MO_CQ_BASE(n) + 0x08u)
#define MO_CQ_CTRL(n)         (MO_CQ_BASE(n) + 0x0Cu)
#define MO_CQ_HEAD(n)         (MO_CQ_BASE(n) + 0x10u)
#define MO_CQ_TAIL(n)         (MO_CQ_BASE(n) + 0x14u)

/* Base and size fields */
#define MO_SQ_BASE_LO_MASK    0xFFFFFFC0u
#define MO_CQ_BASE_LO_MASK    0xFFFFFFF0u
#define MO_QUEUE_SIZE_MASK    0x00001FFFu
#define MO_QUEUE_SIZE_MIN     2u
#define MO_QUEUE_SIZE_MAX     4096u
#define MO_QUEUE_PTR_MASK     0x00000FFFu

/* SQ_CTRL */
#define MO_SQ_CTRL_ENABLE       0x00000001u
#define MO_SQ_CTRL_CQ_SHIFT     8
#define MO_SQ_CTRL_CQ_MASK      0x00001F00u
#define MO_SQ_CTRL_WEIGHT_SHIFT 16
#define MO_SQ_CTRL_WEIGHT_MASK  0x00FF0000u

/* SQ_HEAD */
#define MO_SQ_HEAD_PTR_MASK   0x00000FFFu
#define MO_SQ_HEAD_HALTED     0x00010000u

/* CQ_CTRL */
#define MO_CQ_CTRL_ENABLE       0x00000001u
#define MO_CQ_CTRL_IRQ_ENABLE   0x00000002u
#define MO_CQ_CTRL_COUNT_SHIFT  8
#define MO_CQ_CTRL_COUNT_MASK   0x0000FF00u
#define MO_CQ_CTRL_TIMER_SHIFT  16
#define MO_CQ_CTRL_TIMER_MASK   0xFFFF0000u
#define MO_CQ_TIMER_UNIT_CYCLES 16u

/* CQ_TAIL */
#define MO_CQ_TAIL_PTR_MASK   0x00000FFFu
#define MO_CQ_TAIL_PHASE      0x00010000u

/* DESCRIPTOR (64 bytes, little-endian) */
#define MO_DESC_BYTES           64u
#define MO_DESC_OFF_KIND_DIR    0u
#define MO_DESC_OFF_LUN         1u
#define MO_DESC_OFF_CMD_ID      2u
#define MO_DESC_OFF_EXP_LEN     4u
#define MO_DESC_OFF_LIST_COUNT  8u
#define MO_DESC_OFF_RESP_LEN    10u
#define MO_DESC_OFF_QUERY_FUNC  12u
#define MO_DESC_OFF_OPAQUE      16u
#define MO_DESC_OFF_LIST_ADDR   32u
#define MO_DESC_OFF_RESP_ADDR   40u

#define MO_DESC_KIND_SHIFT      0
#define MO_DESC_KIND_MASK       0x03u
#define MO_DESC_DIR_SHIFT       2
#define MO_DESC_DIR_MASK        0x0Cu

#define MO_DESC_KIND_SCSI       0u
#define MO_DESC_KIND_QUERY      1u
#define MO_DESC_KIND_NOP        2u

#define MO_DIR_NONE             0u
#define MO_DIR_READ             1u
#define MO_DIR_WRITE            2u

#define MO_MAX_TRANSFER_BYTES   0x02000000u

struct mo_desc {
  uint8_t  kind_dir;      /* kind in bits 1:0, direction in bits 3:2 */
  uint8_t  lun;
  uint16_t cmd_id;
  uint32_t exp_len;
  uint16_t list_count;
  uint16_t resp_len;
  uint8_t  query_func;
  uint8_t  reserved13[3];
  uint8_t  opaque[16];    /* CDB or Query fields */
  uint64_t list_addr;     /* 16-byte aligned */
  uint64_t resp_addr;
  uint8_t  reserved48[16];
};

/* SCATTER LIST ENTRY (16 bytes) */
#define MO_LIST_ENTRY_BYTES     16u
#define MO_LIST_OFF_ADDR        0u
#define MO_LIST_OFF_LEN         8u

struct mo_list_entry {
  uint64_t addr;
  uint32_t len;           /* at least 1 */
  uint32_t reserved;
};

/* COMPLETION ENTRY (16 bytes) */
#define MO_CPL_BYTES            16u
#define MO_CPL_OFF_CMD_ID       0u
#define MO_CPL_OFF_SQ_ID        2u
#define MO_CPL_OFF_PHASE_KIND   3u
#define MO_CPL_OFF_SQ_HEAD      4u
#define MO_CPL_OFF_STATUS       6u
#define MO_CPL_OFF_RESPONSE     7u
#define MO_CPL_OFF_ERROR        8u
#define MO_CPL_OFF_FLAGS        9u
#define MO_CPL_OFF_RESIDUAL     12u

#define MO_CPL_SQ_ID_MASK       0x1Fu
#define MO_CPL_PHASE            0x01u
#define MO_CPL_KIND_SHIFT       1
#define MO_CPL_KIND_MASK        0x0Eu
#define MO_CPL_SQ_HEAD_MASK     0x0FFFu
#define MO_CPL_FLAG_OVERFLOW    0x04u
#define MO_CPL_FLAG_UNDERFLOW   0x08u

#define MO_CPL_KIND_COMMAND     0u
#define MO_CPL_KIND_TASK_MGMT   1u
#define MO_CPL_KIND_EVENT       2u

struct mo_cpl_entry {
  uint16_t cmd_id;
  uint8_t  sq_id;         /* bits 4:0 */
  uint8_t  phase_kind;    /* phase in bit 0, kind in bits 3:1 */
  uint16_t sq_head;       /* bits 11:0 */
  uint8_t  status;
  uint8_t  response;
  uint8_t  error;
  uint8_t  flags;
  uint16_t reserved10;
  uint32_t residual;
};

/* Task management entry, kind MO_CPL_KIND_TASK_MGMT in the same 16 bytes */
#define MO_TM_CPL_OFF_SLOT      4u
#define MO_TM_CPL_OFF_FUNC      6u
#define MO_TM_CPL_OFF_RESPONSE  7u
#define MO_TM_CPL_SLOT_MASK     0x07u

struct mo_tm_cpl_entry {
  uint16_t cmd_id;        /* target of Abort Task, Query Task and escalation, else 0 */
  uint8_t  sq_id;         /* target's SQ, else 0 */
  uint8_t  phase_kind;
  uint8_t  slot;          /* bits 2:0 */
  uint8_t  reserved5;
  uint8_t  func;
  uint8_t  response;      /* service response or MO_RESP_* for an engine outcome */
  uint8_t  reserved8[8];
};

/* UTP response values written by the engine */
#define MO_RESP_TARGET_SUCCESS  0x00u
#define MO_RESP_TARGET_FAILURE  0x01u
#define MO_RESP_REJECTED        0x80u
#define MO_RESP_ABORTED         0x81u
#define MO_RESP_DEVICE_LOST     0x82u
#define MO_RESP_NOT_SENT        0x83u
#define MO_RESP_NOT_FOUND       0x84u
#define MO_RESP_TIMED_OUT       0x85u
#define MO_RESP_INVALID         0x86u

/* SCSI status */
#define MO_SCSI_GOOD            0x00u
#define MO_SCSI_CHECK_CONDITION 0x02u
#define MO_SCSI_BUSY            0x08u

/* ENGINE ERROR CODES */
#define MO_ERR_NONE             0x00u
#define MO_ERR_DESC_LENGTH      0x01u
#define MO_ERR_DESC_DIR         0x02u
#define MO_ERR_DESC_LIST        0x03u
#define MO_ERR_DESC_KIND        0x04u
#define MO_ERR_DESC_QUERY       0x05u
#define MO_ERR_RX_DIR           0x10u
#define MO_ERR_RX_OFFSET        0x11u
#define MO_ERR_RX_LENGTH        0x12u
#define MO_ERR_RX_ZERO_LENGTH   0x13u
#define MO_ERR_RX_GRANT_LIMIT   0x14u
#define MO_ERR_RX_MALFORMED     0x15u
#define MO_ERR_RX_ANSWER_KIND   0x16u
#define MO_ERR_RX_UNKNOWN_TYPE  0x17u
#define MO_ERR_RX_RTT_ABORTING  0x18u
#define MO_ERR_AXI_DATA         0x20u
#define MO_ERR_AXI_LIST         0x21u
#define MO_ERR_AXI_DESC         0x22u
#define MO_ERR_AXI_CPL          0x23u
#define MO_ERR_DOUT_PADDED      0x24u
#define MO_ERR_LIST_ENTRY       0x25u
#define MO_ERR_DOORBELL         0x40u
#define MO_ERR_TM_BUSY          0x41u
#define MO_ERR_TM_TIMEOUT       0x42u
#define MO_ERR_DEVICE_LOST      0x43u
#define MO_ERR_CMD_TIMEOUT      0x44u

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(struct mo_desc) == MO_DESC_BYTES, "descriptor layout");
_Static_assert(sizeof(struct mo_list_entry) == MO_LIST_ENTRY_BYTES, "list entry layout");
_Static_assert(sizeof(struct mo_cpl_entry) == MO_CPL_BYTES, "completion entry layout");
_Static_assert(sizeof(struct mo_tm_cpl_entry) == MO_CPL_BYTES, "task management entry layout");
#endif

#endif
