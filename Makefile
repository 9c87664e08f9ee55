# Wilberforce-NPU build and test entry points

BUILD ?= build
override BUILD := $(abspath $(BUILD))
VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
MUTANT_JOBS ?= 2

# C++ optimization of the top-level and unit builds. Unit runs take seconds,
# so their builds skip the optimizer, which costs most of their compile time.
TOP_OPT ?= -O1
UNIT_OPT ?= -O0

RTL_INC := rtl/include
VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
          -I$(RTL_INC) -Idv/checkers --x-assign unique --x-initial unique \
          --output-split 20000 -j $(JOBS)
TOP_FLAGS = $(VFLAGS) -CFLAGS $(TOP_OPT)

# Share compiled objects between builds through ccache where it is installed.
# The cache is kept in the build folder because CI runs with an empty HOME.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(BUILD)/ccache
export CCACHE_BASEDIR ?= $(BUILD)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

UNITS := tenc spad pe post opf dma cmd

.PHONY: all ci lint lint-sim lint-asic elab test test-units test-top test-top-cov tb tb-cov formal clean \
        xcheck xcheck-job
all: lint test elab

ci:
	BUILD=$(BUILD) $(PYTHON) dv/ci.py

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

# Unit testbenches: dv/unit/NAME/tb_NAME.sv with its own files.f. Every unit
# build carries the coverage counters, so one run gives both the verdict and
# the coverage file. The C++ is kept in fixed pieces, not grouped by job
# count, so a mutant copy finds every piece that its line leaves unchanged in
# the compiler cache.
UNIT_FLAGS = $(VFLAGS) -CFLAGS $(UNIT_OPT) --output-groups 0 --output-split 60000 \
             $(COVERAGE_FLAGS) dv/coverage/coverage.vlt

unit-%:
	@mkdir -p $(BUILD)/unit-$*
	@rm -f $(BUILD)/unit-$*/sim $(BUILD)/unit-$*/run.log $(BUILD)/unit-$*/coverage.dat
	@echo "unit $*: building"
	$(VERILATOR) $(UNIT_FLAGS) --top-module tb_$* -Mdir $(BUILD)/unit-$* \
	  -f dv/unit/$*/files.f dv/unit/$*/tb_$*.sv -o sim > $(BUILD)/unit-$*/build.log 2>&1 \
	  || (tail -30 $(BUILD)/unit-$*/build.log; exit 1)
	@echo "unit $*: running"
	cd $(BUILD)/unit-$* && ./sim +verilator+rand+reset+2 +verilator+seed+1 \
	  +verilator+coverage+file+coverage.dat | tee run.log
	@grep -q "TEST PASSED" $(BUILD)/unit-$*/run.log

test-units:
	@mkdir -p $(BUILD)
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
	$(VERILATOR) $(TOP_FLAGS) --top-module tb_top -Mdir $(BUILD)/tb \
	  -f rtl/sim.f -f dv/checkers/checkers.f -f dv/tb/tb.f -o sim > $(BUILD)/tb/build.log 2>&1 \
	  || (tail -30 $(BUILD)/tb/build.log; exit 1)

test-top: tb
	$(PYTHON) dv/run_tests.py --sim $(BUILD)/tb/sim --build $(BUILD)/cases \
	  --list dv/tests/lists/ci.txt

test: test-units test-top

# Four-state port check of the RTL under Icarus from X: reset and registers, then one job
XCHECK_CASE ?= conv3x3_s1_pad1_int8
XCHECK_DESC = $(shell awk '$$1 == "push" { print $$2; exit }' dv/tests/cases/$(XCHECK_CASE)/case.txt)

xcheck:
	@mkdir -p $(BUILD)/xcheck
	iverilog -g2012 -I$(RTL_INC) -s tb_xcheck -o $(BUILD)/xcheck/sim -c rtl/sim.f dv/tb/tb_xcheck.v
	cd $(BUILD)/xcheck && vvp -n sim | tee reset.log && grep -q "TEST PASSED" reset.log

xcheck-job: xcheck
	cd $(BUILD)/xcheck && vvp -n sim +image=$(CURDIR)/dv/tests/cases/$(XCHECK_CASE)/mem.hex \
	  +desc=$(XCHECK_DESC) | tee job.log && grep -q "TEST PASSED" job.log

