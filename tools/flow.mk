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
elab_check = $(GATESYN) lint --top gd_top --rules chip --no-latches \
	$(foreach m,$(MACRO_MODELS),--ours $(m)) $(foreach m,$(MACRO_NAMES),--blackbox $(m)) \
	+define+GD_NUM_CHAINS=$(NUM_CHAINS) -f $(1)

# one simulation: tools/sim_run.sh FILELIST TOP SEED [ARGS...]
SIM_RUN := tools/sim_run.sh

TOOL_VERSIONS = \
	$(POPPY) --version; \
	$(GATESYN) --version; \
	laypnr --version; \
	eqcheck --version; \
	$(VERILATOR) --version; \
	$(SLANG) --version; \
	verible-verilog-format --version | head -2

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

# $(call synth_run,FILELIST,OUT_PREFIX)
synth_run = $(GATESYN) --top gd_top $(foreach l,$(SYNTH_LIBS),--lib $(l)) \
	$(foreach p,$(SYNTH_DONT_USE),--dont-use '$(p)') --sdc syn/gd_top.sdc --same-polarity \
	--threads $(JOBS) +define+GD_NUM_CHAINS=$(NUM_CHAINS) -f $(1) \
	-o $(2).v --stat $(2).stat

# $(call synth_summary,LOG): cell count, area and slack
synth_summary = grep -E 'FLOW-040' $(1) || true
