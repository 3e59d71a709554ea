UNIT_FILES_regs := rtl/pkg/atl_pkg.sv rtl/if/atl_apb_if.sv rtl/if/atl_slot_if.sv \
	rtl/if/atl_evt_if.sv rtl/if/atl_stat_if.sv rtl/regs/atl_regs.sv rtl/regs/atl_regs_chk.sv \
	rtl/regs/atl_regs_bind.sv

# The header table is written from every macro of sw/atl_regs.h, each matched to the register
# map of the specification, so a macro or register missing on either side stops the build.
.PHONY: test-regs
test-regs:
	mkdir -p $(BUILD)/regs
	$(PYTHON) dv/unit/regs/hdr_table.py sw/atl_regs.h doc/interface.rst \
		$(BUILD)/regs/atl_regs_table.inc
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --timescale 1ns/100ps -Mdir $(BUILD)/regs/obj \
		--top-module tb_atl_regs -o tb_atl_regs -CFLAGS -I$(ROOT)/sw -CFLAGS -I$(BUILD)/regs \
		$(UNIT_FILES_regs) dv/unit/regs/tb_atl_regs.sv dv/unit/regs/atl_regs_hdr.c
	$(BUILD)/regs/obj/tb_atl_regs +verilator+seed+1 +verilator+rand+reset+2 $(call cov_file,$@)

TESTS += test-regs
