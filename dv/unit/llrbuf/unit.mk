LLRBUF_BUILD := $(BUILD)/llrbuf
UNIT_FILES_llrbuf := rtl/pkg/atl_pkg.sv rtl/if/atl_axis_if.sv rtl/if/atl_slot_if.sv \
  rtl/if/atl_llr_rd_if.sv rtl/if/atl_evt_if.sv rtl/if/atl_pwr_if.sv \
  rtl/lib/atl_fakeram_256x128.sv rtl/lib/atl_ram_1p.sv rtl/llrbuf/atl_llrbuf.sv
CHK_FILES_llrbuf := rtl/llrbuf/atl_llrbuf_chk.sv rtl/llrbuf/atl_llrbuf_bind.sv \
  rtl/lib/atl_ram_1p_chk.sv rtl/lib/atl_ram_1p_bind.sv
TB_FILES_llrbuf := dv/unit/llrbuf/tb_atl_llrbuf.sv

TESTS += test-llrbuf
.PHONY: test-llrbuf

$(LLRBUF_BUILD)/Vtb_atl_llrbuf: $(UNIT_FILES_llrbuf) $(CHK_FILES_llrbuf) $(TB_FILES_llrbuf)
	mkdir -p $(LLRBUF_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module tb_atl_llrbuf --Mdir $(LLRBUF_BUILD) \
	  -o Vtb_atl_llrbuf $(UNIT_FILES_llrbuf) $(CHK_FILES_llrbuf) $(TB_FILES_llrbuf)

test-llrbuf: $(LLRBUF_BUILD)/Vtb_atl_llrbuf
	cd $(LLRBUF_BUILD) && ./Vtb_atl_llrbuf $(call cov_file,$@)
