# Microcode assembly and program checks

UCODE_BUILD ?= $(BUILD)/ucode
UCODE_SRC := $(wildcard rtl/ucode/*.uc)
UCODE_FLAGS ?=

.PHONY: test-ucode test-ucode-quick ucode

TESTS += test-ucode

# Regenerate the committed ROM and entry table
ucode:
	python3 tools/isk_ucasm.py --out rtl

test-ucode:
	mkdir -p $(UCODE_BUILD)
	python3 tools/isk_ucasm.py --out $(UCODE_BUILD) --listing $(UCODE_BUILD)/listing.txt
	diff -u rtl/isk_ucode_rom.v $(UCODE_BUILD)/isk_ucode_rom.v
	diff -u rtl/isk_ucode_entry.v $(UCODE_BUILD)/isk_ucode_entry.v
	python3 dv/unit/ucode/test_ucode.py --rom rtl/isk_ucode_rom.v --entry rtl/isk_ucode_entry.v \
	  $(UCODE_FLAGS)

# Fewer digests and cases per curve, for iterating on the programs
test-ucode-quick:
	$(MAKE) test-ucode UCODE_FLAGS="--quick $(UCODE_FLAGS)"
