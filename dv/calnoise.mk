# =============================================================================
# calnoise.mk : settle measures of the calibration loops on noise alone
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

CAL_NOISE_DIR   := build/cal_noise
CAL_NOISE_SEEDS ?= 8

.PHONY: cal-noise

CAL_NOISE_SOURCES := dv/model/gbk_settle_noise.c dv/model/gbk_meas.c dv/model/gbk_chan.c \
                     dv/model/gbk_float.c

# Settle measures of the running offset, gain and skew loops on the 20 dB
# channel, the offset and gain phases from their start errors, and the
# residuals of long tracking runs at 16 symbols
cal-noise:
	@mkdir -p $(CAL_NOISE_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o $(CAL_NOISE_DIR)/gbk_settle_noise \
	  $(CAL_NOISE_SOURCES) -lm
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -DSYMBOLS=16 -o $(CAL_NOISE_DIR)/gbk_settle_noise_s16 \
	  $(CAL_NOISE_SOURCES) -lm
	$(CAL_NOISE_DIR)/gbk_settle_noise dv/tests/cases/pulse_20db.txt $(CAL_NOISE_SEEDS) \
	  > $(CAL_NOISE_DIR)/settle_noise.txt
	$(CAL_NOISE_DIR)/gbk_settle_noise_s16 dv/tests/cases/pulse_20db.txt 2 long \
	  >> $(CAL_NOISE_DIR)/settle_noise.txt
	cat $(CAL_NOISE_DIR)/settle_noise.txt
