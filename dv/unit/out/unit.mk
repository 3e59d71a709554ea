UNIT_FILES_out := rtl/pkg/atl_pkg.sv rtl/if/atl_res_if.sv rtl/if/atl_axi_wr_if.sv \
	rtl/if/atl_stat_if.sv rtl/if/atl_evt_if.sv rtl/if/atl_pwr_if.sv rtl/lib/atl_fifo.sv \
	rtl/lib/atl_load_reg.sv rtl/lib/atl_fifo_chk.sv rtl/lib/atl_fifo_bind.sv \
	rtl/pkg/atl_tables_pkg.sv \
	rtl/out/atl_out_pbch.sv rtl/out/atl_out.sv rtl/out/atl_out_chk_pkg.sv rtl/out/atl_out_chk.sv \
	rtl/out/atl_out_bind.sv

.PHONY: test-out
test-out:
	mkdir -p $(BUILD)/out
	$(PYTHON) dv/unit/out/gen_pbch_vectors.py --seed 11 --out $(BUILD)/out/pbch_vectors.txt
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --timescale 1ns/100ps -Mdir $(BUILD)/out/obj \
		--top-module tb_atl_out -o tb_atl_out $(UNIT_FILES_out) dv/unit/out/tb_atl_out.sv
	$(BUILD)/out/obj/tb_atl_out +verilator+seed+1 +verilator+rand+reset+2 \
		+pbch_vectors=$(BUILD)/out/pbch_vectors.txt $(call cov_file,$@.out)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --timescale 1ns/100ps -Mdir $(BUILD)/out/fifo \
		--top-module tb_atl_fifo -o tb_atl_fifo rtl/lib/atl_fifo.sv rtl/lib/atl_load_reg.sv \
		rtl/lib/atl_fifo_chk.sv rtl/lib/atl_fifo_bind.sv dv/unit/out/tb_atl_fifo.sv
	$(BUILD)/out/fifo/tb_atl_fifo +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$@.fifo)

TESTS += test-out