# Proofs, run FORMAL_JOBS at a time because each solver uses one core. The
# longest proofs start first.
FORMAL_PROOFS := wf_cmd_fence wf_dma_rd wf_tenc_ser wf_cmd_tok wf_dma_wr wf_cmd_queue wf_fifo
FORMAL_JOBS ?= 2

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(BUILD)/formal/*.verdict
	@echo $(FORMAL_PROOFS) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I{} $(MAKE) --no-print-directory formal-{}
	@pass=0; fail=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if grep -qx PASS $(BUILD)/formal/$$proof.verdict 2> /dev/null; \
	  then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; test $$fail -eq 0

formal-%:
	@echo "formal $*: running"
	@if (cd dv/formal && sby -f --prefix $(BUILD)/formal/$* $*.sby) > $(BUILD)/formal/$*.log 2>&1; \
	then echo "formal $*: PASS"; echo PASS > $(BUILD)/formal/$*.verdict; \
	else echo "formal $*: FAIL"; grep -E "summary|DONE" $(BUILD)/formal/$*.log | tail -8; \
	  echo FAIL > $(BUILD)/formal/$*.verdict; fi

clean:
	rm -rf $(BUILD)

# Customer targets on a build with toggle counters on the PE registers
.PHONY: targets
targets:
	@mkdir -p $(BUILD)/targets/tb
	$(PYTHON) dv/targets.py --write-vlt $(BUILD)/targets/pe_toggle.vlt
	$(VERILATOR) $(TOP_FLAGS) --coverage-toggle --coverage-max-width 4096 --top-module tb_top \
	  -Mdir $(BUILD)/targets/tb $(BUILD)/targets/pe_toggle.vlt \
	  -f rtl/sim.f -f dv/checkers/checkers.f -f dv/tb/tb.f -o sim > $(BUILD)/targets/tb/build.log 2>&1 \
	  || (tail -30 $(BUILD)/targets/tb/build.log; exit 1)
	$(PYTHON) dv/targets.py --sim $(BUILD)/targets/tb/sim --out $(BUILD)/targets

# Synthesize with ORFS and time the netlist with OpenSTA
SYNTH_TOP ?= wf_npu_top
SYNTH_CORES ?= 4
STA ?= sta
SYNTH_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WF_ROOT=$(CURDIR) WF_TOP=$(SYNTH_TOP) \
  WORK_HOME=$(BUILD)/synth NUM_CORES=$(SYNTH_CORES)

.PHONY: synth
synth:
	@mkdir -p $(BUILD)/synth
	@echo "synth: Yosys on $(SYNTH_TOP), log in $(BUILD)/synth/logs"
	cd $(BUILD)/synth && TMPDIR=/tmp TERM=dumb $(SYNTH_ORFS) synth
	@echo "synth: OpenSTA at the slow and fast corners"
	cd $(BUILD)/synth && $(SYNTH_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl \
	  RUN_LOG_NAME_STEM=1_3_sta OPENROAD_CMD="$(STA) -exit -no_init -threads $(SYNTH_CORES)"

# Lay out one unit with the stock ORFS flow and check its reports
PNR_TOP ?= wf_pe
PNR_CORES ?= 4
PNR_ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WF_ROOT=$(CURDIR) WF_TOP=$(PNR_TOP) PNR_TOP=$(PNR_TOP) \
  WORK_HOME=$(BUILD)/pnr NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-check
pnr:
	@mkdir -p $(BUILD)/pnr
	@echo "pnr: ORFS on $(PNR_TOP), log in $(BUILD)/pnr/logs"
	cd $(BUILD)/pnr && TMPDIR=/tmp TERM=dumb $(PNR_ORFS) finish
	$(MAKE) --no-print-directory pnr-check

pnr-check:
	$(PYTHON) syn/pnr_check.py $(BUILD)/pnr/reports/ihp-sg13g2/$(PNR_TOP)/base \
	  $(BUILD)/pnr/logs/ihp-sg13g2/$(PNR_TOP)/base

# Simulate the laid-out unit: Icarus from unknown state with the IHP cell
# models, then the netlist in place of its RTL in one top-level case, or in
# its own unit testbench for a unit laid out at the reduced array size
IHP_CELLS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
IHP_SRAMS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
GATE_NETLIST ?= $(BUILD)/pnr/results/ihp-sg13g2/$(PNR_TOP)/base/6_final.v
GATE_CASE ?= conv3x3_s1_pad1_int8
GATE = $(BUILD)/gate/$(PNR_TOP)
GATE_UNIT = $(patsubst wf_%,%,$(PNR_TOP))

# Take the reduced-size units from the layout configuration
PNR_SMALL_TOPS := $(shell sed -n 's/^WF_SMALL_TOPS *:= *//p' syn/config.mk)
GATE_SMALL = $(filter $(PNR_TOP),$(PNR_SMALL_TOPS))
GATE_DEFINES = $(if $(GATE_SMALL),-DWF_PNR_SMALL)

