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
  static entries, a 256-entry exact-match stream table searched over eight RAM rows by 32
  comparators, flooding, filtering and a per-ingress mask for non-stream frames.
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
| `make check` | lint, elab, test, formal, coverage and the landed mutants: the CI command (`.ci/run` calls it) |
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys reads the whole design and checks for latches other than the 21 clock gates, loops, undriven and multiply driven nets |
| `make test` | unit benches (leaf cells, lookup, buffer, FRER, gate scheduler) and the top-level tests on fixed seeds, ending with a pass and fail count |
| `make formal` | SymbiYosys proofs of the FIFO, arbiter, commit order and reference counts, and the same properties as concurrent SVA in Verilator |
| `make coverage` | line, branch and cover-point totals of the RTL from the data `make test` leaves |
| `make mutants` | the deliberate test bugs of `dv/mutants/mutants.tsv` for the units listed in `MUTANT_UNITS` |
| `make model` | the Murphi models of 802.1CB recovery and the FRER pipeline (outside CI) |
| `make synth` | synthesis with the OpenROAD flow in `$FLOW_HOME` and timing at both ASAP7 corners (outside CI) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with scapy,
tshark, rumur for `make model`, and the OpenROAD flow for `make synth`. `.ci/run` installs tshark
and scapy when they are missing. scapy comes from PyPI and tshark from Debian, as named.

## Measured results

Figures from the tests on seed 1, and from one synthesis run. Each row names the make target
that measured it.

| Quantity | Result | Target | Measured by |
|---|---|---|---|
| Lookup pipeline, requests from every port | 75.0 M lookups/s, with or without a learn per frame | 38.7 Mpps | `make test`, lookup/throughput |
| Lookup at line rate with 2,491 stream-table writes during traffic | 40.0 Mpps, longest request wait 1 cycle | 38.7 Mpps | `make test`, lookup/throughput |
| Minimum-size frames on all eight ports at line rate (500 ppm fast clocks) | 38.710 Mpps forwarded, every offered frame forwarded | 38.7 Mpps | `make test`, top/rate |
| Express frame at an opening gate behind 1,518-byte preemptable traffic at 10G | worst 4.2 ns after the opening over 1,000 openings, but the test fails on guard-band assertions (see the known issues) | 40 core cycles plus 3 port cycles | `make test`, top/express_latency |
| Gate edges at the clients, worst over the gate tests | openings 8.7 ns, hold 5.6 ns, LPI 13.3 ns, and no wire interval crossed a closed gate in the 17 gate tests | within 2 port cycles (12.8 ns at 10G, 16 ns at 1G) | `make test`, top/gate_all_open, edge_spread, guard_paused, hold_before_silence, lpi_coverage and the other gate tests |
| LPI coverage of silent windows on a 1G port silent for 70% of its cycle | at least 92.9% of each of 5 silent runs, no scheduled frame delayed | at least 90% | `make test`, top/lpi_coverage |
| Slice clock enables with all ports idle and lists running, 1.2 ms | gate scheduler 6.9%, register file 7.0%, every other slice 0.7% or less | under 5% | `make test`, top/idle |
| Core clock after synthesis, slow corner | worst setup slack −166 ps at 1.667 ns (about 550 MHz), without the gate scheduler, FRER and power control | 600 MHz | `make synth` |
| Cells after synthesis | 871,512 cells, 161,506 flops, 104 RAM macros, without the gate scheduler, FRER and power control | | `make synth` |
| Line and branch coverage of the RTL | 96.8% of lines, 97.7% of branches, 38 of 40 cover points | 90%, every cover point | `make coverage` |
| Formal proofs | 4 unbounded proofs and 3 covers pass, and the same properties hold as SVA under random stimulus | | `make formal` |


## Known issues

One list for failing tests, missed targets, features not yet built and weaknesses found by
tests, models or reading. `make test` does not fail on a test named here, and it notes a
listed test that passes.

Failing tests:

- Test `top/gate_random`: the egress checker's guard-band assertion fires on port 3. A class-2
  express frame is started with a time to close of 0, so a guard band can be violated.
- Test `top/guard_silence`: two class-7 express frames on port 5 are never sent, where the model
  sends them before the silent run.
- Test `top/silent_hold`: no preemptable frame is sent in the open entries that follow a silent
  run, because the hold raised for the run stays high.
- Test `top/step_edge`: express frames on port 2 are never sent after a time step across a gate
  edge.
- Test `top/swap_all_ports`: after all eight ports swap lists at one base time, a class-6
  express frame on ports 2 and 3 is never sent.
- Test `top/regs`: after a transmit reset of 10G port 1, no queued frame reaches the client
  within 5 µs.
- Test `top/idle`: the gate scheduler slice enable is high in 6.9% and the register file
  enable in 7.0% of core cycles, against under 5%.
- Test `top/rx_overflow`: no stimulus at the ports overflows a receive FIFO, so the truncation
  is not exercised. The test stays failing until a FIFO depth is specified and reached.
- Test `gate/random`: the scheduler differs from the schedule model after a swap. LPI ends at
  the old list's wake when an old silent run continues into a silent new entry 0, the
  whole-frame flag is missing while a release entry lies before the next hold rise (review row
  R19), and a hold the old list raises within its advance of the base time drops at the swap.
- Test `frer/commands_in_traffic`: a FRER read during traffic returned a recovery number
  (0x0165) that no legal order of the commands and commits gives (0x0167).
