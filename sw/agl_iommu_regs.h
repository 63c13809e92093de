/* ========================================================================== */
/* agl_iommu_regs.h : Angelica-IOMMU registers and table formats              */
/* ========================================================================== */

#ifndef AGL_IOMMU_REGS_H
#define AGL_IOMMU_REGS_H

/* ========================================================================== */
/* Register offsets                                                           */
/* ========================================================================== */

#define AGL_IOMMU_ID_OFFSET                      0x000u
#define AGL_IOMMU_CTRL_OFFSET                    0x004u
#define AGL_IOMMU_DCT_BASE_LO_OFFSET             0x008u
#define AGL_IOMMU_DCT_BASE_HI_OFFSET             0x00Cu
#define AGL_IOMMU_DCT_LIMIT_OFFSET               0x010u
#define AGL_IOMMU_FLT_STATUS_OFFSET              0x020u
#define AGL_IOMMU_FLT_POP_OFFSET                 0x024u
#define AGL_IOMMU_FLT_REC0_OFFSET                0x028u
#define AGL_IOMMU_FLT_REC1_OFFSET                0x02Cu
#define AGL_IOMMU_FLT_IOVA_LO_OFFSET             0x030u
#define AGL_IOMMU_FLT_IOVA_HI_OFFSET             0x034u
#define AGL_IOMMU_FLT_IPA_LO_OFFSET              0x038u
#define AGL_IOMMU_FLT_IPA_HI_OFFSET              0x03Cu
#define AGL_IOMMU_INV_CMD_OFFSET                 0x040u
#define AGL_IOMMU_INV_DEVICE_OFFSET              0x044u
#define AGL_IOMMU_INV_VMID_OFFSET                0x048u
#define AGL_IOMMU_INV_ADDR_LO_OFFSET             0x04Cu
#define AGL_IOMMU_INV_ADDR_HI_OFFSET             0x050u
#define AGL_IOMMU_INV_STATUS_OFFSET              0x054u
#define AGL_IOMMU_CONT_STATUS_OFFSET             0x060u
#define AGL_IOMMU_CONT_CLEAR_OFFSET              0x064u
#define AGL_IOMMU_CONT_CLEAR_ALL_OFFSET          0x068u
#define AGL_IOMMU_CONT_DEVICE_OFFSET(i)          (0x080u + 4u * (unsigned)(i))
#define AGL_IOMMU_EVT_LOOKUPS_OFFSET             0x0A0u
#define AGL_IOMMU_EVT_MISSES_OFFSET              0x0A4u
#define AGL_IOMMU_EVT_WALK_READS_OFFSET          0x0A8u
#define AGL_IOMMU_EVT_FAULTS_OFFSET              0x0ACu
#define AGL_IOMMU_EVT_CONTAINED_OFFSET           0x0B0u

/* ========================================================================== */
/* ID                                                                         */
/* ========================================================================== */

#define AGL_IOMMU_ID_RESET                       0x494F4D01u

/* ========================================================================== */
/* CTRL                                                                       */
/* ========================================================================== */

#define AGL_IOMMU_CTRL_ENABLE_SHIFT              0u
#define AGL_IOMMU_CTRL_ENABLE_MASK               0x00000001u
#define AGL_IOMMU_CTRL_BYPASS_SHIFT              1u
#define AGL_IOMMU_CTRL_BYPASS_MASK               0x00000002u
#define AGL_IOMMU_CTRL_FAULT_IRQ_EN_SHIFT        2u
#define AGL_IOMMU_CTRL_FAULT_IRQ_EN_MASK         0x00000004u
#define AGL_IOMMU_CTRL_INV_IRQ_EN_SHIFT          3u
#define AGL_IOMMU_CTRL_INV_IRQ_EN_MASK           0x00000008u
#define AGL_IOMMU_CTRL_RESET                     0x00000000u

/* ========================================================================== */
/* Device context table                                                       */
/* ========================================================================== */

