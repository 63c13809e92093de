// ============================================================================
// agl_mmu_csr.sv : IOMMU registers, invalidation, interrupt and counters
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_csr
  import agl_mmu_pkg::*;
  import agl_mmu_csr_pkg::*;
#(
    parameter int unsigned FAULT_DEPTH     = 16,
    parameter int unsigned CONTAIN_ENTRIES = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic            psel_i,
    input  logic            penable_i,
    input  logic            pwrite_i,
    input  apb_addr_t       paddr_i,
    input  apb_data_t       pwdata_i,
    input  logic      [3:0] pstrb_i,
    input  logic      [2:0] pprot_i,
    output logic            pready_o,
    output apb_data_t       prdata_o,
    output logic            pslverr_o,

    output logic       ctrl_enable_o,
    output logic       ctrl_bypass_o,
    output ppn_t       dct_base_o,
    output dct_limit_t dct_limit_o,

    input logic        fault_valid_i[2],
    input fault_push_t fault_i      [2],

    input logic    contain_valid_i,
    input device_t contain_device_i,

    input  device_t contain_query_device_i[2],
    output logic    contain_query_hit_o   [2],
    output logic    contain_fallback_o,

    output logic     inv_valid_o,
    output inv_cmd_t inv_o,
    output logic     epoch_o,

    input  logic old_epoch_pending_i[2],
    output logic drain_load_o,
    input  logic drain_busy_i,

    input logic evt_lookup_i   [2],
    input logic evt_miss_i     [2],
    input logic evt_walk_read_i,
    input logic evt_contained_i[2],

    output logic irq_o
);

  localparam int unsigned APB_STRB_WIDTH = APB_DATA_WIDTH / 8;
  localparam int unsigned FAULT_COUNT_WIDTH = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned CONT_INDEX_WIDTH = $clog2(MAX_CONTAIN_ENTRIES);
  localparam int unsigned CTRL_WIDTH = CTRL_INV_IRQ_EN + 1;
  localparam int unsigned LO_PAGE_WIDTH = APB_DATA_WIDTH - PAGE_OFFSET_WIDTH;
  localparam int unsigned HI_PAGE_WIDTH = PPN_WIDTH - LO_PAGE_WIDTH;
  localparam int unsigned ADDR_HI_LSB = APB_DATA_WIDTH;
  localparam int unsigned EVENTS = 5;
  localparam int unsigned EVT_WIDTH = 32;
  localparam int unsigned EVT_INC_WIDTH = 2;

  typedef logic [EVT_WIDTH-1:0] evt_count_t;
  typedef logic [EVT_INC_WIDTH-1:0] evt_inc_t;

  if (FAULT_DEPTH >= (1 << FLT_COUNT_WIDTH)) begin : g_fault_depth_check
    $error("FAULT_DEPTH must fit FLT_STATUS.COUNT");
  end

  if (CONTAIN_ENTRIES > MAX_CONTAIN_ENTRIES) begin : g_contain_check
    $error("CONTAIN_ENTRIES must be at most MAX_CONTAIN_ENTRIES");
  end

  // Event counter index
  localparam int unsigned EVT_LOOKUP = 0;
  localparam int unsigned EVT_MISS = 1;
  localparam int unsigned EVT_WALK_READ = 2;
  localparam int unsigned EVT_FAULT = 3;
  localparam int unsigned EVT_CONTAINED = 4;

  // ==========================================================================
  // APB access
  // ==========================================================================
  // The access is decoded in its setup phase, so PREADY, PRDATA and PSLVERR
  // come from flops and are ready in the first access cycle. A write takes
  // effect at the edge that completes the access, from the write data held
  // at the setup edge. An access phase whose setup cycle fell in reset is
  // decoded in its first cycle and completes one cycle late.

  logic                           decode;
  logic                           complete;
  apb_addr_t                      word_addr;
  logic                           mapped;
  logic                           read_only;
  logic                           write_error;
  apb_data_t                      read_data;
  logic      [ INV_CMD_WIDTH-1:0] cmd_code;
  logic                           cmd_reserved;
  logic                           inv_busy;

  logic                           pready_q;
  apb_data_t                      prdata_q;
  logic                           pslverr_q;
  logic                           write_ok_q;
  apb_addr_t                      write_addr_q;
  apb_data_t                      write_data_q;
  logic      [APB_STRB_WIDTH-1:0] write_strb_q;
  apb_data_t                      byte_mask;
  apb_data_t                      masked_data;

  assign decode = psel_i && !pready_q;
  assign complete = psel_i && penable_i && pready_q;
  assign word_addr = {paddr_i[APB_ADDR_WIDTH-1:2], 2'b00};

  assign cmd_code = pwdata_i[INV_CMD_WIDTH-1:0];
  assign cmd_reserved = (cmd_code == INV_NONE) || (cmd_code > INV_SYNC);
  assign write_error  = !mapped || read_only ||
                        ((word_addr == REG_INV_CMD) && (cmd_reserved || inv_busy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q     <= 1'b0;
      prdata_q     <= '0;
      pslverr_q    <= 1'b0;
      write_ok_q   <= 1'b0;
      write_addr_q <= '0;
      write_data_q <= '0;
      write_strb_q <= '0;
    end else begin
      pready_q <= decode;
      if (decode) begin
        prdata_q     <= (!pwrite_i && mapped) ? read_data : '0;
        pslverr_q    <= pwrite_i ? write_error : !mapped;
        write_ok_q   <= pwrite_i && !write_error;
        write_addr_q <= word_addr;
        write_data_q <= pwdata_i;
        write_strb_q <= pstrb_i;
      end
    end
  end

  assign pready_o  = pready_q;
  assign prdata_o  = prdata_q;
  assign pslverr_o = pslverr_q;

  always_comb begin
    for (int unsigned b = 0; b < APB_STRB_WIDTH; b++) begin
      byte_mask[8*b+:8] = {8{write_strb_q[b]}};
    end
  end

  assign masked_data = write_data_q & byte_mask;

  function automatic logic write_hit(apb_addr_t offset);
    return complete && write_ok_q && (write_addr_q == offset);
  endfunction

  // A cleared strobe leaves its byte unchanged
  function automatic apb_data_t merge(apb_data_t old_value);
    return (old_value & ~byte_mask) | masked_data;
  endfunction

  // ==========================================================================
  // Configuration registers
  // ==========================================================================

  logic       [   CTRL_WIDTH-1:0] ctrl_q;
  ppn_t                           dct_base_q;
  dct_limit_t                     dct_limit_q;
  device_t                        inv_device_q;
  vmid_t                          inv_vmid_q;
  logic       [LO_PAGE_WIDTH-1:0] inv_addr_lo_q;
  apb_data_t                      inv_addr_hi_q;
  apb_data_t                      ctrl_word;
  apb_data_t                      base_lo_word;
  apb_data_t                      base_hi_word;
  apb_data_t                      limit_word;
  apb_data_t                      inv_device_word;
  apb_data_t                      inv_vmid_word;
  apb_data_t                      inv_addr_lo_word;
  apb_data_t                      inv_addr_hi_word;

  assign ctrl_word        = apb_data_t'(ctrl_q);
  assign base_lo_word     = {dct_base_q[LO_PAGE_WIDTH-1:0], PAGE_OFFSET_WIDTH'(0)};
  assign base_hi_word     = apb_data_t'(dct_base_q[PPN_WIDTH-1:LO_PAGE_WIDTH]);
  assign limit_word       = apb_data_t'(dct_limit_q);
  assign inv_device_word  = apb_data_t'(inv_device_q);
  assign inv_vmid_word    = apb_data_t'(inv_vmid_q);
  assign inv_addr_lo_word = {inv_addr_lo_q, PAGE_OFFSET_WIDTH'(0)};
  assign inv_addr_hi_word = inv_addr_hi_q;

  // Register words after a write with this access's strobes
  apb_data_t ctrl_next;
  apb_data_t base_lo_next;
  apb_data_t base_hi_next;
  apb_data_t limit_next;
  apb_data_t inv_device_next;
  apb_data_t inv_vmid_next;
  apb_data_t inv_addr_lo_next;
  apb_data_t inv_addr_hi_next;

  assign ctrl_next        = merge(ctrl_word);
  assign base_lo_next     = merge(base_lo_word);
  assign base_hi_next     = merge(base_hi_word);
  assign limit_next       = merge(limit_word);
  assign inv_device_next  = merge(inv_device_word);
  assign inv_vmid_next    = merge(inv_vmid_word);
  assign inv_addr_lo_next = merge(inv_addr_lo_word);
  assign inv_addr_hi_next = merge(inv_addr_hi_word);

  // Bits above each field are not stored
  logic unused_next_bits;
  assign unused_next_bits = ^{ctrl_next[APB_DATA_WIDTH-1:CTRL_WIDTH],
                              base_lo_next[PAGE_OFFSET_WIDTH-1:0],
                              base_hi_next[APB_DATA_WIDTH-1:HI_PAGE_WIDTH],
                              limit_next[APB_DATA_WIDTH-1:LIMIT_WIDTH],
                              inv_device_next[APB_DATA_WIDTH-1:DEVICE_WIDTH],
                              inv_vmid_next[APB_DATA_WIDTH-1:VMID_WIDTH],
                              inv_addr_lo_next[PAGE_OFFSET_WIDTH-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      dct_base_q    <= '0;
      dct_limit_q   <= '0;
      inv_device_q  <= '0;
      inv_vmid_q    <= '0;
      inv_addr_lo_q <= '0;
      inv_addr_hi_q <= '0;
    end else begin
      if (write_hit(REG_CTRL)) begin
        ctrl_q <= ctrl_next[CTRL_WIDTH-1:0];
      end
      if (write_hit(REG_DCT_BASE_LO)) begin
        dct_base_q[LO_PAGE_WIDTH-1:0] <= base_lo_next[APB_DATA_WIDTH-1:PAGE_OFFSET_WIDTH];
      end
      if (write_hit(REG_DCT_BASE_HI)) begin
        dct_base_q[PPN_WIDTH-1:LO_PAGE_WIDTH] <= base_hi_next[HI_PAGE_WIDTH-1:0];
      end
      if (write_hit(REG_DCT_LIMIT)) begin
        dct_limit_q <= limit_next[LIMIT_WIDTH-1:0];
      end
      if (write_hit(REG_INV_DEVICE)) begin
        inv_device_q <= inv_device_next[DEVICE_WIDTH-1:0];
      end
      if (write_hit(REG_INV_VMID)) begin
        inv_vmid_q <= inv_vmid_next[VMID_WIDTH-1:0];
      end
      if (write_hit(REG_INV_ADDR_LO)) begin
        inv_addr_lo_q <= inv_addr_lo_next[APB_DATA_WIDTH-1:PAGE_OFFSET_WIDTH];
      end
      if (write_hit(REG_INV_ADDR_HI)) begin
        inv_addr_hi_q <= inv_addr_hi_next;
      end
    end
  end

  assign ctrl_enable_o = ctrl_q[CTRL_ENABLE];
  assign ctrl_bypass_o = ctrl_q[CTRL_BYPASS];
  assign dct_base_o    = dct_base_q;
  assign dct_limit_o   = dct_limit_q;

  // ==========================================================================
  // Fault queue
  // ==========================================================================

  logic       [FAULT_COUNT_WIDTH-1:0] fault_count;
  fault_rec_t                         fault_head;
  logic                               fault_drop;
  logic                               overflow_q;

  agl_mmu_csr_faults #(
      .FAULT_DEPTH(FAULT_DEPTH)
  ) u_faults (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fault_valid_i),
      .push_i      (fault_i),
      .pop_i       (write_hit(REG_FLT_POP)),
      .count_o     (fault_count),
      .head_o      (fault_head),
      .drop_o      (fault_drop)
  );

  // A new drop wins over a clear at the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overflow_q <= 1'b0;
    end else if (fault_drop) begin
      overflow_q <= 1'b1;
    end else if (write_hit(REG_FLT_STATUS) && masked_data[FLT_OVERFLOW]) begin
      overflow_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Containment table
  // ==========================================================================

  logic    [CONTAIN_ENTRIES-1:0] contain_valid;
  device_t                       contain_device[CONTAIN_ENTRIES];
  logic                          contain_all;

  agl_mmu_csr_contain #(
      .CONTAIN_ENTRIES(CONTAIN_ENTRIES)
  ) u_contain (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .add_valid_i   (contain_valid_i),
      .add_device_i  (contain_device_i),
      .clear_i       (write_hit(REG_CONT_CLEAR)),
      .clear_device_i(write_data_q[DEVICE_WIDTH-1:0]),
      .clear_all_i   (write_hit(REG_CONT_CLEAR_ALL)),
      .query_device_i(contain_query_device_i),
      .query_hit_o   (contain_query_hit_o),
      .valid_o       (contain_valid),
      .device_o      (contain_device),
      .all_o         (contain_all),
      .add_fallback_o(contain_fallback_o)
  );

  // ==========================================================================
  // Invalidation
  // ==========================================================================

  logic     inv_start;
  logic     inv_complete;
  inv_cmd_t inv_command;
  logic     done_q;

  assign inv_start          = write_hit(REG_INV_CMD);
  assign inv_command.kind   = inv_kind_e'(write_data_q[INV_CMD_WIDTH-1:0]);
  assign inv_command.device = inv_device_q;
  assign inv_command.vmid   = inv_vmid_q;
  assign inv_command.addr   = {inv_addr_hi_q, inv_addr_lo_q, PAGE_OFFSET_WIDTH'(0)};

  agl_mmu_csr_inv u_inv (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .start_i            (inv_start),
      .command_i          (inv_command),
      .busy_o             (inv_busy),
      .complete_o         (inv_complete),
      .inv_valid_o        (inv_valid_o),
      .inv_o              (inv_o),
      .epoch_o            (epoch_o),
      .old_epoch_pending_i(old_epoch_pending_i),
      .drain_load_o       (drain_load_o),
      .drain_busy_i       (drain_busy_i)
  );

  // A completion wins over a clear at the same edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else if (inv_complete) begin
      done_q <= 1'b1;
    end else if (write_hit(REG_INV_STATUS) && masked_data[INV_DONE]) begin
      done_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  // Pulses are registered once before the adders, so each counter lags its
  // events by one cycle.

  evt_inc_t   evt_inc_q  [EVENTS];
  evt_inc_t   evt_inc    [EVENTS];
  evt_count_t evt_count_q[EVENTS];

  function automatic evt_inc_t pair_sum(logic first, logic second);
    return evt_inc_t'(first) + evt_inc_t'(second);
  endfunction

  assign evt_inc[EVT_LOOKUP]    = pair_sum(evt_lookup_i[0], evt_lookup_i[1]);
  assign evt_inc[EVT_MISS]      = pair_sum(evt_miss_i[0], evt_miss_i[1]);
  assign evt_inc[EVT_WALK_READ] = pair_sum(evt_walk_read_i, 1'b0);
  assign evt_inc[EVT_FAULT]     = pair_sum(fault_valid_i[0], fault_valid_i[1]);
  assign evt_inc[EVT_CONTAINED] = pair_sum(evt_contained_i[0], evt_contained_i[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned e = 0; e < EVENTS; e++) begin
        evt_inc_q[e]   <= '0;
        evt_count_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < EVENTS; e++) begin
        evt_inc_q[e]   <= evt_inc[e];
        evt_count_q[e] <= evt_count_q[e] + EVT_WIDTH'(evt_inc_q[e]);
      end
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================

  logic irq_d;
  logic irq_q;

  assign irq_d = (ctrl_q[CTRL_FAULT_IRQ_EN] && ((fault_count != '0) || overflow_q)) ||
                 (ctrl_q[CTRL_INV_IRQ_EN] && done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_d;
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Read decode
  // ==========================================================================

  logic                             cont_device_hit;
  logic      [CONT_INDEX_WIDTH-1:0] cont_index;
  apb_data_t                        cont_device_word;
  apb_data_t                        cont_status_word;

  assign cont_device_hit = (word_addr[APB_ADDR_WIDTH-1:CONT_INDEX_WIDTH+2] ==
                            REG_CONT_DEVICE0[APB_ADDR_WIDTH-1:CONT_INDEX_WIDTH+2]);
  assign cont_index = word_addr[CONT_INDEX_WIDTH+1:2];

  always_comb begin
    cont_device_word = '0;
    cont_status_word = '0;
    for (int unsigned i = 0; i < CONTAIN_ENTRIES; i++) begin
      if (cont_index == CONT_INDEX_WIDTH'(i)) begin
        cont_device_word[CONT_DEVICE_VALID] = contain_valid[i];
        cont_device_word[DEVICE_WIDTH-1:0]  = contain_device[i];
      end
      cont_status_word[i] = contain_valid[i];
    end
    cont_status_word[CONT_ALL] = contain_all;
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b1;
    read_data = '0;
    if (cont_device_hit) begin
      read_data = cont_device_word;
    end else begin
      unique case (word_addr)
        REG_ID:             read_data = ID_VALUE;
        REG_CTRL: begin
          read_data = ctrl_word;
          read_only = 1'b0;
        end
        REG_DCT_BASE_LO: begin
          read_data = base_lo_word;
          read_only = 1'b0;
        end
        REG_DCT_BASE_HI: begin
          read_data = base_hi_word;
          read_only = 1'b0;
        end
        REG_DCT_LIMIT: begin
          read_data = limit_word;
          read_only = 1'b0;
        end
        REG_FLT_STATUS: begin
          read_data[FLT_COUNT_LSB+:FLT_COUNT_WIDTH] = FLT_COUNT_WIDTH'(fault_count);
          read_data[FLT_OVERFLOW]                   = overflow_q;
          read_only                                 = 1'b0;
        end
        REG_FLT_POP:        read_only = 1'b0;
        REG_FLT_REC0: begin
          read_data[REC0_CAUSE_LSB+:$bits(fault_cause_e)] = fault_head.cause;
          read_data[REC0_STAGE_LSB+:$bits(fault_stage_e)] = fault_head.stage;
          read_data[REC0_LEVEL_LSB+:LEVEL_WIDTH]          = fault_head.level;
          read_data[REC0_WRITE]                           = fault_head.write;
          read_data[REC0_PRIV]                            = fault_head.priv;
          read_data[REC0_ID_LSB+:ID_WIDTH]                = fault_head.id;
        end
        REG_FLT_REC1:       read_data = apb_data_t'(fault_head.device);
        REG_FLT_IOVA_LO:    read_data = fault_head.iova[APB_DATA_WIDTH-1:0];
        REG_FLT_IOVA_HI:    read_data = fault_head.iova[IOVA_WIDTH-1:ADDR_HI_LSB];
        REG_FLT_IPA_LO:     read_data = fault_head.ipa[APB_DATA_WIDTH-1:0];
        REG_FLT_IPA_HI:     read_data = apb_data_t'(fault_head.ipa[PA_WIDTH-1:ADDR_HI_LSB]);
        REG_INV_CMD:        read_only = 1'b0;
        REG_INV_DEVICE: begin
          read_data = inv_device_word;
          read_only = 1'b0;
        end
        REG_INV_VMID: begin
          read_data = inv_vmid_word;
          read_only = 1'b0;
        end
        REG_INV_ADDR_LO: begin
          read_data = inv_addr_lo_word;
          read_only = 1'b0;
        end
        REG_INV_ADDR_HI: begin
          read_data = inv_addr_hi_word;
          read_only = 1'b0;
        end
        REG_INV_STATUS: begin
          read_data[INV_BUSY] = inv_busy;
          read_data[INV_DONE] = done_q;
          read_only           = 1'b0;
        end
        REG_CONT_STATUS:    read_data = cont_status_word;
        REG_CONT_CLEAR:     read_only = 1'b0;
        REG_CONT_CLEAR_ALL: read_only = 1'b0;
        REG_EVT_LOOKUPS:    read_data = evt_count_q[EVT_LOOKUP];
        REG_EVT_MISSES:     read_data = evt_count_q[EVT_MISS];
        REG_EVT_WALK_READS: read_data = evt_count_q[EVT_WALK_READ];
        REG_EVT_FAULTS:     read_data = evt_count_q[EVT_FAULT];
        REG_EVT_CONTAINED:  read_data = evt_count_q[EVT_CONTAINED];
        default:            mapped = 1'b0;
      endcase
    end
  end

  // PPROT is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^pprot_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_penable_with_psel, penable_i |-> psel_i)
  `AGL_ASSERT(a_pready_in_access, pready_o |-> psel_i && penable_i)
  `AGL_ASSERT(a_pready_one_cycle, pready_o |=> !pready_o)
  `AGL_ASSERT_KNOWN(a_apb_known, psel_i, {paddr_i, pwrite_i})
  `AGL_ASSERT(a_one_command, inv_start |-> !inv_busy)
  `AGL_ASSERT(a_command_busy, inv_valid_o |-> inv_busy)
  `AGL_ASSERT(a_irq_follows_state, irq_o == $past(irq_d))
  `AGL_COVER(c_slverr, pready_o && pslverr_o)
  `AGL_COVER(c_command_while_busy, decode && pwrite_i && (word_addr == REG_INV_CMD) && inv_busy)
  `AGL_COVER(c_done_clear_race, inv_complete && write_hit(REG_INV_STATUS))
  `AGL_COVER(c_two_faults, fault_valid_i[0] && fault_valid_i[1])

endmodule
