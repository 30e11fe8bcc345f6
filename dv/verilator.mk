# =============================================================================
# verilator.mk : test list and RTL coverage in Verilator
# =============================================================================
# Included by the Makefile at the repo root, and run from there.

VLT_MK      := $(lastword $(MAKEFILE_LIST))
VLT_DIR     := build/vlt
VLT_LIST    := dv/tests/tests.txt
VLT_JOBS    ?= $(shell nproc)
VLT_TIMEOUT ?= 900
COVER_GOAL  ?= 90
PYTHON      ?= python3
TESTS       ?=

# Tests left out in Verilator, with their reason in section 6.3 of the test
# plan. make coverage VLT_SKIP= runs them all.
VLT_SKIP    ?= gbk_tb_adapt_cdr_hold_s128 gbk_dfe_s8 gbk_dfe_s128

VLT_SOURCES := $(wildcard rtl/*.sv rtl/*.f dv/tb/* dv/unit/*/* dv/model/*.c dv/model/*.h)

# -----------------------------------------------------------------------------
# Build and run options
# -----------------------------------------------------------------------------
VLT_FLAGS     := --cc --exe --main --timing --assert --timescale 1ps/1ps -Wno-fatal \
                 --x-initial unique --x-assign unique --coverage-line --coverage-user
# The thread count is passed apart from these, so that a change of
# VLT_JOBS rebuilds nothing.
# -O1, not Verilator's -Os, halves the C++ build of the 128-symbol
# configuration. -O0 halves it again but runs the tests ten times slower.
VLT_CXX       := OPT_FAST=-O1
VLT_RUN_FLAGS := +verilator+rand+reset+2

# Line and branch points in rtl/ only
define VLT_CONFIG
`verilator_config
coverage_off -file "dv/*"
endef

# -----------------------------------------------------------------------------
# Build plan, one build per top and parameter set
# -----------------------------------------------------------------------------
# Parameters not given take the top's defaults, so SYMBOLS=16 and
# SYMBOLS=16,HAS_MLSE=1 share a binary. builds.map names the build of each
# top and -G list as the runner passes them.
define VLT_PLAN_AWK
function number(text,  tick, radix, digits, result, i) {
  tick = index(text, "'")
  if (tick == 0) return text + 0
  radix = tolower(substr(text, tick + 1, 1))
  radix = radix == "b" ? 2 : radix == "o" ? 8 : radix == "h" ? 16 : 10
  digits = tolower(substr(text, tick + 2))
  result = 0
  for (i = 1; i <= length(digits); i++)
    result = result * radix + index("0123456789abcdef", substr(digits, i, 1)) - 1
  return result
}

function fail(text) {
  print "plan: " text > "/dev/stderr"
  failed = 1
  exit 1
}

function load_defaults(top, filelist,  line, source, name, value) {
  while ((getline line < filelist) > 0)
    if (line ~ ("(^|/)" top "[.]sv$$")) source = line
  close(filelist)
  if (source == "") fail("no " top ".sv in " filelist)
  count[top] = 0
  while ((getline line < source) > 0) {
    if (line !~ /^[ \t]*parameter[ \t]/) continue
    sub(/[,;)].*$$/, "", line)
    split(line, sides, "=")
    name = sides[1]
    sub(/[ \t]+$$/, "", name)
    sub(/.*[ \t]/, "", name)
    value = sides[2]
    gsub(/[ \t]/, "", value)
    order[top, ++count[top]] = name
    fallback[top, name] = number(value)
  }
  close(source)
}

/^[ \t]*(#|$$)/ { next }

{
  test = $$1; top = $$2; filelist = $$3; given = $$5
  if (!(top in count)) load_defaults(top, filelist)
  for (i = 1; i <= count[top]; i++) chosen[order[top, i]] = fallback[top, order[top, i]]
  pairs = given == "-" ? 0 : split(given, list, ",")
  for (i = 1; i <= pairs; i++) {
    split(list[i], pair, "=")
    if (!((top, pair[1]) in fallback)) fail(test ": " top " has no parameter " pair[1])
    chosen[pair[1]] = number(pair[2])
  }

  build = top
  flags = ""
  for (i = 1; i <= count[top]; i++) {
    build = build "_" order[top, i] chosen[order[top, i]]
    flags = flags " -G" order[top, i] "=" chosen[order[top, i]]
  }
  if (build in source_list && source_list[build] != filelist)
    fail(test ": " top " is built from two file lists")
  if (!(build in source_list)) {
    source_list[build] = filelist
    builds = builds " " build
    print build ".top := " top
    print build ".filelist := " filelist
    print build ".flags :=" flags
  }
  tests = tests " " test
  print test ".build := " build
  print top (given == "-" ? "" : "," given), build > map
}

END {
  if (failed) exit 1
  print "VLT_ALL_TESTS :=" tests
  print "VLT_ALL_BUILDS :=" builds
}
endef

# -----------------------------------------------------------------------------
# Runner of one test
# -----------------------------------------------------------------------------
# dv/run_tests.py calls it as its simulator. The coverage file takes the
# test's name and goes to its log folder, and a missing build exits 125.
define VLT_RUN_SH
set -f
top= seed= params= plusargs=
while [ $$# -gt 0 ]; do
  case $$1 in
    --top) top=$$2; shift ;;
    --seed) seed=$$2; shift ;;
    -G) params=$$params,$$2; shift ;;
    -f) shift ;;
    *) plusargs="$$plusargs $$1" ;;
  esac
  shift
done

coverage=$$GBK_TEST_LOGDIR/$$GBK_TEST_NAME.dat
rm -f "$$coverage"
build=$$(awk -v key="$$top$$params" '$$1 == key { print $$2; exit }' $(VLT_DIR)/builds.map)
if [ -z "$$build" ]; then
  echo "%Error: $$top$$params has no Verilator build in $(VLT_DIR)/builds.map"
elif [ ! -x $(VLT_DIR)/$$build/Vtb ]; then
  echo "%Error: the Verilator build of $$top$$params failed, see $(VLT_DIR)/$$build/build.log"
fi
if [ -z "$$build" ] || [ ! -x $(VLT_DIR)/$$build/Vtb ]; then
  exit 125
fi
exec $(VLT_DIR)/$$build/Vtb $(VLT_RUN_FLAGS) +verilator+seed+$$seed \
  +verilator+coverage+file+$$coverage $$plusargs
endef

# Options and configuration are rewritten only when they change, so that an
# edit of this file elsewhere rebuilds nothing
ifneq ($(filter vlt-% coverage,$(MAKECMDGOALS)),)
$(shell mkdir -p $(VLT_DIR)/run)
ifneq ($(file <$(VLT_DIR)/flags),$(VLT_FLAGS) $(VLT_CXX))
$(file >$(VLT_DIR)/flags,$(VLT_FLAGS) $(VLT_CXX))
endif
ifneq ($(file <$(VLT_DIR)/tb.vlt),$(VLT_CONFIG))
$(file >$(VLT_DIR)/tb.vlt,$(VLT_CONFIG))
endif
include $(VLT_DIR)/plan.mk
VLT_TESTS  := $(filter-out $(VLT_SKIP),$(if $(TESTS),$(shell printf '%s\n' $(VLT_ALL_TESTS) | grep -E -e '$(TESTS)'),$(VLT_ALL_TESTS)))
VLT_BUILDS := $(sort $(foreach test,$(VLT_TESTS),$($(test).build)))
VLT_SPACE  := $(subst ,, )
VLT_MATCH  := $(subst $(VLT_SPACE),|,$(strip $(VLT_TESTS)))
VLT_COVER  := $(sort $(foreach test,$(filter-out $(VLT_SKIP),$(VLT_ALL_TESTS)),$($(test).build)))
endif

$(VLT_DIR)/plan.mk: $(VLT_LIST) $(VLT_MK)
	$(file >$(VLT_DIR)/plan.awk,$(VLT_PLAN_AWK))
	awk -v map=$(VLT_DIR)/builds.map -f $(VLT_DIR)/plan.awk $(VLT_LIST) > $@.new
	mv $@.new $@

$(VLT_DIR)/run.sh: $(VLT_MK)
	$(file >$@,$(VLT_RUN_SH))

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# A build that fails leaves no binary, and its tests fail in the runner. The
# C++ compile is a sub-make of this one, so every build shares its jobs. The
# binary takes the time the build started, so a source edited during the
# build is seen as newer.
define vlt_build
$(VLT_DIR)/$(1)/Vtb: $(VLT_DIR)/flags $(VLT_DIR)/tb.vlt $(VLT_SOURCES)
	@rm -rf $(VLT_DIR)/$(1) && mkdir -p $(VLT_DIR)/$(1)
	@touch $(VLT_DIR)/$(1)/started
	@echo "vlt: building $(1)"
	@if verilator $(VLT_FLAGS) --verilate-jobs $(VLT_JOBS) $(VLT_DIR)/tb.vlt \
	      --top-module $($(1).top) -f $($(1).filelist) $($(1).flags) --Mdir $(VLT_DIR)/$(1) \
	      -o Vtb > $(VLT_DIR)/$(1)/build.log 2>&1 && \
	    $(MAKE) --no-print-directory -C $(VLT_DIR)/$(1) -f V$($(1).top).mk $(VLT_CXX) \
	      >> $(VLT_DIR)/$(1)/build.log 2>&1; then \
	  touch -r $(VLT_DIR)/$(1)/started $$@; \
	  echo "vlt: built $(1)"; \
	else \
	  echo "vlt: build of $(1) FAILED ($(VLT_DIR)/$(1)/build.log)"; \
	  grep -m 20 '%Error' $(VLT_DIR)/$(1)/build.log || tail -n 20 $(VLT_DIR)/$(1)/build.log; \
	  rm -f $$@; \
	fi
endef
$(foreach build,$(VLT_BUILDS),$(eval $(call vlt_build,$(build))))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: vlt-build vlt-test coverage

# The 128-symbol builds start first, because each spends over four minutes
# in Verilator on one core before its C++ compile can start
VLT_ORDER := $(foreach build,$(VLT_BUILDS),$(if $(findstring SYMBOLS128,$(build)),$(build))) \
             $(foreach build,$(VLT_BUILDS),$(if $(findstring SYMBOLS128,$(build)),,$(build)))

vlt-build: $(foreach build,$(VLT_ORDER),$(VLT_DIR)/$(build)/Vtb)

# Builds with every job, then the tests through the runner of `make test`
vlt-test: $(VLT_DIR)/run.sh
	@$(MAKE) --no-print-directory -f $(VLT_MK) -j$(VLT_JOBS) vlt-build TESTS='$(TESTS)'
	$(PYTHON) dv/run_tests.py --sim "sh $(VLT_DIR)/run.sh" --logdir $(VLT_DIR)/run \
	  --jobs $(VLT_JOBS) --timeout $(VLT_TIMEOUT) --tests '^($(VLT_MATCH))$$'

# A build that failed, a failing test not on the known-issues list, missing
# data and a figure below the goal not on that list fail the target, after
# the report
coverage:
	@rm -rf $(VLT_DIR)/coverage && mkdir -p $(VLT_DIR)/coverage
	@rm -f $(VLT_DIR)/run/*.dat $(VLT_DIR)/run/*.log
	@rc=0; start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(VLT_MK) -j$(VLT_JOBS) vlt-build TESTS=; \
	echo "coverage: builds took $$(( $$(date +%s) - start )) s with $(VLT_JOBS) jobs"; \
	$(MAKE) --no-print-directory -f $(VLT_MK) vlt-test TESTS= || rc=1; \
	for build in $(VLT_COVER); do \
	  [ -x $(VLT_DIR)/$$build/Vtb ] || { echo "coverage: FAILED, no build of $$build"; rc=1; }; \
	done; \
	if ls $(VLT_DIR)/run/*.dat > /dev/null 2>&1; then \
	  verilator_coverage --write $(VLT_DIR)/coverage/merged.dat $(VLT_DIR)/run/*.dat && \
	  $(PYTHON) dv/coverage.py --goal $(COVER_GOAL) --runs $(VLT_DIR)/run --per-test \
	    --annotate $(VLT_DIR)/coverage/annotated $(VLT_DIR)/coverage/merged.dat || rc=1; \
	else \
	  echo "coverage: FAILED, no test wrote coverage data"; rc=1; \
	fi; \
	echo "coverage: builds and tests took $$(( $$(date +%s) - start )) s with $(VLT_JOBS) jobs"; \
	exit $$rc
