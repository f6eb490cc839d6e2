# Line and branch coverage

COV_DIR     ?= build/coverage
COV_VL      ?= verilator
COV_TARGET  ?= 90
COV_WAIVERS := dv/coverage_waivers.txt
COV_PLAN    := dv/tests/cases/README.rst
COV_FLAGS   := --coverage-line --coverage-user --assert --x-assign unique --x-initial unique -Wno-fatal
COV_SUMMARY := ^[0-9]+ passed, 0 failed

# Compile the unit models at -O1, and their run-once code at -O0. At -Os,
# Verilator's default, GCC took four times as long on these models, while
# every unit run takes only seconds.
COV_OPT     := -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1

.PHONY: coverage coverage-runs coverage-top coverage-decode coverage-l0 coverage-uc

# Known failing runs, each with its reason here and in the README's known
# issues. COV_REASON_<run>_<seed> lists a run; such a run is reported as KNOWN,
# its coverage file is merged when it was written, and it does not fail the
# target. Keep quotes out of the reasons. No run is listed at present.

# Judge one run from the shell variables name, key, rc, log, dat and pass, and
# clear status on an unlisted failure
cov_check = eval "reason=\$${COV_REASON_$${key}:-}"; rm -f $$log.known; \
  if [ $$rc -ne 0 ]; then problem="exit status $$rc"; \
  elif ! grep -qE "$$pass" $$log; then problem="no pass line"; \
  elif [ ! -s $$dat ]; then problem="no coverage file"; \
  else problem=; fi; \
  if [ -z "$$problem" ]; then \
    [ -z "$$reason" ] || echo "NOTE $$name passed but is listed as a known issue"; \
  elif [ -n "$$reason" ]; then \
    echo "KNOWN $$name: $$problem, $$reason (listed, not counted as a failure)" | tee $$log.known; \
    if [ -s $$dat ]; then echo "$$name: coverage file merged"; else echo "$$name: no coverage file to merge"; fi; \
  else \
    tail -20 $$log; echo "$$name FAILED: $$problem"; status=1; \
  fi

# Record the design files that a build read, so that the merge can refuse a
# model older than the RTL
cov_sums = md5sum $(filter rtl/%,$^) > $(dir $@)rtl.md5

# Unit testbench runs: name, file list, top, parameters, seeds, pass line.
# COV_ARGS_<name> adds run-time arguments.
COV_UNITS :=
define cov_unit
COV_UNITS += $(1)

$(COV_DIR)/$(1)/obj/V$(3): $(2) $$(shell grep -v '^[+-]' $(2))
	@echo "== coverage build $(1)"
	@mkdir -p $$(dir $$@)
	@$$(cov_sums)
	@start=$$$$(date +%s); \
	$(COV_VL) --binary --timing -j 2 $(COV_FLAGS) $(COV_OPT) -f $(2) --top-module $(3) $(4) \
	  --Mdir $$(dir $$@) > $(COV_DIR)/$(1)/build.log 2>&1 || { tail -30 $(COV_DIR)/$(1)/build.log; exit 1; }; \
	echo "== coverage build $(1) took $$$$(( $$$$(date +%s) - start )) s"

