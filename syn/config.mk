# SYNTH_BUILD and REPO_DIR are set by the synth and pnr targets of the top
# Makefile. A pnr target also sets UNIT, and may set UNIT_WRITE_TRACKERS and
# UNIT_READ_TRACKERS to lay a unit out below the build's tracker counts.
UNIT ?= top
export PLATFORM = asap7
export DESIGN_NAME = iocb_$(UNIT)
export DESIGN_NICKNAME = $(if $(filter top,$(UNIT)),iocb_$(SYNTH_BUILD),iocb_$(UNIT))

# SOURCES
export VERILOG_FILES = $(addprefix $(REPO_DIR)/,$(shell grep -v '^+' $(REPO_DIR)/rtl/iocb_asap7.f))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/include
export SDC_FILE = $(REPO_DIR)/syn/iocb_top.sdc

# PARAMETERS
# Yosys's own front end refuses a parameter that the unit does not declare,
# so each build parameter is passed only to the units that have it. The
# burst records follow the tracker counts as in the top.
build_parameter = $(shell sed -n 's/^-G$(1)=//p' $(REPO_DIR)/rtl/iocb_$(SYNTH_BUILD).f)
unit_parameters := $(shell sed -n 's/^ *parameter \([A-Z_0-9]*\) *=.*/\1/p' $(REPO_DIR)/rtl/iocb_$(UNIT).v)
unit_parameter = $(if $(filter $(1),$(unit_parameters)),$(1) $(2))
UNIT_WRITE_TRACKERS ?= $(call build_parameter,WRITE_TRACKERS)
UNIT_READ_TRACKERS ?= $(call build_parameter,READ_TRACKERS)
export VERILOG_TOP_PARAMS = $(call unit_parameter,DATA_WIDTH,$(call build_parameter,DATA_WIDTH)) \
	$(call unit_parameter,ID_WIDTH,$(call build_parameter,ID_WIDTH)) \
	$(call unit_parameter,WRITE_TRACKERS,$(UNIT_WRITE_TRACKERS)) \
	$(call unit_parameter,READ_TRACKERS,$(UNIT_READ_TRACKERS)) \
	$(call unit_parameter,B_BURSTS,$(UNIT_WRITE_TRACKERS)) \
	$(call unit_parameter,R_BURSTS,$(UNIT_READ_TRACKERS))

# SYNTHESIS
# Yosys's own Verilog front end gives instances with the same parameters one
# module, so a kept tracker entry is mapped once. The slang front end gave
# every instance a module of its own, several hundred ABC runs at the full
# build. Without the renaming script no parameterized module is kept.
export SYNTH_HDL_FRONTEND =
export SYNTH_CANONICALIZE_TCL = $(REPO_DIR)/syn/name_modules.tcl
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# No path is optimized across a kept boundary. SYNTH_HIERARCHICAL=0 on the
# make command line gives a flat netlist, which had 844 ps more worst slack
# on the mid build but has no cells or area by unit.
export SYNTH_HIERARCHICAL = 1
export SYNTH_MINIMUM_KEEP_SIZE = 200

# The speed script is used because on the mid build it gave 129 ps more
# setup slack than the area script (-218.4 against -347.3 ps) and 6% less
# area, for about 1.5 times the CPU time in Yosys (580 against 376 s). The
# full build keeps the area script, with which the whole run took 1 h 42 min.
# Its ABC step took 39 minutes, and with the speed script that step was still
# on the R list after 53 minutes, so the speed run was stopped unfinished.
# A unit synthesized alone at the full build uses the speed script.
export ABC_AREA = $(if $(and $(filter full,$(SYNTH_BUILD)),$(filter top,$(UNIT))),1,0)

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# REGISTER-FILE MACROS
REGFILES = fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(REGFILES),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILES),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# The write tracker's 17 macros need routing channels between them: with a
# 2 um halo its global routing overflowed on M6 above the macros at 30% and
# 40% utilization, and with 8 um at 30% it routed without overflow.
export MACRO_PLACE_HALO = $(if $(filter write_tracker,$(UNIT)),8 8,2 2)

# FLOORPLAN
# Detailed routing takes most of a unit's run, and spreading the cells does
# not shorten it. The APB registers at 25% utilization and 0.45 density left
# 1,369 violations after the first routing pass, against 1,381 at 40% and
# 0.55, and used more router time, so the tighter floorplan stays.
# Cells are padded by two sites in global placement and one in detailed
# placement, so that no two cells abut. Pin access of abutting ASAP7 cells
# took 15 CPU minutes of the reorder unit's global and detailed routing at
# the small build, and 1 minute with the padding. Global and detailed
# routing took 43 CPU minutes against 59, the router still needed four
# passes, and the run passed with the same slack. The placement density is
# then found from the padded cells. The write tracker, with 17 macros and
# 3,022 pins, could not be placed with any padding at 40% utilization, so it
# and the read tracker, which hold the small build's other macros, are not
# padded.
UNPADDED_UNITS = read_tracker write_tracker
padded = $(if $(filter $(UNPADDED_UNITS),$(UNIT)),,yes)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(if $(padded),2,0)
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(if $(padded),1,0)
export PLACE_DENSITY_LB_ADDON = $(if $(padded),0.2,)
# A unit with more pins than the die edge holds gets a lower utilization
# from its row in the Makefile.
UNIT_UTILIZATION ?= 40
export CORE_UTILIZATION = $(UNIT_UTILIZATION)
export PLACE_DENSITY = 0.55

# HOLD REPAIR
# The register-file macros have a 50 ps hold time on their write data, and
# their clock pin sees a slow edge at BC. Repair to zero left one write data
# pin of the write tracker at -4.2 ps after global routing, so the two
# trackers, which hold the macros, repair hold to 20 ps.
ifneq ($(filter $(UNPADDED_UNITS),$(UNIT)),)
export HOLD_SLACK_MARGIN = 20
endif
