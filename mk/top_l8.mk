# Top-level bench at the layout build's LEVELS

TB_L8_DIR := $(BUILD)/tb-l8
TB_L8_BIN := $(TB_L8_DIR)/tb_top
TB_L8_OK := $(TB_L8_DIR)/tb_top.ok
TB_L8_CASES := resume_chunk_early_a resume_chunk_early_b resume_chunk_late resume_walk_abort \
  resume_walk_preempt resume_run_bad_8 resume_run_bad_12 resume_desc_abort resume_desc_preempt \
  resume_start_abort_4 resume_start_preempt_4 resume_start_abort_3 resume_start_preempt_3
TB_L8_TARGETS := $(addprefix test-top-l8-,$(TB_L8_CASES))

# A run at LEVELS 8 takes a few seconds, so every case runs with several seeds of the memory model
TB_L8_SEEDS ?= 1 2 3

TEST_TARGETS += $(TB_L8_TARGETS)

.PHONY: tb-build-l8 $(TB_L8_TARGETS)

tb-build-l8: $(TB_L8_OK)

# Build as the LEVELS 12 bench does, with the tree at 8 levels
$(TB_L8_OK): $(TB_DEPS) $(wildcard dv/tb/*.svh)
	@mkdir -p $(TB_L8_DIR)
	-@rm -f $@
	@touch $(TB_L8_DIR)/build.start
	-@$(RESULT) build-top-l8 sh -c '$(VERILATOR_LONG) $(TB_L8_DIR) -f $(TB_RTL_F) $(TB_SRCS) $(TB_CHECKERS) \
	  --timescale 1ns/1ps -Idv/tb $(TB_DEFINES) $(TB_STAGE_DEFINE) -GLEVELS=8 --top-module tb_top -o tb_top \
	  && touch -r $(TB_L8_DIR)/build.start $(TB_L8_OK) && echo "PASS build-top-l8"'

# Run the case once per seed and pass only when every run passes
$(TB_L8_TARGETS): test-top-l8-%: $(TB_L8_OK)
	@$(RESULT) $@ sh -c 'test -f $(TB_L8_OK) || { echo "FAIL $@: testbench build failed, see build-top-l8.log"; exit 1; }; \
	  status=0; for seed in $(TB_L8_SEEDS); do log=$(TB_L8_DIR)/$*.seed$$seed.log; \
	    echo "== $* at LEVELS 8 with seed $$seed, log in $$log"; \
	    $(TB_L8_BIN) +verilator+rand+reset+2 +verilator+seed+$$seed +case=dv/tests/cases/$* +name=l8_$* \
	      > $$log 2>&1 && grep -q "^PASS" $$log || { status=1; tail -n 20 $$log; }; \
	    grep -E "^(PASS|FAIL)" $$log | sed "s/^/seed $$seed: /"; done; \
	  test $$status -eq 0 && echo "PASS $@"'
