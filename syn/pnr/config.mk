# ============================================================================
# config.mk : layout of one unit at reduced sizes
# ============================================================================

export PLATFORM            = asap7

# Every unit is laid out alone at the same reduced sizes. AGL_UNIT names the
# unit's module (agl_iocb gives the whole top, which is used for the netlist
# simulation and is too large for one layout).
AGL_UNIT                  ?= agl_csr
export DESIGN_NAME         = $(AGL_UNIT)
export DESIGN_NICKNAME     = $(AGL_UNIT)

export AGL_ROOT           ?= $(abspath $(dir $(DESIGN_CONFIG))/../..)

# ============================================================================
# Sizes
# ============================================================================

AGL_SIZE_WR_TRACKERS      := 8
AGL_SIZE_RD_TRACKERS      := 8
AGL_SIZE_LINE_RECORDS     := 16
AGL_SIZE_B_SLOTS          := 16
AGL_SIZE_AR_QUEUE         := 8

# Size parameters that each unit takes
AGL_PARAMS_agl_iocb        = WR_TRACKERS RD_TRACKERS LINE_RECORDS B_SLOTS AR_QUEUE
AGL_PARAMS_agl_axi_front   = WR_TRACKERS LINE_RECORDS B_SLOTS
AGL_PARAMS_agl_wr_order    = WR_TRACKERS
AGL_PARAMS_agl_snoop_hazard = LINE_RECORDS WR_TRACKERS
AGL_PARAMS_agl_rd_engine   = RD_TRACKERS AR_QUEUE
AGL_PARAMS_agl_fab_engine  = LINE_RECORDS RD_TRACKERS
AGL_PARAMS_agl_merge       = WR_TRACKERS
AGL_PARAMS_agl_line_buffer = WR_TRACKERS RD_TRACKERS AR_QUEUE
AGL_PARAMS_agl_csr         = WR_TRACKERS RD_TRACKERS LINE_RECORDS B_SLOTS AR_QUEUE

ifeq ($(origin AGL_PARAMS_$(AGL_UNIT)),undefined)
  $(error AGL_UNIT=$(AGL_UNIT) is not a unit of agl_iocb)
endif

export VERILOG_TOP_PARAMS  = $(foreach p,$(AGL_PARAMS_$(AGL_UNIT)),$(p) $(AGL_SIZE_$(p)))

# ============================================================================
# Sources
# ============================================================================
# The file lists are expanded here, so the layout reads exactly what lint and
# simulation read.

agl_expand = $(foreach line,$(shell sed -e 's/^-f /-f:/' -e 's|$${AGL_ROOT}|$(AGL_ROOT)|g' $(1)),$(if $(filter -f:%,$(line)),$(call agl_expand,$(patsubst -f:%,%,$(line))),$(line)))
AGL_SOURCES               := $(call agl_expand,$(AGL_ROOT)/rtl/agl_iocb.f)

export VERILOG_FILES       = $(filter %.sv %.v,$(AGL_SOURCES))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,%,$(filter +incdir+%,$(AGL_SOURCES)))
export SDC_FILE            = $(AGL_ROOT)/syn/pnr/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND  = slang
export VERILOG_DEFINES     = -D AGL_RAM_MACROS
export SYNTH_SLANG_ARGS    = --unroll-limit=1000000 --no-implicit-memories
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =

# ============================================================================
# Register-file macros
# ============================================================================

export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY     = fake.*
export MACRO_PLACE_HALO    = 2 2

# ============================================================================
# Corners
# ============================================================================

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION    = 40

# The buffers unit is 19 register-file macros and over 3,000 port bits with
# little logic between them, so its die is set by routing. With the common
# settings its global route overflows beside the macros, whose pins need
# wider channels.
ifeq ($(AGL_UNIT),agl_line_buffer)
  export CORE_UTILIZATION  = 30
  export MACRO_PLACE_HALO  = 4 4
endif
export PLACE_DENSITY       = 0.60
export TNS_END_PERCENT     = 100

# A unit has up to about 3,150 port bits on a small die, so pins may take
# every routing track along the edge.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks

# ============================================================================
# Timing repair
# ============================================================================

# Every port has a hold budget measured from the clock port, and the buffers
# unit needs several hold buffers on each of about 1,900 macro input bits.
export PRE_CTS_TCL          = $(AGL_ROOT)/syn/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(AGL_ROOT)/syn/pnr/hold_repair.tcl

# The macros of the buffers unit have a 50 ps hold time and sit at the end of
# a clock tree spread over the whole die, so their inputs need up to about
# 170 ps of hold delay. The tree is kept short with a central clock pin, two
# sinks per buffer and BUFx12f, which is faster than BUFx24 at these loads.
# Hold repair may use HB4xp67, which gives two to three times the delay of
# BUFx2 per cell.
ifeq ($(AGL_UNIT),agl_line_buffer)
  export IO_CONSTRAINTS    = $(AGL_ROOT)/syn/pnr/clock_pin.tcl
  export PRE_CTS_TCL       = $(AGL_ROOT)/syn/pnr/buffer_cts.tcl
  export CTS_BUF_LIST      = BUFx12f_ASAP7_75t_R
  export AGL_HOLD_CELLS    = HB4xp67_ASAP7_75t_R
endif

# The snoop unit's clock pin landed one track from two line bus pins, and the
# router could not clear the M5 spacing faults between them. Its clock pin is
# fixed alone in a cleared stretch of the lower edge.
ifeq ($(AGL_UNIT),agl_snoop_hazard)
  export IO_CONSTRAINTS    = $(AGL_ROOT)/syn/pnr/clock_pin.tcl
endif
