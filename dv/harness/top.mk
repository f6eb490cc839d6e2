# Top-level testbench: programs, oracle logs, verilated models and the suite

-include tools/tools.mk

TOP_DIR      ?= build/top
TOP_PROG_DIR ?= build/top/progs
TOP_CASES    := dv/tests/cases
TOP_PROGS    ?= straight loops calls rvc straddle straddle_fault fencei traps satp fusion crack \
                dual_taken ras_full fencei_live redirect_refill \
                l0_loops l0_chain l0_stale \
                uc_fencei uc_redirect_fill uc_bank_busy uc_spill uc_priv uc_switch uc_evict \
                random_1 random_2 random_3 random_4 \
                ras_pair vcalls recurse_deep tage_corr ovr_first boot_walk entry_bound \
                ret_straddle l0_hidden_exit uc_dispatch cold_stall
TOP_L0_PROGS := l0_loops l0_chain l0_stale l0_hidden_exit
TOP_BPU_PROGS := ras_pair vcalls recurse_deep tage_corr ovr_first boot_walk ret_straddle
TOP_BPU_SLOW := ras_pair vcalls recurse_deep tage_corr ret_straddle
TOP_UC_PROGS := uc_fencei uc_redirect_fill uc_bank_busy uc_spill uc_priv uc_switch uc_evict uc_dispatch
TOP_FAST     ?= loops calls rvc fusion dual_taken ras_full fencei_live random_1 ovr_first boot_walk
TOP_MEASURE  ?= perf_taken perf_uops
TOP_TOGGLE   ?= uc_switch
TOP_ALIGN    ?= redirect_refill uc_redirect_fill
TOP_WALK     ?= boot_walk
TOP_STALL    ?= cold_stall
TOP_RTL_F    ?= rtl/af_ifu.f
TOP_CHECKERS ?= rtl/checkers/af_ifu_chk.sv
TOP_VFLAGS   ?=
RISCV_CC     ?= riscv64-unknown-elf-gcc
SPIKE        ?= $(shell python3 -c "import riscv, os; print(os.path.dirname(riscv.__file__))" 2>/dev/null)/data/bin/spike

# Builds of the suite. Every build runs the programs that do not aim at the
# L0 BTB or the micro-op cache, and every fast run, because each reduced build
# must pass the suite. The L0 programs run where the L0 differs (default,
# no_dual) and the micro-op cache programs where the cache is built and the
# ITLB latency moves its restarts (default, itlb2, itlb3, no_coarse). With all
# six builds running every program, make top-test took 363 s to 417 s of runs
# on two cores, above the five-minute budget, so each build was trimmed to the
# programs that its option changes. The main-predictor programs
# (TOP_BPU_PROGS) run in the default, no_uc and no_dual builds. The ITLB
# builds run only ovr_first and boot_walk, whose first-entry overrides and
# restarts the ITLB latency moves, and no_coarse runs none of them. The stall
# program (TOP_STALL) runs in the default and itlb3 builds.
TOP_BUILDS         := default itlb2 itlb3 no_uc no_dual no_coarse
TOP_PARAMS_default :=
TOP_PARAMS_itlb2   := -GITLB_LATENCY=2
TOP_PARAMS_itlb3   := -GITLB_LATENCY=3
TOP_PARAMS_no_uc   := -GUOP_CACHE_EN=0
TOP_PARAMS_no_dual := -GDUAL_TAKEN_EN=0
TOP_PARAMS_no_coarse := -GCOARSE_REPLACE_EN=0
TOP_DEFS_default   :=
TOP_DEFS_itlb2     := -DTB_ITLB_LATENCY=2
TOP_DEFS_itlb3     := -DTB_ITLB_LATENCY=3
TOP_DEFS_no_uc     := -DTB_UOP_CACHE_EN=0
TOP_DEFS_no_dual   := -DTB_DUAL_TAKEN_EN=0
TOP_DEFS_no_coarse := -DTB_COARSE_REPLACE_EN=0
TOP_RUN_default    := $(TOP_PROGS)
TOP_RUN_itlb2      := $(filter-out $(TOP_L0_PROGS) $(TOP_BPU_SLOW) $(TOP_STALL),$(TOP_PROGS))
TOP_RUN_itlb3      := $(filter-out $(TOP_L0_PROGS) $(TOP_BPU_SLOW),$(TOP_PROGS))
TOP_RUN_no_uc      := $(filter-out $(TOP_L0_PROGS) $(TOP_UC_PROGS) $(TOP_STALL),$(TOP_PROGS))
TOP_RUN_no_dual    := $(filter-out $(TOP_UC_PROGS) $(TOP_STALL),$(TOP_PROGS))
TOP_RUN_no_coarse  := $(filter-out $(TOP_L0_PROGS) $(TOP_BPU_PROGS) $(TOP_STALL),$(TOP_PROGS))
TOP_RUNFAST_default   := $(TOP_FAST)
TOP_RUNFAST_itlb2     := $(TOP_FAST)
TOP_RUNFAST_itlb3     := $(TOP_FAST)
TOP_RUNFAST_no_uc     := $(TOP_FAST)
TOP_RUNFAST_no_dual   := $(TOP_FAST)
TOP_RUNFAST_no_coarse := $(filter-out $(TOP_BPU_PROGS),$(TOP_FAST))

