# =============================================================================
# programs.mk : test programs and their QEMU commit traces
# =============================================================================

RV_CC       ?= riscv64-unknown-elf-gcc
RV_OBJDUMP  ?= riscv64-unknown-elf-objdump
QEMU_RV     ?= qemu-riscv64
HOST_CC     ?= gcc

PROG_SRC    := dv/tests/cases
PROG_DIR    := $(BUILD_DIR)/programs
PROG_NAMES  := $(sort $(basename $(notdir $(filter-out %/crt0.S,\
                 $(wildcard $(PROG_SRC)/*.c $(PROG_SRC)/*.S)))))
PROG_TRACES := $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(PROG_NAMES)))
TRACE_TOOL  := $(PROG_DIR)/sf_commit_trace
MIX_TOOL    := $(PROG_DIR)/sf_class_mix

# Rate kernel sets, thread 0 first
RATE_SET_A  := kern_checksum kern_sort kern_string kern_chase
RATE_SET_B  := mix_copy mix_matrix mix_parse mix_tree
RATE_SET_M  := mem_hash mem_list mem_copy mem_sort

RV_CFLAGS   := -march=rv64gc -mabi=lp64d -nostdlib -static -O2 -ffreestanding \
               -fno-math-errno -fno-tree-loop-distribute-patterns \
               -T $(PROG_SRC)/link.ld

# One instruction per translation block and no chaining, so the CPU dump
# comes before every instruction that executes.
QEMU_FLAGS  := -one-insn-per-tb -d cpu,fpu,nochain

.PHONY: programs programs-tools class-mix class-mix-check
.SECONDARY:

programs: programs-tools $(PROG_TRACES) class-mix-check
	@echo "programs: $(words $(PROG_TRACES)) traces in $(PROG_DIR)"

programs-tools:
	@for tool in $(RV_CC) $(RV_OBJDUMP) $(QEMU_RV) $(HOST_CC); do \
	  command -v $$tool >/dev/null || { echo "programs: $$tool not found" >&2; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------
$(PROG_DIR)/%.elf: $(PROG_SRC)/%.c $(PROG_SRC)/crt0.S $(PROG_SRC)/link.ld | programs-tools
	@mkdir -p $(@D)
	$(RV_CC) $(RV_CFLAGS) $(PROG_SRC)/crt0.S $< -o $@

$(PROG_DIR)/%.elf: $(PROG_SRC)/%.S $(PROG_SRC)/link.ld | programs-tools
	@mkdir -p $(@D)
	$(RV_CC) $(RV_CFLAGS) $< -o $@

$(TRACE_TOOL): dv/scripts/sf_commit_trace.c dv/model/sf_rv.c dv/model/sf_rv.h | programs-tools
	@mkdir -p $(@D)
	$(HOST_CC) -std=gnu11 -O2 -Wall -Idv/model dv/scripts/sf_commit_trace.c dv/model/sf_rv.c -lm -o $@

# -----------------------------------------------------------------------------
# Run and convert
# -----------------------------------------------------------------------------
$(PROG_DIR)/%.qlog: $(PROG_DIR)/%.elf
	rm -f $@
	$(QEMU_RV) $(QEMU_FLAGS) -D $@ $<
	$(RV_OBJDUMP) -d $< > $(PROG_DIR)/$*.dis

$(PROG_DIR)/%.trace: $(PROG_DIR)/%.qlog $(PROG_DIR)/%.elf $(TRACE_TOOL)
	$(TRACE_TOOL) $(PROG_DIR)/$*.elf $< $@.tmp
	mv $@.tmp $@

# -----------------------------------------------------------------------------
# Class mix of the rate kernel sets
# -----------------------------------------------------------------------------
$(MIX_TOOL): dv/scripts/sf_class_mix.c dv/model/sf_rv.c dv/model/sf_rv.h | programs-tools
	@mkdir -p $(@D)
	$(HOST_CC) -std=gnu11 -O2 -Wall -Idv/model dv/scripts/sf_class_mix.c dv/model/sf_rv.c -lm -o $@

# The edge build runs the first two programs of a set
class-mix: $(MIX_TOOL) $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_A) $(RATE_SET_B)))
	@$(MIX_TOOL) main $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_A)))
	@$(MIX_TOOL) edge $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(wordlist 1,2,$(RATE_SET_A))))
	@$(MIX_TOOL) main $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_B)))
	@$(MIX_TOOL) edge $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(wordlist 1,2,$(RATE_SET_B))))
	@$(MIX_TOOL) edge $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(wordlist 3,4,$(RATE_SET_B))))
	@$(MIX_TOOL) main $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_M)))
	@$(MIX_TOOL) edge $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(wordlist 1,2,$(RATE_SET_M))))

# Class-mix rule of the memory set, from the commit traces alone. The main
# build runs all four kernels and the edge build the first two.
class-mix-check: $(MIX_TOOL) $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_M)))
	$(MIX_TOOL) --rule main $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(RATE_SET_M)))
	$(MIX_TOOL) --rule edge $(addprefix $(PROG_DIR)/,$(addsuffix .trace,$(wordlist 1,2,$(RATE_SET_M))))

# The same over the ops each thread renamed up to the end of its rate
# window, with the counts read from the logs of the rate tests
MIX_RUNS := "main mt_rate $(RATE_SET_A)" \
            "edge mt_rate_edge $(wordlist 1,2,$(RATE_SET_A))" \
            "main mt_rate_mix $(RATE_SET_B)" \
            "edge mt_rate_mix_edge $(wordlist 1,2,$(RATE_SET_B))" \
            "edge mt_rate_mix_edge_b $(wordlist 3,4,$(RATE_SET_B))" \
            "main mt_rate_mem $(RATE_SET_M)" \
            "edge mt_rate_mem_edge $(wordlist 1,2,$(RATE_SET_M))"

.PHONY: class-mix-window
class-mix-window: $(MIX_TOOL)
	@for run in $(MIX_RUNS); do \
	  set -- $$run; build=$$1; test=$$2; shift 2; \
	  log=$(BUILD_DIR)/dv/top_$$build/logs/$$test.log; \
	  [ -f $$log ] || { echo "class-mix-window: no log $$log" >&2; exit 1; }; \
	  args=""; thread=0; \
	  for prog in "$$@"; do \
	    ops=$$(sed -n "s/^MEASURE $$test $$build thread$${thread}_accepted \([0-9]*\) .*/\1/p" $$log); \
	    [ -n "$$ops" ] || { echo "class-mix-window: no count of thread $$thread in $$log" >&2; exit 1; }; \
	    args="$$args $(PROG_DIR)/$$prog.trace:$$ops"; thread=$$((thread + 1)); \
	  done; \
	  echo "$$test"; $(MIX_TOOL) $$build $$args || exit 1; \
	done