/* DCT_BASE bits 31:12 sit in place, bits 11:0 read as zero */
#define AGL_IOMMU_DCT_BASE_LO_BASE_SHIFT         12u
#define AGL_IOMMU_DCT_BASE_LO_BASE_MASK          0xFFFFF000u
#define AGL_IOMMU_DCT_BASE_LO_RESET              0x00000000u
#define AGL_IOMMU_DCT_BASE_HI_BASE_SHIFT         0u
#define AGL_IOMMU_DCT_BASE_HI_BASE_MASK          0x0000FFFFu
#define AGL_IOMMU_DCT_BASE_HI_RESET              0x00000000u

#define AGL_IOMMU_DCT_LIMIT_LIMIT_SHIFT          0u
#define AGL_IOMMU_DCT_LIMIT_LIMIT_MASK           0x0001FFFFu
#define AGL_IOMMU_DCT_LIMIT_RESET                0x00000000u

/* ========================================================================== */
/* Fault queue                                                                */
/* ========================================================================== */

#define AGL_IOMMU_FLT_STATUS_COUNT_SHIFT         0u
#define AGL_IOMMU_FLT_STATUS_COUNT_MASK          0x0000001Fu
#define AGL_IOMMU_FLT_STATUS_OVERFLOW_SHIFT      8u
#define AGL_IOMMU_FLT_STATUS_OVERFLOW_MASK       0x00000100u
#define AGL_IOMMU_FLT_STATUS_RESET               0x00000000u

#define AGL_IOMMU_FLT_REC0_CAUSE_SHIFT           0u
#define AGL_IOMMU_FLT_REC0_CAUSE_MASK            0x0000000Fu
#define AGL_IOMMU_FLT_REC0_STAGE_SHIFT           4u
#define AGL_IOMMU_FLT_REC0_STAGE_MASK            0x00000030u
#define AGL_IOMMU_FLT_REC0_LEVEL_SHIFT           6u
#define AGL_IOMMU_FLT_REC0_LEVEL_MASK            0x000000C0u
#define AGL_IOMMU_FLT_REC0_WRITE_SHIFT           8u
#define AGL_IOMMU_FLT_REC0_WRITE_MASK            0x00000100u
#define AGL_IOMMU_FLT_REC0_PRIV_SHIFT            9u
#define AGL_IOMMU_FLT_REC0_PRIV_MASK             0x00000200u
#define AGL_IOMMU_FLT_REC0_AXI_ID_SHIFT          16u
#define AGL_IOMMU_FLT_REC0_AXI_ID_MASK           0x00FF0000u
#define AGL_IOMMU_FLT_REC0_RESET                 0x00000000u

#define AGL_IOMMU_FLT_REC1_DEVICE_SHIFT          0u
#define AGL_IOMMU_FLT_REC1_DEVICE_MASK           0x0000FFFFu
#define AGL_IOMMU_FLT_REC1_RESET                 0x00000000u

#define AGL_IOMMU_FLT_IOVA_LO_IOVA_SHIFT         0u
#define AGL_IOMMU_FLT_IOVA_LO_IOVA_MASK          0xFFFFFFFFu
#define AGL_IOMMU_FLT_IOVA_HI_IOVA_SHIFT         0u
#define AGL_IOMMU_FLT_IOVA_HI_IOVA_MASK          0xFFFFFFFFu
#define AGL_IOMMU_FLT_IPA_LO_IPA_SHIFT           0u
#define AGL_IOMMU_FLT_IPA_LO_IPA_MASK            0xFFFFFFFFu
#define AGL_IOMMU_FLT_IPA_HI_IPA_SHIFT           0u
#define AGL_IOMMU_FLT_IPA_HI_IPA_MASK            0x0000FFFFu

/* Fault causes */
#define AGL_IOMMU_CAUSE_NONE                     0u
#define AGL_IOMMU_CAUSE_DEVICE_RANGE             1u
#define AGL_IOMMU_CAUSE_CONTEXT                  2u
#define AGL_IOMMU_CAUSE_WALK_ERROR               3u
#define AGL_IOMMU_CAUSE_TRANSLATION              4u
#define AGL_IOMMU_CAUSE_PERMISSION               5u
#define AGL_IOMMU_CAUSE_ACCESS                   6u
#define AGL_IOMMU_CAUSE_ADDRESS_SIZE             7u
#define AGL_IOMMU_CAUSE_CROSS_4K                 8u
#define AGL_IOMMU_CAUSE_DISABLED                 9u

