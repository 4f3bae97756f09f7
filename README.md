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

- Receive bridges for the 64-bit and 8-bit MAC clients, with a gray-coded FIFO into the core
  sized for the port rate, a start-of-frame timestamp from a per-port time follower, and parsing of the VLAN tag, PCP and
  the IEEE 802.1CB R-tag.
- Lookup: a 2,048-entry four-way hashed address table with learning, station moves, aging and
  static entries, a 256-entry exact-match stream table of 128 sets of four ways in RAM, where
  two CRC hashes give each key two candidate sets read in consecutive cycles and software
  places entries with a find command, flooding, filtering and a per-ingress mask for
  non-stream frames.
- FRER on the commit path: sequence generation for talker streams, vector recovery with a
  history of 1 to 32 (a new history length restarts recovery), the reset timeout scan, latent error detection and the nine 802.1CB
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
- Transmit bridges with word and descriptor FIFOs sized for the port rate, R-tag insertion and
  removal by port role, separate express and preemptable MAC clients, egress timestamps, hold and LPI outputs, and the client error flag on
  aborted frames.
- Power control: each of the 21 core slices runs on its own gated clock, enabled one cycle
  before it has work. Disabled ports have their clocks gated and return their reserve cells.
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
| `make check` | the CI command (`.ci/run` calls it). Lint and elab, the unit benches, formal and the mutants run beside the top-level build, and the top-level tests follow the build. The test tally and coverage come last, and the run ends with the start, length and verdict of every step |
| `make lint` | Verilator `-Wall` and slang on the simulation build and on the `PGT_ASAP7` build with the cell models of `dv/models` |
| `make elab` | Yosys reads the whole design and checks for latches other than the 21 clock gates, loops, undriven and multiply driven nets |
| `make test` | unit benches (leaf cells, lookup, buffer, FRER, gate scheduler, transmit bridge) and the top-level tests on seed 1 (`SEED` picks another), ending with a pass and fail count |
| `make test-units` | the leaf cell and unit benches alone, built side by side |
| `make test-one` | one bench (`BENCH=top`, `gate`, `tx` and so on), or one of its tests with `TEST=<name>` |
| `make test-seconds` | rewrites `dv/scripts/test_seconds.txt` from the times in `build/results.txt` of the last `make test`, so that the next run starts the longest tests first |
| `make formal` | 37 SymbiYosys tasks over 11 harnesses, `JOBS` at a time, and the same properties as concurrent SVA in two Verilator simulations. Every proof is unbounded: `abc pdr` for the FIFO, arbiter, commit order and reference counts, and k-induction for the FRER recovery step and pipeline, cell allocator, free walker, read grant bound, start handshake and egress guard band. The guard band proof is split into fourteen tasks, each proving one group of its assertions, the FIFO is proved with a flop array, with the behavioural dual-clock RAM and with the register file model, and every harness but the arbiter's has a cover task |
| `make coverage` | line, branch and cover-point totals of the RTL from the data `make test` leaves |
| `make mutants` | every row of `dv/mutants/mutants.tsv`, a deliberate test bug on a copy of the RTL. A row runs its catching test, or its equivalence proof where it is marked equivalent, and the run ends with one line of counts |
| `make model` | the Murphi models of 802.1CB recovery and the FRER pipeline (outside CI) |
| `make synth` | synthesis with the OpenROAD flow in `$FLOW_HOME` and timing at both ASAP7 corners (outside CI, `SYNTH_UNIT` picks one unit, such as `pgt_gate_sched`) |
| `make pnr` | place and route of each unit with the OpenROAD flow, checked for routing, DRC and slack at both corners (outside CI, `PNR_UNITS` picks units) |
| `make netlist-check` | the synthesized and routed unit netlists that `make pnr` left, run in Icarus from unknown state through reset (outside CI) |
| `make netlist-test` | one top-level test with a unit's synthesized netlist in place of its RTL, FRER and `frer_end_to_end` by default (outside CI, not yet run to the end) |

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with scapy,
tshark, rumur for `make model`, the OpenROAD flow for `make synth` and `make pnr`, and Icarus
Verilog for `make netlist-check`. `.ci/run` installs tshark (with mergecap)
and scapy when they are missing. scapy comes from PyPI and tshark from Debian, as named.

## Measured results

Figures from the tests on seed 1 in the `.ci/run` of this design, from the synthesis of this
design, and from layouts of this and earlier designs.
Each row names the make target that measured it.

