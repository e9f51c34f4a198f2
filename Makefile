# Yellowlegs-TOE build

SHELL := /bin/bash
NPROC := $(shell nproc)
TOP := yl_toe
FILELIST := rtl/yl_toe.f
BUILD := build
JOBS ?= $(NPROC)

# Note a stage's start when its recipe is expanded and print its elapsed time at the end
STAGE_START = $(eval $@_start := $(shell date +%s))
STAGE_END = @echo "$@ done in $$(( $$(date +%s) - $($@_start) )) s"

.PHONY: all lint test elab coverage formal mutants mutant-proofs model synth pnr pnr_top gate clean unit_place FORCE

all: lint elab test

# Lint the shipped file list with both front ends
lint:
	$(STAGE_START)
	verilator --lint-only -Wall -Irtl rtl/lint.vlt -f $(FILELIST) --top-module $(TOP)
	slang -Irtl -f $(FILELIST) --top $(TOP) -Werror=default
	$(STAGE_END)

# Run every unit and top-level test on fixed seeds, built with coverage for make coverage
test:
	$(STAGE_START)
	python3 dv/run_tests.py --coverage --jobs $(JOBS) --build-dir $(BUILD)/sim
	$(STAGE_END)

# Read the whole design in Yosys and check the netlist structure
elab:
	$(STAGE_START)
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	$(STAGE_END)

# Merge the coverage data of make test and check the figures
coverage: test
	$(STAGE_START)
	python3 scripts/coverage_report.py $(BUILD)/sim
	$(STAGE_END)

