# Gate-level checks of the synthesized netlist, run by hand and kept out of make test and CI
GATE_PARAMS ?= L_MAX=8 N_MAX=512
GATE_TAG := $(subst $(SPACE),,$(foreach param,$(GATE_PARAMS),_$(subst =,,$(param))))
GATE_SYN_WORK := $(BUILD)/syn/atl_top$(GATE_TAG)
# The flow writes its synthesized Verilog as 1_2_yosys.v next to 1_synth.odb, in the folder
# named after the design. Only that file is taken, so a netlist left by an older flow version
# or another variant in the same work folder is never simulated.
GATE_NETLIST := $(GATE_SYN_WORK)/results/asap7/atl_top$(GATE_TAG)/base/1_2_yosys.v
GATE_BUILD := $(BUILD)/gate$(GATE_TAG)
GATE_SIM := $(GATE_BUILD)/atl_gate_tb.vvp
GATE_STDCELL = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_MACROS = $(wildcard rtl/lib/atl_fake*.sv)
# The slot's AL code and list size must fit the netlist. AL 4 gives N = 512 at L = 8, and the
# reduced netlist at L_MAX=2 N_MAX=256 takes GATE_AL=1 GATE_LSIZE=2 (AL 2, N = 256).
GATE_AL ?= 2
GATE_LSIZE ?= 8
# One PBCH job at L = 8 and one UCI job beside the DCI candidate. A PBCH decodes at N = 512,
# so the reduced netlist takes GATE_PBCH=0 and the single-candidate slots instead, which hold
# no UCI job either.
GATE_PBCH ?= 1
GATE_KIND := $(if $(filter 0,$(GATE_PBCH)),single,gate)
GATE_UCI := $(if $(filter 0,$(GATE_PBCH)),0,1)
GATE_CASES := $(GATE_BUILD)/cases_$(GATE_KIND)_al$(GATE_AL)_l$(GATE_LSIZE).txt
GATE_TIMEOUT ?= 3600
GATE_SYN_CORES ?= 2

.PHONY: gate-synth gate-build gate-reset gate-test gate-rtl-reset gate-rtl-test

