SCHED_BUILD := $(BUILD)/sched
UNIT_FILES_sched := rtl/pkg/atl_pkg.sv rtl/if/atl_slot_if.sv rtl/if/atl_axi_rd_if.sv \
  rtl/if/atl_job_if.sv rtl/if/atl_dec_if.sv rtl/if/atl_res_if.sv rtl/if/atl_evt_if.sv \
  rtl/if/atl_esc_if.sv rtl/if/atl_pwr_if.sv rtl/if/atl_llr_rd_if.sv rtl/lib/atl_clkgate.sv \
  rtl/lib/atl_fakeram7_128x64.sv rtl/lib/atl_ram_1p.sv \
  rtl/sched/atl_sched_pkg.sv rtl/sched/atl_sched_fetch.sv rtl/sched/atl_sched_table.sv \
  rtl/sched/atl_sched_report.sv rtl/sched/atl_sched_dec.sv rtl/sched/atl_sched_pbch.sv \
  rtl/sched/atl_sched_uci.sv rtl/sched/atl_sched_dispatch.sv \
  rtl/sched/atl_sched_prep.sv rtl/sched/atl_sched.sv
CHK_FILES_sched := rtl/sched/atl_sched_chk.sv rtl/sched/atl_sched_bind.sv rtl/lib/atl_ram_1p_chk.sv \
  rtl/lib/atl_ram_1p_bind.sv
TB_FILES_sched := dv/unit/sched/tb_atl_sched.sv

TESTS += test-sched
.PHONY: test-sched

$(SCHED_BUILD)/Vtb_atl_sched: $(UNIT_FILES_sched) $(CHK_FILES_sched) $(TB_FILES_sched)
	mkdir -p $(SCHED_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_sched --Mdir $(SCHED_BUILD) \
	  -o Vtb_atl_sched $(UNIT_FILES_sched) $(CHK_FILES_sched) $(TB_FILES_sched)

# Back-to-back merge slot with the model's job masks and records
SCHED_MERGE_CASE := $(SCHED_BUILD)/merge_case.txt

$(SCHED_MERGE_CASE): dv/unit/sched/merge_case.py $(wildcard dv/model/atl_model/*.py)
	mkdir -p $(SCHED_BUILD)
	PYTHONPATH=dv/model $(PYTHON) dv/unit/sched/merge_case.py --out $@

test-sched: $(SCHED_BUILD)/Vtb_atl_sched $(SCHED_MERGE_CASE)
	cd $(SCHED_BUILD) && ./Vtb_atl_sched +verilator+seed+1 +verilator+rand+reset+2 \
	  +merge_case=$(SCHED_MERGE_CASE) $(call cov_file,$@)
