# Halloysite-MMS receive block
#
# CI runs `make lint test elab`. Test fragments are included below and follow
# one convention:
#   - A fragment appends each test target to TESTS (TESTS += test-crc). The
#     target exits non-zero when its test fails.
#   - `make test` runs every target in TESTS in a sub-make of its own and writes
#     build/results/<target>.result, whose first word is PASS or FAIL, with the
#     output in build/results/<target>.log. A target may write further .result
#     files of its own (one per measured figure, say), and every one counts.
#   - A failing test that is a listed known issue goes into KNOWN_FAIL as well.
#     It is reported but does not fail `make test`.
#   - A file that several test targets build goes into TEST_PREREQS, so that it
#     is built once before the tests start in parallel.

SHELL := /bin/bash

# make test nests three deep; anything deeper is a recipe calling make without a goal
ifneq ($(filter-out 0 1 2 3 4 5,$(MAKELEVEL)),)
$(error make nested $(MAKELEVEL) levels deep, a recipe is calling make without a goal)
endif

include tools/tools.mk

# Shipped blocks, each with its file list rtl/<top>.f
RTL_TOPS := mms_rx mms_tx mms_frer

# The PDK's macros and our simulation models of them. The file lists ship
# without the models, so lint reads them as library files and the synthesis
# lint keeps the macros as black boxes. Blocks without macros lint as before.
MACROS := fakeregfile_128x64
MACRO_MODELS := dv/models/fakeregfile_128x64.v

RESULTS := build/results
TEST_TIMEOUT ?= 1500

TESTS :=
KNOWN_FAIL :=
TEST_PREREQS :=
CLEAN_DIRS := $(RESULTS) build/elab

.DEFAULT_GOAL := all

-include dv/unit/crc/rules.mk dv/unit/asm/rules.mk dv/tb/rules.mk dv/murphi/rules.mk syn/rules.mk syn/pnr/rules.mk dv/mutants/rules.mk dv/coverage/rules.mk dv/formal/rules.mk
-include dv/tx/rules.mk dv/tx/gate.mk dv/tx/loopback/rules.mk
-include dv/frer/rules.mk dv/frer/directed.mk dv/frer/registers.mk dv/frer/edges.mk dv/frer/counters.mk dv/frer/coverage.mk dv/frer/review.mk dv/frer/loopback/rules.mk

.PHONY: all lint test elab clean

all: lint test elab

# Lint of the shipped builds
lint:
	@for top in $(RTL_TOPS); do \
	  verilator --lint-only -Wall -f rtl/$$top.f $(addprefix -v ,$(MACRO_MODELS)) --top-module $$top || exit 1; \
	  slang -f rtl/$$top.f $(addprefix -v ,$(MACRO_MODELS)) --top $$top -Wextra -Werror || exit 1; \
	done

# Synthesis lint: no latch, combinational loop, undriven or multiply driven net
elab:
	@mkdir -p build/elab
	@status=0; for top in $(RTL_TOPS); do \
	  if $(call syn_lint,rtl/$$top.f,$$top,$(MACRO_MODELS),$(MACROS)) > build/elab/$$top.log 2>&1; then \
	    cat build/elab/$$top.log; echo "elab: $$top passed"; \
	  else \
	    cat build/elab/$$top.log; echo "elab: $$top FAILED"; status=1; \
	  fi; \
	done; exit $$status

# Tests and their summary
test:
	@rm -rf $(RESULTS) && mkdir -p $(RESULTS)
	@if [ -n "$(strip $(TEST_PREREQS))" ]; then \
	  $(MAKE) --no-print-directory $(TEST_PREREQS) || echo "test: a shared prerequisite failed to build"; \
	fi
	@$(MAKE) --no-print-directory -k $(addprefix run-,$(TESTS)) || true
	@passed=0; failed=0; \
	for name in $(TESTS); do \
	  [ -f $(RESULTS)/$$name.result ] || { echo "$$name: no result"; failed=$$((failed + 1)); }; \
	done; \
	for file in $(RESULTS)/*.result; do \
	  [ -f "$$file" ] || continue; \
	  name=$$(basename "$$file" .result); \
	  word=$$(head -n 1 "$$file" | awk '{print $$1}'); \
	  case "$$word" in \
	    PASS) passed=$$((passed + 1)) ;; \
	    FAIL) if [[ " $(KNOWN_FAIL) " == *" $$name "* ]]; then \
	            echo "$$name: FAIL, a listed known issue, not counted"; \
	          else \
	            echo "$$name: FAIL"; failed=$$((failed + 1)); \
	          fi ;; \
	    *) echo "$$name: result not PASS or FAIL"; failed=$$((failed + 1)) ;; \
	  esac; \
	done; \
	if [ $$((passed + failed)) -eq 0 ]; then echo "no test ran"; failed=1; fi; \
	echo "test: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# One test target with its result file; a time-out is a failure
$(addprefix run-,$(TESTS)): run-%:
	@mkdir -p $(RESULTS)
	@status=0; timeout $(TEST_TIMEOUT) $(MAKE) --no-print-directory $* > $(RESULTS)/$*.log 2>&1 || status=$$?; \
	if [ $$status -eq 0 ]; then \
	  echo PASS > $(RESULTS)/$*.result; echo "$*: PASS"; \
	elif [ $$status -eq 124 ]; then \
	  echo "FAIL timed out after $(TEST_TIMEOUT) s" > $(RESULTS)/$*.result; \
	  echo "$*: FAIL, timed out after $(TEST_TIMEOUT) s"; exit 1; \
	else \
	  echo FAIL > $(RESULTS)/$*.result; echo "$*: FAIL, last lines of $(RESULTS)/$*.log:"; \
	  tail -n 20 $(RESULTS)/$*.log; exit 1; \
	fi

clean:
	rm -rf $(CLEAN_DIRS)
