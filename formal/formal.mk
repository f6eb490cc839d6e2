# Formal proofs

FORMAL_DIR    := $(BUILD)/formal
FORMAL_PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_RUNS   := $(addprefix formal-,$(FORMAL_PROOFS))

.PHONY: formal $(FORMAL_RUNS)

# Print one line per proof, then fail on anything but a pass. Each proof has
# its own folder, log and result file, so make -j runs them in parallel. A
# proof in prove mode passes only when its induction closes. Run times are in
# the README.
formal: $(FORMAL_RUNS)
	@echo "== formal summary"
	@cat $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@if grep -L "^PASS " $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS))) | grep -q .; then \
	  echo "formal: failed or undecided proofs above"; exit 1; fi
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs passed"

# Run one proof. Yosys's abc can hang with a long TMPDIR, so it is set to /tmp.
$(FORMAL_RUNS): formal-%: formal/%.sby
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/$*.result
	@echo "== formal $* started"
	@start=$$(date +%s); \
	TMPDIR=/tmp sby -f -d $(FORMAL_DIR)/$* $< > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	mode=$$(sed -n 's/^mode[[:space:]]\+//p' $<); \
	depth=$$(sed -n 's/^depth[[:space:]]\+//p' $<); \
	engine=$$(sed -n '/^\[engines\]/{n;p;}' $<); \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(FORMAL_DIR)/$*.log | tail -1); \
	if [ $$rc -ne 0 ] || [ "$$status" != PASS ]; then status="FAIL($${status:-NO_RESULT})"; fi; \
	if [ "$$mode" = prove ]; then kind=induction; else kind=bounded; fi; \
	line="$$status $* $$kind mode=$$mode depth=$${depth:-none} engine='$$engine' time=$${seconds}s"; \
	echo "$$line" > $(FORMAL_DIR)/$*.result; \
	echo "$$line"; \
	if [ "$$status" != PASS ]; then grep -E "failed assertion|ERROR|TIMEOUT" $(FORMAL_DIR)/$*.log | head -5; fi
