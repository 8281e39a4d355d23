export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# sources
# The unit sees the whole file list with the RAM wrappers replaced by their macro views.
MH_RAM_RTL = $(MH_ROOT)/rtl/common/mh_ram_sp.sv $(MH_ROOT)/rtl/common/mh_ram_1r1w.sv
MH_RTL = $(addprefix $(MH_ROOT)/,$(shell cd $(MH_ROOT) && sed -n 's/^-f //p' rtl/mh.f | xargs cat))
MH_UNIT_RTL = $(filter-out $(MH_RAM_RTL),$(MH_RTL)) \
  $(MH_ROOT)/syn/ram/mh_ram_sp.sv $(MH_ROOT)/syn/ram/mh_ram_1r1w.sv
export VERILOG_FILES = $(foreach file,$(MH_UNIT_RTL),$(if $(filter $(basename $(notdir $(file))),\
  $(MH_REDUCE_PKGS)),$(MH_REDUCE_DIR)/$(notdir $(file)),$(file)))
export SDC_FILE = $(MH_ROOT)/syn/constraints.sdc

# reduced builds
# MH_REDUCE_<unit> cuts counts of a unit past 40,000 cells, or of a part whose macros make its
# core too large, for its layout. NAME=value sets a top-module parameter and package.NAME=value a
# package constant, read from a checked copy in the work folder. Layout applies it, and synthesis
# only with MH_REDUCED=1.
MH_REDUCE_mh_ctl = mh_pkg.N_JOB_SLOTS=16 mh_pkg.SLOT_W=4
MH_REDUCE_mh_fft = mh_fft_pkg.N_PAIRS=2
MH_REDUCE_mh_demap = mh_pkg.QM_MAX=2
MH_REDUCE_mh_enc = mh_enc_pkg.CB_WORDS=16
# Routing memory grows with the core, which the macros of mh_rrec, mh_chest_store and mh_ingress
# fill, so they keep their memories shallower on a smaller kind. 128 words is the fewest that stays
# a macro in mh_rrec and in the sample rings of mh_ingress, and mh_chest_store keeps two rows of
# fakeram7_256x32 in every column.
MH_REDUCE_mh_rrec = mh_rrec_pkg.HALF_DEPTH=128
MH_REDUCE_mh_chest_store = mh_chest_pkg.STORE_DEPTH=512
# The ring pointers of mh_ingress keep their 13 bits, and the macro view drops the top four bits
# of the word address.
MH_REDUCE_mh_ingress = mh_ingress_pkg.RING_SAMPLES=256
# The inverse DFT is laid out without its stages and each stage alone, and every symbol buffer keeps
# its banks at 128 words, the fewest that stays a macro, on one fakeram7_128x64 in place of two
# fakeram7_2048x39. The word addresses keep their 11 bits and the macro view drops the top four.
MH_REDUCE_mh_idft = STAGES=0 mh_idft_pkg.IDFT_BANK_WORDS=128
MH_REDUCE_mh_idft_stage = mh_idft_pkg.IDFT_BANK_WORDS=128
# The encoder's QPP lookup is left out of mh_regs, because the decoder's lookup reads the same
# table through the same logic and keeps the path. With 129 entries the lookup still selects on
# all eight index bits.
MH_REDUCE_mh_regs = ENABLE_ENC=0 mh_pkg.N_K_SIZES=129 mh_pkg.N_SEEDS=4

# A sub-module laid out as its own design takes the parameters of its instance from
# MH_PARAMS_<module>, in the same form. STAGE picks the stage of mh_idft laid out alone.
MH_PARAMS_mh_idft_stage = $(if $(STAGE),STAGE=$(STAGE))
# The decoder's sub-modules are laid out with fewer lanes than the 16-engine build. Every memory
# keeps the depth of a 384-step segment and narrows with the lanes, and the sequencer keeps four
# lanes for its bank conflict check.
MH_PARAMS_mh_tdec_core = N_LANES=2 SEG_MAX=384 N_WIN_MAX=12 IN_DEPTH=96
MH_PARAMS_mh_tdec_hard = N_LANES=1 SEG_MAX=384
MH_PARAMS_mh_tdec_input = N_LANES=1 IN_DEPTH=96
MH_PARAMS_mh_tdec_setup = N_LANES=16
MH_PARAMS_mh_tdec_seq = N_LANES=4 SEG_MAX=384 N_WIN_MAX=12

MH_REDUCE = $(if $(filter 1,$(MH_REDUCED)),$(MH_REDUCE_$(UNIT)))
MH_REDUCE_DIR = $(WORK_HOME)/reduced
MH_REDUCE_CONSTS = $(foreach item,$(MH_REDUCE),$(if $(findstring .,$(item)),$(item)))
MH_REDUCE_PKGS = $(sort $(foreach item,$(MH_REDUCE_CONSTS),$(firstword $(subst ., ,$(item)))))
MH_TOP_PARAMS = $(MH_PARAMS_$(UNIT)) $(filter-out $(MH_REDUCE_CONSTS),$(MH_REDUCE))
export VERILOG_TOP_PARAMS = $(subst =, ,$(MH_TOP_PARAMS))
mh_reduce_name = $(firstword $(subst =, ,$(lastword $(subst ., ,$(1)))))
mh_reduce_value = $(lastword $(subst =, ,$(1)))
mh_reduce_line = localparam int $(call mh_reduce_name,$(1)) = $(call mh_reduce_value,$(1));
mh_reduce_sed = -e 's/^( *localparam int $(call mh_reduce_name,$(1)) = )[^;]+;$$/\1$(call mh_reduce_value,$(1));/'

