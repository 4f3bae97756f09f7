#!/usr/bin/env python3
"""Reset check of a gate-level netlist in Icarus."""

import argparse
import os
import re
import subprocess
import sys

PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")
CORE_PERIOD = 1.667
PORT_PERIOD = {64: 6.4, 8: 8.0}


def read_ports(netlist, top):
    ports = []
    inside = False
    with open(netlist) as text:
        for line in text:
            if re.match(rf"\s*module\s+{top}\s*\(", line):
                inside = True
            elif inside and line.strip().startswith("endmodule"):
                break
            elif inside:
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = int(msb) - int(lsb) + 1 if msb is not None else 1
                    ports.append((direction, name, width))
    return ports


def is_clock(name):
    return name == "clk" or name.endswith("_clk")


def is_reset(name):
    return name == "rst_n" or name.endswith("_rst_n")


def clock_period(name, ports):
    """Give a client clock its port rate, and every other clock the core rate."""
    widths = {port: width for _, port, width in ports}
    for clock, data in (("rx_clk", "rx_data"), ("tx_clk", "tx_e_data")):
        if name == clock:
            return PORT_PERIOD.get(widths.get(data), CORE_PERIOD)
    return CORE_PERIOD


def write_bench(path, top, ports, cycles):
    inputs = [(name, width) for direction, name, width in ports if direction == "input"]
    outputs = [(name, width) for direction, name, width in ports if direction == "output"]
    clocks = [name for name, _ in inputs if is_clock(name)]
    resets = [name for name, _ in inputs if is_reset(name)]
    if "clk" not in clocks:
        raise SystemExit(f"netlist: {top} has no clk port")

    lines = ["`timescale 1ns / 1ps", "", "module netlist_tb;", ""]
    for name, width in inputs + outputs:
        kind = "reg" if (name, width) in inputs else "wire"
        lines.append(f"  {kind} [{width - 1}:0] {name};")
    lines.append("  integer unknown;")
    lines.append("")

    # Run every clock at its rate
    for name in clocks:
        half = clock_period(name, ports) / 2
        lines.append(f"  initial {name} = 1'b0;")
        lines.append(f"  always #{half:.4f} {name} = ~{name};")
    lines.append("")

    connections = ",\n".join(f"      .{name}({name})" for name, _ in inputs + outputs)
    lines.append(f"  {top} u_dut (\n{connections}\n  );")
    lines.append("")

    # Hold every input at 0 with the resets asserted, then release them
    lines.append("  initial begin")
    for name, width in inputs:
        if name not in clocks:
            lines.append(f"    {name} = {width}'d0;")
    lines.append(f"    repeat (20) @(posedge clk);")
    for name in resets:
        lines.append(f"    {name} = 1'b1;")
    lines.append(f'    $display("netlist: reset released at %0t ps", $time);')
    lines.append(f"    repeat ({cycles}) @(posedge clk);")
    lines.append("    #0.1;")
    lines.append("    unknown = 0;")
    for name, width in outputs:
        lines.append(f"    if (^{name} === 1'bx) begin")
        lines.append(f'      $display("netlist: unknown output {name} = %b", {name});')
        lines.append("      unknown = unknown + 1;")
        lines.append("    end")
    lines.append(
        f'    $display("netlist: %0d of {len(outputs)} outputs unknown {cycles} cycles '
        f'after reset", unknown);'
    )
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    with open(path, "w") as bench:
        bench.write("\n".join(lines) + "\n")


# Data outputs that may stay unknown after reset, each qualified by a valid or
# done output that the check requires to be known
DATA_OUTPUTS = {
    "pgt_frer": ["out_data", "frer_rsp_cfg", "frer_rsp_state", "frer_rsp_count"],
}


def check(netlist, top, build, cells, cycles):
    ports = read_ports(netlist, top)
    if not ports:
        print(f"netlist: FAILED, no ports of {top} in {netlist}")
        return False
    os.makedirs(build, exist_ok=True)
    bench = os.path.join(build, "netlist_tb.v")
    binary = os.path.join(build, "netlist_tb.vvp")
    write_bench(bench, top, ports, cycles)

    # Build and run
    print(f"netlist: compiling {netlist} with Icarus")
    command = ["iverilog", "-g2012", "-o", binary, "-s", "netlist_tb", bench, netlist] + cells
    build_run = subprocess.run(command, capture_output=True, text=True)
    if build_run.returncode != 0:
        print(build_run.stdout + build_run.stderr)
        print("netlist: FAILED to compile")
        return False
    print(f"netlist: running {top} from unknown state, {cycles} core cycles after reset")
    run = subprocess.run(["vvp", "-n", binary], capture_output=True, text=True)
    print(run.stdout, end="")
    if run.returncode != 0:
        print(run.stderr)
        print("netlist: FAILED, simulation ended with an error")
        return False

    # Allow only the listed data outputs to be unknown
    unknown = re.findall(r"^netlist: unknown output (\w+) =", run.stdout, re.M)
    summary = re.search(r"^netlist: (\d+) of (\d+) outputs unknown", run.stdout, re.M)
    if summary is None:
        print("netlist: FAILED, no summary from the simulation")
        return False
    control = [name for name in unknown if name not in DATA_OUTPUTS.get(top, [])]
    if control:
        print(f"netlist: FAILED, control outputs unknown after reset: {' '.join(control)}")
        return False
    print(f"netlist: {top} passed, every control output known after reset")
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="unit folders of make pnr")
    parser.add_argument("--cells", nargs="+", required=True, help="cell and macro models")
    parser.add_argument("--cycles", type=int, default=200)
    options = parser.parse_args()

    # Check the synthesized and the routed netlist of every unit
    failed = 0
    total = 0
    for unit in options.units:
        results = os.path.join(unit, "work", "results", "asap7")
        tops = os.listdir(results) if os.path.isdir(results) else []
        if len(tops) != 1:
            print(f"netlist: FAILED, no single design in {results}")
            failed += 1
            continue
        top = tops[0]
        for stage, name in (("synth", "1_2_yosys.v"), ("routed", "6_final.v")):
            total += 1
            netlist = os.path.join(results, top, "base", name)
            build = os.path.join(unit, "netlist", stage)
            if not os.path.isfile(netlist):
                print(f"netlist: FAILED, no {stage} netlist {netlist}")
                failed += 1
            elif not check(netlist, top, build, options.cells, options.cycles):
                failed += 1
    print(f"netlist: summary: {total - failed} of {total} netlists passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
