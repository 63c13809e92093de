// ============================================================================
// agl_fab_engine.sv : fabric lanes, link credits, retry and dispatch
// ============================================================================

`include "agl_assert.svh"

module agl_fab_engine
  import agl_pkg::*;
  import agl_fabric_pkg::*;
#(
    parameter int unsigned LINE_RECORDS = 256,
    parameter int unsigned RD_TRACKERS  = 128
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input node_id_t                       node_id_i,
    input logic     [RETRY_CNT_WIDTH-1:0] retry_limit_i,

    output logic         fab_link_active_o,
    input  logic         fab_link_active_i,
    output logic         fab_reqw_valid_o,
    output req_msg_t     fab_reqw_o,
    input  logic         fab_reqw_crd_i,
    output logic         fab_reqr_valid_o,
    output req_msg_t     fab_reqr_o,
    input  logic         fab_reqr_crd_i,
    input  logic         fab_snp_valid_i,
    input  snp_msg_t     fab_snp_i,
    output logic         fab_snp_crd_o,
    output logic         fab_rsps_valid_o,
    output snp_rsp_msg_t fab_rsps_o,
    input  logic         fab_rsps_crd_i,
    input  logic         fab_rspa_valid_i,
    input  rspa_msg_t    fab_rspa_i,
    output logic         fab_rspa_crd_o,
    input  logic         fab_rspc_valid_i,
    input  rspc_msg_t    fab_rspc_i,
    output logic         fab_rspc_crd_o,
    output logic         fab_dato_valid_o,
    output dato_msg_t    fab_dato_o,
    input  logic         fab_dato_crd_i,
    input  logic         fab_dati_valid_i,
    input  dati_msg_t    fab_dati_i,
    output logic         fab_dati_crd_o,

    input  logic         wreq_valid_i,
    output logic         wreq_ready_o,
    input  wreq_t        wreq_i,
    input  logic         rreq_valid_i,
    output logic         rreq_ready_o,
    input  rreq_t        rreq_i,
    input  logic         snp_rsp_valid_i,
    output logic         snp_rsp_ready_o,
    input  snp_rsp_msg_t snp_rsp_i,
    output logic         dato_credit_o,
    input  logic         dato_reserve_i,
    input  logic         dato_valid_i,
    input  dato_msg_t    dato_i,
    input  age_t         accept_age_i,
    input  logic [1:0]   wr_age_phase_i,
    input  logic [1:0]   rd_age_phase_i,

    output logic      snp_valid_o,
    output snp_msg_t  snp_o,
    output logic      rspa_valid_o,
    output rspa_msg_t rspa_o,
    output logic      rspc_valid_o,
    output rspc_msg_t rspc_o,
    output logic      dati_valid_o,
    output dati_msg_t dati_o,
    output logic      reissue_valid_o,
    output fab_tag_t  reissue_tag_o,
    output logic      limit_valid_o,
    output fab_tag_t  limit_tag_o,
    output logic      age_hold_o,
    output logic      age_hold_edge_o,

    output logic link_up_o,
    output logic idle_o
);


  // ==========================================================================
  // Link bring-up
  // ==========================================================================

  logic     active_q;
  logic     peer_seen_q;
  logic     link_up_q;
  logic     rx_enable;
  node_id_t node_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      peer_seen_q <= 1'b0;
      link_up_q   <= 1'b0;
    end else begin
      active_q    <= 1'b1;
      peer_seen_q <= peer_seen_q || fab_link_active_i;
      link_up_q   <= fab_link_active_i && active_q;
    end
  end

  // The strap is static, so its register needs no reset
  always_ff @(posedge clk_i) begin
    node_id_q <= node_id_i;
  end

  assign fab_link_active_o = active_q;
  assign link_up_o         = link_up_q;
  assign rx_enable         = active_q && peer_seen_q;

  // ==========================================================================
  // Inbound registers
  // ==========================================================================

  logic      snp_in_valid_q;
  snp_msg_t  snp_in_q;
  logic      rspa_valid_q;
  rspa_msg_t rspa_q;
  logic      rspc_valid_q;
  rspc_msg_t rspc_q;
  logic      dati_valid_q;
  dati_msg_t dati_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_in_valid_q <= 1'b0;
      rspa_valid_q   <= 1'b0;
      rspc_valid_q   <= 1'b0;
      dati_valid_q   <= 1'b0;
    end else begin
      snp_in_valid_q <= fab_snp_valid_i;
      rspa_valid_q   <= fab_rspa_valid_i;
      rspc_valid_q   <= fab_rspc_valid_i;
      dati_valid_q   <= fab_dati_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fab_snp_valid_i) begin
      snp_in_q <= fab_snp_i;
    end
    if (fab_rspa_valid_i) begin
      rspa_q <= fab_rspa_i;
    end
    if (fab_rspc_valid_i) begin
      rspc_q <= fab_rspc_i;
    end
    if (fab_dati_valid_i) begin
      dati_q <= fab_dati_i;
    end
  end

  assign rspa_valid_o = rspa_valid_q;
  assign rspa_o       = rspa_q;
  assign rspc_valid_o = rspc_valid_q;
  assign rspc_o       = rspc_q;
  assign dati_valid_o = dati_valid_q;
  assign dati_o       = dati_q;

  // ==========================================================================
  // Snoop stage
  // ==========================================================================
  // The snoop unit takes a snoop in every cycle, so one register stage
  // replaces a queue here.

  logic     snp_valid_q;
  snp_msg_t snp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= snp_in_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (snp_in_valid_q) begin
      snp_q <= snp_in_q;
    end
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o       = snp_q;

  // ==========================================================================
  // Inbound credit returns
  // ==========================================================================

  agl_fab_rx_credit u_rspa_rx_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(rx_enable),
      .free_i  (rspa_valid_q),
      .crd_o   (fab_rspa_crd_o)
  );

  agl_fab_rx_credit u_rspc_rx_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(rx_enable),
      .free_i  (rspc_valid_q),
      .crd_o   (fab_rspc_crd_o)
  );

  agl_fab_rx_credit u_dati_rx_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(rx_enable),
      .free_i  (dati_valid_q),
      .crd_o   (fab_dati_crd_o)
  );

  // ==========================================================================
  // Outbound credit counters
  // ==========================================================================

  logic reqw_avail;
  logic reqr_avail;
  logic rsps_avail;
  logic dato_avail;
  logic reqw_send;
  logic reqr_send;
  logic rsps_send;

  agl_fab_tx_credit u_reqw_tx_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .crd_i  (fab_reqw_crd_i),
      .take_i (reqw_send),
      .avail_o(reqw_avail)
  );

  agl_fab_tx_credit u_reqr_tx_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .crd_i  (fab_reqr_crd_i),
      .take_i (reqr_send),
      .avail_o(reqr_avail)
  );

  agl_fab_tx_credit u_rsps_tx_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .crd_i  (fab_rsps_crd_i),
      .take_i (rsps_send),
      .avail_o(rsps_avail)
  );

  // DAT.O credits are taken at reservation, two cycles ahead of the send
  agl_fab_tx_credit u_dato_tx_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .crd_i  (fab_dato_crd_i),
      .take_i (dato_reserve_i),
      .avail_o(dato_avail)
  );

  assign dato_credit_o = dato_avail;

  // ==========================================================================
  // Retry pool
  // ==========================================================================

  logic wreq_fire;
  logic rreq_fire;
  logic crd_return_valid;
  logic crd_return_fire;
  logic retry_idle;

  agl_fab_retry #(
      .LINE_RECORDS(LINE_RECORDS),
      .RD_TRACKERS (RD_TRACKERS)
  ) u_retry (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .retry_limit_i     (retry_limit_i),
      .rspa_valid_i      (rspa_valid_q),
      .rspa_i            (rspa_q),
      .rspc_valid_i      (rspc_valid_q),
      .rspc_tag_i        (rspc_q.tag),
      .dati_valid_i      (dati_valid_q),
      .dati_tag_i        (dati_q.tag),
      .wsent_valid_i     (wreq_fire && (wreq_i.kind != WREQ_CANCEL)),
      .wsent_rec_i       (wreq_i.rec),
      .wsent_age_i       (wreq_i.age),
      .wsent_credited_i  (wreq_i.credited),
      .rsent_valid_i     (rreq_fire),
      .rsent_trk_i       (rreq_i.trk),
      .rsent_age_i       (rreq_i.age),
      .rsent_credited_i  (rreq_i.credited),
      .accept_age_i      (accept_age_i),
      .wr_age_phase_i    (wr_age_phase_i),
      .rd_age_phase_i    (rd_age_phase_i),
      .crd_return_valid_o(crd_return_valid),
      .crd_return_ready_i(reqw_avail),
      .reissue_valid_o   (reissue_valid_o),
      .reissue_tag_o     (reissue_tag_o),
      .limit_valid_o     (limit_valid_o),
      .limit_tag_o       (limit_tag_o),
      .age_hold_o        (age_hold_o),
      .age_hold_edge_o   (age_hold_edge_o),
      .idle_o            (retry_idle)
  );

  // ==========================================================================
  // REQ.W
  // ==========================================================================
  // A pending CRD_RETURN goes ahead of grant requests and cancels.

  logic     reqw_valid_q;
  req_msg_t reqw_q;
  req_msg_t reqw_d;

  assign wreq_ready_o    = reqw_avail && !crd_return_valid;
  assign wreq_fire       = wreq_valid_i && wreq_ready_o;
  assign crd_return_fire = crd_return_valid && reqw_avail;
  assign reqw_send       = wreq_fire || crd_return_fire;

  always_comb begin
    reqw_d = '0;
    reqw_d.src = node_id_q;
    if (crd_return_valid) begin
      reqw_d.op = REQ_CRD_RETURN;
    end else begin
      unique case (wreq_i.kind)
        WREQ_GRANT_FULL: reqw_d.op = REQ_GRANT_FULL;
        WREQ_GRANT_PART: reqw_d.op = REQ_GRANT_PART;
        default:         reqw_d.op = REQ_CANCEL;
      endcase
      reqw_d.credited = wreq_i.credited && (wreq_i.kind != WREQ_CANCEL);
      reqw_d.tag      = tag_of_rec(wreq_i.rec);
      reqw_d.addr     = wreq_i.addr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reqw_valid_q <= 1'b0;
    end else begin
      reqw_valid_q <= reqw_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reqw_send) begin
      reqw_q <= reqw_d;
    end
  end

  assign fab_reqw_valid_o = reqw_valid_q;
  assign fab_reqw_o       = reqw_q;

  // ==========================================================================
  // REQ.R
  // ==========================================================================

  logic     reqr_valid_q;
  req_msg_t reqr_q;

  assign rreq_ready_o = reqr_avail;
  assign rreq_fire    = rreq_valid_i && rreq_ready_o;
  assign reqr_send    = rreq_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reqr_valid_q <= 1'b0;
    end else begin
      reqr_valid_q <= reqr_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reqr_send) begin
      reqr_q.op       <= REQ_READ;
      reqr_q.credited <= rreq_i.credited;
      reqr_q.src      <= node_id_q;
      reqr_q.tag      <= tag_of_rd(rreq_i.trk);
      reqr_q.addr     <= rreq_i.addr;
    end
  end

  assign fab_reqr_valid_o = reqr_valid_q;
  assign fab_reqr_o       = reqr_q;

  // ==========================================================================
  // RSP.S
  // ==========================================================================

  logic         rsps_valid_q;
  snp_rsp_msg_t rsps_q;

  assign snp_rsp_ready_o = rsps_avail;
  assign rsps_send       = snp_rsp_valid_i && snp_rsp_ready_o;

  // A SNP credit returns with an answer, so no more than RX_CREDITS snoops
  // are ever inside the bridge. The snoop unit relies on that for its answer
  // bound and has no admission limit of its own.
  agl_fab_rx_credit u_snp_rx_credit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(rx_enable),
      .free_i  (rsps_send),
      .crd_o   (fab_snp_crd_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsps_valid_q <= 1'b0;
    end else begin
      rsps_valid_q <= rsps_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsps_send) begin
      rsps_q.status <= snp_rsp_i.status;
      rsps_q.src    <= node_id_q;
      rsps_q.stag   <= snp_rsp_i.stag;
    end
  end

  assign fab_rsps_valid_o = rsps_valid_q;
  assign fab_rsps_o       = rsps_q;

  // ==========================================================================
  // DAT.O
  // ==========================================================================

  logic      dato_valid_q;
  dato_msg_t dato_q;
  credit_t   dato_reserved_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dato_valid_q    <= 1'b0;
      dato_reserved_q <= '0;
    end else begin
      dato_valid_q    <= dato_valid_i;
      dato_reserved_q <= dato_reserved_q + credit_t'(dato_reserve_i) - credit_t'(dato_valid_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (dato_valid_i) begin
      dato_q     <= dato_i;
      dato_q.src <= node_id_q;
    end
  end

  assign fab_dato_valid_o = dato_valid_q;
  assign fab_dato_o = dato_q;

  // ==========================================================================
  // Idle
  // ==========================================================================

  assign idle_o = retry_idle && !snp_valid_q && !snp_in_valid_q
               && !rspa_valid_q && !rspc_valid_q && !dati_valid_q
               && !reqw_valid_q && !reqr_valid_q && !rsps_valid_q
               && !dato_valid_q && (dato_reserved_q == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_dato_reserve_credit, dato_reserve_i |-> dato_credit_o)
  `AGL_ASSERT(a_dato_valid_reserved, dato_valid_i |-> (dato_reserved_q != '0))
  `AGL_ASSERT(a_one_reqw_source, !(wreq_fire && crd_return_fire))

  `AGL_COVER(c_dato_reserve_with_return, dato_reserve_i && fab_dato_crd_i)
  `AGL_COVER(c_crd_return_blocks_wreq, wreq_valid_i && crd_return_fire)
  `AGL_COVER(c_rx_return_and_sink, fab_rspa_crd_o && rspa_valid_q)
  `AGL_ASSERT_KNOWN(a_wreq_known, wreq_valid_i, wreq_i)
  `AGL_ASSERT_KNOWN(a_rreq_known, rreq_valid_i, rreq_i)
  `AGL_ASSERT_KNOWN(a_snp_rsp_known, snp_rsp_valid_i, snp_rsp_i)
  `AGL_ASSERT_KNOWN(a_dato_known, dato_valid_i, {dato_i.tag, dato_i.addr, dato_i.mask})
  `AGL_ASSERT_HANDSHAKE(a_wreq, wreq_valid_i, wreq_ready_o, wreq_i)
  `AGL_ASSERT_HANDSHAKE(a_rreq, rreq_valid_i, rreq_ready_o, rreq_i)
  `AGL_ASSERT_HANDSHAKE(a_snp_rsp, snp_rsp_valid_i, snp_rsp_ready_o, snp_rsp_i)

  // Port-level credit ledgers, kept apart from the counters they check
`ifndef SYNTHESIS
  localparam int unsigned LEDGER_WIDTH = 8;

  logic [             3:0] tx_valid;
  logic [             3:0] tx_crd;
  logic [             3:0] rx_valid;
  logic [             3:0] rx_crd;
  logic [LEDGER_WIDTH-1:0] tx_ledger_q[4];
  logic [LEDGER_WIDTH-1:0] rx_ledger_q[4];

  assign tx_valid = {fab_dato_valid_o, fab_rsps_valid_o, fab_reqr_valid_o, fab_reqw_valid_o};
  assign tx_crd   = {fab_dato_crd_i, fab_rsps_crd_i, fab_reqr_crd_i, fab_reqw_crd_i};
  assign rx_valid = {fab_dati_valid_i, fab_rspc_valid_i, fab_rspa_valid_i, fab_snp_valid_i};
  assign rx_crd   = {fab_dati_crd_o, fab_rspc_crd_o, fab_rspa_crd_o, fab_snp_crd_o};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < 4; lane++) begin
        tx_ledger_q[lane] <= '0;
        rx_ledger_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < 4; lane++) begin
        tx_ledger_q[lane] <= tx_ledger_q[lane] + LEDGER_WIDTH'(tx_crd[lane])
                           - LEDGER_WIDTH'(tx_valid[lane]);
        rx_ledger_q[lane] <= rx_ledger_q[lane] + LEDGER_WIDTH'(rx_crd[lane])
                           - LEDGER_WIDTH'(rx_valid[lane]);
      end
    end
  end

  for (genvar lane = 0; lane < 4; lane++) begin : g_ledger
    // a message leaves only against a credit returned in an earlier cycle
    `AGL_ASSERT(a_tx_has_credit, tx_valid[lane] |-> (tx_ledger_q[lane] != '0))
    // the sender never holds more credits than the buffer has entries
    `AGL_ASSERT(a_rx_bound, rx_ledger_q[lane] <= LEDGER_WIDTH'(RX_CREDITS))
    `AGL_ASSERT(a_rx_peer_has_credit, rx_valid[lane] |-> (rx_ledger_q[lane] != '0))
    // initial credits wait for the peer
    `AGL_ASSERT(a_rx_after_link, rx_crd[lane] |-> peer_seen_q)
  end
`endif

endmodule
