# Top-level count-table and free-line list faults, after the pool cases they share

$(TB_OK): dv/tb/tb_ckpt_faults.svh dv/tb/tb_ckpt_phases.svh

# The count-table cases are committed in dv/tests/cases, so mk/top.mk gives them their targets
OFFSET_FAULT_TARGETS := test-top-ckpt_offset_ecc test-top-ckpt_offset_corr

# The free-line list cases are among the pool cases that cases-pool writes
FREE_FAULT_CASES := pool_free_ecc_16b pool_free_ecc_32b pool_free_corr_16b pool_free_corr_32b
FREE_FAULT_TARGETS := $(addprefix test-top-,$(FREE_FAULT_CASES))
FAULT_TARGETS := $(OFFSET_FAULT_TARGETS) $(FREE_FAULT_TARGETS)

TEST_TARGETS += $(FREE_FAULT_TARGETS)

.PHONY: test-top-faults $(FREE_FAULT_TARGETS)

$(FREE_FAULT_TARGETS): test-top-%: $(POOL_DONE) $(TB_OK)
	$(call tb_case,$@,$(POOL_DIR)/$*,)

# Run the fault cases one at a time, since each is a top-level simulation
test-top-faults: $(POOL_DONE) $(TB_OK)
	-@for target in $(FAULT_TARGETS); do $(MAKE) --no-print-directory $$target; done
	@scripts/summary.sh $(BUILD)/results dv/known_issues.txt $(FAULT_TARGETS)
