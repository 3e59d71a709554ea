# Top-level testbench
TB_BUILD := $(BUILD)/tb
TB_SOURCES := $(shell cat dv/tb/atl_tb.f) dv/tb/atl_tb_tests.svh dv/tb/atl_tb_energy.svh \
  dv/tb/atl_tb_cover.svh dv/tb/atl_tb_tests_decode.svh dv/tb/atl_tb_tests_meet.svh \
  dv/tb/atl_tb_tests_escslots.svh dv/tb/atl_tb_tests_pbch.svh dv/tb/atl_tb_tests_uci.svh \
  dv/tb/atl_tb_tests_slow.svh
TB_SOURCES += dv/tb/atl_tb_tests_qwake.svh dv/tb/atl_tb_tests_resetregs.svh \
  dv/tb/atl_tb_tests_statusfifo.svh dv/tb/atl_tb_tests_budgetpair.svh
TB_SEED ?= 1
# Single-candidate slots; CI runs 200 and the full bit-exact set is TB_COUNT=2000
TB_COUNT ?= 200
TB_TOP_TESTS := bitexact latency reset errors registers qchannel merge budget multi
TB_CASES := $(TB_BUILD)/cases_$(TB_COUNT)_$(TB_SEED).txt
# Bit-exact slots draw list size, early termination and escalation per slot
TB_BITEXACT_CASES := $(TB_BUILD)/bitexact_$(TB_COUNT)_$(TB_SEED).txt
# The latency test looks for its AL 8, A = 140 slot in a set that holds every (AL, A) pair
TB_LATENCY_CASES := $(TB_BUILD)/cases_600_1.txt
# Slots of up to 64 candidates, for merging, the found map, the early stop and escalation
TB_MULTI_CASES := $(TB_BUILD)/multi_20_$(TB_SEED).txt
# One table of 64 candidates, each decoded at N = 512 and L = 8 without early termination
TB_SLOT64_CASES := $(TB_BUILD)/slot64_1_$(TB_SEED).txt
TB_SIM := $(TB_BUILD)/obj/Vatl_tb
TB_RUN_ARGS = +seed=$(TB_SEED) +latency_file=$(TB_BUILD)/latency.txt

.PHONY: test-top build-top latency test-latency-target test-top-slot64 $(TB_TARGETS) \
  $(TB_DECODE_TARGETS) test-top-slot64-pbch test-latency-pbch test-top-latency-uci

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

$(TB_BUILD)/bitexact_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*)) \
	  --lsize random --et random --esc random

$(TB_BUILD)/multi_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind multi --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(TB_BUILD)/slot64_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind slot64 --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

# Q-channel wake with clk stopped and the Q-channel reset, without case slots
TB_TOP_TESTS += qwake

# One make target per test, so each passes or fails on its own
TB_CASES_FOR = $(if $(filter latency,$1),$(TB_LATENCY_CASES),$(if $(filter multi,$1),$(TB_MULTI_CASES),$(if $(filter bitexact,$1),$(TB_BITEXACT_CASES),$(TB_CASES))))
TB_TARGETS := $(addprefix test-top-,$(TB_TOP_TESTS))

# The budget test also stops an escalated job in its second decode
TB_BUDGET_CASES := $(TB_BUILD)/budget_$(TB_SEED).txt
test-top-budget: TB_EXTRA_ARGS = +budget_cases=$(TB_BUDGET_CASES)
test-top-budget: $(TB_BUDGET_CASES)

$(TB_BUILD)/budget_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.topcases budget --out $@ --seed $*

$(TB_TARGETS): test-top-%: $(TB_SIM) $(TB_CASES) $(TB_BITEXACT_CASES) $(TB_LATENCY_CASES) $(TB_MULTI_CASES)
	@$(TB_SIM) +test=$* +cases=$(call TB_CASES_FOR,$*) $(TB_RUN_ARGS) $(TB_EXTRA_ARGS) \
	  $(call cov_file,$@) \
	  > $(TB_BUILD)/$*.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/$*.log | tail -n 1); \
	echo "top $*: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/$*.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ]

test-top: $(TB_TARGETS)

