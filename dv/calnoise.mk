# =============================================================================
# calnoise.mk : window corrections of the settle test on noise alone
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

CAL_NOISE_DIR := build/cal_noise

.PHONY: cal-noise

# Largest offset and gain corrections of a window, before the loop gain, in
# 1/16 of a trim code, on the 20 dB channel with no sub-ADC errors
cal-noise:
	@mkdir -p $(CAL_NOISE_DIR)
	gcc -std=c99 -O2 -Wall -Wextra -Idv/model -o $(CAL_NOISE_DIR)/gbk_settle_noise \
	  dv/model/gbk_settle_noise.c dv/model/gbk_chan.c -lm
	$(CAL_NOISE_DIR)/gbk_settle_noise > $(CAL_NOISE_DIR)/settle_noise.txt
	cat $(CAL_NOISE_DIR)/settle_noise.txt
