LAYPNR  ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck

# layout of the 4-chain builds: the units as blocks, listed smallest first, then the glue parts
PNR_CHAINS   ?= 4
PNR_VARIANTS ?= obs1 obs2
PNR_UNITS    ?= gd_obs gd_cap gd_regs gd_cfr_shape gd_guard gd_bank gd_lutb gd_dma gd_act gd_cfr gd_temp \
	gd_solve_arb gd_solve_coef gd_solve_update gd_solve_store gd_solve_prep gd_solve_lane \
	gd_solve_basis gd_solve_chol gd_align
PNR_STEPS    ?= synth layout abstract equiv
PNR_CORES    ?= 4
PNR_WORK     ?= $(BUILD)/pnr
PNR_UNIT     ?= gd_cap
PNR_VARIANT  ?= obs1
EQUIV_SECONDS ?= 1800
# 1 keeps the stage checkpoints of every unit that passed, for debugging
PNR_KEEP_CHECKPOINTS ?= 0

# gd_obs serves its share of the chains in the 2-receiver build
PNR_PARAMS_obs2_gd_obs = COUNT=$(shell echo $$(($(PNR_CHAINS) / 2)))
PNR_PARAMS_obs2_gd_solve_arb = NUM_OBS=2 INDEX_W=1

# The two-input build lays out again only the units whose RTL differs between the builds, and
# its glue parts take every other block from the one-input build. Its two switches differ in
# BASE, and a block's instances lose their parameters, so gd_obs is flattened into gd_top there.
PNR_BASE_VARIANT = obs1
PNR_UNITS_obs2   = gd_regs gd_guard gd_dma gd_temp gd_solve_arb
PNR_FLAT_obs2    = gd_obs

# Glue parts in order: gd_solve over the solver blocks, with the glue of gd_solve_lanes
# flattened into it and one lane layout placed 128 times, then gd_top over the other units and
# the abstract of gd_solve.
PNR_GLUE_UNITS ?= gd_solve gd_top
PNR_BLOCKS_gd_solve = gd_solve_arb gd_solve_basis gd_solve_store gd_solve_prep gd_solve_chol \
	gd_solve_update gd_solve_coef gd_solve_lane
# gd_solve's abstract keeps only its M8 supply stripes, which the grid of gd_top reaches
PNR_SUPPLY_PIN_LAYER_gd_solve = M8

PNR_BLOCKS_gd_top = gd_cfr gd_act gd_bank gd_obs gd_cap gd_align gd_regs gd_guard gd_dma \
	gd_lutb gd_temp gd_solve

# $(call pnr_unit,WORK,UNIT,VARIANT): the steps of one unit, one status line each
pnr_unit = NUM_CHAINS=$(PNR_CHAINS) CORES=$(PNR_CORES) FLOW_HOME=$(FLOW_HOME) \
	GATESYN=$(GATESYN) LAYPNR=$(LAYPNR) EQCHECK=$(EQCHECK) EQUIV_SECONDS=$(EQUIV_SECONDS) \
	KEEP_CHECKPOINTS=$(PNR_KEEP_CHECKPOINTS) \
	SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	PARAMS='$(PNR_PARAMS_$(3)_$(2))' BLOCKS='$(call pnr_blocks,$(2),$(3))' \
	SUPPLY_PIN_LAYER='$(PNR_SUPPLY_PIN_LAYER_$(2))' \
	SHARED_BLOCKS='$(call pnr_shared,$(2),$(3))' BASE_VARIANT=$(PNR_BASE_VARIANT) \
	tools/pnr_unit.sh $(1)/$(3) $(2) rtl/gd_top_$(3).f $(PNR_STEPS)

# $(call pnr_blocks,UNIT,VARIANT): the blocks of a glue part in one build
pnr_blocks = $(filter-out $(PNR_FLAT_$(2)),$(PNR_BLOCKS_$(1)))

# $(call pnr_shared,UNIT,VARIANT): the blocks of a glue part that come from the base build
pnr_shared = $(if $(PNR_UNITS_$(2)),$(filter-out $(PNR_UNITS_$(2)) $(PNR_GLUE_UNITS), \
	$(call pnr_blocks,$(1),$(2))))

