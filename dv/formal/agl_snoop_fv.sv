// ============================================================================
// agl_snoop_fv.sv : formal harness for the snoop and hazard unit
// ============================================================================

module agl_snoop_fv
  import agl_pkg::*;
  import agl_fabric_pkg::*;
  import agl_csr_pkg::*;
  import agl_snoop_pkg::*;
#(
    parameter int unsigned LINE_RECORDS = 4,
    parameter int unsigned WR_TRACKERS  = 2,
    parameter int unsigned LINES        = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                            rec_pop_i,
    input logic                            line_valid_i,
    input logic [ $clog2(WR_TRACKERS)-1:0] line_trk_i,
    input logic [$clog2(LINE_RECORDS)-1:0] line_rec_i,
    input logic [       $clog2(LINES)-1:0] line_addr_i,
    input logic [                     1:0] line_mask_i,
    input logic                            line_rejected_i,
    input logic                            wreq_ready_i,

    input logic                                    rspa_valid_i,
    input rspa_op_e                                rspa_op_i,
    input logic         [$clog2(LINE_RECORDS)-1:0] rspa_rec_i,
    input logic                                    rspc_valid_i,
    input comp_status_e                            rspc_status_i,
    input logic         [$clog2(LINE_RECORDS)-1:0] rspc_rec_i,
    input logic                                    dati_valid_i,
    input dati_op_e                                dati_op_i,
    input logic         [$clog2(LINE_RECORDS)-1:0] dati_rec_i,
    input logic                                    dati_poison_i,
    input logic                                    reissue_valid_i,
    input logic         [$clog2(LINE_RECORDS)-1:0] reissue_rec_i,
    input logic                                    limit_valid_i,
    input logic         [$clog2(LINE_RECORDS)-1:0] limit_rec_i,

    input logic                     snp_valid_i,
    input logic [$clog2(LINES)-1:0] snp_line_i,

    input logic                           snp_query_eligible_i,
    input logic                           snp_query_busy_i,
    input logic                           retire_valid_i,
    input logic [$clog2(WR_TRACKERS)-1:0] retire_trk_i,
    input logic                           retire_forced_i,
    input logic                           retire_no_traffic_i,
    input logic                           retire_failed_i,
    input logic                           timeout_tick_i
);

  localparam int unsigned REC_BITS = $clog2(LINE_RECORDS);
  localparam int unsigned TRK_BITS = $clog2(WR_TRACKERS);
  localparam int unsigned LINE_BITS = $clog2(LINES);

  typedef logic [REC_BITS-1:0] rec_sel_t;
  typedef logic [TRK_BITS-1:0] trk_sel_t;
  typedef logic [LINE_BITS-1:0] line_sel_t;

  // ==========================================================================
  // Unit inputs
  // ==========================================================================
  // Fields that the unit only stores and passes on are tied to zero, and
  // tags, indices and addresses are as narrow as the sizes allow. Read tags
  // are left out, because the unit ignores them.

  wr_line_t   line;
  rspa_msg_t  rspa;
  rspc_msg_t  rspc;
  snp_msg_t   snp;
  wr_retire_t retire;
  logic       snp_rsp_ready;

  always_comb begin
    line          = '0;
    line.trk      = wr_trk_t'(line_trk_i);
    line.rec      = rec_idx_t'(line_rec_i);
    line.addr     = line_addr_t'(line_addr_i);
    line.mask     = (line_mask_i == 2'd0) ? '0 : ((line_mask_i == 2'd1) ? '1 : line_mask_t'(1));
    line.strict   = 1'b1;
    line.last     = 1'b1;
    line.rejected = line_rejected_i;
    rspa.op       = rspa_op_i;
    rspa.tag      = tag_of_rec(rec_idx_t'(rspa_rec_i));
    rspc.status   = rspc_status_i;
    rspc.tag      = tag_of_rec(rec_idx_t'(rspc_rec_i));
    snp.stag      = snp_tag_t'(snp_line_i);
    snp.addr      = line_addr_t'(snp_line_i);
  end

  assign snp_rsp_ready = 1'b1;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic         rec_avail;
  rec_idx_t     rec_idx;
  logic         line_ready;
  logic         wreq_valid;
  wreq_t        wreq;
  logic         snp_rsp_valid;
  snp_rsp_msg_t snp_rsp;
  logic         grant_valid;
  trk_grant_t   grant;
  logic         fail_valid;
  wr_trk_t      fail_trk;
  logic         query_valid;
  wr_trk_t      query_trk;
  logic         query_grant;
  logic         snp_force;
  logic         snp_drop;
  wr_trk_t      gdata_trk;
  logic         gdata_live;
  logic         bdone_valid;
  bdone_t       bdone;
  logic         err_valid;
  err_event_t   err;
  logic         idle;

  agl_snoop_hazard #(
      .LINE_RECORDS(LINE_RECORDS),
      .WR_TRACKERS (WR_TRACKERS),
      .MERGE_EN    (1'b1)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rec_avail_o         (rec_avail),
      .rec_idx_o           (rec_idx),
      .rec_pop_i           (rec_pop_i),
      .line_valid_i        (line_valid_i),
      .line_ready_o        (line_ready),
      .line_i              (line),
      .wreq_valid_o        (wreq_valid),
      .wreq_ready_i        (wreq_ready_i),
      .wreq_o              (wreq),
      .rspa_valid_i        (rspa_valid_i),
      .rspa_i              (rspa),
      .rspc_valid_i        (rspc_valid_i),
      .rspc_i              (rspc),
      .dati_valid_i        (dati_valid_i),
      .dati_op_i           (dati_op_i),
      .dati_tag_i          (tag_of_rec(rec_idx_t'(dati_rec_i))),
      .dati_poison_i       (dati_poison_i),
      .reissue_valid_i     (reissue_valid_i),
      .reissue_tag_i       (tag_of_rec(rec_idx_t'(reissue_rec_i))),
      .limit_valid_i       (limit_valid_i),
      .limit_tag_i         (tag_of_rec(rec_idx_t'(limit_rec_i))),
      .snp_valid_i         (snp_valid_i),
      .snp_i               (snp),
      .snp_rsp_valid_o     (snp_rsp_valid),
      .snp_rsp_ready_i     (snp_rsp_ready),
      .snp_rsp_o           (snp_rsp),
      .grant_valid_o       (grant_valid),
      .grant_o             (grant),
      .fail_valid_o        (fail_valid),
      .fail_trk_o          (fail_trk),
      .snp_query_valid_o   (query_valid),
      .snp_query_trk_o     (query_trk),
      .snp_query_grant_o   (query_grant),
      .snp_query_eligible_i(snp_query_eligible_i),
      .snp_query_busy_i    (snp_query_busy_i),
      .snp_force_o         (snp_force),
      .snp_drop_o          (snp_drop),
      .retire_valid_i      (retire_valid_i),
      .retire_i            (retire),
      .gdata_trk_o         (gdata_trk),
      .gdata_live_o        (gdata_live),
      .bdone_valid_o       (bdone_valid),
      .bdone_o             (bdone),
      .timeout_tick_i      (timeout_tick_i),
      .err_valid_o         (err_valid),
      .err_o               (err),
      .age_phase_o         (),
      .idle_o              (idle)
  );

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Reset is held in the first cycle and never again.

  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // ==========================================================================
  // Shadow of the front end and the ordering engine
  // ==========================================================================
  // Records handed out and not yet filled, the line address of every record,
  // and per tracker its line, grant and failure as the ordering engine would
  // hold them.

  logic                         line_fire;
  logic                         snp_fire;
  rec_sel_t                     line_rec;
  trk_sel_t                     line_trk;
  trk_sel_t                     grant_trk;
  trk_sel_t                     query_idx;
  trk_sel_t                     fail_idx;
  trk_sel_t                     retire_trk;

  logic      [LINE_RECORDS-1:0] popped_q;
  line_sel_t                    rec_addr_q [LINE_RECORDS];
  logic      [ WR_TRACKERS-1:0] entered_q;
  logic      [ WR_TRACKERS-1:0] empty_q;
  logic      [ WR_TRACKERS-1:0] granted_q;
  logic      [ WR_TRACKERS-1:0] failed_q;
  rec_sel_t                     trk_rec_q  [ WR_TRACKERS];

  assign line_fire  = line_valid_i && line_ready;
  assign snp_fire   = snp_valid_i;
  assign line_rec   = line_rec_i;
  assign line_trk   = line_trk_i;
  assign grant_trk  = grant.trk[TRK_BITS-1:0];
  assign query_idx  = query_trk[TRK_BITS-1:0];
  assign fail_idx   = fail_trk[TRK_BITS-1:0];
  assign retire_trk = retire_trk_i;

  // The retire names the record of its tracker's line, as the engine does
  always_comb begin
    retire            = '0;
    retire.trk        = wr_trk_t'(retire_trk_i);
    retire.rec        = rec_idx_t'(trk_rec_q[retire_trk_i]);
    retire.forced     = retire_forced_i;
    retire.no_traffic = retire_no_traffic_i;
    retire.failed     = retire_failed_i;
  end

  always_ff @(posedge clk_i) begin
    if (line_fire) begin
      rec_addr_q[line_rec] <= line_addr_i;
      trk_rec_q[line_trk]  <= line_rec;
      empty_q[line_trk]    <= (line_mask_i == 2'd0) || line_rejected_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      popped_q  <= '0;
      entered_q <= '0;
      granted_q <= '0;
      failed_q  <= '0;
    end else begin
      if (rec_pop_i) begin
        popped_q[rec_idx[REC_BITS-1:0]] <= 1'b1;
      end
      if (line_fire) begin
        popped_q[line_rec]  <= 1'b0;
        entered_q[line_trk] <= 1'b1;
        granted_q[line_trk] <= 1'b0;
        failed_q[line_trk]  <= 1'b0;
      end
      if (grant_valid) begin
        granted_q[grant_trk] <= 1'b1;
      end
      if (query_valid && query_grant) begin
        granted_q[query_idx] <= 1'b1;
      end
      if (query_valid && snp_drop) begin
        granted_q[query_idx] <= 1'b0;
      end
      if (fail_valid) begin
        failed_q[fail_idx] <= 1'b1;
      end
      if (retire_valid_i) begin
        entered_q[retire_trk] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Snoop shadow
  // ==========================================================================
  // Each snoop carries its line number as its tag, so a response names its
  // line.

  logic      [LINES-1:0] snooped_q;
  line_sel_t             snp_line;
  line_sel_t             rsp_line;
  logic                  rsp_fire;

  assign snp_line = snp_line_i;
  assign rsp_line = snp_rsp.stag[LINE_BITS-1:0];
  assign rsp_fire = snp_rsp_valid && snp_rsp_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snooped_q <= '0;
    end else begin
      if (rsp_fire) begin
        snooped_q[rsp_line] <= 1'b0;
      end
      if (snp_fire) begin
        snooped_q[snp_line] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Environment assumptions
  // ==========================================================================
  // The front end fills only records it popped and trackers that are free.
  // The ordering engine retires only entered trackers, commits only granted
  // ones and forces only granted ones. RSP.S always has a credit. At most one
  // snoop per line is outstanding, as the fabric peer promises, and a snoop
  // carries its line number as its tag. Every other input is free.

  always_comb begin
    if (!init_q) begin
      // front end
      if (rec_pop_i) begin
        assume (rec_avail);
      end
      if (line_valid_i) begin
        assume (popped_q[line_rec]);
        assume (!entered_q[line_trk]);
      end

      // snoops
      if (snp_valid_i) begin
        assume (!snooped_q[snp_line]);
      end

      // ordering engine
      if (retire_valid_i) begin
        assume (entered_q[retire_trk]);
        if (retire_failed_i) begin
          assume (retire_no_traffic_i);
        end else if (retire_no_traffic_i) begin
          assume (empty_q[retire_trk]);
        end else begin
          assume (granted_q[retire_trk] && !failed_q[retire_trk]);
        end
      end
      if (query_valid) begin
        assume (!(snp_query_eligible_i && snp_query_busy_i));
        if (snp_query_eligible_i) begin
          assume (entered_q[query_idx] && !failed_q[query_idx]);
          assume (granted_q[query_idx] || query_grant ||
                  (grant_valid && (grant_trk == query_idx) && !grant.merging));
        end
        if (snp_query_busy_i) begin
          assume (entered_q[query_idx]);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // One live grant per line: no two records of one line are requesting,
  // retried, granted, or committed without their COMP at the same time
  logic [LINE_RECORDS-1:0] live_grant;

  always_comb begin
    for (int unsigned r = 0; r < LINE_RECORDS; r++) begin
      case (u_snoop.state_q[r])
        REC_REQUEST, REC_RETRIED, REC_GRANTED, REC_COMMITTED, REC_CANCEL_QUEUED, REC_CANCEL_SENT:
        live_grant[r] = 1'b1;
        default: live_grant[r] = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      for (int unsigned i = 0; i < LINE_RECORDS; i++) begin
        for (int unsigned j = i + 1; j < LINE_RECORDS; j++) begin
          assert (!(live_grant[i] && live_grant[j] && (rec_addr_q[i] == rec_addr_q[j])));
        end
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // They show that the assumptions leave the interesting traffic reachable.

  always_ff @(posedge clk_i) begin
    if (!init_q && rst_ni) begin
      cover (snp_force);
      cover (snp_drop);
      cover (query_valid && query_grant && snp_force);
      cover (rsp_fire && (snp_rsp.status == SNP_RSP_CANCELLED));
      cover (wreq_valid && wreq_ready_i && (wreq.kind == WREQ_CANCEL));
      cover (u_snoop.u_table.link_wake);
    end
  end

  logic unused_signals;
  assign unused_signals = ^{wreq.rec, wreq.addr, wreq.age, wreq.credited, gdata_trk, gdata_live,
                            bdone_valid, bdone, err_valid, err, idle};

endmodule
