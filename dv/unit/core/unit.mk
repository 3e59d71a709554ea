CORE_BUILD := $(BUILD)/core
# Random codewords per N and L and planted codes, 56 for the full run, which also takes every
# PDCCH (A, AL) pair instead of a spread
CORE_COUNT ?= 8
CORE_SEED ?= 1
CORE_FULL := $(shell test $(CORE_COUNT) -ge 24 && echo 1)
CORE_MODEL := PYTHONPATH=$(ROOT)/dv/model $(PYTHON) -m atl_model.vectors core
# UCI codewords with PC leaves per N and L, and planted codes whose PC leaf waits for a commit
CORE_UCI := PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/unit/core/uci_vectors.py \
  --count $(CORE_COUNT) --planted $(CORE_COUNT) --seed $(CORE_SEED)

UNIT_FILES_core := rtl/if/atl_psum_if.sv rtl/sc/atl_sc_pe.sv rtl/sc/atl_sc_mem.sv \
  rtl/sc/atl_sc_node.sv rtl/sc/atl_sc.sv rtl/psum/atl_psum.sv rtl/core/atl_core.sv
CHK_FILES_core := rtl/sc/atl_sc_chk.sv rtl/sc/atl_sc_bind.sv rtl/psum/atl_psum_chk.sv \
  rtl/psum/atl_psum_bind.sv
TB_FILES_core := dv/unit/core/atl_core_tb.sv

CORE_SOURCES := $(shell cat rtl/core/atl_core.f)
CORE_OTHER_CHK := rtl/path/atl_path_chk.sv rtl/path/atl_path_bind.sv rtl/crc/atl_crc_chk.sv \
  rtl/crc/atl_crc_bind.sv

# Vector sets: random codewords for every N and L, planted node structure, PDCCH pairs, then
# the corner cases
CORE_SETS := $(foreach n,5 6 7 8 9,$(foreach l,2 4 8,random-$(n)-$(l))) planted pairs \
  saturated zero chan127 chanzero sat4095 kmin kmax

TESTS += test-core test-core-small
.PHONY: test-core test-core-small

$(CORE_BUILD)/Vatl_core_tb: $(CORE_SOURCES) $(CHK_FILES_core) $(CORE_OTHER_CHK) \
    $(TB_FILES_core) rtl/core/atl_core.f
	mkdir -p $(CORE_BUILD)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module atl_core_tb --Mdir $(CORE_BUILD)/obj \
	  -o ../Vatl_core_tb $(CORE_SOURCES) $(CHK_FILES_core) $(CORE_OTHER_CHK) \
	  $(TB_FILES_core)

core_set_args = $(if $(filter random-%,$(1)),--count $(CORE_COUNT) \
  --n-log2 $(word 2,$(subst -, ,$(1))) --lsize $(word 3,$(subst -, ,$(1))),$(if \
  $(filter planted,$(1)),--count $(CORE_COUNT) --mode planted,$(if \
  $(filter pairs,$(1)),--mode pairs $(if $(CORE_FULL),,--spread),--count 8 --mode $(1))))

test-core: $(CORE_BUILD)/Vatl_core_tb
	mkdir -p $(CORE_BUILD)/vectors
	$(foreach set,$(CORE_SETS),$(CORE_MODEL) --out $(CORE_BUILD)/vectors/$(set).txt \
	  --seed $(CORE_SEED) $(call core_set_args,$(set)) &&) true
	PYTHONPATH=$(ROOT)/dv/model $(PYTHON) dv/unit/core/core_corners.py \
	  --out $(CORE_BUILD)/vectors/ceiling.txt --count 4 --seed $(CORE_SEED)
	$(CORE_UCI) --out $(CORE_BUILD)/vectors/uci.txt
	cat $(foreach set,$(CORE_SETS) ceiling uci,$(CORE_BUILD)/vectors/$(set).txt) > $(CORE_BUILD)/vectors.txt
	$(CORE_BUILD)/Vatl_core_tb +vectors=$(CORE_BUILD)/vectors.txt $(call cov_file,$@)

# Reduced build, L_MAX = 4 and N_MAX = 256, as laid out by the flow
CORE_SMALL_SETS := $(foreach n,5 6 7 8,$(foreach l,2 4,random-$(n)-$(l)))

$(CORE_BUILD)/small/Vatl_core_tb: $(CORE_SOURCES) $(CHK_FILES_core) \
    $(CORE_OTHER_CHK) $(TB_FILES_core) rtl/core/atl_core.f
	mkdir -p $(CORE_BUILD)/small
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -j 2 --top-module atl_core_tb -GL_MAX=4 -GN_MAX=256 \
	  --Mdir $(CORE_BUILD)/small/obj -o ../Vatl_core_tb $(CORE_SOURCES) \
	  $(CHK_FILES_core) $(CORE_OTHER_CHK) $(TB_FILES_core)

test-core-small: $(CORE_BUILD)/small/Vatl_core_tb
	mkdir -p $(CORE_BUILD)/small/vectors
	$(foreach set,$(CORE_SMALL_SETS),$(CORE_MODEL) --out $(CORE_BUILD)/small/vectors/$(set).txt \
	  --seed $(CORE_SEED) $(call core_set_args,$(set)) &&) true
	$(CORE_UCI) --n-max 256 --l-max 4 --out $(CORE_BUILD)/small/vectors/uci.txt
	cat $(foreach set,$(CORE_SMALL_SETS) uci,$(CORE_BUILD)/small/vectors/$(set).txt) \
	  > $(CORE_BUILD)/small/vectors.txt
	$(CORE_BUILD)/small/Vatl_core_tb +vectors=$(CORE_BUILD)/small/vectors.txt $(call cov_file,$@)
