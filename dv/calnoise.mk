# =============================================================================
# calnoise.mk : settle measures of the calibration loops on noise alone
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

CAL_NOISE_DIR   := build/cal_noise
CAL_NOISE_SEEDS ?= 8

.PHONY: cal-noise

# Settle measures of the running offset, gain and skew loops on the 20 dB
# channel, and the offset, gain and skew phases from their start errors
cal-noise:
	@mkdir -p $(CAL_NOISE_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o $(CAL_NOISE_DIR)/gbk_settle_noise \
	  dv/model/gbk_settle_noise.c dv/model/gbk_meas.c dv/model/gbk_chan.c dv/model/gbk_float.c -lm
	$(CAL_NOISE_DIR)/gbk_settle_noise dv/tests/cases/pulse_20db.txt $(CAL_NOISE_SEEDS) \
	  > $(CAL_NOISE_DIR)/settle_noise.txt
	cat $(CAL_NOISE_DIR)/settle_noise.txt
