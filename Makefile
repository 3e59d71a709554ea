# Antlia-SCL build and test entry points
SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
PYTHON ?= python3
export TMPDIR ?= /tmp

VERILATOR ?= verilator
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -O2 --x-assign unique --x-initial unique
RTL_F := rtl/atl.f

.PHONY: all lint test elab mutants model synth pnr clean

all: lint test elab

TESTS :=
include $(wildcard dv/model/unit.mk dv/unit/*/unit.mk dv/tb/unit.mk)

test: $(TESTS)

clean:
	rm -rf $(BUILD)
