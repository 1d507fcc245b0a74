# Bielefeld-TSN build and test entry points

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
PYTHON    ?= python3
BUILD     ?= build
JOBS      ?= $(shell nproc)

TOP      := bf_bridge
RTL_F    := rtl/bf_bridge.f
# Reduced build used by lint and by synthesis trials
SMALL_G  := CELLS=1024 QUEUE_ENTRIES=64 STREAMS=64 MAC_BUCKETS=64 VLANS=64 \
            SID_WAY_DEPTH=64 GCL_ENTRIES=16 STREAM_GATES=2
SMALL_VG := $(addprefix -G,$(SMALL_G))
SMALL_SG := $(addprefix -G ,$(SMALL_G))

VFLAGS := --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique \
          -O2 -CFLAGS -O1

# COVERAGE=1 instruments every unit and top-level build for line, branch and
# cover-property counts, written to coverage.dat beside each run
COVERAGE ?= 0
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user dv/coverage.vlt)
VFLAGS += $(COV_FLAGS)

# Verilator's run-time library is compiled once per flag set, and the unit,
# mutant and SVA builds link it instead of compiling it each time
VLIB_DIR ?= $(abspath $(BUILD))/vlib
VLIB := $(VLIB_DIR)/$(if $(COV_FLAGS),coverage,plain)/libverilated.a
VLIB_PARTS := verilated verilated_threads verilated_timing verilated_dpi verilated_random \
              verilated_probdist verilated_cov verilated_covergroup
VLIB_LINK = -MAKEFLAGS VM_GLOBAL_FAST= -MAKEFLAGS VM_GLOBAL_SLOW= -LDFLAGS $(VLIB)

