export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# sources
# The unit sees the whole file list with the RAM wrappers replaced by their macro views.
MH_RAM_RTL = $(MH_ROOT)/rtl/common/mh_ram_sp.sv $(MH_ROOT)/rtl/common/mh_ram_1r1w.sv
MH_RTL = $(addprefix $(MH_ROOT)/,$(shell cd $(MH_ROOT) && sed -n 's/^-f //p' rtl/mh.f | xargs cat))
export VERILOG_FILES = $(filter-out $(MH_RAM_RTL),$(MH_RTL)) \
  $(MH_ROOT)/syn/ram/mh_ram_sp.sv $(MH_ROOT)/syn/ram/mh_ram_1r1w.sv
export SDC_FILE = $(MH_ROOT)/syn/constraints.sdc

# The glue of mh_bdm is synthesized with the units named in MH_BLACKBOXES as black boxes.
export SYNTH_BLACKBOXES = $(MH_BLACKBOXES)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The unit test of mh_rrec reads the parity-error output of its drain, a net that flattening would
# remove, so the drain keeps its own module in that unit's netlist.
export SYNTH_KEEP_MODULES = $(MH_KEEP_MODULES_$(UNIT))
MH_KEEP_MODULES_mh_rrec = mh_rrec_drain$$mh_rrec.u_drain

# The age-matrix loops of mh_ctl unroll past the default slang limit of 4,000 iterations.
export SYNTH_SLANG_ARGS = --unroll-limit=100000 $(if $(MH_REDUCED),$(MH_REDUCE_$(UNIT)))

# A unit too large to route on one machine is laid out at a reduced size, set by parameters of
# its top module. Layout always takes the reduction, unit synthesis with REDUCED=1.
MH_REDUCED ?= $(MH_LAYOUT)
MH_REDUCE_mh_idft = -G STAGES=0

# Constant tables are inferred as read-only memories before they fold into logic, so the stock
# RAM size check is raised above the largest of them. Every inferred memory is listed in
# memories.txt of the unit's build folder.
export SYNTH_MEMORY_MAX_BITS = 65536

# macros, every kind that the views in syn/ram can choose
MH_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 \
  fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(MH_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The stock adder map is left out, so Yosys and ABC build the adders.
export ADDER_MAP_FILE =

# layout
# The die of mh_bus is set by its 2,565 pins rather than its cells. At 40% its edge has room for
# 1,648 pins two tracks apart, so the unit is placed at 12%. At 40% the core of mh_harq is
# 167 um high, less than its fakeram7_2048x39 (171 um), so it is placed at 35%.
MH_UTILIZATION = $(or $(MH_UTILIZATION_$(UNIT)),40)
MH_UTILIZATION_mh_bus = 12
MH_UTILIZATION_mh_harq = 35
export CORE_UTILIZATION ?= $(MH_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.20
export SKIP_LAST_GASP = 1
