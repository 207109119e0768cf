# Layout of one engine unit on ASAP7 at 575 MHz, with its RAM wrappers on the fakeram macros.
# PNR_UNIT names the unit's module and PNR_BUILD the build: large, small, or tiny, the reduced
# size of aln_pkg (two tiles, four ordering table entries, eight cache lines).

repo := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

PNR_BUILD ?= large
ifeq ($(strip $(PNR_UNIT)),)
  $(error PNR_UNIT must name the unit to lay out)
endif

export PLATFORM = asap7
# A part is a module laid out with the parameters of one of its instances, where the unit that
# holds it does not fit whole. The launch FIFO is one of the eight of the core front end (a command
# of 294 bits at the Large size, one entry per slot of a core, head in fixed flops).
part_module_aln_core_fe_launch_fifo = aln_fifo
part_params_aln_core_fe_launch_fifo = Width 294 Depth 9 HeadFlop 1
export DESIGN_NAME = $(or $(part_module_$(PNR_UNIT)),$(PNR_UNIT))
export VERILOG_TOP_PARAMS = $(part_params_$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)_$(PNR_BUILD)

# Sources: every RTL file of the engine; elaboration starts at the unit
export VERILOG_FILES = $(addprefix $(repo)/,$(shell grep '^rtl/.*\.sv$$' $(repo)/rtl/aln_files.f))
export VERILOG_INCLUDE_DIRS = $(repo)/rtl/include
build_define_small = -DALN_SMALL
build_define_tiny = -DALN_TINY
export VERILOG_DEFINES = -DALN_ASAP7_MACROS $(build_define_$(PNR_BUILD))
export SDC_FILE = $(repo)/pnr/aln_unit.sdc

# Corners: synthesis and placement aim at the slow one, and both are timed for setup and hold.
# Each corner is timed in a mode of its own, so that the virtual clock of the port delays follows
# that corner's clock tree. The first hook reads the libraries into a scene per mode before the
# stock library step (the platform's own PLATFORM_TCL is sourced from it), and the second reads
# the constraints into every mode after the stock load (the only hook after read_sdc).
export CORNER = WC
export CORNERS = WC BC
override export PLATFORM_TCL = $(repo)/pnr/corner_modes.tcl
export LAYER_PARASITICS_FILE = $(repo)/pnr/corner_sdc.tcl

# RAM macros
macros := fakeram7_64x256 fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 \
  fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(macros),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(macros),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The core front end's read side routes its result RAM's pins only in some macro placements. The
# router left hundreds of spacing faults along the pin edge of one or two macros in five of seven
# placements that the macro placer chose (halos of 2, 6 and 10 um, utilizations of 20 and 30%),
# and the placer moves the macros with every change of the netlist or the constraints. The macros
# are therefore placed where they routed clean, with a halo of 10 um on the pin side. The
# positions fit the die of about 88 um that 30% utilization gives this unit.
halo_aln_core_fe_read = 10 10
macro_placement_aln_core_fe_read = $(repo)/pnr/macros_aln_core_fe_read.tcl
# The notification unit's ten macros are placed by hand as well. The macro placer set its stamp
# RAMs side by side with pin edges about 3 um from the next macro, and the router left hundreds of
# spacing faults there. Placed at the die edges, the pin edges that routed clean all lay on the M5
# tracks (0.024 um plus a multiple of 0.048 um), and those off them kept hundreds of faults. The
# positions fit the die of about 175 um that 20% utilization gives this unit. The same file keeps
# M5 off the inner side of every pin column. Without it the router entered some pins from inside
# the macro edge and left about 200 faults against the macros' supply stripes.
macro_placement_aln_notify = $(repo)/pnr/macros_aln_notify.tcl
export MACRO_PLACEMENT_TCL = $(macro_placement_$(PNR_UNIT))
export MACRO_PLACE_HALO = $(or $(halo_$(PNR_UNIT)),2 2)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan and placement. Units have wide ports (the configuration alone has thousands of bits),
# so pins take every track of two layers each way, about 36 pins per um of die edge. Units with
# more pins than their cells would give room for get a lower utilization below, with a tenth to
# spare.
utilization_aln_notify = 20
# The lookup has 19,061 pins. At 15% its die of 153 um had slots for 22,092, and the pin placer
# filled every track of all four pin layers from 10 to 20 um beside the corners, where the router
# ran one pin's wire across the next pin (tag_handle_i and bank_rdata_i on M7), so extraction kept
# no parasitics. At 10% the die of 187 um has 26,976 slots and routed clean. Two tracks between
# pins would keep the router off its neighbours for good, but they fit only at 4%, where the far
# outputs missed setup by 64 ps more than at 10%.
utilization_aln_desc_lookup = 10
utilization_aln_desc_forward = 20
utilization_aln_desc_ops = 7
utilization_aln_core_fe_write = 15
# The mesh adapter's command ready depends on the command inputs, a path with about 500 ps between
# the two port budgets, so its cells sit closer for a shorter clock tree and shorter wires (at 40%
# that path missed by 10.9 ps, at 50% by 5.4 ps, at 60% by 46 ps with hold misses as well)
utilization_aln_mesh_adapter = 50
export CORE_UTILIZATION = $(or $(utilization_$(PNR_UNIT)),30)
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY_LB_ADDON = 0.20

# Recovery and removal of the reset are timed from the clock tree on (see the SDC)
export PRE_CTS_TCL = $(repo)/pnr/time_reset.tcl

# Hold. The miss registers take their inputs almost straight into registers that sit about
# 120 ps later in the tree than the earliest one, which the port delays follow. The memory port's
# tables and the core front end's write side drive most of their outputs straight from registers
# that see the clock before the latest one (by up to 90 ps in the tables). The notification unit
# takes the completion queue heads (cq_head_i) straight into registers about 70 ps later in the
# tree than the earliest one, and missed hold at WC by 1.2 ps without the margin. All four get a
# margin and a second hold repair after the clock tree with a higher buffer limit.
hold_units = aln_desc_miss_regs aln_mem_tables aln_core_fe_write aln_notify
ifneq ($(filter $(PNR_UNIT),$(hold_units)),)
  export HOLD_SLACK_MARGIN = 8
  export POST_CTS_TCL = $(repo)/pnr/repair_hold.tcl
endif

# Count of unrouted nets and the slack of each corner for pnr/check_reports.py
export POST_FINAL_REPORT_TCL = $(repo)/pnr/final_checks.tcl
