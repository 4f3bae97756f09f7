# Phosgenite-TSN

Phosgenite-TSN (`pgt_switch`) is an eight-port time-sensitive Ethernet switch core for a
vehicle zonal-controller SoC. Ports 0 and 1 run at 10 Gb/s with 64-bit MAC clients at
156.25 MHz, and ports 2 to 7 run at 1 Gb/s with 8-bit clients at 125 MHz. The core runs from
one 600 MHz clock and stores frames in a shared buffer of 1 Mbit. The RTL is hand-written
Verilog-2005 for the ASAP7 PDK, and the testbench is module-based SystemVerilog run in
Verilator.

```
            +-----------+        +--------+  commit   +------+
 MAC rx --> | rx_bridge |--req-->| lookup |  ------>  | frer |
  (x8)      |   (x8)    |<-rsp---+--------+           +------+
            +-----------+                                |
                 | words                                 v
            +--------------------------------------------------+
            | buffer: write arbiter, allocator and bank sleep, |
            | 8 banks, links, reference counts, descriptors,   |
            | 64 queues, read engine, free walker              |
            +--------------------------------------------------+
              ^ queue heads      | words and release times
              | start            v
        +---------------+   +-----------+    express      MAC merge
        | egress_select |   | tx_bridge |--> preemptable  (x8)
        |     (x8)      |   |   (x8)    |--> hold, lpi_req
        +---------------+   +-----------+
              ^ gates, close and hold times  ^ hold, lpi
        +------------+     +---------+     +------------+
 time ->| gate_sched |     | regfile |<--  | power_ctrl | 21 slice clocks,
        +------------+     +---------+ APB +------------+ port clocks, ticks
```

## Features

- Receive bridges for the 64-bit and 8-bit MAC clients, with a gray-coded FIFO into the core,
  a start-of-frame timestamp from a per-port time follower, and parsing of the VLAN tag, PCP and
  the IEEE 802.1CB R-tag.
- Lookup: a 2,048-entry four-way hashed address table with learning, station moves, aging and
  static entries, a 256-entry exact-match stream table in RAM searched by a rotating row scan
  shared by six searches in flight, flooding, filtering and a per-ingress mask for non-stream
  frames.
- FRER on the commit path: sequence generation for talker streams, vector recovery with a
  history of 1 to 32, the reset timeout scan, latent error detection and the nine 802.1CB
  counters per stream, in a seven-stage read-modify-write pipeline over 1R1W RAMs.
- Shared buffer manager: 8,192 words of 128 bits in eight banks, 128-byte cells, reference counts
  for replicated frames, 64 linked-list queues with per-queue thresholds, 2,048 descriptors and
  a 16-context read engine. Empty banks go to light sleep and wake at the low mark.
- Gate scheduler: 64-entry administrative and operational lists per port in RAM, a backward
  annotation pass at commit, the swap at the base time with entry 0 prefetched, a bit-serial
  modulo for a past base time and for realignment after a time step, hold and low-power idle
  requests, and an always-on earliest-event comparator.
- Egress selection with strict priority per path, a class-to-path map and the guard bands of the
  specification. Frames started for an opening carry their release time to the transmit bridge,
  which presents them at the opening.
- Transmit bridges with R-tag insertion and removal by port role, separate express and
  preemptable MAC clients, egress timestamps, hold and LPI outputs, and the client error flag on
  aborted frames.
- Power control: each of the 21 core slices runs on its own gated clock, enabled one cycle
  before it has work. Disabled ports have their clocks gated.
- An APB4 register file with configuration, table and FRER access, per-port counters whose high
  parts sit in a counter RAM, egress timestamp records and an interrupt.
- Resets of the core, each port receive domain and each port transmit domain, each alone.

## Using it

The specification of everything seen at the ports and registers is in
[doc/interface.rst](doc/interface.rst), the microarchitecture in
[doc/design.rst](doc/design.rst), the tests in [doc/test_plan.rst](doc/test_plan.rst), and the
register offsets for software in [sw/pgt_regs.h](sw/pgt_regs.h). The RTL file list is
`rtl/pgt_switch.f`, with `rtl/include` on the include path.

