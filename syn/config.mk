# ============================================================================
# config.mk : OpenROAD flow configuration of one block
# ============================================================================

export PLATFORM            = asap7

# AGL_BLOCK names the top of the block and its file list (agl_iocb or agl_iommu)
AGL_BLOCK                 ?= agl_iocb
export DESIGN_NAME         = $(AGL_BLOCK)
export DESIGN_NICKNAME     = $(AGL_BLOCK)

export AGL_ROOT           ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

# ============================================================================
# Sources
# ============================================================================
# The file lists are expanded here, so synthesis reads exactly what lint and
# simulation read.

agl_expand = $(foreach line,$(shell sed -e 's/^-f /-f:/' -e 's|$${AGL_ROOT}|$(AGL_ROOT)|g' $(1)),$(if $(filter -f:%,$(line)),$(call agl_expand,$(patsubst -f:%,%,$(line))),$(line)))
AGL_SOURCES               := $(call agl_expand,$(AGL_ROOT)/rtl/$(AGL_BLOCK).f)

export VERILOG_FILES       = $(filter %.sv %.v,$(AGL_SOURCES))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,%,$(filter +incdir+%,$(AGL_SOURCES)))
export SDC_FILE            = $(AGL_ROOT)/syn/constraints.sdc

# ============================================================================
# Synthesis
# ============================================================================

export SYNTH_HDL_FRONTEND  = slang
export VERILOG_DEFINES     = -D AGL_RAM_MACROS

# The 128-entry age matrix unrolls past the front end's default loop limit.
# Arrays are kept as flops unless annotated, because every data RAM is an
# explicit macro and the remaining tables (the line CAM among them) are read
# in parallel.
export SYNTH_SLANG_ARGS    = --unroll-limit=1000000 --no-implicit-memories
export SYNTH_ARGS          = -noabc
export ADDER_MAP_FILE      =

# Each unit is mapped as its own module, because mapping the flat full-size
# netlist in one piece does not finish in useful time
export SYNTH_HIERARCHICAL  = 1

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
# Floorplan
# ============================================================================

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
