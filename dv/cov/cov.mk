# Line, branch and cover-point coverage

COV_BUILD := $(BUILD)/cov
# Compile the slow-path files, which hold one function with a call per coverage point, at GCC's default
# level: at -O1 that one function takes GCC over an hour on the top-level testbench
COV_VL_FLAGS := --coverage-line --coverage-user -MAKEFLAGS OPT_FAST=-O1
COV_SIM_FLAGS := $(subst -CFLAGS -O1,,$(VL_SIM_FLAGS))
COV_TOP_FLAGS := $(subst -CFLAGS -O1,,$(TOP_SIM_FLAGS))
COV_MIN ?= 90
COV_TIMEOUT ?= 4800
COV_JOBS ?= 2
# Add to the per-change runs the 256-bit runs that reach cover points and microcode words they miss
# (dv/cov/rom_misses.txt lists the words this list does not fetch)
COV_TOP_V_RUNS ?= $(TOP_RUNS) verify.1.1 verify.1.2 field_raw.1.2 field_raw.1.3 even_order.1.0 modexp_pieces.1
COV_TOP_F_RUNS ?= $(TOP_F_RUNS) $(TOP_F_V_RUNS) keyed_operands.1 key_slots.1 rng_pause.1 modexp_pieces.1

# Unit simulators: top module, sources and extra flags, as in each unit.mk
COV_UNITS := alu ctx dma key mmul mmul_long opm pre regs ring scal_f scal_v seq_v seq_f
COV_TOP_alu := isk_alu_tb
COV_SRC_alu := $(REF_SRC) $(ALU_SRC)
COV_TOP_ctx := tb_ctx
COV_SRC_ctx := $(REF_SRC) $(CTX_SRC)
COV_TOP_dma := tb_isk_dma
COV_SRC_dma := $(DMA_SRC)
COV_TOP_key := tb_key
COV_SRC_key := $(KEY_SRC)
COV_TOP_mmul := tb_isk_mmul
COV_SRC_mmul := $(REF_SRC) $(MMUL_SRC)
COV_TOP_mmul_long := tb_isk_mmul_long
COV_SRC_mmul_long := $(REF_SRC) $(MMUL_LONG_SRC)
COV_FLAGS_mmul_long := -y rtl
COV_TOP_opm := isk_opm_tb
COV_SRC_opm := $(OPM_SRC)
COV_TOP_pre := tb_pre
COV_SRC_pre := $(REF_SRC) $(PRE_SRC)
COV_TOP_regs := isk_regs_tb
COV_SRC_regs := $(REGS_SRC)
COV_TOP_ring := isk_ring_tb
COV_SRC_ring := $(RING_SRC)
COV_TOP_scal_f := tb_scal
COV_SRC_scal_f := $(REF_SRC) $(SCAL_SRC)
COV_FLAGS_scal_f := -GFULL_BUILD=1
COV_TOP_scal_v := tb_scal
COV_SRC_scal_v := $(REF_SRC) $(SCAL_SRC)
COV_FLAGS_scal_v := -GFULL_BUILD=0
COV_TOP_seq_v := tb_isk_seq
COV_SRC_seq_v := $(SEQ_TB)
COV_TOP_seq_f := tb_isk_seq
COV_SRC_seq_f := $(SEQ_TB)
COV_FLAGS_seq_f := +define+SEQ_FULL

# Unit runs are unit.run, with the seeds of each unit.mk
COV_UNIT_RUNS ?= alu.1 ctx.1 dma.1 key.1 mmul.1 mmul_long.1 opm.1 pre.1 regs.1 regs.2 ring.1 ring.2 scal_f.1 scal_v.1 \
	seq_v.1 seq_f.1
COV_ARGS_dma.1 := +seed=$(DMA_SEED)
COV_ARGS_key.1 := +verilator+seed+11
COV_ARGS_mmul.1 := +verilator+seed+1
COV_ARGS_mmul_long.1 := +verilator+seed+1 +seed=1
COV_ARGS_regs.1 := +seed=1
COV_ARGS_regs.2 := +seed=2
COV_ARGS_ring.1 := +seed=1
COV_ARGS_ring.2 := +seed=2
COV_ARGS_seq_v.1 := +verilator+seed+7
COV_ARGS_seq_f.1 := +verilator+seed+7

