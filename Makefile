# Gybe-L2 build and test targets

SHELL      := /bin/bash
ROOT       := $(abspath .)
BUILD      := $(ROOT)/build
RTL_F      := rtl/gyb_l2.f
MACRO_F    := rtl/macros/macros.f
TOP        := gyb_l2_top
JOBS       ?= $(shell nproc 2>/dev/null || echo 2)

.PHONY: ci lint lint-verilator lint-slang test elab mutants model formal synth pnr gate-reset clean

# One PASS or FAIL line per check, then the tally
ci:
	@mkdir -p $(BUILD)
	@set -o pipefail; { $(MAKE) -s --no-print-directory lint; \
	  $(MAKE) -s --no-print-directory test; \
	  $(MAKE) -s --no-print-directory elab; \
	  $(MAKE) -s --no-print-directory mutants; } 2>&1 | tee $(BUILD)/ci.log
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
	@JOBS=$(JOBS) BUILD_DIR=$(BUILD)/sim dv/run_tests.sh $(T)

elab:
	@mkdir -p $(BUILD)/elab
	@if yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl >/dev/null 2>&1; \
	  then echo "PASS elab"; \
	  else echo "FAIL elab"; grep -E -i 'error|latch|loop|driver|undriven' $(BUILD)/elab/yosys.log | head -n 30 | sed 's/^/  /'; fi

mutants:
	@python3 dv/mutants/mutants.py run --build $(BUILD)/mutants --jobs $(JOBS)

model:
	@$(MAKE) --no-print-directory -C model

# SymbiYosys proofs of the maintenance sweep, one PASS or FAIL line per .sby task
FORMAL_RUNS := gyb_fv_sweep:bmc gyb_fv_sweep:cover gyb_fv_engine:prove gyb_fv_engine:cover gyb_fv_plan:
formal:
	@mkdir -p $(BUILD)/formal
	@f=0; for run in $(FORMAL_RUNS); do sby_file=$${run%%:*}; task=$${run#*:}; \
	  name=$$sby_file$${task:+_$$task}; \
	  if (cd formal && timeout 300 sby -f $$sby_file.sby $$task -d $(BUILD)/formal/$$name \
	      >$(BUILD)/formal/$$name.log 2>&1) && grep -q 'DONE (PASS' $(BUILD)/formal/$$name.log; \
	  then echo "PASS formal/$$name"; \
	  else echo "FAIL formal/$$name (see $(BUILD)/formal/$$name.log)"; f=1; fi; \
	  grep -h 'summary: Elapsed clock' $(BUILD)/formal/$$name.log | sed 's/^.*summary: /  /'; \
	done; test $$f -eq 0

# Whole design, or one unit with UNIT=gyb_mshr (unit ports then carry the SDC's port budgets)
synth:
	@if [ -n "$(UNIT)" ]; then syn/synth.sh $(BUILD)/synth/units/$(UNIT) $(UNIT); \
	  else syn/synth.sh $(BUILD)/synth; fi

# Layout of one unit, UNIT=gyb_axi_master: routed, no router DRC violation, no negative slack at WC and BC
pnr:
	@test -n "$(UNIT)" || { echo "FAIL pnr: name the unit, make pnr UNIT=<module>"; exit 1; }
	@syn/pnr.sh $(BUILD)/pnr/$(UNIT) $(UNIT)

# The unit's synthesized netlist, started from X in Icarus, leaves reset with known control outputs
gate-reset:
	@test -n "$(UNIT)" || { echo "FAIL gate-reset: name the unit, make gate-reset UNIT=<module>"; exit 1; }
	@python3 syn/gate_reset.py $(BUILD)/synth/units/$(UNIT) $(UNIT)

clean:
	rm -rf $(BUILD)
