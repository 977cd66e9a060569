# Arrowroot-CAE build entry points

BUILD ?= build
TOP_F := rtl/top/top.f
PYTHON ?= python3
VERILATOR_LINT := verilator --lint-only -Wall --top-module arr_top rtl/lint_waivers.vlt

.PHONY: lint lint-default lint-reduced test pka-long models elab model synth pnr flops perf mutants gate-reset gate-test clean

# The two shipped builds lint side by side under make -j
lint: lint-default lint-reduced

lint-default:
	$(VERILATOR_LINT) -f $(TOP_F)
	slang --top arr_top -f $(TOP_F)

lint-reduced:
	$(VERILATOR_LINT) -f $(TOP_F) -GPKA_EN=0 -GCHACHA_EN=0
	slang --top arr_top -f $(TOP_F) -G PKA_EN=0 -G CHACHA_EN=0

# Both shipped top-level models, each built once and reused until its sources change
models:
	$(PYTHON) dv/common/sim.py

# Every test file spreads over all workers, because a model is built once under a lock and
# then shared. Workers build the unit models with two C++ jobs each to keep memory in bounds.
# Cases go out one at a time, slowest first (dv/conftest.py), because xdist otherwise hands a
# worker a run of consecutive cases that can keep it busy long after the others are done.
# The 40 longest cases are listed at the end. nproc counts the CPUs this process may use.
JOBS ?= $(shell nproc)
test: models
	ARR_BUILD_JOBS=2 $(PYTHON) -m pytest -q -n $(JOBS) --dist load --maxschedchunk 1 --durations=40 dv

# The PKA's top-level cases with the long stage's RSA-2048, RSA-4096 and whole ECC jobs, longest first
pka-long: models
	ARR_LONG=1 ARR_BUILD_JOBS=2 $(PYTHON) -m pytest -q -n $(JOBS) --dist load --maxschedchunk 1 --durations=0 \
		dv/tb/test_top.py -k "top_pka or top_spec_pka"

elab:
	mkdir -p $(BUILD)/elab
	$(PYTHON) -c "import sys; sys.path.insert(0, 'dv'); from common.sim import expand_file_list as e; print('\n'.join(f for f in e('$(TOP_F)') if not f.endswith('_checker.sv')))" > $(BUILD)/elab/design.f
	cd $(BUILD)/elab && yosys -l yosys.log -s $(CURDIR)/syn/elab.ys > /dev/null
	@grep -E "Found and reported|Number of cells" $(BUILD)/elab/yosys.log | tail -2

model:
	dv/murphi/run $(BUILD)/murphi

# Every unit at full size through the floorplan repair, each failing on a negative slack group
# (syn/units.tsv, SYNTH_JOBS at a time): make synth
# One unit or module: make synth UNIT=arr_aes_round
# Slack of an earlier run at the end of synthesis: make synth UNIT=arr_drbg FLOW_TARGET=slack SLACK_STAGE=1_synth
UNIT ?=
UNIT_F ?= $(TOP_F)
FLOW_TARGET ?= 2_1_floorplan
SYNTH_JOBS ?= 4
synth:
ifeq ($(UNIT),)
	TMPDIR=/tmp syn/all synth $(BUILD)/syn $(SYNTH_JOBS)
else
	TMPDIR=/tmp syn/run $(UNIT) $(UNIT_F) $(BUILD)/syn/$(UNIT) $(FLOW_TARGET)
endif

# Every layout of syn/units.tsv through routing and its sign-off checks, PNR_JOBS at a time,
# or the named ones: make pnr PIECES="arr_err arr_host"
PNR_JOBS ?= 2
PIECES ?=
# The gate-level checks read the netlists of the last plain make synth, so every one runs
# even when a layout fails, and any failure fails the target.
pnr:
	status=0; \
	TMPDIR=/tmp syn/all pnr $(BUILD)/pnr $(PNR_JOBS) $(PIECES) || status=1; \
	$(MAKE) gate-reset || status=1; \
	$(MAKE) gate-test || status=1; \
	exit $$status

# Flop bits per instance group of one unit, from elaboration: make flops UNIT=arr_host
flops:
	$(if $(UNIT),,$(error make flops needs UNIT=<unit>))
	mkdir -p $(BUILD)/flops/$(UNIT)
	$(PYTHON) -c "import sys; sys.path.insert(0, 'dv'); from common.sim import expand_file_list as e; print('\n'.join(f for f in e('$(UNIT_F)') if not f.endswith('_checker.sv')))" > $(BUILD)/flops/$(UNIT)/design.f
	cd $(BUILD)/flops/$(UNIT) && UNIT=$(UNIT) yosys -q -l yosys.log -c $(CURDIR)/syn/flops.tcl > flops.txt
	@grep "^flops" $(BUILD)/flops/$(UNIT)/flops.txt | head -21

perf:
	$(PYTHON) -m pytest -q -s dv/tb -k "perf or target3 or target4"

# Gate-level checks on the unit netlists that make synth left under SYN_BUILD, for example
# make gate-reset SYN_BUILD=/path/to/synthesis/build. GATE_UNITS picks some of the units.
SYN_BUILD ?= $(BUILD)
GATE_UNITS ?=
gate-reset:
	$(PYTHON) syn/gate_reset.py --netlists $(SYN_BUILD)/syn --work $(BUILD)/gate-reset $(if $(GATE_UNITS),--units $(GATE_UNITS))

# One top-level case on arr_top with every unit from its netlist (default build parameters).
# Each unit is verilated on its own, because one Verilator run over all four million cells
# would need about 30 GB.
GATE_CASE ?= top_hmac_esp.null_beside_gcm
gate-test:
	ARR_BUILD_JOBS=2 $(PYTHON) syn/gate_test.py --hierarchical --netlists $(SYN_BUILD)/syn --work $(BUILD)/gate-test --case $(GATE_CASE)

# Planted faults from dv/mutants/mutants.tsv, each in its own copy under build/mutants
MUTANT_JOBS ?= $(shell nproc)
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
