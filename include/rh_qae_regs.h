#ifndef RH_QAE_REGS_H
#define RH_QAE_REGS_H

#define RH_BIT(n) (1u << (n))
#define RH_MASK(width, shift) ((((1u << (width)) - 1u)) << (shift))

/* Global registers */
#define RH_ID                      0x0000u
#define RH_ID_VALUE                0x52480100u

#define RH_CAPABILITIES            0x0004u
#define RH_CAP_RINGS_M1_SHIFT      0
#define RH_CAP_RINGS_M1_MASK       RH_MASK(4, 0)
#define RH_CAP_OPCODES_SHIFT       8
#define RH_CAP_OPCODES_MASK        RH_MASK(8, 8)
#define RH_CAP_TABLE_LOG2_SHIFT    16
#define RH_CAP_TABLE_LOG2_MASK     RH_MASK(8, 16)
#define RH_CAP_SLOTS_LOG2_SHIFT    24
#define RH_CAP_SLOTS_LOG2_MASK     (0xFFu << 24)

#define RH_CONTROL                 0x0008u
#define RH_CONTROL_ENABLE          RH_BIT(0)
#define RH_CONTROL_QUIESCE         RH_BIT(1)
#define RH_CONTROL_SOFT_RESET      RH_BIT(8)

#define RH_STATUS                  0x000Cu
#define RH_STATUS_SOFT_RESET_BUSY  RH_BIT(0)
#define RH_STATUS_QUIESCED         RH_BIT(1)
#define RH_STATUS_IDLE             RH_BIT(2)
#define RH_STATUS_TABLE_HELD       RH_BIT(3)
#define RH_STATUS_TABLE_OWNER_SHIFT 4
#define RH_STATUS_TABLE_OWNER_MASK RH_MASK(3, 4)
#define RH_STATUS_TABLE_INVALID    RH_BIT(7)
#define RH_STATUS_TABLE_RECOVERY   RH_BIT(8)

#define RH_IRQ_SUMMARY             0x0010u
#define RH_IRQ_SUMMARY_RINGS_MASK  RH_MASK(8, 0)
#define RH_IRQ_SUMMARY_RAS         RH_BIT(8)

/* RAS registers */
#define RH_RAS_STATUS              0x0100u
#define RH_RAS_STATUS_LOG_VALID    RH_BIT(0)
#define RH_RAS_STATUS_LOG_OVERRUN  RH_BIT(1)
#define RH_RAS_STATUS_KIND_SHIFT   2
#define RH_RAS_STATUS_KIND_MASK    RH_MASK(2, 2)
#define RH_RAS_STATUS_UNIT_SHIFT   4
#define RH_RAS_STATUS_UNIT_MASK    RH_MASK(4, 4)
#define RH_RAS_STATUS_MEMORY_SHIFT 8
#define RH_RAS_STATUS_MEMORY_MASK  RH_MASK(4, 8)

#define RH_RAS_KIND_CORRECTED      1u
#define RH_RAS_KIND_UNCORRECTABLE  2u
#define RH_RAS_KIND_PARITY         3u

#define RH_MEM_REASSEMBLY          0u
#define RH_MEM_TABLE               1u
#define RH_MEM_OVERFLOW            2u
#define RH_MEM_RUN_BUFFER          3u
#define RH_MEM_PARTITION           4u
#define RH_MEM_FIFO                5u
#define RH_MEM_RETIRE              6u
#define RH_MEM_BITMAP              7u
#define RH_MEM_VALUE_QUEUE         8u
#define RH_MEM_FRONTEND            9u
#define RH_MEM_BUILD_LIST          10u
#define RH_MEM_MERGE_GROUP         11u
#define RH_MEM_MERGE_TREE          12u