# $(call pnr_report,WORK): figures of every unit laid out under WORK, the folders found by
# the shell when the recipe runs
pnr_report = $(PYTHON) syn/layout_report.py $(foreach v,$(PNR_VARIANTS),$(1)/$(v)/*/flow)

# $(call pnr_units,VARIANT): every unit that make pnr lays out in one build
pnr_units = $(or $(PNR_UNITS_$(1)),$(PNR_UNITS)) $(PNR_GLUE_UNITS)

# $(call pnr_expected,WORK): figures of every unit that make pnr lays out, so that a unit
# with no folder is reported as unreadable
pnr_expected = $(PYTHON) syn/layout_report.py \
	$(foreach v,$(PNR_VARIANTS),$(patsubst %,$(1)/$(v)/%/flow,$(call pnr_units,$(v))))

# units at once, each with PNR_CORES threads
PNR_JOBS ?= $(shell jobs=$$(($$(nproc) / $(PNR_CORES))); echo $$((jobs > 1 ? jobs : 1)))

# blocks that take longest, started first
PNR_LONGEST ?= gd_align gd_solve_chol gd_cfr

# $(call pnr_all,WORK): every unit of every variant, independent units side by side, then
# the figures; fails if any step or any figure failed. The leading + makes make -n print the
# commands of the graph instead of this line alone.
pnr_all = +$(MAKE) --no-print-directory -j$(PNR_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	pnr-all PNR_WORK=$(1)

# graph of make pnr
ifneq ($(filter pnr-all,$(MAKECMDGOALS)),)

PNR_STATUS = $(PNR_WORK)/status

pnr_reverse = $(if $(1),$(call pnr_reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

# $(call pnr_longest_first,UNITS): PNR_LONGEST, then the rest largest first
pnr_longest_first = $(foreach unit,$(PNR_LONGEST) \
	$(call pnr_reverse,$(filter-out $(PNR_LONGEST),$(1))),$(filter $(unit),$(1)))

# Make starts the units in this order as job slots free up. A glue part is taken up once
# its blocks are done, on the next pass over the list.
pnr_order = $(foreach v,$(PNR_VARIANTS), \
	  $(addprefix $(v)/,$(call pnr_longest_first,$(or $(PNR_UNITS_$(v)),$(PNR_UNITS))))) \
	$(foreach unit,$(PNR_GLUE_UNITS),$(foreach v,$(PNR_VARIANTS),$(v)/$(unit)))

# $(call pnr_after,UNIT,VARIANT): the units laid out in this run whose abstracts UNIT places;
# shared blocks of the base build count only when that build is laid out too
pnr_after = $(addprefix $(2)/,$(filter $(call pnr_units,$(2)), \
	  $(filter-out $(call pnr_shared,$(1),$(2)),$(call pnr_blocks,$(1),$(2))))) \
	$(if $(filter $(PNR_BASE_VARIANT),$(PNR_VARIANTS)),$(addprefix $(PNR_BASE_VARIANT)/, \
	  $(filter $(call pnr_units,$(PNR_BASE_VARIANT)),$(call pnr_shared,$(1),$(2)))))

# A unit that fails still writes its status file, so that the parts above it are attempted
# and fail on their own. MAKEFLAGS is cleared to keep the flow's own make out of the job
# slots of this one.
define pnr_unit_rule
$(PNR_STATUS)/$(1)/$(2): $(addprefix $(PNR_STATUS)/,$(call pnr_after,$(2),$(1)))
	@mkdir -p $$(@D)
	@if MAKEFLAGS= $$(call pnr_unit,$(PNR_WORK),$(2),$(1)); \
	then echo ok > $$@; else echo failed > $$@; fi
endef

$(foreach v,$(PNR_VARIANTS),$(foreach unit,$(call pnr_units,$(v)), \
	$(eval $(call pnr_unit_rule,$(v),$(unit)))))

.PHONY: pnr-all $(pnr_order:%=$(PNR_STATUS)/%)

pnr-all: $(pnr_order:%=$(PNR_STATUS)/%)
	@failed=; \
	for unit in $(pnr_order); do \
	  [ "$$(cat $(PNR_STATUS)/$$unit 2>/dev/null)" = ok ] || failed="$$failed $$unit"; \
	done; \
	$(call pnr_expected,$(PNR_WORK)) || failed="$$failed figures"; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi

endif

# gate-level runs of a netlist of gd_top (make synth NUM_CHAINS=4 writes the default one)
GATE_NETLIST ?= $(BUILD)/synth/gd_top_obs1.v
GATE_TEST    ?= bypass_datapath
GATE_SEED    ?= 1

# $(call gate_run,LOG,ARGS): one run, which passes if it exits 0 and prints PASS last
gate_run = { tools/gate_sim.sh $(2) > $(1) 2>&1 && tail -n 1 $(1) | grep -qx PASS \
	  && echo "gate: $(basename $(notdir $(1))) passed"; } \
	|| { tail -n 20 $(1); echo "gate: $(basename $(notdir $(1))) failed"; false; }

# $(call gate_sim,WORK): the reset check from unknown values and one top-level test
gate_sim = mkdir -p $(1) && failed=; \
	$(call gate_run,$(1)/reset.log,$(1)/reset $(GATE_NETLIST) tools/gate_reset_tb.sv \
	  gate_reset_tb $(GATE_SEED)) || failed=1; \
	$(call gate_run,$(1)/$(GATE_TEST).log,$(1)/$(GATE_TEST) $(GATE_NETLIST) dv/tb/tb.f tb_top \
	  $(GATE_SEED) +TEST=$(GATE_TEST)) || failed=1; \
	[ -z "$$failed" ]
