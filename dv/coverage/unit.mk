# COVERAGE
# Every testbench of the CI test set is built again with coverage into its own folder and run
# on the same vectors and seeds. Each run writes its own data file, which it keeps only when
# the test passes.
COV_BUILD := $(BUILD)/cov
COV_DATA := $(COV_BUILD)/data
COV_LOGS := $(COV_BUILD)/logs
COV_FLAGS := $(VERILATOR_SIM_FLAGS) --coverage-line --coverage-user
COV_EXCLUSIONS := dv/coverage/exclusions.tsv
COV_JOBS ?= 4

# One run per testbench binary, each in its own folder
COV_UNIT_RUNS := core cons lib $(addprefix crc_,$(CRC_SIZES)) llrbuf out fifo path \
  $(addprefix psum_,$(PSUM_SIZES)) pwr regs rrec sched
# Top-level runs. test-top-bitexact, test-top-slot64 and test-energy reached no line, branch
# or bin that the other runs missed, so they are left out to save their run time.
# test-latency-target repeats test-top-latency.
COV_TOP_TESTS := reset errors registers qchannel merge budget multi latency
# The early-termination pairs decode the same candidates as the other runs twice over, and
# their case file needs the energy derivation, so they are left out as well.
COV_DECODE_TESTS := midreset mergerate
COV_TOP_RUNS := $(addprefix top_,$(COV_TOP_TESTS) $(COV_DECODE_TESTS))
# Top-level runs first, because their testbench takes longest to build
COV_RUNS := $(COV_TOP_RUNS) $(COV_UNIT_RUNS)
COV_DATA_FILES := $(addprefix $(COV_DATA)/,$(addsuffix .dat,$(COV_RUNS)))

.PHONY: coverage coverage-runs $(addprefix cov-run-,$(COV_RUNS))

# $(call cov_run,name,command): the test must end with a pass summary and no failure
define cov_run
	@mkdir -p $(COV_DATA) $(COV_LOGS)
	@rm -f $(COV_DATA)/$(1).dat
	@$(2) +verilator+coverage+file+$(COV_DATA)/$(1).dat > $(COV_LOGS)/$(1).log 2>&1; code=$$?; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(COV_LOGS)/$(1).log | tail -n 1); \
	echo "coverage run $(1): $${summary:-no summary} (exit $$code, log $(COV_LOGS)/$(1).log)"; \
	if [ $$code -ne 0 ] || ! echo "$$summary" | grep -qE '^[1-9][0-9]* passed, 0 failed$$' \
	  || [ ! -s $(COV_DATA)/$(1).dat ]; then rm -f $(COV_DATA)/$(1).dat; exit 1; fi
endef

# UNIT TESTBENCHES
$(COV_BUILD)/cons/Vtb_atl_cons: $(CONS_TB_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module tb_atl_cons --Mdir $(COV_BUILD)/cons/obj \
	  -o ../Vtb_atl_cons $(CONS_TB_FILES) > $(COV_BUILD)/cons.build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/cons.build.log; exit 1; }

$(COV_BUILD)/lib/Vtb_atl_lib_wrappers: $(CONS_LIB_TB_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module tb_atl_lib_wrappers --Mdir $(COV_BUILD)/lib/obj \
	  -o ../Vtb_atl_lib_wrappers $(CONS_LIB_TB_FILES) > $(COV_BUILD)/lib.build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/lib.build.log; exit 1; }

$(COV_BUILD)/core/Vatl_core_tb: $(CORE_SOURCES) $(CHK_FILES_core) $(CORE_OTHER_CHK) $(TB_FILES_core)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module atl_core_tb --Mdir $(COV_BUILD)/core/obj \
	  -o ../Vatl_core_tb $(CORE_SOURCES) $(CHK_FILES_core) $(CORE_OTHER_CHK) $(TB_FILES_core) \
	  > $(COV_BUILD)/core.build.log 2>&1 || { tail -40 $(COV_BUILD)/core.build.log; exit 1; }

COV_CRC_FILES := rtl/pkg/atl_pkg.sv rtl/pkg/atl_tables_pkg.sv $(CRC_IF_FILES) $(UNIT_FILES_crc) \
  $(CRC_CHK_FILES) dv/unit/crc/atl_crc_tb.sv

$(COV_BUILD)/crc_%/atl_crc_tb: $(COV_CRC_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module atl_crc_tb -GL_MAX=$* --Mdir $(COV_BUILD)/crc_$*/obj \
	  -o ../atl_crc_tb $(COV_CRC_FILES) > $(COV_BUILD)/crc_$*.build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/crc_$*.build.log; exit 1; }

