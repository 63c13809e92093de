// ============================================================================
// agl_csr.sv : APB registers, error log, interrupt and quiesce
// ============================================================================

`include "agl_assert.svh"

module agl_csr
  import agl_pkg::*;
  import agl_csr_pkg::*;
#(
    parameter int unsigned WR_TRACKERS  = 128,
    parameter int unsigned RD_TRACKERS  = 128,
    parameter int unsigned LINE_RECORDS = 256,
    parameter int unsigned B_SLOTS      = 256,
    parameter int unsigned AR_QUEUE     = 128,
    parameter bit          MERGE_EN     = 1'b1,
    parameter bit          RELAXED_EN   = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                      apb_psel_i,
    input  logic                      apb_penable_i,
    input  logic                      apb_pwrite_i,
    input  logic [APB_ADDR_WIDTH-1:0] apb_paddr_i,
    input  logic [APB_DATA_WIDTH-1:0] apb_pwdata_i,
    input  logic [               3:0] apb_pstrb_i,
    input  logic [               2:0] apb_pprot_i,
    output logic                      apb_pready_o,
    output logic [APB_DATA_WIDTH-1:0] apb_prdata_o,
    output logic                      apb_pslverr_o,

    input  logic quiesce_req_i,
    output logic quiesce_ack_o,
    output logic irq_o,

    input  csr_status_t status_i,
    input  logic        err_valid_i[ERR_SOURCES],
    input  err_event_t  err_i      [ERR_SOURCES],
    output csr_cfg_t    cfg_o
);

  // ==========================================================================
  // Field layout
  // ==========================================================================

  localparam int unsigned ERR_BITS = ERR_LOG_OVERFLOW + 1;
  localparam int unsigned LOG_COUNT_WIDTH = $clog2(ERR_LOG_DEPTH + 1);

  localparam int unsigned BUILD_MERGE_EN = 0;
  localparam int unsigned BUILD_RELAXED_EN = 1;
  localparam int unsigned BUILD_WR_TRACKERS = 8;
  localparam int unsigned BUILD_RD_TRACKERS = 12;
  localparam int unsigned BUILD_RECORDS = 16;
  localparam int unsigned BUILD_B_SLOTS = 20;
  localparam int unsigned BUILD_AR_QUEUE = 24;

  localparam int unsigned INFO_TYPE = 0;
  localparam int unsigned INFO_ID = 8;
  localparam int unsigned INFO_TAG = 16;
  localparam int unsigned INFO_VALID = 31;

  localparam int unsigned TIMEOUT_WIDTH = 16;

  localparam logic [3:0] LOG2_WR_TRACKERS = 4'($clog2(WR_TRACKERS));
  localparam logic [3:0] LOG2_RD_TRACKERS = 4'($clog2(RD_TRACKERS));
  localparam logic [3:0] LOG2_LINE_RECORDS = 4'($clog2(LINE_RECORDS));
  localparam logic [3:0] LOG2_B_SLOTS = 4'($clog2(B_SLOTS));
  localparam logic [3:0] LOG2_AR_QUEUE = 4'($clog2(AR_QUEUE));

  localparam logic [APB_DATA_WIDTH-1:0] BUILD_CFG_VALUE =
      (APB_DATA_WIDTH'(MERGE_EN) << BUILD_MERGE_EN)
    | (APB_DATA_WIDTH'(RELAXED_EN) << BUILD_RELAXED_EN)
    | (APB_DATA_WIDTH'(LOG2_WR_TRACKERS) << BUILD_WR_TRACKERS)
    | (APB_DATA_WIDTH'(LOG2_RD_TRACKERS) << BUILD_RD_TRACKERS)
    | (APB_DATA_WIDTH'(LOG2_LINE_RECORDS) << BUILD_RECORDS)
    | (APB_DATA_WIDTH'(LOG2_B_SLOTS) << BUILD_B_SLOTS)
    | (APB_DATA_WIDTH'(LOG2_AR_QUEUE) << BUILD_AR_QUEUE);

  // ==========================================================================
  // APB access
  // ==========================================================================
  // An access is decoded in its first ENABLE cycle and completes in the next
  // one, so PREADY, PRDATA and PSLVERR all come from flops.

  logic                      access;
  logic                      access_write;
  logic                      access_read;
  logic                      mapped;
  logic [APB_ADDR_WIDTH-1:0] word_addr;
  logic [APB_DATA_WIDTH-1:0] read_data;
  logic [APB_DATA_WIDTH-1:0] byte_mask;
  logic [APB_DATA_WIDTH-1:0] write_data;

  logic                      pready_q;
  logic [APB_DATA_WIDTH-1:0] prdata_q;
  logic                      pslverr_q;

  assign access       = apb_psel_i && apb_penable_i && !pready_q;
  // Registers are word wide, so PADDR[1:0] is ignored
  assign word_addr    = {apb_paddr_i[APB_ADDR_WIDTH-1:2], 2'b00};
  assign access_write = access && apb_pwrite_i && mapped;
  assign access_read  = access && !apb_pwrite_i && mapped;

  always_comb begin
    for (int b = 0; b < APB_DATA_WIDTH / 8; b++) begin
      byte_mask[8*b+:8] = {8{apb_pstrb_i[b]}};
    end
  end
  assign write_data = apb_pwdata_i & byte_mask;

  function automatic logic write_hit(logic [APB_ADDR_WIDTH-1:0] offset);
    return access_write && (word_addr == offset);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && !mapped;
      if (access) begin
        prdata_q <= access_read ? read_data : '0;
      end
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_prdata_o  = prdata_q;
  assign apb_pslverr_o = pslverr_q;

  // ==========================================================================
  // Writable registers
  // ==========================================================================

  logic                       ctrl_quiesce_q;
  logic                       contain_clear_q;
  logic [       ERR_BITS-1:0] irq_enable_q;
  logic [  TIMEOUT_WIDTH-1:0] timeout_q;
  logic [RETRY_CNT_WIDTH-1:0] retry_limit_q;
  logic [ APB_DATA_WIDTH-1:0] scratch_q;
  logic                       log_pop;

  assign log_pop = write_hit(REG_ERR_LOG_POP);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_quiesce_q  <= 1'b0;
      contain_clear_q <= 1'b0;
      irq_enable_q    <= '0;
      timeout_q       <= TIMEOUT_RESET;
      retry_limit_q   <= RETRY_LIMIT_RESET;
      scratch_q       <= '0;
    end else begin
      contain_clear_q <= 1'b0;

      if (write_hit(REG_CTRL) && apb_pstrb_i[0]) begin
        ctrl_quiesce_q  <= apb_pwdata_i[CTRL_QUIESCE];
        contain_clear_q <= apb_pwdata_i[CTRL_CONTAIN_CLEAR];
      end

      if (write_hit(REG_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~byte_mask[ERR_BITS-1:0]) | write_data[ERR_BITS-1:0];
      end

      if (write_hit(REG_TIMEOUT)) begin
        timeout_q <= (timeout_q & ~byte_mask[TIMEOUT_WIDTH-1:0]) | write_data[TIMEOUT_WIDTH-1:0];
      end

      if (write_hit(REG_RETRY_LIMIT) && apb_pstrb_i[0]) begin
        retry_limit_q <= apb_pwdata_i[RETRY_CNT_WIDTH-1:0];
      end

      if (write_hit(REG_SCRATCH)) begin
        scratch_q <= (scratch_q & ~byte_mask) | write_data;
      end
    end
  end

  // ==========================================================================
  // Error status and log
  // ==========================================================================
  // Events are registered once here, because the sources drive them from
  // their own decode logic.

  logic                             event_valid_q[ERR_SOURCES];
  err_event_t                       event_q      [ERR_SOURCES];
  logic       [       ERR_BITS-1:0] err_set;
  logic       [       ERR_BITS-1:0] err_status_q;
  logic       [LOG_COUNT_WIDTH-1:0] log_count;
  err_event_t                       log_head;
  logic                             log_overflow;
  logic                             irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        event_valid_q[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < ERR_SOURCES; s++) begin
        event_valid_q[s] <= err_valid_i[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (err_valid_i[s]) begin
        event_q[s] <= err_i[s];
      end
    end
  end

  agl_err_log u_err_log (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .event_valid_i(event_valid_q),
      .event_i      (event_q),
      .pop_i        (log_pop),
      .count_o      (log_count),
      .head_o       (log_head),
      .overflow_o   (log_overflow)
  );

  // Sticky bits, a new event wins over a clear in the same cycle
  always_comb begin
    err_set                   = '0;
    err_set[ERR_LOG_OVERFLOW] = log_overflow;
    for (int s = 0; s < ERR_SOURCES; s++) begin
      if (event_valid_q[s]) begin
        err_set[$clog2(ERR_BITS)'(event_q[s].kind)] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      if (write_hit(REG_ERR_STATUS)) begin
        err_status_q <= (err_status_q & ~write_data[ERR_BITS-1:0]) | err_set;
      end else begin
        err_status_q <= err_status_q | err_set;
      end
      irq_q <= |(err_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // ==========================================================================
  // Timeout prescaler
  // ==========================================================================
  // The compare is at-or-above so that lowering the prescale while the
  // counter is past the new value still gives a tick.

  logic [TIMEOUT_WIDTH-1:0] prescale_count_q;
  logic                     timeout_tick_q;
  logic                     tick_due;

  assign tick_due = (timeout_q != '0) && (prescale_count_q >= timeout_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_count_q <= '0;
      timeout_tick_q   <= 1'b0;
    end else begin
      prescale_count_q <= ((timeout_q == '0) || tick_due) ? '0 : prescale_count_q + 1'b1;
      timeout_tick_q   <= tick_due;
    end
  end

  // ==========================================================================
  // Quiesce
  // ==========================================================================
  // The AW and AR readies are flops loaded from quiesce_next, so both ports
  // close at the edge that first samples the request, and a transfer taken
  // at that edge shows in the idle bits of the next cycle. The read engine
  // and the snoop unit register their idle bits, so work just handed to them
  // can hide for one cycle. The acknowledge therefore needs the request on
  // three edges in a row and idle on the last two.

  logic quiesce_next;
  logic quiesce_q;
  logic quiesce_held_q;
  logic quiesce_ack_q;
  logic quiesce_ack_d;
  logic all_idle;
  logic all_idle_q;
  logic write_idle;

  assign quiesce_next  = quiesce_req_i || ctrl_quiesce_q;
  assign write_idle    = status_i.front_idle && status_i.order_idle && status_i.records_idle;
  assign all_idle      = write_idle && status_i.read_idle && status_i.fabric_idle;
  assign quiesce_ack_d = quiesce_next && (quiesce_ack_q ||
                         (quiesce_q && quiesce_held_q && all_idle && all_idle_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiesce_q      <= 1'b0;
      quiesce_held_q <= 1'b0;
      quiesce_ack_q  <= 1'b0;
      all_idle_q     <= 1'b0;
    end else begin
      quiesce_q      <= quiesce_next;
      quiesce_held_q <= quiesce_q;
      quiesce_ack_q  <= quiesce_ack_d;
      all_idle_q     <= all_idle;
    end
  end

  assign quiesce_ack_o = quiesce_ack_q;

  // ==========================================================================
  // Configuration out
  // ==========================================================================

  always_comb begin
    cfg_o               = '0;
    cfg_o.quiesce_next  = quiesce_next;
    cfg_o.contain_clear = contain_clear_q;
    cfg_o.timeout_tick  = timeout_tick_q;
    cfg_o.retry_limit   = retry_limit_q;
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================

  always_comb begin
    mapped    = 1'b1;
    read_data = '0;
    unique case (word_addr)
      REG_ID: read_data = ID_VALUE;
      REG_BUILD_CFG: read_data = BUILD_CFG_VALUE;
      REG_CTRL: read_data[CTRL_QUIESCE] = ctrl_quiesce_q;
      REG_STATUS: begin
        read_data[STATUS_QUIESCE_ACK]  = quiesce_ack_q;
        read_data[STATUS_CONTAIN_OPEN] = status_i.contain_open;
        read_data[STATUS_WR_IDLE]      = write_idle;
        read_data[STATUS_RD_IDLE]      = status_i.read_idle;
        read_data[STATUS_LINK_UP]      = status_i.link_up;
      end
      REG_ERR_STATUS: read_data[ERR_BITS-1:0] = err_status_q;
      REG_IRQ_ENABLE: read_data[ERR_BITS-1:0] = irq_enable_q;
      REG_TIMEOUT: read_data[TIMEOUT_WIDTH-1:0] = timeout_q;
      REG_RETRY_LIMIT: read_data[RETRY_CNT_WIDTH-1:0] = retry_limit_q;
      REG_ERR_LOG_COUNT: read_data[LOG_COUNT_WIDTH-1:0] = log_count;
      REG_ERR_LOG_INFO: begin
        read_data[INFO_TYPE+:2]                  = log_head.kind;
        read_data[INFO_ID+:ID_WIDTH]             = log_head.id;
        read_data[INFO_TAG+:$bits(log_head.tag)] = log_head.tag;
        read_data[INFO_VALID]                    = (log_count != '0);
      end
      REG_ERR_LOG_ADDR_LO: read_data = APB_DATA_WIDTH'({log_head.addr, LINE_OFFSET_WIDTH'(0)});
      REG_ERR_LOG_ADDR_HI:
      read_data = APB_DATA_WIDTH'({log_head.addr, LINE_OFFSET_WIDTH'(0)} >> APB_DATA_WIDTH);
      REG_ERR_LOG_POP: read_data = '0;
      REG_CONTAIN_FIRST: read_data[SEQ_WIDTH-1:0] = status_i.contain_first;
      REG_CONTAIN_LAST: read_data[SEQ_WIDTH-1:0] = status_i.contain_last;
      REG_SCRATCH: read_data = scratch_q;
      default: mapped = 1'b0;
    endcase
  end

  // PPROT is accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^apb_pprot_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT(a_penable_with_psel, apb_penable_i |-> apb_psel_i)
  `AGL_ASSERT(a_pready_one_cycle, apb_pready_o |=> !apb_pready_o)
  `AGL_ASSERT(a_pready_in_access, apb_pready_o |-> apb_psel_i && apb_penable_i)
  `AGL_ASSERT_KNOWN(a_paddr_known, apb_psel_i, {apb_paddr_i, apb_pwrite_i})
  `AGL_ASSERT_KNOWN(a_err_known_0, err_valid_i[0], err_i[0])
  `AGL_ASSERT_KNOWN(a_err_known_1, err_valid_i[1], err_i[1])
  `AGL_ASSERT(a_clear_pulse, cfg_o.contain_clear |=> !cfg_o.contain_clear)
  `AGL_ASSERT(a_tick_needs_prescale, cfg_o.timeout_tick |-> ($past(timeout_q) != '0))
  `AGL_ASSERT(a_ack_needs_request, quiesce_ack_o |-> quiesce_q)
  `AGL_ASSERT(a_ack_drops_with_request, !quiesce_next |=> !quiesce_ack_o)
  `AGL_ASSERT(a_ack_holds, quiesce_ack_o && quiesce_next |=> quiesce_ack_o)
  `AGL_ASSERT(a_ack_rise_requested, $rose(quiesce_ack_o) |-> $past(quiesce_next, 1) && $past(
              quiesce_next, 2) && $past(quiesce_next, 3))
  `AGL_ASSERT(a_ack_rise_idle, $rose(quiesce_ack_o) |-> $past(all_idle, 1) && $past(all_idle, 2))
  `AGL_ASSERT(a_irq_follows_status, irq_o == $past(|(err_status_q & irq_enable_q)))

  `AGL_COVER(c_slverr, apb_pready_o && apb_pslverr_o)
  `AGL_COVER(c_quiesce_ack, $rose(quiesce_ack_o))
  `AGL_COVER(c_two_errors, err_valid_i[0] && err_valid_i[1])
  `AGL_COVER(c_status_clear_race, write_hit(REG_ERR_STATUS) && (err_set != '0))

endmodule
