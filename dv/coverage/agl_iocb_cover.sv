// ============================================================================
// agl_iocb_cover.sv : test plan cover points at the fabric ports
// ============================================================================

module agl_iocb_cover
  import agl_pkg::*;
  import agl_fabric_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input logic         fab_reqw_valid_o,
    input req_msg_t     fab_reqw_o,
    input logic         fab_snp_valid_i,
    input snp_msg_t     fab_snp_i,
    input logic         fab_rsps_valid_o,
    input snp_rsp_msg_t fab_rsps_o,
    input logic         fab_rspa_valid_i,
    input rspa_msg_t    fab_rspa_i,
    input logic         fab_dati_valid_i,
    input dati_msg_t    fab_dati_i,
    input logic         fab_dato_valid_o,
    input dato_msg_t    fab_dato_o,
    input logic         front_idle,
    input logic         order_idle,
    input logic         records_idle,
    input logic         read_idle
);

  localparam int unsigned RECORD_TAGS = 2 ** (TAG_WIDTH - 1);
  localparam int unsigned SNOOP_TAGS  = 2 ** SNP_TAG_WIDTH;

  typedef logic [TAG_WIDTH-2:0] record_t;

  // ==========================================================================
  // Port events
  // ==========================================================================

  logic    grant_request;
  logic    cancel_request;
  logic    write_grant;
  record_t grant_record;
  logic    write_retry;
  logic    write_error;
  logic    commit;
  logic    snoop_response;

  assign grant_request  = fab_reqw_valid_o
                          && ((fab_reqw_o.op == REQ_GRANT_FULL) || (fab_reqw_o.op == REQ_GRANT_PART));
  assign cancel_request = fab_reqw_valid_o && (fab_reqw_o.op == REQ_CANCEL);

  // A grant arrives as GRANT on RSP.A, or as GRANT_DATA on DAT.I in merge builds
  always_comb begin
    write_grant  = 1'b0;
    grant_record = '0;
    if (fab_rspa_valid_i && (fab_rspa_i.op == RSPA_GRANT) && !tag_is_rd(fab_rspa_i.tag)) begin
      write_grant  = 1'b1;
      grant_record = record_t'(fab_rspa_i.tag);
    end else if (fab_dati_valid_i && (fab_dati_i.op == DATI_GRANT_DATA)) begin
      write_grant  = 1'b1;
      grant_record = record_t'(fab_dati_i.tag);
    end
  end

  assign write_retry    = fab_rspa_valid_i && (fab_rspa_i.op == RSPA_RETRY) && !tag_is_rd(fab_rspa_i.tag);
  assign write_error    = fab_rspa_valid_i && (fab_rspa_i.op == RSPA_ERROR) && !tag_is_rd(fab_rspa_i.tag);
  assign commit         = fab_dato_valid_o;
  assign snoop_response = fab_rsps_valid_o;

  // ==========================================================================
  // Record and snoop tables
  // ==========================================================================
  // Testbench-only state, kept per record tag and per snoop tag. A snoop is
  // open from SNP until its RSP.S.

  line_addr_t request_addr_q [RECORD_TAGS];
  logic       request_cred_q [RECORD_TAGS];
  logic       granted_q      [RECORD_TAGS];
  line_addr_t snoop_addr_q   [SNOOP_TAGS];
  logic       snoop_open_q   [SNOOP_TAGS];
  logic       snoop_race_q   [SNOOP_TAGS];
  logic       busy_q = 1'b0;

  logic       snoop_meets_grant;
  logic       rerequest_open;
  logic       other_granted;

  assign snoop_meets_grant = fab_snp_valid_i && write_grant
                             && (fab_snp_i.addr == request_addr_q[grant_record]);

  always_comb begin
    rerequest_open = 1'b0;
    for (int unsigned s = 0; s < SNOOP_TAGS; s++) begin
      if (grant_request && snoop_open_q[s] && (snoop_addr_q[s] == fab_reqw_o.addr)) begin
        rerequest_open = 1'b1;
      end
    end
  end

  always_comb begin
    other_granted = 1'b0;
    for (int unsigned r = 0; r < RECORD_TAGS; r++) begin
      if (granted_q[r] && (record_t'(r) != record_t'(fab_rspa_i.tag))) begin
        other_granted = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned r = 0; r < RECORD_TAGS; r++) begin
        request_addr_q[r] <= '0;
        request_cred_q[r] <= 1'b0;
        granted_q[r]      <= 1'b0;
      end
      for (int unsigned s = 0; s < SNOOP_TAGS; s++) begin
        snoop_addr_q[s] <= '0;
        snoop_open_q[s] <= 1'b0;
        snoop_race_q[s] <= 1'b0;
      end
    end else begin
      if (grant_request) begin
        request_addr_q[record_t'(fab_reqw_o.tag)] <= fab_reqw_o.addr;
        request_cred_q[record_t'(fab_reqw_o.tag)] <= fab_reqw_o.credited;
      end
      if (write_grant) begin
        granted_q[grant_record] <= 1'b1;
      end
      if (commit) begin
        granted_q[record_t'(fab_dato_o.tag)] <= 1'b0;
      end
      if (cancel_request) begin
        granted_q[record_t'(fab_reqw_o.tag)] <= 1'b0;
      end
      if (snoop_response && (fab_rsps_o.status == SNP_RSP_CANCELLED)) begin
        for (int unsigned r = 0; r < RECORD_TAGS; r++) begin
          if (request_addr_q[r] == snoop_addr_q[fab_rsps_o.stag]) begin
            granted_q[r] <= 1'b0;
          end
        end
      end
      if (snoop_response) begin
        snoop_open_q[fab_rsps_o.stag] <= 1'b0;
        snoop_race_q[fab_rsps_o.stag] <= 1'b0;
      end
      if (fab_snp_valid_i) begin
        snoop_addr_q[fab_snp_i.stag] <= fab_snp_i.addr;
        snoop_open_q[fab_snp_i.stag] <= 1'b1;
        snoop_race_q[fab_snp_i.stag] <= snoop_meets_grant;
      end
    end
  end

  // Work in flight outside reset, held without reset so that the next reset
  // edge can see it. It starts clear, so that the reset at time zero never counts.
  always_ff @(posedge clk_i) begin
    busy_q <= rst_ni && !(front_idle && order_idle && records_idle && read_idle);
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Snoop in the cycle of its grant, answered after a forced commit or cancelled
  cp_snoop_with_grant_released : cover property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_response && snoop_race_q[fab_rsps_o.stag] && (fab_rsps_o.status == SNP_RSP_RELEASED));
  cp_snoop_with_grant_cancelled : cover property (@(posedge clk_i) disable iff (!rst_ni)
      snoop_response && snoop_race_q[fab_rsps_o.stag] && (fab_rsps_o.status == SNP_RSP_CANCELLED));

  // Re-request on REQ.W while the snoop of its line has no RSP.S yet
  cp_rerequest_before_snoop_response : cover property (@(posedge clk_i) disable iff (!rst_ni)
      rerequest_open);

  // ERROR on a write grant request
  cp_error_on_write : cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_error);

  // Credited reissue whose grant is answered with CANCEL
  cp_credited_grant_cancelled : cover property (@(posedge clk_i) disable iff (!rst_ni)
      cancel_request && request_cred_q[record_t'(fab_reqw_o.tag)]
      && granted_q[record_t'(fab_reqw_o.tag)]);

  // RETRY for a write while another record holds a grant
  cp_retry_with_grants_held : cover property (@(posedge clk_i) disable iff (!rst_ni)
      write_retry && other_granted);

  // Reset asserted with work in flight
  cp_reset_under_traffic : cover property (@(posedge clk_i)
      !rst_ni && busy_q);

endmodule

bind agl_iocb agl_iocb_cover u_plan_cover (.*);
