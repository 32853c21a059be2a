NUM_CHAINS ?= 64
BUILD      ?= build
JOBS       ?= $(shell nproc)
TESTS      ?=
PYTHON     ?= /usr/bin/python3
COVERAGE_MIN ?= 90
SIM        ?=

TOP_FILELISTS ?= rtl/gd_top_obs1.f rtl/gd_top_obs2.f

include tools/flow.mk
include tools/pnr.mk

.PHONY: FORCE help lint elab test coverage synth formal mutants loop64 loop-seeds pnr pnr-unit \
	pnr-report gate-sim versions

help:
	@echo "make lint      Verilator -Wall and slang on each shipped build ($(TOP_FILELISTS))"
	@echo "make elab      synthesis lint of both builds: no latch, loop, undriven or multiply driven net"
	@echo "make test      every test in dv/tests.list, logs in $(BUILD)/tests"
	@echo "make coverage  line and branch coverage of rtl/ over dv/tests.list in Verilator, first seed"
	@echo "               of each test, fails below $(COVERAGE_MIN) % or on a corner-case cover point"
	@echo "               with no hit, report with the cover groups in $(BUILD)/coverage/report.txt"
	@echo "make synth     synthesis of both builds at the slow corner, netlists in $(BUILD)/synth"
	@echo "make formal    every proof of dv/formal at 4 chains, work folders in $(BUILD)/formal"
	@echo "make mutants   every row of dv/mutants.tsv against its unit test, then the proofs of the"
	@echo "               survivors in dv/mutants/equivalent.list; fails on a survivor neither proved"
	@echo "               nor waived in dv/mutants_waived.list, work folders in $(BUILD)/mutants"
	@echo "make loop-seeds  the loop tests on eight seeds and the worst chain of each, outside CI,"
	@echo "               logs in $(BUILD)/loop_seeds"
	@echo "make pnr       layout at 4 chains: each unit as a block (the two-input build only those that"
	@echo "               differ), then the glue parts of each build over their abstracts, equivalence"
	@echo "               of each routed netlist with its RTL, then the figures; outside CI, work in"
	@echo "               $(PNR_WORK), PNR_JOBS=$(PNR_JOBS) units at once of PNR_CORES=$(PNR_CORES) cores each"
	@echo "make pnr-unit  one unit: PNR_UNIT=gd_regs PNR_VARIANT=obs1 [PNR_STEPS=synth layout equiv]"
	@echo "make pnr-report  figures of the units laid out so far"
	@echo "make gate-sim  reset check from X and one top-level test on the 4-chain netlist of make synth"
	@echo "make loop64    closed loop and revisit at 64 chains on the plant models, hours per test,"
	@echo "               outside CI, logs in $(BUILD)/loop64; SIM=verilator runs them on a threaded"
	@echo "               Verilator build of each file list in $(LOOP_WORK), made once (delete it"
	@echo "               after a source change)"
	@echo "make versions  versions of the tools"
	@echo "Variables: NUM_CHAINS=$(NUM_CHAINS) (lint, elab, synth), BUILD=$(BUILD), JOBS=$(JOBS),"
	@echo "           TESTS=name,name (run only these tests), COVERAGE_MIN=$(COVERAGE_MIN)"

# lint, elaboration and proofs are one target each, so that make -j runs them side by side
TOP_NAMES := $(basename $(notdir $(TOP_FILELISTS)))
top_list = $(filter %/$(1).f,$(TOP_FILELISTS))

lint: $(TOP_NAMES:%=lint-verilator-%) $(TOP_NAMES:%=lint-slang-%)

lint-verilator-%: FORCE
	@echo "lint: Verilator, $(call top_list,$*), NUM_CHAINS=$(NUM_CHAINS)"
	@$(call lint_verilator,$(call top_list,$*))

lint-slang-%: FORCE
	@echo "lint: slang, $(call top_list,$*), NUM_CHAINS=$(NUM_CHAINS)"
	@$(call lint_slang,$(call top_list,$*))

elab: $(TOP_NAMES:%=elab-%)

elab-%: FORCE
	@echo "elab: $(call top_list,$*), NUM_CHAINS=$(NUM_CHAINS)"
	@$(call elab_check,$(call top_list,$*))

FORCE:

test:
	$(PYTHON) dv/run_tests.py --list dv/tests.list --known-failing dv/known_failing.list \
	  --out $(BUILD)/tests --hint dv/test_seconds.txt --jobs $(JOBS) --sim $(SIM_RUN) \
	  $(if $(TESTS),--only $(TESTS))

