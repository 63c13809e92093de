// ============================================================================
// agl_csr_pkg.sv : register map, configuration and error records
// ============================================================================

package agl_csr_pkg;

  import agl_pkg::*;
  import agl_fabric_pkg::*;

  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BUILD_CFG     = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS        = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_STATUS    = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE    = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIMEOUT       = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RETRY_LIMIT   = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_LOG_COUNT = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_LOG_INFO  = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_LOG_ADDR_LO = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_LOG_ADDR_HI = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_LOG_POP   = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONTAIN_FIRST = 12'h034;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONTAIN_LAST  = 12'h038;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SCRATCH       = 12'h03C;

  // ==========================================================================
  // Reset values
  // ==========================================================================

  localparam logic [31:0] ID_VALUE            = 32'h4147_4C01;
  localparam logic [15:0] TIMEOUT_RESET       = 16'h0400;
  localparam logic [RETRY_CNT_WIDTH-1:0] RETRY_LIMIT_RESET = 4'd8;

  // ==========================================================================
  // Bit positions
  // ==========================================================================

  localparam int unsigned CTRL_QUIESCE       = 0;
  localparam int unsigned CTRL_CONTAIN_CLEAR = 1;

  localparam int unsigned STATUS_QUIESCE_ACK  = 0;
  localparam int unsigned STATUS_CONTAIN_OPEN = 1;
  localparam int unsigned STATUS_WR_IDLE      = 2;
  localparam int unsigned STATUS_RD_IDLE      = 3;
  localparam int unsigned STATUS_LINK_UP      = 4;

  localparam int unsigned ERR_FABRIC       = 0;
  localparam int unsigned ERR_POISON       = 1;
  localparam int unsigned ERR_RETRY_LIMIT  = 2;
  localparam int unsigned ERR_TIMEOUT      = 3;
  localparam int unsigned ERR_LOG_OVERFLOW = 4;

  localparam int unsigned ERR_LOG_DEPTH    = 8;
  localparam int unsigned ERR_SOURCES      = 2;

  // ==========================================================================
  // Error records
  // ==========================================================================

  typedef enum logic [1:0] {
    ERR_TYPE_FABRIC      = 2'd0,
    ERR_TYPE_POISON      = 2'd1,
    ERR_TYPE_RETRY_LIMIT = 2'd2,
    ERR_TYPE_TIMEOUT     = 2'd3
  } err_type_e;

  typedef struct packed {
    err_type_e  kind;
    axi_id_t    id;
    fab_tag_t   tag;
    line_addr_t addr;
  } err_event_t;

  // Error sources, one port each on the control unit
  localparam int unsigned ERR_SRC_WRITE = 0;
  localparam int unsigned ERR_SRC_READ  = 1;

  // ==========================================================================
  // Configuration and status
  // ==========================================================================

  typedef struct packed {
    logic                       quiesce_next;
    logic                       contain_clear;
    logic                       timeout_tick;
    logic [RETRY_CNT_WIDTH-1:0] retry_limit;
  } csr_cfg_t;

  typedef struct packed {
    logic front_idle;
    logic order_idle;
    logic records_idle;
    logic read_idle;
    logic fabric_idle;
    logic link_up;
    logic contain_open;
    seq_t contain_first;
    seq_t contain_last;
  } csr_status_t;

endpackage
