// ============================================================================
// agl_reset_x_tb.sv : reset from unknown state on the netlist
// ============================================================================

// Every flop and RAM word starts unknown, and so does every input until the
// reset is applied. The control outputs must be known and idle from the
// fourth cycle of reset on, and known for every cycle after it.

`timescale 1ns / 1ps

module agl_reset_x_tb;

  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;

  localparam int unsigned CLOCK_NS     = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RUN_CYCLES   = 200;
  localparam int unsigned CONTROLS     = 17;

  // ==========================================================================
  // Ports
  // ==========================================================================

  logic                      clk;
  logic                      rst_n;

  axi_id_t                   awid;
  axi_addr_t                 awaddr;
  logic [7:0]                awlen;
  logic [2:0]                awsize;
  logic [1:0]                awburst;
  logic                      awlock;
  logic [3:0]                awcache;
  logic [2:0]                awprot;
  logic [3:0]                awqos;
  logic [3:0]                awregion;
  logic                      awuser;
  logic                      awvalid;
  logic                      awready;
  line_data_t                wdata;
  line_mask_t                wstrb;
  logic                      wlast;
  logic                      wvalid;
  logic                      wready;
  axi_id_t                   bid;
  logic [1:0]                bresp;
  logic                      bvalid;
  logic                      bready;
  axi_id_t                   arid;
  axi_addr_t                 araddr;
  logic [7:0]                arlen;
  logic [2:0]                arsize;
  logic [1:0]                arburst;
  logic                      arlock;
  logic [3:0]                arcache;
  logic [2:0]                arprot;
  logic [3:0]                arqos;
  logic [3:0]                arregion;
  logic                      arvalid;
  logic                      arready;
  axi_id_t                   rid;
  line_data_t                rdata;
  logic [1:0]                rresp;
  logic                      rlast;
  logic                      rvalid;
  logic                      rready;
  logic                      psel;
  logic                      penable;
  logic                      pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [APB_DATA_WIDTH-1:0] pwdata;
  logic [3:0]                pstrb;
  logic [2:0]                pprot;
  logic                      pready;
  logic [APB_DATA_WIDTH-1:0] prdata;
  logic                      pslverr;
  logic                      quiesce_req;
  logic                      quiesce_ack;
  logic                      irq;
  node_id_t                  node_id;
  logic                      link_active_out;
  logic                      link_active_in;
  logic                      reqw_valid;
  req_msg_t                  reqw;
  logic                      reqw_crd;
  logic                      reqr_valid;
  req_msg_t                  reqr;
  logic                      reqr_crd;
  logic                      snp_valid;
  snp_msg_t                  snp;
  logic                      snp_crd;
  logic                      rsps_valid;
  snp_rsp_msg_t              rsps;
  logic                      rsps_crd;
  logic                      rspa_valid;
  rspa_msg_t                 rspa;
  logic                      rspa_crd;
  logic                      rspc_valid;
  rspc_msg_t                 rspc;
  logic                      rspc_crd;
  logic                      dato_valid;
  dato_msg_t                 dato;
  logic                      dato_crd;
  logic                      dati_valid;
  dati_msg_t                 dati;
  logic                      dati_crd;

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  // Every valid, ready, credit return, link state, quiesce acknowledge and
  // interrupt output of the top.

  logic [CONTROLS-1:0] controls;
  logic [CONTROLS-1:0] idle_in_reset;

  assign controls = {
    awready, wready, bvalid, arready, rvalid, pready, quiesce_ack, irq,
    link_active_out, reqw_valid, reqr_valid, snp_crd, rsps_valid,
    rspa_crd, rspc_crd, dato_valid, dati_crd
  };

  // Outputs that must be low while the bridge is in reset. The link state
  // rises only after the reset ends.
  assign idle_in_reset = {
    awready, wready, bvalid, arready, rvalid, pready, 1'b0, 1'b0,
    link_active_out, reqw_valid, reqr_valid, snp_crd, rsps_valid,
    rspa_crd, rspc_crd, dato_valid, dati_crd
  };

  string control_names [CONTROLS] = '{
    "s_axi_awready_o", "s_axi_wready_o", "s_axi_bvalid_o", "s_axi_arready_o",
    "s_axi_rvalid_o", "apb_pready_o", "quiesce_ack_o", "irq_o",
    "fab_link_active_o", "fab_reqw_valid_o", "fab_reqr_valid_o", "fab_snp_crd_o",
    "fab_rsps_valid_o", "fab_rspa_crd_o", "fab_rspc_crd_o", "fab_dato_valid_o",
    "fab_dati_crd_o"
  };

  // ==========================================================================
  // Netlist
  // ==========================================================================

  agl_iocb u_iocb (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axi_awid_i     (awid),
    .s_axi_awaddr_i   (awaddr),
    .s_axi_awlen_i    (awlen),
    .s_axi_awsize_i   (awsize),
    .s_axi_awburst_i  (awburst),
    .s_axi_awlock_i   (awlock),
    .s_axi_awcache_i  (awcache),
    .s_axi_awprot_i   (awprot),
    .s_axi_awqos_i    (awqos),
    .s_axi_awregion_i (awregion),
    .s_axi_awuser_i   (awuser),
    .s_axi_awvalid_i  (awvalid),
    .s_axi_awready_o  (awready),
    .s_axi_wdata_i    (wdata),
    .s_axi_wstrb_i    (wstrb),
    .s_axi_wlast_i    (wlast),
    .s_axi_wvalid_i   (wvalid),
    .s_axi_wready_o   (wready),
    .s_axi_bid_o      (bid),
    .s_axi_bresp_o    (bresp),
    .s_axi_bvalid_o   (bvalid),
    .s_axi_bready_i   (bready),
    .s_axi_arid_i     (arid),
    .s_axi_araddr_i   (araddr),
    .s_axi_arlen_i    (arlen),
    .s_axi_arsize_i   (arsize),
    .s_axi_arburst_i  (arburst),
    .s_axi_arlock_i   (arlock),
    .s_axi_arcache_i  (arcache),
    .s_axi_arprot_i   (arprot),
    .s_axi_arqos_i    (arqos),
    .s_axi_arregion_i (arregion),
    .s_axi_arvalid_i  (arvalid),
    .s_axi_arready_o  (arready),
    .s_axi_rid_o      (rid),
    .s_axi_rdata_o    (rdata),
    .s_axi_rresp_o    (rresp),
    .s_axi_rlast_o    (rlast),
    .s_axi_rvalid_o   (rvalid),
    .s_axi_rready_i   (rready),
    .apb_psel_i       (psel),
    .apb_penable_i    (penable),
    .apb_pwrite_i     (pwrite),
    .apb_paddr_i      (paddr),
    .apb_pwdata_i     (pwdata),
    .apb_pstrb_i      (pstrb),
    .apb_pprot_i      (pprot),
    .apb_pready_o     (pready),
    .apb_prdata_o     (prdata),
    .apb_pslverr_o    (pslverr),
    .quiesce_req_i    (quiesce_req),
    .quiesce_ack_o    (quiesce_ack),
    .irq_o            (irq),
    .node_id_i        (node_id),
    .fab_link_active_o(link_active_out),
    .fab_link_active_i(link_active_in),
    .fab_reqw_valid_o (reqw_valid),
    .fab_reqw_o       (reqw),
    .fab_reqw_crd_i   (reqw_crd),
    .fab_reqr_valid_o (reqr_valid),
    .fab_reqr_o       (reqr),
    .fab_reqr_crd_i   (reqr_crd),
    .fab_snp_valid_i  (snp_valid),
    .fab_snp_i        (snp),
    .fab_snp_crd_o    (snp_crd),
    .fab_rsps_valid_o (rsps_valid),
    .fab_rsps_o       (rsps),
    .fab_rsps_crd_i   (rsps_crd),
    .fab_rspa_valid_i (rspa_valid),
    .fab_rspa_i       (rspa),
    .fab_rspa_crd_o   (rspa_crd),
    .fab_rspc_valid_i (rspc_valid),
    .fab_rspc_i       (rspc),
    .fab_rspc_crd_o   (rspc_crd),
    .fab_dato_valid_o (dato_valid),
    .fab_dato_o       (dato),
    .fab_dato_crd_i   (dato_crd),
    .fab_dati_valid_i (dati_valid),
    .fab_dati_i       (dati),
    .fab_dati_crd_o   (dati_crd)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLOCK_NS / 2.0) clk = ~clk;
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic idle_inputs();
    awvalid        = 1'b0;
    wvalid         = 1'b0;
    arvalid        = 1'b0;
    bready         = 1'b1;
    rready         = 1'b1;
    psel           = 1'b0;
    penable        = 1'b0;
    quiesce_req    = 1'b0;
    link_active_in = 1'b1;
    reqw_crd       = 1'b0;
    reqr_crd       = 1'b0;
    rsps_crd       = 1'b0;
    dato_crd       = 1'b0;
    snp_valid      = 1'b0;
    rspa_valid     = 1'b0;
    rspc_valid     = 1'b0;
    dati_valid     = 1'b0;
  endtask

  // Payloads take known values once the reset is applied
  task automatic known_payloads();
    awid     = '0;
    awaddr   = '0;
    awlen    = '0;
    awsize   = 3'd6;
    awburst  = 2'd1;
    awlock   = 1'b0;
    awcache  = '0;
    awprot   = '0;
    awqos    = '0;
    awregion = '0;
    awuser   = 1'b0;
    wdata    = '0;
    wstrb    = '0;
    wlast    = 1'b0;
    arid     = '0;
    araddr   = '0;
    arlen    = '0;
    arsize   = 3'd6;
    arburst  = 2'd1;
    arlock   = 1'b0;
    arcache  = '0;
    arprot   = '0;
    arqos    = '0;
    arregion = '0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;
    node_id  = 8'h5a;
    snp      = '0;
    rspa     = '0;
    rspc     = '0;
    dati     = '0;
  endtask

  // ==========================================================================
  // Check
  // ==========================================================================

  int unsigned errors;
  int unsigned checked;

  task automatic check_controls(input string phase, input bit in_reset);
    logic value;
    for (int i = 0; i < CONTROLS; i++) begin
      value = controls[CONTROLS-1-i];
      if (value !== 1'b0 && value !== 1'b1) begin
        errors++;
        if (errors <= 40) begin
          $display("FAIL %s: %s is %b at %0t", phase, control_names[i], value, $time);
        end
      end else if (in_reset && idle_in_reset[CONTROLS-1-i] !== 1'b0) begin
        errors++;
        if (errors <= 40) begin
          $display("FAIL %s: %s is high in reset at %0t", phase, control_names[i], $time);
        end
      end
    end
    checked++;
  endtask

  initial begin
    errors  = 0;
    checked = 0;

    // Power-up with every input unknown
    rst_n = 1'bx;
    repeat (2) @(posedge clk);

    // Reset, sampled away from the clock edge
    #(CLOCK_NS / 4.0);
    rst_n = 1'b0;
    idle_inputs();
    known_payloads();
    for (int cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4.0);
      if (cycle >= 3) begin
        check_controls("in reset", 1'b1);
      end
    end

    rst_n = 1'b1;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #(CLOCK_NS / 4.0);
      check_controls("after reset", 1'b0);
    end

    if (errors == 0 && checked == RESET_CYCLES - 3 + RUN_CYCLES) begin
      $display("PASS reset from X: %0d control outputs known in %0d sampled cycles",
               CONTROLS, checked);
    end else begin
      $display("FAIL reset from X: %0d unknown or busy samples in %0d sampled cycles",
               errors, checked);
    end
    $finish;
  end

endmodule
