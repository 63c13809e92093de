// ============================================================================
// agl_mmu_csr_pkg.sv : IOMMU register map and fields
// ============================================================================

package agl_mmu_csr_pkg;

  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  typedef logic [APB_ADDR_WIDTH-1:0] apb_addr_t;
  typedef logic [APB_DATA_WIDTH-1:0] apb_data_t;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam apb_addr_t REG_ID             = 12'h000;
  localparam apb_addr_t REG_CTRL           = 12'h004;
  localparam apb_addr_t REG_DCT_BASE_LO    = 12'h008;
  localparam apb_addr_t REG_DCT_BASE_HI    = 12'h00C;
  localparam apb_addr_t REG_DCT_LIMIT      = 12'h010;
  localparam apb_addr_t REG_FLT_STATUS     = 12'h020;
  localparam apb_addr_t REG_FLT_POP        = 12'h024;
  localparam apb_addr_t REG_FLT_REC0       = 12'h028;
  localparam apb_addr_t REG_FLT_REC1       = 12'h02C;
  localparam apb_addr_t REG_FLT_IOVA_LO    = 12'h030;
  localparam apb_addr_t REG_FLT_IOVA_HI    = 12'h034;
  localparam apb_addr_t REG_FLT_IPA_LO     = 12'h038;
  localparam apb_addr_t REG_FLT_IPA_HI     = 12'h03C;
  localparam apb_addr_t REG_INV_CMD        = 12'h040;
  localparam apb_addr_t REG_INV_DEVICE     = 12'h044;
  localparam apb_addr_t REG_INV_VMID       = 12'h048;
  localparam apb_addr_t REG_INV_ADDR_LO    = 12'h04C;
  localparam apb_addr_t REG_INV_ADDR_HI    = 12'h050;
  localparam apb_addr_t REG_INV_STATUS     = 12'h054;
  localparam apb_addr_t REG_CONT_STATUS    = 12'h060;
  localparam apb_addr_t REG_CONT_CLEAR     = 12'h064;
  localparam apb_addr_t REG_CONT_CLEAR_ALL = 12'h068;
  localparam apb_addr_t REG_CONT_DEVICE0   = 12'h080;
  localparam apb_addr_t REG_EVT_LOOKUPS    = 12'h0A0;
  localparam apb_addr_t REG_EVT_MISSES     = 12'h0A4;
  localparam apb_addr_t REG_EVT_WALK_READS = 12'h0A8;
  localparam apb_addr_t REG_EVT_FAULTS     = 12'h0AC;
  localparam apb_addr_t REG_EVT_CONTAINED  = 12'h0B0;

  // Containment device registers, one word each from REG_CONT_DEVICE0
  localparam int unsigned MAX_CONTAIN_ENTRIES = 8;

  // ==========================================================================
  // Values and fields
  // ==========================================================================

  localparam apb_data_t ID_VALUE = 32'h494F_4D01;

  // CTRL
  localparam int unsigned CTRL_ENABLE       = 0;
  localparam int unsigned CTRL_BYPASS       = 1;
  localparam int unsigned CTRL_FAULT_IRQ_EN = 2;
  localparam int unsigned CTRL_INV_IRQ_EN   = 3;

  // FLT_STATUS
  localparam int unsigned FLT_COUNT_LSB     = 0;
  localparam int unsigned FLT_COUNT_WIDTH   = 5;
  localparam int unsigned FLT_OVERFLOW      = 8;

  // FLT_REC0
  localparam int unsigned REC0_CAUSE_LSB    = 0;
  localparam int unsigned REC0_STAGE_LSB    = 4;
  localparam int unsigned REC0_LEVEL_LSB    = 6;
  localparam int unsigned REC0_WRITE        = 8;
  localparam int unsigned REC0_PRIV         = 9;
  localparam int unsigned REC0_ID_LSB       = 16;

  // INV_CMD and INV_STATUS
  localparam int unsigned INV_CMD_WIDTH     = 3;
  localparam int unsigned INV_BUSY          = 0;
  localparam int unsigned INV_DONE          = 1;

  // CONT_STATUS and CONT_DEVICE
  localparam int unsigned CONT_ALL          = 8;
  localparam int unsigned CONT_DEVICE_VALID = 31;

endpackage
