# Top-level tests of bf_bridge, included by the Makefile

TOP_TESTS := smoke cut_through_latency line_rate congestion reset_rx reset_tx reset_core \
             host_inject host_records bad_frames
REVIEW_TESTS :=
PIPELINE_TESTS :=
SCHED_TESTS :=
SCHED_VFLAGS :=
STREAM_TESTS :=
TIME_TESTS :=
PREEMPT_TESTS :=
ERROR_TESTS :=
COUNTER_TESTS :=
CONFIG_TESTS :=
-include dv/tests/review.mk
-include dv/tests/pipeline.mk
-include dv/tests/sched.mk
-include dv/tests/stream.mk
-include dv/tests/time.mk
-include dv/tests/preempt.mk
-include dv/tests/error.mk
-include dv/tests/counter.mk
-include dv/tests/config.mk
TOP_TESTS += $(REVIEW_TESTS) $(PIPELINE_TESTS) $(SCHED_TESTS) $(STREAM_TESTS) $(TIME_TESTS) $(PREEMPT_TESTS) \
             $(ERROR_TESTS) $(COUNTER_TESTS) $(CONFIG_TESTS)

# An instrumented build (COVERAGE=1) has its own folder, so that switching
# does not rebuild the other
TOP_BUILD := $(BUILD)/$(if $(COV_FLAGS),top-cov,top)
TOP_BIN := $(TOP_BUILD)/obj/Vtb_top
TOP_SEED := 7
TOP_CHK_LISTS := $(sort $(wildcard rtl/chk/*.f))
TOP_SOURCES := $(shell cat rtl/bf_bridge.f $(TOP_CHK_LISTS) 2>/dev/null | grep -v '^-f') \
               $(wildcard rtl/*/*.sv rtl/*/*.svh dv/tb/* dv/model/* dv/tests/*.svh)

# Functions are split because the instrumented build puts about 40,000
# coverage inserts into one generated function, which took gcc over 45
# minutes at -O1 (13 minutes for the whole build when split). The generated
# files go into 24 compile units rather than one per build job, because one
# unit per job took up to 4 GB per compiler.
TOP_VFLAGS := --binary --timing --assert --output-split-cfuncs 2000 --output-groups 24 \
              -Wno-fatal -Wno-lint -Wno-style \
              --x-assign unique --x-initial unique -O2 -CFLAGS -O1 --build-jobs $(JOBS) \
              -Idv/tb -Idv/tests $(SCHED_VFLAGS) $(COV_FLAGS)

.PHONY: top $(addprefix top-,$(TOP_TESTS))

$(TOP_BIN): $(TOP_SOURCES) dv/top.mk $(wildcard dv/tests/*.mk)
	@mkdir -p $(TOP_BUILD)
	@$(VERILATOR) $(TOP_VFLAGS) --Mdir $(TOP_BUILD)/obj -f rtl/bf_bridge.f \
	  $(addprefix -f ,$(TOP_CHK_LISTS)) -f dv/tb/tb.f --top-module tb_top -o Vtb_top \
	  > $(TOP_BUILD)/build.log 2>&1 || { rm -f $@; echo "build of tb_top failed, see $(TOP_BUILD)/build.log"; exit 1; }

$(addprefix top-,$(TOP_TESTS)): top-%:
	@$(MAKE) --no-print-directory $(TOP_BIN) || { echo "FAIL $*: build of tb_top (see $(TOP_BUILD)/build.log)"; exit 1; }
	@bash dv/scripts/run_top_test.sh $* $(TOP_BIN) $(TOP_BUILD)/$* $(TOP_SEED)

# All top-level tests with a closing tally. Failures listed in
# dv/known_failures.txt do not fail the target.
top:
	@bash dv/run_tests.sh $(addprefix top-,$(TOP_TESTS))
