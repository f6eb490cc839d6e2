# Anoa-IFU build and test

include tools/tools.mk
.DEFAULT_GOAL := all

BUILD     ?= build
JOBS      ?= $(shell nproc)
RTL_F     := rtl/af_ifu.f
RTL_SRC   := $(shell sed -n 's/^\(rtl\/.*\.v\)$$/\1/p' $(RTL_F))
CHK_SRC   := $(wildcard rtl/checkers/*.sv)
INC       := -Irtl/include

# Shipped builds: default and the three reduced ones
BUILDS    := full no_uc no_dual no_coarse
PARAMS_full      :=
PARAMS_no_uc     := -GUOP_CACHE_EN=0
PARAMS_no_dual   := -GDUAL_TAKEN_EN=0
PARAMS_no_coarse := -GCOARSE_REPLACE_EN=0

.PHONY: all lint test elab clean help mutants mutant-build coverage

# Bind every unit checker in the top-level runs
TOP_CHECKERS := $(CHK_SRC)
include dv/harness/top.mk
include formal/formal.mk

all: lint test elab

help:
	@echo "make lint   Verilator -Wall and slang on every shipped build"
	@echo "make test   unit and top-level tests, targets measured"
	@echo "make elab   synthesis read of the whole design (latches, loops, drivers)"

test: test-uq test-uc-smoke test-uc test-ftq test-icache test-decode test-predecode test-bpu-fetch test-l0 test-tage test-ras test-top

# Lint
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "== lint $* (verilator -Wall)"
	verilator --lint-only -Wall $(INC) rtl/lint/waivers.vlt -f $(RTL_F) --top-module af_ifu $(PARAMS_$*)
	@echo "== lint $* (slang)"
	slang -q $(INC) --top af_ifu $(subst -G,-G ,$(PARAMS_$*)) $(RTL_SRC) $(CHK_SRC)

# Elaboration checks
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@echo "== elab $*"
	@mkdir -p $(BUILD)/elab
	$(ELAB_LINT) --top af_ifu $(INC) $(PARAMS_$*) $(RTL_SRC) > $(BUILD)/elab/$*.txt 2>&1 || (cat $(BUILD)/elab/$*.txt; exit 1)
	@cat $(BUILD)/elab/$*.txt

# Unit testbenches, each over fixed seeds
SEEDS ?= 1 2 3 4 5

define sim_runs
	@mkdir -p $(BUILD)/$(1)
	@set -e; for seed in $(SEEDS); do \
	  echo "== $(1) seed $$seed"; \
	  $(SIM) -f $(2) --top $(3) --seed $$seed +seed=$$seed $(4) > $(BUILD)/$(1)/seed$$seed.log 2>&1 \
	    || { cat $(BUILD)/$(1)/seed$$seed.log; echo "$(1) seed $$seed FAILED"; exit 1; }; \
	  grep -E "passed, [0-9]+ failed" $(BUILD)/$(1)/seed$$seed.log | tail -1; \
	  grep -qE "^[0-9]+ passed, 0 failed" $(BUILD)/$(1)/seed$$seed.log \
	    || { echo "$(1) seed $$seed: no clean summary line"; exit 1; }; \
	done
endef

.PHONY: test-uq test-uc-smoke test-top test-ftq test-icache test-decode test-predecode test-bpu-fetch test-l0 test-uc test-tage test-ras

DEC_DIR := $(BUILD)/decode_tb

test-decode:
	@mkdir -p $(DEC_DIR)
	@echo "== reference decoder self-check against the binutils disassembler"
	g++ -std=c++17 -O2 -Idv/model dv/model/ref_decode.cpp dv/model/ref_decode_selftest.cpp -o $(DEC_DIR)/ref_decode_selftest
	$(DEC_DIR)/ref_decode_selftest $(DEC_DIR)/selftest | tail -3
	@echo "== decode unit test"
	$(VERILATE) --cc --exe --build -j 4 $(INC) --top-module af_decode --assert --x-assign unique --x-initial unique \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model" rtl/af_decode*.v rtl/af_rvc*.v rtl/af_fuse*.v \
	  rtl/checkers/af_decode_chk.sv $(CURDIR)/dv/tb/decode/tb_decode.cpp $(CURDIR)/dv/model/ref_decode.cpp \
	  --Mdir $(DEC_DIR)/obj -o tb_decode > $(DEC_DIR)/build.log 2>&1 || { cat $(DEC_DIR)/build.log; exit 1; }
	@set -e; for seed in 1 2 3; do \
	  echo "== decode seed $$seed"; \
	  $(DEC_DIR)/obj/tb_decode +seed=$$seed > $(DEC_DIR)/seed$$seed.log 2>&1 || { tail -20 $(DEC_DIR)/seed$$seed.log; exit 1; }; \
	  grep -E "^[0-9]+ passed, [0-9]+ failed" $(DEC_DIR)/seed$$seed.log | tail -1; \
	done

# L0 BTB unit testbench, with and without the second read port
L0_DIR          := $(BUILD)/l0_btb
L0_SEEDS        ?= 1 2 3
L0_BUILDS       := dual no_dual
L0_DUAL_dual    := 1
L0_DUAL_no_dual := 0
L0_SOURCES      := dv/tb/l0_btb/tb_l0_btb.cpp dv/model/ref_pred.cpp
L0_CHK          := $(wildcard rtl/checkers/af_l0_btb_chk.sv)
# Tests whose failure is reported but not counted, each in the README's known issues
L0_KNOWN        ?=

$(L0_DIR)/%/tb_l0_btb: $(L0_SOURCES) dv/model/ref_pred.h rtl/af_l0_btb.v $(L0_CHK)
	@echo "== verilate L0 unit, build $*"
	@mkdir -p $(dir $@)
	$(VERILATE) --cc --exe --build -j 2 $(INC) --top-module af_l0_btb --assert --x-assign unique --x-initial unique \
	  -GDUAL_TAKEN_EN=$(L0_DUAL_$*) -CFLAGS "-std=c++17 -O2 -I$(CURDIR)/dv/model -DTB_DUAL_TAKEN_EN=$(L0_DUAL_$*)" \
	  rtl/af_l0_btb.v $(L0_CHK) $(addprefix $(CURDIR)/,$(L0_SOURCES)) --Mdir $(dir $@) -o tb_l0_btb \
	  > $(L0_DIR)/build_$*.log 2>&1 || { cat $(L0_DIR)/build_$*.log; exit 1; }

test-l0: $(addprefix $(L0_DIR)/,$(addsuffix /tb_l0_btb,$(L0_BUILDS)))
	@echo "== prediction model self-check"
	g++ -std=c++17 -O2 -Idv/model dv/model/ref_pred.cpp dv/model/ref_pred_selftest.cpp -o $(L0_DIR)/ref_pred_selftest
	@$(L0_DIR)/ref_pred_selftest > $(L0_DIR)/selftest.log 2>&1 || { cat $(L0_DIR)/selftest.log; exit 1; }
	@tail -1 $(L0_DIR)/selftest.log
	@set -e; for build in $(L0_BUILDS); do for seed in $(L0_SEEDS); do \
	  echo "== L0 unit, build $$build, seed $$seed"; \
	  $(L0_DIR)/$$build/tb_l0_btb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(addprefix --known ,$(L0_KNOWN)) > $(L0_DIR)/$${build}_seed$$seed.log 2>&1 \
	    || { cat $(L0_DIR)/$${build}_seed$$seed.log; exit 1; }; \
	  grep -E "^(PASS|FAIL|KNOWN) " $(L0_DIR)/$${build}_seed$$seed.log; \
	  grep -E "^[0-9]+ passed, [0-9]+ failed" $(L0_DIR)/$${build}_seed$$seed.log \
	    || { echo "L0 unit, build $$build, seed $$seed: no summary line"; exit 1; }; \
	done; done

# Direction predictor and return stack unit testbenches, from a random start
# state. A case listed in TAGE_KNOWN or RAS_KNOWN is printed as KNOWN and not
# counted; each is in its README's known issues.
TAGE_SEEDS ?= 1 2 3
TAGE_KNOWN ?=
RAS_SEEDS  ?= 1 2 3
RAS_KNOWN  ?=

comma := ,
empty :=
space := $(empty) $(empty)

# Unit runs: name, file list, top, seeds, known cases
define unit_runs
	@mkdir -p $(BUILD)/$(1)
	@set -e; for seed in $(4); do \
	  echo "== $(1) unit, seed $$seed"; \
	  $(SIM) -f $(2) --top $(3) --seed $$seed -initreg random:$$seed +seed=$$seed \
	    +known=$(subst $(space),$(comma),$(strip $(5))) > $(BUILD)/$(1)/seed$$seed.log 2>&1 \
	    || { cat $(BUILD)/$(1)/seed$$seed.log; echo "$(1) unit, seed $$seed FAILED"; exit 1; }; \
	  grep -E "^(PASS|FAIL|KNOWN) " $(BUILD)/$(1)/seed$$seed.log; \
	  grep -E "^[0-9]+ passed, 0 failed" $(BUILD)/$(1)/seed$$seed.log \
	    || { echo "$(1) unit, seed $$seed: no clean summary line"; exit 1; }; \
	done
endef

test-tage:
	$(call unit_runs,tage,dv/tb/tage/tb_af_tage.f,tb_af_tage,$(TAGE_SEEDS),$(TAGE_KNOWN))

test-ras:
	$(call unit_runs,ras,dv/tb/ras/tb_af_ras.f,tb_af_ras,$(RAS_SEEDS),$(RAS_KNOWN))

test-predecode:
	@mkdir -p $(BUILD)/predecode
	@set -e; for seed in $(SEEDS); do \
	  echo "== predecode seed $$seed"; \
	  $(SIM) -f dv/tb/predecode/tb.f --top tb --seed $$seed > $(BUILD)/predecode/seed$$seed.log 2>&1 \
	    || { tail -20 $(BUILD)/predecode/seed$$seed.log; exit 1; }; \
	  grep -q "^PASS predecode" $(BUILD)/predecode/seed$$seed.log; \
	  grep "^PASS predecode" $(BUILD)/predecode/seed$$seed.log; \
	done

test-bpu-fetch:
	@mkdir -p $(BUILD)/bpu_fetch
	@set -e; for seed in 1 2 3; do \
	  echo "== bpu and fetch seed $$seed"; \
	  $(SIM) -f dv/tb/bpu_fetch/tb.f --top tb --seed $$seed > $(BUILD)/bpu_fetch/seed$$seed.log 2>&1 \
	    || { tail -20 $(BUILD)/bpu_fetch/seed$$seed.log; exit 1; }; \
	  tail -1 $(BUILD)/bpu_fetch/seed$$seed.log; \
	done

# Instruction cache testbenches, independent of each other for make -j
ICACHE_RUNS := test-icache-base test-icache-l2 test-icache-l3 test-icache-miss test-icache-override

.PHONY: $(ICACHE_RUNS)

test-icache: $(ICACHE_RUNS)

test-icache-base:
	$(call sim_runs,icache,dv/tb/icache/tb_af_icache.f,tb_af_icache,)

test-icache-l2:
	$(call sim_runs,icache_l2,dv/tb/icache/tb_af_icache.f,tb_af_icache,-G ITLB_LATENCY=2)

test-icache-l3:
	$(call sim_runs,icache_l3,dv/tb/icache/tb_af_icache.f,tb_af_icache,-G ITLB_LATENCY=3)

test-icache-miss:
	$(call sim_runs,icache_miss,dv/tb/icache/tb_af_icache_miss.f,tb_af_icache_miss,)

test-icache-override:
	@mkdir -p $(BUILD)/icache
	@set -e; for seed in 1 2 3; do \
	  echo "== icache override seed $$seed"; \
	  $(SIM) -f dv/tb/icache_smoke/tb_icache_smoke.f --top tb_icache_smoke --seed $$seed +seed=$$seed \
	    > $(BUILD)/icache/override$$seed.log 2>&1 || { cat $(BUILD)/icache/override$$seed.log; exit 1; }; \
	  grep -q "tb_icache_smoke passed" $(BUILD)/icache/override$$seed.log; \
	  echo "1 passed, 0 failed"; \
	done

test-ftq:
	$(call sim_runs,ftq,dv/tb/ftq/tb_af_ftq.f,tb_af_ftq,)
	@echo "== ftq out-of-range redirect index must fire the checker"
	@if $(SIM) -f dv/tb/ftq/tb_af_ftq.f --top tb_af_ftq --seed 1 +NEG_RANGE > $(BUILD)/ftq/neg.log 2>&1; then \
	  echo "negative run passed but must fail"; exit 1; fi
	@grep -q "af_ftq_chk: redirect index outside the live entries" $(BUILD)/ftq/neg.log \
	  || { echo "negative run failed without the checker message"; exit 1; }
	@echo "1 passed, 0 failed (checker fired on the out-of-range index)"

test-uq:
	$(call sim_runs,uop_queue,dv/tb/uop_queue/files.f,tb,)

test-uc-smoke:
	$(call sim_runs,uop_cache_smoke,dv/tb/uop_cache_smoke/files.f,tb,)

test-top: top-test

# Micro-op cache unit test: the model's self-check, then two builds with short
# epochs so that training and hold both run, one per COARSE_REPLACE_EN value.
# UC_KNOWN_<build> lists cases that fail as known issues (see the README).
UC_DIR    := $(BUILD)/uop_cache
UC_BUILDS := coarse lru
UC_SEEDS  ?= 1 2 3
UC_PARAMS_coarse := -GCOARSE_REPLACE_EN=1 -GEPOCH_FILLS=16 -GHOLD_EPOCHS=2
UC_PARAMS_lru    := -GCOARSE_REPLACE_EN=0 -GEPOCH_FILLS=16 -GHOLD_EPOCHS=2
UC_DEFS_coarse   := -DTB_COARSE_REPLACE_EN=1 -DTB_EPOCH_FILLS=16 -DTB_HOLD_EPOCHS=2
UC_DEFS_lru      := -DTB_COARSE_REPLACE_EN=0 -DTB_EPOCH_FILLS=16 -DTB_HOLD_EPOCHS=2
# Known issues, reported but not counted, each in the README's known issues
#   evict_race: groups that reach the fill buffer after their line's eviction
#   notice still fill an entry of that line
UC_KNOWN_coarse  :=
UC_KNOWN_lru     :=
UC_MONITOR       := dv/monitor/af_uop_cache_mon.sv
UC_CHECKERS      := $(wildcard rtl/checkers/af_uop_cache_chk.sv rtl/checkers/af_uc_replace_chk.sv)
UC_MODEL_SRC     := dv/model/ref_uc.cpp dv/model/ref_uc_monitor.cpp dv/model/ref_decode.cpp

test-uc: test-uc-selftest $(addprefix test-uc-,$(UC_BUILDS))

.PHONY: test-uc-selftest $(addprefix test-uc-,$(UC_BUILDS))

test-uc-selftest:
	@mkdir -p $(UC_DIR)
	@echo "== micro-op cache model self-check"
	g++ -std=c++17 -O2 -Idv/model dv/model/ref_uc.cpp dv/model/ref_decode.cpp dv/model/ref_uc_selftest.cpp \
	  -o $(UC_DIR)/ref_uc_selftest
	@$(UC_DIR)/ref_uc_selftest > $(UC_DIR)/selftest.log 2>&1 || { cat $(UC_DIR)/selftest.log; exit 1; }
	@tail -1 $(UC_DIR)/selftest.log

# One build of the unit, then its seeds
$(addprefix test-uc-,$(UC_BUILDS)): test-uc-%:
	@mkdir -p $(UC_DIR)
	@echo "== micro-op cache unit build $*"
	@$(VERILATE) --cc --exe --build -j 2 $(INC) --top-module af_uop_cache --assert --x-assign unique --x-initial unique \
	  -Wno-fatal -f $(RTL_F) $(UC_CHECKERS) $(UC_MONITOR) $(UC_PARAMS_$*) -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model $(UC_DEFS_$*)" \
	  $(CURDIR)/dv/tb/uop_cache/tb_uop_cache.cpp $(addprefix $(CURDIR)/,$(UC_MODEL_SRC)) \
	  --Mdir $(UC_DIR)/$* -o tb_uop_cache > $(UC_DIR)/$*.build.log 2>&1 \
	  || { tail -30 $(UC_DIR)/$*.build.log; echo "micro-op cache unit build $* failed"; exit 1; }
	@status=0; for seed in $(UC_SEEDS); do \
	  echo "== micro-op cache $* seed $$seed"; \
	  log=$(UC_DIR)/$*.seed$$seed.log; \
	  $(UC_DIR)/$*/tb_uop_cache +seed=$$seed $(foreach id,$(UC_KNOWN_$*),+known=$(id)) > $$log 2>&1; \
	  grep -E "^(FAIL|KNOWN)" $$log; \
	  grep -E "^[0-9]+ passed, [0-9]+ failed" $$log | tail -1; \
	  grep -qE "^[0-9]+ passed, 0 failed" $$log || { echo "micro-op cache $* seed $$seed failed"; status=1; }; \
	done; exit $$status

# Line and branch coverage, after the unit test settings that it reuses
include dv/coverage.mk

# Build check of a mutated copy
mutant-build:
	verilator --lint-only -Wno-fatal -Wno-lint -Wno-style $(INC) -f $(RTL_F) --top-module af_ifu

# Mutants, one make job each so that they share the job slots of make -j.
# The rows of the top-level suite come first because they take longest.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_IDS   := $(shell awk -F'\t' 'NR > 1 && $$6 ~ /^top-/ { print $$1 }' $(MUTANT_TABLE)) \
                $(shell awk -F'\t' 'NR > 1 && $$6 !~ /^top-/ { print $$1 }' $(MUTANT_TABLE))

.PHONY: $(addprefix mutant-,$(MUTANT_IDS))

mutants: $(addprefix mutant-,$(MUTANT_IDS))
	@echo "== mutants summary"
	bash dv/mutants/run.sh summary

# The programs and oracle logs are built once and linked into every copy
$(addprefix mutant-,$(MUTANT_IDS)): mutant-%: top-progs
	+@bash dv/mutants/run.sh one $*

clean:
	rm -rf $(BUILD)

# Continuous integration steps after lint and elab, one sub-make and one log
# each, sharing the job slots of make -j. Each step's exit status is kept in
# its own file, so a failing step does not stop the others.
CI_STEPS := test coverage formal mutants

.PHONY: ci-steps $(addprefix ci-,$(CI_STEPS))

ci-steps: $(addprefix ci-,$(CI_STEPS))

# Build the programs and oracle logs first, which test, coverage and the
# mutants all read. Every proof has a wall-clock limit, so the other steps
# run at a lower priority than the proofs.
$(addprefix ci-,$(CI_STEPS)): ci-%: top-progs
	@mkdir -p $(BUILD)
	@echo "== $* started"
	+@start=$$(date +%s); \
	$(if $(filter formal,$*),,nice -n 10) $(MAKE) --no-print-directory $* > $(BUILD)/ci_$*.log 2>&1; \
	echo $$? > $(BUILD)/ci_$*.status; \
	echo "== $* ended with exit status $$(cat $(BUILD)/ci_$*.status) after $$(( $$(date +%s) - start )) s"

# Synthesis and layout, outside the per-landing CI
include tools/synth.mk
include tools/layout.mk
