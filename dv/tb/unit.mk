# Top-level testbench
TB_BUILD := $(BUILD)/tb
TB_SOURCES := $(shell cat dv/tb/atl_tb.f) dv/tb/atl_tb_tests.svh
TB_SEED ?= 1
# Single-candidate slots; CI runs 200 and the full bit-exact set is TB_COUNT=2000
TB_COUNT ?= 200
TB_TOP_TESTS := bitexact latency reset errors registers qchannel merge budget multi
TB_CASES := $(TB_BUILD)/cases_$(TB_COUNT)_$(TB_SEED).txt
# The latency test looks for its AL 8, A = 140 slot in a set that holds every (AL, A) pair
TB_LATENCY_CASES := $(TB_BUILD)/cases_600_1.txt
# Slots of up to 64 candidates, for merging, the found map, the early stop and escalation
TB_MULTI_CASES := $(TB_BUILD)/multi_20_$(TB_SEED).txt
TB_SIM := $(TB_BUILD)/obj/Vatl_tb
TB_RUN_ARGS = +seed=$(TB_SEED) +latency_file=$(TB_BUILD)/latency.txt

.PHONY: test-top build-top latency test-latency-target $(TB_TARGETS)

TB_RTL := $(wildcard rtl/atl.f rtl/atl_chk.f $(shell cat rtl/atl.f rtl/atl_chk.f 2> /dev/null))

$(TB_SIM): $(TB_SOURCES) dv/tb/atl_tb.f $(TB_RTL)
	@for list in rtl/atl.f rtl/atl_chk.f; do \
	  test -f $$list || { echo "$$list is missing, the top-level testbench cannot build"; exit 1; }; \
	done
	mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -j $(JOBS) --top-module atl_tb \
	  -Mdir $(TB_BUILD)/obj -Idv/tb -f rtl/atl.f -f rtl/atl_chk.f -f dv/tb/atl_tb.f

$(TB_BUILD)/cases_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(TB_BUILD)/multi_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind multi --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

# One make target per test, so each passes or fails on its own
TB_CASES_FOR = $(if $(filter latency,$1),$(TB_LATENCY_CASES),$(if $(filter multi,$1),$(TB_MULTI_CASES),$(TB_CASES)))
TB_RUN_FOR = $(if $(filter multi,$1),bitexact,$1)
TB_TARGETS := $(addprefix test-top-,$(TB_TOP_TESTS))

$(TB_TARGETS): test-top-%: $(TB_SIM) $(TB_CASES) $(TB_LATENCY_CASES) $(TB_MULTI_CASES)
	@$(TB_SIM) +test=$(call TB_RUN_FOR,$*) +cases=$(call TB_CASES_FOR,$*) $(TB_RUN_ARGS) \
	  > $(TB_BUILD)/$*.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/$*.log | tail -n 1); \
	echo "top $*: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/$*.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ]

test-top: $(TB_TARGETS)

# Simulator and case files alone, so the tests can run one by one afterwards
build-top: $(TB_SIM) $(TB_CASES) $(TB_LATENCY_CASES) $(TB_MULTI_CASES)

# The single-candidate latency against its 1,400-cycle target
test-latency-target: test-top-latency
	@figure=$$(cat $(TB_BUILD)/latency.txt) && \
	echo "single-candidate latency $$figure cycles, target 1400" && [ "$$figure" -le 1400 ]

latency: $(TB_SIM) $(TB_LATENCY_CASES)
	$(TB_SIM) +test=latency +cases=$(TB_LATENCY_CASES) $(TB_RUN_ARGS) > $(TB_BUILD)/latency.log 2>&1; \
	  code=$$?; grep -E '^latency|passed' $(TB_BUILD)/latency.log || \
	  echo "latency: no figure, see $(TB_BUILD)/latency.log"; exit $$code

TESTS += $(TB_TARGETS) test-latency-target
