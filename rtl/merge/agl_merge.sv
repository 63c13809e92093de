// ============================================================================
// agl_merge.sv : partial-line merge into the write buffer
// ============================================================================

`include "agl_assert.svh"

module agl_merge
  import agl_pkg::*;
#(
    parameter int unsigned WR_TRACKERS = 128
) (
    input logic clk_i,
    input logic rst_ni,

    input logic       gdata_valid_i,
    input wr_trk_t    gdata_trk_i,
    input line_data_t gdata_i,
    input logic       gdata_poison_i,

    input logic    abandon_valid_i,
    input wr_trk_t abandon_trk_i,

    output logic       wmask_re_o,
    output wr_trk_t    wmask_raddr_o,
    input  line_mask_t wmask_rdata_i,

    output logic       mwr_we_o,
    output wr_trk_t    mwr_addr_o,
    output line_data_t mwr_data_o,
    output line_mask_t mwr_be_o,

    output logic        done_valid_o,
    output merge_done_t done_o
);

  // ==========================================================================
  // Capture stage
  // ==========================================================================
  // The grant data is registered before the mask read, so the RAM address
  // leaves a flop rather than the tag decode in the snoop unit.

  logic       capture_valid_q;
  wr_trk_t    capture_trk_q;
  logic       capture_poison_q;
  line_data_t capture_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
    end else begin
      capture_valid_q <= gdata_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gdata_valid_i) begin
      capture_trk_q    <= gdata_trk_i;
      capture_poison_q <= gdata_poison_i;
      capture_data_q   <= gdata_i;
    end
  end

  // Mask read
  assign wmask_re_o    = capture_valid_q;
  assign wmask_raddr_o = capture_trk_q;

  // ==========================================================================
  // Merge stage
  // ==========================================================================
  // A snoop that drops the grant while its data is in the capture stage
  // abandons the merge, and no write or done follows. A later grant of the
  // same tracker can therefore never take this done as its own.

  logic       capture_abandoned;
  logic       merge_valid_q;
  wr_trk_t    merge_trk_q;
  logic       merge_poison_q;
  line_data_t merge_data_q;

  assign capture_abandoned = abandon_valid_i && (abandon_trk_i == capture_trk_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= 1'b0;
    end else begin
      merge_valid_q <= capture_valid_q && !capture_abandoned;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_valid_q) begin
      merge_trk_q    <= capture_trk_q;
      merge_poison_q <= capture_poison_q;
      merge_data_q   <= capture_data_q;
    end
  end

  // Home bytes go only where the AXI strobes left the line untouched
  assign mwr_we_o     = merge_valid_q;
  assign mwr_addr_o   = merge_trk_q;
  assign mwr_data_o   = merge_data_q;
  assign mwr_be_o     = ~wmask_rdata_i;

  // Done goes out with the write. The slot is updated at the end of this
  // cycle, before any commit can select the tracker and read it. A drop in
  // this cycle still lets the write and the done go, and the ordering engine
  // does not take that done.
  assign done_valid_o = merge_valid_q;
  always_comb begin
    done_o        = '0;
    done_o.trk    = merge_trk_q;
    done_o.poison = merge_poison_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_KNOWN(a_gdata_known, gdata_valid_i, {gdata_trk_i, gdata_poison_i})
  `AGL_ASSERT(a_gdata_trk_range, gdata_valid_i |-> (32'(gdata_trk_i) < WR_TRACKERS))

  // A tracker is granted again only after a snoop and a fresh request, which
  // is far longer than this pipeline.
  `AGL_ASSERT(
      a_gdata_not_in_flight,
      gdata_valid_i |-> !(capture_valid_q && (capture_trk_q == gdata_trk_i)) && !(merge_valid_q && (merge_trk_q == gdata_trk_i)))

  `AGL_ASSERT(a_read_follows_grant, gdata_valid_i |=> wmask_re_o && (wmask_raddr_o == $past
                                    (gdata_trk_i)))
  `AGL_ASSERT(a_write_follows_read, (wmask_re_o && !capture_abandoned) |=> mwr_we_o && (mwr_addr_o ==
                                    $past(wmask_raddr_o)))
  `AGL_ASSERT(a_abandoned_no_write, (wmask_re_o && capture_abandoned) |=> !mwr_we_o)

  // A drop meets the grant that the ordering engine holds, whose data is
  // already past the input
  `AGL_ASSERT(a_abandon_not_arriving,
              abandon_valid_i |-> !(gdata_valid_i && (gdata_trk_i == abandon_trk_i)))
  `AGL_ASSERT_KNOWN(a_abandon_known, abandon_valid_i, abandon_trk_i)
  `AGL_ASSERT(a_done_with_write, done_valid_o == mwr_we_o)
  `AGL_ASSERT(a_done_trk, done_valid_o |-> (done_o.trk == mwr_addr_o))
  `AGL_ASSERT_KNOWN(a_mask_known, mwr_we_o, wmask_rdata_i)

  `AGL_COVER(c_back_to_back, gdata_valid_i && capture_valid_q && merge_valid_q)
  `AGL_COVER(c_poison_merge, done_valid_o && done_o.poison)

endmodule