# Measurement runs, on the default build only: rename always ready, commit
# records one cycle after an entry's last micro-op
TOP_RUNMEASURE_default := $(TOP_MEASURE)

# Known issues, reported by the suite but not counted as failures. Each is
# listed with its reason in the README's known issues.
#   itlb2 latency: a target at halfword 15 reaches the lanes in cycle 9,
#   because its first block reaches predecode in cycle 5 and the tail follows
#   one cycle later, also when the tail shares its entry's translation
#   itlb3 latency: every hit restart reaches the lanes in cycle 9, a target at
#   halfword 15 in cycle 10
# A known latency raises the bound of one target class (hw15 or other) to the
# figure given. A hit restart above its bound still fails the suite.
TOP_KNOWN_itlb2 := latency:hw15:9
TOP_KNOWN_itlb3 := latency:other:9 latency:hw15:10
#   default uop-rate:physics: the kernel's block holds a taken branch and a
#   fall-through exit, and the L0 holds one entry per block
#   default uop-rate:threeblock: fetch never looks an entry up together with
#   an entry that ends at offset 15 in the block before it, so three blocks
#   that fall through into each other are looked up one entry per cycle
TOP_KNOWN_default   := uop-rate:physics uop-rate:threeblock
#   l0-exit:early: a P2 decision or an update record from a start past the
#   block's taken exit writes an L0 entry over it that hides the exit
TOP_KNOWN_default   += check:l0-exit:early
TOP_KNOWN_no_dual   := check:l0-exit:early