$(COV_BUILD)/llrbuf/Vtb_atl_llrbuf: $(UNIT_FILES_llrbuf) $(CHK_FILES_llrbuf) $(TB_FILES_llrbuf)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module tb_atl_llrbuf --Mdir $(COV_BUILD)/llrbuf/obj \
	  -o ../Vtb_atl_llrbuf $(UNIT_FILES_llrbuf) $(CHK_FILES_llrbuf) $(TB_FILES_llrbuf) \
	  > $(COV_BUILD)/llrbuf.build.log 2>&1 || { tail -40 $(COV_BUILD)/llrbuf.build.log; exit 1; }

$(COV_BUILD)/out/tb_atl_out: $(UNIT_FILES_out) dv/unit/out/tb_atl_out.sv
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --timescale 1ns/100ps --top-module tb_atl_out \
	  --Mdir $(COV_BUILD)/out/obj -o ../tb_atl_out $(UNIT_FILES_out) dv/unit/out/tb_atl_out.sv \
	  > $(COV_BUILD)/out.build.log 2>&1 || { tail -40 $(COV_BUILD)/out.build.log; exit 1; }

COV_FIFO_FILES := rtl/lib/atl_fifo.sv rtl/lib/atl_fifo_chk.sv rtl/lib/atl_fifo_bind.sv \
  dv/unit/out/tb_atl_fifo.sv

$(COV_BUILD)/fifo/tb_atl_fifo: $(COV_FIFO_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --timescale 1ns/100ps --top-module tb_atl_fifo \
	  --Mdir $(COV_BUILD)/fifo/obj -o ../tb_atl_fifo $(COV_FIFO_FILES) \
	  > $(COV_BUILD)/fifo.build.log 2>&1 || { tail -40 $(COV_BUILD)/fifo.build.log; exit 1; }

COV_PATH_FILES := rtl/pkg/atl_pkg.sv $(PATH_IF_FILES) $(UNIT_FILES_path) $(PATH_CHK_FILES) \
  $(PATH_TB_FILES)

$(COV_BUILD)/path/atl_path_tb: $(COV_PATH_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module atl_path_tb --Mdir $(COV_BUILD)/path/obj \
	  -o ../atl_path_tb $(COV_PATH_FILES) > $(COV_BUILD)/path.build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/path.build.log; exit 1; }

COV_PSUM_FILES := rtl/pkg/atl_pkg.sv $(PSUM_IF_FILES) $(UNIT_FILES_psum) $(PSUM_CHK_FILES) \
  dv/unit/psum/atl_psum_tb.sv

$(COV_BUILD)/psum_%/atl_psum_tb: $(COV_PSUM_FILES)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module atl_psum_tb -GL_MAX=$* \
	  --Mdir $(COV_BUILD)/psum_$*/obj -o ../atl_psum_tb $(COV_PSUM_FILES) \
	  > $(COV_BUILD)/psum_$*.build.log 2>&1 || { tail -40 $(COV_BUILD)/psum_$*.build.log; exit 1; }

$(COV_BUILD)/pwr/tb_atl_pwr: $(UNIT_FILES_pwr) dv/unit/pwr/tb_atl_pwr.sv
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --timescale 1ns/100ps --top-module tb_atl_pwr \
	  --Mdir $(COV_BUILD)/pwr/obj -o ../tb_atl_pwr $(UNIT_FILES_pwr) dv/unit/pwr/tb_atl_pwr.sv \
	  > $(COV_BUILD)/pwr.build.log 2>&1 || { tail -40 $(COV_BUILD)/pwr.build.log; exit 1; }

$(COV_BUILD)/regs/tb_atl_regs: $(UNIT_FILES_regs) dv/unit/regs/tb_atl_regs.sv
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --timescale 1ns/100ps --top-module tb_atl_regs \
	  --Mdir $(COV_BUILD)/regs/obj -o ../tb_atl_regs $(UNIT_FILES_regs) dv/unit/regs/tb_atl_regs.sv \
	  > $(COV_BUILD)/regs.build.log 2>&1 || { tail -40 $(COV_BUILD)/regs.build.log; exit 1; }

$(COV_BUILD)/rrec/Vtb_atl_rrec: $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module tb_atl_rrec --Mdir $(COV_BUILD)/rrec/obj \
	  -o ../Vtb_atl_rrec $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec) \
	  > $(COV_BUILD)/rrec.build.log 2>&1 || { tail -40 $(COV_BUILD)/rrec.build.log; exit 1; }