| Quantity | Result | Target | Measured by |
|---|---|---|---|
| Lookup pipeline, requests from every port | 300.0 M lookups/s, and 200.0 M frames/s with a learn per frame | 38.7 Mpps | `make test`, lookup/throughput |
| Lookup at line rate with 1,245 stream-table writes during traffic | 40.0 Mpps, longest request wait 4 cycles | 38.7 Mpps | `make test`, lookup/throughput |
| Minimum-size frames on all eight ports while 376 stream-table writes move and replace entries | 38.710 Mpps forwarded, every offered frame forwarded | 38.7 Mpps | `make test`, top/stream_rate |
| Minimum-size frames on all eight ports at line rate (500 ppm fast clocks) | 38.710 Mpps forwarded, every offered frame forwarded | 38.7 Mpps | `make test`, top/rate |
| Express frame at an opening gate, with 1,518-byte preemptable frames saturating a 10G port | worst 4.9 ns after the opening over 1,250 openings at random phases | 40 core cycles plus 3 port cycles (85.9 ns) | `make test`, top/express_latency_1 to _4 and _mixed |
| Express frame into an idle switch whose gate is open | worst 58.2 ns at 10G and 63.3 ns at 1G after it is queued, over 4 frames each | 40 core cycles plus 3 port cycles (85.9 ns at 10G, 90.7 ns at 1G) | `make test`, top/idle_express |
| Preemptable frames waiting on an idle wire, preemption active, with 64-byte class 0 frames at 70% (1G) or 88% (10G) of the line and an express frame each 4 µs cycle under a list, 150 cycles, also with ±3 ns steps before each opening; an express burst over queued preemptable frames at 1G; 12 transmit resets of a 1G port under mixed traffic | longest idle wire while a frame that could start waits 0.0 ns on every port under the list load (at most 9 frames queued, no frame dropped), 8.0 ns after the bursts, 0.0 ns after the resets (first beat 64.0 ns after each release) | at most 2 port cycles (12.8 ns at 10G, 16 ns at 1G) | `make test`, top/preempt_load, preempt_load_step, preempt_burst and preempt_tx_reset |
| Gate edges at the clients, worst over the passing tests that check them | openings 10.1 ns over 53 tests (`long_open`), hold 5.6 ns and LPI 13.3 ns over 75 (`gate_random` and others), and no wire interval crossed a closed gate | within 2 port cycles (12.8 ns at 10G, 16 ns at 1G) | `make test`, top/step_edge, hold_before_silence and the other gate tests |
| LPI coverage of silent windows on a 1G port silent for 70% of its cycle | at least 92.9% of each of 5 silent runs, no scheduled frame delayed, at least 94.3% of each of 5 runs in which an express frame preempts a preemptable frame started whole before the run, and at least 92.3% of each of 3 runs with steps of −393 ns and +2,100 ns in mid-window | at least 90% | `make test`, top/lpi_coverage, top/preempt_lpi_run and top/dr23_all_silent |
| Slice clock enables with all ports idle and lists of two 10 µs entries running on bases 1,253 ns apart, 1.2 ms | gate scheduler 3.008% (22.6 slice cycles an entry edge, 15.0 a wake), register file 0.054%, FRER 0.037%, lookup 0.017%, every other slice 0% | under 5% | `make test`, top/idle |
| Slice clock enables with all ports idle and lists of two entries with random gates (10 µs, or 10 to 30 µs) committed 65 ns apart with bases 12 µs after each commit, 150 µs | gate scheduler 2.824% on seed 1 (27.9 slice cycles an entry edge), and 2.607% to 2.982% on seeds 1 to 6 (26.1 to 29.5 cycles an edge, the highest on seed 6), every other slice at most 0.012% | under 5% | `make test` (seed 1) and `make test-one BENCH=top TEST=idle_phases SEED=2` to `6`, top/idle_phases |
| Slice clock enables with all ports idle, two 10 µs entries on every port and the ports' bases one spacing apart modulo 10 µs in a shuffled port order, 100 µs a phase | gate scheduler 3.775% with the bases 1,253 ns apart (28.3 slice cycles an entry edge) and 4.600% with them 40 ns apart (34.5 cycles an edge, port offsets 160 40 240 0 80 280 200 120 ns) on seed 1, and at most 4.317% at 40 ns on seeds 2 to 4. The 17 spacings of the long sweep give at most 4.458% at 40 ns on seeds 1 and 2 (port offsets 80 0 160 240 200 40 280 120 ns on seed 1) and 4.175% on seed 3, and at most 4.017% at the other spacings (65 ns, seed 1) | under 5% | `make test` (seed 1), `make test-one BENCH=top TEST=idle_sweep SEED=2` to `4`, and `+SWEEP_LONG` for the long sweep, top/idle_sweep |
| Core clock after synthesis, slow corner | worst setup slack −277.8 ps at 1.667 ns (see the known issues) | 600 MHz | `make synth` |
| Port timing after synthesis, inputs driven by a BUFx2 cell and outputs loaded with 3.9 fF | worst setup slack +3,243.6 ps on the port clocks and +1,392.8 ps on the crossing bounds at the slow corner, worst hold −1.2 ps at the fast corner | no negative slack at WC and BC | `make synth` |
| Cells after synthesis | 1,019,922 cells, 142,798 flops, 205 RAM macros | under 120,000 flops | `make synth` |
| Layout of power control | 2,418 cells in 313.8 µm², every net routed, no DRC violation, setup +462.6 ps (WC) and +576.2 ps (BC), hold +4.9 ps (WC) and +18.3 ps (BC) | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr PNR_UNITS=power_ctrl` |
| Layout of a 1G egress selection, on the design before it counted the lead of hold | 27,387 cells in 3,563.1 µm² of 7,996.6 µm², every net routed, no DRC violation, setup −95.1 ps (WC) and +314.6 ps (BC), hold +59.0 ps (WC) and +24.6 ps (BC) (see the known issues) | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr PNR_UNITS=egress_ge` |
| Layout of a 1G receive bridge, on the design before the receive reset change | 13,221 cells in 2,025.2 µm² of 4,788.8 µm², every net routed, no DRC violation, setup +572.2 ps (WC) and +941.5 ps (BC), hold +18.9 ps (WC and BC) | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr PNR_UNITS=rx_bridge_ge` |
| Layout of a 1G transmit bridge, on the design before the record order change | 24,353 cells in 3,474.9 µm² of 7,962.9 µm², every net routed, no DRC violation, setup +337.4 ps (WC) and +745.5 ps (BC), hold +27.3 ps (WC) and +20.1 ps (BC) | every net routed, no DRC violation, no negative slack at WC and BC | `make pnr PNR_UNITS=tx_bridge_ge` |
| Unit netlists from unknown state through reset | every output known 200 core cycles after reset, synthesized and routed, for power control (an earlier design) and the 1G egress selection (the design before it counted the lead of hold) | every control output known | `make netlist-check` |
| Line and branch coverage of the RTL | 98.4% of lines (923 of 938), 98.7% of branches (1,419 of 1,438), 45 of 45 cover points | 90%, every cover point | `make coverage` |
| Formal proofs | 11 unbounded proofs (`abc pdr` for four, k-induction at depth 1 to 6 for seven, among them the egress guard band at depth 1 and the start handshake at depth 3), 11 covers and the same properties as SVA in two simulations. In the `.ci/run` of this design: 37 proof and cover tasks and the 2 simulations passed, 0 failed, in 2,121 s | | `make formal` |
| Tests in the `.ci/run` of this design | 235 passed (150 top-level, 85 unit and leaf cell), 0 failed | every test passes | `make test` |
| Mutant table in the same run | 55 rows: 42 killed, 11 proved equivalent by their proofs, 2 waived (M47 and M58, see the known issues), none surviving or failed, in 2,106 s | every row killed or proved, at most two waived | `make mutants` |
| CI run from a clean clone, eight cores | 35 minutes 20 seconds (see the known issues). The top-level build took 270 s and the top-level tests 1,239 s after it, with the unit benches (1,848 s), formal (2,121 s, of which the egress guard band task `prove_guard` took 1,764 s) and the mutants (2,106 s) beside them | under 30 minutes | `.ci/run` |

`gate_random` and `mix_random_1` print worst openings of 1,461.6 ns and 340.3 ns, from
openings at which a frame of another class was still on the wire. `commit_lead_past` and
`step_second_silent` print 633.6 ns and 1,633.3 ns, which were not analysed. These four tests
check hold and LPI edges but no opening edge, and their openings are not counted above.
`swap_near_entry_xg` prints 28.1 ns, for openings 30 ns after another, which it judges by the
`L_max` less 30 ns of the Edges at the clients section. `step_in_commit` prints 118.2 ns and
passes, which was not analysed.

## Known issues

One list for failing tests, missed targets, features not yet built and weaknesses found by
tests, models or reading. `make test` does not fail on a test named here, and it notes a
listed test that passes. `make mutants` does the same for a surviving mutant named here.

Failing checks:

- Found by reading, with no test yet: a swap that happens at a realignment restarts the new
  list with the hold of the loaded entry only, so a programmed hold of the old list is not
  carried across it as `Commit and swap` asks. A realignment into a leading entry (before the
  first set-and-hold or set-and-release entry) in the first cycle after a swap loads the hold
  that the list's last cycle would wrap into it, where the schedule has none.
- The specification does not bound the time from a frame's last beat to its commit, so the
  model lets a frame that ended while a port was disabled reach that port after the enabling
  write only when it ended within 2 µs of the write, which is a bound of the bench. Around a
  disable or an enable the model cannot tell whether DROP_NO_PORT counts the frame, so
  `top/disable_at_start` does not compare that counter.
- The receive FIFO of a 10G port overflows only with the core clock below about 234 MHz, so
  `rx_overflow` exercises the truncation at 100 MHz, where the other timing figures of the
  specification do not hold. No 1G port truncates at 600 MHz.
- Mutant M47 is waived. It drops the sign bit of the current set's close time in
  `pgt_gate_engine` and survives `gate/random`. `dv/mutants/eqy/M47.sby` proves that
  `pgt_gate_reader` never sends a valid set with a negative close, but the engine derives a
  current close at an entry change as the next set's offset less the current length, and the
  eqy run proves every partition but `until_close`. At the engine alone a close does go
  negative, where a set that no request asked for becomes current after a longer entry. In the
  switch the one case left is an `arm_event` in the cycle that grants the fetch of the next set,
  with the reader returning a longer entry when the same entry is fetched again for the swap.
  By reading the reader never does, because a swap only cuts an entry, but that rule and the
  engine's fetch state are not proved.
- Mutant M58 is waived, the second waived row of the table. With `&` in place of `|` in the quiet
  flags that `pgt_gate_reader` gives a class closed in entry 0 of a new list, the row survives
  `gate/swap_held_quiet`, `gate/enable_before_realign` and `gate/rearm_before_realign`. The
  reader half of `dv/mutants/eqy/M58.sby` proves by k-induction that the mutant changes only the
  close flags of sets read for a swap, and the engine reads those flags only into a close mask
  that is all ones while a swap is armed. The engine half, which must show that such a set is in
  force only while its swap is armed, does not close, so that step rests on reading.

Missed or unmeasured targets:

- The gate scheduler misses its budgets after three attempts. It holds 41,508 flops (15,000
  budgeted) and its lists take 64 RAM macros (16 budgeted), by `make synth`. The third attempt goes
  in steps. Its first step (whole-word field names, named port widths) is in this design. Its
  second and third steps (each entry with its annotations in one word of single-port RAM, and
  14-bit saturating close distances) gave 44,002 flops and 16 macros by
  `make synth SYNTH_UNIT=pgt_gate_sched`, and passed the gate unit bench and every passing
  top-level gate test but `mix_random_1` (after a forward step of 1,922 ns, port 2 offers a
  frame while its PHY sleeps). The cause was not found, so they are not part of this design.
  The lean engine (one 80-bit time per port, close times computed from the time base) was not
  started, and the earlier reworks' figure of 30,810 flops and 8 macros came from a Yosys count
  outside any make target.
- 600 MHz is not met after synthesis. `make synth`, with every data input driven by a BUFx2
  cell and every output loaded with 3.9 fF, gives a worst setup slack on `clk` of −277.8 ps at
  the slow corner and +532.2 ps at the fast one. The worst path runs over 39 levels from the
  egress selection's `egr_preempt_still` through the offer check and the start handshake to the
  buffer's free descriptor count. Paths over 27 and 28 levels from `ptp_time` to a gate
  engine's request registers fail by 46.5 to 158.0 ps, and the gate scheduler's `until_lead`
  reaches an engine's `until_close` 9.2 ps late. Every port clock and crossing has positive
  setup slack at both corners (+3,243.6 ps or more on the port clocks), and hold (−1.2 ps at the
  fast corner on the transmit clocks) is left to place and route. The slack listed for an
  earlier design, −1,482.0 ps, is met, since the gate list sits in registered slices and its
  address no longer fans out from the realignment state to 64 macros in one stage. The design
  before the egress selection counted the lead of hold gave −131.3 ps, with the `ptp_time`
  paths worst and the selector's path at −115.8 ps over 35 levels, so the count lengthened that
  path by about 160 ps (not analysed).
- The flop budget of 120,000 is missed. `make synth` gives 1,019,922 cells, 142,798 flops and
  205 RAM macros:

  | Unit | Instances | Cells | Flops | Macros |
  |---|---|---|---|---|
  | `pgt_gate_sched` | 1 | 360,405 | 41,508 | 64 |
  | `pgt_egress_select` | 8 | 206,192 | 21,882 | 0 |
  | `pgt_tx_bridge` | 8 | 181,719 | 33,842 | 12 |
  | `pgt_buffer` | 1 | 104,053 | 13,745 | 96 |
  | `pgt_rx_bridge` | 8 | 90,118 | 18,755 | 8 |
  | `pgt_regfile` | 1 | 33,726 | 6,024 | 2 |
  | `pgt_frer` | 1 | 15,662 | 3,149 | 14 |
  | `pgt_lookup_stream` | 1 | 13,135 | 1,915 | 3 |
  | `pgt_lookup_table` | 1 | 7,714 | 741 | 0 |
  | `pgt_switch` (own cells) | 1 | 5,062 | 847 | 0 |
  | `pgt_ram_sp` | 3 | 2,136 | 390 | 6 |

  The egress selection grew from 16,356 flops to 21,850 with the queue of guard limits. The
  155,823 flops listed for an earlier design are met after two attempts. The first drops the
  read holds of the buffer banks and the FRER word RAMs, keeps only nanoseconds in the commit
  record and the receive header entry, and reads the gate list through registered slices, which
  took the count from 170,847 to 159,982 by `make synth`. The second keeps the receive FIFOs and
  the transmit word FIFOs of the two 10G ports in 20 dual-clock register files of 32 x 46 bits,
  which took it to 142,766 and the macros from 185 to 205, before the egress selection counted
  the lead of hold (32 flops).
- The 1G egress selection is laid out, on the design before it counted the lead of hold, with
  every net routed and no DRC violation, but misses WC setup by −95.1 ps (`make pnr PNR_UNITS=egress_ge`, 60 minutes). The
  only failing endpoint is the `start_valid` output, on a combinational path of 17 cells from
  the `gsc_until_close` inputs through the offer check, which the 500 ps input and output delays
  of `syn/constraint.sdc` leave 667 ps. The target is no negative slack at WC and BC, and the
  layout before the check against the gate times of the offer cycle met it (+269.3 ps). Of two
  attempts on this figure, the first registered the offered end and its quota a cycle before
  the offer and moved the worst path into the decision cycle (−951.9 ps after clock tree
  synthesis, not part of this design). The second, in this design, picks the close by the
  one-hot class and folds the scaling by 15 into carry-save steps ahead of one carry chain, and
  took the miss from −371.1 ps to −93.5 ps on the design before the selector stood `Pp` from the
  forecast rise of hold. A bias register per class, which would take the last
  adder off the gate inputs, was not tried.
- Power control and the 1G receive and transmit bridges are laid out and pass `make pnr`, on
  earlier designs. The register file
  does not lay out. At 40% utilization its 4,911 port bits do not fit the 4,836 pin positions,
  and at 35% global routing stops on congestion (overflow 619). No third setting was tried. The
  register file, the 10G egress selection, the bridges, the buffer sub-units, the lookup and FRER
  were not laid out on this design. FRER's first run (19,597 cells and 14 macros, 40%
  utilization, 2 µm macro halo) was stopped in detailed routing after about three hours with
  4,523 routing violations left, and its second run is set to 25% utilization and a 5 µm halo.
  The buffer write arbiter's first run stopped in clock tree synthesis at the flow's limit on
  added hold buffers. Its second run, with that limit raised, and a first run of the 1G receive
  bridge (12,816 cells after synthesis) were stopped unfinished in routing when the session's
  time ran out. The register file's clock gate, which opens on `psel` directly, still waits for
  a layout of the register file.
- `.ci/run` misses its 30 minutes. From a clean clone on eight cores it took 35 minutes 20
  seconds, with 272 minutes of user CPU time, so the checks need more than eight cores for half
  an hour whatever their order. Formal (2,121 s) and the mutants (2,106 s) end last. Since the
  run of 25 minutes 44 seconds, nine top-level tests, three FIFO proof tasks and the test run of
  the waived M47 were added, and the egress guard band task `prove_guard` grew from 1,122 s to
  1,764 s in this run, beside more work. No attempt was made to shorten the run.
- A unit laid out alone needs about three hold buffers on every input bit that it registers
  straight from a port, because the 50 ps minimum input delay is counted from the clock at the
  port and the unit's registers see the clock tree's insertion delay. The buffer write arbiter
  needed 3,228 of them on 6,592 cells, and power control 463. In the block the driving register
  sits on the same clock tree, so the unit layouts overstate hold repair.

Checks not run or not in CI:

- `make netlist-test` has not run a test to the end. With power control's synthesized netlist
  (`NETLIST_UNIT=power_ctrl NETLIST_TOP=pgt_power_ctrl NETLIST_TEST=smoke`) Verilator accepts
  the netlist and the cell models, and the build was stopped while compiling C++.
- `make formal` proves the FIFO (at 4 entries, with a flop array and with the dual-clock RAM
  both as behavioural array and as register file model), the round-robin arbiter, the commit
  order, the reference-count pipeline, the FRER recovery step (full size) and state pipeline (two streams),
  the cell allocator (64 cells), the free walker (frames of up to 4 cells from 4), the read
  grant bound behind `L_max` (all 16 contexts), the egress guard band (one 10G port, three
  classes, four frame lengths, with the opening time and `ptp_time` tied to zero, so the opening
  compare is not proved) and the start handshake between one selector and the read engine
  without a bound.
- The seed of `make test` (`SEED`) changes the stimulus of a top-level test only where the test
  draws random values. Of the 22 gate and guard tests run on seeds 2 and 3, only `gate_random`
  and `express_latency_2` do. The other 20, `mix_random_1` and `mix_random_2` among them (each
  with a fixed seed of its own), printed the same log on both seeds, so the random initial state
  of the flops changed none of their results.

Weaknesses:

- The 10G receive FIFO is split into two halves of 68 bits, so each 10G port takes four
  register files where one FIFO of 136 bits would take three. The library FIFO bench runs
  8 entries and so exercises only the flop array. The register file form is exercised by the
  10G top-level tests and the FIFO proof. The word FIFOs take their write data from the edit
  stage without a register, so it must meet the 50 ps setup of the register files, and the read
  address of every register file FIFO depends on `rd_ready` in the same cycle. Neither path has
  been timed.
- A change of the nearest due opening that arrives with no entry edge does not wake the gate
  scheduler slice, and the slice's 12 ns wake lead is sized for a 600 MHz core clock. The slice
  also wakes early once per second. Found by reading.
- The bench cannot see the cycle in which a frame's last word is read or in which a frame is
  committed, so at a queue threshold the model keeps a replica optional where its drop depends
  on them, and exact elsewhere. The model counts a frame in its queue until its last beat leaves
  the client and decides at the last receive beat. A replica is optional when the threshold is
  passed only with frames whose rest fits in the transmit FIFO, two words of read pipeline and
  what the client sends in the 100 ns by which the commit may trail the last beat, or only with
  other optional replicas. It counts in DROP_QUEUE until it is sent, and it sets
  `IRQ_STATUS[11]` either way. The 100 ns comes from the commit order rule of the Buffer and
  drops section, because the interface gives no commit latency. The model does not let frames
  of two ingress ports whose last beats are closer than 100 ns reach one queue in either order.
- The free walker's ports are 10 bits wide while its queue entries are sized from
  `PGT_CELL_WIDTH`, so a build with fewer cells drops the cell count of each entry. Its proof
  therefore runs at the product cell width. Its harness builds frames one cell per cycle, so the
  walker's queue holds only a few frames there (at most three in the simulation), and a full
  queue is not reached.
- The FRER state RAM is 1R1W and the unit clears it for 256 cycles after a core reset, during
  which commits wait. A command waits behind the scans of ticks that arrived before it, so
  continuous commits can delay it. A tick beyond 15 waiting is dropped. `FRER_TICK` is at
  least 512 cycles (a write of 1 to 511 stores 512), so this needs commits and commands in
  about half the cycles of every tick, far above line rate (by reading).
- The FRER checker forgets the numbers a stream has passed at every configuration write, so it
  does not check the duplicate rule across a write that keeps the history length. Which tick
  carries the first latent test is not specified.
- While a swap is armed, the gate scheduler flags every close for the whole-frame rule, which is
  safe but costs throughput.
- The gate scheduler forces every close time to 0 while all queues of the switch are empty, and
  for 8 cycles after a queue fills when all had been empty for 8 cycles or more, which holds
  back that start. This relies on the gate slice staying clocked for 11 cycles after the last
  queue empties, which the power checker asserts.
- The buffer takes every start offer in the cycle it is made while the port is enabled and not
  aborting (`pgt_start_ready.sby`, k-induction at depth 3), which rests on one assumption about
  the transmit bridge (a cycle with the port disabled raises its abort in the next cycle). The
  2 Tc wait row of `L_max` is kept as an unused allowance.
- Egress selection places a release in whole seconds with the core time of its offer cycle. An
  offer made after `ptp_step` but before the scheduler closes the gates for realignment can
  carry an opening of the old time, which a step of a second or more then places in the wrong
  second (by reading, not tested).
- The holds of the ingress, egress, lookup, FRER and buffer slices (12 to 16 cycles) are not
  derived from their pipelines. The gate slice's wake lead of 12 ns, and the 48 ns past its
  sample from which a new event lets the slice stop without waiting for the wake compare,
  assume that `ptp_time` advances by at most 2 ns a cycle, which holds for the 600 MHz core
  clock, and only the power checker's assertion that no event comes due while the slice sleeps
  tests them.
- The gate slice's figure is closest to its limit when the ports' entry edges lie about 40 ns
  apart, so that the slice sleeps only a few cycles between them (4.600% in `top/idle_sweep` on
  seed 1). Spacings between 20 and 65 ns other than 40 ns were not measured.
- The receive bridge of each enabled port holds one cell in reserve, which after heavy traffic
  can keep an extra bank awake.
- The per-port counters keep their low bits in flops and their high bits in RAM, updated by a
  sweep that must finish (240 cycles) before a low part can carry twice (1,024 cycles). Only a
  bound assertion checks this.
- The stream table issues a lookup at most every other cycle, because each lookup reads two
  sets in consecutive cycles, and a pending table command goes ahead of lookups and holds them
  for 7 to 8 cycles. A write reads its set's word and writes it back, because the RAM has no
  write mask.
- The write arbiter takes at most one word per bridge every 3 cycles, and a word whose bank was
  read in the previous cycle waits one cycle more.
- Aging has the lowest priority in the lookup pipeline. Under lookups in every cycle it falls
  behind, and after more than 1,023 missed periods visits are lost.
- A frame cut by a 0.6 ns receive reset is counted in TRUNCATED only when the next frame of
  the port is received, also 27 beats into the frame, where the core side has the frame in
  progress (`rx_reset_pulse_count`, 6 of 6 cases on seed 1). The tests accept this, because the
  Port receive reset section counts a partial frame left in the FIFO when the next frame starts
  and gives no bound for the count of a frame in progress.
- The simulations have no metastability model, so a faulty clock-domain crossing shows up
  only by review and by the synchronizer constraints in `syn/constraint.sdc`.
- The egress selection counts its projections down, and the stand-still of `Pp`, by core
  cycles of 5/3 ns, while the guard band rules step by `ptp_time` in whole nanoseconds. Over a
  stand-still of a few hundred cycles the two drift apart by up to about 1 ns either way, so a
  projection can also lie below the rule's value by that much. `Pp` stands still only under
  hold, so the drift builds over a hold. A count by the measured advance of `ptp_time` was tried and failed 8 of the 15
  egress guard band proofs, because the fixed ages of the decision pipeline also assume 5 ns
  per 3 cycles, so it is not part of this design.
- In Verilator 5.052 a property that applies `|=>` or `$past` to a wire or variable declared
  inside a generate loop shares that state between the loop's instances, so the bound
  checkers index port vectors directly there or register the value for a one-cycle property.
- A preemptable start that leaves a gap before it (`Wp` above `Pp`) raises `Rp` by the gap,
  and so raises `Rg` of every earlier frame still pending, as the Guard bands rule gives. An
  express frame can then wait longer than the wire needs. No test measures this.
- Over a preemptable frame that is still projected with hold low, each express start adds its
  wire time and `Nc` to `Pp` while only its wire time counts down, so `Pp` gains `Nc` per
  express frame. An express start adds nothing once `Pp` is in the upper half of its range
  (35.8 ms), where `Pp` would lie below the rule's value. This needs an unbroken run of about
  186,000 express frames at 1G (1.86 million at 10G) over one projected preemptable frame (by
  reading).
- The selector holds `Pp` still for up to 4 core cycles past the fall of hold at the client
  while starts are in flight, and offers no start from the cycle before that fall until the
  stand ends (about 13 cycles while frames are projected). At the fall, `Pp = Ex + Rp` counts an
  express frame twice where it started before hold rose and is still ahead, as the rule gives.
- The selector takes hold as raised at the client where the forecast `gsc_until_hold` reaches 0
  while `gsc_hold` is high, or once `gsc_hold` has been high for the scheduler's lead of 9 (10G)
  or 11 (1G) cycles. Into a silent run the scheduler gives no forecast, so there the selector
  holds `Pp` still from the rise of `gsc_hold`, up to 16 ns (10G) or 19 ns (1G) early, and the
  egress checker takes the latest rise the lead allows. `Pp` can then lie above the rule's
  value by that much, which delays a preemptable frame but never breaks a guard band. No test
  measures the delay, and the offer check does not run after such a rise (by reading).
- In `swap_near_entry_xg`, `gsc_until_hold` at port 0 lags the schedule by about 8 ns across an
  entry change during the lead of a hold (14 ns when `gsc_hold` rises, 4 ns when the rise it
  forecast has passed), so it lies above the exact time to the rise, where the interface lets
  `Uh` only fall short. The selector's count of the lead covers the stand of `Pp`, but the
  cause in the scheduler was not found, and a `Uh` that lags also loosens the guard band test
  `min(Uc, Uh)` by that much.
- Each 10G receive FIFO is kept as two halves of 68 bits, so each 10G port uses four
  register files of 32 x 46 bits for it where one FIFO of 136 bits would use three.
- The egress guard band proof shows `gsc_hold` up to 16 ns before hold rises and stands its
  own `Pp` from the rise that `gsc_until_hold` forecasts, as the selector does. It does not
  follow the 10 or 12 cycles by which the selector keeps hold raised after `gsc_hold` falls.
  Only the egress checker in simulation checks the rules with the client's hold after the fall.
- The client-side check of the start order (a preemptable frame presented no earlier than one
  port cycle after the first beats of the express frames started before it) pairs starts and
  first beats in order from an idle port, and an aborted frame breaks the pairing. It therefore
  runs only in `guard_hold_resume`, `guard_hold_resume_xg`, `guard_hold_load_xg`,
  `guard_express_order`, `preempt_burst` and `guard_join`. The transmit bridge checker's
  `a_preempt_behind_express` checks the order in every test. An express and a preemptable start
  in the same core cycle have no order, which the specification leaves open.
- The guard model lets hold fall up to `G` before the schedule's fall in its burst replay,
  because the specification does not say how early the scheduler evaluates hold. The idle bound
  of `guard_hold_resume` and `guard_hold_resume_xg` (`L_max + min(D, Np) + G` of the head frame,
  plus the 1 ns by which `Uh` may fall short) assumes the relaxed rule, and the idle time is
  measured against the schedule's hold.
- `realign_after_commit_0` and `_1` poll CTRL, which is looser than the realignment bound by
  one poll of about 3 cycles, so only the gate checker's `a_realign_bound` holds the bound
  exactly. The checker takes a commit as running while `gsc_commit_pending` is high, which also
  stays high a few cycles after a swap is armed. A commit that ends and becomes pending again
  before realignment would be counted from its first end (not seen in any test).
- With an `arm_event` in the cycle that grants the fetch of the next set, the gate engine keeps
  that fetch. In a directed run of the engine alone, with the reader's grants held back for 60
  cycles, the engine then stepped into the old list's next entry when the entry cut by the swap
  ended before entry 0 of the new list arrived. Whether the reader's grant latency in the switch
  allows this was not checked (found while analysing mutant M47).
- Synthesis merges the access registers of the six gate list slices of equal width, so one set
  of address registers drives 48 macros.
- A joined guard limit is never a real close at a 1G port with an express class: a pending
  frame's limit makes the older limits of the same close redundant, so at most seven real
  closes can be kept there, and a join falls on a saturated limit. `top/guard_join` makes 33
  joins, all on saturated limits, so the joined test is not seen binding an express frame. No
  join was made at 10G (16 limits).
- The time followers' step latency is close to its bound. With a step made while a timer post
  is in flight, the TX bench (1G only) sees the stepped time loaded 54.2 ns after the strobe,
  against 54.7 ns (6 port cycles plus 4 core cycles). No test makes two steps closer than one
  handshake round trip, and at 10G only the top-level tests cover a step during a post.
- Stamps read 0 from the fall of `port_clk_en`, which relies on the bit falling only once the
  port has finished its frames. This was not checked.
- Eleven rows of the mutant table are settled by proofs that `make mutants` runs, and five of
  them rest on a rule of the rest of the switch. M10 assumes that queue cells and frame cells
  never exceed 1,024, M18 that `ptp_time` nanoseconds stay below 10^9, M51 that the read engine
  sends no word of a path between the last word of a frame and the next header, and M07 and M08
  that no queue head is longer than 1,524 bytes. The proof of M33 ends at the outputs of
  power control, and that the scheduler's wake outputs reach only the wake comparator and power
  control was read from the top level, not checked by a tool.
- The read engine has no guard of its own for a queue head of 2,017 to 2,031 bytes, whose word
  count would wrap to 0 so that the engine follows a next cell that was never loaded. Only the
  discard of frames over 1,524 bytes at ingress prevents it (found while proving M07 and M08).
- The switched form of mutant M46 was not checked against its plain mutant, because the check
  ran out of a 10 GiB limit. The plain mutant was run on its own and fails the same test at the
  same cycle.
- The top-level tests of long gate times (`far_close`, `far_base`, `far_lpi_commit`) check
  that nothing happens early within windows of 30 to 60 µs and that events come on time after
  a step, so a fault that shows only between those points is missed. The distances are one top
  bit plus a small remainder (2^23 to 2^40 ns), picked without the field widths of the design.
  The schedule model ignores `BASE_SEC_HI`, so no base time beyond 2^32 s is tested, and the
  client monitors keep PTP time below about 2^41 ns.
- The gate model has no realignment state and does not follow CTRL bits 1 and 3, so the
  expectations of `realign_stop_start` and `realign_stop_commit` for them come from the
  specification alone. Those tests give `hold` and `lpi_req` 100 ns to fall after a stop, an
  allowance of the bench.
- Yosys's `read_slang` turns `case` tables into ROMs, whose contents an induction proof takes
  as free state. The proofs of M47 and M58 read with `--no-proc` and `proc -norom` to avoid it.
  Whether the other proofs that hold the gate time adder or difference units are affected was
  not checked.
