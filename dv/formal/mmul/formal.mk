# Multiplier lane proof

FORMAL_MMUL_BUILD := $(BUILD)/formal_mmul
FORMAL_MMUL_TASKS := digit array mi cios_low cios cios_bound control cover lane
FORMAL_MMUL_TIMEOUT ?= 420
FORMAL_MMUL_PRODUCT_SRC := dv/formal/mmul/isk_mmul_formal_pkg.sv dv/formal/mmul/isk_mmul_product_check.sv

FORMAL += formal-mmul

.PHONY: formal-mmul
formal-mmul:
	@mkdir -p $(FORMAL_MMUL_BUILD)
	@echo "formal-mmul: one lane, 8-bit words, two-word moduli; digit, array, quotient and recurrence facts, then control, cover and lane bounded at 67 steps, and the word product sum over every 16-bit factor pair"
	$(call sby_suite,$(FORMAL_MMUL_RESULTS))

# Tasks run side by side in the caller's job pool, the longest first
FORMAL_MMUL_ORDER := cios lane mi cover product control array digit cios_low cios_bound
FORMAL_MMUL_RESULTS = $(addprefix $(FORMAL_MMUL_BUILD)/,$(addsuffix .result,$(filter $(FORMAL_MMUL_TASKS) product, \
	$(FORMAL_MMUL_ORDER)) $(filter-out $(FORMAL_MMUL_ORDER),$(FORMAL_MMUL_TASKS))))

$(FORMAL_MMUL_BUILD)/%.result:
	$(call sby_task,formal-mmul,$(FORMAL_MMUL_BUILD),dv/formal/mmul/isk_mmul_lane.sby,$(FORMAL_MMUL_TIMEOUT))

$(FORMAL_MMUL_BUILD)/product.result:
	@echo "formal-mmul: product started, the word product sum against x y for all 2^32 pairs of 16-bit factors"; \
	begin=$$(date +%s); \
	if $(VERILATOR) --binary -Wno-fatal -CFLAGS -O2 --top-module isk_mmul_product_check \
			-Mdir $(FORMAL_MMUL_BUILD)/product -o Vproduct $(FORMAL_MMUL_PRODUCT_SRC) > $(FORMAL_MMUL_BUILD)/product.log 2>&1 && \
		timeout $(FORMAL_MMUL_TIMEOUT) $(FORMAL_MMUL_BUILD)/product/Vproduct >> $(FORMAL_MMUL_BUILD)/product.log 2>&1 && \
		grep -qx 'product: PASS, 4294967296 pairs' $(FORMAL_MMUL_BUILD)/product.log; then \
		echo "formal-mmul: product passed in $$(( $$(date +%s) - begin )) s"; \
		echo PASS > $@; \
	else \
		echo "formal-mmul: product FAILED, see $(FORMAL_MMUL_BUILD)/product.log"; \
		echo FAIL > $@; \
	fi
