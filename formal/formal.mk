# =============================================================================
# formal.mk : formal proofs of make formal
# =============================================================================
# Included by the Makefile at the repository root and run from there.
#   make formal [FORMAL_PROOFS="dfe_eqy dfe_prove"] [FORMAL_TIMEOUT=seconds]

FORMAL_DIR     := build/formal
FORMAL_TIMEOUT ?= 600

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
FORMAL_PROOFS ?= coef_swap dfe_eqy dfe_bmc dfe_prove cdr_step adapt_m25 adapt_gap mon_count skew_m54 cal_pass

FORMAL_coef_swap := sby -f -d $(FORMAL_DIR)/coef_swap formal/coef_swap/coef_swap.sby
FORMAL_dfe_eqy   := eqy -f -d $(FORMAL_DIR)/dfe_eqy   formal/dfe_eqy/gbk_dfe.eqy
FORMAL_dfe_bmc   := sby -f -d $(FORMAL_DIR)/dfe_bmc   formal/dfe_eqy/gbk_dfe.sby bmc
FORMAL_dfe_prove := sby -f -d $(FORMAL_DIR)/dfe_prove formal/dfe_eqy/gbk_dfe.sby prove
FORMAL_cdr_step  := sby -f -d $(FORMAL_DIR)/cdr_step  formal/cdr_step/cdr_step.sby
FORMAL_adapt_m25 := $(PYTHON) formal/adapt_m25/adapt_m25.py $(FORMAL_DIR)/adapt_m25
FORMAL_adapt_gap := sby -f -d $(FORMAL_DIR)/adapt_gap formal/adapt_gap/adapt_gap.sby
FORMAL_mon_count := sby -f -d $(FORMAL_DIR)/mon_count formal/mon_count/mon_count.sby
FORMAL_skew_m54  := $(PYTHON) formal/skew_m54/skew_m54.py $(FORMAL_DIR)/skew_m54
FORMAL_cal_pass  := sby -f -d $(FORMAL_DIR)/cal_pass  formal/cal_pass/cal_pass.sby

# -----------------------------------------------------------------------------
# Run all in parallel, one line each
# -----------------------------------------------------------------------------
# A proof passes only if its tool exits with 0 and leaves a PASS file in its
# work folder. An undecided proof (UNKNOWN) or a timeout is a failure.
define formal_start
( start=$$(date +%s); rc=0; \
  TMPDIR=/tmp timeout -k 10 $(FORMAL_TIMEOUT) $(FORMAL_$(1)) > $(FORMAL_DIR)/$(1).log 2>&1 || rc=$$?; \
  seconds=$$(( $$(date +%s) - start )); \
  verdict="no verdict"; \
  for name in PASS FAIL UNKNOWN ERROR TIMEOUT; do \
    if [ -f $(FORMAL_DIR)/$(1)/$$name ]; then verdict=$$name; break; fi; \
  done; \
  if [ $$rc -eq 0 ] && [ "$$verdict" = PASS ]; then line="PASS ($$seconds s)"; \
  elif [ $$rc -eq 124 ] || [ $$rc -eq 137 ]; then line="FAIL (timeout after $(FORMAL_TIMEOUT) s)"; \
  else line="FAIL ($$verdict, exit $$rc, $$seconds s, $(FORMAL_DIR)/$(1).log)"; fi; \
  echo "formal $(1): $$line" > $(FORMAL_DIR)/$(1).result ) &
endef

.PHONY: formal
formal:
	@mkdir -p $(FORMAL_DIR); rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS))); \
	$(foreach p,$(FORMAL_PROOFS),$(call formal_start,$(p))) \
	wait; rc=0; \
	for p in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$p.result ]; then cat $(FORMAL_DIR)/$$p.result; else echo "formal $$p: FAIL (no result)"; rc=1; fi; \
	  grep -q ': PASS' $(FORMAL_DIR)/$$p.result 2>/dev/null || rc=1; \
	done; exit $$rc