#define RH_RAS_LOG_ADDRESS         0x0104u
#define RH_RAS_LOG_ADDRESS_MASK    RH_MASK(24, 0)
#define RH_RAS_CORRECTED           0x0108u
#define RH_RAS_UNCORRECTED         0x010Cu
#define RH_RAS_CLEAR               0x0110u
#define RH_RAS_CLEAR_ALL           RH_BIT(0)

#define RH_RAS_IRQ_STATUS          0x0114u
#define RH_RAS_IRQ_MASK            0x0118u
#define RH_RAS_IRQ_CORRECTED       RH_BIT(0)
#define RH_RAS_IRQ_UNCORRECTED     RH_BIT(1)

#define RH_SCRUB_CONTROL           0x011Cu
#define RH_SCRUB_ENABLE            RH_BIT(0)
#define RH_SCRUB_INTERVAL_SHIFT    16
#define RH_SCRUB_INTERVAL_MASK     (0xFFFFu << 16)

#define RH_INJECT                  0x0120u
#define RH_INJECT_SINGLE           RH_BIT(0)
#define RH_INJECT_DOUBLE           RH_BIT(1)
#define RH_INJECT_MEMORY_SHIFT     4
#define RH_INJECT_MEMORY_MASK      RH_MASK(4, 4)

/* Ring registers */
#define RH_NUM_RINGS               8u
#define RH_RING_BASE(r)            (0x1000u + 0x80u * (r))

#define RH_RING_BASE_LO            0x00u
#define RH_RING_BASE_LO_MASK       0xFFFFFFC0u
#define RH_RING_BASE_HI            0x04u
#define RH_RING_COUNT              0x08u
#define RH_RING_COUNT_MASK         RH_MASK(16, 0)

#define RH_RING_MODE               0x0Cu
#define RH_RING_MODE_CHAIN         RH_BIT(0)
#define RH_RING_MODE_WEIGHT_SHIFT  8
#define RH_RING_MODE_WEIGHT_MASK   RH_MASK(5, 8)

#define RH_RING_CONTROL            0x10u
#define RH_RING_CONTROL_ENABLE     RH_BIT(0)
#define RH_RING_CONTROL_ABORT      RH_BIT(1)
#define RH_RING_CONTROL_RESET      RH_BIT(2)

#define RH_RING_DOORBELL           0x14u

#define RH_RING_STATUS             0x18u
#define RH_RING_STATUS_RESET_BUSY    RH_BIT(0)
#define RH_RING_STATUS_FETCH_STALLED RH_BIT(1)
#define RH_RING_STATUS_STOPPED       RH_BIT(2)
#define RH_RING_STATUS_RUNNING       RH_BIT(3)
#define RH_RING_STATUS_HOLDS_TABLE   RH_BIT(4)

#define RH_RING_HEAD               0x1Cu
#define RH_RING_HEAD_MASK          RH_MASK(16, 0)
#define RH_RING_ERROR_ADDR_LO      0x20u
#define RH_RING_ERROR_ADDR_HI      0x24u
#define RH_RING_JOBS_DONE          0x28u

#define RH_RING_IRQ_STATUS         0x2Cu
#define RH_RING_IRQ_MASK           0x30u
#define RH_RING_IRQ_COMPLETION     RH_BIT(0)
#define RH_RING_IRQ_ERROR          RH_BIT(1)

#define RH_RING_COALESCE           0x34u
#define RH_RING_COALESCE_MASK      RH_MASK(8, 0)
#define RH_RING_WATCHDOG           0x38u

#define RH_RING_MSI_ADDR_LO        0x3Cu
#define RH_RING_MSI_ADDR_LO_MASK   0xFFFFFFFCu
#define RH_RING_MSI_ADDR_HI        0x40u
#define RH_RING_MSI_DATA           0x44u
#define RH_RING_MSI_CONTROL        0x48u
#define RH_RING_MSI_ENABLE         RH_BIT(0)

#define RH_RING_NEXT_ADDR_LO       0x4Cu
#define RH_RING_NEXT_ADDR_HI       0x50u