gate-synth:
	@test -n "$(FLOW_HOME)" || { echo "gate synth: FAIL, FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/syn; start=$$(date +%s); \
	$(MAKE) --no-print-directory synth SYN_TOP=atl_top SYN_PARAMS="$(GATE_PARAMS)" \
	  SYN_CORES=$(GATE_SYN_CORES) > $(GATE_SYN_WORK).log 2>&1; code=$$?; \
	netlist=$(GATE_NETLIST); \
	seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -ne 0 ] || [ ! -s $$netlist ]; then \
	  echo "gate synth: FAIL (exit $$code, $$seconds s, log $(GATE_SYN_WORK).log)"; exit 1; \
	fi; \
	cells=$$(grep -cE '^\s*[A-Za-z0-9_]+_ASAP7_75t_[RLS]\s' $$netlist); \
	macros=$$(grep -cE '^\s*fake(ram|regfile)[A-Za-z0-9_]*\s' $$netlist); \
	if ! [ "$$cells" -gt 0 ] 2> /dev/null; then \
	  echo "gate synth: FAIL, no standard cell in $$netlist"; exit 1; \
	fi; \
	echo "gate synth: PASS $$netlist, $$cells cells, $$macros macros, $$seconds s"

# A missing netlist stops the build here instead of leaving an older simulation in place
$(GATE_NETLIST):
	@echo "gate build: FAIL, no netlist $@, run make gate-synth"; exit 1

# Every SRAM macro model in rtl/lib, and a netlist and models free of initial values.
# iverilog only warns when a port of the testbench and the netlist differ in width, so the
# build log is searched for that warning.
$(GATE_SIM): dv/gate/atl_gate_tb.sv $(GATE_MACROS) $(GATE_NETLIST)
	@test -n "$(FLOW_HOME)" || { echo "gate build: FAIL, FLOW_HOME is not set"; exit 1; }
	@test -s $(GATE_NETLIST) || { echo "gate build: FAIL, empty netlist $(GATE_NETLIST)"; exit 1; }
	@test -n "$(GATE_MACROS)" || { echo "gate build: FAIL, no macro model in rtl/lib"; exit 1; }
	@cells=$$(ls $(GATE_STDCELL)/*RVT*.v $(GATE_STDCELL)/empty.v) || { \
	  echo "gate build: FAIL, ASAP7 cell models missing"; exit 1; }
	@grep -nE '^\s*initial\b|^\s*(reg|logic)\b[^;(]*=' $(GATE_NETLIST) $(GATE_MACROS); status=$$?; \
	if [ $$status -eq 0 ]; then \
	  echo "gate build: FAIL, initial values in the netlist or a macro model"; exit 1; \
	elif [ $$status -ne 1 ]; then \
	  echo "gate build: FAIL, cannot read the netlist or a macro model"; exit 1; \
	fi
	mkdir -p $(GATE_BUILD)
	@start=$$(date +%s); \
	iverilog -g2012 -s atl_gate_tb -o $@ dv/gate/atl_gate_tb.sv $(GATE_NETLIST) $(GATE_MACROS) \
	  $(GATE_STDCELL)/*RVT*.v $(GATE_STDCELL)/empty.v > $(GATE_BUILD)/build.log 2>&1; code=$$?; \
	echo "gate build: exit $$code, $$(( $$(date +%s) - start )) s, log $(GATE_BUILD)/build.log"; \
	[ $$code -eq 0 ] || { rm -f $@; exit 1; }
	@if grep -E '^dv/gate/atl_gate_tb\.sv:[0-9]+: warning: Port .* expects [0-9]+ bit' $(GATE_BUILD)/build.log; then \
	  echo "gate build: FAIL, port widths of the testbench and the netlist differ"; rm -f $@; exit 1; \
	fi

gate-build: $(GATE_SIM)

# Written under another name first, so an interrupted run leaves no short case file behind
$(GATE_CASES): $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(GATE_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind $(GATE_KIND) --out $@.part \
	  --count 12 --seed 1 --al $(GATE_AL) --lsize $(GATE_LSIZE) --et 0 --esc 0
	test -s $@.part
	mv $@.part $@

# Runs one test of the gate testbench under a wall-clock limit: $1 test, $2 extra arguments,
# $3 simulation command, $4 log folder
define GATE_RUN
	@start=$$(date +%s); \
	timeout $(GATE_TIMEOUT) $3 +test=$1 $2 > $4/$1.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $4/$1.log | tail -n 1); \
	verdict=$$(grep -E '^gate $1: PASS$$' $4/$1.log); \
	[ $$code -eq 124 ] && summary="time-out after $(GATE_TIMEOUT) s"; \
	if [ $$code -eq 0 ] && [ -n "$$verdict" ]; then result=PASS; else result=FAIL; fi; \
	echo "gate $1: $$result, $${summary:-no summary} (exit $$code, $$seconds s, log $4/$1.log)"; \
	[ $$result = PASS ]
endef

GATE_RECORD_ARGS = +cases=$(GATE_CASES) +al=$(GATE_AL) +pbch=$(GATE_PBCH) +uci=$(GATE_UCI)

gate-reset: $(GATE_SIM)
	$(call GATE_RUN,reset,,vvp -n $(GATE_SIM),$(GATE_BUILD))

gate-test: $(GATE_SIM) $(GATE_CASES)
	$(call GATE_RUN,record,$(GATE_RECORD_ARGS),vvp -n $(GATE_SIM),$(GATE_BUILD))

# The same testbench on the RTL at its default size, which proves the testbench before a
# netlist exists. Verilator has two-state logic, so the X checks cannot fail here.
GATE_RTL_BUILD := $(BUILD)/gate_rtl
GATE_RTL_SIM := $(GATE_RTL_BUILD)/obj/Vatl_gate_tb

$(GATE_RTL_SIM): dv/gate/atl_gate_tb.sv $(TB_RTL)
	mkdir -p $(GATE_RTL_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -j $(JOBS) --top-module atl_gate_tb \
	  -Mdir $(GATE_RTL_BUILD)/obj -f rtl/atl.f -f rtl/atl_chk.f dv/gate/atl_gate_tb.sv

gate-rtl-reset: $(GATE_RTL_SIM)
	$(call GATE_RUN,reset,,$(GATE_RTL_SIM),$(GATE_RTL_BUILD))

gate-rtl-test: $(GATE_RTL_SIM) $(GATE_CASES)
	$(call GATE_RUN,record,$(GATE_RECORD_ARGS),$(GATE_RTL_SIM),$(GATE_RTL_BUILD))
