RREC_BUILD := $(BUILD)/rrec
UNIT_FILES_rrec := rtl/pkg/atl_pkg.sv rtl/pkg/atl_tables_pkg.sv rtl/if/atl_job_if.sv \
  rtl/if/atl_slot_if.sv rtl/if/atl_llr_rd_if.sv rtl/if/atl_chan_rd_if.sv \
  rtl/rrec/atl_rrec_fill.sv rtl/rrec/atl_rrec.sv
CHK_FILES_rrec := rtl/rrec/atl_rrec_chk.sv rtl/rrec/atl_rrec_bind.sv
TB_FILES_rrec := dv/unit/rrec/tb_atl_rrec.sv

TESTS += test-rrec
.PHONY: test-rrec

$(RREC_BUILD)/Vtb_atl_rrec: $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)
	mkdir -p $(RREC_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_rrec --Mdir $(RREC_BUILD) \
	  -o Vtb_atl_rrec $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)

# The reduced size that is laid out, with the cases it can decode
$(RREC_BUILD)/n256/Vtb_atl_rrec: $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)
	mkdir -p $(RREC_BUILD)/n256
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_rrec -GN_MAX=256 \
	  --Mdir $(RREC_BUILD)/n256 -o Vtb_atl_rrec $(UNIT_FILES_rrec) $(CHK_FILES_rrec) $(TB_FILES_rrec)

$(RREC_BUILD)/cases.txt: dv/unit/rrec/gen_cases.py
	mkdir -p $(RREC_BUILD)
	$(PYTHON) dv/unit/rrec/gen_cases.py --out $@

$(RREC_BUILD)/cases_n256.txt: dv/unit/rrec/gen_cases.py
	mkdir -p $(RREC_BUILD)
	$(PYTHON) dv/unit/rrec/gen_cases.py --n-max 256 --out $@

test-rrec: $(RREC_BUILD)/Vtb_atl_rrec $(RREC_BUILD)/cases.txt $(RREC_BUILD)/n256/Vtb_atl_rrec \
  $(RREC_BUILD)/cases_n256.txt
	cd $(RREC_BUILD) && ./Vtb_atl_rrec +cases=cases.txt
	cd $(RREC_BUILD) && ./n256/Vtb_atl_rrec +cases=cases_n256.txt
