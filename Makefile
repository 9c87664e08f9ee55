# Wilberforce-NPU build and test entry points

BUILD ?= build
override BUILD := $(abspath $(BUILD))
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)

RTL_INC := rtl/include
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          -I$(RTL_INC) -Idv/checkers --x-assign unique --x-initial unique \
          -CFLAGS -O1 --output-split 20000 -j $(JOBS)

UNITS := tenc spad pe post opf dma cmd

.PHONY: all ci lint lint-sim lint-asic elab test test-units test-top tb formal clean
all: lint test elab

ci:
	$(PYTHON) dv/ci.py

# Lint every shipped build with Verilator and slang
lint: lint-sim lint-asic

lint-sim:
	$(VERILATOR) --lint-only -Wall -I$(RTL_INC) rtl/lint.vlt -f rtl/sim.f --top-module wf_npu_top
	slang -q -I$(RTL_INC) -f rtl/sim.f --top wf_npu_top

lint-asic:
	$(VERILATOR) --lint-only -Wall -DWF_ASIC -I$(RTL_INC) rtl/lint.vlt syn/ihp_blackbox.v \
	  -f rtl/synth.f --top-module wf_npu_top
	slang -q -DWF_ASIC -I$(RTL_INC) syn/ihp_blackbox.v -f rtl/synth.f --top wf_npu_top

# Elaborate the synthesis build in Yosys and fail on latches, loops, undriven or multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp TERM=dumb yosys -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl

# Unit testbenches: dv/unit/NAME/tb_NAME.sv with its own files.f
unit-%:
	@mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(VFLAGS) --top-module tb_$* -Mdir $(BUILD)/unit-$* \
	  -f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(BUILD)/unit-$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/unit-$*/build.log; exit 1)
	cd $(BUILD)/unit-$* && ./sim +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
	@grep -q "TEST PASSED" $(BUILD)/unit-$*/run.log

test-units:
	@pass=0; fail=0; \
	for unit in $(UNITS); do \
	  if $(MAKE) --no-print-directory unit-$$unit > $(BUILD)/unit-$$unit.log 2>&1; \
	  then echo "unit $$unit: PASS"; pass=$$((pass+1)); \
	  else echo "unit $$unit: FAIL"; tail -5 $(BUILD)/unit-$$unit.log; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# Top-level testbench and case runs
tb:
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) $(VFLAGS) --top-module tb_top -Mdir $(BUILD)/tb \
	  -f rtl/sim.f -f dv/checkers/checkers.f -f dv/tb/tb.f -o sim > $(BUILD)/tb/build.log 2>&1 \
	  || (tail -30 $(BUILD)/tb/build.log; exit 1)

test-top: tb
	$(PYTHON) dv/run_tests.py --sim $(BUILD)/tb/sim --build $(BUILD)/cases \
	  --list dv/tests/lists/ci.txt

test: test-units test-top

# Proofs
formal:
	@mkdir -p $(BUILD)/formal
	cd dv/formal && sby -f -d $(BUILD)/formal/wf_fifo wf_fifo.sby

clean:
	rm -rf $(BUILD)
