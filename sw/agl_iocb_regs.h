/* ========================================================================== */
/* agl_iocb_regs.h : Angelica-IOCB APB register map                           */
/* ========================================================================== */

#ifndef AGL_IOCB_REGS_H
#define AGL_IOCB_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */

#define AGL_IOCB_ID_OFFSET                     0x000u
#define AGL_IOCB_BUILD_CFG_OFFSET              0x004u
#define AGL_IOCB_CTRL_OFFSET                   0x008u
#define AGL_IOCB_STATUS_OFFSET                 0x00Cu
#define AGL_IOCB_ERR_STATUS_OFFSET             0x010u
#define AGL_IOCB_IRQ_ENABLE_OFFSET             0x014u
#define AGL_IOCB_TIMEOUT_OFFSET                0x018u
#define AGL_IOCB_RETRY_LIMIT_OFFSET            0x01Cu
#define AGL_IOCB_ERR_LOG_COUNT_OFFSET          0x020u
#define AGL_IOCB_ERR_LOG_INFO_OFFSET           0x024u
#define AGL_IOCB_ERR_LOG_ADDR_LO_OFFSET        0x028u
#define AGL_IOCB_ERR_LOG_ADDR_HI_OFFSET        0x02Cu
#define AGL_IOCB_ERR_LOG_POP_OFFSET            0x030u
#define AGL_IOCB_CONTAIN_FIRST_OFFSET          0x034u
#define AGL_IOCB_CONTAIN_LAST_OFFSET           0x038u
#define AGL_IOCB_SCRATCH_OFFSET                0x03Cu

/* ========================================================================== */
/* ID                                                                         */
/* ========================================================================== */

#define AGL_IOCB_ID_RESET                      0x41474C01u

/* ========================================================================== */
/* BUILD_CFG                                                                  */
/* ========================================================================== */

#define AGL_IOCB_BUILD_CFG_MERGE_EN_SHIFT      0u
#define AGL_IOCB_BUILD_CFG_MERGE_EN_MASK       0x00000001u
#define AGL_IOCB_BUILD_CFG_RELAXED_EN_SHIFT    1u
#define AGL_IOCB_BUILD_CFG_RELAXED_EN_MASK     0x00000002u
#define AGL_IOCB_BUILD_CFG_WR_TRACKERS_SHIFT   8u
#define AGL_IOCB_BUILD_CFG_WR_TRACKERS_MASK    0x00000F00u
#define AGL_IOCB_BUILD_CFG_RD_TRACKERS_SHIFT   12u
#define AGL_IOCB_BUILD_CFG_RD_TRACKERS_MASK    0x0000F000u
#define AGL_IOCB_BUILD_CFG_LINE_RECORDS_SHIFT  16u
#define AGL_IOCB_BUILD_CFG_LINE_RECORDS_MASK   0x000F0000u
#define AGL_IOCB_BUILD_CFG_B_SLOTS_SHIFT       20u
#define AGL_IOCB_BUILD_CFG_B_SLOTS_MASK        0x00F00000u
#define AGL_IOCB_BUILD_CFG_AR_QUEUE_SHIFT      24u
#define AGL_IOCB_BUILD_CFG_AR_QUEUE_MASK       0x0F000000u

/* Default build only, other builds differ in the fields above */
#define AGL_IOCB_BUILD_CFG_RESET               0x07887703u

/* ========================================================================== */
/* CTRL                                                                       */
/* ========================================================================== */

#define AGL_IOCB_CTRL_QUIESCE_SHIFT            0u
#define AGL_IOCB_CTRL_QUIESCE_MASK             0x00000001u
#define AGL_IOCB_CTRL_CONTAIN_CLEAR_SHIFT      1u
#define AGL_IOCB_CTRL_CONTAIN_CLEAR_MASK       0x00000002u
#define AGL_IOCB_CTRL_RESET                    0x00000000u

/* ========================================================================== */
/* STATUS                                                                     */
/* ========================================================================== */

#define AGL_IOCB_STATUS_QUIESCE_ACK_SHIFT      0u
#define AGL_IOCB_STATUS_QUIESCE_ACK_MASK       0x00000001u
#define AGL_IOCB_STATUS_CONTAIN_OPEN_SHIFT     1u
#define AGL_IOCB_STATUS_CONTAIN_OPEN_MASK      0x00000002u
#define AGL_IOCB_STATUS_WR_IDLE_SHIFT          2u
#define AGL_IOCB_STATUS_WR_IDLE_MASK           0x00000004u
#define AGL_IOCB_STATUS_RD_IDLE_SHIFT          3u
#define AGL_IOCB_STATUS_RD_IDLE_MASK           0x00000008u
#define AGL_IOCB_STATUS_LINK_UP_SHIFT          4u
#define AGL_IOCB_STATUS_LINK_UP_MASK           0x00000010u

/* ========================================================================== */
/* ERR_STATUS and IRQ_ENABLE                                                  */
/* ========================================================================== */

#define AGL_IOCB_ERR_STATUS_FABRIC_SHIFT       0u
#define AGL_IOCB_ERR_STATUS_FABRIC_MASK        0x00000001u
#define AGL_IOCB_ERR_STATUS_POISON_SHIFT       1u
#define AGL_IOCB_ERR_STATUS_POISON_MASK        0x00000002u
#define AGL_IOCB_ERR_STATUS_RETRY_LIMIT_SHIFT  2u
#define AGL_IOCB_ERR_STATUS_RETRY_LIMIT_MASK   0x00000004u
#define AGL_IOCB_ERR_STATUS_TIMEOUT_SHIFT      3u
#define AGL_IOCB_ERR_STATUS_TIMEOUT_MASK       0x00000008u
#define AGL_IOCB_ERR_STATUS_LOG_OVERFLOW_SHIFT 4u
#define AGL_IOCB_ERR_STATUS_LOG_OVERFLOW_MASK  0x00000010u
#define AGL_IOCB_ERR_STATUS_RESET              0x00000000u