- Test `top/express_latency`: the latency target is met (worst 4.2 ns over 1,000 openings), but
  the egress checker's guard-band assertion fires 8 times for preemptable class 0 on port 0,
  started with a time to close of 0. With `top/gate_random` this shows that a guard band can
  be violated.
- Coverage is below its target for cover points. `make coverage` gives 96.8% of the RTL's lines
  and 97.7% of its branches as Verilator counts them (one point per block and per branch arm),
  above the 90% limit, but two of the 40 cover points of the bound checkers are never hit: an
  offer withdrawn by egress selection, and a pulse dropped at a synchronizer in reset. No
  exclusion is used, and the target passes only because this entry lists the miss.

Missed or unmeasured targets:

- 600 MHz is not met after synthesis. The best figure is a worst setup slack of −166 ps at the
  slow corner on `clk` (`make synth`, run once on the design without the gate scheduler, FRER
  and power control), on the path from the commit's allocation stage through the header offer and
  the read-engine grant to the write arbiter (36 logic levels). The full design has not been
  synthesized. Hold at the slow corner fails by 9.8 ps on transmit ready inputs with a zero
  minimum input delay, which hold repair in place and route is expected to fix and which has not
  been run.
- The design is 871,512 cells after synthesis (`make synth`, same run), with 161,506 flops and 104
  RAM macros. The stream table still synthesizes into flops (111,928 cells), because its RAM
  wrapper builds 77-bit by 8-word arrays from flops, and the transmit and receive bridges
  together hold 527,204 cells.
- The CI run is far above half an hour: about 37 minutes for `.ci/run` from a clean clone on
  eight cores, of which the top-level bench takes about 9 minutes to compile and
  `express_latency` about 12 minutes to simulate 4 ms.
- There is no `make pnr` target, so place and route and the gate-level check from unknown values
  in Icarus have not been run.

Checks not run or not in CI:

- Mutants of the receive bridges, time follower, egress selection, transmit bridges, register
  file, gate scheduler, FRER and power control (rows M13 to M43 of `dv/mutants/mutants.tsv`) are
  not in `make check`, because each needs a top-level or unit build of its own. Of the rows run
  once outside CI, M13, M16, M18, M22, M24, M25, M27, M28 and M30 were killed, M15 is proved
  equivalent with eqy, and M20 survived its quick test (it needs a finite close time, which
  `gate_quick` gives). M14, M19, M21, M23, M26, M29, M31 and M32 to M43 have not been run.
- `make lint` covers the simulation build. The `PGT_ASAP7` build, which maps RAMs and the
  clock gates onto platform cells, is read only by `make synth`.
- The formal proofs cover the FIFO, the round-robin arbiter, the commit order and the
  reference-count pipeline. The FRER duplicate rule is checked by a bound assertion and the
  Murphi models, not by a proof of the RTL.

Weaknesses:

- The FRER state RAM is 1R1W and the unit clears it for 256 cycles after a core reset, during
  which commits wait. A command waits behind the scans of ticks that arrived before it, so
  continuous commits can delay it, and a tick beyond 15 waiting is dropped (only a `FRER_TICK`
  shorter than one 256-cycle scan can cause this).
- The specification does not say what happens to the history and LOST when the history length
  of a live stream is changed, nor which tick carries the first latent test.
- While a swap is armed, the gate scheduler flags every close for the whole-frame rule, which is
  safe but costs throughput. `gsc_until_close` reads 0 for 8 cycles after a port's queue becomes
  non-empty, which holds back a start by those cycles.
- Egress selection takes 4 to 5 core cycles from a change of the close time to an offer, against
  3 in the `L_max` budget, so an opening on all eight ports could miss its edge by about 3 cycles
  (by reasoning, not measured).
- The transmit port side compares only bit 0 of the seconds with a release time, so a time step
  of exactly 2 s looks like no step.
- A frame that finishes at its client just as the core side resets can lose its TX count in the
  pulse synchronizer.
- The slice enables are held for 12 to 16 cycles after their work signals, to cover pipeline
  stages that the signals do not show. These hold times were chosen by reasoning, and only the
  bound power checker tests them.
- The register file's enable also opens while `psel` is high, which assumes `psel` comes from a
  flop in the APB master.
- Each receive bridge holds one cell in reserve even while its port is disabled. After heavy
  traffic these cells can keep one or more extra banks awake.
- The per-port counters keep their low bits in flops and their high bits in RAM, updated by a
  sweep that must finish (240 cycles) before a low part can carry twice (1,024 cycles). Only a
  bound assertion checks this.
- Lookup latency grew from 5 to 12 cycles, and to about 80 when eight lookups queue. Lookups
  run at 75 Mpps, no longer one per cycle.
- The write arbiter takes at most one word per bridge every 3 cycles.
- The receive FIFO depth is not given in the specification, and no stimulus at the ports has
  overflowed it, so a receive FIFO overflow has never been seen at the top level.
- Frames still in a receive FIFO when a port receive reset starts are lost without being
  counted, because the FIFO's read side is reset with the port.
- Aging has the lowest priority in the lookup pipeline. Under lookups in every cycle it falls
  behind, and after more than 1,023 missed periods visits are lost.
- The simulations have no metastability model, so a faulty clock-domain crossing shows up
  only by review and by the synchronizer constraints in `syn/constraint.sdc`.
- The gate tests build their frames in the testbench rather than with scapy, and
  `express_latency` loads the port with about 85% preemptable frames of 1,200 to 1,518 bytes
  rather than pure 1,518-byte saturation.