# Use the functional view of the SRAM macro models
GATE_MACROS = RM_IHPSG13_1P_256x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_2P_64x32_c2
GATE_SRAMS = $(addprefix $(IHP_SRAMS)/verilog/,RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  RM_IHPSG13_2P_core_behavioral_ideal.v $(GATE_MACROS:=.v))
GATE_UNBOUND = grep -L -E "^bind $(PNR_TOP) |\bu_$(GATE_UNIT)\."

.PHONY: gate gate-reset gate-top gate-unit gate-flat
gate: gate-reset $(if $(GATE_SMALL),gate-unit,gate-top)

gate-reset:
	@mkdir -p $(GATE)
	@echo "gate: Icarus reset test of $(GATE_NETLIST)"
	iverilog -g2005 -gno-specify -DFUNCTIONAL $(GATE_DEFINES) -I$(RTL_INC) -o $(GATE)/reset.vvp \
	  -s tb_$(GATE_UNIT)_reset $(IHP_CELLS)/verilog/sg13g2_udp.v $(IHP_CELLS)/verilog/sg13g2_stdcell.v \
	  $(GATE_SRAMS) $(GATE_NETLIST) dv/gate/tb_$(GATE_UNIT)_reset.v > $(GATE)/reset_build.log 2>&1 \
	  || (grep -v "sorry: ifnone" $(GATE)/reset_build.log; exit 1)
	vvp -n $(GATE)/reset.vvp | tee $(GATE)/reset.log
	@grep -q "TEST PASSED" $(GATE)/reset.log

# Map the netlist onto the Liberty cell functions, leaving the macros as
# instances. The checkers that bind into the unit or reach inside it are
# dropped, because the netlist has none of their signals.
gate-flat:
	@mkdir -p $(GATE)
	@echo "gate: flattening $(GATE_NETLIST) onto Liberty cell functions"
	TMPDIR=/tmp yosys -q -p "read_liberty -ignore_miss_func \
	  $(IHP_CELLS)/lib/sg13g2_stdcell_typ_1p20V_25C.lib; \
	  $(foreach m,$(GATE_MACROS),read_liberty -lib $(IHP_SRAMS)/lib/$(m)_typ_1p20V_25C.lib;) \
	  read_verilog $(GATE_NETLIST); hierarchy -top $(PNR_TOP); flatten; \
	  write_verilog -noattr $(GATE)/$(PNR_TOP).v"

gate-top: gate-flat
	@mkdir -p $(GATE)/tb
	grep -v "rtl/$(PNR_TOP)\.v" rtl/sim.f > $(GATE)/sim.f
	$(GATE_UNBOUND) $$(cat dv/checkers/checkers.f) > $(GATE)/checkers.f || true
	printf '`verilator_config\nhier_block -module "$(PNR_TOP)"\n' > $(GATE)/gate.vlt
	@echo "gate: building the top-level testbench"
	$(VERILATOR) $(TOP_FLAGS) +define+FUNCTIONAL --hierarchical --top-module tb_top -Mdir $(GATE)/tb \
	  $(GATE)/gate.vlt -f $(GATE)/sim.f $(GATE)/$(PNR_TOP).v $(GATE_SRAMS) -f $(GATE)/checkers.f \
	  -f dv/tb/tb.f -o sim > $(GATE)/tb/build.log 2>&1 || (tail -30 $(GATE)/tb/build.log; exit 1)
	$(PYTHON) dv/run_tests.py --sim $(GATE)/tb/sim --build $(GATE)/cases $(GATE_CASE)

