# =============================================================================
# calskew.mk : floor study of the skew estimator
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

SKEW_FLOOR_DIR   := build/skew_floor
SKEW_FLOOR_SEEDS ?= 4
SKEW_FLOOR_SHIFT ?= 2

.PHONY: skew-floor

# Closed-loop residuals of the decision-directed form on the 20 dB
# channel, in floating point
skew-floor:
	@mkdir -p $(SKEW_FLOOR_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o $(SKEW_FLOOR_DIR)/gbk_skew_floor \
	  dv/model/gbk_skew_floor.c dv/model/gbk_meas.c dv/model/gbk_chan.c dv/model/gbk_float.c -lm
	$(SKEW_FLOOR_DIR)/gbk_skew_floor -r $(SKEW_FLOOR_SEEDS) -k $(SKEW_FLOOR_SHIFT) \
	  > $(SKEW_FLOOR_DIR)/skew_floor.txt
	cat $(SKEW_FLOOR_DIR)/skew_floor.txt
