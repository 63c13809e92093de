// ============================================================================
// agl_mmu_txq_issue.sv : in-order issue and termination of queue heads
// ============================================================================

`include "agl_assert.svh"

module agl_mmu_txq_issue
  import agl_mmu_pkg::*;
  import agl_mmu_txq_pkg::*;
#(
    parameter int unsigned DEPTH = 16,
    parameter bit IS_WRITE = 1'b1,
    localparam int unsigned INDEX_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    output logic         [INDEX_WIDTH-1:0] head_index_o,
    output logic         [INDEX_WIDTH-1:0] issue_index_o,
    input  logic                           issue_valid_i,
    input  issue_entry_t                   issue_entry_i,
    input  logic                           gate_hold_i,
    output logic                           leave_o,

    input logic fwd_room_i,

    output logic     dn_valid_o,
    output dn_addr_t dn_addr_o,
    input  logic     dn_ready_i,

    output logic       local_valid_o,
    output local_rsp_t local_o,
    input  logic       local_ready_i,

    output logic        fault_valid_o,
    output fault_push_t fault_o,

    output logic    route_valid_o,
    output wroute_t route_o,
    input  logic    route_ready_i,

    output logic    terminate_fault_o,
    output logic    terminate_contained_o,
    output device_t terminate_device_o
);

  // Offset bits taken from the IOVA by page size
  localparam int unsigned OFFSET_2M_WIDTH = PAGE_OFFSET_WIDTH + 9;
  localparam int unsigned OFFSET_1G_WIDTH = PAGE_OFFSET_WIDTH + 18;

  // Route records owed for the address register plus those buffered
  localparam int unsigned ROUTE_DEPTH = 2;
  localparam int unsigned ROUTE_COUNT_WIDTH = $clog2(ROUTE_DEPTH + 1);

  function automatic logic [INDEX_WIDTH-1:0] next_index(logic [INDEX_WIDTH-1:0] index);
    return (index == INDEX_WIDTH'(DEPTH - 1)) ? '0 : index + 1'b1;
  endfunction

  // ==========================================================================
  // Pointers
  // ==========================================================================
  // The issue pointer runs one ahead of the head while the head sits in the
  // downstream address register, so the next entry can load at its handshake.

  logic     [INDEX_WIDTH-1:0] head_q;
  logic     [INDEX_WIDTH-1:0] issue_q;
  logic                       dn_valid_q;
  dn_addr_t                   dn_addr_q;
  logic                       forward_fire;
  logic                       terminate_fire;
  logic                       load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      issue_q <= '0;
    end else begin
      if (leave_o) begin
        head_q <= next_index(head_q);
      end
      if (load || terminate_fire) begin
        issue_q <= next_index(issue_q);
      end
    end
  end

  assign head_index_o  = head_q;
  assign issue_index_o = issue_q;

  // ==========================================================================
  // Issue decision
  // ==========================================================================

  logic route_room_forward;
  logic route_room_terminate;
  logic ready_head;
  logic terminal_head;

  assign ready_head = issue_valid_i && (issue_entry_i.state == ENTRY_READY) &&
      !issue_entry_i.contained;
  assign terminal_head = issue_valid_i &&
      (issue_entry_i.contained || (issue_entry_i.state == ENTRY_FAULT));

  assign load = ready_head && !gate_hold_i && fwd_room_i && route_room_forward &&
      (!dn_valid_q || dn_ready_i);

  // A terminated entry leaves only from the head, never beside a forward
  assign local_valid_o = !dn_valid_q && terminal_head && !gate_hold_i && route_room_terminate;
  assign terminate_fire = local_valid_o && local_ready_i;
  assign forward_fire = dn_valid_q && dn_ready_i;
  assign leave_o = forward_fire || terminate_fire;

  // ==========================================================================
  // Downstream address register
  // ==========================================================================

  pa_t translated;

  always_comb begin
    translated = {issue_entry_i.result.page, issue_entry_i.info.addr[PAGE_OFFSET_WIDTH-1:0]};
    case (issue_entry_i.result.size)
      PAGE_2M: begin
        translated[OFFSET_2M_WIDTH-1:0] = issue_entry_i.info.addr[OFFSET_2M_WIDTH-1:0];
      end
      PAGE_1G: begin
        translated[OFFSET_1G_WIDTH-1:0] = issue_entry_i.info.addr[OFFSET_1G_WIDTH-1:0];
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dn_valid_q <= 1'b0;
    end else if (load) begin
      dn_valid_q <= 1'b1;
    end else if (forward_fire) begin
      dn_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      dn_addr_q.id      <= issue_entry_i.info.id;
      dn_addr_q.addr    <= translated;
      dn_addr_q.len     <= issue_entry_i.info.len;
      dn_addr_q.size    <= issue_entry_i.info.size;
      dn_addr_q.burst   <= issue_entry_i.info.burst;
      dn_addr_q.lock    <= issue_entry_i.info.lock;
      dn_addr_q.cache   <= issue_entry_i.info.cache;
      dn_addr_q.prot    <= issue_entry_i.info.prot;
      dn_addr_q.qos     <= issue_entry_i.info.qos;
      dn_addr_q.region  <= issue_entry_i.info.region;
      dn_addr_q.relaxed <= issue_entry_i.info.relaxed;
    end
  end

  assign dn_valid_o  = dn_valid_q;
  assign dn_addr_o   = dn_addr_q;

  // ==========================================================================
  // Termination
  // ==========================================================================

  assign local_o.id  = issue_entry_i.info.id;
  assign local_o.len = issue_entry_i.info.len;

  always_comb begin
    fault_o.rec.cause  = issue_entry_i.result.cause;
    fault_o.rec.stage  = issue_entry_i.result.stage;
    fault_o.rec.level  = issue_entry_i.result.level;
    fault_o.rec.write  = IS_WRITE;
    fault_o.rec.priv   = issue_entry_i.info.prot[0];
    fault_o.rec.id     = issue_entry_i.info.id;
    fault_o.rec.device = issue_entry_i.info.device;
    fault_o.rec.iova   = issue_entry_i.info.addr;
    fault_o.rec.ipa    = {issue_entry_i.result.page, issue_entry_i.result.ipa_offset};
    fault_o.suppress   = issue_entry_i.result.suppress;
  end

  assign fault_valid_o         = terminate_fire && !issue_entry_i.contained;
  assign terminate_fault_o     = fault_valid_o;
  assign terminate_contained_o = terminate_fire && issue_entry_i.contained;
  assign terminate_device_o    = issue_entry_i.info.device;

  // ==========================================================================
  // Write routing
  // ==========================================================================
  // A forwarded write owes its record from the cycle it loads the address
  // register, so a load needs room for every record owed. The records pass
  // straight through while the router takes them.

  if (IS_WRITE) begin : g_route
    logic    [ROUTE_COUNT_WIDTH-1:0] count_q;
    logic    [ROUTE_COUNT_WIDTH-1:0] owed;
    wroute_t                         buffer_q   [ROUTE_DEPTH];
    logic                            read_q;
    logic                            write_q;
    logic                            push;
    wroute_t                         push_route;
    logic                            pop;
    logic                            store;
    logic                            unload;

    assign owed                 = count_q + ROUTE_COUNT_WIDTH'(dn_valid_q);
    assign route_room_forward   = owed < ROUTE_COUNT_WIDTH'(ROUTE_DEPTH);
    assign route_room_terminate = count_q < ROUTE_COUNT_WIDTH'(ROUTE_DEPTH);

    assign push                 = leave_o;
    assign push_route.forward   = forward_fire;
    assign push_route.len       = forward_fire ? dn_addr_q.len : issue_entry_i.info.len;

    assign route_valid_o        = (count_q != '0) || push;
    assign route_o              = (count_q != '0) ? buffer_q[read_q] : push_route;
    assign pop                  = route_valid_o && route_ready_i;
    assign unload               = pop && (count_q != '0);
    assign store                = push && ((count_q != '0) || !route_ready_i);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        read_q  <= 1'b0;
        write_q <= 1'b0;
      end else begin
        count_q <= count_q + ROUTE_COUNT_WIDTH'(store) - ROUTE_COUNT_WIDTH'(unload);
        if (store) begin
          write_q <= !write_q;
        end
        if (unload) begin
          read_q <= !read_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (store) begin
        buffer_q[write_q] <= push_route;
      end
    end

    `AGL_ASSERT(a_route_owed, owed <= ROUTE_COUNT_WIDTH'(ROUTE_DEPTH))
    `AGL_ASSERT(a_route_no_overflow,
                store |-> (count_q != ROUTE_COUNT_WIDTH'(ROUTE_DEPTH)) || unload)
    `AGL_ASSERT_HANDSHAKE(a_route, route_valid_o && (count_q != '0), route_ready_i, route_o)
  end else begin : g_no_route
    logic unused_route_ready;

    assign route_room_forward   = 1'b1;
    assign route_room_terminate = 1'b1;
    assign route_valid_o        = 1'b0;
    assign route_o              = '0;
    assign unused_route_ready   = route_ready_i;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AGL_ASSERT_HANDSHAKE(a_dn, dn_valid_o, dn_ready_i, dn_addr_o)
  `AGL_ASSERT_HANDSHAKE(a_local, local_valid_o, local_ready_i, local_o)
  `AGL_ASSERT(a_issue_ahead, issue_q == (dn_valid_q ? next_index(head_q) : head_q))
  `AGL_ASSERT_KNOWN(a_issue_known, issue_valid_i, issue_entry_i.state)
  `AGL_COVER(c_back_to_back, forward_fire && load)
  `AGL_COVER(c_gate_holds, ready_head && gate_hold_i)
  `AGL_COVER(c_local_waits, local_valid_o && !local_ready_i)

endmodule