gate-unit: gate-flat
	@mkdir -p $(GATE)/unit
	grep -v -e "rtl/$(PNR_TOP)\.v" -e "dv/checkers/" dv/unit/$(GATE_UNIT)/files.f > $(GATE)/unit.f
	$(GATE_UNBOUND) $$(grep "dv/checkers/" dv/unit/$(GATE_UNIT)/files.f) >> $(GATE)/unit.f || true
	@echo "gate: building the $(GATE_UNIT) unit testbench"
	$(VERILATOR) $(UNIT_FLAGS) $(GATE_DEFINES) +define+FUNCTIONAL --top-module tb_$(GATE_UNIT) \
	  -Mdir $(GATE)/unit -f $(GATE)/unit.f $(GATE)/$(PNR_TOP).v $(GATE_SRAMS) \
	  dv/unit/$(GATE_UNIT)/tb_$(GATE_UNIT).sv -o sim > $(GATE)/unit/build.log 2>&1 \
	  || (tail -30 $(GATE)/unit/build.log; exit 1)
	cd $(GATE)/unit && ./sim +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
	@grep -q "TEST PASSED" $(GATE)/unit/run.log

# Line, branch and cover point coverage over the CI list and the unit testbenches
.PHONY: coverage coverage-report
COVERAGE := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user --output-split-cfuncs 2000
COVERAGE_MIN := 90

tb-cov:
	@mkdir -p $(COVERAGE)/tb
	@echo "coverage: building the top-level testbench"
	$(VERILATOR) $(TOP_FLAGS) $(COVERAGE_FLAGS) --top-module tb_top -Mdir $(COVERAGE)/tb dv/coverage/coverage.vlt \
	  -f rtl/sim.f -f dv/checkers/checkers.f -f dv/tb/tb.f -o sim > $(COVERAGE)/tb/build.log 2>&1 \
	  || (tail -30 $(COVERAGE)/tb/build.log; exit 1)

# Run the case list on the instrumented build, which gives the same verdicts as
# test-top and one coverage file per case
test-top-cov: tb-cov
	rm -rf $(COVERAGE)/cases/run
	WF_COVERAGE_SIM=$(COVERAGE)/tb/sim $(PYTHON) dv/run_tests.py --sim dv/coverage/sim_cov.sh \
	  --build $(COVERAGE)/cases --list dv/tests/lists/ci.txt