$(COV_DIR)/$(1)/done: $(COV_DIR)/$(1)/obj/V$(3)
	@rm -f $(COV_DIR)/$(1)/*.dat $$@
	@status=0; pass='$(6)'; for seed in $(5); do \
	  echo "== coverage $(1) seed $$$$seed"; \
	  name="$(1) seed $$$$seed"; key=$(1)_$$$$seed; \
	  log=$(COV_DIR)/$(1)/seed$$$$seed.log; dat=$(COV_DIR)/$(1)/seed$$$$seed.dat; \
	  $$< +verilator+seed+$$$$seed +seed=$$$$seed +verilator+coverage+file+$$$$dat $$(COV_ARGS_$(1)) > $$$$log 2>&1; rc=$$$$?; \
	  $$(cov_check); \
	done; exit $$$$status
	@touch $$@
endef

$(eval $(call cov_unit,uop_queue,dv/tb/uop_queue/files.f,tb,,1 2 3 4 5,$(COV_SUMMARY)))
$(eval $(call cov_unit,ftq,dv/tb/ftq/tb_af_ftq.f,tb_af_ftq,,1 2 3 4 5,$(COV_SUMMARY)))
$(eval $(call cov_unit,icache,dv/tb/icache/tb_af_icache.f,tb_af_icache,,1 2 3 4 5,$(COV_SUMMARY)))
$(eval $(call cov_unit,icache_l2,dv/tb/icache/tb_af_icache.f,tb_af_icache,-GITLB_LATENCY=2,1 2 3 4 5,$(COV_SUMMARY)))
$(eval $(call cov_unit,icache_miss,dv/tb/icache/tb_af_icache_miss.f,tb_af_icache_miss,,1 2 3 4 5,$(COV_SUMMARY)))
$(eval $(call cov_unit,icache_smoke,dv/tb/icache_smoke/tb_icache_smoke.f,tb_icache_smoke,,1 2 3,tb_icache_smoke passed))
$(eval $(call cov_unit,predecode,dv/tb/predecode/tb.f,tb,,1 2 3 4 5,^PASS predecode))
$(eval $(call cov_unit,bpu_fetch,dv/tb/bpu_fetch/tb.f,tb,,1 2 3,testbench checks passed))
$(eval $(call cov_unit,tage,dv/tb/tage/tb_af_tage.f,tb_af_tage,,$$(TAGE_SEEDS),$(COV_SUMMARY)))
$(eval $(call cov_unit,ras,dv/tb/ras/tb_af_ras.f,tb_af_ras,,$$(RAS_SEEDS),$(COV_SUMMARY)))

# Start the direction predictor and return stack from a random state, as make
# test does, and pass their known cases
cov_comma := ,
cov_empty :=
cov_space := $(cov_empty) $(cov_empty)
COV_ARGS_tage = +verilator+rand+reset+2 +known=$(subst $(cov_space),$(cov_comma),$(strip $(TAGE_KNOWN)))
COV_ARGS_ras  = +verilator+rand+reset+2 +known=$(subst $(cov_space),$(cov_comma),$(strip $(RAS_KNOWN)))

# Decode unit test, run from its own folder because it writes to build/decode_tb
COV_DEC := $(COV_DIR)/decode

$(COV_DEC)/obj/tb_decode: dv/tb/decode/tb_decode.cpp dv/model/ref_decode.cpp dv/model/ref_decode.h \
                          $(wildcard rtl/af_decode*.v rtl/af_rvc*.v rtl/af_fuse*.v) rtl/checkers/af_decode_chk.sv
	@echo "== coverage build decode"
	@mkdir -p $(dir $@)
	@$(cov_sums)
	$(COV_VL) --cc --exe --build -j 2 $(COV_FLAGS) $(COV_OPT) $(INC) --top-module af_decode \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model" rtl/af_decode*.v rtl/af_rvc*.v rtl/af_fuse*.v \
	  rtl/checkers/af_decode_chk.sv $(CURDIR)/dv/tb/decode/tb_decode.cpp $(CURDIR)/dv/model/ref_decode.cpp \
	  --Mdir $(dir $@) -o tb_decode > $(COV_DEC)/build.log 2>&1 || { tail -30 $(COV_DEC)/build.log; exit 1; }

coverage-decode: $(COV_DEC)/done

$(COV_DEC)/done: $(COV_DEC)/obj/tb_decode
	@rm -f $@
	@status=0; pass='$(COV_SUMMARY)'; for seed in 1 2 3; do \
	  echo "== coverage decode seed $$seed"; \
	  name="decode seed $$seed"; key=decode_$$seed; \
	  rm -rf $(COV_DEC)/run$$seed $(COV_DEC)/seed$$seed.dat; mkdir -p $(COV_DEC)/run$$seed/build/decode_tb; \
	  log=$(COV_DEC)/run$$seed/seed.log; dat=$(COV_DEC)/seed$$seed.dat; \
	  (cd $(COV_DEC)/run$$seed && $(CURDIR)/$< +seed=$$seed > seed.log 2>&1); rc=$$?; \
	  cp $(COV_DEC)/run$$seed/build/decode_tb/coverage.dat $$dat 2>/dev/null || true; \
	  $(cov_check); \
	done; exit $$status
	@touch $@

# L0 unit testbench, with and without the second read port
COV_L0 := $(COV_DIR)/l0_btb
COV_L0_DUAL_dual := 1
COV_L0_DUAL_no_dual := 0

$(COV_L0)/%/obj/tb_l0_btb: dv/tb/l0_btb/tb_l0_btb.cpp dv/model/ref_pred.cpp dv/model/ref_pred.h rtl/af_l0_btb.v \
                           $(wildcard rtl/checkers/af_l0_btb_chk.sv)
	@echo "== coverage build l0_btb $*"
	@mkdir -p $(dir $@)
	@$(cov_sums)
	$(COV_VL) --cc --exe --build -j 2 $(COV_FLAGS) $(COV_OPT) $(INC) --top-module af_l0_btb -GDUAL_TAKEN_EN=$(COV_L0_DUAL_$*) \
	  -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model -DTB_DUAL_TAKEN_EN=$(COV_L0_DUAL_$*)" \
	  rtl/af_l0_btb.v $(wildcard rtl/checkers/af_l0_btb_chk.sv) $(CURDIR)/dv/tb/l0_btb/tb_l0_btb.cpp \
	  $(CURDIR)/dv/model/ref_pred.cpp --Mdir $(dir $@) -o tb_l0_btb > $(COV_L0)/$*/build.log 2>&1 \
	  || { tail -30 $(COV_L0)/$*/build.log; exit 1; }