COV_SIMS := $(foreach unit,$(COV_UNITS),$(COV_BUILD)/sim/$(unit)/Vsim) $(COV_BUILD)/sim/top_v/Vtb \
	$(COV_BUILD)/sim/top_f/Vtb
COV_LOGS = $(addprefix $(COV_BUILD)/runs/unit/,$(addsuffix .log,$(COV_UNIT_RUNS))) \
	$(addprefix $(COV_BUILD)/runs/v/,$(addsuffix .log,$(COV_TOP_V_RUNS))) \
	$(addprefix $(COV_BUILD)/runs/f/,$(addsuffix .log,$(COV_TOP_F_RUNS)))

.PHONY: coverage coverage-sims coverage-report

define cov_unit_sim
$(COV_BUILD)/sim/$(1)/Vsim: $(COV_SRC_$(1)) rtl/isk_defs.vh
	@echo "coverage: building unit $(1)"
	@mkdir -p $$(@D)
	@$(VERILATOR) $(COV_SIM_FLAGS) $(COV_VL_FLAGS) -j 2 -Idv/chk -Idv/unit/common $(COV_FLAGS_$(1)) --top-module $(COV_TOP_$(1)) \
		-Mdir $$(@D) -o Vsim $(COV_SRC_$(1)) > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }
endef
$(foreach unit,$(COV_UNITS),$(eval $(call cov_unit_sim,$(unit))))

# A unit run passes on a zero exit and a last result line with no failure
define cov_unit_run
$(COV_BUILD)/runs/unit/$(1).log: $(COV_BUILD)/sim/$(basename $(1))/Vsim
	@echo "coverage: running unit $(1)"
	@mkdir -p $$(@D); rm -f $$(@:.log=.dat)
	@if $$< $(COV_ARGS_$(1)) +verilator+coverage+file+$$(@:.log=.dat) > $$@.tmp 2>&1 && \
		grep -E '^([a-z-]+: )?[0-9]+ passed, [0-9]+ failed$$$$' $$@.tmp | tail -1 | grep -q ', 0 failed$$$$'; \
	then result=PASS; else result=FAIL; fi; \
	mv $$@.tmp $$@; echo $$$$result > $$(@:.log=.result); \
	echo "coverage: $$$$result unit $(1)"; if [ $$$$result = FAIL ]; then tail -5 $$@; fi
endef
$(foreach run,$(COV_UNIT_RUNS),$(eval $(call cov_unit_run,$(run))))

