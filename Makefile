# Railhead-QAE build and check targets

SHELL := /bin/bash
BUILDS := $(basename $(notdir $(wildcard rtl/*.f)))
export TMPDIR := /tmp
# One job slot of RH_JOB_SLOTS for each tool run, where .ci/run shares its slots
SLOT := bash dv/scripts/slot.sh

.PHONY: all lint test rates elab mutants coverage formal model synth pnr gatesim gatetop clean
all: lint test elab

# LINT
lint:
	@test -n "$(BUILDS)" || { echo "lint: no build file list in rtl/"; exit 1; }
	@set -e; for top in $(BUILDS); do \
	  echo "lint: verilator -Wall $$top"; \
	  $(SLOT) "lint:$$top verilator" verilator --lint-only -Wall --top-module $$top rtl/lint_waivers.vlt \
	    $$(ls rtl/$$top.vlt 2>/dev/null) -f rtl/$$top.f; \
	  echo "lint: slang $$top"; \
	  $(SLOT) "lint:$$top slang" slang --quiet --top $$top -f rtl/$$top.f; \
	done

# TESTS: every bench built once with coverage, each run writing build/sim/<bench>/coverage/
test:
	python3 dv/scripts/run_tests.py $(BENCH)

# RATES (outside CI): the top-level bench's measured figures over four seeds, each run's own and
# the three above it, with the lowest and highest of each figure
RATE_RUNS := top.probe_rate 'top.slverr_last_beat*' 'top.mix_fault_isolation*' \
  'top.partition_rate_*' 'top.filter_rate*' 'top.sort_rate_*' 'top.sort_merge_*'
rates:
	python3 dv/scripts/run_tests.py --seeds 4 $(RATE_RUNS)

# COVERAGE: lines and branches per unit and for the whole RTL, and the top bench's covergroup
# bins, merged over every run of make test (dv/scripts/coverage_report.py)
coverage: test
	$(SLOT) "coverage report" python3 dv/scripts/coverage_report.py

# FORMAL: the properties proved with sby (dv/formal/run.sh)
formal:
	$(SLOT) "formal run" bash dv/formal/run.sh

# ELABORATION
# Every bit of the interrupt outputs of rh_qae leaves for another clock domain,
# so it must be driven by a flip-flop with no cell between
ELAB_IRQ_CHECK := select -assert-count 1 rh_qae/o:irq_ring; select -assert-count 1 rh_qae/o:irq_ras; \
  splitnets -ports rh_qae/o:irq_ring rh_qae/o:irq_ras; opt_clean -purge; \
  select -assert-none rh_qae/o:irq_ring* rh_qae/o:irq_ras %u rh_qae/t:\$$*ff* %co1 %d
elab:
	@test -n "$(BUILDS)" || { echo "elab: no build file list in rtl/"; exit 1; }
	@set -e; mkdir -p build/elab; for top in $(BUILDS); do \
	  echo "elab: yosys $$top"; \
	  irq_check=""; if [ $$top = rh_qae ]; then irq_check="$(ELAB_IRQ_CHECK)"; fi; \
	  $(SLOT) "elab:$$top yosys" yosys -q -l build/elab/$$top.log -p "read_slang --top $$top -f rtl/$$top.f; \
	    hierarchy -check -top $$top; proc; opt_clean; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	    check -assert -noinit; $$irq_check"; \
	done

# MUTANTS: the rows of dv/mutants/mutants.tsv whose units are in CI, one build per bench
mutants:
	bash dv/mutants/run.sh $(MUTANTS)

# SYNTHESIS (outside CI): full size, ASAP7 slow corner, 600 MHz, macros as black boxes.
# Units run in parallel, up to SYNTH_JOBS steps within SYNTH_MEMORY_GB, each
# step within SYNTH_TIMEOUT_MIN, and finished ones are kept in RH_SYNTH_CACHE
# (default build/synth/cache).
SYNTH_TOP ?= rh_qae
synth:
	@test -n "$$FLOW_HOME" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@python3 syn/synth.py --top $(SYNTH_TOP) --params "$(PARAMS)"; status=$$?; \
	  cat build/synth/$(SYNTH_TOP)/summary.txt 2>/dev/null; exit $$status

# LAYOUT (outside CI): every unit of the finished make synth through the OpenROAD flow, or
# the one in PNR_TOP, each with the units below it as blocks, then its sign-off checks.
# Units run in parallel, up to PNR_JOBS within PNR_MEMORY_GB, each within PNR_TIMEOUT_MIN
# (0 for none), and a unit whose inputs have not changed since its last run is not run again.
pnr:
	@test -n "$$FLOW_HOME" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	python3 syn/pnr.py $(if $(PNR_TOP),--top $(PNR_TOP)) --params "$(PARAMS)"

# GATE-LEVEL RESET CHECK (outside CI): the routed netlist of a unit, else a synthesized one
gatesim:
	@test -n "$$FLOW_HOME" || { echo "gatesim: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GATE_TOP)" || { echo "gatesim: name the unit in GATE_TOP"; exit 1; }
	python3 syn/gatesim.py --top $(GATE_TOP) $(if $(GATE_SYNTH),--synth $(GATE_SYNTH))

# GATE-LEVEL TOP RUNS (outside CI): top-level bench runs with the synthesized netlists of the
# units in GATE_UNITS in place of their RTL
gatetop:
	@test -n "$$FLOW_HOME" || { echo "gatetop: FLOW_HOME is not set"; exit 1; }
	@test -n "$(GATE_UNITS)" || { echo "gatetop: name the units in GATE_UNITS"; exit 1; }
	python3 syn/gate_top.py $(GATE_UNITS) $(if $(GATE_SYNTH),--synth $(GATE_SYNTH))

# PROTOCOL MODELS (outside CI)
model:
	bash dv/protocol/run_models.sh

clean:
	rm -rf build