# Merge the files of the passing unit and case runs
coverage-report:
	$(PYTHON) dv/coverage/report.py --exclusions dv/coverage/exclusions.txt \
	  --cover-reasons dv/coverage/cover_reasons.txt --min $(COVERAGE_MIN) \
	  --out $(COVERAGE)/report $(BUILD)/unit-*/coverage.dat \
	  $(COVERAGE)/cases/run/*/coverage.dat

# A failing test does not stop the target, and the report leaves its coverage out
coverage:
	-$(MAKE) --no-print-directory test-units
	-$(MAKE) --no-print-directory test-top-cov
	$(MAKE) --no-print-directory coverage-report

# Mutants: each row of dv/mutants/mutants.tsv applied to a copy and run against its test
.PHONY: mutants
mutants:
	BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh

# ---------------------------------------------------------------------------
# Radar chain (wf_rdr_top): its own file lists, testbench, model and cases

RDR_INC := -Irtl/rdr/include -I$(RTL_INC)
RDR_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
              $(RDR_INC) -Idv/rdr/checkers -Idv/checkers --x-assign unique --x-initial unique \
              --output-split 20000 -j $(JOBS)
RDR_UNITS := fft cfar

# Every radar build that runs tests carries the coverage counters, as the NPU's do
RDR_COVERAGE := $(BUILD)/rdr-coverage
RDR_COVERAGE_FLAGS = $(COVERAGE_FLAGS) dv/coverage/coverage.vlt dv/rdr/coverage/coverage.vlt

.PHONY: rdr-lint rdr-lint-sim rdr-lint-asic rdr-elab rdr-tb rdr-test-top rdr-test-units \
        rdr-selftest rdr-targets rdr-test rdr-tb-cov rdr-test-top-cov rdr-coverage-report \
        rdr-coverage rdr-formal

rdr-lint: rdr-lint-sim rdr-lint-asic

rdr-lint-sim:
	$(VERILATOR) --lint-only -Wall $(RDR_INC) rtl/lint.vlt rtl/rdr/lint.vlt -f rtl/rdr/sim.f \
	  --top-module wf_rdr_top
	slang -q $(RDR_INC) -f rtl/rdr/sim.f --top wf_rdr_top

rdr-lint-asic:
	$(VERILATOR) --lint-only -Wall -DWF_ASIC $(RDR_INC) rtl/lint.vlt rtl/rdr/lint.vlt \
	  syn/ihp_blackbox.v -f rtl/rdr/synth.f --top-module wf_rdr_top
	slang -q -DWF_ASIC $(RDR_INC) syn/ihp_blackbox.v -f rtl/rdr/synth.f --top wf_rdr_top

# Elaborate the radar synthesis build with the same checks as the NPU's
rdr-elab:
	@mkdir -p $(BUILD)/rdr-elab
	TMPDIR=/tmp TERM=dumb WF_ELAB_TOP=wf_rdr_top WF_ELAB_LIST=rtl/rdr/synth.f \
	  WF_ELAB_INC="rtl/rdr/include rtl/include" \
	  yosys -q -l $(BUILD)/rdr-elab/elab.log -c syn/elab.tcl

# Unit testbenches of the hardest units: dv/rdr/unit/NAME/tb_rdr_NAME.sv with its files.f
# and a vector generator gen.py that writes its stimulus and expected values
rdr-unit-%:
	@mkdir -p $(BUILD)/rdr-unit-$*
	@rm -f $(BUILD)/rdr-unit-$*/sim $(BUILD)/rdr-unit-$*/run.log $(BUILD)/rdr-unit-$*/coverage.dat
	@echo "rdr unit $*: writing vectors"
	$(PYTHON) dv/rdr/unit/$*/gen.py --out $(BUILD)/rdr-unit-$*
	@echo "rdr unit $*: building"
	$(VERILATOR) $(RDR_VFLAGS) -CFLAGS $(UNIT_OPT) $(RDR_COVERAGE_FLAGS) --top-module tb_rdr_$* \
	  -Mdir $(BUILD)/rdr-unit-$* -f dv/rdr/unit/$*/files.f dv/rdr/unit/$*/tb_rdr_$*.sv -o sim \
	  > $(BUILD)/rdr-unit-$*/build.log 2>&1 || (tail -30 $(BUILD)/rdr-unit-$*/build.log; exit 1)
	@echo "rdr unit $*: running"
	cd $(BUILD)/rdr-unit-$* && ./sim +verilator+rand+reset+2 +verilator+seed+1 +vectors=$(BUILD)/rdr-unit-$* \
	  +verilator+coverage+file+coverage.dat | tee run.log
	@grep -q "TEST PASSED" $(BUILD)/rdr-unit-$*/run.log

