# Multiplier lane proof

SBY ?= sby
FORMAL_MMUL_BUILD := $(BUILD)/formal_mmul
FORMAL_MMUL_TASKS := digit array mi cios_low cios cios_bound control cover lane
FORMAL_MMUL_TIMEOUT ?= 420
FORMAL_MMUL_PRODUCT_SRC := dv/formal/mmul/isk_mmul_formal_pkg.sv dv/formal/mmul/isk_mmul_product_check.sv

FORMAL += formal-mmul

.PHONY: formal-mmul
formal-mmul:
	@mkdir -p $(FORMAL_MMUL_BUILD)
	@echo "formal-mmul: one lane, 8-bit words, two-word moduli; digit, array, quotient and recurrence facts, then control, cover and lane bounded at 67 steps, and the word product sum over every 16-bit factor pair"
	@pass=0; fail=0; \
	for task in $(FORMAL_MMUL_TASKS); do \
		echo "formal-mmul: $$task started"; \
		begin=$$(date +%s); \
		if timeout $(FORMAL_MMUL_TIMEOUT) $(SBY) -f -d $(FORMAL_MMUL_BUILD)/$$task dv/formal/mmul/isk_mmul_lane.sby $$task \
			> $(FORMAL_MMUL_BUILD)/$$task.log 2>&1 && grep -q '^PASS' $(FORMAL_MMUL_BUILD)/$$task/status; then \
			echo "formal-mmul: $$task passed in $$(( $$(date +%s) - begin )) s"; \
			pass=$$((pass + 1)); \
		else \
			echo "formal-mmul: $$task FAILED ($$(cat $(FORMAL_MMUL_BUILD)/$$task/status 2>/dev/null || echo no status, time-out or error)), see $(FORMAL_MMUL_BUILD)/$$task.log"; \
			fail=$$((fail + 1)); \
		fi; \
	done; \
	echo "formal-mmul: product started, the word product sum against x y for all 2^32 pairs of 16-bit factors"; \
	begin=$$(date +%s); \
	if $(VERILATOR) --binary -Wno-fatal -CFLAGS -O2 --top-module isk_mmul_product_check \
			-Mdir $(FORMAL_MMUL_BUILD)/product -o Vproduct $(FORMAL_MMUL_PRODUCT_SRC) > $(FORMAL_MMUL_BUILD)/product.log 2>&1 && \
		timeout $(FORMAL_MMUL_TIMEOUT) $(FORMAL_MMUL_BUILD)/product/Vproduct >> $(FORMAL_MMUL_BUILD)/product.log 2>&1 && \
		grep -qx 'product: PASS, 4294967296 pairs' $(FORMAL_MMUL_BUILD)/product.log; then \
		echo "formal-mmul: product passed in $$(( $$(date +%s) - begin )) s"; \
		pass=$$((pass + 1)); \
	else \
		echo "formal-mmul: product FAILED, see $(FORMAL_MMUL_BUILD)/product.log"; \
		fail=$$((fail + 1)); \
	fi; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0
