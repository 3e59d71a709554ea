# FORMAL
# One sby task per proof, each in its own folder. FORMAL_JOBS proofs run at a time.
FORMAL_BUILD := $(abspath $(BUILD))/formal
FORMAL_DIR := $(abspath dv/formal)
FORMAL_PROOFS := sched-safe sched-safe_two sched-live sched-live_uci sched-reach \
  core-prove_l4_n32 core-prove_l2_n64 core-reach \
  out-safe out-live out-live_free out-reach out-reach_fair
FORMAL_RUNS := $(addprefix formal-,$(FORMAL_PROOFS))
FORMAL_JOBS ?= 2
SBY ?= sby

.PHONY: formal $(FORMAL_RUNS)

# Every proof runs even when another fails, and the target fails if any proof did.
formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(FORMAL_RUNS)

# Only a PASS status passes. FAIL, UNKNOWN, TIMEOUT and ERROR all fail the target.
# TMPDIR is set short because abc can hang under a long one.
$(FORMAL_RUNS): formal-%:
	@mkdir -p $(FORMAL_BUILD)
	@proof=$*; file=$${proof%%-*}; task=$${proof#*-}; \
	cd $(FORMAL_DIR) && TMPDIR=/tmp $(SBY) -f -d $(FORMAL_BUILD)/$$proof $$file.sby $$task \
	  > $(FORMAL_BUILD)/$$proof.log 2>&1; \
	status=$$(cut -d' ' -f1 $(FORMAL_BUILD)/$$proof/status 2>/dev/null); \
	echo "$${status:-ERROR} $$proof ($$(cut -d' ' -f3 $(FORMAL_BUILD)/$$proof/status 2>/dev/null) s)"; \
	test "$$status" = PASS
