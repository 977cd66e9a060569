# Arrowroot-CAE build entry points

BUILD ?= build
TOP_F := rtl/top/top.f
PYTHON ?= python3
VERILATOR_LINT := verilator --lint-only -Wall --top-module arr_top rtl/lint_waivers.vlt

.PHONY: lint test elab model synth perf mutants clean

# The PKA is linted on its own until arr_top instantiates it
lint:
	$(VERILATOR_LINT) -f $(TOP_F)
	$(VERILATOR_LINT) -f $(TOP_F) -GPKA_EN=0 -GCHACHA_EN=0
	slang --top arr_top -f $(TOP_F)
	slang --top arr_top -f $(TOP_F) -G PKA_EN=0 -G CHACHA_EN=0
	verilator --lint-only -Wall --top-module arr_pka rtl/lint_waivers.vlt -f rtl/common/common.f -f rtl/pka/pka.f
	slang --top arr_pka -f rtl/common/common.f -f rtl/pka/pka.f

# The top-level model is built once up front. Each test file runs in one worker, because the
# tests of a file share its model.
JOBS ?= 4
test:
	$(PYTHON) dv/common/sim.py
	ARR_PREBUILT=top $(PYTHON) -m pytest -q -n $(JOBS) --dist loadfile dv

elab:
	mkdir -p $(BUILD)/elab
	$(PYTHON) -c "import sys; sys.path.insert(0, 'dv'); from common.sim import expand_file_list as e; print('\n'.join(f for f in e('$(TOP_F)') if not f.endswith('_checker.sv')))" > $(BUILD)/elab/design.f
	cd $(BUILD)/elab && yosys -l yosys.log -s $(CURDIR)/syn/elab.ys > /dev/null
	@grep -E "Found and reported|Number of cells" $(BUILD)/elab/yosys.log | tail -2

model:
	dv/murphi/run $(BUILD)/murphi

# One unit through the OpenROAD flow up to floorplan timing (outside CI): make synth UNIT=arr_aes_round
UNIT ?= arr_aes_round
UNIT_F ?= $(TOP_F)
FLOW_TARGET ?= floorplan
synth:
	TMPDIR=/tmp syn/run $(UNIT) $(UNIT_F) $(BUILD)/syn/$(UNIT) $(FLOW_TARGET)
	@grep -E "^(tns|wns|worst slack)" $(BUILD)/syn/$(UNIT)/reports/asap7/$(UNIT)/base/2_floorplan_final.rpt

perf:
	ARR_PERF=1 $(PYTHON) -m pytest -q -s dv/tb -k perf

# Planted faults from dv/mutants/mutants.tsv, each in its own copy under build/mutants
MUTANT_JOBS ?= 8
mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