rdr-test-units:
	@mkdir -p $(BUILD)
	@pass=0; fail=0; \
	for unit in $(RDR_UNITS); do \
	  if $(MAKE) --no-print-directory rdr-unit-$$unit > $(BUILD)/rdr-unit-$$unit.log 2>&1; \
	  then echo "rdr unit $$unit: PASS"; pass=$$((pass+1)); \
	  else echo "rdr unit $$unit: FAIL"; tail -5 $(BUILD)/rdr-unit-$$unit.log; fail=$$((fail+1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

# Top-level testbench and the radar case list
rdr-tb:
	@mkdir -p $(BUILD)/rdr-tb
	$(VERILATOR) $(RDR_VFLAGS) -CFLAGS $(TOP_OPT) --top-module tb_rdr_top -Mdir $(BUILD)/rdr-tb \
	  -f rtl/rdr/sim.f -f dv/rdr/checkers/checkers.f -f dv/rdr/tb/tb.f -o sim \
	  > $(BUILD)/rdr-tb/build.log 2>&1 || (tail -30 $(BUILD)/rdr-tb/build.log; exit 1)

rdr-test-top: rdr-tb
	$(PYTHON) dv/rdr/run_tests.py --sim $(BUILD)/rdr-tb/sim --build $(BUILD)/rdr-cases \
	  --list dv/rdr/tests/lists/ci.txt

# The case list on the instrumented build, which gives the verdicts of rdr-test-top and one
# coverage file per case
rdr-tb-cov:
	@mkdir -p $(RDR_COVERAGE)/tb
	@echo "rdr coverage: building the top-level testbench"
	$(VERILATOR) $(RDR_VFLAGS) -CFLAGS $(TOP_OPT) $(RDR_COVERAGE_FLAGS) --top-module tb_rdr_top \
	  -Mdir $(RDR_COVERAGE)/tb -f rtl/rdr/sim.f -f dv/rdr/checkers/checkers.f -f dv/rdr/tb/tb.f -o sim \
	  > $(RDR_COVERAGE)/tb/build.log 2>&1 || (tail -30 $(RDR_COVERAGE)/tb/build.log; exit 1)

rdr-test-top-cov: rdr-tb-cov
	rm -rf $(RDR_COVERAGE)/cases/run
	$(PYTHON) dv/rdr/run_tests.py --sim $(RDR_COVERAGE)/tb/sim --build $(RDR_COVERAGE)/cases \
	  --list dv/rdr/tests/lists/ci.txt --plusarg +verilator+coverage+file+coverage.dat

# Merge the files of the passing unit and case runs over rtl/rdr
rdr-coverage-report:
	$(PYTHON) dv/coverage/report.py --rtl rtl/rdr/ --sim-log-only \
	  --exclusions dv/rdr/coverage/exclusions.txt --cover-reasons dv/rdr/coverage/cover_reasons.txt \
	  --min $(COVERAGE_MIN) --out $(RDR_COVERAGE)/report $(BUILD)/rdr-unit-*/coverage.dat \
	  $(RDR_COVERAGE)/cases/run/*/coverage.dat

rdr-coverage:
	-$(MAKE) --no-print-directory rdr-test-units
	-$(MAKE) --no-print-directory rdr-test-top-cov
	$(MAKE) --no-print-directory rdr-coverage-report

# Radar proofs, the longest first, FORMAL_JOBS at a time
RDR_FORMAL_PROOFS := wf_rdr_dma_rd wf_rdr_det_fifo wf_rdr_dma_wr wf_rdr_seq_queue wf_rdr_seq_credit

rdr-formal:
	@mkdir -p $(BUILD)/rdr-formal
	@rm -f $(BUILD)/rdr-formal/*.verdict
	@echo $(RDR_FORMAL_PROOFS) | tr ' ' '\n' | xargs -P $(FORMAL_JOBS) -I{} $(MAKE) --no-print-directory rdr-formal-{}
	@pass=0; fail=0; \
	for proof in $(RDR_FORMAL_PROOFS); do \
	  if grep -qx PASS $(BUILD)/rdr-formal/$$proof.verdict 2> /dev/null; \
	  then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	done; \
	echo "formal: $$pass passed, $$fail failed"; test $$fail -eq 0

rdr-formal-%:
	@mkdir -p $(BUILD)/rdr-formal
	@echo "rdr formal $*: running"
	@if (cd dv/rdr/formal && sby -f --prefix $(BUILD)/rdr-formal/$* $*.sby) > $(BUILD)/rdr-formal/$*.log 2>&1; \
	then echo "rdr formal $*: PASS"; echo PASS > $(BUILD)/rdr-formal/$*.verdict; \
	else echo "rdr formal $*: FAIL"; grep -E "summary|DONE" $(BUILD)/rdr-formal/$*.log | tail -8; \
	  echo FAIL > $(BUILD)/rdr-formal/$*.verdict; fi

rdr-selftest:
	$(PYTHON) dv/rdr/model/selftest.py

rdr-test: rdr-test-units rdr-test-top rdr-selftest

# Radar targets: bit-exact frames, frame cycles against the model, the reference frame budget
rdr-targets: rdr-tb
	$(PYTHON) dv/rdr/run_tests.py --sim $(BUILD)/rdr-tb/sim --build $(BUILD)/rdr-targets \
	  --list dv/rdr/tests/lists/targets.txt --targets

# Radar mutants: the rows of dv/rdr/mutants/mutants.tsv whose test is listed in
# dv/rdr/mutants/joined.txt, each against its test
.PHONY: rdr-mutants
rdr-mutants:
	BUILD=$(BUILD) MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_DIR=dv/rdr/mutants bash dv/mutants/run.sh
