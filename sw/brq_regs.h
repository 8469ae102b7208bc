#ifndef BRQ_REGS_H
#define BRQ_REGS_H

#include <stdint.h>

/* IDENTITY */
#define BRQ_ID                      0x000u
#define BRQ_ID_VALUE                0x42525131u
#define BRQ_BUILD                   0x004u
#define BRQ_BUILD_CD                (1u << 0)
#define BRQ_BUILD_CONTEXTS_SHIFT    4
#define BRQ_BUILD_CONTEXTS_MASK     (0xFu << BRQ_BUILD_CONTEXTS_SHIFT)
#define BRQ_BUILD_CELLS_SHIFT       8
#define BRQ_BUILD_CELLS_MASK        (0xFFu << BRQ_BUILD_CELLS_SHIFT)

/* INTERRUPTS */
#define BRQ_IRQ_STATUS              0x010u
#define BRQ_IRQ_ENABLE              0x014u
#define BRQ_IRQ_RECORD(c)           (1u << (c))
#define BRQ_IRQ_ERROR(c)            (1u << (8 + (c)))
#define BRQ_IRQ_CODE_DONE           (1u << 16)
#define BRQ_IRQ_CODE_REFUSED        (1u << 17)
#define BRQ_IRQ_CODE_ERROR          (1u << 18)
#define BRQ_IRQ_CAP_OVERFLOW        (1u << 19)
#define BRQ_IRQ_CAP_SLIP            (1u << 20)
#define BRQ_IRQ_CAP_DONE            (1u << 21)
#define BRQ_IRQ_DRAINED(c)          (1u << (24 + (c)))
#define BRQ_IRQ_ALL                 0xFF3FFFFFu

/* CAPTURE */
#define BRQ_CAP_CTRL                0x020u
#define BRQ_CAP_CTRL_START          (1u << 0)
#define BRQ_CAP_CTRL_STOP           (1u << 1)
#define BRQ_CAP_CTRL_MODE_COUNT     (1u << 2)
#define BRQ_CAP_COUNT               0x024u
#define BRQ_CAP_COUNT_MASK          0xFFFFu
#define BRQ_CAP_EPOCH               0x028u
#define BRQ_CAP_EPOCH_MASK          0xFFFFu
#define BRQ_CAP_STATUS              0x02Cu
#define BRQ_CAP_STATUS_RUNNING      (1u << 0)
#define BRQ_CAP_STATUS_OVERFLOW     (1u << 1)
#define BRQ_CAP_STATUS_ALIGNED      (1u << 2)
#define BRQ_CAP_STATUS_EPOCH_SHIFT  16
#define BRQ_CAP_STATUS_EPOCH_MASK   (0xFFFFu << BRQ_CAP_STATUS_EPOCH_SHIFT)
#define BRQ_CAP_DROPPED             0x030u
#define BRQ_CAP_SLIPS               0x034u

/* CODE LOADS */
#define BRQ_CODE_CMD                0x040u
#define BRQ_CODE_CMD_INDEX_MASK     0x1Fu
#define BRQ_CODE_CMD_GO             (1u << 31)
#define BRQ_CODE_ADDR               0x044u
#define BRQ_CODE_ADDR_MASK          0xFFFFFFF8u
#define BRQ_CODE_STATUS             0x048u
#define BRQ_CODE_STATUS_BUSY        (1u << 0)
#define BRQ_CODE_STATUS_DONE        (1u << 1)
#define BRQ_CODE_STATUS_REFUSED     (1u << 2)
#define BRQ_CODE_STATUS_BUS_ERROR   (1u << 3)
#define BRQ_CODE_LOADED             0x04Cu
#define BRQ_CODE_WORDS              19u

/* CONTEXTS */
#define BRQ_CONTEXTS                8u
#define BRQ_CELLS                   32u
#define BRQ_CTX_BASE(c)             (0x100u + 0x40u * (c))