# Simulator and case files alone, so the tests can run one by one afterwards
build-top: $(TB_SIM) $(TB_CASES) $(TB_BITEXACT_CASES) $(TB_LATENCY_CASES) $(TB_MULTI_CASES) \
  $(TB_SLOT64_CASES) $(TB_MIDRESET_CASES) $(TB_MERGERATE_CASES) $(TB_MEET_CASES) \
  $(TB_BUDGET_CASES) $(TB_ESCSLOTS_CASES) $(TB_PBCH_CASES) $(TB_PBCHCASES_CASES) \
  $(TB_SLOT64PBCH_CASES) $(TB_UCI_CASES) $(TB_UCICASES_CASES) $(TB_SLOW_CASES) \
  $(TB_BUDGETPAIR_CASES)

# DECODE TESTS
# Early-termination pairs at the BLER 1e-2 and 1e-3 points and on noise. CI runs the default
# count, and test-top-etinv TB_ETINV_COUNT=1000 the full set. The threshold and the BLER 1e-3
# points come from a reduced energy derivation, the BLER 1e-2 points from the accuracy search.
TB_ETINV_COUNT ?= 36
# PBCH pairs on noise and near the decoding threshold, after the DCI candidates
TB_ETINV_PBCH_COUNT ?= 12
# UCI pairs on noise and near the decoding threshold, last
TB_ETINV_UCI_COUNT ?= 12
TB_ETINV_DERIVED := $(TB_BUILD)/etinv_derived.txt
TB_ETINV_CASES := $(TB_BUILD)/etinv_$(TB_ETINV_COUNT)_$(TB_ETINV_PBCH_COUNT)_$(TB_ETINV_UCI_COUNT)_$(TB_SEED).txt
TB_MIDRESET_CASES := $(TB_BUILD)/midreset_$(TB_SEED).txt
TB_MERGERATE_CASES := $(TB_BUILD)/mergerate_$(TB_SEED).txt
# Slots for requests that meet on one address or resource
TB_MEET_CASES := $(TB_BUILD)/meet_$(TB_SEED).txt
# One table under high, low and disabled escalation settings, for slots that follow each other
TB_ESCSLOTS_CASES := $(TB_BUILD)/escslots_$(TB_SEED).txt
# Bit-exact PBCH slots. CI runs TB_PBCH_COUNT codewords, and TB_PBCH_COUNT=500 the full set.
TB_PBCH_COUNT ?= 40
TB_PBCH_CASES := $(TB_BUILD)/pbch_$(TB_PBCH_COUNT)_$(TB_SEED).txt
# Directed PBCH slots, by name (topcases.py pbchcases)
TB_PBCHCASES_CASES := $(TB_BUILD)/pbchcases_$(TB_SEED).txt
TB_SLOT64PBCH_CASES := $(TB_BUILD)/slot64pbch_$(TB_SEED).txt
# Bit-exact UCI slots, at least TB_UCI_COUNT codewords
TB_UCI_COUNT ?= 500
TB_UCI_CASES := $(TB_BUILD)/uci_$(TB_UCI_COUNT)_$(TB_SEED).txt
# Directed UCI slots, by name (topcases.py ucicases)
TB_UCICASES_CASES := $(TB_BUILD)/ucicases_$(TB_SEED).txt
# Slow AXI subordinates, one-edge resets, and budgets that run out near the slot end
TB_SLOW_CASES := $(TB_BUILD)/slow_$(TB_SEED).txt
# Two slots whose budgets run out in one cycle, with each slot under every stop the model allows
TB_BUDGETPAIR_CASES := $(TB_BUILD)/budgetpair_$(TB_SEED).txt
TB_DECODE_TESTS := etinv midreset mergerate meet escslots pbch pbchcases uci ucicases slowaxi \
  slowbudget resetregs statusfifo budgetpair
TB_DECODE_TARGETS := $(addprefix test-top-,$(TB_DECODE_TESTS))
TB_TOPCASES := PYTHONPATH=dv/model $(PYTHON) -m atl_model.topcases

