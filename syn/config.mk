# OpenROAD flow settings shared by every block on ASAP7.
# BLOCK names the top module and BLOCK_F the file list, both relative to
# FLOW_SRC, the source snapshot that syn/flow.mk takes before each run.

export PLATFORM        = asap7
export DESIGN_NAME     = $(BLOCK)
export DESIGN_NICKNAME = $(BLOCK)

# SOURCES
# The simulation models under rtl/sim are never read: the macros come from
# their Liberty views and are black boxes in synthesis.
BLOCK_F ?= rtl/tri_cluster.f
BLOCK_SOURCES := $(filter-out +% rtl/sim/%,$(shell cat $(FLOW_SRC)/$(BLOCK_F)))

export VERILOG_FILES        = $(addprefix $(FLOW_SRC)/,$(BLOCK_SOURCES))
export VERILOG_INCLUDE_DIRS = $(FLOW_SRC)/rtl/include
export SDC_FILE             = $(FLOW_SRC)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# The default Kogge-Stone adder map is left out on purpose.
export ADDER_MAP_FILE =

# MACROS
RAM_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lef/$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,$(RAM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(ram).lib)
export GDS_ALLOW_EMPTY = fake.*

export MACRO_PLACE_HALO = 2 2

# CORNERS
# The fakeram Liberty has one corner only, so the same view is used at both.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN       ?= 2
export PLACE_DENSITY     ?= 0.60

# TIMING REPAIR
# Routed tri_sync and tri_axi missed hold at BC by up to 5.5 ps on outputs
# driven by a register through one buffer, which the repair before detailed
# routing saw as met. With a 20 ps margin tri_axi still lost about 22 ps in
# detailed routing, so the repair works to 50 ps of hold slack.
export HOLD_SLACK_MARGIN ?= 50


# A block of a few cells gets a fixed die, because a core sized by use would be
# narrower than the power grid's straps and would not hold the pins.
ifneq ($(filter $(BLOCK),tri_rst_sync tri_port_gate tri_xbar_core_map),)
  export CORE_UTILIZATION =
  export DIE_AREA  = 0 0 24 24
  export CORE_AREA = 2 2 22 22
endif

# The bank is two 166.6 um tall RAMs side by side, so its core is made tall.
ifeq ($(BLOCK),tri_bank)
  export CORE_ASPECT_RATIO = 2
endif

# The network is bounded by its ports. At two tiles it has 6,122 pins, and
# at 40% use its die offers 4,924 pin positions (a perimeter of 479 um against
# the 588 um needed), so its core is made larger. 25% would give about 606 um,
# 3% above the need, and 20% gives about 677 um.
ifeq ($(BLOCK),tri_net)
  export CORE_UTILIZATION = 20
endif

# The system node port of one tile is 962 cells of flip-flops behind 1,314 pins,
# which at 40% use would leave about 4% spare pin positions, so its core is
# made larger.
ifeq ($(BLOCK),tri_net_sys_port)
  export CORE_UTILIZATION = 25
endif

# The DMA control level is 1,964 cells (205 um2) behind 1,606 pins. At 40%
# use its die would offer about 930 pin positions, so its core is made large
# enough for the pins, about 1,780 positions at 11%.
ifeq ($(BLOCK),tri_dma_ctrl)
  export CORE_UTILIZATION = 11
endif

# The instruction cache's data RAM has its 525 pins on one 84 um edge. At 40%
# use the first layout of tri_icache left 18,876 violations after the detailed
# router's first pass (24 min 48 s on six threads) and was stopped for time, so
# its core is made larger to give the wires around the RAM more room.
ifeq ($(BLOCK),tri_icache)
  export CORE_UTILIZATION = 30
endif

# The first layout of tri_vlsu at 40% use left 99 violations after 95 min and
# fifteen passes of the detailed router, and later layouts at 30% met, as did
# the two-tile crossbar. At 30% both took 22 to 24 GB in the router, on a build
# machine of 24,101 MB. At 38% tri_vlsu's first pass took 7% less memory, and
# its router peaked at 22,230 MB.
ifneq ($(filter $(BLOCK),tri_vlsu tri_tilexbar),)
  export CORE_UTILIZATION = 38
endif

# Most paths of the network's request link, register link and system node
# port run from an input port to a register or from a register to an output
# port, and both ends have little hold slack by design (PORT DELAYS in
# constraint.sdc). Repairing every one of them to 50 ps needs more buffers
# than the repair may add (RSZ-0060), although the links had reached +35.3
# and +31.9 ps on every endpoint. The routed result is still checked against
# zero at both corners.
# The tile's debug link end is the same: its registered fetch data and command
# words fan out to the cores through output ports, and after the clock tree its
# 486 hold endpoints below 50 ps all had +15.5 ps or more, yet lifting them to
# 50 ps reached the buffer limit at +20.4 ps.
ifneq ($(filter $(BLOCK),tri_net_req_link tri_net_reg_link tri_net_sys_port tri_tile_dbg),)
  export HOLD_SLACK_MARGIN = 20
endif

# The 128 event counters of tri_ctrl are one array of 8192 bits to Yosys.
# Every counter can step in the same cycle, so they are flip-flops by design,
# and the flow's limit of 4096 bits for an array is raised to let them pass.
export SYNTH_MEMORY_MAX_BITS = 8192

# HIERARCHY
# Flattened before mapping, a tile is one ABC netlist of several hundred
# thousand gates and takes far too long to map. The tile and the cluster keep
# their larger modules through mapping, so ABC maps them one at a time. The
# frontend makes a module per instance, and syn/share_modules.tcl merges the
# identical ones, so that each distinct module is mapped once.
ifneq ($(filter tri_tile tri_cluster,$(BLOCK)),)
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_CANONICALIZE_TCL = $(FLOW_SRC)/syn/share_modules.tcl
endif

# The DMA channel's path from its descriptor unit through the 2D mapper into
# the staging unit crosses three of those levels. Mapped one level at a time,
# it kept 216.8 ps of setup slack in the cluster, behind a chain of fanout
# buffers, while tri_dma mapped flat keeps 1164.4 ps. tri_dma is therefore
# one level of the cluster netlist, with its channels flattened into it.
ifeq ($(BLOCK),tri_cluster)
  export SYNTH_FLATTEN_MODULES = tri_dma
endif
