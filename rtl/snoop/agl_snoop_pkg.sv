// ============================================================================
// agl_snoop_pkg.sv : record states and end ports of the snoop unit
// ============================================================================

package agl_snoop_pkg;

  // ==========================================================================
  // Line record state
  // ==========================================================================

  typedef enum logic [3:0] {
    REC_FREE          = 4'd0,
    REC_LOOKUP        = 4'd1,
    REC_WAIT          = 4'd2,
    REC_IDLE          = 4'd3,
    REC_QUEUED        = 4'd4,
    REC_REQUEST       = 4'd5,
    REC_RETRIED       = 4'd6,
    REC_GRANTED       = 4'd7,
    REC_COMMITTED     = 4'd8,
    REC_CANCEL_QUEUED = 4'd9,
    REC_CANCEL_SENT   = 4'd10,
    REC_DONE_WAIT     = 4'd11
  } rec_state_e;

  // ==========================================================================
  // Error kinds waiting for the log port
  // ==========================================================================

  localparam int unsigned ERR_KINDS = 4;

  typedef logic [ERR_KINDS-1:0] err_kinds_t;

  // ==========================================================================
  // End ports, one record each per cycle
  // ==========================================================================

  localparam int unsigned END_COMP = 0;
  localparam int unsigned END_RSPA = 1;
  localparam int unsigned END_LIMIT = 2;
  localparam int unsigned END_CANCEL = 3;
  localparam int unsigned END_RETIRE = 4;
  localparam int unsigned END_SNOOP = 5;
  localparam int unsigned END_CHAIN = 6;
  localparam int unsigned END_PORTS = 7;

endpackage
