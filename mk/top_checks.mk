# Top-level reset, write-ID, output-buffer and run-formation edge checks

$(TB_OK): dv/tb/tb_checks.svh dv/tb/tb_write_ids.svh

# Reset while one port is busy, with late responses in the first cycle after it
PORT_RESET_CASE ?= dv/tests/cases/two_jobs
PORT_RESET_AT ?= 2000
PORT_RESET_TARGETS := test-top-reset-rd test-top-reset-wr test-top-reset-axil

TEST_TARGETS += $(PORT_RESET_TARGETS)

.PHONY: $(PORT_RESET_TARGETS)

$(PORT_RESET_TARGETS): test-top-reset-%: $(TB_OK)
	$(call tb_case,$@,$(PORT_RESET_CASE),+reset_port=$* +reset_at=$(PORT_RESET_AT) +name=reset_$*,5)

# The same write-port reset without late B responses
TEST_TARGETS += test-top-reset-wr-nolate

.PHONY: test-top-reset-wr-nolate

test-top-reset-wr-nolate: $(TB_OK)
	$(call tb_case,$@,$(PORT_RESET_CASE),+reset_port=wr +reset_no_late +reset_at=$(PORT_RESET_AT) +name=reset_wr_nolate,5)

# Run-formation descriptor, checkpoint-total and RF_STATUS edges
RF_EDGE_CASES := rf_desc_tiles rf_ckpt_in_bad rf_status_resumed
RF_EDGE_TARGETS := $(addprefix test-top-,$(RF_EDGE_CASES))

TEST_TARGETS += $(RF_EDGE_TARGETS) test-model-rf-edges

.PHONY: $(RF_EDGE_TARGETS) test-model-rf-edges

# Name the cases through cases-runform, because RF_DONE is set in a file read after this one
$(RF_EDGE_TARGETS): test-top-%: cases-runform $(TB_OK)
	$(call tb_case,$@,$(RF_DIR)/$*,)

test-model-rf-edges: cases-runform
	@$(RESULT) test-model-rf-edges $(PYTHON) $(MODEL_DIR)/check_runform_cases.py \
	  $(addprefix $(RF_DIR)/,$(RF_EDGE_CASES))
