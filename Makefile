# Ishikawa-PKA build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/model \
	-CFLAGS -O1 -LDFLAGS -lcrypto --x-assign unique --x-initial unique
REF_SRC := dv/model/isk_ref_pkg.sv dv/model/isk_ref.c
RTL_V := $(shell sed -n 's/^rtl\//rtl\//p' rtl/isk_v.f)

.PHONY: all lint test elab ucode clean

all: lint test elab

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/top/top.mk)
include $(wildcard syn/syn.mk)
include $(wildcard dv/mutants/mutants.mk)

clean:
	rm -rf $(BUILD)
