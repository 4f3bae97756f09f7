# Phosgenite-TSN build and checks

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
export TMPDIR := /tmp

JOBS ?= 4
SEED ?= 1
INCLUDE := rtl/include
RTL_LIST := rtl/pgt_switch.f
RTL_FILES = $(shell grep -v '^+' $(RTL_LIST))
LIB_CHECKERS := $(addprefix dv/checkers/,pgt_sync_bit_chk.sv pgt_reset_sync_chk.sv \
  pgt_sync_pulse_chk.sv pgt_sync_data_chk.sv pgt_async_fifo_chk.sv pgt_clock_gate_chk.sv \
  pgt_ram_sp_chk.sv pgt_ram_1r1w_chk.sv pgt_ram_dual_clock_chk.sv pgt_chk_arm.sv pgt_lib_bind.sv)

# Coverage data for make coverage. COVERAGE= gives a faster build without it.
COVERAGE ?= --coverage-line --coverage-user dv/coverage/testbench.vlt

# Simulation builds run from random initial state with assertions on
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET \
  --x-initial unique --x-assign unique --no-sched-zero-delay --timescale 1ns/1fs \
  $(COVERAGE) -I$(INCLUDE) -j $(JOBS)


# Benches: top module, sources and tests
LIB_BENCHES := pgt_async_fifo_tb pgt_sync_tb pgt_ram_tb pgt_clock_gate_tb
LIB_SOURCES := -f rtl/lib.f $(LIB_CHECKERS)

