UNIT_FILES_crc := rtl/crc/atl_crc.sv
CRC_CHK_FILES := rtl/crc/atl_crc_chk.sv rtl/crc/atl_crc_bind.sv
CRC_IF_FILES := rtl/if/atl_crc_ctl_if.sv rtl/if/atl_surv_if.sv rtl/if/atl_metric_if.sv \
  rtl/if/atl_cons_rd_if.sv
CRC_SIZES := 8 2

.PHONY: test-crc
test-crc:
	@mkdir -p $(BUILD)/crc
	@set -e -o pipefail; for size in $(CRC_SIZES); do \
	  echo "atl_crc at L_MAX $$size"; \
	  $(PYTHON) dv/unit/crc/gen_crc_vectors.py --seed 7 --jobs 400 --l-max $$size \
	    --out $(BUILD)/crc/vectors_$$size.txt; \
	  $(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --Mdir $(BUILD)/crc/obj_$$size \
	    --top-module atl_crc_tb -GL_MAX=$$size -o atl_crc_tb rtl/pkg/atl_pkg.sv \
	    rtl/pkg/atl_tables_pkg.sv $(CRC_IF_FILES) $(UNIT_FILES_crc) $(CRC_CHK_FILES) \
	    dv/unit/crc/atl_crc_tb.sv > $(BUILD)/crc/build_$$size.log 2>&1 \
	    || { tail -40 $(BUILD)/crc/build_$$size.log; exit 1; }; \
	  $(BUILD)/crc/obj_$$size/atl_crc_tb +verilator+seed+1 \
	    +vectors=$(BUILD)/crc/vectors_$$size.txt $(call cov_file,$@.$$size) | tee $(BUILD)/crc/run_$$size.log; \
	  grep -q '^[0-9]* passed, 0 failed$$' $(BUILD)/crc/run_$$size.log; \
	done

TESTS += test-crc
