#!/usr/bin/env python3
"""Unit netlists from unknown state through reset"""

import argparse
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 16
CHECK_CYCLES = 64

# Outputs that must be known after reset. The rest are data, which a flop without reset
# may leave unknown.
CONTROL = re.compile(r"valid|ready|resp$|_ack$|_ok$|_en$|error|_hit$|_miss$|_return$|^o_gen$")


def parse_args():
    parser = argparse.ArgumentParser(description="Check the control outputs of unit netlists after reset")
    parser.add_argument("--netlists", required=True, help="folder with thr_<unit>/netlist.v")
    parser.add_argument("--units", required=True)
    parser.add_argument("--cells", required=True, help="standard-cell models")
    parser.add_argument("--macros", required=True, help="macro models")
    parser.add_argument("--out", required=True)
    return parser.parse_args()


def read_ports(netlist, module):
    text = netlist.read_text()
    start = re.search(rf"^module {module}\(", text, re.M)
    if not start:
        raise ValueError(f"module {module} missing from {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    ports = []
    for direction, msb, lsb, name in re.findall(
            r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+);", body, re.M):
        width = int(msb) - int(lsb) + 1 if msb else 1
        ports.append((direction, name, width))
    if not ports:
        raise ValueError(f"no ports found in {netlist}")
    return ports


def input_value(name, inputs):
    if "ready" in name:
        return "1"
    if "valid" in name:
        return "0"

    # Payload of a channel whose valid input is low, such as i_header of i_header_valid
    for valid in inputs:
        stem = re.sub(r"_?valid$", "", valid)
        if valid != name and "valid" in valid and name.startswith(stem):
            return "x"
    return "0"


def write_bench(path, module, ports):
    inputs = [name for direction, name, _ in ports if direction == "input"]
    control = [(name, width) for direction, name, width in ports
               if direction == "output" and CONTROL.search(name)]
    data = [(name, width) for direction, name, width in ports
            if direction == "output" and not CONTROL.search(name)]
    lines = ["`timescale 1ns/10ps", "module thr_gate_reset_tb;", "",
             "  reg i_clk = 1'b0;", "  reg i_rst_n = 1'b0;", "  integer unknown = 0;", "  integer high = 0;",
             "  integer unknown_bits;", f"  reg [{len(control) - 1}:0] reported = 0;", ""]
    drives = {}
    for direction, name, width in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        if direction == "output":
            lines.append(f"  wire {vector}{name};")
        elif name not in ("i_clk", "i_rst_n"):
            drives[name] = input_value(name, inputs)
            lines.append(f"  wire {vector}{name} = {{{width}{{1'b{drives[name]}}}}};")
    connections = ",\n".join(f"      .{name}({name})" for _, name, _ in ports)
    lines += ["", f"  {module} u_dut (", connections, "  );", "", "  always #1 i_clk = ~i_clk;", ""]

    # Report each control output once, the first time it is unknown. Cycle 0 is the last
    # one in reset.
    lines.append("  task check_control(input integer cycle);")
    lines.append("    begin")
    for index, (name, _) in enumerate(control):
        lines += [f"      if ((^{name}) === 1'bx && !reported[{index}]) begin",
                  f"        reported[{index}] = 1'b1;",
                  "        unknown = unknown + 1;",
                  f"        $display(\"check-reset: {module} {name} unknown (%b) at cycle %0d\", {name}, cycle);",
                  "      end"]
    lines += ["    end", "  endtask", ""]

    # Valid and ready outputs must be low in reset, as at the top-level ports
    lines.append("  task check_low_in_reset;")
    lines.append("    begin")
    for name, _ in control:
        if "valid" in name or "ready" in name:
            lines += [f"      if ({name} === 1'b1) begin",
                      "        high = high + 1;",
                      f"        $display(\"check-reset: {module} {name} high in reset\");",
                      "      end"]
    lines += ["    end", "  endtask", ""]

    # Hold reset with idle inputs, release it and keep checking. Without reset, the same
    # run shows that the flops and macros start unknown.
    lines += ["  initial begin",
              "    if ($test$plusargs(\"no_reset\")) i_rst_n = 1'b1;",
              f"    repeat ({RESET_CYCLES}) @(posedge i_clk);",
              "    @(negedge i_clk);",
              "    check_control(0);",
              "    if (!i_rst_n) check_low_in_reset;",
              "    i_rst_n = 1'b1;",
              f"    repeat ({CHECK_CYCLES}) begin",
              "      @(negedge i_clk);",
              f"      check_control($time / 2 - {RESET_CYCLES});",
              "    end",
              "    unknown_bits = 0;"]
    for name, width in data:
        if width == 1:
            lines.append(f"    if ({name} !== 1'b0 && {name} !== 1'b1) unknown_bits = unknown_bits + 1;")
            continue
        lines += [f"    for (int i = 0; i < {width}; i++) begin",
                  f"      if ({name}[i] !== 1'b0 && {name}[i] !== 1'b1) unknown_bits = unknown_bits + 1;",
                  "    end"]
    data_bits = sum(width for _, width in data)
    lines += [f"    $display(\"check-reset: {module} %0d of {data_bits} data output bits unknown, allowed\","
              " unknown_bits);",
              f"    $display(\"check-reset: {module} done, %0d of {len(control)} control outputs unknown,"
              " %0d high in reset\", unknown, high);",
              "    $finish;", "  end", "", "endmodule", ""]
    path.write_text("\n".join(lines))
    return drives, control


def run_unit(unit, args, out):
    module = f"thr_{unit}"
    netlist = Path(args.netlists) / module / "netlist.v"
    job = out / unit
    job.mkdir(parents=True, exist_ok=True)
    if not netlist.is_file():
        return f"no netlist at {netlist}"
    try:
        ports = read_ports(netlist, module)
    except ValueError as fault:
        return str(fault)
    if not any(direction == "output" and CONTROL.search(name) for direction, name, _ in ports):
        return f"no control outputs found in {netlist}"
    drives, control = write_bench(job / "tb.v", module, ports)
    idle = ", ".join(f"{name}={value}" for name, value in drives.items())
    print(f"check-reset: {unit} inputs {idle}", flush=True)
    print(f"check-reset: {unit} control outputs {' '.join(name for name, _ in control)}", flush=True)

    # Compile the bench, the netlist, the macro models and the cells
    sources = [str(job / "tb.v"), str(netlist), *args.macros.split(), *args.cells.split()]
    with open(job / "compile.log", "w") as log:
        compiled = subprocess.run(["iverilog", "-g2012", "-o", str(job / "tb.vvp"), *sources],
                                  stdout=log, stderr=subprocess.STDOUT)
    if compiled.returncode:
        return f"iverilog failed, see {job / 'compile.log'}"
    # Run once without reset, which must leave control outputs unknown, then with it
    print(f"check-reset: {unit} simulating without reset", flush=True)
    result = simulate(job, "no_reset", ["+no_reset"])
    if result is None:
        return f"simulation did not finish, see {job / 'no_reset.log'}"
    unknown, _ = result
    if unknown == 0:
        return "every control output is known without reset, so the bench cannot see unknown state"
    print(f"check-reset: {unit} {unknown} control outputs unknown without reset, as they must be", flush=True)
    print(f"check-reset: {unit} simulating with reset", flush=True)
    result = simulate(job, "run", [], show=True)
    if result is None:
        return f"simulation did not finish, see {job / 'run.log'}"
    unknown, high = result
    faults = [f"{unknown} control outputs unknown" if unknown else "",
              f"{high} valid or ready outputs high in reset" if high else ""]
    return ", ".join(fault for fault in faults if fault) or None


def simulate(job, name, plusargs, show=False):
    with open(job / f"{name}.log", "w") as log:
        subprocess.run(["vvp", "-n", str(job / "tb.vvp"), *plusargs], stdout=log, stderr=subprocess.STDOUT)
    report = [line for line in (job / f"{name}.log").read_text().splitlines()
              if line.startswith("check-reset:")]
    if show:
        for line in report:
            print(line, flush=True)
    done = [re.search(r"done, (\d+) of \d+ control outputs unknown, (\d+) high", line) for line in report]
    done = [match for match in done if match]
    return (int(done[0].group(1)), int(done[0].group(2))) if done else None


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    failed = []
    for unit in args.units.split():
        error = run_unit(unit, args, out)
        print(f"check-reset: {unit} {'FAIL ' + error if error else 'passed'}", flush=True)
        if error:
            failed.append(unit)
    print(f"check-reset: {len(args.units.split()) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
