# Unit layout, equivalence and gate-level targets

PNR_UNITS  ?= af_predecode af_decode af_regs af_fetch af_icache af_uop_queue af_ftq af_uop_cache af_bpu
UNIT_OUT   ?= build/units
PNR_CORES  ?= 3
UNIT_RTL   := $(RTL_SRC) rtl/include/af_defines.vh
CELL_LIBS  := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
              SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS := fakeram7_64x256 fakeram7_256x256 fakeram7_256x32 fakeram7_128x64 fakeregfile_64x64 fakeregfile_32x46

.PHONY: pnr synth-units equiv

# Synthesize one unit at the slow corner
$(UNIT_OUT)/%/synth/netlist.v: $(UNIT_RTL) syn/constraints.sdc tools/synth_unit.tcl
	@mkdir -p $(dir $@)
	@echo "== synth $* (asap7, slow corner)"
	@start=$$(date +%s); \
	TMPDIR=/tmp $(SYNTH) tools/synth_unit.tcl $(CURDIR) $* $(CURDIR)/$(dir $@) $(ASAP7_DIR) $(PNR_CORES) \
	  > $(dir $@)synth.log 2>&1 || { tail -30 $(dir $@)synth.log; exit 1; }; \
	grep '^synth ' $(dir $@)synth.log; \
	echo "synth $*: $$(( $$(date +%s) - start )) s" | tee $(dir $@)time.txt

synth-units: $(foreach unit,$(PNR_UNITS),$(UNIT_OUT)/$(unit)/synth/netlist.v)

# Bound the clock tree's skew in the micro-op cache
# Left free, the tree builder spent skew on setup and delayed the registers
# that capture the unit's inputs by up to 650 ps, and hold repair stopped at
# its limit of about 43,000 buffers.
PNR_CTS_ARGS_af_uop_cache := -sink_clustering_enable -repair_clock_nets -max_skew 50

# Lay out one unit from its own netlist, from a clean flow folder
pnr-%: $(UNIT_OUT)/%/synth/netlist.v
	@rm -rf $(UNIT_OUT)/$*/flow
	@mkdir -p $(UNIT_OUT)/$*/flow
	@echo "== pnr $* (asap7, corners WC and BC, $(PNR_CORES) cores)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -C $(UNIT_OUT)/$*/flow -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/config.mk UNIT=$* \
	  WORK_HOME=$(CURDIR)/$(UNIT_OUT)/$*/flow \
	  OPENROAD_EXE=$(shell command -v $(PNR)) \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(UNIT_OUT)/$*/synth/netlist.v \
	  $(if $(PNR_CTS_ARGS_$*),CTS_ARGS="$(PNR_CTS_ARGS_$*)") \
	  NUM_CORES=$(PNR_CORES) > $(UNIT_OUT)/$*/flow.log 2>&1; status=$$?; \
	echo "pnr $*: $$(( $$(date +%s) - start )) s, flow exit $$status" | tee $(UNIT_OUT)/$*/pnr_time.txt; \
	if [ $$status -ne 0 ]; then tail -20 $(UNIT_OUT)/$*/flow.log; exit 1; fi

# Lay out every unit in turn, then report them all
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	python3 syn/pnr_report.py $(UNIT_OUT) $(PNR_UNITS) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

