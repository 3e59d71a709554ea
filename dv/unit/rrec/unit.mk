RREC_BUILD := $(BUILD)/rrec
UNIT_FILES_rrec := rtl/pkg/atl_pkg.sv rtl/pkg/atl_tables_pkg.sv rtl/if/atl_job_if.sv \
  rtl/if/atl_slot_if.sv rtl/if/atl_llr_rd_if.sv rtl/if/atl_chan_rd_if.sv \
  rtl/lib/atl_clkgate.sv rtl/rrec/atl_rrec_fill_window.sv rtl/rrec/atl_rrec_fill_select.sv \
  rtl/rrec/atl_rrec_fill_store.sv rtl/rrec/atl_rrec_fill_read.sv rtl/rrec/atl_rrec_fill.sv \
  rtl/rrec/atl_rrec_tile_buffer.sv rtl/rrec/atl_rrec_tile.sv \
  rtl/rrec/atl_rrec_gather.sv rtl/rrec/atl_rrec_sum.sv rtl/rrec/atl_rrec_core.sv \
  rtl/rrec/atl_rrec.sv
CHK_FILES_rrec := rtl/rrec/atl_rrec_chk.sv rtl/rrec/atl_rrec_bind.sv \
  rtl/rrec/atl_rrec_tile_chk.sv rtl/rrec/atl_rrec_tile_bind.sv
TB_FILES_rrec := dv/unit/rrec/tb_atl_rrec.sv
MODEL_FILES_rrec := $(wildcard dv/model/atl_model/*.py)

TESTS += test-rrec
.PHONY: test-rrec

$(RREC_BUILD)/Vtb_atl_rrec: $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)
	mkdir -p $(RREC_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_rrec --Mdir $(RREC_BUILD) \
	  -o Vtb_atl_rrec $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)

# Reduced sizes, each with the cases it can take. The core of the unit is laid out at N_MAX = 64.
RREC_REDUCED := 256 128 64

$(RREC_BUILD)/n%/Vtb_atl_rrec: $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)
	mkdir -p $(RREC_BUILD)/n$*
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_rrec -GN_MAX=$* \
	  --Mdir $(RREC_BUILD)/n$* -o Vtb_atl_rrec $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)

$(RREC_BUILD)/cases.txt: dv/unit/rrec/gen_cases.py $(MODEL_FILES_rrec)
	mkdir -p $(RREC_BUILD)
	$(PYTHON) dv/unit/rrec/gen_cases.py --out $@

$(RREC_BUILD)/cases_n%.txt: dv/unit/rrec/gen_cases.py $(MODEL_FILES_rrec)
	mkdir -p $(RREC_BUILD)
	$(PYTHON) dv/unit/rrec/gen_cases.py --n-max $* --out $@

test-rrec: $(RREC_BUILD)/Vtb_atl_rrec $(RREC_BUILD)/cases.txt \
  $(foreach n,$(RREC_REDUCED),$(RREC_BUILD)/n$(n)/Vtb_atl_rrec $(RREC_BUILD)/cases_n$(n).txt)
	cd $(RREC_BUILD) && ./Vtb_atl_rrec +cases=cases.txt $(call cov_file,$@)
	cd $(RREC_BUILD) && for n in $(RREC_REDUCED); do ./n$$n/Vtb_atl_rrec +cases=cases_n$$n.txt \
	  $(call cov_file,$@.n$$n) || exit 1; done
