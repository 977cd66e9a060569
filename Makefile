# Arrowroot-CAE build entry points

BUILD ?= build
TOP_F := rtl/top/top.f
PYTHON ?= python3
VERILATOR_LINT := verilator --lint-only -Wall --top-module arr_top rtl/lint_waivers.vlt

.PHONY: lint test elab model clean

lint:
	$(VERILATOR_LINT) -f $(TOP_F)
	$(VERILATOR_LINT) -f $(TOP_F) -GPKA_EN=0 -GCHACHA_EN=0
	slang --top arr_top -f $(TOP_F)
	slang --top arr_top -f $(TOP_F) -G PKA_EN=0 -G CHACHA_EN=0

test:
	$(PYTHON) -m pytest -q dv

elab:
	mkdir -p $(BUILD)/elab
	yosys -l $(BUILD)/elab/yosys.log -s syn/elab.ys > /dev/null
	@grep -A3 "Printing statistics" $(BUILD)/elab/yosys.log | head -4

model:
	dv/murphi/run $(BUILD)/murphi

clean:
	rm -rf $(BUILD)