# Run every proof under dv/formal, as many at once as there are cores
PROOFS := $(patsubst dv/formal/%.sby,%,$(wildcard dv/formal/*.sby))

formal:
	$(STAGE_START)
	mkdir -p $(BUILD)/formal
	rm -f $(BUILD)/formal/*.result
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(PROOFS:%=$(BUILD)/formal/%.result)
	@passed=0; failed=0; for name in $(PROOFS); do \
	  if grep -qx passed $(BUILD)/formal/$$name.result 2>/dev/null; then \
	    passed=$$((passed + 1)); \
	  else \
	    echo "formal $$name: FAILED"; \
	    failed=$$((failed + 1)); \
	  fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	test $$failed -eq 0 -a $$passed -gt 0
	$(STAGE_END)

# Run one proof and print its log's summary in one piece
$(BUILD)/formal/%.result: dv/formal/%.sby FORCE
	@log=$(BUILD)/formal/$*.log; \
	start=$$(date +%s); \
	if TMPDIR=/tmp sby -f -d $(BUILD)/formal/$* $< > $$log 2>&1; then \
	  result=passed; \
	  report=$$(grep -h "summary: \|DONE" $$log | sed 's/^SBY *[0-9:]* *\[[^]]*\] */  /'); \
	else \
	  result=FAILED; \
	  report=$$(tail -n 20 $$log); \
	fi; \
	printf 'formal %s\n%s\nformal %s: %s in %d s\n' $* "$$report" $* $$result \
	  $$(( $$(date +%s) - start )); \
	echo $$result > $@

FORCE:

# Run the Murphi models
model:
	mkdir -p $(BUILD)/model
	set -e; for model in model/*.m; do \
	  name=$$(basename $$model .m); \
	  echo "model $$name"; \
	  rumur --output $(BUILD)/model/$$name.c $$model; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$name; \
	done

clean:
	rm -rf $(BUILD)

# Apply the mutant table to copies of the design, as many at once as there are cores
mutants:
	$(STAGE_START)
	python3 scripts/run_mutants.py --jobs $(JOBS)
	$(STAGE_END)

# Prove the listed surviving mutants equivalent with eqy
mutant-proofs:
	python3 dv/mutants/prove_equivalent.py --build-dir $(BUILD)/eqy

# Synthesize for ASAP7 and time the netlist at both corners
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(BUILD)/syn NUM_CORES=$(NPROC)

# The flow's bash target runs OpenSTA with the corner library lists of syn/config.mk
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow folder"; exit 1; }
	mkdir -p $(BUILD)/syn
	TMPDIR=/tmp $(SYN_FLOW) synth
	set -o pipefail; echo "sta -no_splash -exit syn/timing.tcl" | $(SYN_FLOW) --silent bash | tee $(BUILD)/syn/timing.log

# Place one unit alone through global placement and time it
UNIT ?= yl_rx_parse
UNIT_WORK ?= /tmp/yl_unit/$(UNIT)
UNIT_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/unit/config.mk UNIT=$(UNIT) WORK_HOME=$(UNIT_WORK) NUM_CORES=3

unit_place:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow folder"; exit 1; }
	mkdir -p $(UNIT_WORK)
	TMPDIR=/tmp $(UNIT_FLOW) $(UNIT_WORK)/results/asap7/$(UNIT)/base/3_3_place_gp.odb
	set -o pipefail; TMPDIR=/tmp $(UNIT_FLOW) RUN_SCRIPT=$(CURDIR)/syn/unit/place_timing.tcl \
	  RUN_LOG_NAME_STEM=place_timing run | tee $(UNIT_WORK)/place_timing.log

# Route every unit one by one and check the routed figures, then simulate the routed
# transmit MAC and the synthesized top in Icarus. A PNR_UNITS that leaves out any unit of
# LAYOUT_UNITS routes the units given and then fails as a partial run.
LAYOUT_UNITS := yl_mac_tx yl_mac_rx yl_rx_parse yl_rtx_records yl_tx_sched yl_spec_late \
  yl_rtx_timers yl_tcp_state yl_rtx_banks yl_host_events yl_host_egress yl_host_ingress \
  yl_spec_build yl_spec_tpl yl_spec_arm yl_spec_hdr yl_host_regs
PNR_UNITS ?= $(LAYOUT_UNITS)
PNR_WORK ?= /tmp/yl_pnr
PNR_CORES ?= 3

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow folder"; exit 1; }
	status=0; \
	python3 scripts/pnr_units.py --work $(PNR_WORK) --cores $(PNR_CORES) \
	  --sign-off "$(LAYOUT_UNITS)" $(PNR_UNITS) || status=1; \
	$(MAKE) --no-print-directory gate || status=1; \
	exit $$status

# Take the whole top with fewer sessions through the same flow and checks
TOP_SESSIONS ?= 2
PNR_TOP_WORK ?= /tmp/yl_pnr_top
TOP_BASE = $(PNR_TOP_WORK)/yl_toe_s$(TOP_SESSIONS)/results/asap7/yl_toe/base

pnr_top:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow folder"; exit 1; }
	python3 scripts/pnr_units.py --work $(PNR_TOP_WORK) --cores $(PNR_CORES) \
	  --top-sessions $(TOP_SESSIONS) yl_toe

# Simulate the routed transmit MAC and the synthesized top from an unknown state, then one
# session through the RTL and through the reduced top, routed if make pnr_top got that far
GATE_WORK ?= /tmp/yl_gate
TOP_NETLIST ?= $(firstword $(wildcard $(TOP_BASE)/6_final.v) $(TOP_BASE)/1_2_yosys.v)

gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME must point to the OpenROAD flow folder"; exit 1; }
	status=0; \
	python3 scripts/gate_check.py yl_mac_tx \
	  $(PNR_WORK)/yl_mac_tx/results/asap7/yl_mac_tx/base/6_final.v --work $(GATE_WORK) || status=1; \
	python3 scripts/gate_check.py yl_toe \
	  $(CURDIR)/$(BUILD)/syn/results/asap7/yl_toe/base/1_2_yosys.v --work $(GATE_WORK) || status=1; \
	python3 scripts/gate_check.py session rtl --sessions $(TOP_SESSIONS) --work $(GATE_WORK) || status=1; \
	python3 scripts/gate_check.py session $(TOP_NETLIST) --work $(GATE_WORK) || status=1; \
	exit $$status