$(COV_BUILD)/sched/Vtb_atl_sched: $(UNIT_FILES_sched) $(CHK_FILES_sched) $(TB_FILES_sched)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) -j 2 --top-module tb_atl_sched --Mdir $(COV_BUILD)/sched/obj \
	  -o ../Vtb_atl_sched $(UNIT_FILES_sched) $(CHK_FILES_sched) $(TB_FILES_sched) \
	  > $(COV_BUILD)/sched.build.log 2>&1 || { tail -40 $(COV_BUILD)/sched.build.log; exit 1; }

# UNIT VECTORS
# Generated as the unit targets do, into this folder, so a coverage run never races a test
$(COV_BUILD)/cons/vectors.txt: dv/unit/cons/cons_ref.py
	mkdir -p $(COV_BUILD)/cons
	$(PYTHON) dv/unit/cons/cons_ref.py $@

$(COV_BUILD)/crc_%/vectors.txt: dv/unit/crc/gen_crc_vectors.py
	mkdir -p $(COV_BUILD)/crc_$*
	$(PYTHON) dv/unit/crc/gen_crc_vectors.py --seed 7 --jobs 400 --l-max $* --out $@

$(COV_BUILD)/rrec/cases.txt: dv/unit/rrec/gen_cases.py
	mkdir -p $(COV_BUILD)/rrec
	$(PYTHON) dv/unit/rrec/gen_cases.py --out $@

$(COV_BUILD)/core/vectors.txt: $(wildcard dv/model/atl_model/*.py) dv/unit/core/core_corners.py
	mkdir -p $(COV_BUILD)/core/vectors
	$(foreach set,$(CORE_SETS),$(CORE_MODEL) --out $(COV_BUILD)/core/vectors/$(set).txt \
	  --seed $(CORE_SEED) $(call core_set_args,$(set)) &&) true
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/unit/core/core_corners.py \
	  --out $(COV_BUILD)/core/vectors/ceiling.txt --count 4 --seed $(CORE_SEED)
	cat $(foreach set,$(CORE_SETS) ceiling,$(COV_BUILD)/core/vectors/$(set).txt) > $@

# UNIT RUNS
cov-run-cons: $(COV_BUILD)/cons/Vtb_atl_cons $(COV_BUILD)/cons/vectors.txt
	$(call cov_run,cons,$(COV_BUILD)/cons/Vtb_atl_cons +vectors=$(COV_BUILD)/cons/vectors.txt \
	  +verilator+error+limit+1000000)

cov-run-lib: $(COV_BUILD)/lib/Vtb_atl_lib_wrappers
	$(call cov_run,lib,$(COV_BUILD)/lib/Vtb_atl_lib_wrappers)

cov-run-core: $(COV_BUILD)/core/Vatl_core_tb $(COV_BUILD)/core/vectors.txt
	$(call cov_run,core,$(COV_BUILD)/core/Vatl_core_tb +vectors=$(COV_BUILD)/core/vectors.txt)

$(addprefix cov-run-crc_,$(CRC_SIZES)): cov-run-crc_%: $(COV_BUILD)/crc_%/atl_crc_tb $(COV_BUILD)/crc_%/vectors.txt
	$(call cov_run,crc_$*,$(COV_BUILD)/crc_$*/atl_crc_tb +verilator+seed+1 \
	  +vectors=$(COV_BUILD)/crc_$*/vectors.txt)

cov-run-llrbuf: $(COV_BUILD)/llrbuf/Vtb_atl_llrbuf
	$(call cov_run,llrbuf,cd $(COV_BUILD)/llrbuf && ./Vtb_atl_llrbuf)

cov-run-out: $(COV_BUILD)/out/tb_atl_out
	$(call cov_run,out,$(COV_BUILD)/out/tb_atl_out +verilator+seed+1 +verilator+rand+reset+2)

cov-run-fifo: $(COV_BUILD)/fifo/tb_atl_fifo
	$(call cov_run,fifo,$(COV_BUILD)/fifo/tb_atl_fifo +verilator+seed+1 +verilator+rand+reset+2)

cov-run-path: $(COV_BUILD)/path/atl_path_tb
	$(call cov_run,path,$(COV_BUILD)/path/atl_path_tb +verilator+seed+1)

$(addprefix cov-run-psum_,$(PSUM_SIZES)): cov-run-psum_%: $(COV_BUILD)/psum_%/atl_psum_tb
	$(call cov_run,psum_$*,$(COV_BUILD)/psum_$*/atl_psum_tb +verilator+seed+1)