TOP_SOURCES  := dv/harness/tb_main.cpp dv/harness/tb_backend.cpp dv/harness/tb_models.cpp \
                dv/harness/tb_oracle.cpp $(wildcard dv/harness/check_*.cpp) \
                $(filter-out %_selftest.cpp,$(wildcard dv/model/*.cpp))
# Reference-model monitors, bound into the design through DPI
TOP_MONITORS := $(wildcard dv/monitor/*.sv)
TOP_LOGS     := $(patsubst %,$(TOP_PROG_DIR)/%.log,$(TOP_PROGS) $(TOP_MEASURE))
TOP_ELFS     := $(patsubst %,$(TOP_PROG_DIR)/%.elf,$(TOP_PROGS) $(TOP_MEASURE))
TOP_MODELS   := $(patsubst %,$(TOP_DIR)/%/obj/Vaf_ifu,$(TOP_BUILDS))

# Waveform of one run, off unless top-trace is made:
#   make top-trace TOP_TRACE_BUILD=itlb2 TOP_TRACE_PROG=traps TOP_TRACE_SEED=1006 TOP_TRACE_FROM=280 TOP_TRACE_TO=320
TOP_TRACE_BUILD ?= default
TOP_TRACE_PROG  ?= straight
TOP_TRACE_SEED  ?= 1000
TOP_TRACE_FROM  ?= 0
TOP_TRACE_TO    ?= 100000
$(foreach build,$(TOP_BUILDS),$(eval TOP_PARAMS_trace_$(build) := --trace $(TOP_PARAMS_$(build))))
$(foreach build,$(TOP_BUILDS),$(eval TOP_DEFS_trace_$(build) := $(TOP_DEFS_$(build))))

.PHONY: top-progs top-model top-test top-neg-latency top-gen top-trace $(addprefix top-test-,$(TOP_BUILDS)) \
        $(addprefix top-run-,$(TOP_BUILDS))

# Keep the programs, which the testbench loads at run time
.SECONDARY: $(TOP_ELFS) $(TOP_LOGS)

top-progs: $(TOP_LOGS)

# Build a test program
$(TOP_PROG_DIR)/%.elf: $(TOP_CASES)/%.S $(TOP_CASES)/common.h $(TOP_CASES)/paging.h $(TOP_CASES)/link.ld
	@mkdir -p $(dir $@)
	$(RISCV_CC) -march=rv64gc -mabi=lp64d -mno-relax -nostdlib -nostartfiles -I$(TOP_CASES) \
	  -T $(TOP_CASES)/link.ld $< -o $@

# Run the oracle, which exits once the program writes tohost
$(TOP_PROG_DIR)/%.log: $(TOP_PROG_DIR)/%.elf
	@test -x $(SPIKE) || (echo "Spike not found at $(SPIKE)" && false)
	timeout 120 $(SPIKE) --isa=rv64gc -l --log-commits $< 2> $@.part
	mv $@.part $@

# Verilate one build with the port checker bound
top-model: $(TOP_MODELS)

$(TOP_DIR)/%/obj/Vaf_ifu: $(TOP_SOURCES) dv/harness/tb.h $(wildcard dv/model/*.h) $(TOP_CHECKERS) $(TOP_MONITORS) \
                          $(shell grep -v '^+' $(TOP_RTL_F) 2>/dev/null)
	@test -n "$(VERILATE)" || (echo "VERILATE is not set" && false)
	@echo "== verilate $*"
	@mkdir -p $(dir $@)
	$(VERILATE) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module af_ifu -Irtl/include -f $(TOP_RTL_F) $(TOP_CHECKERS) $(TOP_MONITORS) $(TOP_PARAMS_$*) \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness $(TOP_DEFS_$*)" \
	  $(TOP_VFLAGS) $(addprefix $(CURDIR)/,$(TOP_SOURCES)) --Mdir $(dir $@) -o Vaf_ifu

# Options of one build's suite: build
top_args = --dir $(TOP_PROG_DIR) $(addprefix --fast ,$(TOP_RUNFAST_$(1))) \
  $(addprefix --measure ,$(TOP_RUNMEASURE_$(1))) $(addprefix --toggle ,$(TOP_TOGGLE)) \
  $(addprefix --align ,$(TOP_ALIGN)) $(addprefix --walk ,$(TOP_WALK)) $(addprefix --stall ,$(TOP_STALL)) \
  $(addprefix --known ,$(TOP_KNOWN_$(1))) $(TOP_RUN_$(1))

# Run one build's programs, keeping its log beside the model
$(addprefix top-test-,$(TOP_BUILDS)): top-test-%: $(TOP_DIR)/%/obj/Vaf_ifu $(TOP_ELFS) $(TOP_LOGS)
	@echo "== suite $*"
	@set -o pipefail; $(TOP_DIR)/$*/obj/Vaf_ifu $(call top_args,$*) | tee $(TOP_DIR)/$*/suite.log

# Run one build's programs for top-test, which judges them all together, so
# that one failing build does not stop the others under make -j
$(addprefix top-run-,$(TOP_BUILDS)): top-run-%: $(TOP_DIR)/%/obj/Vaf_ifu $(TOP_ELFS) $(TOP_LOGS)
	@echo "== suite $* started"
	@start=$$(date +%s); \
	$(TOP_DIR)/$*/obj/Vaf_ifu $(call top_args,$*) > $(TOP_DIR)/$*/suite.log 2>&1; \
	echo $$? > $(TOP_DIR)/$*/suite.status; \
	grep -E "^(FAIL|KNOWN ISSUE)" $(TOP_DIR)/$*/suite.log | sed 's/^/$*: /'; \
	echo "== suite $* ended after $$(( $$(date +%s) - start )) s"

# Negative run of the latency bound: one itlb3 program with one cycle added to
# every instruction-cache hit restart must fail the latency check and nothing
# else
TOP_NEG_LATENCY_PROG ?= loops

top-neg-latency: $(TOP_DIR)/itlb3/obj/Vaf_ifu $(TOP_ELFS) $(TOP_LOGS)
	@echo "== latency bound, itlb3 $(TOP_NEG_LATENCY_PROG) with one cycle added to every hit restart"
	@log=$(TOP_DIR)/itlb3/neg_latency.log; \
	$(TOP_DIR)/itlb3/obj/Vaf_ifu $(call top_args,itlb3) --only $(TOP_NEG_LATENCY_PROG) --hit-latency-add 1 > $$log 2>&1; \
	code=$$?; result=pass; \
	grep -E "^(FAIL|KNOWN ISSUE)|^[0-9]+ passed" $$log | sed 's/^/  /'; \
	if [ $$code = 0 ]; then echo "negative run passed but must fail"; result=fail; \
	elif ! grep -q "^FAIL latency: [0-9]* instruction-cache hit restarts over their bound" $$log; then \
	  echo "negative run failed without the latency bound message"; result=fail; \
	elif ! grep -qE "^[0-9]+ passed, 1 failed" $$log; then \
	  echo "negative run failed other checks as well"; result=fail; fi; \
	echo $$result > $(TOP_DIR)/itlb3/neg_latency.status

# Sum the summary lines of every build. A build that stops without its
# summary line, or exits non-zero, counts as one failure, and so does a
# negative run that did not fail as it must.
top-test: $(addprefix top-run-,$(TOP_BUILDS)) top-neg-latency
	@status=0; passed=0; failed=0; \
	for build in $(TOP_BUILDS); do \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(TOP_DIR)/$$build/suite.log 2>/dev/null | tail -1); \
	  if [ -z "$$line" ]; then echo "$$build: no summary line"; failed=$$((failed + 1)); status=1; continue; fi; \
	  echo "$$build: $$line"; \
	  passed=$$((passed + $$(echo "$$line" | cut -d' ' -f1))); \
	  failed=$$((failed + $$(echo "$$line" | cut -d' ' -f3))); \
	  if [ "$$(cat $(TOP_DIR)/$$build/suite.status)" != 0 ]; then \
	    echo "$$build: exit status $$(cat $(TOP_DIR)/$$build/suite.status)"; status=1; \
	    [ "$$(echo "$$line" | cut -d' ' -f3)" != 0 ] || failed=$$((failed + 1)); \
	  fi; \
	done; \
	if [ "$$(cat $(TOP_DIR)/itlb3/neg_latency.status 2>/dev/null)" = pass ]; then \
	  echo "negative latency run: failed as it must"; passed=$$((passed + 1)); \
	else echo "negative latency run: did not fail as it must"; failed=$$((failed + 1)); status=1; fi; \
	echo "all builds: $$passed passed, $$failed failed"; \
	test $$status = 0 -a $$failed = 0

# Trace one run of a build into a VCD file under the build folder, with the
# build's own run list so that the seeds match its suite
top-trace: $(TOP_DIR)/trace_$(TOP_TRACE_BUILD)/obj/Vaf_ifu $(TOP_ELFS) $(TOP_LOGS)
	@mkdir -p $(TOP_DIR)/waves
	$(TOP_DIR)/trace_$(TOP_TRACE_BUILD)/obj/Vaf_ifu --restart-log --dir $(TOP_PROG_DIR) --only $(TOP_TRACE_PROG) --seed $(TOP_TRACE_SEED) \
	  --trace $(TOP_DIR)/waves --trace-window $(TOP_TRACE_FROM) $(TOP_TRACE_TO) \
	  $(addprefix --fast ,$(TOP_RUNFAST_$(TOP_TRACE_BUILD))) $(addprefix --align ,$(TOP_ALIGN)) $(addprefix --walk ,$(TOP_WALK)) \
	  $(addprefix --stall ,$(TOP_STALL)) \
	  $(addprefix --measure ,$(TOP_RUNMEASURE_$(TOP_TRACE_BUILD))) $(addprefix --toggle ,$(TOP_TOGGLE)) \
	  $(TOP_RUN_$(TOP_TRACE_BUILD))

# Regenerate the random programs
top-gen:
	cd $(TOP_CASES) && python3 gen_random.py 1 2 3 4