coverage-l0: $(COV_L0)/done

$(COV_L0)/done: $(COV_L0)/dual/obj/tb_l0_btb $(COV_L0)/no_dual/obj/tb_l0_btb
	@rm -f $@
	@status=0; pass='$(COV_SUMMARY)'; for build in dual no_dual; do for seed in 1 2 3; do \
	  echo "== coverage l0_btb $$build seed $$seed"; \
	  name="l0_btb $$build seed $$seed"; key=l0_btb_$${build}_$$seed; \
	  log=$(COV_L0)/$$build/seed$$seed.log; dat=$(COV_L0)/$$build/seed$$seed.dat; rm -f $$dat; \
	  $(COV_L0)/$$build/obj/tb_l0_btb +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    +coverage=$$dat $(addprefix --known ,$(L0_KNOWN)) > $$log 2>&1; rc=$$?; \
	  $(cov_check); \
	done; done; exit $$status
	@touch $@

# Micro-op cache unit testbench, one build per COARSE_REPLACE_EN value with the
# short epochs of make test
COV_UC := $(COV_DIR)/uop_cache

$(COV_UC)/%/obj/tb_uop_cache: dv/tb/uop_cache/tb_uop_cache.cpp $(UC_MODEL_SRC) $(wildcard dv/model/*.h) \
                              $(UC_CHECKERS) $(UC_MONITOR) $(shell grep -v '^+' $(RTL_F))
	@echo "== coverage build uop_cache $*"
	@mkdir -p $(dir $@)
	@$(cov_sums)
	$(COV_VL) --cc --exe --build -j 2 $(COV_FLAGS) $(COV_OPT) $(INC) --top-module af_uop_cache -f $(RTL_F) $(UC_CHECKERS) \
	  $(UC_MONITOR) $(UC_PARAMS_$*) -CFLAGS "-std=c++17 -O1 -I$(CURDIR)/dv/model $(UC_DEFS_$*)" \
	  $(CURDIR)/dv/tb/uop_cache/tb_uop_cache.cpp $(addprefix $(CURDIR)/,$(UC_MODEL_SRC)) \
	  --Mdir $(dir $@) -o tb_uop_cache > $(COV_UC)/$*/build.log 2>&1 || { tail -30 $(COV_UC)/$*/build.log; exit 1; }

$(COV_UC)/%/done: $(COV_UC)/%/obj/tb_uop_cache
	@rm -f $(COV_UC)/$*/seed*.dat $@
	@status=0; pass='$(COV_SUMMARY)'; for seed in $(UC_SEEDS); do \
	  echo "== coverage uop_cache $* seed $$seed"; \
	  name="uop_cache $* seed $$seed"; key=uop_cache_$*_$$seed; \
	  log=$(COV_UC)/$*/seed$$seed.log; dat=$(COV_UC)/$*/seed$$seed.dat; \
	  $< +seed=$$seed +coverage=$$dat $(foreach id,$(UC_KNOWN_$*),+known=$(id)) > $$log 2>&1; rc=$$?; \
	  $(cov_check); \
	done; exit $$status
	@touch $@

coverage-uc: $(addprefix $(COV_UC)/,$(addsuffix /done,$(UC_BUILDS)))

# Top-level suite, default build, with the options and programs of make test
# and one coverage file per run. Its log holds the test plan's cover points.
COV_TOP := $(COV_DIR)/top

$(COV_TOP)/obj/Vaf_ifu: $(TOP_SOURCES) dv/harness/tb.h \
                        $(wildcard dv/model/*.h) $(TOP_CHECKERS) $(TOP_MONITORS) $(shell grep -v '^+' $(TOP_RTL_F))
	@echo "== coverage build top (default)"
	@mkdir -p $(dir $@)
	@$(cov_sums)
	@start=$$(date +%s); \
	$(COV_VL) --cc --exe --build -j 2 $(COV_FLAGS) --top-module af_ifu -Irtl/include -f $(TOP_RTL_F) $(TOP_CHECKERS) $(TOP_MONITORS) \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness $(TOP_DEFS_default)" \
	  $(addprefix $(CURDIR)/,$(TOP_SOURCES)) \
	  --Mdir $(dir $@) -o Vaf_ifu > $(COV_TOP)/build.log 2>&1 || { tail -30 $(COV_TOP)/build.log; exit 1; }; \
	echo "== coverage build top took $$(( $$(date +%s) - start )) s"

coverage-top: $(COV_TOP)/done

$(COV_TOP)/done: $(COV_TOP)/obj/Vaf_ifu $(TOP_ELFS) $(TOP_LOGS)
	@rm -rf $(COV_TOP)/dat $@; mkdir -p $(COV_TOP)/dat
	@echo "== coverage top suite (default build)"
	@start=$$(date +%s); \
	$< $(call top_args,default) --coverage-dir $(CURDIR)/$(COV_TOP)/dat > $(COV_TOP)/suite.log 2>&1 \
	  || { tail -20 $(COV_TOP)/suite.log; echo "top suite FAILED"; exit 1; }; \
	echo "== coverage top suite took $$(( $$(date +%s) - start )) s"
	@grep -E "$(COV_SUMMARY)" $(COV_TOP)/suite.log || { tail -20 $(COV_TOP)/suite.log; echo "top suite: no clean summary line"; exit 1; }
	@test -n "$$(ls $(COV_TOP)/dat)" || { echo "top suite wrote no coverage file"; exit 1; }
	@touch $@

# Every coverage run. The top-level model takes longest to build, so it comes
# first for make -j.
coverage-runs: coverage-top $(foreach unit,$(COV_UNITS),$(COV_DIR)/$(unit)/done) coverage-decode coverage-l0 coverage-uc

# Merge, annotate and check
coverage: coverage-runs
	@echo "== coverage source check"
	@status=0; for sums in $(COV_DIR)/*/obj/rtl.md5 $(COV_DIR)/*/*/obj/rtl.md5; do \
	  [ -e $$sums ] || continue; \
	  md5sum -c --quiet $$sums > /dev/null 2>&1 && continue; \
	  echo "$$(dirname $$sums): RTL changed since this build, model removed"; \
	  find $$(dirname $$sums) -maxdepth 1 -type f -perm -u+x -delete; status=1; \
	done; \
	test $$status = 0 || { echo "run make coverage again"; exit 1; }
	@echo "== coverage merge"
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_TOP)/dat/*.dat $(COV_DEC)/seed*.dat $(COV_L0)/*/seed*.dat \
	  $(COV_UC)/*/seed*.dat $(foreach unit,$(COV_UNITS),$(COV_DIR)/$(unit)/seed*.dat)
	@rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-all --annotate-min 1 $(COV_DIR)/merged.dat > $(COV_DIR)/annotate.log
	@echo "== coverage known runs"
	@find $(COV_DIR) -name '*.known' -exec cat {} + | sort; grep -h "^KNOWN ISSUE" $(COV_TOP)/suite.log | sed 's/^/top suite: /'; \
	  echo "$$(find $(COV_DIR) -name '*.known' | wc -l) unit runs and $$(grep -c '^KNOWN ISSUE' $(COV_TOP)/suite.log) top-suite issues known"
	@echo "== coverage of rtl/*.v against $(COV_TARGET)%, and the cover points"
	@set -o pipefail; python3 dv/coverage_report.py $(COV_DIR)/merged.dat --files $(TOP_RTL_F) \
	  --waivers $(COV_WAIVERS) --target $(COV_TARGET) --uncovered $(COV_DIR)/uncovered.txt \
	  --plan $(COV_PLAN) --suite-log $(COV_TOP)/suite.log | tee $(COV_DIR)/report.txt