/* Fault stages */
#define AGL_IOMMU_STAGE_NONE                     0u
#define AGL_IOMMU_STAGE_1                        1u
#define AGL_IOMMU_STAGE_2                        2u

/* ========================================================================== */
/* Invalidation                                                               */
/* ========================================================================== */

#define AGL_IOMMU_INV_CMD_CMD_SHIFT              0u
#define AGL_IOMMU_INV_CMD_CMD_MASK               0x00000007u

/* Command codes, 0 and 7 are answered PSLVERR */
#define AGL_IOMMU_INV_ALL                        1u
#define AGL_IOMMU_INV_VMID                       2u
#define AGL_IOMMU_INV_DEVICE                     3u
#define AGL_IOMMU_INV_DEVICE_IOVA                4u
#define AGL_IOMMU_INV_VMID_IPA                   5u
#define AGL_IOMMU_INV_SYNC                       6u

#define AGL_IOMMU_INV_DEVICE_DEVICE_SHIFT        0u
#define AGL_IOMMU_INV_DEVICE_DEVICE_MASK         0x0000FFFFu
#define AGL_IOMMU_INV_DEVICE_RESET               0x00000000u
#define AGL_IOMMU_INV_VMID_VMID_SHIFT            0u
#define AGL_IOMMU_INV_VMID_VMID_MASK             0x0000FFFFu
#define AGL_IOMMU_INV_VMID_RESET                 0x00000000u

/* Address bits 31:12 sit in place, bits 11:0 read as zero */
#define AGL_IOMMU_INV_ADDR_LO_ADDR_SHIFT         12u
#define AGL_IOMMU_INV_ADDR_LO_ADDR_MASK          0xFFFFF000u
#define AGL_IOMMU_INV_ADDR_LO_RESET              0x00000000u
#define AGL_IOMMU_INV_ADDR_HI_ADDR_SHIFT         0u
#define AGL_IOMMU_INV_ADDR_HI_ADDR_MASK          0xFFFFFFFFu
#define AGL_IOMMU_INV_ADDR_HI_RESET              0x00000000u

#define AGL_IOMMU_INV_STATUS_BUSY_SHIFT          0u
#define AGL_IOMMU_INV_STATUS_BUSY_MASK           0x00000001u
#define AGL_IOMMU_INV_STATUS_DONE_SHIFT          1u
#define AGL_IOMMU_INV_STATUS_DONE_MASK           0x00000002u
#define AGL_IOMMU_INV_STATUS_RESET               0x00000000u

/* ========================================================================== */
/* Containment                                                                */
/* ========================================================================== */

/* Registers of entries at or above CONTAIN_ENTRIES read as zero */
#define AGL_IOMMU_CONT_DEVICE_REGS               8u

#define AGL_IOMMU_CONT_STATUS_VALID_SHIFT        0u
#define AGL_IOMMU_CONT_STATUS_VALID_MASK         0x000000FFu
#define AGL_IOMMU_CONT_STATUS_ALL_SHIFT          8u
#define AGL_IOMMU_CONT_STATUS_ALL_MASK           0x00000100u
#define AGL_IOMMU_CONT_STATUS_RESET              0x00000000u

#define AGL_IOMMU_CONT_CLEAR_DEVICE_SHIFT        0u
#define AGL_IOMMU_CONT_CLEAR_DEVICE_MASK         0x0000FFFFu

#define AGL_IOMMU_CONT_DEVICE_DEVICE_SHIFT       0u
#define AGL_IOMMU_CONT_DEVICE_DEVICE_MASK        0x0000FFFFu
#define AGL_IOMMU_CONT_DEVICE_VALID_SHIFT        31u
#define AGL_IOMMU_CONT_DEVICE_VALID_MASK         0x80000000u
#define AGL_IOMMU_CONT_DEVICE_RESET              0x00000000u

/* ========================================================================== */
/* Event counters                                                             */
/* ========================================================================== */

#define AGL_IOMMU_EVT_COUNT_SHIFT                0u
#define AGL_IOMMU_EVT_COUNT_MASK                 0xFFFFFFFFu
#define AGL_IOMMU_EVT_RESET                      0x00000000u

