`verilator_config
// =============================================================================
// lint.vlt : lint waivers of Grosbeak-RXDSP, read by `make lint`
// =============================================================================
// Waivers of the --lint-only -Wall run are lint_off lines below, each naming
// its rule, file and lines, with the reason in a comment just above it.
//
// slang waivers stay here too, so that all waivers are in one place: a line
//   // slang: -Wno-<warning>  <reason>
// gives its option to every slang run of `make lint` (tools/tools.mk reads
// the option, the word after "slang:").
//
// Waivers:

// Package constants publish the interface (latencies, stage numbers, register
// map); no build uses all of them (HAS_MLSE=0 and HAS_MONITOR=0 leave units
// out, and some name stages for the testbench), so an unused one is no fault.
lint_off -rule UNUSEDPARAM -file "*/gbk_*pkg.sv"

// i_rst_n clears the PREADY flop at once and every other flop at the clock
// edge. The mix is deliberate: the port must come from a flip-flop and must
// be low in the first cycle of a reset (interface datasheet, section 6.1).
lint_off -rule SYNCASYNCNET -file "*/gbk_top.sv"
