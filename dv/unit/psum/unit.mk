UNIT_FILES_psum := rtl/lib/atl_clkgate.sv rtl/psum/atl_psum.sv
PSUM_CHK_FILES := rtl/psum/atl_psum_chk.sv rtl/psum/atl_psum_bind.sv
PSUM_IF_FILES := rtl/if/atl_psum_if.sv rtl/if/atl_surv_if.sv
PSUM_SIZES := 8 2

.PHONY: test-psum
test-psum:
	@mkdir -p $(BUILD)/psum
	@set -e -o pipefail; for size in $(PSUM_SIZES); do \
	  $(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(BUILD)/psum/obj_$$size \
	    --top-module atl_psum_tb -GL_MAX=$$size -o atl_psum_tb rtl/pkg/atl_pkg.sv \
	    $(PSUM_IF_FILES) $(UNIT_FILES_psum) $(PSUM_CHK_FILES) dv/unit/psum/atl_psum_tb.sv \
	    > $(BUILD)/psum/build_$$size.log 2>&1 || { tail -40 $(BUILD)/psum/build_$$size.log; exit 1; }; \
	  $(BUILD)/psum/obj_$$size/atl_psum_tb +verilator+seed+1 $(call cov_file,$@.$$size) | tee $(BUILD)/psum/run_$$size.log; \
	  grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/psum/run_$$size.log; \
	done

TESTS += test-psum
