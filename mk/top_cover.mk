# Stops at the edges of a job that the cover points ask for

COVER_RF_CASES := rf_stop_edges
COVER_RF_TARGETS := $(addprefix test-top-,$(COVER_RF_CASES))

TEST_TARGETS += $(COVER_RF_TARGETS) test-model-rf-stops

.PHONY: $(COVER_RF_TARGETS) test-model-rf-stops

# Name the cases through cases-runform, because RF_DONE is set in a file read after this one
$(COVER_RF_TARGETS): test-top-%: cases-runform $(TB_OK)
	$(call tb_case,$@,$(RF_DIR)/$*,)

test-model-rf-stops: cases-runform
	@$(RESULT) test-model-rf-stops $(PYTHON) $(MODEL_DIR)/check_runform_cases.py \
	  $(addprefix $(RF_DIR)/,$(COVER_RF_CASES))
