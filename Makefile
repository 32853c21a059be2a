NUM_CHAINS ?= 64
BUILD      ?= build
JOBS       ?= $(shell nproc)
TESTS      ?=
PYTHON     ?= python3

TOP_FILELISTS ?= rtl/gd_top_obs1.f rtl/gd_top_obs2.f

include tools/flow.mk

.PHONY: help lint elab test synth versions

help:
	@echo "make lint      Verilator -Wall and slang on each shipped build ($(TOP_FILELISTS))"
	@echo "make elab      synthesis lint of both builds: no latch, loop, undriven or multiply driven net"
	@echo "make test      every test in dv/tests.list, logs in $(BUILD)/tests"
	@echo "make synth     synthesis of both builds at the slow corner, netlists in $(BUILD)/synth"
	@echo "make versions  versions of the tools"
	@echo "Variables: NUM_CHAINS=$(NUM_CHAINS) (lint, elab, synth), BUILD=$(BUILD), JOBS=$(JOBS),"
	@echo "           TESTS=name,name (run only these tests)"

lint:
	@set -e; for list in $(TOP_FILELISTS); do \
	  echo "lint: $$list, NUM_CHAINS=$(NUM_CHAINS)"; \
	  $(call lint_verilator,$$list); \
	  $(call lint_slang,$$list); \
	done

elab:
	@set -e; for list in $(TOP_FILELISTS); do \
	  echo "elab: $$list, NUM_CHAINS=$(NUM_CHAINS)"; \
	  $(call elab_check,$$list); \
	done

test:
	$(PYTHON) dv/run_tests.py --list dv/tests.list --known-failing dv/known_failing.list \
	  --out $(BUILD)/tests --jobs $(JOBS) --sim $(SIM_RUN) $(if $(TESTS),--only $(TESTS))

synth:
	@mkdir -p $(BUILD)/synth
	@set -e; for list in $(TOP_FILELISTS); do \
	  name=$$(basename $$list .f); \
	  echo "synth: $$list, NUM_CHAINS=$(NUM_CHAINS), log in $(BUILD)/synth/$$name.log"; \
	  $(call synth_run,$$list,$(BUILD)/synth/$$name) > $(BUILD)/synth/$$name.log 2>&1 \
	    || { tail -20 $(BUILD)/synth/$$name.log; exit 1; }; \
	  $(call synth_summary,$(BUILD)/synth/$$name.log); \
	done

versions:
	@$(TOOL_VERSIONS)
