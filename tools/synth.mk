# Synthesis and layout targets

SYNTH_OUT      ?= build/synth
PNR_OUT        ?= build/pnr
ASAP7_DIR      ?= $(FLOW_HOME)/platforms/asap7
SYNTH_THREADS  ?= $(shell nproc)
SYNTH_SEED     ?= 0
SYNTH          ?= gatesyn
PNR            ?= laypnr

.PHONY: synth

# Synthesize the whole design at the slow corner
synth:
	@mkdir -p $(SYNTH_OUT)
	@echo "== synth af_ifu (asap7, slow corner, macros)"
	bash -o pipefail -c 'TMPDIR=/tmp $(SYNTH) tools/synth.tcl $(CURDIR) $(CURDIR)/$(SYNTH_OUT) $(ASAP7_DIR) $(SYNTH_THREADS) $(SYNTH_SEED) 2>&1 | tee $(SYNTH_OUT)/synth.log'
	@echo "== results (seed $(SYNTH_SEED), $(SYNTH_THREADS) threads)"
	@grep -v '^#' $(SYNTH_OUT)/results.txt
	@sha256sum $(SYNTH_OUT)/af_ifu.v
	@grep 'FLOW-040' $(SYNTH_OUT)/synth.log
	@echo "== macros"
	@grep -v '^ ' $(SYNTH_OUT)/macros.txt
	@echo "== arrays in flip-flops"
	@cat $(SYNTH_OUT)/arrays.txt
	@echo "== failing endpoints by unit"
	@cat $(SYNTH_OUT)/units.txt
	@echo "== worst paths"
	@cat $(SYNTH_OUT)/worst_paths.txt
	@awk '/^worst slack /{found = 1; slack = $$3} END {if (!found) {print "synth: no worst slack line in results.txt"; exit 1} \
	  if (slack < 0) {printf "synth failed: worst setup slack %.1f ps at the slow corner\n", slack; exit 1} \
	  printf "synth passed: worst setup slack %.1f ps at the slow corner\n", slack}' $(SYNTH_OUT)/results.txt
