# Top-level testbench: programs, oracle logs, verilated model and the suite

-include tools/tools.mk

TOP_DIR      ?= build/top
TOP_CASES    := dv/tests/cases
TOP_PROGS    ?= straight loops calls rvc straddle straddle_fault fencei traps satp fusion crack \
                random_1 random_2 random_3 random_4
TOP_FAST     ?= loops calls rvc fusion random_1
TOP_RTL_F    ?= rtl/af_ifu.f
TOP_CHECKERS ?= rtl/checkers/af_ifu_chk.sv
TOP_VFLAGS   ?=
ITLB_LATENCY ?= 1
RISCV_CC     ?= riscv64-unknown-elf-gcc
SPIKE        ?= $(shell python3 -c "import riscv, os; print(os.path.dirname(riscv.__file__))" 2>/dev/null)/data/bin/spike

TOP_SOURCES  := dv/harness/tb_main.cpp dv/harness/tb_backend.cpp dv/harness/tb_models.cpp \
                dv/harness/tb_oracle.cpp dv/model/ref_decode.cpp
TOP_ELFS     := $(patsubst %,$(TOP_DIR)/progs/%.elf,$(TOP_PROGS))
TOP_LOGS     := $(patsubst %,$(TOP_DIR)/progs/%.log,$(TOP_PROGS))
TOP_MODEL    := $(TOP_DIR)/obj/Vaf_ifu

.PHONY: top-progs top-model top-test top-gen

top-progs: $(TOP_LOGS)

# Build a test program
$(TOP_DIR)/progs/%.elf: $(TOP_CASES)/%.S $(TOP_CASES)/common.h $(TOP_CASES)/paging.h $(TOP_CASES)/link.ld
	@mkdir -p $(dir $@)
	$(RISCV_CC) -march=rv64gc -mabi=lp64d -mno-relax -nostdlib -nostartfiles -I$(TOP_CASES) \
	  -T $(TOP_CASES)/link.ld $< -o $@

# Run the oracle, which exits once the program writes tohost
$(TOP_DIR)/progs/%.log: $(TOP_DIR)/progs/%.elf
	@test -x $(SPIKE) || (echo "Spike not found at $(SPIKE)" && false)
	timeout 120 $(SPIKE) --isa=rv64gc -l --log-commits $< 2> $@.part
	mv $@.part $@

# Verilate the block with the port checker bound
top-model: $(TOP_MODEL)

$(TOP_MODEL): $(TOP_SOURCES) dv/harness/tb.h dv/model/ref_decode.h $(TOP_CHECKERS) $(shell grep -v '^+' $(TOP_RTL_F) 2>/dev/null)
	@test -n "$(VERILATE)" || (echo "VERILATE is not set" && false)
	@mkdir -p $(TOP_DIR)/obj
	$(VERILATE) --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
	  --top-module af_ifu -Irtl/include -f $(TOP_RTL_F) $(TOP_CHECKERS) -GITLB_LATENCY=$(ITLB_LATENCY) \
	  -CFLAGS "-O2 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/harness -DTB_ITLB_LATENCY=$(ITLB_LATENCY)" \
	  $(TOP_VFLAGS) $(addprefix $(CURDIR)/,$(TOP_SOURCES)) --Mdir $(TOP_DIR)/obj -o Vaf_ifu

# Run the suite
top-test: $(TOP_MODEL) $(TOP_LOGS)
	$(TOP_MODEL) --dir $(TOP_DIR)/progs $(addprefix --fast ,$(TOP_FAST)) $(TOP_PROGS)

# Regenerate the random programs
top-gen:
	cd $(TOP_CASES) && python3 gen_random.py 1 2 3 4