#define AGL_IOCB_IRQ_ENABLE_ENABLE_SHIFT       0u
#define AGL_IOCB_IRQ_ENABLE_ENABLE_MASK        0x0000001Fu
#define AGL_IOCB_IRQ_ENABLE_FABRIC_SHIFT       0u
#define AGL_IOCB_IRQ_ENABLE_FABRIC_MASK        0x00000001u
#define AGL_IOCB_IRQ_ENABLE_POISON_SHIFT       1u
#define AGL_IOCB_IRQ_ENABLE_POISON_MASK        0x00000002u
#define AGL_IOCB_IRQ_ENABLE_RETRY_LIMIT_SHIFT  2u
#define AGL_IOCB_IRQ_ENABLE_RETRY_LIMIT_MASK   0x00000004u
#define AGL_IOCB_IRQ_ENABLE_TIMEOUT_SHIFT      3u
#define AGL_IOCB_IRQ_ENABLE_TIMEOUT_MASK       0x00000008u
#define AGL_IOCB_IRQ_ENABLE_LOG_OVERFLOW_SHIFT 4u
#define AGL_IOCB_IRQ_ENABLE_LOG_OVERFLOW_MASK  0x00000010u
#define AGL_IOCB_IRQ_ENABLE_RESET              0x00000000u

/* ========================================================================== */
/* TIMEOUT and RETRY_LIMIT                                                    */
/* ========================================================================== */

#define AGL_IOCB_TIMEOUT_PRESCALE_SHIFT        0u
#define AGL_IOCB_TIMEOUT_PRESCALE_MASK         0x0000FFFFu
#define AGL_IOCB_TIMEOUT_RESET                 0x00000400u

#define AGL_IOCB_RETRY_LIMIT_LIMIT_SHIFT       0u
#define AGL_IOCB_RETRY_LIMIT_LIMIT_MASK        0x0000000Fu
#define AGL_IOCB_RETRY_LIMIT_RESET             0x00000008u

/* ========================================================================== */
/* Error log                                                                  */
/* ========================================================================== */

#define AGL_IOCB_ERR_LOG_DEPTH                 8u

#define AGL_IOCB_ERR_LOG_COUNT_COUNT_SHIFT     0u
#define AGL_IOCB_ERR_LOG_COUNT_COUNT_MASK      0x0000000Fu
#define AGL_IOCB_ERR_LOG_COUNT_RESET           0x00000000u

#define AGL_IOCB_ERR_LOG_INFO_TYPE_SHIFT       0u
#define AGL_IOCB_ERR_LOG_INFO_TYPE_MASK        0x00000003u
#define AGL_IOCB_ERR_LOG_INFO_ID_SHIFT         8u
#define AGL_IOCB_ERR_LOG_INFO_ID_MASK          0x0000FF00u
#define AGL_IOCB_ERR_LOG_INFO_TAG_SHIFT        16u
#define AGL_IOCB_ERR_LOG_INFO_TAG_MASK         0x01FF0000u
#define AGL_IOCB_ERR_LOG_INFO_VALID_SHIFT      31u
#define AGL_IOCB_ERR_LOG_INFO_VALID_MASK       0x80000000u
#define AGL_IOCB_ERR_LOG_INFO_RESET            0x00000000u

/* ERR_LOG_INFO type values */
#define AGL_IOCB_ERR_TYPE_FABRIC               0u
#define AGL_IOCB_ERR_TYPE_POISON               1u
#define AGL_IOCB_ERR_TYPE_RETRY_LIMIT          2u
#define AGL_IOCB_ERR_TYPE_TIMEOUT              3u

/* Byte address of the line, bits 5:0 read as zero */
#define AGL_IOCB_ERR_LOG_ADDR_LO_ADDR_SHIFT    0u
#define AGL_IOCB_ERR_LOG_ADDR_LO_ADDR_MASK     0xFFFFFFFFu
#define AGL_IOCB_ERR_LOG_ADDR_LO_RESET         0x00000000u
#define AGL_IOCB_ERR_LOG_ADDR_HI_ADDR_SHIFT    0u
#define AGL_IOCB_ERR_LOG_ADDR_HI_ADDR_MASK     0x0000FFFFu
#define AGL_IOCB_ERR_LOG_ADDR_HI_RESET         0x00000000u

/* ========================================================================== */
/* Containment window                                                         */
/* ========================================================================== */

#define AGL_IOCB_CONTAIN_FIRST_FIRST_SHIFT     0u
#define AGL_IOCB_CONTAIN_FIRST_FIRST_MASK      0x0000FFFFu
#define AGL_IOCB_CONTAIN_FIRST_RESET           0x00000000u
#define AGL_IOCB_CONTAIN_LAST_LAST_SHIFT       0u
#define AGL_IOCB_CONTAIN_LAST_LAST_MASK        0x0000FFFFu
#define AGL_IOCB_CONTAIN_LAST_RESET            0x00000000u

/* ========================================================================== */
/* SCRATCH                                                                    */
/* ========================================================================== */

#define AGL_IOCB_SCRATCH_DATA_SHIFT            0u
#define AGL_IOCB_SCRATCH_DATA_MASK             0xFFFFFFFFu
#define AGL_IOCB_SCRATCH_RESET                 0x00000000u

#endif /* AGL_IOCB_REGS_H */