cov-run-pwr: $(COV_BUILD)/pwr/tb_atl_pwr
	$(call cov_run,pwr,$(COV_BUILD)/pwr/tb_atl_pwr +verilator+seed+1 +verilator+rand+reset+2)

cov-run-regs: $(COV_BUILD)/regs/tb_atl_regs
	$(call cov_run,regs,$(COV_BUILD)/regs/tb_atl_regs +verilator+seed+1 +verilator+rand+reset+2)

cov-run-rrec: $(COV_BUILD)/rrec/Vtb_atl_rrec $(COV_BUILD)/rrec/cases.txt
	$(call cov_run,rrec,cd $(COV_BUILD)/rrec && ./Vtb_atl_rrec +cases=cases.txt)

# Its own copy of the merge case, so that coverage never races test-sched
$(COV_BUILD)/sched/merge_case.txt: dv/unit/sched/merge_case.py $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(@D)
	PYTHONPATH=dv/model $(PYTHON) dv/unit/sched/merge_case.py --out $@

cov-run-sched: $(COV_BUILD)/sched/Vtb_atl_sched $(COV_BUILD)/sched/merge_case.txt
	$(call cov_run,sched,cd $(COV_BUILD)/sched && ./Vtb_atl_sched +verilator+seed+1 \
	  +verilator+rand+reset+2 +merge_case=$(COV_BUILD)/sched/merge_case.txt)

# TOP LEVEL
# Built from the testbench's own file lists with coverage added. The case files are written
# again into this folder with the seeds and counts of the top-level tests, so that coverage can
# run beside build-top.
COV_TB := $(COV_BUILD)/tb
COV_TB_SIM := $(COV_TB)/Vatl_tb
COV_TB_ARGS = +seed=$(TB_SEED) +latency_file=$(COV_TB)/latency.txt
COV_TB_CASES := $(subst $(TB_BUILD),$(COV_TB),$(TB_CASES) $(TB_LATENCY_CASES) $(TB_MULTI_CASES))
COV_TB_CASES_FOR = $(subst $(TB_BUILD),$(COV_TB),$(call TB_CASES_FOR,$1))

$(COV_TB_SIM): $(TB_SOURCES) dv/tb/atl_tb.f $(TB_RTL)
	@mkdir -p $(@D)/obj
	$(VERILATOR) $(COV_FLAGS) --timescale 1ns/1ps -j 2 --top-module atl_tb \
	  --Mdir $(COV_TB)/obj -o ../Vatl_tb -Idv/tb -f rtl/atl.f -f rtl/atl_chk.f \
	  -f dv/tb/atl_tb.f > $(COV_BUILD)/tb.build.log 2>&1 \
	  || { tail -40 $(COV_BUILD)/tb.build.log; exit 1; }

$(COV_TB)/cases_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(COV_TB)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(COV_TB)/multi_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(COV_TB)
	PYTHONPATH=dv/model $(PYTHON) -m atl_model.vectors top --kind multi --out $@ \
	  --count $(word 1,$(subst _, ,$*)) --seed $(word 2,$(subst _, ,$*))

$(addprefix cov-run-top_,$(COV_TOP_TESTS)): cov-run-top_%: $(COV_TB_SIM) $(COV_TB_CASES)
	$(call cov_run,top_$*,$(COV_TB_SIM) +test=$* +cases=$(call COV_TB_CASES_FOR,$*) $(COV_TB_ARGS))

$(COV_TB)/midreset_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(COV_TB)
	$(TB_TOPCASES) midreset --out $@ --seed $*

$(COV_TB)/mergerate_%.txt: $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(COV_TB)
	$(TB_TOPCASES) mergerate --out $@ --seed $*

$(addprefix cov-run-top_,$(COV_DECODE_TESTS)): cov-run-top_%: $(COV_TB_SIM) $(COV_TB)/%_$(TB_SEED).txt
	$(call cov_run,top_$*,$(COV_TB_SIM) +test=$* +cases=$(COV_TB)/$*_$(TB_SEED).txt $(COV_TB_ARGS))

# REPORT
coverage-runs: $(addprefix cov-run-,$(COV_RUNS))

coverage:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(COV_JOBS) coverage-runs || exit 1; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_DATA_FILES) || exit 1; \
	rm -rf $(COV_BUILD)/annotated; \
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 \
	  $(COV_BUILD)/merged.dat > /dev/null || exit 1; \
	$(PYTHON) scripts/coverage_report.py --data $(COV_BUILD)/merged.dat \
	  --exclusions $(COV_EXCLUSIONS) --out $(COV_BUILD)/report.txt; code=$$?; \
	echo "coverage took $$(( $$(date +%s) - start )) s"; exit $$code