$(COV_BUILD)/sim/top_v/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	@echo "coverage: building isk_top_v"
	@mkdir -p $(@D)
	@$(VERILATOR) $(COV_TOP_FLAGS) $(COV_VL_FLAGS) +define+ISK_ROM_TRACE -Mdir $(@D) -f rtl/isk_v.f $(REF_SRC) $(TOP_TB_SRC) $(TOP_C_SRC) \
		-o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(COV_BUILD)/sim/top_f/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(wildcard rtl/*.v) rtl/isk_defs.vh rtl/isk_f.f
	@echo "coverage: building isk_top_f"
	@mkdir -p $(@D)
	@$(VERILATOR) $(COV_TOP_FLAGS) $(COV_VL_FLAGS) +define+ISK_ROM_TRACE +define+ISK_BUILD_F -Mdir $(@D) -f rtl/isk_f.f $(REF_SRC) \
		$(TOP_TB_SRC) $(TOP_C_SRC) -o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(COV_BUILD)/runs/v/%.log: $(COV_BUILD)/sim/top_v/Vtb
	@mkdir -p $(@D); rm -f $(@:.log=.dat) $(@:.log=.rom)
	$(call top_run,$(COV_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS) +verilator+coverage+file+$(@:.log=.dat) +ROM_TRACE=$(@:.log=.rom),$(COV_BUILD)/sim/top_v/Vtb)

$(COV_BUILD)/runs/f/%.log: $(COV_BUILD)/sim/top_f/Vtb
	@mkdir -p $(@D); rm -f $(@:.log=.dat) $(@:.log=.rom)
	$(call top_run,$(COV_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS) +verilator+coverage+file+$(@:.log=.dat) +ROM_TRACE=$(@:.log=.rom),$(COV_BUILD)/sim/top_f/Vtb)

# Build the simulators one at a time, each with two compile jobs
coverage-sims:
	@$(MAKE) --no-print-directory -j1 $(COV_SIMS)

# Build and run everything COV_JOBS at a time, then merge and report
coverage:
	@rm -rf $(COV_BUILD)/runs
	@mkdir -p $(COV_BUILD)/runs/unit $(COV_BUILD)/runs/v $(COV_BUILD)/runs/f
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(COV_JOBS) $(COV_LOGS); \
	echo "coverage: runs took $$(( $$(date +%s) - begin )) s"
	@$(MAKE) --no-print-directory coverage-report

# Merge and report the runs of the lists as they stand. A top-level run that dv/known_failures.txt lists for
# its build (runs/v is build V, runs/f build F) does not fail the target, but its data must still be there.
coverage-report:
	@rm -f $(COV_BUILD)/merged.dat $(COV_BUILD)/report.txt
	@failed=0; known=0; dats=""; \
	for log in $(COV_LOGS); do \
		run=$$(basename $$log .log); \
		case $$log in */runs/v/*) build=V;; */runs/f/*) build=F;; *) build=none;; esac; \
		if ! grep -qx PASS $${log%.log}.result 2>/dev/null; then \
			if awk -v b=$$build -v r="$$run" '$$1 == b && $$2 == r {found = 1} END {exit !found}' dv/known_failures.txt; then \
				known=$$((known + 1)); echo "coverage: FAIL $$log (known issue of build $$build)"; \
			else failed=$$((failed + 1)); echo "coverage: FAIL $$log"; fi; \
		fi; \
		if [ -s $${log%.log}.dat ]; then dats="$$dats $${log%.log}.dat"; \
		else failed=$$((failed + 1)); echo "coverage: no coverage data from $$log"; fi; \
	done; \
	echo "coverage: $$(wc -w <<< "$(COV_LOGS)") runs, $$known known failures, $$failed failures"; \
	echo "coverage: merging $$(wc -w <<< "$$dats") data files"; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $$dats || failed=$$((failed + 1)); \
	python3 dv/cov/cov_report.py --data $(COV_BUILD)/merged.dat --exclusions dv/cov/exclusions.txt \
		--plan doc/test_plan.rst --misses dv/cov/cover_misses.txt --min $(COV_MIN) rtl/isk_v.f rtl/isk_f.f --runs $$dats \
		> $(COV_BUILD)/report.txt; \
	status=$$?; cat $(COV_BUILD)/report.txt; \
	if [ $$status -ne 0 ]; then echo "coverage: report check failed"; failed=$$((failed + 1)); fi; \
	traces=""; \
	for log in $(COV_LOGS); do \
		if [[ $$log == */unit/* ]]; then continue; fi; \
		if [ -f $${log%.log}.rom ]; then traces="$$traces $${log%.log}.rom"; \
		else failed=$$((failed + 1)); echo "coverage: no ROM trace from $$log"; fi; \
	done; \
	echo "coverage: merging $$(wc -w <<< "$$traces") ROM traces"; \
	python3 dv/cov/isk_rom_words.py --check dv/chk/isk_cover_chk.sv --unreachable --misses dv/cov/rom_misses.txt \
		$$traces \
		> $(COV_BUILD)/rom_words.txt || { echo "coverage: ROM word report failed"; failed=$$((failed + 1)); }; \
	sed -n '1,/^Reachable words never fetched/p' $(COV_BUILD)/rom_words.txt; \
	echo "coverage: ROM words in $(COV_BUILD)/rom_words.txt"; \
	echo "coverage: report in $(COV_BUILD)/report.txt"; \
	test $$failed -eq 0
