UNIT_FILES_path := rtl/path/atl_path_sort.sv rtl/path/atl_path.sv
PATH_CHK_FILES := rtl/path/atl_path_chk.sv rtl/path/atl_path_bind.sv
PATH_TB_FILES := dv/unit/path/atl_path_env.sv dv/unit/path/atl_path_tb.sv
PATH_IF_FILES := rtl/if/atl_leaf_if.sv rtl/if/atl_surv_if.sv rtl/if/atl_metric_if.sv

.PHONY: test-path
test-path:
	@mkdir -p $(BUILD)/path
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(BUILD)/path/obj --top-module atl_path_tb \
	  -o atl_path_tb rtl/pkg/atl_pkg.sv $(PATH_IF_FILES) $(UNIT_FILES_path) $(PATH_CHK_FILES) \
	  $(PATH_TB_FILES) > $(BUILD)/path/build.log 2>&1 || { tail -40 $(BUILD)/path/build.log; exit 1; }
	$(BUILD)/path/obj/atl_path_tb +verilator+seed+1 $(call cov_file,$@) | tee $(BUILD)/path/run.log
	@grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/path/run.log

TESTS += test-path
