SHELL := /bin/bash
NPROC ?= $(shell nproc)
BUILD ?= $(CURDIR)/build
SYNTH_TOP ?= slv_top
SYNTH_DIR ?= $(BUILD)/synth
export SLV_BUILD_DIR := $(BUILD)
export CCACHE_DIR ?= $(BUILD)/ccache

include tools/tools.mk

VERILATOR_LINT = verilator --lint-only -Wall -Wno-MULTITOP --top-module slv_top -Irtl/include
SLANG_LINT = slang --top slv_top -Irtl/include --error-limit=50

.PHONY: all ci lint test test-unit test-top elab mutants synth synth-unit formal clean tools-version order-study \
  irc-study irc-accuracy-study prior-study

all: lint test elab

# coverage comes last, so a miss of its limits leaves every other result in the log
ci: lint test-coverage elab formal mutants coverage

lint:
	$(VERILATOR_LINT) rtl/lint/verilator.vlt -F rtl/slv_top.f -F rtl/slv_macros.f
	$(SLANG_LINT) -F rtl/slv_sim.f

# one test at a time per worker, so that the order set in dv/conftest.py holds
PYTEST = cd dv && python3 -m pytest -n $(NPROC) --dist load --maxschedchunk 1 -q -rxXs --durations 20

test:
	$(PYTEST) tests/unit tests/top

test-unit:
	$(PYTEST) tests/unit

test-top:
	$(PYTEST) tests/top

COVERAGE_DIR = $(BUILD)/coverage

.PHONY: test-coverage coverage

test-coverage:
	rm -rf $(COVERAGE_DIR)
	SLV_COVERAGE=1 $(MAKE) --no-print-directory test

coverage:
	python3 dv/coverage/report.py --data $(COVERAGE_DIR)

elab:
	$(ELAB_CMD)

# detection order study on its ten-times sample, float real SQRD (c5), the real QR model (c12) and the
# bit-exact lane at every SNR. It runs for about 11 minutes on three processes, so ci leaves it out
order-study:
	python3 dv/model/ordering_study.py --large --options c5,c12,lane --processes 3

# fixed-point study of the covariance unit, the figures of its chapter
irc-study:
	python3 dv/model/irc_study.py

# the misses of the interference rejection accuracy test on ten times its sample, bit-exact lane on fixed-point
# and on float whitening against the float searches. It runs for 6 to 11 minutes on three processes, so ci
# leaves it out
irc-accuracy-study:
	python3 dv/model/irc_accuracy_study.py --processes 3

# fixed-point study of the a priori input, the figures of its chapter. It runs for
# about 8 minutes on three processes, so ci leaves it out
prior-study:
	python3 dv/model/prior_study.py --processes 3

mutants:
	python3 dv/mutants/run_mutants.py --table dv/mutants/mutants.csv --build $(BUILD)/mutants --jobs $(NPROC)

synth:
	mkdir -p $(SYNTH_DIR)
	set -o pipefail; $(SYNTH_CMD) 2>&1 | tee $(SYNTH_DIR)/$(SYNTH_TOP).log
	cat $(SYNTH_DIR)/$(SYNTH_TOP).summary

SYNTH_UNITS ?= slv_qr slv_kbest slv_soft slv_lane slv_output slv_dispatch \
  slv_ingest slv_chan_store slv_host slv_timing

synth-unit:
	set -e; for unit in $(SYNTH_UNITS); do \
	  $(MAKE) --no-print-directory synth SYNTH_TOP=$$unit SYNTH_DIR=$(SYNTH_DIR)/$$unit; \
	done

formal:
	python3 formal/run_formal.py --build $(BUILD)/formal

# every block of the top laid out whole, those over 40,000 cells included,
# and the lane as its five units. The two largest, the QR engine and the
# search, run one at a time on all cores, and the rest side by side on
# NUM_CORES cores each
PNR_UNITS ?= slv_qr slv_kbest slv_host slv_chan_store slv_output slv_stats slv_ingest slv_soft \
  slv_lane_quality slv_lane_ctx slv_irc_store slv_dispatch slv_timing
PNR_LARGE ?= slv_qr slv_kbest
PNR_JOBS ?= $(shell echo $$(( $(NPROC) / $(NUM_CORES) > 0 ? $(NPROC) / $(NUM_CORES) : 1 )))
PNR_DIR ?= $(BUILD)/pnr

.PHONY: pnr gatesim gatesim-synth

# slv_top with the lanes kept as one module, a lighter netlist for make gatesim
gatesim-synth:
	mkdir -p $(GATESIM_SYNTH_DIR)
	set -o pipefail; $(GATESIM_SYNTH_CMD) 2>&1 | tee $(GATESIM_SYNTH_DIR)/slv_top.log
	cat $(GATESIM_SYNTH_DIR)/slv_top.summary

# four-state runs of the RTL and of a netlist, by default that of make synth, each from X
gatesim:
	$(GATESIM_RTL_CMD)
	$(GATESIM_CMD)

pnr:
	status=0; for unit in $(filter $(PNR_LARGE),$(PNR_UNITS)); do \
	  $(call PNR_CMD,$$unit,$(NPROC)) || status=1; \
	done; \
	printf '%s\n' $(filter-out $(PNR_LARGE),$(PNR_UNITS)) | \
	  xargs -r -P $(PNR_JOBS) -I{} $(call PNR_CMD,{},$(NUM_CORES)) || status=1; \
	python3 syn/check_layout.py --build $(PNR_DIR) $(PNR_UNITS) || status=1; \
	exit $$status

CI_TOOLS = verilator verilator_coverage slang sby yosys eqy bitwuzla $(TEAM_TOOLS_CI)

.PHONY: tools-check

tools-check:
	@for tool in $(CI_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done

tools-version:
	$(TOOLS_VERSION_CMD)

clean:
	rm -rf $(BUILD)
