VERILATOR ?= verilator
SLANG     ?= slang
GATESYN   ?= gatesyn
POPPY     ?= poppy

LINT_WAIVERS := rtl/lint_waivers.vlt
MACRO_MODELS := $(sort $(wildcard rtl/sim/*.v))
MACRO_NAMES  := $(basename $(notdir $(filter rtl/sim/fake%,$(MACRO_MODELS))))

# $(call lint_verilator,FILELIST)
lint_verilator = $(VERILATOR) --lint-only -Wall --quiet --top-module gd_top \
	+define+GD_NUM_CHAINS=$(NUM_CHAINS) $(LINT_WAIVERS) -f $(1) -f rtl/sim/models.f

# $(call lint_slang,FILELIST)
lint_slang = $(SLANG) --quiet -Werror --top gd_top \
	+define+GD_NUM_CHAINS=$(NUM_CHAINS) -f $(1) -f rtl/sim/models.f

# $(call elab_check,FILELIST): macros are black boxes, their models are read but not judged
elab_check = GATESYN=$(GATESYN) tools/elab_check.sh $(1) $(NUM_CHAINS)

# one simulation: tools/sim_run.sh FILELIST TOP SEED [ARGS...]
SIM_RUN := tools/sim_run.sh

TOOL_VERSIONS = \
	$(POPPY) --version; \
	$(GATESYN) --version; \
	laypnr --version; \
	eqcheck --version; \
	$(VERILATOR) --version; \
	$(SLANG) --version; \
	verible-verilog-format --version | head -2; \
	$(SBY) --version; \
	$(YOSYS) -V

FLOW_HOME ?= /opt/orfs/flow

# synthesis at the slow corner, RVT cells, macros from their Liberty files (last, the first sets the units)
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
	$(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# the chain units are built once for all chains; a flat build of 64 chains needs more
# than the 24 GiB of the build machines
SYNTH_KEEP ?= gd_cfr gd_act gd_bank

# Above SYNTH_MODEL_ABOVE chains the design passes 4 million cells, where gatesyn leaves the
# paths across kept borders untimed. The kept units are then built alone and gd_top is
# timed with a Liberty model of each (synth_flow.sh).
SYNTH_MODEL_ABOVE ?= 8
SYNTH_MODELS := $(shell [ $(NUM_CHAINS) -gt $(SYNTH_MODEL_ABOVE) ] && echo $(SYNTH_KEEP))

# $(call synth_run,FILELIST,OUT_PREFIX): netlist and reports in OUT_PREFIX.*, log on standard error
ifeq ($(SYNTH_MODELS),)
synth_run = $(GATESYN) tools/synth.tcl -top gd_top -f $(1) -out $(2) -sdc syn/gd_top.sdc \
	-threads $(JOBS) -define GD_NUM_CHAINS=$(NUM_CHAINS) $(foreach l,$(SYNTH_LIBS),-lib $(l)) \
	$(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') $(foreach m,$(SYNTH_KEEP),-keep $(m))
else
synth_run = GATESYN=$(GATESYN) LAYPNR=$(LAYPNR) NUM_CHAINS=$(NUM_CHAINS) JOBS=$(JOBS) \
	SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' \
	tools/synth_flow.sh $(1) $(2) $(SYNTH_MODELS)
endif

# $(call synth_summary,OUT_PREFIX,SECONDS): cells, area, macros, slack and the latest path
synth_summary = $(PYTHON) tools/synth_summary.py $(1) --seconds $(2) \
	$(foreach m,$(MACRO_NAMES),--macro $(m)) $(foreach m,$(SYNTH_MODELS),--part $(m))

# formal proofs, run from the top of the repository because sby takes the [files] paths from there
SBY   ?= sby
YOSYS ?= yosys

# $(call formal_run,SBY_FILE,WORK_DIR): exit status 0 only for the result the file expects
formal_run = TMPDIR=/tmp $(SBY) -f -d $(2) $(1)

# $(call formal_status,LOG): engine result and exit status as sby reports them last
formal_status = sed -n 's/.*DONE (\(.*\))$$/\1/p' $(1) | tail -1

# coverage builds and runs in Verilator, with the words in braces filled in by dv/coverage.py
VERILATOR_COVERAGE ?= verilator_coverage
COVER_CONFIG := dv/coverage.vlt

# OPT_FAST is -O1 because -Os spent over ten times as long on the top-level builds
COVER_BUILD = $(VERILATOR) --binary --timing --assert --coverage-line --coverage-user \
	--x-initial unique --timescale 1ns/1ps -j {jobs} -MAKEFLAGS OPT_FAST=-O1 --Mdir {dir} -o sim \
	--top-module {top} $(COVER_CONFIG) {args}

# Unit testbenches run for seconds, so their builds skip optimization, the Verilator runtime
# included. The regs_n4 build took 33 to 37 CPU seconds instead of 90, and its two runs 0.3 s each
# instead of 0.1, with the same coverage counts.
COVER_UNIT_BUILD = $(subst OPT_FAST=-O1,"OPT_FAST=-O0 OPT_GLOBAL=-O0",$(COVER_BUILD))

# the error limit lets a run go on to the report of its own checks, as in the simulator
COVER_RUN = {dir}/sim +verilator+seed+{seed} +verilator+error+limit+100 +verilator+quiet \
	+verilator+coverage+file+{data}
COVER_RANDOM_START = +verilator+rand+reset+2
COVER_MERGE = $(VERILATOR_COVERAGE) --write {out} {inputs}
COVER_ANNOTATE = $(VERILATOR_COVERAGE) --annotate {dir} {data}

# the 64-chain loop in Verilator, one threaded build per file list
LOOP_THREADS ?= 2
LOOP_WORK    := $(BUILD)/verilator

# $(call loop_build,FILELIST,DIR): the command line goes first in DIR.log, which the run checks
loop_build = cmd='$(VERILATOR) --binary --timing --assert --x-initial unique --timescale 1ns/1ps \
	--threads $(LOOP_THREADS) -j $(JOBS) -MAKEFLAGS OPT_FAST=-O2 --Mdir $(2) -o sim \
	--top-module gd_plant_tb $(COVER_CONFIG) -f $(1)'; echo "$$cmd" > $(2).log; \
	TMPDIR=/tmp $$cmd >> $(2).log 2>&1 || { tail -20 $(2).log; exit 1; }

ifeq ($(SIM),verilator)
LOOP_RUN := tools/verilator_run.sh
export VERILATOR_WORK := $(LOOP_WORK)
else
LOOP_RUN := $(SIM_RUN)
endif