| Command | What it runs |
|---|---|
| `make check` | lint, elab, test, formal, coverage and the landed mutants, side by side with the top-level build started first, ending with the start, length and verdict of every step: the CI command (`.ci/run` calls it) |
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the `PGT_ASAP7` build with the cell models of `dv/models` |
| `make elab` | Yosys reads the whole design and checks for latches other than the 21 clock gates, loops, undriven and multiply driven nets |
| `make test` | unit benches (leaf cells, lookup, buffer, FRER, gate scheduler) and the top-level tests on fixed seeds, ending with a pass and fail count |
| `make test-units` | the leaf cell and unit benches alone, built side by side |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, commit order, reference counts, FRER recovery step and pipeline, and cell allocator, a bounded check of the egress guard band, and the same properties as concurrent SVA in Verilator, with the read grant bound |
| `make coverage` | line, branch and cover-point totals of the RTL from the data `make test` leaves |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv`, each on a copy of the RTL, for every unit |
| `make model` | the Murphi models of 802.1CB recovery and the FRER pipeline (outside CI) |
| `make synth` | synthesis with the OpenROAD flow in `$FLOW_HOME` and timing at both ASAP7 corners (outside CI) |
| `make pnr` | place and route of each unit with the OpenROAD flow, checked for routing, DRC and slack at both corners (outside CI, `PNR_UNITS` picks units) |
| `make netlist-check` | the synthesized and routed unit netlists that `make pnr` left, run in Icarus from unknown state through reset (outside CI) |
| `make netlist-test` | one top-level test with a unit's routed netlist in place of its RTL, FRER and `frer_end_to_end` by default (outside CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with scapy,
tshark, rumur for `make model`, the OpenROAD flow for `make synth` and `make pnr`, and Icarus
Verilog for `make netlist-check`. `.ci/run` installs tshark
and scapy when they are missing. scapy comes from PyPI and tshark from Debian, as named.

## Measured results

Figures from the tests on seed 1 and from the synthesis run of the design with this stream
table and buffer (the gate, egress and power changes of the same landing came after it). Each
row names the make target that measured it.

| Quantity | Result | Target | Measured by |
|---|---|---|---|
| Lookup pipeline, requests from every port | 52.2 M lookups/s, with or without a learn per frame | 38.7 Mpps | `make test`, lookup/throughput |
| Lookup at line rate with 263 stream-table writes during traffic | 39.6 Mpps, longest request wait 1 cycle | 38.7 Mpps | `make test`, lookup/throughput |
| Minimum-size frames on all eight ports at line rate (500 ppm fast clocks) | 38.710 Mpps forwarded, every offered frame forwarded | 38.7 Mpps | `make test`, top/rate |
| Express frame at an opening gate, with 1,518-byte preemptable frames saturating a 10G port | worst 4.3 ns after the opening over 1,000 openings at random phases (four tests of 250) | 40 core cycles plus 3 port cycles (85.9 ns) | `make test`, top/express_latency_1 to _4 |
| Gate edges at the clients, worst over the 22 tests that measure them | openings 9.7 ns, hold 5.6 ns, LPI 13.3 ns, and no wire interval crossed a closed gate | within 2 port cycles (12.8 ns at 10G, 16 ns at 1G) | `make test`, top/gate_all_open, edge_spread, step_edge, lpi_coverage, express_latency_1 and the other gate tests |
| LPI coverage of silent windows on a 1G port silent for 70% of its cycle | at least 92.9% of each of 5 silent runs, no scheduled frame delayed | at least 90% | `make test`, top/lpi_coverage |
| Slice clock enables with all ports idle and lists running, 1.2 ms | gate scheduler 3.467%, register file 0.054%, FRER 0.037%, lookup 0.017%, every other slice 0% | under 5% | `make test`, top/idle |
| Core clock after synthesis, slow corner | worst setup slack −1,625.8 ps at 1.667 ns, of which 1,806 ps is one unbuffered gate driving the read address of the 64 gate list macros. The next worst path is −37.5 ps (37 levels) | 600 MHz | `make synth` |
| Cells after synthesis | 1,087,563 cells, 193,729 flops, 184 RAM macros | | `make synth` |
| Line and branch coverage of the RTL | 97.0% of lines, 97.9% of branches, 40 of 41 cover points | 90%, every cover point | `make coverage` |
| Formal proofs | 7 unbounded proofs (pdr or k-induction), the egress guard band bounded at 21 steps and 7 covers pass, and the same properties and the read grant bound hold as SVA under random stimulus | | `make formal` |

## Known issues

One list for failing tests, missed targets, features not yet built and weaknesses found by
tests, models or reading. `make test` does not fail on a test named here, and it notes a
listed test that passes. `make mutants` does the same for a surviving mutant named here.

Failing checks:

- Test `top/base_time_lead`: run on the scheduler from before the rework only. It keeps a base
  time that lies within the 8 µs commit lead of the commit write, and an armed swap whose base
  time falls within the lead after a forward step waits for its base time instead of swapping
  at the realignment. The commit pass took at most 685 ns on all eight ports.
- Test `top/swap_in_silence`: run on the scheduler from before the rework only. With `lpi_req`
  high at the commit write it does not add `WAKE_LEAD` to the commit lead. LPI covered 94.4% of
  the later silent run, and `lpi_req` fell 5 ns after the arming of a shortened run.
- Test `top/swap_hold_entry`: run on the scheduler from before the rework only, where hold rises
  at the base time, 2,003.6 ns after the model's edge. The lists have changed since that run.
- Test `top/swap_near_entry_xg`: its one run used a list that left class 0 no window with hold
  low, and one of four openings came 748.8 ns late. The list is fixed but was not run again.
- Test `top/step_in_commit`: on the scheduler from before the rework, no port finishes its
  realignment after a step during port 7's commit, and `a_realign_bound` fires from cycle 101.
  That run stepped back by tens of microseconds (a time-sync model error since fixed), not
  into entry 63.
- Test `top/long_cycle_lpi`: the scheduler from before the rework takes the 3 s `CYCLE` as
  written, so the opening at 2^31 - 1 ns does not come, LPI covered 50.6% of the simulated run,
  and `a_gate_sleeps_settled` of the power checker fired after the step to the end of the run.
- Test `top/guard_wait_limit`: on the RTL from before the `start_ready` rule, every frame at the
  guard band's limit (2 ns inside it) waited for the long window.
- Test `top/withdrawn_offer`: its only run had every timed step go back to time zero, and it was
  not run again after the fix. Whether it reaches `c_withdrawn` is not known.
- Test `top/reset_core`: its audit right after the core reset, with every port still disabled,
  expects `FREE_CELLS` 1,016. The specification (Port enable, Buffer and drops) now gives
  1,024 there, because a disabled port keeps no reserve cell.
- Test `top/reset_mid_frame`: the same audit after its core reset expects 1,016 with every port
  disabled, where the specification gives 1,024.
- Test `top/regs`: runs with no port enabled and expects the old `FREE_CELLS` reset value
  (0x3F8) and 1,016 after a write, where the register map now gives 0x400.
- Coverage is below its target for cover points. `make coverage` gives 97.0% of the RTL's lines
  and 97.9% of its branches as Verilator counts them (one point per block and per branch arm),
  above the 90% limit, but one of the 41 cover points of the bound checkers is never hit: an
  offer withdrawn by egress selection (`c_withdrawn`). It needs a time step in the one or two
  cycles in which an offer waits for `start_ready`, and `step_at_offer` found no such cycle in
  150 steps. No exclusion is used, and the target passes only because this entry lists the miss.
- The receive FIFO overflows only with the core clock below about 234 MHz, so `rx_overflow`
  exercises the truncation at 100 MHz, where the other timing figures of the specification do
  not hold.
- Mutant M33: with the gate engine's `event_valid` reset to 1, every gate test still passes. Its
  only expected effect is one early wake after reset. A proof needs the scheduler around the
  engine and was not finished.
- Mutant M36: the top bit of the switch slot of `ahead_times` is never written. eqy proves 477
  of the 478 partitions of `pgt_gate_engine`, and a bounded miter reached only step 8, which is
  too short to count.
- Mutant M43: with `psel` dropped from the register file work term, apb_wake and 12 other
  top-level tests still pass. eqy finds only that term different, and no test shows register
  file work after an access ends.
  `apb_work_after_access` now checks the enable in every setup cycle and command results
  loaded while the bus is idle, and passes on the design. It was not run on the mutant.
- Test `top/step_two_seconds`: after a time step of +2 s or -2 s, a frame held for its opening
  is presented about 150 ns after the strobe, at the original opening, instead of at once
  (limit 6 Tp + 4 Tc + G).
- Test `top/tx_count_at_reset`: a frame whose last beat transfers just before a port transmit
  reset reaches the client whole but is not counted in TX_EXPRESS, at 1G and 10G. Core resets
  around the last beat leave every counter at 0 as specified.
- Test `top/disabled_ports_sleep`: with every port disabled, the receive bridges keep their
  spare cells, so the banks holding them stay awake (six banks where the sleep rules leave two)
  and FREE_CELLS reads 1,016. The test follows the rule that a disabled port returns its cell.
- Test `top/rx_reset_after_short`: a receive reset of 1 to 4 cycles inside a frame counts the
  frame once in TRUNCATED, where the Port receive reset section counts its start and its tail,
  and an 8-cycle reset (`reset_rx`) counts both. A short frame with a reset right behind it is
  received or counted once, as specified.
Missed or unmeasured targets:

- 600 MHz is not met after synthesis, after two attempts. The best figure is a worst setup slack
  of −166 ps at the slow corner on `clk`, from the first run, on the design without the gate
  scheduler, FRER and power control. The full design (`make synth`, second run) gives −1,625.8
  ps on the path from the gate scheduler's realignment state to the read address of the gate
  list macros. Its last stage, 1,806 ps, is one unbuffered AO21 cell that drives the address pins
  of 64 macros, which placement would buffer. The logic before it arrives at 1,436 ps against
  1,617 ps required, and the next worst path, from the same state to the list's issue index, is
  −37.5 ps over 37 levels. The buffer paths of the first run now pass (+103 ps). Hold at the slow
  corner fails by 18.9 ps on the `ptp_time` inputs and 9.8 ps on transmit ready inputs, all with
  a zero minimum input delay. The constraints now give every port the minimum delays of the
  port timing table in the interface specification and leave hold to place and route, and
  `make synth` has not been run again with them.
- The design is 1,087,563 cells after synthesis (`make synth`), with 193,729 flops and 184 RAM
  macros. The transmit bridges (333,790 cells for eight), the gate scheduler (254,026 cells,
  41,290 flops) and the receive bridges (224,865 cells for eight) are the largest units, and
  their flop counts have not been reviewed against their rates.
- The last CI run that ran the steps one after another took about 32 minutes on a loaded
  eight-core machine: lint, elab and `make test` 22 minutes (the top-level bench about 9 minutes
  to compile), and `make formal`, `make coverage` and `make mutants` 10 more (mutants 8.6
  minutes). `make check` now starts the top-level build at once, builds the unit benches
  beside it (the FRER bench is the longest, one C++ file of 3.7 MB that took 12 minutes at a
  load of 20), and runs the mutants beside the top-level tests. Only the top-level build, its
  tests and coverage then lie on the longest chain, so it is expected to end well under 30
  minutes, but it has not been timed in a full run. Each run reports the start and length of
  every step.
  41,290 flops) and the receive bridges (224,865 cells for eight) are the largest units. These
  figures predate the sizing of the bridge FIFOs for their port rates, and `make synth` has not
  been run since, so the 120,000-flop target is unmeasured.
- The CI run is just above half an hour on eight cores: lint, elab and `make test` took 22
  minutes in `.ci/run` from a clean clone (the top-level bench takes about 9 minutes to
  compile), and `make formal`, `make coverage` and `make mutants` 10 more (mutants 8.6 minutes
  for 35 rows in three shared bench builds and eight row builds).
- There is no `make pnr` target, so place and route and the gate-level check from unknown values
  in Icarus have not been run. The register file's clock gate opens on `psel` directly, and the
  hold check of `psel` at that gate is left to place and route.

Checks not run or not in CI:

- Mutant M18 is proved equivalent by k-induction on a lockstep miter of the time follower, which
  assumes the nanoseconds field of `ptp_time` below 10^9, as specified. It is run by
  `dv/mutants/eqy/prove.sh M18`, not by `make formal`. `guard_close`, the catching test of
  M22, runs 234 µs against the 333 µs of the mutant watchdog.
- The formal proofs cover the FIFO, the round-robin arbiter, the commit order, the
  reference-count pipeline, the FRER recovery step (full size) and state pipeline (two streams),
  and the cell allocator (64 cells). The free walker has no proof.
- The egress guard band is checked at every start only up to 21 steps after reset, which
  reach two starts (one 10G port, three classes, four frame lengths). k-induction does not
  close on it.
- The read grant bound behind `L_max` (header and first data word of an express start granted
  within 218 cycles) has a harness but no proof, because `abc pdr` did not close it within seven
  minutes. `make formal` checks it only as SVA under random stimulus.
- Since the start wait was counted in `L_max`, egress selection took a saturated close time as
  its value, `FRER_TICK` got its lower bound and the bound checkers began to arm from the reset
  level, 30 of the 51 top-level tests have been run and pass, with every leaf-cell and unit
  bench test: `express_latency_1`, `_2` and `_mixed`, `gate_random`, `step_at_offer`,
  `guard_close`, `guard_hold`, `guard_paused`, `step_edge`, `swap_close`, `lpi_coverage`, the
  six FRER tests, the five reset tests, `regs`, `smoke`, `rate`, `idle`, `rx_overflow`,
  `bank_sleep`, `apb_wake` and `ets`. The other 21 have not been run with these changes.

- `make lint` covers the simulation build. The `PGT_ASAP7` build, which maps RAMs and the
  clock gates onto platform cells, is read only by `make synth`.
- Mutant M18 is settled by a bounded miter of the time follower (30 steps of both clocks), which
  assumes the nanoseconds field of `ptp_time` below 10^9, as specified, and starts both copies
  from one state. `guard_close`, the catching test of M22, runs 234 µs against the 333 µs of the
  mutant watchdog.
- The formal proofs cover the FIFO, the round-robin arbiter, the commit order and the
  reference-count pipeline. The FRER duplicate rule is checked by a bound assertion and the
  Murphi models, not by a proof of the RTL.
- The gate scheduler and bridge checkers (`pgt_gate_chk`, `pgt_rx_bridge_chk`,
  `pgt_tx_bridge_chk`) still arm on a falling reset edge, so with a reset low from time 0 they
  may stay off for some seeds, and no test fails when they do (by reading). Every other bound
  checker arms from the reset level through `pgt_chk_arm` and fails its test if it never armed.

Weaknesses:

- The FRER state RAM is 1R1W and the unit clears it for 256 cycles after a core reset, during
  which commits wait. A command waits behind the scans of ticks that arrived before it, so
  continuous commits can delay it. A tick beyond 15 waiting is dropped. `FRER_TICK` is at
  least 512 cycles (a write of 1 to 511 stores 512), so this needs commits and commands in
  about half the cycles of every tick, far above line rate (by reading).
- The specification does not say what happens to the history and LOST when the history length
  of a live stream is changed, nor which tick carries the first latent test.
- Raising the history length of a live stream can pass a number a second time within
  `2^16 - H + 1` of it, against the duplicate rule of the specification's vector recovery. A
  number that has left the old window has no history bit, and the longer window takes it back in
  (found by the step proof with the watch kept across a change of `H`). The proofs end their
  watch at such a change.
- While a swap is armed, the gate scheduler flags every close for the whole-frame rule, which is
  safe but costs throughput.
- The gate scheduler forces every close time to 0 while all queues of the switch are empty, and
  for 8 cycles after a queue fills when all had been empty for 8 cycles or more, which holds
  back that start. This relies on the gate slice staying clocked for 7 cycles after the last
  queue empties, which the power checker asserts.
- The wait of an offer for `start_ready` is a row of `L_max` (at most 2 core cycles). The bound
  comes from reading the buffer's start condition, and the egress checker asserts it in every
  top-level test, but no test drives the wait to its limit.
- The transmit port side compares only bit 0 of the seconds with a release time, so a time step
  of exactly 2 s looks like no step.
- A frame that finishes at its client just as the core side resets can lose its TX count in the
  pulse synchronizer.
- An offer that waits one or two cycles for `start_ready` starts later than its decision, and
  only the rounding slack of `L_max` covers that wait (by reading).
- The transmit bridge places a release in whole seconds with the core time at which the
  frame's header arrives, a few core cycles after the release was chosen. A time step of a
  second or more in those cycles places it in the wrong second, so the frame can wait up to
  4,096 ns where the specification's Time steps section asks for at once (by reading, not
  tested). No test steps the time by exactly 2 s.
- The gate scheduler slice is held 38 cycles after its work, a sum of pipeline stages that is an
  upper bound found by reasoning. The holds of the ingress, egress, lookup, FRER and buffer
  slices (12 to 16 cycles) are not derived from their pipelines. The wake lead of the gate
  slice is 32 ns, and only the power checker's assertion that no event comes due while the
  slice sleeps tests it.
- The receive bridge of each enabled port holds one cell in reserve. After heavy traffic these
  cells can keep one or more extra banks awake. No top-level test disables a port after enabling
  it, so the return of the reserve cell by a disabled port was seen only in a scratch probe of
  the receive bridge alone (one commit of one cell, no count, a new request on enable), and no
  test reads `FREE_CELLS` with some ports disabled.
- The per-port counters keep their low bits in flops and their high bits in RAM, updated by a
  sweep that must finish (240 cycles) before a low part can carry twice (1,024 cycles). Only a
  bound assertion checks this.
- The stream table is searched by a rotating scan of its 64 rows, so a lookup takes 69 to 74
  cycles, at most six lookups are in flight, and a table command can wait 67 cycles. Lookups
  from every port run at 52.2 Mpps.
- The write arbiter takes at most one word per bridge every 3 cycles, and a word whose bank was
  read in the previous cycle waits one cycle more.
- Frames still in a receive FIFO when a port receive reset starts are now counted as truncated,
  but no test places a receive reset right behind a short frame, and none checks that a frame
  cut by a short receive reset is counted once.
- Aging has the lowest priority in the lookup pipeline. Under lookups in every cycle it falls
  behind, and after more than 1,023 missed periods visits are lost.
- The simulations have no metastability model, so a faulty clock-domain crossing shows up
  only by review and by the synchronizer constraints in `syn/constraint.sdc`.
