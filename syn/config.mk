PAC_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

# BLOCK
# The pnr rules of the Makefile give the top module, the variant and its netlist.
ifeq ($(strip $(PAC_UNIT)),)
  $(error PAC_UNIT is not set)
endif
ifeq ($(strip $(PAC_NETLIST)),)
  $(error PAC_NETLIST is not set)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PAC_UNIT)
export DESIGN_NICKNAME = $(PAC_UNIT)_$(PAC_VARIANT)
export SYNTH_NETLIST_FILES = $(PAC_NETLIST)
ifeq ($(PAC_UNIT),pac_top)
  export SDC_FILE = $(PAC_SYN_DIR)/pac_top.sdc
else
  export SDC_FILE = $(PAC_SYN_DIR)/pac_unit.sdc
endif

# CORNERS
export CORNER = WC
export CORNERS = WC BC

# MACROS
PAC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(PAC_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PAC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# The key buffer packs its register files among some 20,000 cells. With a 2 um
# halo the placer left channels of about 2.5 um at their pin edges, which the
# router could not clear, so that unit gets 6 um. The full-size reorder buffer
# with its 64 register files gets 6 um too; it was laid out and proved at that.
ifeq ($(PAC_UNIT),pac_key_buffer)
  export MACRO_PLACE_HALO = 6 6
else ifeq ($(PAC_BLOCK),pac_result_rob_full)
  export MACRO_PLACE_HALO = 6 6
else
  export MACRO_PLACE_HALO = 2 2
endif
# The macro placer puts register files at any nanometre. In the reduced reorder
# buffer and the key buffer one of them then had an M5 track over its pins, and
# the router shorted its vias there to the rails behind the pins, so their
# macros are moved onto the track grid. Without this the full-size reorder
# buffer ended its route with thousands of such faults; with it the route ends
# clean.
ifneq ($(filter $(PAC_BLOCK),pac_result_rob pac_result_rob_full pac_key_buffer),)
  export POST_MACRO_PLACE_TCL = $(PAC_SYN_DIR)/pnr/macro_pin_tracks.tcl
endif
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN
# Utilization counts the macros too, and the banks of fakeram need room
# between them for the wide read buses.
PAC_MACRO_UNITS = pac_index_stage pac_bucket_match pac_key_buffer pac_result_rob pac_top pac_ct_table pac_ct_top
# The full-size reorder buffer is mostly its 64 register files, which need
# channels between them for their pins, so it gets a lower utilization.
ifeq ($(PAC_BLOCK),pac_result_rob_full)
  export CORE_UTILIZATION ?= 30
  export PLACE_DENSITY ?= 0.60
else ifneq ($(filter $(PAC_UNIT),$(PAC_MACRO_UNITS)),)
  export CORE_UTILIZATION ?= 40
  export PLACE_DENSITY ?= 0.60
else
  export CORE_UTILIZATION ?= 50
  export PLACE_DENSITY ?= 0.65
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2

# TIMING REPAIR
# Hold is repaired on estimated wires, and the spill table missed it at BC by
# up to 2.4 ps once its routed wires were extracted, so the repair aims 20 ps
# above zero. In the index stage and the bucket match the update command runs
# from the ports straight to the data pins of several macros, and those paths
# lost up to 37 ps at BC once routed, so those two units aim 60 ps above zero.
# So do the tracker's table, stash, track and cuckoo units, which capture whole
# rows and stash entries from their ports and ended 1 to 5 ps above zero, or
# just below it, at BC with 20.
ifneq ($(filter $(PAC_UNIT),pac_index_stage pac_bucket_match pac_ct_table pac_ct_stash pac_ct_track pac_ct_cuckoo),)
  export HOLD_SLACK_MARGIN = 60
else
  export HOLD_SLACK_MARGIN = 20
endif
export PRE_CTS_TCL = $(PAC_SYN_DIR)/pnr/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PAC_SYN_DIR)/pnr/hold_repair.tcl

export PRE_FLOORPLAN_TCL = $(PAC_SYN_DIR)/pnr/floorplan.tcl

# PINS
# Pins go on M4 and M6 at the left and right edges and on M5 and M7 at the top
# and bottom, on every track. Several tracker units have 10,000 to 21,000 port
# bits, and on M4 and M5 alone at every second track their dies grew to 640 um
# a side at 2 % utilization; the V6 track unit then missed setup by 925 ps,
# about 1 ns of it in buffered wires from the pins to its cells. The flow hides the pin
# placer's settings from the floorplan step, which sizes the die by them, so
# both read these.
export PAC_PIN_LAYERS_H = M4 M6
export PAC_PIN_LAYERS_V = M5 M7
export PAC_PIN_SPACING = 1
export IO_PLACER_H = $(PAC_PIN_LAYERS_H)
export IO_PLACER_V = $(PAC_PIN_LAYERS_V)
export PLACE_PINS_ARGS = -min_distance $(PAC_PIN_SPACING) -min_distance_in_tracks

# REPORTS
export POST_FINAL_REPORT_TCL = $(PAC_SYN_DIR)/pnr/signoff_report.tcl