/* ========================================================================== */
/* Device context, eight 64-bit words at DCT_BASE + 64 * device               */
/* ========================================================================== */

#define AGL_IOMMU_CTX_BYTES                      64u
#define AGL_IOMMU_CTX_WORDS                      8u

/* Word 0 */
#define AGL_IOMMU_CTX0_V_SHIFT                   0u
#define AGL_IOMMU_CTX0_V_MASK                    0x0000000000000001ull
#define AGL_IOMMU_CTX0_S1_MODE_SHIFT             1u
#define AGL_IOMMU_CTX0_S1_MODE_MASK              0x0000000000000006ull
#define AGL_IOMMU_CTX0_S2_MODE_SHIFT             3u
#define AGL_IOMMU_CTX0_S2_MODE_MASK              0x0000000000000018ull
#define AGL_IOMMU_CTX0_FSUP_SHIFT                5u
#define AGL_IOMMU_CTX0_FSUP_MASK                 0x0000000000000020ull
#define AGL_IOMMU_CTX0_VMID_SHIFT                16u
#define AGL_IOMMU_CTX0_VMID_MASK                 0x00000000FFFF0000ull
#define AGL_IOMMU_CTX0_RESERVED_MASK             0xFFFFFFFF0000FFC0ull

/* Words 1 and 2, root table page numbers */
#define AGL_IOMMU_CTX1_S1_ROOT_SHIFT             12u
#define AGL_IOMMU_CTX1_S1_ROOT_MASK              0x0000FFFFFFFFF000ull
#define AGL_IOMMU_CTX1_RESERVED_MASK             0xFFFF000000000FFFull
#define AGL_IOMMU_CTX2_S2_ROOT_SHIFT             12u
#define AGL_IOMMU_CTX2_S2_ROOT_MASK              0x0000FFFFFFFFF000ull
#define AGL_IOMMU_CTX2_RESERVED_MASK             0xFFFF000000000FFFull

/* Words 3 to 7 are reserved and must be zero */

/* Stage modes */
#define AGL_IOMMU_MODE_OFF                       0u
#define AGL_IOMMU_MODE_3LEVEL                    1u
#define AGL_IOMMU_MODE_4LEVEL                    2u

/* ========================================================================== */
/* Page table entry, both stages                                              */
/* ========================================================================== */

#define AGL_IOMMU_PTE_BYTES                      8u
#define AGL_IOMMU_PTES_PER_TABLE                 512u
#define AGL_IOMMU_TABLE_BYTES                    4096u

#define AGL_IOMMU_PTE_V_SHIFT                    0u
#define AGL_IOMMU_PTE_V_MASK                     0x0000000000000001ull
#define AGL_IOMMU_PTE_R_SHIFT                    1u
#define AGL_IOMMU_PTE_R_MASK                     0x0000000000000002ull
#define AGL_IOMMU_PTE_W_SHIFT                    2u
#define AGL_IOMMU_PTE_W_MASK                     0x0000000000000004ull
#define AGL_IOMMU_PTE_U_SHIFT                    3u
#define AGL_IOMMU_PTE_U_MASK                     0x0000000000000008ull
#define AGL_IOMMU_PTE_A_SHIFT                    4u
#define AGL_IOMMU_PTE_A_MASK                     0x0000000000000010ull
#define AGL_IOMMU_PTE_D_SHIFT                    5u
#define AGL_IOMMU_PTE_D_MASK                     0x0000000000000020ull
#define AGL_IOMMU_PTE_PPN_SHIFT                  12u
#define AGL_IOMMU_PTE_PPN_MASK                   0x0000FFFFFFFFF000ull
#define AGL_IOMMU_PTE_RESERVED_MASK              0xFFFF000000000FC0ull

/* Input bits indexed by level 0 to 3 start at these bit positions */
#define AGL_IOMMU_LEVEL_INDEX_BITS               9u
#define AGL_IOMMU_LEVEL_SHIFT(level)             (39u - 9u * (unsigned)(level))

#endif /* AGL_IOMMU_REGS_H */
