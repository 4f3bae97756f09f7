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
  pgt_ram_sp_chk.sv pgt_ram_1r1w_chk.sv pgt_lib_bind.sv)

# Simulation builds run from random initial state with assertions on
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-SYNCASYNCNET \
  --x-initial unique --x-assign unique --no-sched-zero-delay --timescale 1ns/1fs \
  -I$(INCLUDE) -j $(JOBS)

# Benches: top module, sources and tests
LIB_BENCHES := pgt_async_fifo_tb pgt_sync_tb pgt_ram_tb
LIB_SOURCES := -f rtl/lib.f $(LIB_CHECKERS)

LOOKUP_TOP := pgt_lookup_tb
LOOKUP_SOURCES := -Idv/tb/lookup rtl/lib/pgt_ram_sp.v rtl/common/pgt_rr_arbiter.v $(wildcard rtl/lookup/*.v) \
  dv/checkers/pgt_ram_sp_chk.sv dv/checkers/pgt_lookup_chk.sv dv/tb/lookup/pgt_lookup_tb.sv
LOOKUP_TESTS := random move same_set full_set aging apb_traffic stream flood filter nonstream \
  throughput aging_order

BUFFER_TOP := tb_buffer
BUFFER_SOURCES := -f rtl/lib.f $(wildcard rtl/buffer/*.v) $(LIB_CHECKERS) \
  dv/checkers/pgt_buffer_chk.sv dv/tb/buffer/tb_buffer.sv
BUFFER_TESTS := replicate order burst7 enq_deq threshold desc_exhaust free_walker bank_conflict \
  bad_status abort flush reset held_word desc_count

GATE_TOP := pgt_gate_tb
GATE_SOURCES := -f rtl/lib.f $(wildcard rtl/common/*.v rtl/gate/*.v) $(LIB_CHECKERS) \
  $(wildcard dv/checkers/pgt_gate_chk.sv) dv/model/pgt_gate_model_pkg.sv dv/tb/gate/pgt_gate_tb.sv
GATE_TESTS := annotate silent_hold lpi_runs swap_future swap_past step random disable

TOP_TOP := pgt_tb_top
TOP_SOURCES := -f $(RTL_LIST) $(wildcard dv/checkers/*.sv) -f dv/tb/top/pgt_tb.f
TOP_TESTS_BASE := smoke flood xg vlan_pcp errors limits descriptors replicate order reset_core \
  reset_rx reset_tx audit rtag rate regs
TOP_TESTS_GATE := gate_all_open guard_paused swap_close swap_wake silent_hold hold_before_silence \
  guard_close guard_hold long_open guard_silence edge_spread swap_all_ports step_edge lpi_arrival \
  gate_random express_latency lpi_coverage
TOP_TESTS_FRER :=
TOP_TESTS_POWER :=
TOP_TESTS := $(TOP_TESTS_BASE) $(TOP_TESTS_GATE) $(TOP_TESTS_FRER) $(TOP_TESTS_POWER)

.PHONY: all check lint elab test test-bench test-one mutants model synth clean
all: check

check: lint elab test mutants

# Lint
lint:
	@echo "lint: verilator -Wall on $(RTL_LIST)"
	@mkdir -p build/lint
	verilator --lint-only -Wall -I$(INCLUDE) -f $(RTL_LIST) --top-module pgt_switch
	@echo "lint: slang on $(RTL_LIST)"
	slang -I$(INCLUDE) -f $(RTL_LIST) --top pgt_switch -q
	@echo "lint: passed"

# Elaboration checks
elab:
	@echo "elab: yosys read_slang, proc, check"
	@mkdir -p build/elab
	yosys -q -l build/elab/yosys.log -p "read_slang -I$(INCLUDE) -f $(RTL_LIST) --top pgt_switch; \
	  hierarchy -top pgt_switch; proc; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab: no latch, loop, undriven or multiply driven net"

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

build/gate/obj/V$(GATE_TOP): $(filter-out -f rtl/lib.f,$(GATE_SOURCES)) $(wildcard $(INCLUDE)/*.vh)
	@echo "build: gate bench"
	@mkdir -p build/gate
	verilator $(SIM_FLAGS) $(GATE_SOURCES) --top-module $(GATE_TOP) \
	  -Mdir build/gate/obj -o V$(GATE_TOP) >build/gate/build.log 2>&1 || (tail -20 build/gate/build.log; false)

build/top/obj/V$(TOP_TOP): $(RTL_FILES) $(wildcard dv/checkers/*.sv dv/tb/top/* dv/model/* dv/tests/*.sv*)
	@echo "build: top bench"
	@mkdir -p build/top
	verilator $(SIM_FLAGS) -CFLAGS -O2 --output-split-cfuncs 5000 $(TOP_SOURCES) \
	  --top-module $(TOP_TOP) -Mdir build/top/obj -o V$(TOP_TOP) >build/top/build.log 2>&1 || (tail -20 build/top/build.log; false)

# Tests
RUN := dv/scripts/run_tests.sh run
BENCH_BINARY_lookup := build/lookup/obj/V$(LOOKUP_TOP)
BENCH_BINARY_buffer := build/buffer/obj/V$(BUFFER_TOP)
BENCH_BINARY_gate := build/gate/obj/V$(GATE_TOP)
BENCH_BINARY_top := build/top/obj/V$(TOP_TOP)
BENCH_TESTS_lookup := $(LOOKUP_TESTS)
BENCH_TESTS_buffer := $(BUFFER_TESTS)
BENCH_TESTS_gate := $(GATE_TESTS)
BENCH_TESTS_top := $(TOP_TESTS)
BENCH_ARGS_top := +verilator+error+limit+100000 +WATCHDOG=4000000

test:
	@rm -f build/results.txt; mkdir -p build
	@for tb in $(LIB_BENCHES); do \
	  $(MAKE) -s build/lib/$$tb/V$$tb || true; \
	  $(RUN) lib build/lib/$$tb/V$$tb $(SEED) $$tb; \
	done
	@for bench in lookup buffer gate top; do \
	  $(MAKE) -s test-bench BENCH=$$bench || true; \
	done
	@dv/scripts/run_tests.sh summary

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

# Planted test bugs of units whose own tests pass
MUTANT_UNITS ?= lib lookup buffer
mutants:
	@mkdir -p build/mutants
	@ids=$$(awk -F'\t' -v units="$(MUTANT_UNITS)" \
	  'BEGIN { n = split(units, u, " "); for (i = 1; i <= n; i++) want[u[i]] = 1 } \
	   /^M[0-9]/ && ($$2 in want) && $$10 !~ /^(waived|equivalent)/ { print $$1 }' dv/mutants/mutants.tsv); \
	settled=$$(awk -F'\t' -v units="$(MUTANT_UNITS)" \
	  'BEGIN { n = split(units, u, " "); for (i = 1; i <= n; i++) want[u[i]] = 1 } \
	   /^M[0-9]/ && ($$2 in want) && $$10 ~ /^(waived|equivalent)/ { print $$1 }' dv/mutants/mutants.tsv); \
	echo "mutants: units $(MUTANT_UNITS): running" $$ids; \
	echo "mutants: settled by proof or waiver, not run:" $$settled; \
	printf '%s\n' $$ids | xargs -P $(JOBS) -I{} sh -c 'dv/mutants/run.sh {} >build/mutants/{}.run 2>&1; grep -E "^run: {} " build/mutants/{}.run | tail -n 1'; \
	killed=$$(cat $$(printf 'build/mutants/%s.run ' $$ids) | grep -cE '^run: M[0-9]+ killed$$'); \
	total=$$(echo $$ids | wc -w); \
	echo "mutants: $$killed of $$total killed"; \
	[ "$$killed" -eq "$$total" ]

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

# Synthesis and timing in ASAP7, outside CI
synth:
	syn/run_synth.sh

clean:
	rm -rf build