# Prove a routed unit netlist equal to its RTL
# The checker refuses inputs in its own folder and paths through links, so
# its inputs are copied one folder below the folder it runs in.
EQUIV_WALL ?= 3600
equiv-%:
	@test -s $(UNIT_OUT)/$*/flow/results/asap7/$*/base/6_final.v || { echo "equiv $*: no routed netlist"; exit 1; }
	@rm -rf $(UNIT_OUT)/$*/equiv
	@mkdir -p $(UNIT_OUT)/$*/equiv/in/lib
	@echo "== equiv $* (routed netlist against RTL)"
	@for name in $(CELL_LIBS); do \
	  case $$name in *.gz) gunzip -c $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$$name > $(UNIT_OUT)/$*/equiv/in/lib/$${name%.gz};; \
	    *) cp $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_$$name $(UNIT_OUT)/$*/equiv/in/lib/;; esac; \
	done
	@for name in $(MACRO_LIBS); do cp $(ASAP7_DIR)/lib/NLDM/$$name.lib $(UNIT_OUT)/$*/equiv/in/lib/; done
	@cp $(UNIT_OUT)/$*/flow/results/asap7/$*/base/6_final.v $(UNIT_OUT)/$*/equiv/in/routed.v
	@cp -r $(UNIT_OUT)/$*/synth/stages $(UNIT_OUT)/$*/equiv/in/stages
	@cd $(UNIT_OUT)/$*/equiv && TMPDIR=/tmp $(SYNTH) ref --top $* $$(for lib in in/lib/*.lib; do printf -- '--lib %s ' $$lib; done) \
	  -I $(CURDIR)/rtl/include -D AF_ASAP7_MACROS --ignore-assertions --findings in/findings.txt -o in/ref.v \
	  $(addprefix $(CURDIR)/,$(RTL_SRC)) > ref.log 2>&1 || { tail -20 ref.log; exit 1; }
	@echo "equiv $*: reference written, findings: $$(cut -d' ' -f1 $(UNIT_OUT)/$*/equiv/in/findings.txt | sort | uniq -c | tr '\n' ' ')"
	@{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$*'"; \
	  echo "verilog_design2_top: '$*'"; \
	  echo "liberty_files: [$$(cd $(UNIT_OUT)/$*/equiv && ls in/lib/*.lib | sed "s/.*/'&'/" | paste -sd, -)]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'report.json'"; } > $(UNIT_OUT)/$*/equiv/job.yaml
	@start=$$(date +%s); cd $(UNIT_OUT)/$*/equiv && $(EQCHECK) --config job.yaml > equiv.log 2>&1; status=$$?; \
	tail -5 equiv.log; \
	echo "equiv $*: exit $$status, $$(( $$(date +%s) - start )) s" | tee time.txt; \
	test $$status -eq 0

# Prove every routed unit
equiv:
	@failed=""; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "equiv failed:$$failed"; exit 1; fi

# Gate-level runs of the whole design's synthesized netlist
GATE_OUT     ?= build/gate
GATE_NETLIST ?= $(SYNTH_OUT)/af_ifu.v
GATE_CELLS   := $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_MACROS  := $(wildcard dv/gate/fakeram7_*.v dv/gate/fakeregfile_*.v)

.PHONY: gate gate-reset gate-top

gate: gate-reset gate-top

# Leave reset from unknown state with every control output known
gate-reset:
	@test -s $(GATE_NETLIST) || { echo "gate-reset: no netlist at $(GATE_NETLIST); run make synth first"; exit 1; }
	@mkdir -p $(GATE_OUT)
	@echo "== gate-level reset from unknown state"
	@start=$$(date +%s); \
	$(SIM) -nospecify -Irtl/include $(GATE_CELLS) $(GATE_MACROS) $(GATE_NETLIST) dv/gate/tb_gate_reset.sv \
	  --top tb_gate_reset --seed 1 > $(GATE_OUT)/reset.log 2>&1; status=$$?; \
	grep -E "^(gate reset|cycle )" $(GATE_OUT)/reset.log; \
	echo "gate-reset: exit $$status, $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qE "^1 passed, 0 failed" $(GATE_OUT)/reset.log

# Run one top-level program on the netlist in the C++ harness
# The flip-flops come from the flow's two-state models, because the kit's
# sequential models are tables that the C++ build cannot take. The reference
# monitors, their checks and the bound checkers need the unit modules, which
# the flat netlist lacks, so the run compares the micro-op stream at the ports
# with the oracle alone, and the micro-op cache restart latency, which only the
# performance monitor measures, is listed as known.
GATE_PROGRAM ?= straight
GATE_SOURCES := $(filter-out dv/harness/check_%.cpp,$(TOP_SOURCES))
GATE_FLOPS   := $(ASAP7_DIR)/verilog/stdcell/dff.v
GATE_2STATE  := $(filter-out %_SEQ_RVT_TT_220101.v,$(GATE_CELLS)) $(GATE_FLOPS)

$(GATE_OUT)/obj/Vaf_ifu: $(GATE_NETLIST) $(GATE_MACROS) $(GATE_SOURCES) dv/harness/tb.h
	@mkdir -p $(dir $@)
	@echo "== build the netlist in the C++ harness"
	@start=$$(date +%s); \
	$(VERILATE) --cc --exe --build -j $(PNR_CORES) --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
	  --top-module af_ifu $(GATE_2STATE) $(GATE_MACROS) $(GATE_NETLIST) \
	  -CFLAGS "-O1 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness" \
	  $(addprefix $(CURDIR)/,$(GATE_SOURCES)) --Mdir $(dir $@) -o Vaf_ifu > $(GATE_OUT)/build.log 2>&1 \
	  || { tail -30 $(GATE_OUT)/build.log; exit 1; }; \
	echo "gate build: $$(( $$(date +%s) - start )) s"

gate-top: $(GATE_OUT)/obj/Vaf_ifu $(TOP_DIR)/progs/$(GATE_PROGRAM).elf $(TOP_DIR)/progs/$(GATE_PROGRAM).log
	@echo "== gate-level program $(GATE_PROGRAM)"
	@start=$$(date +%s); \
	$(GATE_OUT)/obj/Vaf_ifu --dir $(TOP_DIR)/progs --known uc-latency $(GATE_PROGRAM) > $(GATE_OUT)/top.log 2>&1; status=$$?; \
	grep -E "^(PASS|FAIL|KNOWN) |^[0-9]+ passed, [0-9]+ failed" $(GATE_OUT)/top.log; \
	echo "gate-top: exit $$status, $$(( $$(date +%s) - start )) s"; \
	test $$status -eq 0 && grep -qE "^[0-9]+ passed, 0 failed" $(GATE_OUT)/top.log

# Run layout, equivalence, whole-design synthesis and the gate-level runs
# Every step runs even when an earlier one fails, so one call gives every
# result, and the call fails if any step did.
.PHONY: signoff
signoff:
	@failed=""; \
	$(MAKE) --no-print-directory pnr || failed="$$failed pnr"; \
	$(MAKE) --no-print-directory equiv || failed="$$failed equiv"; \
	$(MAKE) --no-print-directory synth SYNTH_THREADS=$(PNR_CORES) || failed="$$failed synth"; \
	$(MAKE) --no-print-directory gate || failed="$$failed gate"; \
	if [ -n "$$failed" ]; then echo "signoff failed:$$failed"; exit 1; fi; \
	echo "signoff passed"
