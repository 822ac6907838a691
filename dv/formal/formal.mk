# =============================================================================
# formal.mk : SymbiYosys proofs of the units at small sizes
# =============================================================================

SBY           ?= sby
FORMAL_DIR    := $(BUILD_DIR)/formal
# Wall-clock limit of one proof task in seconds. A task that reaches it is
# undecided and fails the target like a counterexample.
FORMAL_LIMIT  ?= 300

# -----------------------------------------------------------------------------
# Proof tasks, as proof:task
# -----------------------------------------------------------------------------
# Each proof reads rtl/sf_formal.f, which holds every unit file at the sizes of
# the formal build package, and its own files.f of checkers and harness. The
# m29 proof reads rtl/sf_main.f instead, because its row runs on the main
# build. The m47 proofs stay at the formal and reduced sizes, where the segment
# numbers fill their width, because at the main sizes the induction stops on
# numbers past the last segment.
FORMAL_TASKS  := freelist:heads freelist:counts freelist:free freelist:occ freelist:cover \
                 iq_pick:prove iq_pick:cover \
                 cfg:bmc cfg:cover replay_m29:prove rob_m47:prove rob_m47:retire \
                 rob_segs:bmc rob_segs:cover \
                 rat_thread:prove rat_thread:cover ckpt_thread:prove ckpt_thread:cover \
                 rob_order:bmc rob_order:cover iq_reissue:bmc iq_reissue:cover

# The counts task of CI assumes the heads property, because a pop leaves the
# count alone and so holds only for a free head. Unbounded proofs of the heads,
# the free totals and the counts without that assumption run outside CI with a
# longer limit, and so do the m47 proofs at the sizes of the reduced build.
FORMAL_FULL_TASKS := freelist:heads_pdr freelist:free_pdr freelist:counts_pdr \
                     rob_m47:prove_small rob_m47:retire_small
FORMAL_FULL_LIMIT ?= 1200

FORMAL_TARGETS      := $(addprefix formal-,$(subst :,-,$(FORMAL_TASKS)))
FORMAL_FULL_TARGETS := $(addprefix formal-,$(subst :,-,$(FORMAL_FULL_TASKS)))

.PHONY: formal formal-full $(FORMAL_TARGETS) $(FORMAL_FULL_TARGETS)
formal: $(FORMAL_TARGETS)
	@echo "formal: every proof passed: $(FORMAL_TASKS)"

formal-full: FORMAL_LIMIT := $(FORMAL_FULL_LIMIT)
formal-full: $(FORMAL_FULL_TARGETS)
	@echo "formal: every proof passed: $(FORMAL_FULL_TASKS)"

# A task passes only on sby's PASS. A bounded task names its depth, read from
# its own .sby file, so the log says how far it holds. A proof named after a
# mutant row (replay_m29) runs on a copy of the sources that also holds the
# mutated module, renamed with the suffix _mutant. The module is the one of
# the row's file, a submodule of the row's unit when the fault sits there.
$(FORMAL_TARGETS) $(FORMAL_FULL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@proof=$$(echo $* | sed 's/-.*$$//'); task=$$(echo $* | sed "s/^$$proof-//"); \
	  sby_file=dv/formal/$$proof/$$proof.sby; \
	  [ -f $$sby_file ] || { echo "formal: $*: missing $$sby_file" >&2; exit 1; }; \
	  src=.; \
	  case $$proof in *_m[0-9]*) \
	    src=$(FORMAL_DIR)/$*-src; rm -rf $$src; mkdir -p $$src/dv $$src/mutant; \
	    cp -r rtl $$src/; cp -r dv/formal $$src/dv/; \
	    python3 dv/formal/mutant_copy.py dv/mutants/mutants.tsv $${proof##*_} $$src/mutant || exit 1;; \
	  esac; \
	  (cd $$src && TMPDIR=/tmp timeout $(FORMAL_LIMIT) $(SBY) -f -d $(abspath $(FORMAL_DIR))/$* \
	    $$sby_file $$task) > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	  mode=$$(sed -n "s/^\($$task: \)\?mode \([a-z]*\)$$/\2/p" $$sby_file | head -n1); \
	  depth=$$(sed -n "s/^\($$task: \)\?depth \([0-9]*\)$$/\2/p" $$sby_file | head -n1); \
	  kind="unbounded proof"; \
	  [ "$$mode" = bmc ] && kind="bounded proof, depth $$depth"; \
	  [ "$$mode" = cover ] && kind="cover, depth $$depth"; \
	  if [ $$rc -eq 124 ]; then \
	    echo "formal: $$proof $$task ($$kind): undecided after $(FORMAL_LIMIT) s, failed" >&2; exit 1; \
	  fi; \
	  if [ $$rc -ne 0 ] || ! grep -q 'DONE (PASS, rc=0)' $(FORMAL_DIR)/$*.log; then \
	    grep -a -E 'failed|Assert|ERROR|summary' $(FORMAL_DIR)/$*.log | tail -n 8 >&2; \
	    echo "formal: $$proof $$task ($$kind): failed, see $(FORMAL_DIR)/$*.log" >&2; exit 1; \
	  fi; \
	  echo "formal: $$proof $$task ($$kind): pass"