#define BRQ_CTX_CTRL                0x00u
#define BRQ_CTX_CTRL_ENABLE         (1u << 0)
#define BRQ_CTX_CTRL_ABORT          (1u << 1)
#define BRQ_CTX_CTRL_DRAIN          (1u << 2)
#define BRQ_CTX_STATUS              0x04u
#define BRQ_CTX_STATUS_BUSY         (1u << 0)
#define BRQ_CTX_STATUS_ERROR        (1u << 1)
#define BRQ_CTX_STATUS_DRAINED      (1u << 2)
#define BRQ_CTX_STATUS_ABORTING     (1u << 3)
#define BRQ_CTX_STATUS_JOBS_SHIFT   4
#define BRQ_CTX_STATUS_JOBS_MASK    (0xFu << BRQ_CTX_STATUS_JOBS_SHIFT)
#define BRQ_CTX_WEIGHT              0x08u
#define BRQ_CTX_WEIGHT_MASK         0x3Fu
#define BRQ_CTX_WEIGHT_MIN          1u
#define BRQ_CTX_WEIGHT_MAX          32u
#define BRQ_CTX_REGION              0x0Cu
#define BRQ_CTX_REGION_FIRST_MASK   0x1Fu
#define BRQ_CTX_REGION_COUNT_SHIFT  8
#define BRQ_CTX_REGION_COUNT_MASK   (0x3Fu << BRQ_CTX_REGION_COUNT_SHIFT)
#define BRQ_CTX_REGION_VALUE(first, count) \
    (((uint32_t)(first) & BRQ_CTX_REGION_FIRST_MASK) | \
     (((uint32_t)(count) << BRQ_CTX_REGION_COUNT_SHIFT) & BRQ_CTX_REGION_COUNT_MASK))
#define BRQ_CTX_WINDOW              0x10u
#define BRQ_CTX_WINDOW_START_MASK   0xFFFFu
#define BRQ_CTX_WINDOW_LEN_SHIFT    16
#define BRQ_CTX_WINDOW_LEN_MASK     (0xFFu << BRQ_CTX_WINDOW_LEN_SHIFT)
#define BRQ_CTX_WINDOW_LEN_MAX      128u
#define BRQ_CTX_WINDOW_VALUE(start, len) \
    (((uint32_t)(start) & BRQ_CTX_WINDOW_START_MASK) | \
     (((uint32_t)(len) << BRQ_CTX_WINDOW_LEN_SHIFT) & BRQ_CTX_WINDOW_LEN_MASK))
#define BRQ_DRING_BASE              0x14u
#define BRQ_DRING_BASE_MASK         0xFFFFFE00u
#define BRQ_DRING_LOG2              0x18u
#define BRQ_DRING_HEAD              0x1Cu
#define BRQ_DRING_TAIL              0x20u
#define BRQ_RRING_BASE              0x24u
#define BRQ_RRING_BASE_MASK         0xFFFFFFF0u
#define BRQ_RRING_LOG2              0x28u
#define BRQ_RRING_HEAD              0x2Cu
#define BRQ_RRING_TAIL              0x30u
#define BRQ_RING_INDEX_MASK         0xFFFFu
#define BRQ_RING_LOG2_MASK          0xFu
#define BRQ_RING_LOG2_MAX           8u
#define BRQ_ERR_INFO                0x34u
#define BRQ_ERR_INFO_INDEX_MASK     0xFFFFu
#define BRQ_ERR_INFO_RECORD_WRITE   (1u << 16)

/* SNAPSHOT STAMPS */
#define BRQ_STAMP(r)                (0x400u + 4u * (r))
#define BRQ_STAMPS                  128u
#define BRQ_STAMP_EPOCH_MASK        0xFFFFu
#define BRQ_STAMP_VALID             (1u << 16)
#define BRQ_STAMP_WRITTEN           (1u << 17)