# dv/unit/common holds the testbench support shared by the unit tests
UNIT_TESTS := $(filter-out common,$(sort $(notdir $(wildcard dv/unit/*))))
TOP_TESTS  :=
-include dv/top.mk
-include dv/mutants.mk

.PHONY: all lint lint-verilator lint-slang test test-unit test-top top-build top-bin elab model psfp-stat \
        formal synth gl gl-bridge pnr clean coverage coverage-report vlib

all: lint test elab

# The library is built from an empty design with the unit build flags, under
# a lock because parallel unit targets all ask for it
$(VLIB):
	@mkdir -p $(@D)
	@flock $(@D)/.lock bash -c 'test -f $@ || { \
	  rm -rf $(@D)/obj && mkdir -p $(@D)/obj && \
	  printf "module bf_vlib;\n  initial begin\n    #1;\n    \$$finish;\n  end\nendmodule\n" \
	    > $(@D)/obj/bf_vlib.sv && \
	  $(VERILATOR) $(filter-out --binary,$(VFLAGS)) --cc --exe --main --Mdir $(@D)/obj \
	    $(@D)/obj/bf_vlib.sv --top-module bf_vlib -o Vlib > $(@D)/build.log 2>&1 && \
	  $(MAKE) -s -C $(@D)/obj -f Vbf_vlib.mk -j $(JOBS) VM_GLOBAL_FAST="$(VLIB_PARTS)" \
	    Vlib >> $(@D)/build.log 2>&1 && \
	  ar rcs $@.part $(addprefix $(@D)/obj/,$(addsuffix .o,$(VLIB_PARTS))) && mv $@.part $@; }' \
	  || { echo "FAIL: Verilator run-time library (see $(@D)/build.log)"; exit 1; }

vlib: $(VLIB)

# Unit tests: dv/unit/<name>/<name>.f, top tb_<name>
unit-%: $(VLIB)
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(VFLAGS) $(VLIB_LINK) --Mdir $(BUILD)/unit/$* -f dv/unit/$*/$*.f \
	  --top-module tb_$* -o Vtb > $(BUILD)/unit/$*/build.log 2>&1 \
	  || { echo "FAIL $*: build (see $(BUILD)/unit/$*/build.log)"; exit 1; }
	@if [ -f dv/unit/$*/gen.py ]; then $(PYTHON) dv/unit/$*/gen.py $(BUILD)/unit/$* || { echo "FAIL $*: vector generator"; exit 1; }; fi
	@rm -f $(BUILD)/unit/$*/coverage.dat
	@cd $(BUILD)/unit/$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+1 > run.log 2>&1; \
	  rc=$$?; grep -E '^(PASS|FAIL) ' run.log || echo "FAIL $*: no result line"; \
	  grep -q '^PASS $*$$' run.log && [ $$rc -eq 0 ]

# The top-level binary is built once, while the unit tests run, and the
# top-level tests then run in parallel
TEST_RUN := TEST_LOGS=$(BUILD)/test-logs bash dv/run_tests.sh

test:
	@TEST_BUILD="$(MAKE) --no-print-directory top-bin" $(TEST_RUN) \
	  $(addprefix unit-,$(UNIT_TESTS)) $(addprefix top-,$(TOP_TESTS))

# The two halves of make test, for a CI that builds the top level beside other work
test-unit:
	@$(TEST_RUN) $(addprefix unit-,$(UNIT_TESTS))

test-top:
	@TEST_BUILD="$(MAKE) --no-print-directory top-bin" $(TEST_RUN) $(addprefix top-,$(TOP_TESTS))

top-build:
	@$(MAKE) --no-print-directory $(TOP_BIN) || true

# Same build, but a failure fails the target
top-bin:
	@$(MAKE) --no-print-directory $(TOP_BIN)

# Lint: Verilator -Wall and slang, full size and reduced size
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall syn/lint.vlt -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall syn/lint.vlt -f $(RTL_F) --top-module $(TOP) $(SMALL_VG)

lint-slang:
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP) $(SMALL_SG)

# Elaboration: no latch, loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

model:
	bash model/run.sh

# Generic cell estimate of bf_psfp at full size, flattened and per submodule
# (Synthesis and timing, Estimate of the stream gates)
psfp-stat:
	@mkdir -p build
	$(YOSYS) -q -s syn/psfp_stat.ys
	$(YOSYS) -q -s syn/psfp_stat_units.ys
	@grep -m 1 -E '^ +[0-9]+ cells$$' build/psfp_stat.txt

# Synthesis of the full-size design in the OpenROAD flow, one partition per
# unique repeated module and unit, then timing unit by unit at the slow and
# fast corners. The flow runs outside CI and needs FLOW_HOME.
# SYNTH_SIZE=small synthesizes the reduced build into build/synth-small,
# SYNTH_STOP=netlist ends the run once the netlist is written, and
# SYNTH_UNIT=<module> (bf_psfp) synthesizes the partitions of that unit alone
# and prints its cells, macros and flops, with no timing.
SYNTH_SIZE  ?= full
SYNTH_DIR   := $(abspath $(BUILD)/$(if $(filter small,$(SYNTH_SIZE)),synth-small,synth))
SYNTH_CORES ?= 2
SYNTH_JOBS  ?= 2
SYNTH_STOP  ?=
SYNTH_UNIT  ?=
OPENROAD    ?= openroad
OPENSTA     ?= sta

synth:
	@test -d "$(FLOW_HOME)" || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@SYNTH_DIR=$(SYNTH_DIR) SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_CORES=$(SYNTH_CORES) SYNTH_STOP=$(SYNTH_STOP) \
	  SYNTH_UNIT=$(SYNTH_UNIT) \
	  SYNTH_PARAMS="$(if $(filter small,$(SYNTH_SIZE)),$(subst =, ,$(SMALL_G)))" \
	  OPENROAD=$(OPENROAD) OPENSTA=$(OPENSTA) PYTHON=$(PYTHON) bash syn/synth.sh

# Gate-level runs of the routed layout blocks of make pnr, as described under
# Gate-level in Synthesis and timing. GL_BLOCKS picks blocks (all of
# syn/pnr/blocks.txt by default). Needs FLOW_HOME for the cell models.
GL_BLOCKS ?=

gl:
	@GL_BLOCKS="$(GL_BLOCKS)" PNR_DIR=$(abspath $(BUILD)/pnr) GL_DIR=$(abspath $(BUILD)/gl) \
	  VERILATOR=$(VERILATOR) PYTHON=$(PYTHON) JOBS=$(JOBS) bash dv/gl/run.sh

# The whole netlist of make synth SYNTH_SIZE=small in Icarus, which needs far
# more memory than a block
gl-bridge:
	@GL_NETLIST=$(abspath $(BUILD)/synth-small/results/asap7/bf_bridge/base/1_2_yosys.v) \
	  GL_DIR=$(abspath $(BUILD)/gl-bridge) bash dv/gl/bridge.sh

# Layout of the reduced blocks. PNR_BLOCKS picks blocks of syn/pnr/blocks.txt (all by
# default), PNR_JOBS at once with PNR_CORES threads each, into build/pnr/<block>.
# The flow runs outside CI and needs FLOW_HOME.
PNR_BLOCKS ?=
PNR_CORES  ?= 2
PNR_JOBS   ?= 3

pnr:
	@test -d "$(FLOW_HOME)" || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@PNR_DIR=$(abspath $(BUILD)/pnr) PNR_BLOCKS="$(PNR_BLOCKS)" PNR_CORES=$(PNR_CORES) PNR_JOBS=$(PNR_JOBS) \
	  PNR_PARAMS="$(subst =, ,$(SMALL_G))" YOSYS=$(YOSYS) PYTHON=$(PYTHON) bash syn/pnr/run.sh

formal: vlib
	FORMAL_VLIB=$(VLIB) bash formal/run.sh

# Coverage: every test with an instrumented build, then the merged report.
# The report alone (coverage-report) reads the data of the last such run.
coverage:
	@status=0; $(MAKE) --no-print-directory test COVERAGE=1 || status=1; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	@BUILD=$(BUILD) TOP_RUNS=top-cov $(PYTHON) dv/scripts/coverage.py $(addprefix unit-,$(UNIT_TESTS)) \
	  $(addprefix top-,$(TOP_TESTS))

clean:
	rm -rf $(BUILD)