# slang ignores -G for a parameter that the top module does not have, so every name is looked up
# in the module's file before elaboration
.PHONY: mh-top-params
yosys-dependencies: mh-top-params
mh-top-params:
	@test -z "$(strip $(MH_TOP_PARAMS))" || { file=$$(grep -lE '^module $(UNIT)( #[(]|$$)' $(MH_RTL)) && \
	  $(foreach item,$(MH_TOP_PARAMS),grep -Eq '^ *parameter .*\b$(call mh_reduce_name,$(item)) *=' $$file \
	  || { echo "$(UNIT) has no parameter $(call mh_reduce_name,$(item))"; exit 1; } &&) true; }

$(MH_REDUCE_DIR)/%.sv: $(MH_RTL) $(MH_ROOT)/syn/config.mk
	@mkdir -p $(@D)
	sed -E $(foreach item,$(filter $*.%,$(MH_REDUCE_CONSTS)),$(call mh_reduce_sed,$(item))) \
	  $(filter %/$*.sv,$(MH_RTL)) > $@.new
	test "$$(diff $(filter %/$*.sv,$(MH_RTL)) $@.new | grep -c '^>')" = $(words $(filter $*.%,$(MH_REDUCE_CONSTS)))
	$(foreach item,$(filter $*.%,$(MH_REDUCE_CONSTS)),grep -qx ' *$(call mh_reduce_line,$(item))' $@.new && ) \
	  mv $@.new $@
	@echo "reduced build: $@ replaces $(filter %/$*.sv,$(MH_RTL))"

# The glue of mh_bdm is synthesized with the units named in MH_BLACKBOXES as black boxes.
export SYNTH_BLACKBOXES = $(MH_BLACKBOXES)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The unit test of mh_rrec reads the parity-error output of its drain, a net that flattening would
# remove, so the drain keeps its own module in that unit's netlist.
export SYNTH_KEEP_MODULES = $(MH_KEEP_MODULES_$(UNIT)) $(if $(MH_PARTS),$(MH_PART_MODULES_$(UNIT)))
MH_KEEP_MODULES_mh_rrec = mh_rrec_drain$$mh_rrec.u_drain
# MH_PARTS=1 keeps the sub-modules that are laid out as designs of their own, so that their ports
# can be timed in the linked design
MH_PART_MODULES_mh_tdec = mh_tdec_input$$mh_tdec.u_input mh_tdec_setup$$mh_tdec.u_setup \
  mh_tdec_seq$$mh_tdec.u_seq mh_tdec_core$$mh_tdec.u_core mh_tdec_hard$$mh_tdec.u_hard
MH_PART_MODULES_mh_chest = mh_chest_store$$mh_chest.u_store mh_chest_est$$mh_chest.u_est \
  mh_chest_stream$$mh_chest.u_stream
MH_PART_MODULES_mh_idft = $(foreach stage,0 1 2 3 4 5,mh_idft_stage$$mh_idft.g_stage[$(stage)].u_stage)

# The age-matrix loops of mh_ctl unroll past the default slang limit of 4,000 iterations.
export SYNTH_SLANG_ARGS = --unroll-limit=100000 $(MH_SYNTH_ARGS)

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
# With the 2 um halo the clock tree step of the reduced mh_rrec could not legalize 25 buffers
# between its sixteen macros, so its macros keep 5 um apart.
export MACRO_PLACE_HALO = $(or $(MH_MACRO_HALO_$(UNIT)),2 2)
MH_MACRO_HALO_mh_rrec = 5 5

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
# mh_tdec_hard laid out alone has 4,377 pins, which need a die edge of 105 um, so it is placed at 17%.
MH_UTILIZATION = $(or $(MH_UTILIZATION_$(UNIT)),40)
MH_UTILIZATION_mh_bus = 12
MH_UTILIZATION_mh_harq = 35
MH_UTILIZATION_mh_tdec_hard = 17
export CORE_UTILIZATION ?= $(MH_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY_LB_ADDON = 0.20
export SKIP_LAST_GASP = 1
# Hold is repaired with a margin, because routing can take back what the repair at clock tree
# synthesis left at the fast corner, on paths from a flip-flop into a macro's data input. At 25 ps
# the routes of stage 2 of mh_idft and of the reduced mh_enc ended 2.3 and 23.1 ps short at BC
# on such paths, so both take 50.
export HOLD_SLACK_MARGIN = $(or $(MH_HOLD_MARGIN_$(UNIT)$(if $(STAGE),_$(STAGE))),25)
MH_HOLD_MARGIN_mh_idft_stage_2 = 50
MH_HOLD_MARGIN_mh_enc = 50