/* DESCRIPTORS, 64-bit words */
#define BRQ_DESC_BYTES              512u
#define BRQ_D0_EPOCH_SHIFT          0
#define BRQ_D0_EPOCH_MASK           0xFFFFull
#define BRQ_D0_SPAN_SHIFT           16
#define BRQ_D0_SPAN_MASK            (0x1Full << BRQ_D0_SPAN_SHIFT)
#define BRQ_D0_NC_SHIFT             24
#define BRQ_D0_NC_MASK              (0xFFull << BRQ_D0_NC_SHIFT)
#define BRQ_D0_NCELL_SHIFT          32
#define BRQ_D0_NCELL_MASK           (0x3Full << BRQ_D0_NCELL_SHIFT)
#define BRQ_D0_NSAT_SHIFT           40
#define BRQ_D0_NSAT_MASK            (0x1Full << BRQ_D0_NSAT_SHIFT)
#define BRQ_D0_SIGN                 (1ull << 48)
#define BRQ_D0_CD                   (1ull << 49)
#define BRQ_D0_THR_SHIFT            56
#define BRQ_D0_THR_MASK             (0xFFull << BRQ_D0_THR_SHIFT)
#define BRQ_D1_JOBID_MASK           0xFFFFFFFFull
#define BRQ_D1_RESADDR_SHIFT        32
#define BRQ_DS_CODE_MASK            0x1Full
#define BRQ_DS_RATE_SHIFT           32
#define BRQ_DS_RATE_NOMINAL         0x7FE00000u
#define BRQ_DC_SAT_MASK             0xFull
#define BRQ_DC_CELL_SHIFT           8
#define BRQ_DC_CELL_MASK            (0x1Full << BRQ_DC_CELL_SHIFT)
#define BRQ_DC_DRIFT_SHIFT          16
#define BRQ_DC_DRIFT_MASK           (0xFFFFull << BRQ_DC_DRIFT_SHIFT)
#define BRQ_DC_FCW_SHIFT            32

/* RECORDS, two 64-bit words */
#define BRQ_RECORD_BYTES            16u
#define BRQ_R0_JOBID_MASK           0xFFFFFFFFull
#define BRQ_R0_STATUS_SHIFT         32
#define BRQ_R0_STATUS_MASK          (0x3ull << BRQ_R0_STATUS_SHIFT)
#define BRQ_R0_CAUSE_SHIFT          36
#define BRQ_R0_CAUSE_MASK           (0xFull << BRQ_R0_CAUSE_SHIFT)
#define BRQ_R0_SAT                  (1ull << 40)
#define BRQ_R0_NSAT_SHIFT           48
#define BRQ_R0_NSAT_MASK            (0x1Full << BRQ_R0_NSAT_SHIFT)
#define BRQ_R0_AEXP_SHIFT           56
#define BRQ_R0_AEXP_MASK            (0xFFull << BRQ_R0_AEXP_SHIFT)
#define BRQ_R1_INDEX_MASK           0xFFFFull

enum brq_record_status {
    BRQ_STATUS_COMPLETED = 0,
    BRQ_STATUS_REJECTED = 1,
    BRQ_STATUS_ABORTED = 2,
    BRQ_STATUS_FAILED = 3
};

enum brq_cause {
    BRQ_CAUSE_NONE = 0,
    BRQ_CAUSE_COUNT = 1,
    BRQ_CAUSE_REGION = 2,
    BRQ_CAUSE_WINDOW = 3,
    BRQ_CAUSE_CAPTURE = 4,
    BRQ_CAUSE_CODE = 5,
    BRQ_CAUSE_SIGN = 6,
    BRQ_CAUSE_ORDER = 7,
    BRQ_CAUSE_CD = 8,
    BRQ_CAUSE_SPAN = 9,
    BRQ_CAUSE_RESULT = 10,
    BRQ_CAUSE_GEOMETRY = 11
};

/* RESULT BLOCK, two 64-bit words per peak at RESADDR + 64 s + 16 k */
#define BRQ_RESULT_SAT_BYTES        64u
#define BRQ_RESULT_PEAK_BYTES       16u
#define BRQ_P0_VALUE_MASK           0xFFFFFFull
#define BRQ_P0_PHASE_SHIFT          24
#define BRQ_P0_PHASE_MASK           (0x1FFFFull << BRQ_P0_PHASE_SHIFT)
#define BRQ_P0_ORD_SHIFT            41
#define BRQ_P0_ORD_MASK             (0x1Full << BRQ_P0_ORD_SHIFT)
#define BRQ_P0_DFRAC_SHIFT          46
#define BRQ_P0_DFRAC_MASK           (0x7Full << BRQ_P0_DFRAC_SHIFT)
#define BRQ_P0_DETECTED             (1ull << 53)
#define BRQ_P0_EDGE                 (1ull << 54)
#define BRQ_P0_VALID                (1ull << 55)
#define BRQ_P1_MEAN_MASK            0xFFFFFFull

#endif
