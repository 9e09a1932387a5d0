# One configuration for every unit. The caller sets DESIGN_NAME to the unit's layout top,
# DESIGN_NICKNAME to the unit, SYNTH_NETLIST_FILES to its netlist and MACROS to the SRAM macros
# that the netlist holds.
export PLATFORM = ihp-sg13g2
export DESIGN_NAME ?= sbk_regs_layout
export DESIGN_NICKNAME ?= regs

LAYOUT_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
export SDC_FILE = $(abspath $(LAYOUT_DIR)/../sbk_llc.sdc)

# slow and fast corners, with the macros' own views
export CORNERS = slow fast
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lef/$(macro).lef)
export ADDITIONAL_GDS = $(foreach macro,$(MACROS),$(SRAM_DIR)/gds/$(macro).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach macro,$(MACROS),$(SRAM_DIR)/lib/$(macro)_fast_1p32V_m55C.lib)

# floorplan
# The front end's shared logic has 8,811 ports. Its pins go on two layers in each direction,
# which halves the perimeter they need, and at 25% of utilization a quarter of the pin places
# (11,772) stay free.
ifeq ($(DESIGN_NICKNAME),frontend)
export CORE_UTILIZATION = 25
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif
# The counter block's read path runs from port to port in a quarter of the cycle. Its ports get
# no buffers of their own, because in the block they join the neighbouring units directly, and the
# driving cell and load of the constraints stand for those.
ifeq ($(DESIGN_NICKNAME),umon_ctr)
export DONT_BUFFER_PORTS = 1
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl
ifneq ($(strip $(MACROS)),)
export MACRO_PLACE_HALO = 20 20
export CORE_UTILIZATION = 30
endif

# The eviction buffer and the bank have their die set by hand and their macros placed by a
# script, in one column along the left edge. No pins are placed beside the column, where their
# wires would have to pass the macros. The dies leave room for the wide buses between the pins
# and the macros, which did not route in a die of 1,900 um with the macros in the middle. The
# eviction buffer's 7,163 ports need about 6,900 um of die edge at the usual spacing, and its die
# is 3,300 um wide to give them 7,440 um. Pins on neighbouring tracks broke the Metal3 and Via3
# spacing rules. The bank's column of 9 data and 11 tag macros with their channels is 2,689 um
# tall, which sets its die at 3,000 um.
ifneq ($(filter evict bank,$(DESIGN_NICKNAME)),)
export CORE_UTILIZATION =
export MACRO_PLACEMENT_TCL = $(LAYOUT_DIR)/macro_place.tcl
export TAPCELL_TCL = $(LAYOUT_DIR)/tapcell.tcl
endif
ifeq ($(DESIGN_NICKNAME),evict)
export DIE_AREA = 0 0 3300 2400
export CORE_AREA = 20 20 3280 2380
export PLACE_DENSITY = 0.35
export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-780 -exclude bottom:0-780
endif
ifeq ($(DESIGN_NICKNAME),bank)
export DIE_AREA = 0 0 3000 3000
export CORE_AREA = 20 20 2980 2980
export PLACE_DENSITY = 0.45
export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-860 -exclude bottom:0-860
endif
# The write buffer multiplexer's 25,369 ports set its die. With the pins on two layers in each
# direction at the usual spacing, as in the eviction buffer, a die of 3,400 um has 30,356 pin
# places, while its 76,000 cells would fit in a die of about 1,500 um.
ifeq ($(DESIGN_NICKNAME),wbuf)
export CORE_UTILIZATION =
export DIE_AREA = 0 0 3400 3400
export CORE_AREA = 20 20 3380 3380
export PLACE_DENSITY = 0.35
export IO_PLACER_H = Metal3 Metal5
export IO_PLACER_V = Metal2 Metal4
endif

# The port delays of every unit count from the clock at one of its own registers, the first by
# name that matches the unit's pattern, because the block's tree reaches all of them together.
UNIT_CLOCK_REFERENCE_regs = u_mask.*
UNIT_CLOCK_REFERENCE_alloc = u_alloc.busy_q*
UNIT_CLOCK_REFERENCE_umon_ctr = u_umon_ctr.low_full_q*
UNIT_CLOCK_REFERENCE_umon_atd = sweep_q*
UNIT_CLOCK_REFERENCE_engines = u_maint.running*
UNIT_CLOCK_REFERENCE_frontend = u_shared.u_router.*
UNIT_CLOCK_REFERENCE_port = u_port.write_turn_q*
UNIT_CLOCK_REFERENCE_evict = u_dnm.capture_q*
UNIT_CLOCK_REFERENCE_bank = u_bank.mshr_free_q*
UNIT_CLOCK_REFERENCE_pf = u_pf.epoch_end_q*
# The write buffer multiplexer holds no register, so its port delays count from the ideal edge,
# which stands for the edge at its neighbours' registers.
export UNIT_CLOCK_REFERENCE = $(UNIT_CLOCK_REFERENCE_$(DESIGN_NICKNAME))

# Hold is repaired to 0.2 ns above zero, so that the fast corner keeps its margin after
# extraction from the routed wires.
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0.05
# The front end's arbiter paths, from the port queues to the bank requests, lost 0.07 ns between
# global and detailed routing, more than the usual margin, so its setup is repaired to 0.15 ns.
ifeq ($(DESIGN_NICKNAME),frontend)
export SETUP_SLACK_MARGIN = 0.15
endif
export TNS_END_PERCENT = 100

# The reset net is timed from the resizer on, once it has a buffer tree.
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(LAYOUT_DIR)/reset_timed.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_timed.tcl

# fill cells only, since the decap cells break rule M1.b
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1

# figures for the unit's summary line
export POST_DETAIL_ROUTE_TCL = $(LAYOUT_DIR)/route_figures.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/final_figures.tcl
