CONS_BUILD := $(BUILD)/cons
CONS_IF_FILES := rtl/if/atl_job_if.sv rtl/if/atl_cons_rd_if.sv
UNIT_FILES_cons := rtl/pkg/atl_pkg.sv rtl/pkg/atl_tables_pkg.sv rtl/cons/atl_cons_node.sv \
  rtl/lib/atl_fakeregfile_64x64.sv rtl/lib/atl_fakeregfile_128x64.sv rtl/lib/atl_ram_1r1w.sv \
  rtl/cons/atl_cons_store.sv rtl/cons/atl_cons_pc.sv rtl/cons/atl_cons_pi.sv rtl/cons/atl_cons.sv \
  rtl/lib/atl_clkgate.sv rtl/lib/atl_sync2.sv
CHK_FILES_cons := rtl/cons/atl_cons_chk.sv rtl/cons/atl_cons_bind.sv
CONS_TB_FILES := rtl/pkg/atl_pkg.sv rtl/pkg/atl_tables_pkg.sv $(CONS_IF_FILES) \
  rtl/cons/atl_cons_node.sv rtl/lib/atl_fakeregfile_64x64.sv rtl/lib/atl_fakeregfile_128x64.sv \
  rtl/lib/atl_ram_1r1w.sv rtl/cons/atl_cons_store.sv rtl/cons/atl_cons_pc.sv rtl/cons/atl_cons_pi.sv \
  rtl/cons/atl_cons.sv $(CHK_FILES_cons) \
  dv/unit/cons/tb_atl_cons.sv
CONS_LIB_TB_FILES := rtl/lib/atl_clkgate.sv rtl/lib/atl_sync2.sv rtl/lib/atl_fakeregfile_64x64.sv \
  rtl/lib/atl_fakeregfile_128x64.sv rtl/lib/atl_ram_1r1w.sv dv/unit/cons/tb_atl_lib_wrappers.sv

TESTS += test-cons tables-check
.PHONY: test-cons tables-check

# The checker counts its failures, so the error limit is raised to let the summary include them
test-cons:
	mkdir -p $(CONS_BUILD)
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) -m pytest -q -p no:cacheprovider dv/unit/cons/test_tables.py
	$(PYTHON) dv/unit/cons/cons_ref.py $(CONS_BUILD)/cons_vectors.txt \
	  --uci $(CONS_BUILD)/cons_uci_vectors.txt
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_cons --Mdir $(CONS_BUILD)/obj_cons \
	  -o tb_atl_cons $(CONS_TB_FILES)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_lib_wrappers \
	  --Mdir $(CONS_BUILD)/obj_lib -o tb_atl_lib_wrappers $(CONS_LIB_TB_FILES)
	$(CONS_BUILD)/obj_cons/tb_atl_cons +vectors=$(CONS_BUILD)/cons_vectors.txt \
	  +uci_vectors=$(CONS_BUILD)/cons_uci_vectors.txt \
	  +verilator+error+limit+1000000 $(call cov_file,$@.cons)
	$(CONS_BUILD)/obj_lib/tb_atl_lib_wrappers $(call cov_file,$@.lib)

# Regenerated tables must match the committed package
tables-check:
	mkdir -p $(CONS_BUILD)
	$(PYTHON) scripts/gen_tables.py $(CONS_BUILD)/atl_tables_pkg.sv
	diff -u rtl/pkg/atl_tables_pkg.sv $(CONS_BUILD)/atl_tables_pkg.sv
