# Payload pool cases and the merge rate model

RATE_DIR := $(BUILD)/rate
RATE_ORDERS := --order recent --order fifo --order staged --order staged-refile

.PHONY: rate-model

# Run the read loop and pool model, outside CI because it takes several minutes
rate-model:
	@mkdir -p $(RATE_DIR)
	$(PYTHON) $(MODEL_DIR)/rate_model.py --entry 64 --entry 16 $(RATE_ORDERS) | tee $(RATE_DIR)/random.txt
	$(PYTHON) $(MODEL_DIR)/rate_model.py --entry 64 --entry 16 --fixed --order fifo | tee $(RATE_DIR)/fixed.txt
	$(PYTHON) $(MODEL_DIR)/rate_model.py --keys equal --length 24 --entry 64 $(RATE_ORDERS) | tee $(RATE_DIR)/equal.txt
