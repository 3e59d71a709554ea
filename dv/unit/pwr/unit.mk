UNIT_FILES_pwr := rtl/pkg/atl_pkg.sv rtl/if/atl_pwr_if.sv rtl/if/atl_esc_if.sv \
	rtl/lib/atl_sync2.sv rtl/pwr/atl_pwr.sv rtl/pwr/atl_pwr_chk.sv rtl/pwr/atl_pwr_bind.sv

.PHONY: test-pwr
test-pwr:
	mkdir -p $(BUILD)/pwr
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --timescale 1ns/100ps -Mdir $(BUILD)/pwr/obj \
		--top-module tb_atl_pwr -o tb_atl_pwr $(UNIT_FILES_pwr) dv/unit/pwr/tb_atl_pwr.sv
	$(BUILD)/pwr/obj/tb_atl_pwr +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$@)

TESTS += test-pwr