coverage:
	$(PYTHON) dv/coverage.py --list dv/tests.list --known-failing dv/known_failing.list \
	  --exclusions dv/coverage_exclusions.txt --out $(BUILD)/coverage --jobs $(JOBS) \
	  --hint dv/test_seconds.txt --min $(COVERAGE_MIN) $(if $(TESTS),--only $(TESTS)) \
	  --build '$(COVER_BUILD)' --unit-build '$(COVER_UNIT_BUILD)' --run '$(COVER_RUN)' \
	  --random-start '$(COVER_RANDOM_START)' \
	  --merge '$(COVER_MERGE)' --annotate '$(COVER_ANNOTATE)'

synth:
	@mkdir -p $(BUILD)/synth
	@set -e; for list in $(TOP_FILELISTS); do \
	  name=$$(basename $$list .f); \
	  echo "synth: $$list, NUM_CHAINS=$(NUM_CHAINS), log in $(BUILD)/synth/$$name.log"; \
	  start=$$(date +%s); \
	  $(call synth_run,$$list,$(BUILD)/synth/$$name) > $(BUILD)/synth/$$name.log 2>&1 \
	    || { tail -20 $(BUILD)/synth/$$name.log; exit 1; }; \
	  $(call synth_summary,$(BUILD)/synth/$$name,$$(($$(date +%s) - start))); \
	done

FORMAL_PROOFS := $(sort $(basename $(notdir $(wildcard dv/formal/*.sby))))

# every proof runs and writes its line, then the target fails if any result was not the
# expected one
formal: $(FORMAL_PROOFS:%=$(BUILD)/formal/%.result)
	@test -n "$(FORMAL_PROOFS)" || { echo "formal: no proof in dv/formal"; exit 1; }
	@cat $^
	@failed=$$(awk '$$2 != "ok" {printf " %s", $$1}' $^); \
	if [ -n "$$failed" ]; then echo "formal: failed or undecided:$$failed"; exit 1; fi

$(BUILD)/formal/%.result: FORCE
	@mkdir -p $(@D)
	@start=$$(date +%s); \
	if $(call formal_run,dv/formal/$*.sby,$(BUILD)/formal/$*) > $(BUILD)/formal/$*.log 2>&1; \
	then verdict=ok; else verdict=FAILED; fi; \
	printf '%-26s %-7s %5d s  %s\n' $* $$verdict $$(($$(date +%s) - start)) \
	  "$$($(call formal_status,$(BUILD)/formal/$*.log))" > $@

mutants:
	$(PYTHON) scripts/mutants.py run --out $(BUILD)/mutants --jobs $(JOBS) \
	  $(if $(TESTS),--tests $(TESTS))

LOOP64_LIST := dv/tests/loop_n64.list

# file lists of the loop64 tests that TESTS selects
LOOP64_FILELISTS := $(sort $(shell sed 's/\#.*//' $(LOOP64_LIST) | \
	awk -v only=',$(TESTS),' 'NF && (only == ",," || index(only, "," $$1 ",")) {print $$2}'))

loop64: $(if $(filter verilator,$(SIM)),$(foreach list,$(LOOP64_FILELISTS),$(LOOP_WORK)/$(basename $(notdir $(list)))/sim))
	$(PYTHON) dv/run_tests.py --list $(LOOP64_LIST) --known-failing dv/known_failing.list \
	  --out $(BUILD)/loop64$(if $(filter verilator,$(SIM)),_verilator) --jobs $(JOBS) --timeout 86400 --sim $(LOOP_RUN) $(if $(TESTS),--only $(TESTS))

$(LOOP_WORK)/%/sim: dv/tests/%.f
	@mkdir -p $(LOOP_WORK)
	@echo "verilator build of $<, log in $(@D).log"
	@$(call loop_build,$<,$(@D))

# every seed runs to the end, the summary follows, and the target fails if any seed did
loop-seeds:
	@status=0; $(PYTHON) dv/run_tests.py --list dv/tests/loop_seeds.list --out $(BUILD)/loop_seeds \
	  --jobs $(JOBS) --sim $(SIM_RUN) $(if $(TESTS),--only $(TESTS)) || status=$$?; \
	$(PYTHON) dv/py/loop_seeds.py $(BUILD)/loop_seeds; exit $$status

pnr:
	@mkdir -p $(PNR_WORK)
	@$(call pnr_all,$(PNR_WORK))

pnr-unit:
	@$(call pnr_unit,$(PNR_WORK),$(PNR_UNIT),$(PNR_VARIANT))

pnr-report:
	@$(call pnr_report,$(PNR_WORK))

gate-sim:
	@$(call gate_sim,$(BUILD)/gate)

versions:
	@$(TOOL_VERSIONS)
