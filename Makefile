# Antlia-SCL build and test entry points
SHELL := /bin/bash
ROOT := $(abspath .)

# COVERAGE=1 builds every testbench with line and cover-point counts into build/cov, and each
# simulation writes its data there (see dv/coverage/unit.mk)
COVERAGE ?= 0
ifeq ($(COVERAGE),1)
BUILD ?= $(ROOT)/build/cov
COV_BUILD := $(BUILD)
else
BUILD ?= $(ROOT)/build
COV_BUILD := $(BUILD)/cov
endif
COV_DATA := $(abspath $(COV_BUILD))/data
PYTHON ?= python3
export TMPDIR ?= /tmp

VERILATOR ?= verilator
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique \
  --output-split 20000 --output-split-cfuncs 2000
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user
endif
# $(call cov_file,name) names the data file of one simulation under COVERAGE=1
cov_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DATA)/$(1).dat)
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COV_DATA))
endif
JOBS ?= $(shell nproc)
RTL_F := rtl/atl.f
EMPTY :=
SPACE := $(EMPTY) $(EMPTY)

.PHONY: all lint test elab mutants synth synth-report pnr pnr-unit pnr-report clean

all: lint test elab

TESTS :=
include $(wildcard dv/model/unit.mk dv/unit/*/unit.mk dv/tb/unit.mk dv/formal/unit.mk \
  dv/coverage/unit.mk dv/gate/unit.mk)

test: $(TESTS)

print-tests:
	@echo $(TESTS)

print-formal:
	@echo $(FORMAL_RUNS)

# LINT
# The full size and the smallest list size of atl_top
LINT_BUILDS := L_MAX=8,N_MAX=512 L_MAX=2,N_MAX=512
VERILATOR_LINT_FLAGS := --lint-only -Wall --top-module atl_top rtl/lint_waivers.vlt

lint:
	@set -e; for build in $(LINT_BUILDS); do \
	  params=$$(echo $$build | tr ',' ' ' | sed 's/\([A-Z_]*\)=/-G\1=/g'); \
	  echo "verilator $$build"; \
	  $(VERILATOR) $(VERILATOR_LINT_FLAGS) $$params -f $(RTL_F) -f rtl/atl_chk.f; \
	  echo "slang $$build"; \
	  slang --top atl_top $$params -f $(RTL_F) -f rtl/atl_chk.f; \
	done

# ELABORATION CHECKS
# The SRAM macros are black boxes from their Liberty views. Their read data is registered, so
# the search for input to output paths in scripts/elab.ys stops at them.
MACRO_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram_256x128.lib \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram7_128x64.lib \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_64x64.lib \
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib

elab:
	@mkdir -p $(BUILD)/elab
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	yosys -q -l $(BUILD)/elab/yosys.log -p "$(foreach lib,$(MACRO_LIBS),read_liberty -lib $(lib); )script scripts/elab.ys"

# SYNTHESIS AND LAYOUT
# The OpenROAD flow takes the whole block or one unit (SYN_TOP) from one config and SDC.
# A unit goes through its flat-port wrapper in syn/atl_syn_units.sv (SYN_TOP=atl_sc_syn), and
# SYN_PARAMS takes the lint form, for example SYN_PARAMS="L_MAX=2 N_MAX=512".
# SYN_HIER=1 keeps every module of a unit wrapper in its own netlist module, in a work folder
# ending in _hier, and make synth-report then gives the cells, flops and area of each instance.
# Such a netlist is for the report only, and make pnr-unit refuses it.
SYN_TOP ?= atl_top
SYN_PARAMS ?=
SYN_HIER ?= 0
$(if $(filter-out 0 1,$(SYN_HIER)),$(error SYN_HIER must be 0 or 1))
SYN_TAG ?= $(subst $(SPACE),,$(foreach param,$(SYN_PARAMS),_$(subst =,,$(param))))
SYN_LIST ?= $(RTL_F)
SYN_FILES = $(shell grep -v '^\s*$$' $(SYN_LIST) | sed 's|^|$(ROOT)/|') \
  $(if $(filter-out atl_top,$(SYN_TOP)),$(ROOT)/syn/atl_syn_units.sv)
SYN_WORK = $(BUILD)/syn/$(SYN_TOP)$(SYN_TAG)$(if $(filter 1,$(SYN_HIER)),_hier)
SYN_CORES ?= 4
SYN_REPORT_DIR ?=
ORFS = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ROOT)/syn/config.mk \
  WORK_HOME=$(SYN_WORK) SYN_ROOT=$(ROOT) SYN_TOP=$(SYN_TOP) SYN_TAG=$(SYN_TAG) SYN_HIER=$(SYN_HIER) \
  SYN_PARAMS="$(subst =, ,$(SYN_PARAMS))" SYN_FILES="$(SYN_FILES)" NUM_CORES=$(SYN_CORES)

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	TMPDIR=/tmp $(ORFS) synth

# Counts, area and slow-corner slack per unit of the netlist in SYN_WORK, and the counts and
# area per module instance of a hierarchical netlist
synth-report:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@libs=$$($(ORFS) -s --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	$(PYTHON) scripts/synth_report.py --work $(SYN_WORK) --top $(SYN_TOP) \
	  --sdc syn/constraint.sdc --libs "$$libs" --out "$(SYN_REPORT_DIR)"

# Layout of one unit or block (SYN_TOP, SYN_PARAMS) through the whole flow, then its report.
# make pnr runs every entry of the layout plan in syn/pnr_plan.txt, one after the other.
PNR_PLAN ?= syn/pnr_plan.txt
PNR_REPORT_OUT ?= $(BUILD)/pnr

pnr-unit:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test "$(SYN_HIER)" = 0 || { echo "a layout run takes the flat netlist, so SYN_HIER must be 0"; exit 1; }
	@mkdir -p $(SYN_WORK)
	TMPDIR=/tmp $(ORFS) > $(SYN_WORK)/flow.log 2>&1 || { tail -n 40 $(SYN_WORK)/flow.log; exit 1; }
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_REPORT_OUT)
	@wc=$$($(ORFS) -s --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	bc=$$($(ORFS) -s --no-print-directory print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p'); \
	$(PYTHON) scripts/pnr_report.py --work $(SYN_WORK) --name $(SYN_TOP)$(SYN_TAG) --tree $(ROOT) \
	  --wc-libs "$$wc" --bc-libs "$$bc" | tee $(PNR_REPORT_OUT)/$(SYN_TOP)$(SYN_TAG).txt; \
	test $${PIPESTATUS[0]} -eq 0

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@failed=0; \
	while read -r top params; do \
	  $(MAKE) --no-print-directory pnr-unit SYN_TOP=$$top SYN_PARAMS="$$params" < /dev/null \
	    || failed=$$((failed + 1)); \
	done < <(grep -v -e '^\s*#' -e '^\s*$$' $(PNR_PLAN)); \
	echo "layout runs failed: $$failed"; test $$failed -eq 0

# MUTANTS
# Rows of dv/mutants.tsv for the units listed in dv/mutant_units.txt, each run on a copy
mutants:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(PYTHON) scripts/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

clean:
	rm -rf $(BUILD)