/* Upper address words hold bits 47:32 */
#define RH_ADDR_HI_MASK            RH_MASK(16, 0)

/* Descriptor: 64 bytes, status area in bytes 0 to 31 */
#define RH_DESC_BYTES              64u
#define RH_DESC_STATUS_BYTES       32u

#define RH_DESC_STATUS             0x00u
#define RH_DESC_ROWS_IN            0x08u
#define RH_DESC_ROWS_OUT           0x10u
#define RH_DESC_ERROR_ADDRESS      0x18u
#define RH_DESC_CONTROL            0x20u
#define RH_DESC_BUFFER1            0x28u
#define RH_DESC_BUFFER2            0x30u
#define RH_DESC_USER_TAG           0x38u

#define RH_STATUS_CODE_SHIFT       0
#define RH_STATUS_CODE_MASK        RH_MASK(8, 0)
#define RH_STATUS_FLAGS_SHIFT      8
#define RH_STATUS_FLAGS_MASK       RH_MASK(8, 8)
#define RH_STATUS_DETAIL_SHIFT     16
#define RH_STATUS_DETAIL_MASK      RH_MASK(8, 16)
#define RH_STATUS_DETAIL_UNIT_MASK RH_MASK(4, 16)
#define RH_STATUS_DETAIL_SUB_MASK  RH_MASK(4, 20)
#define RH_STATUS_OWN              RH_BIT(31)

#define RH_FLAG_TABLE_OVERFLOW     RH_BIT(0)
#define RH_FLAG_RECOVERED          RH_BIT(1)
#define RH_FLAG_CORRECTED          RH_BIT(2)
#define RH_FLAG_SMJ_FALLBACK       RH_BIT(3)

#define RH_CONTROL_OPCODE_SHIFT    0
#define RH_CONTROL_OPCODE_MASK     RH_MASK(4, 0)
#define RH_CONTROL_JOIN_SHIFT      4
#define RH_CONTROL_JOIN_MASK       RH_MASK(2, 4)
#define RH_CONTROL_IOC             RH_BIT(8)
#define RH_CONTROL_CHAIN           RH_BIT(9)
#define RH_CONTROL_NEW             RH_BIT(10)
#define RH_CONTROL_RELEASE         RH_BIT(11)

#define RH_OP_FILTER               1u
#define RH_OP_PARTITION            2u
#define RH_OP_SORT                 3u
#define RH_OP_BUILD                4u
#define RH_OP_PROBE                5u
#define RH_OP_SMJ                  6u

#define RH_JOIN_INNER              0u
#define RH_JOIN_SEMI               1u
#define RH_JOIN_ANTI               2u

/* Completion codes */
#define RH_CC_PENDING              0x00u
#define RH_CC_SUCCESS              0x01u
#define RH_CC_BUS_ERROR            0x02u
#define RH_CC_PAGE_ERROR           0x03u
#define RH_CC_DESC_ERROR           0x04u
#define RH_CC_ECC_ERROR            0x05u
#define RH_CC_TABLE_ERROR          0x06u
#define RH_CC_OVERFLOW             0x07u
#define RH_CC_ABORTED              0x08u
#define RH_CC_SCRATCH              0x09u
#define RH_CC_UNSUPPORTED          0x0Au
#define RH_CC_SORT_ORDER           0x0Bu

/* Detail unit numbers */
#define RH_UNIT_FRONTEND           0u
#define RH_UNIT_READ               1u
#define RH_UNIT_DECODER            2u
#define RH_UNIT_FILTER             3u
#define RH_UNIT_HASH               4u
#define RH_UNIT_TABLE              5u
#define RH_UNIT_PARTITION          6u
#define RH_UNIT_SORT               7u
#define RH_UNIT_WRITE              8u
#define RH_UNIT_RECOVERY           9u
#define RH_UNIT_SEQUENCER          10u

#endif