$(TB_ETINV_DERIVED): $(filter-out %/topcases.py,$(wildcard dv/model/atl_model/*.py))
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.energy derive --out $@ --noise 500 --bler-count 2000

$(TB_BUILD)/etinv_%.txt: $(TB_ETINV_DERIVED) $(wildcard dv/model/atl_model/*.py)
	$(TB_TOPCASES) etinv --out $@ --derived $(TB_ETINV_DERIVED) \
	  --count $(word 1,$(subst _, ,$*)) --pbch-count $(word 2,$(subst _, ,$*)) \
	  --uci-count $(word 3,$(subst _, ,$*)) --seed $(word 4,$(subst _, ,$*))

$(TB_BUILD)/midreset_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) midreset --out $@ --seed $*

$(TB_BUILD)/mergerate_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) mergerate --out $@ --seed $*

$(TB_BUILD)/meet_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) meet --out $@ --seed $*

$(TB_BUILD)/pbch_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind pbch --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(TB_BUILD)/pbchcases_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) pbchcases --out $@ --seed $*

$(TB_BUILD)/slot64pbch_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) slot64pbch --out $@ --seed $*

$(TB_BUILD)/uci_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind uci --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(TB_BUILD)/ucicases_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) ucicases --out $@ --seed $*

$(TB_BUILD)/slow_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) slow --out $@ --seed $*

$(TB_BUILD)/budgetpair_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	$(TB_TOPCASES) budgetpair --out $@ --seed $*

$(TB_BUILD)/escslots_%.txt: dv/tb/atl_tb_escslots.py $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(TB_BUILD)
	PYTHONPATH=dv/model $(PYTHON) dv/tb/atl_tb_escslots.py --out $@ --seed $*

test-top-etinv: TB_DECODE_CASES = $(TB_ETINV_CASES)
test-top-etinv: $(TB_ETINV_CASES)
test-top-midreset: TB_DECODE_CASES = $(TB_MIDRESET_CASES)
test-top-midreset: $(TB_MIDRESET_CASES)
test-top-mergerate: TB_DECODE_CASES = $(TB_MERGERATE_CASES)
test-top-mergerate: $(TB_MERGERATE_CASES)
test-top-meet: TB_DECODE_CASES = $(TB_MEET_CASES)
test-top-meet: $(TB_MEET_CASES)
test-top-escslots: TB_DECODE_CASES = $(TB_ESCSLOTS_CASES)
test-top-escslots: $(TB_ESCSLOTS_CASES)
test-top-pbch: TB_DECODE_CASES = $(TB_PBCH_CASES)
test-top-pbch: $(TB_PBCH_CASES)
test-top-pbchcases: TB_DECODE_CASES = $(TB_PBCHCASES_CASES)
test-top-pbchcases: $(TB_PBCHCASES_CASES)
test-top-uci: TB_DECODE_CASES = $(TB_UCI_CASES)
test-top-uci: $(TB_UCI_CASES)
test-top-ucicases: TB_DECODE_CASES = $(TB_UCICASES_CASES)
test-top-ucicases: $(TB_UCICASES_CASES)
test-top-slowaxi: TB_DECODE_CASES = $(TB_SLOW_CASES)
test-top-slowaxi: $(TB_SLOW_CASES)
test-top-slowbudget: TB_DECODE_CASES = $(TB_SLOW_CASES)
test-top-slowbudget: $(TB_SLOW_CASES)
# Register reset values after resets of every length, and the status FIFO head against pushes
test-top-resetregs: TB_DECODE_CASES = $(TB_SLOW_CASES)
test-top-resetregs: $(TB_SLOW_CASES)
test-top-statusfifo: TB_DECODE_CASES = $(TB_SLOW_CASES)
test-top-statusfifo: $(TB_SLOW_CASES)
test-top-budgetpair: TB_DECODE_CASES = $(TB_BUDGETPAIR_CASES)
test-top-budgetpair: $(TB_BUDGETPAIR_CASES)

$(TB_DECODE_TARGETS): test-top-%: $(TB_SIM)
	@$(TB_SIM) +test=$* +cases=$(TB_DECODE_CASES) $(TB_RUN_ARGS) $(call cov_file,$@) \
	  > $(TB_BUILD)/$*.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/$*.log | tail -n 1); \
	echo "top $*: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/$*.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ]

test-top: $(TB_DECODE_TARGETS)

# The Q-channel wake test on the reduced build, which has a simulator of its own
TB_L2_BUILD := $(BUILD)/tb_l2
TB_L2_SIM := $(TB_L2_BUILD)/obj/Vatl_tb

$(TB_L2_SIM): $(TB_SOURCES) dv/tb/atl_tb.f $(TB_RTL)
	mkdir -p $(TB_L2_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) --timescale 1ns/1ps -j $(JOBS) --top-module atl_tb \
	  -GLMax=2 -Mdir $(TB_L2_BUILD)/obj -Idv/tb -f rtl/atl.f -f rtl/atl_chk.f -f dv/tb/atl_tb.f

.PHONY: build-top-l2 test-top-qwake-l2
build-top-l2: $(TB_L2_SIM)

test-top-qwake-l2: $(TB_L2_SIM)
	@$(TB_L2_SIM) +test=qwake $(TB_RUN_ARGS) $(call cov_file,$@) > $(TB_L2_BUILD)/qwake.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_L2_BUILD)/qwake.log | tail -n 1); \
	echo "top qwake at L_MAX 2: $${summary:-no summary} (exit $$code, log $(TB_L2_BUILD)/qwake.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ]

TESTS += test-top-qwake-l2

# A 64-candidate table from the first descriptor read to the last record, against 95,000 cycles
test-top-slot64: $(TB_SIM) $(TB_SLOT64_CASES)
	@$(TB_SIM) +test=slot64 +cases=$(TB_SLOT64_CASES) $(TB_RUN_ARGS) \
	  +slot64_file=$(TB_BUILD)/slot64.txt $(call cov_file,$@) > $(TB_BUILD)/slot64.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/slot64.log | tail -n 1); \
	echo "top slot64: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/slot64.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ] && figure=$$(cat $(TB_BUILD)/slot64.txt) && \
	echo "64-candidate slot $$figure cycles, target 95000" && [ "$$figure" -le 95000 ]

# The 64-candidate table with both PBCH jobs, every record against the model. Its figure is
# printed beside the 64-candidate target for comparison.
test-top-slot64-pbch: $(TB_SIM) $(TB_SLOT64PBCH_CASES)
	@$(TB_SIM) +test=slot64 +cases=$(TB_SLOT64PBCH_CASES) $(TB_RUN_ARGS) \
	  +slot64_file=$(TB_BUILD)/slot64_pbch.txt $(call cov_file,$@) \
	  > $(TB_BUILD)/slot64_pbch.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/slot64_pbch.log | tail -n 1); \
	echo "top slot64 with PBCH: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/slot64_pbch.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ] && figure=$$(cat $(TB_BUILD)/slot64_pbch.txt) && \
	echo "64-candidate slot with two PBCH jobs $$figure cycles, 64-candidate target 95000"

# One PBCH job at L = 8 from SLOT_START to its record's write response, after a reset
test-latency-pbch: $(TB_SIM) $(TB_PBCHCASES_CASES)
	@rm -f $(TB_BUILD)/latency_pbch.txt; \
	$(TB_SIM) +test=latencypbch +cases=$(TB_PBCHCASES_CASES) +seed=$(TB_SEED) \
	  +latency_file=$(TB_BUILD)/latency_pbch.txt $(call cov_file,$@) \
	  > $(TB_BUILD)/latencypbch.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/latencypbch.log | tail -n 1); \
	echo "top latencypbch: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/latencypbch.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ] && figure=$$(cat $(TB_BUILD)/latency_pbch.txt) && \
	echo "PBCH latency $$figure cycles, target 1400" && [ "$$figure" -le 1400 ]

# One UCI job with A = 140, E = 576 at L = 8 from SLOT_START to its record's write response,
# after a reset
test-top-latency-uci: $(TB_SIM) $(TB_UCICASES_CASES)
	@rm -f $(TB_BUILD)/latency_uci.txt; \
	$(TB_SIM) +test=ucilatency +cases=$(TB_UCICASES_CASES) +seed=$(TB_SEED) \
	  +latency_file=$(TB_BUILD)/latency_uci.txt $(call cov_file,$@) \
	  > $(TB_BUILD)/ucilatency.log 2>&1; \
	code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(TB_BUILD)/ucilatency.log | tail -n 1); \
	echo "top ucilatency: $${summary:-no summary} (exit $$code, log $(TB_BUILD)/ucilatency.log)"; \
	[ $$code -eq 0 ] && [ -n "$$summary" ] && figure=$$(cat $(TB_BUILD)/latency_uci.txt) && \
	echo "UCI latency $$figure cycles, target 1400" && [ "$$figure" -le 1400 ]

# The single-candidate latency against its 1,400-cycle target
test-latency-target: test-top-latency
	@figure=$$(cat $(TB_BUILD)/latency.txt) && \
	echo "single-candidate latency $$figure cycles, target 1400" && [ "$$figure" -le 1400 ]

latency: $(TB_SIM) $(TB_LATENCY_CASES)
	$(TB_SIM) +test=latency +cases=$(TB_LATENCY_CASES) $(TB_RUN_ARGS) > $(TB_BUILD)/latency.log 2>&1; \
	  code=$$?; grep -E '^latency|passed' $(TB_BUILD)/latency.log || \
	  echo "latency: no figure, see $(TB_BUILD)/latency.log"; exit $$code

TESTS += $(TB_TARGETS) $(TB_DECODE_TARGETS) test-latency-target test-top-slot64 \
  test-top-slot64-pbch test-latency-pbch test-top-latency-uci

# ENERGY
# The threshold and the BLER 1e-3 operating points come from the model (make energy-threshold),
# then the top level decodes the energy slots and the model gives the batched figures. Both
# pass or fail on the noise-only figure over all ALs and the escalation share at each of the
# three points, and print the noise-only figure of each AL beside them. CI runs the reduced set
# of test-energy, which derives its own threshold from smaller counts.
ENERGY_BUILD := $(BUILD)/energy
ENERGY_MODEL := PYTHONPATH=dv/model $(PYTHON) -m atl_model.energy
ENERGY_DERIVED := $(ENERGY_BUILD)/derived.txt
ENERGY_CI := $(ENERGY_BUILD)/ci

.PHONY: energy-threshold energy-distributions energy test-energy

$(ENERGY_DERIVED): $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(ENERGY_BUILD)
	$(ENERGY_MODEL) derive --out $@

energy-threshold: $(ENERGY_DERIVED)
	@cat $(ENERGY_DERIVED)

# Capture point and metrics of failed L = 2 decodes at the BLER 1e-3 points, and of noise
energy-distributions: $(ENERGY_DERIVED)
	$(ENERGY_MODEL) distributions --derived $(ENERGY_DERIVED) \
	  --out $(ENERGY_BUILD)/distributions.txt

# The model figures and the top level both run before either result fails the target
energy: $(TB_SIM) $(ENERGY_DERIVED)
	$(ENERGY_MODEL) cases --derived $(ENERGY_DERIVED) --out $(ENERGY_BUILD)/cases.txt
	$(ENERGY_MODEL) bler --derived $(ENERGY_DERIVED) --out $(ENERGY_BUILD)/bler.txt
	@$(ENERGY_MODEL) figures --derived $(ENERGY_DERIVED) --out $(ENERGY_BUILD)/model.txt; \
	  model=$$?; \
	  $(TB_SIM) +test=energy +cases=$(ENERGY_BUILD)/cases.txt +energy_min=1000 \
	  +energy_file=$(ENERGY_BUILD)/top.txt $(TB_RUN_ARGS) +max_cycles=200000000 \
	  > $(ENERGY_BUILD)/top.log 2>&1; code=$$?; cat $(ENERGY_BUILD)/top.txt; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(ENERGY_BUILD)/top.log | tail -n 1); \
	  echo "model energy: exit $$model, figures in $(ENERGY_BUILD)/model.txt"; \
	  echo "top energy: $${summary:-no summary} (exit $$code, log $(ENERGY_BUILD)/top.log)"; \
	  [ $$model -eq 0 ] && [ $$code -eq 0 ] && [ -n "$$summary" ]

test-energy: $(TB_SIM)
	mkdir -p $(ENERGY_CI)
	$(ENERGY_MODEL) derive --out $(ENERGY_CI)/derived.txt --noise 500 --bler-count 2000
	$(ENERGY_MODEL) cases --derived $(ENERGY_CI)/derived.txt --out $(ENERGY_CI)/cases.txt \
	  --noise 20 --codewords 12 --other 6 --saturated 12
	@$(TB_SIM) +test=energy +cases=$(ENERGY_CI)/cases.txt +energy_file=$(ENERGY_CI)/top.txt \
	  $(TB_RUN_ARGS) $(call cov_file,$@) > $(ENERGY_CI)/top.log 2>&1; code=$$?; \
	  summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(ENERGY_CI)/top.log | tail -n 1); \
	  echo "top energy: $${summary:-no summary} (exit $$code, log $(ENERGY_CI)/top.log)"; \
	  [ $$code -eq 0 ] && [ -n "$$summary" ]

TESTS += test-energy

# Deliberate faults for the checker twins, each on a copy of the tree. Not part of CI.
.PHONY: planted
planted:
	$(PYTHON) scripts/planted.py --build $(BUILD)/planted --jobs 2
