// ============================================================================
// agl_fabric_pkg.sv : coherent fabric message formats
// ============================================================================

package agl_fabric_pkg;

  import agl_pkg::*;

  // ==========================================================================
  // Tags
  // ==========================================================================
  // Bit 8 set marks a read tracker index in bits 6:0. Bit 8 clear marks a
  // line record index in bits 7:0.

  localparam int unsigned TAG_WIDTH     = 9;
  localparam int unsigned SNP_TAG_WIDTH = 8;

  typedef logic [TAG_WIDTH-1:0]     fab_tag_t;
  typedef logic [SNP_TAG_WIDTH-1:0] snp_tag_t;

  function automatic fab_tag_t tag_of_rec(rec_idx_t rec);
    return {1'b0, rec};
  endfunction

  function automatic fab_tag_t tag_of_rd(rd_trk_t trk);
    return {1'b1, {(TAG_WIDTH - 1 - RD_TRK_WIDTH) {1'b0}}, trk};
  endfunction

  function automatic logic tag_is_rd(fab_tag_t tag);
    return tag[TAG_WIDTH-1];
  endfunction

  // ==========================================================================
  // Opcodes
  // ==========================================================================
  // Zero is never a valid opcode on a request lane.

  typedef enum logic [2:0] {
    REQ_NONE       = 3'd0,
    REQ_GRANT_FULL = 3'd1,
    REQ_GRANT_PART = 3'd2,
    REQ_CANCEL     = 3'd3,
    REQ_CRD_RETURN = 3'd4,
    REQ_READ       = 3'd5
  } req_op_e;

  typedef enum logic [1:0] {
    RSPA_GRANT     = 2'd0,
    RSPA_RETRY     = 2'd1,
    RSPA_ERROR     = 2'd2,
    RSPA_CRD_GRANT = 2'd3
  } rspa_op_e;

  typedef enum logic {
    SNP_RSP_RELEASED  = 1'b0,
    SNP_RSP_CANCELLED = 1'b1
  } snp_status_e;

  typedef enum logic {
    COMP_OK    = 1'b0,
    COMP_ERROR = 1'b1
  } comp_status_e;

  typedef enum logic {
    DATI_READ_DATA  = 1'b0,
    DATI_GRANT_DATA = 1'b1
  } dati_op_e;

  // ==========================================================================
  // Lane payloads
  // ==========================================================================

  // REQ.W and REQ.R
  typedef struct packed {
    req_op_e    op;
    logic       credited;
    node_id_t   src;
    fab_tag_t   tag;
    line_addr_t addr;
  } req_msg_t;

  // SNP
  typedef struct packed {
    snp_tag_t   stag;
    line_addr_t addr;
  } snp_msg_t;

  // RSP.S
  typedef struct packed {
    snp_status_e status;
    node_id_t    src;
    snp_tag_t    stag;
  } snp_rsp_msg_t;

  // RSP.A
  typedef struct packed {
    rspa_op_e op;
    fab_tag_t tag;
  } rspa_msg_t;

  // RSP.C
  typedef struct packed {
    comp_status_e status;
    fab_tag_t     tag;
  } rspc_msg_t;

  // DAT.O
  typedef struct packed {
    node_id_t   src;
    fab_tag_t   tag;
    line_addr_t addr;
    logic       poison;
    line_mask_t mask;
    line_data_t data;
  } dato_msg_t;

  // DAT.I
  typedef struct packed {
    dati_op_e   op;
    fab_tag_t   tag;
    logic       poison;
    line_data_t data;
  } dati_msg_t;

endpackage
