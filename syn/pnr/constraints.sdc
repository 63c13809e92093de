# ============================================================================
# constraints.sdc : 384 MHz clock and port budgets for unit layout
# ============================================================================

# ASAP7 times in picoseconds
set clock_period     2604
set clock_port       clk_i
set unit             $::env(DESIGN_NAME)

create_clock -name core_clock -period $clock_period [get_ports $clock_port]

# ============================================================================
# Setup budgets
# ============================================================================
# Each net between two units is given the point in the cycle, as a fraction
# of the period, by which its driver must settle it. The driver sees the rest
# of the cycle as output delay and every receiver sees the point as input
# delay, so the two sides of a net always add up to exactly one cycle. A net
# not listed settles at half the cycle. Ports of the top keep the budgets of
# the top-level constraints (40 % of the cycle outside the block).
#
# Some nets pass through a unit without a register (the snoop decision
# crosses the snoop unit and the ordering engine twice in one cycle, for
# example). Their points are spread along each such chain by the depth of
# logic on either side, which make pnr-synth reports for every unit.

set top_input_point  0.40
set top_output_point 0.60
set default_point    0.50

#   unit               ports                                          point
set net_points {
  agl_fab_engine       {snp_valid_o dati_valid_o dati_o}               0.25
  agl_snoop_hazard     {snp_valid_i dati_valid_i dati_op_i dati_tag_i}  0.25
  agl_rd_engine        {dati_valid_i dati_i}                            0.25
  agl_merge            {gdata_i gdata_poison_i}                         0.25

  agl_wr_order         {trk_avail_o trk_idx_o}                          0.35
  agl_snoop_hazard     {rec_avail_o rec_idx_o}                          0.35
  agl_snoop_hazard     {line_ready_o}                                   0.38
  agl_line_buffer      {wbuf_ready_o}                                   0.35
  agl_axi_front        {trk_avail_i trk_idx_i rec_avail_i rec_idx_i
                        wbuf_ready_i}                                   0.35
  agl_axi_front        {line_ready_i}                                   0.38
  agl_merge            {mwr_we_o}                                       0.20
  agl_line_buffer      {mwr_we_i}                                       0.20
  agl_axi_front        {trk_pop_o rec_pop_o wbuf_we_o wbuf_waddr_o}     0.70
  agl_wr_order         {trk_pop_i}                                      0.70
  agl_snoop_hazard     {rec_pop_i}                                      0.70
  agl_line_buffer      {wbuf_we_i wbuf_waddr_i}                         0.70
  agl_axi_front        {order_stamp_o}                                  0.72
  agl_rd_engine        {order_stamp_i}                                  0.72
  agl_wr_order         {strict_seq_i}                                   0.72
  agl_fab_engine       {accept_age_i}                                   0.72

  agl_wr_order         {retire_valid_o retire_o}                        0.22
  agl_snoop_hazard     {retire_valid_i retire_i}                        0.22
  agl_snoop_hazard     {snp_query_valid_o snp_query_trk_o}              0.22
  agl_wr_order         {snp_query_valid_i snp_query_trk_i}              0.22
  agl_merge            {abandon_trk_i}                                  0.22
  agl_snoop_hazard     {grant_valid_o grant_o snp_query_grant_o
                        fail_valid_o}                                   0.58
  agl_wr_order         {grant_valid_i grant_i snp_query_grant_i
                        fail_valid_i}                                   0.58
  agl_wr_order         {snp_query_eligible_o snp_query_busy_o}          0.72
  agl_snoop_hazard     {snp_query_eligible_i snp_query_busy_i}          0.72
  agl_snoop_hazard     {snp_drop_o snp_force_o}                         0.81
  agl_wr_order         {snp_drop_i snp_force_i}                         0.81
  agl_merge            {abandon_valid_i}                                0.81
  agl_fab_engine       {dato_credit_o}                                  0.35
  agl_wr_order         {dato_credit_i}                                  0.35
  agl_wr_order         {dato_reserve_o}                                 0.62
  agl_fab_engine       {dato_reserve_i}                                 0.62

  agl_line_buffer      {wbuf_rdata_o wmask_rdata_o rbuf_rdata_o
                        arq_rdata_o}                                    0.30
  agl_wr_order         {wbuf_rdata_i wmask_rdata_i}                     0.30
  agl_merge            {wmask_rdata_i}                                  0.30
  agl_rd_engine        {rbuf_rdata_i arq_rdata_i}                       0.30
  agl_merge            {mwr_data_o mwr_be_o}                            0.55
  agl_line_buffer      {mwr_data_i mwr_be_i}                            0.55
  agl_rd_engine        {rbuf_we_o rbuf_waddr_o rbuf_wdata_o}            0.65
  agl_line_buffer      {rbuf_we_i rbuf_waddr_i rbuf_wdata_i}            0.65
  agl_snoop_hazard     {gdata_trk_o gdata_live_o}                       0.60
  agl_merge            {gdata_valid_i gdata_trk_i}                      0.60

  agl_csr              {cfg_o}                                          0.52
  agl_axi_front        {aw_block_next_i}                                0.52
  agl_wr_order         {contain_clear_i}                                0.52
  agl_snoop_hazard     {timeout_tick_i}                                 0.52
  agl_rd_engine        {ar_block_next_i timeout_tick_i}                 0.52
  agl_fab_engine       {retry_limit_i}                                  0.52
}

# Ports of the top that a unit carries
set top_ports {s_axi_* apb_* fab_* node_id_i quiesce_* irq_o}

# ============================================================================
# Hold budgets
# ============================================================================
# Every port, including the ports of the top, changes no earlier than
# hold_arrival after the edge at the clock port. A receiver is credited with
# that arrival, and a driver must guarantee it through a negative minimum
# output delay. The hold uncertainty is charged on both sides of a net, so
# the clock may reach the clock ports of two units up to 40 ps apart. The
# arrival sits just below the earliest flop output at the BC corner, where a
# unit's clock tree takes about 80 ps and clock-to-output at least 34 ps.

set hold_arrival     100
set hold_uncertainty 20

set_clock_uncertainty -hold $hold_uncertainty [get_clocks core_clock]

# ============================================================================
# Port delays
# ============================================================================
# Every delay is measured from the clock port, the buffers unit included.
# Its macros sit late on its own clock tree, so its inputs need hold buffers.

proc set_point {ports point} {
  set period [get_property [get_clocks core_clock] period]
  foreach port $ports {
    if {[get_property $port direction] eq "input"} {
      set_input_delay -max [expr {$point * $period}] -clock core_clock $port
    } else {
      set_output_delay -max [expr {(1.0 - $point) * $period}] -clock core_clock $port
    }
  }
}

set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]

set_point $data_inputs $default_point
set_point [all_outputs] $default_point
set_point [get_ports -quiet $top_ports -filter "direction == input"] $top_input_point
set_point [get_ports -quiet $top_ports -filter "direction == output"] $top_output_point

# A name in the table that the unit lacks is an error, never skipped
foreach {owner names point} $net_points {
  if {$owner eq $unit} {
    foreach name $names {
      set ports [get_ports -quiet $name]
      if {[llength $ports] == 0} {
        error "constraints: $unit has no port $name"
      }
      set_point $ports $point
    }
  }
}

set_input_delay  -min $hold_arrival           -clock core_clock $data_inputs
set_output_delay -min [expr {-$hold_arrival}] -clock core_clock [all_outputs]