LOOKUP_TOP := pgt_lookup_tb
LOOKUP_SOURCES := -Idv/tb/lookup rtl/lib/pgt_ram_sp.v rtl/common/pgt_rr_arbiter.v $(wildcard rtl/lookup/*.v) \
  dv/checkers/pgt_ram_sp_chk.sv dv/checkers/pgt_chk_arm.sv dv/checkers/pgt_lookup_chk.sv \
  dv/tb/lookup/pgt_lookup_bind.sv dv/tb/lookup/pgt_lookup_tb.sv
LOOKUP_TESTS := random move same_set full_set aging apb_traffic stream flood filter nonstream \
  throughput aging_order stream_move

BUFFER_TOP := tb_buffer
BUFFER_SOURCES := -f rtl/lib.f $(wildcard rtl/buffer/*.v) $(LIB_CHECKERS) \
  dv/checkers/pgt_buffer_chk.sv dv/tb/buffer/tb_buffer.sv
BUFFER_TESTS := replicate order burst7 enq_deq threshold desc_exhaust free_walker bank_conflict \
  bad_status abort flush reset held_word desc_count bank_idle bank_fill bank_holdoff

FRER_TOP := pgt_frer_tb
FRER_SOURCES := -Idv/tb/frer -f rtl/lib.f $(wildcard rtl/frer/*.v) $(LIB_CHECKERS) \
  $(wildcard dv/checkers/pgt_frer*.sv) dv/tb/top/pgt_tb_pkg.sv dv/model/pgt_model_pkg.sv \
  dv/tb/frer/pgt_frer_tb.sv
FRER_TESTS := pass_through untagged_discard generate_numbers generate_wrap back_to_back \
  history_lengths seq_wrap timeout_reset scan_meets_commit commands_in_traffic latent_errors \
  window_invariant reset_clear directed_cases

GATE_TOP := pgt_gate_tb
GATE_SOURCES := -f rtl/lib.f $(wildcard rtl/common/*.v rtl/gate/*.v) $(LIB_CHECKERS) \
  $(wildcard dv/checkers/pgt_gate_chk.sv) dv/model/pgt_gate_model_pkg.sv dv/tb/gate/pgt_gate_tb.sv
GATE_TESTS := annotate silent_hold lpi_runs swap_future swap_past step random disable swap_long \
  commit_fetch disable_realign hold_entry silent_commit time_add step_second base_lead lpi_lead \
  long_cycle step_in_commit swap_cut swap_minimum wrap_run swap_on_edge \
  arm_endless leading_run swap_held_quiet step_held_swap enable_before_realign disable_in_fetch \
  rearm_before_realign

TX_TOP := pgt_tx_bridge_tb
TX_SOURCES := -f rtl/lib.f rtl/common/pgt_time_follower.v $(wildcard rtl/tx/*.v) $(LIB_CHECKERS) \
  dv/checkers/pgt_tx_bridge_chk.sv dv/checkers/pgt_time_follower_chk.sv dv/tb/tx/pgt_tx_bridge_tb.sv
TX_TESTS := record_order frame_count step_release clock_stop step_after_post preempt_order order_reset

TOP_TOP := pgt_tb_top
# Optimize the per-cycle code only. The one-time set-up code holds every coverage point in one
# function, which takes gcc many minutes at -O2 and runs once.
TOP_OPT ?= -O2
# Generated C++ files are compiled each on its own, so that dv/tb/top/pgt_tb_opt.mk can give
# the test bodies their own optimization level.
TOP_GROUPS ?= 0
TOP_SOURCES := -f $(RTL_LIST) $(wildcard dv/checkers/*.sv) -f dv/tb/top/pgt_tb.f
TOP_TESTS_BASE := smoke flood xg vlan_pcp errors limits descriptors replicate order reset_core \
  reset_rx reset_tx reset_mid_frame reset_mid_frame_xg audit rtag rate regs reset_xg rx_reset_after_short \
  tx_count_at_reset step_two_seconds
TOP_TESTS_GATE := gate_all_open guard_paused swap_close swap_wake silent_hold hold_before_silence \
  guard_close guard_hold long_open guard_silence edge_spread swap_all_ports step_edge step_at_offer \
  lpi_arrival gate_random express_latency_1 express_latency_2 express_latency_3 express_latency_4 \
  express_latency_mixed lpi_coverage swap_in_silence swap_hold_entry base_time_lead \
  swap_near_entry_xg step_in_commit long_cycle_lpi all_silent withdrawn_offer guard_wait_limit \
  mix_random_1 mix_random_2 dr19_sleep_queue dr20_long_window dr22_long_closed dr23_all_silent \
  dr24_silent_hold idle_express wrap_silent_lpi step_back_lpi
TOP_TESTS_FRER := frer_end_to_end frer_wrap_reset frer_replica_drop frer_timeout frer_latent \
  bad_status_then_good_twin frer_tick_bound
TOP_TESTS_POWER := idle idle_phases idle_sweep bank_sleep bank_wake_burst rx_overflow edge_traffic edge_table edge_counters \
  edge_gate mixed ets ets_wrap ets_step gate_regs gate_quick apb_wake cmd_reset \
  apb_work_after_access first_event_after_reset disabled_ports_sleep ets_after_reset \
  ets_without_access ets_late_record paused_frame_resume
TOP_TESTS_EDGES := guard_side_hold guard_side_hold_short guard_accept_idle guard_fit_margin \
  guard_offer_cycle guard_express_push express_after_armed \
  release_step_second step_at_release rx_reset_behind_short \
  access_after_port_reset
TOP_TESTS_STREAM := stream_fill stream_move_traffic stream_capacity stream_reset_cmd \
  stream_move_offsets stream_rate
TOP_TESTS_SCHEDULE := step_second_silent step_second_open step_second_swap commit_lead_past \
  hold_entry_first commit_carried_run step_early_commit long_cycle_entry commit_read_write \
  stop_in_realign preempt_lpi_run swap_cycle_start arm_endless_run
TOP_TESTS_PORTS := apb_first_cycle rx_reset_after_first_beat ets_full_order disable_paused_frame \
  clock_stop_restart clock_stop_short rx_reset_between_edges disable_at_start rx_reset_pulse_count
TOP_TESTS_PREEMPT := preempt_burst guard_join guard_hold_resume guard_hold_resume_xg guard_hold_load_xg \
  guard_express_order
TOP_TESTS_LOAD := preempt_load preempt_load_step preempt_tx_reset
TOP_TESTS_FAR := far_close far_base far_lpi_commit
TOP_TESTS_REALIGN := realign_stop_start realign_stop_commit realign_after_commit_0 \
  realign_after_commit_1
TOP_TESTS := $(TOP_TESTS_BASE) $(TOP_TESTS_GATE) $(TOP_TESTS_FRER) $(TOP_TESTS_POWER) \
  $(TOP_TESTS_EDGES) $(TOP_TESTS_STREAM) $(TOP_TESTS_SCHEDULE) $(TOP_TESTS_PORTS) \
  $(TOP_TESTS_PREEMPT) $(TOP_TESTS_LOAD) $(TOP_TESTS_FAR) $(TOP_TESTS_REALIGN)

.PHONY: all check lint elab test test-units test-bench test-one test-seconds mutants formal coverage model synth pnr netlist-check netlist-test clean
all: check

# Every check, with the top-level build and tests started at once and the other steps beside them
check:
	@JOBS=$(JOBS) SEED=$(SEED) dv/scripts/check.sh

# Lint, with the RAM and clock gate cells of the ASAP7 build modelled in dv/models
MACRO_MODELS := $(wildcard dv/models/*.v)
lint:
	@echo "lint: verilator -Wall on $(RTL_LIST)"
	@mkdir -p build/lint
	verilator --lint-only -Wall -I$(INCLUDE) -f $(RTL_LIST) --top-module pgt_switch
	@echo "lint: slang on $(RTL_LIST)"
	slang -I$(INCLUDE) -f $(RTL_LIST) --top pgt_switch -q
	@echo "lint: verilator -Wall and slang on the PGT_ASAP7 build with $(MACRO_MODELS)"
	verilator --lint-only -Wall -I$(INCLUDE) +define+PGT_ASAP7 -f $(RTL_LIST) $(MACRO_MODELS) \
	  --top-module pgt_switch
	slang -I$(INCLUDE) -DPGT_ASAP7 -f $(RTL_LIST) $(MACRO_MODELS) --top pgt_switch -q
	@echo "lint: passed"

# Elaboration checks. The behavioural clock gate holds the one intended latch
# of each slice, and a slice whose clock has no load loses its latch.
PGT_SLICE_COUNT := 21
elab:
	@echo "elab: yosys read_slang, proc, check"
	@mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -p "read_slang -I$(INCLUDE) -f $(RTL_LIST) --top pgt_switch; \
	  hierarchy -top pgt_switch; proc; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch a:src=*pgt_clock_gate.v* %d t:\$$adlatch %u t:\$$dlatchsr %u t:\$$sr %u; \
	  select -assert-max $(PGT_SLICE_COUNT) t:\$$dlatch a:src=*pgt_clock_gate.v* %i"
	@echo "elab: no latch but the $(PGT_SLICE_COUNT) clock gates, no loop, undriven or multiply driven net"

# Simulation binaries
define LIB_BENCH_RULE
build/lib/$(1)/V$(1): $(wildcard rtl/lib/*.v) dv/tb/lib/$(1).sv $(LIB_CHECKERS)
	@echo "build: $(1)"
	@mkdir -p build/lib/$(1)
	verilator $$(SIM_FLAGS) $$(LIB_SOURCES) dv/tb/lib/$(1).sv --top-module $(1) \
	  -Mdir build/lib/$(1) -o V$(1) >build/lib/$(1)/build.log 2>&1 || (tail -20 build/lib/$(1)/build.log; false)
endef
$(foreach tb,$(LIB_BENCHES),$(eval $(call LIB_BENCH_RULE,$(tb))))

build/lookup/obj/V$(LOOKUP_TOP): $(filter-out -I%,$(LOOKUP_SOURCES)) $(wildcard $(INCLUDE)/*.vh)
	@echo "build: lookup bench"
	@mkdir -p build/lookup
	verilator $(SIM_FLAGS) $(LOOKUP_SOURCES) --top-module $(LOOKUP_TOP) \
	  -Mdir build/lookup/obj -o V$(LOOKUP_TOP) >build/lookup/build.log 2>&1 || (tail -20 build/lookup/build.log; false)

build/buffer/obj/V$(BUFFER_TOP): $(filter-out -f rtl/lib.f,$(BUFFER_SOURCES)) $(wildcard $(INCLUDE)/*.vh)
	@echo "build: buffer bench"
	@mkdir -p build/buffer
	verilator $(SIM_FLAGS) $(BUFFER_SOURCES) --top-module $(BUFFER_TOP) \
	  -Mdir build/buffer/obj -o V$(BUFFER_TOP) >build/buffer/build.log 2>&1 || (tail -20 build/buffer/build.log; false)

build/frer/obj/V$(FRER_TOP): $(filter-out -I% -f rtl/lib.f,$(FRER_SOURCES)) dv/tb/frer/pgt_frer_tests.svh \
  $(wildcard $(INCLUDE)/*.vh)
	@echo "build: frer bench"
	@mkdir -p build/frer
	verilator $(SIM_FLAGS) $(FRER_SOURCES) --top-module $(FRER_TOP) \
	  -Mdir build/frer/obj -o V$(FRER_TOP) >build/frer/build.log 2>&1 || (tail -20 build/frer/build.log; false)

build/gate/obj/V$(GATE_TOP): $(filter-out -f rtl/lib.f,$(GATE_SOURCES)) $(wildcard $(INCLUDE)/*.vh)
	@echo "build: gate bench"
	@mkdir -p build/gate
	verilator $(SIM_FLAGS) $(GATE_SOURCES) --top-module $(GATE_TOP) \
	  -Mdir build/gate/obj -o V$(GATE_TOP) >build/gate/build.log 2>&1 || (tail -20 build/gate/build.log; false)

build/tx/obj/V$(TX_TOP): $(filter-out -f rtl/lib.f,$(TX_SOURCES)) $(wildcard rtl/lib/*.v) \
  $(wildcard $(INCLUDE)/*.vh)
	@echo "build: tx bench"
	@mkdir -p build/tx
	verilator $(SIM_FLAGS) $(TX_SOURCES) --top-module $(TX_TOP) \
	  -Mdir build/tx/obj -o V$(TX_TOP) >build/tx/build.log 2>&1 || (tail -20 build/tx/build.log; false)

build/top/obj/V$(TOP_TOP): $(RTL_FILES) $(wildcard dv/checkers/*.sv dv/tb/top/* dv/model/* dv/tests/*.sv*)
	@echo "build: top bench"
	@mkdir -p build/top
	verilator $(SIM_FLAGS) -MAKEFLAGS "OPT_FAST=$(TOP_OPT) -f $(CURDIR)/dv/tb/top/pgt_tb_opt.mk" \
	  --output-split-cfuncs 5000 $(if $(TOP_GROUPS),--output-groups $(TOP_GROUPS)) $(TOP_SOURCES) \
	  --top-module $(TOP_TOP) -Mdir build/top/obj -o V$(TOP_TOP) >build/top/build.log 2>&1 || (tail -20 build/top/build.log; false)

# Tests
RUN := dv/scripts/run_tests.sh run
BENCH_BINARY_lookup := build/lookup/obj/V$(LOOKUP_TOP)
BENCH_BINARY_buffer := build/buffer/obj/V$(BUFFER_TOP)
BENCH_BINARY_frer := build/frer/obj/V$(FRER_TOP)
BENCH_BINARY_top := build/top/obj/V$(TOP_TOP)
BENCH_TESTS_lookup := $(LOOKUP_TESTS)
BENCH_TESTS_buffer := $(BUFFER_TESTS)
BENCH_TESTS_frer := $(FRER_TESTS)
BENCH_BINARY_gate := build/gate/obj/V$(GATE_TOP)
# run_tests.sh starts the longest tests first by their times in dv/scripts/test_seconds.txt, so
# that none runs alone at the end
BENCH_TESTS_gate := $(GATE_TESTS)
BENCH_TESTS_top := $(TOP_TESTS)
BENCH_BINARY_tx := build/tx/obj/V$(TX_TOP)
BENCH_TESTS_tx := $(TX_TESTS)
WATCHDOG ?= 4000000
BENCH_ARGS_top = +verilator+error+limit+100000 +WATCHDOG=$(WATCHDOG)

test:
	@rm -f build/results.txt; mkdir -p build
	@$(MAKE) -s test-units
	@$(MAKE) -s test-bench BENCH=top || true
	@dv/scripts/run_tests.sh summary

# Leaf cell and unit benches, adding to the results of the run. Builds and tests share JOBS
# slots of one make, the builds first, longest first and with one compile job each. The tests
# follow longest first, and those of a bench start as soon as its own build has ended.
UNIT_BENCHES := frer buffer gate lookup tx
UNIT_TESTS := $(addprefix lib/,$(LIB_BENCHES)) \
  $(foreach bench,$(UNIT_BENCHES),$(addprefix $(bench)/,$(BENCH_TESTS_$(bench))))
UNIT_BUILDS := $(UNIT_BENCHES) $(addprefix lib/,$(LIB_BENCHES))
test-units:
	@mkdir -p build
	@$(MAKE) -s -k -j $(JOBS) $(addprefix unit-build/,$(UNIT_BUILDS)) \
	  $(addprefix unit-test/,$(shell dv/scripts/run_tests.sh order $(UNIT_TESTS))) JOBS=1

# Give the build of a unit test (a bench, or lib/<bench> for a leaf cell bench), its binary and
# its bench name for the results
unit_build = $(if $(filter lib/%,$(1)),$(1),$(firstword $(subst /, ,$(1))))
unit_binary = $(if $(filter lib/%,$(1)),build/lib/$(notdir $(1))/V$(notdir $(1)),$(BENCH_BINARY_$(1)))
unit_bench = $(firstword $(subst /, ,$(1)))

# A bench that fails to build fails each of its tests, with no binary
define UNIT_BUILD_RULE
.PHONY: unit-build/$(1)
unit-build/$(1):
	@$$(MAKE) -s $(call unit_binary,$(1)) || true
endef
$(foreach build,$(UNIT_BUILDS),$(eval $(call UNIT_BUILD_RULE,$(build))))

define UNIT_TEST_RULE
.PHONY: unit-test/$(1)
unit-test/$(1): unit-build/$(call unit_build,$(1))
	@RUN_ARGS="$$(BENCH_ARGS_$(call unit_bench,$(1)))" $$(RUN) $(call unit_bench,$(1)) \
	  $(call unit_binary,$(call unit_build,$(1))) $$(SEED) $(notdir $(1))
endef
$(foreach test,$(UNIT_TESTS),$(eval $(call UNIT_TEST_RULE,$(test))))

test-bench:
	@$(MAKE) -s $(BENCH_BINARY_$(BENCH)) || true
	@RUN_ARGS="$(BENCH_ARGS_$(BENCH))" $(RUN) $(BENCH) $(BENCH_BINARY_$(BENCH)) $(SEED) \
	  $(BENCH_TESTS_$(BENCH))

# One bench, or one test of it, for mutants and quick reruns
test-one:
	@rm -f build/results.txt; mkdir -p build
	@if [ "$(BENCH)" = lib ]; then \
	  for tb in $(or $(TEST),$(LIB_BENCHES)); do \
	    $(MAKE) -s build/lib/$$tb/V$$tb || true; \
	    $(RUN) lib build/lib/$$tb/V$$tb $(SEED) $$tb; \
	  done; \
	else \
	  $(MAKE) -s $(BENCH_BINARY_$(BENCH)) || true; \
	  RUN_ARGS="$(BENCH_ARGS_$(BENCH))" $(RUN) $(BENCH) $(BENCH_BINARY_$(BENCH)) $(SEED) \
	    $(or $(TEST),$(BENCH_TESTS_$(BENCH))); \
	fi
	@! grep -q '^FAIL' build/results.txt && echo "test-one: passed" || (echo "test-one: failed"; false)

# Rewrite dv/scripts/test_seconds.txt from the times in build/results.txt of the last make test
test-seconds:
	@[ -s build/results.txt ] || (echo "test-seconds: no build/results.txt"; false)
	@(echo "# Generated by make test-seconds from the seconds of a make test run (seed 1);"; \
	  echo "# run_tests.sh starts the tests longest first by these times"; \
	  awk 'NF == 3 && $$3 ~ /^[0-9]+$$/ { print $$2, $$3 }' build/results.txt | sort -k2,2nr) \
	  >dv/scripts/test_seconds.txt
	@echo "test-seconds: $$(grep -vc '^#' dv/scripts/test_seconds.txt) tests written"

# Planted test bugs, every row of the table unless MUTANT_UNITS names units. Rows with a switched
# form share one build of their bench, and rows proved equivalent run their proofs.
MUTANT_UNITS ?=
MUTANT_FLAGS ?=
mutants:
	@dv/mutants/run.sh --jobs $(JOBS) $(MUTANT_FLAGS) $(if $(strip $(MUTANT_UNITS)),--units "$(MUTANT_UNITS)")

# Line, branch and cover-point coverage of the RTL from the data that make test leaves
coverage:
	@python3 dv/scripts/coverage.py

# Proofs at small sizes, and the same properties as concurrent SVA in Verilator.
# The longest proofs come first, so that they start first when run side by side.
FORMAL_PROOFS := egress_guard read_grant free_walk fifo refcount frer_step commit_order alloc \
  frer_pipe arbiter start_ready
FORMAL_SIZES := PGT_CELLS:1024/PGT_CELLS:64 PGT_CELL_WIDTH:10/PGT_CELL_WIDTH:6 \
  PGT_CELLS_PER_BANK:128/PGT_CELLS_PER_BANK:8 PGT_BANK_CELL_WIDTH:7/PGT_BANK_CELL_WIDTH:3 \
  PGT_STREAMS:256/PGT_STREAMS:2 PGT_STREAM_WIDTH:8/PGT_STREAM_WIDTH:1 \
  PGT_SEQ_WIDTH:16/PGT_SEQ_WIDTH:6 PGT_FRER_LENGTH_WIDTH:5/PGT_FRER_LENGTH_WIDTH:3 \
  PGT_FRER_HISTORY_WIDTH:32/PGT_FRER_HISTORY_WIDTH:8 PGT_FRER_TIMEOUT_WIDTH:16/PGT_FRER_TIMEOUT_WIDTH:3
# The free walker's ports are 10 bits wide whatever the cell width, so its
# harness runs at the product sizes
FORMAL_FULL_HARNESSES := dv/formal/pgt_free_walk_formal.sv
FORMAL_SIM_SOURCES := rtl/lib/pgt_async_fifo.v rtl/lib/pgt_sync_bit.v rtl/lib/pgt_ram_1r1w.v \
  rtl/lib/pgt_ram_dual_clock.v \
  rtl/common/pgt_rr_arbiter.v rtl/common/pgt_commit_arb.v rtl/buffer/pgt_buf_refcount.v \
  rtl/frer/pgt_frer_step.v rtl/frer/pgt_frer_forward_ram.v rtl/frer/pgt_frer_state.v \
  rtl/buffer/pgt_buf_alloc.v rtl/buffer/pgt_buf_read.v rtl/egress/pgt_egress_guard.v \
  rtl/egress/pgt_egress_select.v \
  $(filter-out $(FORMAL_FULL_HARNESSES),$(wildcard dv/formal/pgt_*_formal.sv)) dv/formal/pgt_formal_tb.sv
FORMAL_FULL_SOURCES := rtl/buffer/pgt_buf_free.v $(FORMAL_FULL_HARNESSES) dv/formal/pgt_formal_full_tb.sv
# The old work folders and status databases are removed first, and sby runs without -f. With
# -f a starting task deletes the status database that the tasks of its proof share, under any
# task of that proof that is still running.
formal:
	@mkdir -p build/formal/small build/formal/sim build/formal/sim_full
	@rm -f build/formal/sim/status build/formal/sim_full/status
	@sed $(foreach size,$(FORMAL_SIZES),-e 's/$(subst /,;/,$(subst :, = ,$(size)));/') \
	  rtl/include/pgt_defs.vh >build/formal/small/pgt_defs.vh
	@for size in $(FORMAL_SIZES); do \
	  grep -q "$$(echo $$size | cut -d/ -f2 | sed 's/:/ = /');" build/formal/small/pgt_defs.vh || \
	    { echo "formal: $$size not applied to pgt_defs.vh"; exit 1; }; \
	done
	@rm -rf $(foreach proof,$(FORMAL_PROOFS),build/formal/$(proof)_* build/formal/$(proof))
	@for proof in $(FORMAL_PROOFS); do \
	  awk -v proof=$$proof '/^\[/ { listed = ($$0 == "[tasks]"); next } listed && NF { print proof, $$1; found = 1 } \
	    END { if (!found) print proof, "none" }' \
	    dv/formal/pgt_$$proof.sby 2>/dev/null || echo "$$proof none"; \
	done >build/formal/tasks
	@echo "formal: $$(wc -l <build/formal/tasks) tasks of $(words $(FORMAL_PROOFS)) proofs, $(JOBS) at a time, beside the simulations"
	@( verilator -Ibuild/formal/small $(SIM_FLAGS) $(FORMAL_SIM_SOURCES) --top-module pgt_formal_tb \
	     -Mdir build/formal/sim -o Vformal >build/formal/sim/build.log 2>&1 && \
	   build/formal/sim/Vformal +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	     +verilator+coverage+file+build/formal/sim/coverage.dat >build/formal/sim/run.log 2>&1; \
	   echo $$? >build/formal/sim/status ) & \
	( verilator $(SIM_FLAGS) $(FORMAL_FULL_SOURCES) --top-module pgt_formal_full_tb \
	     -Mdir build/formal/sim_full -o Vformal_full >build/formal/sim_full/build.log 2>&1 && \
	   build/formal/sim_full/Vformal_full +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	     +verilator+coverage+file+build/formal/sim_full/coverage.dat >build/formal/sim_full/run.log 2>&1; \
	   echo $$? >build/formal/sim_full/status ) & \
	xargs -P $(JOBS) -L 1 sh -c ' \
	  sby --prefix build/formal/$$0 dv/formal/pgt_$$0.sby $$1 >build/formal/$$0_$$1.log 2>&1; \
	  status=build/formal/$$0_$$1/status; \
	  took=$$(grep -o "Elapsed clock time.*([0-9]*)" build/formal/$$0_$$1/logfile.txt 2>/dev/null | grep -o "[0-9]*)$$" | tr -d ")"); \
	  if grep -q "^PASS" $$status 2>/dev/null; then echo "formal: $$0_$$1 passed in $${took:-?} s"; \
	  else echo "formal: $$0_$$1 FAILED ($$(head -c 60 $$status 2>/dev/null || echo "no result, see build/formal/$$0_$$1.log"))"; fi' \
	  <build/formal/tasks; \
	wait; \
	passed=0; failed=0; \
	while read -r proof task; do \
	  if grep -q '^PASS' build/formal/$${proof}_$$task/status 2>/dev/null; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done <build/formal/tasks; \
	echo "formal: concurrent SVA of the same properties in Verilator"; \
	for sim in sim:formal_sim sim_full:formal_sim_full; do \
	  dir=build/formal/$${sim%%:*}; name=$${sim##*:}; \
	  if [ "$$(cat $$dir/status 2>/dev/null)" = 0 ] && grep -q "^PASS $$name\$$" $$dir/run.log && \
	     ! grep -q 'Error' $$dir/run.log; then \
	    passed=$$((passed + 1)); echo "formal: $$name passed"; \
	  else failed=$$((failed + 1)); echo "formal: $$name FAILED (see $$dir)"; fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; [ $$failed -eq 0 ] && [ $$passed -gt 0 ]

# Murphi models of 802.1CB recovery, outside CI
MODELS := pgt_frer_recovery pgt_frer_pipeline
model:
	@mkdir -p build/murphi
	@for m in $(MODELS); do \
	  echo "model: $$m"; \
	  rumur --threads 4 --output build/murphi/$$m.c dv/murphi/$$m.m; \
	  gcc -O2 -mcx16 -o build/murphi/$$m build/murphi/$$m.c -lpthread; \
	  build/murphi/$$m | tail -5 | tee build/murphi/$$m.log; \
	done
	@echo "model: all models passed"

# Synthesis and timing in ASAP7, outside CI. SYNTH_UNIT picks one unit.
SYNTH_UNIT ?= pgt_switch
synth:
	SYNTH_UNIT=$(SYNTH_UNIT) syn/run_synth.sh

# Place and route by unit, outside CI. PNR_UNITS picks units of syn/run_pnr.sh.
PNR_UNITS ?=
pnr:
	syn/run_pnr.sh $(PNR_UNITS)

# Reset checks in Icarus of the unit netlists that make pnr left in build/pnr
NETLIST_UNITS ?= $(wildcard build/pnr/*)
ASAP7_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_CELL_MODELS = $(wildcard $(ASAP7_CELL_DIR)/*RVT*.v) $(ASAP7_CELL_DIR)/empty.v
netlist-check:
	syn/netlist_check.py $(NETLIST_UNITS) --cells $(ASAP7_CELL_MODELS) $(wildcard dv/models/fake*.v)

# One top-level test with a unit's synthesized netlist in place of its RTL.
# Checkers bound to the unit, or reaching into its instance by name, look for
# signals that the netlist no longer has, so they are left out.
NETLIST_UNIT ?= frer
NETLIST_TOP ?= pgt_frer
NETLIST_INSTANCE ?= u_$(NETLIST_UNIT)
NETLIST_TEST ?= frer_end_to_end
NETLIST_FILE ?= build/pnr/$(NETLIST_UNIT)/work/results/asap7/$(NETLIST_TOP)/base/1_2_yosys.v
NETLIST_RTL = $(filter-out $(shell grep -l '^module $(NETLIST_TOP)\b' $(RTL_FILES)),$(RTL_FILES))
NETLIST_CHECKERS = $(filter-out $(shell grep -l -e '^bind $(NETLIST_TOP) ' \
  -e '\b$(NETLIST_INSTANCE)\.' dv/checkers/*.sv), \
  $(wildcard dv/checkers/*.sv))
NETLIST_BINARY := build/netlist_top/obj/V$(TOP_TOP)
$(NETLIST_BINARY): $(NETLIST_FILE) $(RTL_FILES) $(wildcard dv/checkers/*.sv dv/tb/top/* dv/model/*)
	@echo "netlist-test: building the top bench with $(NETLIST_FILE)"
	@mkdir -p build/netlist_top
	verilator $(SIM_FLAGS) -MAKEFLAGS OPT_FAST=$(TOP_OPT) --output-split-cfuncs 5000 \
	  -I$(INCLUDE) $(NETLIST_RTL) $(NETLIST_CHECKERS) -f dv/tb/top/pgt_tb.f \
	  $(NETLIST_FILE) $(ASAP7_CELL_MODELS) $(wildcard dv/models/fake*.v) --top-module $(TOP_TOP) \
	  -Mdir build/netlist_top/obj -o V$(TOP_TOP) >build/netlist_top/build.log 2>&1 || \
	  (tail -20 build/netlist_top/build.log; echo "netlist-test: FAILED to build"; false)

netlist-test: $(NETLIST_BINARY)
	@rm -f build/results.txt
	@RUN_ARGS="$(BENCH_ARGS_top)" $(RUN) top $(NETLIST_BINARY) $(SEED) $(NETLIST_TEST)
	@! grep -q '^FAIL' build/results.txt && grep -q '^PASS' build/results.txt && \
	  echo "netlist-test: $(NETLIST_TEST) passed with $(NETLIST_FILE)" || \
	  (echo "netlist-test: FAILED"; false)

clean:
	rm -rf build
