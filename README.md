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

RESULTS_TABLE

## Known issues

One list for failing tests, missed targets, features not yet built and weaknesses found by
tests, models or reading. `make test` does not fail on a test named here, and it notes a
listed test that passes.

KNOWN_ISSUES
