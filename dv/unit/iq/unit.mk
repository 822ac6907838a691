# =============================================================================
# unit.mk : issue-queue unit test, both builds
# =============================================================================

UNIT_TESTS += test-iq

IQ_RTL   := rtl/units/sf_iq_age.sv rtl/units/sf_iq_pick.sv rtl/units/sf_iq_issue.sv rtl/units/sf_iq_free.sv rtl/units/sf_iq_lane.sv \
            rtl/units/sf_iq_src.sv rtl/units/sf_iq_queue.sv rtl/units/sf_iq.sv
IQ_DV    := rtl/chk/sf_iq_chk.sv dv/bind/sf_iq_bind.sv rtl/chk/sf_iq_age_prop_chk.sv \
            rtl/chk/sf_iq_pick_prop_chk.sv dv/bind/sf_iq_prop_bind.sv \
            rtl/chk/sf_iq_reissue_prop_chk.sv dv/bind/sf_iq_reissue_prop_bind.sv \
            dv/unit/iq/sf_iq_model_pkg.sv dv/unit/iq/sf_iq_stim_pkg.sv \
            dv/unit/iq/tb_iq.sv
# The model and the unit need -O1 to simulate fast, but the constructors and
# the simulator's own runtime gain nothing from it and take a quarter of the
# compile, so they are built without optimisation.
# -Wno-fatal would also let the unit's own elaboration checks ($error) pass as
# warnings, so those are made errors again.
IQ_FLAGS := $(VL_SIM) --assert -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
            -Wno-lint -Wno-style --unroll-count 4 \
            --output-split-cfuncs 300 --top-module tb_iq
IQ_OPT   := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0

.PHONY: test-iq test-iq-main test-iq-edge
test-iq: test-iq-main test-iq-edge

test-iq-main test-iq-edge: test-iq-%:
	@mkdir -p $(BUILD_DIR)/unit/iq
	$(VERILATOR) $(IQ_FLAGS) -Mdir $(BUILD_DIR)/unit/iq/$* -o Vtb_iq \
	  rtl/pkg/sf_build_$*_pkg.sv rtl/pkg/sf_pkg.sv rtl/units/sf_busy_wake_pkg.sv rtl/if/*.sv $(IQ_RTL) \
	  $(IQ_DV) \
	  > $(BUILD_DIR)/unit/iq/$*.build.log 2>&1 || (tail -40 $(BUILD_DIR)/unit/iq/$*.build.log; exit 1)
	$(VL_DRY)$(MAKE) -C $(BUILD_DIR)/unit/iq/$* -f Vtb_iq.mk $(IQ_OPT) \
	  $(call VL_LOG,$(BUILD_DIR)/unit/iq/$*.build.log)
	$(BUILD_DIR)/unit/iq/$*/Vtb_iq
