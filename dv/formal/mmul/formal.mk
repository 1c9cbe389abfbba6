# Multiplier lane proof

FORMAL_MMUL_BUILD := $(BUILD)/formal_mmul
FORMAL_MMUL_TASKS := digit array mi cios_low cios cios_bound control cover lane long
FORMAL_MMUL_TIMEOUT ?= 900
FORMAL_MMUL_PRODUCT_SRC := dv/formal/mmul/isk_mmul_formal_pkg.sv dv/formal/mmul/isk_mmul_product_check.sv
FORMAL_MMUL_LONG_SRC := $(addprefix rtl/,isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v \
	isk_ram_sp.v isk_mmul_tacc.v isk_mmul_lrow.v isk_mmul_lmove.v isk_mmul_lctx.v isk_mmul_long.v \
	isk_mmul_phase.v isk_mmul_lane.v) \
	dv/formal/mmul/isk_mmul_long_formal.sv dv/formal/mmul/isk_mmul_long_sim.sv

FORMAL += formal-mmul

.PHONY: formal-mmul
formal-mmul:
	@mkdir -p $(FORMAL_MMUL_BUILD)
	@echo "formal-mmul: one lane, 8-bit words, two-word moduli; digit, array, quotient and recurrence facts, then control, cover and lane bounded at 67 steps, and the word product sum over every 16-bit factor pair; long: one LMUL at N = 9 words (three rows) with fixed m, B, long context and store values and a free low word of A, bounded at 248 steps, and the same assertions in a Verilator run on 2000 random LMULs"
	$(call sby_suite,$(FORMAL_MMUL_RESULTS))

# Tasks run side by side in the caller's job pool, the longest first
FORMAL_MMUL_ORDER := long cios lane mi cover product control array digit long_sim cios_low cios_bound
FORMAL_MMUL_RESULTS = $(addprefix $(FORMAL_MMUL_BUILD)/,$(addsuffix .result,$(filter $(FORMAL_MMUL_TASKS) product long_sim, \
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

# Run the long task's assertions in Verilator on random moduli, operands, contexts and values
$(FORMAL_MMUL_BUILD)/long_sim.result:
	@echo "formal-mmul: long_sim started, the long task's harness on 2000 random LMULs"; \
	begin=$$(date +%s); \
	if $(VERILATOR) --binary --timing --assert -Wno-fatal -CFLAGS -O1 -Irtl --top-module isk_mmul_long_sim \
			-Mdir $(FORMAL_MMUL_BUILD)/long_sim -o Vsim $(FORMAL_MMUL_LONG_SRC) > $(FORMAL_MMUL_BUILD)/long_sim.log 2>&1 && \
		timeout $(FORMAL_MMUL_TIMEOUT) $(FORMAL_MMUL_BUILD)/long_sim/Vsim +verilator+rand+reset+2 +verilator+seed+1 \
			>> $(FORMAL_MMUL_BUILD)/long_sim.log 2>&1 && \
		grep -q '^isk_mmul_long_sim: PASS, 2000 runs' $(FORMAL_MMUL_BUILD)/long_sim.log; then \
		echo "formal-mmul: long_sim passed in $$(( $$(date +%s) - begin )) s, $$(grep -o '[0-9]* squares.*' $(FORMAL_MMUL_BUILD)/long_sim.log)"; \
		echo PASS > $@; \
	else \
		echo "formal-mmul: long_sim FAILED, see $(FORMAL_MMUL_BUILD)/long_sim.log"; \
		echo FAIL > $@; \
	fi
