# Gybe-L2 build and test targets

SHELL      := /bin/bash
ROOT       := $(abspath .)
BUILD      := $(ROOT)/build
RTL_F      := rtl/gyb_l2.f
MACRO_F    := rtl/macros/macros.f
TOP        := gyb_l2_top
JOBS       ?= $(shell nproc 2>/dev/null || echo 2)

COVERAGE   ?= 1

.PHONY: ci lint lint-verilator lint-slang test coverage coverage-report elab mutants model formal \
	synth pnr gate-reset gate-test clean

# One PASS or FAIL line per check, then the tally. The tests build with coverage, so the coverage
# report reads the data of the same run. The proofs run beside the tests on a quarter of the jobs;
# their limit counts CPU time, so the shared machine does not end them early.
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 3) / 4 )))

ci:
	@mkdir -p $(BUILD)
	@set -o pipefail; { phase() { local t=$$SECONDS; "$$@"; echo "  time: $$2 $$((SECONDS - t)) s"; }; \
	  phase $(MAKE) lint -s --no-print-directory; \
	  phase $(MAKE) formal -s --no-print-directory JOBS=$(FORMAL_JOBS) >$(BUILD)/formal.out 2>&1 & \
	  formal_pid=$$!; \
	  phase $(MAKE) test -s --no-print-directory COVERAGE=1 T=; \
	  phase $(MAKE) coverage-report -s --no-print-directory; \
	  phase $(MAKE) elab -s --no-print-directory; \
	  wait $$formal_pid; cat $(BUILD)/formal.out; \
	  phase $(MAKE) mutants -s --no-print-directory COVERAGE=1; } 2>&1 | tee $(BUILD)/ci.log
	@p=$$(grep -c '^PASS' $(BUILD)/ci.log); f=$$(grep -c '^FAIL' $(BUILD)/ci.log); \
	  x=$$(grep -c '^XFAIL' $(BUILD)/ci.log); \
	  echo "$$x known failures (README, Known issues)"; echo "$$p passed, $$f failed"; test $$f -eq 0

lint: lint-verilator lint-slang

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@if verilator --lint-only -Wall rtl/lint/verilator.vlt -f $(RTL_F) -f $(MACRO_F) \
	    --top-module $(TOP) -Mdir $(BUILD)/lint >$(BUILD)/lint/verilator.log 2>&1; \
	  then echo "PASS lint/verilator"; \
	  else echo "FAIL lint/verilator"; head -n 40 $(BUILD)/lint/verilator.log | sed 's/^/  /'; fi

lint-slang:
	@mkdir -p $(BUILD)/lint
	@if slang --top $(TOP) -f $(RTL_F) -f $(MACRO_F) >$(BUILD)/lint/slang.log 2>&1 \
	    && ! grep -q 'warning:' $(BUILD)/lint/slang.log; \
	  then echo "PASS lint/slang"; \
	  else echo "FAIL lint/slang"; grep -E 'error|warning' $(BUILD)/lint/slang.log | head -n 40 | sed 's/^/  /'; fi

test:
	@COVERAGE=$(COVERAGE) JOBS=$(JOBS) BUILD_DIR=$(BUILD)/sim dv/run_tests.sh "$(T)"

# Line and branch coverage of every file of rtl/gyb_l2.f and the benches' cover points, merged
# over all tests; dv/coverage.vlt lists what is left out and why
coverage:
	@$(MAKE) -s --no-print-directory test COVERAGE=1 T=
	@$(MAKE) -s --no-print-directory coverage-report

coverage-report:
	@python3 dv/coverage.py --build $(BUILD)/sim

elab:
	@mkdir -p $(BUILD)/elab
	@if yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl >/dev/null 2>&1; \
	  then echo "PASS elab"; \
	  else echo "FAIL elab"; grep -E -i 'error|latch|loop|driver|undriven' $(BUILD)/elab/yosys.log | head -n 30 | sed 's/^/  /'; fi

# Each unit's mutants start from that unit's bench of the last test run, if it was built alike
mutants:
	@COVERAGE=$(COVERAGE) python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS) \
	  --from-build $(BUILD)/sim

model:
	@$(MAKE) --no-print-directory -C model

# SymbiYosys tasks as file:task (file alone for a file without tasks), each with its CPU limit
FORMAL_RUNS := \
	gyb_fv_sweep:bmc \
	gyb_fv_sweep:cover \
	gyb_fv_engine:prove \
	gyb_fv_engine:cover \
	gyb_fv_plan \
	gyb_fv_mshr:prove \
	gyb_fv_mshr:cover
FORMAL_CPU  ?= 600

formal:
	@JOBS=$(JOBS) FORMAL_CPU=$(FORMAL_CPU) formal/run_formal.sh $(BUILD)/formal $(FORMAL_RUNS)

# Whole design, or one unit with UNIT=gyb_mshr (unit ports then carry the SDC's port budgets)
synth:
	@if [ -n "$(UNIT)" ]; then syn/synth.sh $(BUILD)/synth/units/$(UNIT) $(UNIT); \
	  else syn/synth.sh $(BUILD)/synth; fi

# Layout of one unit, UNIT=gyb_axi_master: routed, no router DRC violation, no negative slack at WC and BC
pnr:
	@test -n "$(UNIT)" || { echo "FAIL pnr: name the unit, make pnr UNIT=<module>"; exit 1; }
	@syn/pnr.sh $(BUILD)/pnr/$(UNIT) $(UNIT)

# The netlist of make synth (or of UNIT=<module>), started from X in Icarus, leaves reset with
# known control outputs
gate-reset:
	@if [ -n "$(UNIT)" ]; then python3 syn/gate_reset.py $(BUILD)/synth/units/$(UNIT) $(UNIT); \
	  else python3 syn/gate_reset.py $(BUILD)/synth gyb_l2_top; fi

# One top-level test in Verilator with the netlist of make synth in place of the RTL top, or with
# UNIT=<module> in place of one unit that the top instantiates without parameters
GATE_TEST ?= test_hit_latency

gate-test:
	@if [ -n "$(UNIT)" ]; then syn/gate_test.sh $(BUILD)/synth/units/$(UNIT) $(UNIT) $(GATE_TEST); \
	  else syn/gate_test.sh $(BUILD)/synth gyb_l2_top $(GATE_TEST); fi

clean:
	rm -rf $(BUILD)
