#!/usr/bin/env python3
# Layout runs with the stock flow

import argparse
import json
import os
import re
import subprocess
import sys
import time
from pathlib import Path

FLOW_KEYS = {
    "cells": "finish__design__instance__count__stdcell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "drc": "detailedroute__route__drc_errors",
}


def parse_args():
    parser = argparse.ArgumentParser(description="Place and route units with OpenROAD-flow-scripts")
    parser.add_argument("--out", default="build/pnr")
    parser.add_argument("--builds", default="small")
    parser.add_argument("--units", default="control", help="units, submodules or blocks of syn/blocks")
    parser.add_argument("--rtl-overlay", default="", help="only write an RTL folder with syn/blocks added, "
                        "for make synth SYNTH_RTL=")
    return parser.parse_args()


def write_overlay(folder):
    # Link every entry of rtl/ and the block wrappers, so that make synth reads both
    folder.mkdir(parents=True, exist_ok=True)
    for source in [*sorted(Path("rtl").iterdir()), Path("syn/blocks")]:
        link = folder / source.name
        if link.is_symlink() or link.exists():
            link.unlink()
        link.symlink_to(os.path.relpath(source.resolve(), folder.resolve()))
    print(f"pnr: RTL overlay in {folder}")


def flow(work, build, unit, target, log):
    command = ["make", "-f", f"{os.environ['FLOW_HOME']}/Makefile",
               f"DESIGN_CONFIG={Path('syn/config.mk').resolve()}", f"THR_UNIT={unit}",
               f"THR_BUILD={build}", "WORK_HOME=.", *target]
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=work, stdout=handle, stderr=subprocess.STDOUT).returncode


def read_metrics(work, nickname):
    # Gather every stage's metrics, later stages overriding earlier ones
    metrics = {}
    for path in sorted((work / f"logs/asap7/{nickname}/base").glob("*.json")):
        metrics.update(json.loads(path.read_text()))
    return metrics


def run_one(out, build, unit):
    nickname = f"thr_{build}_{unit}"
    work = out / f"{build}-{unit}"
    work.mkdir(parents=True, exist_ok=True)
    start = time.time()

    # Stop before placement when a macro input hangs on an input port, because its hold
    # against the macros' clock latency cannot be repaired within the buffer limit
    print(f"pnr: {build} {unit} synthesis", flush=True)
    if flow(work, build, unit, ["synth"], work / "synth.log") != 0:
        return {"error": f"synthesis failed, see {work / 'synth.log'}"}
    netlist = work / f"results/asap7/{nickname}/base/1_2_yosys.v"
    print(f"pnr: {build} {unit} macro inputs and port paths", flush=True)
    paths = work / "port_paths.txt"
    with open(work / "macro_inputs.log", "w") as handle:
        check = subprocess.run([sys.executable, str(Path("syn/macro_inputs.py").resolve()), str(netlist),
                                "--top", f"thr_{unit}", "--ports", str(paths.resolve())],
                               stdout=handle, stderr=subprocess.STDOUT)

    # Hand the combinational port paths to integration, whatever the macro inputs show
    text = (work / "macro_inputs.log").read_text()
    through = re.search(r"^macro_inputs: in-to-out (\d+) outputs \((\d+) bits\)", text, re.M)
    unregistered = re.search(r"^macro_inputs: not driven by a register (\d+) outputs \((\d+) bits\)", text, re.M)
    if not through or not unregistered:
        return {"error": f"port paths missing, see {work / 'macro_inputs.log'}"}
    print(f"pnr: {build} {unit} in-to-out outputs {through.group(1)} ({through.group(2)} bits), "
          f"outputs not driven by a register {unregistered.group(1)} ({unregistered.group(2)} bits), "
          f"listed in {paths}", flush=True)
    if check.returncode != 0:
        return {"error": f"macro inputs fed from input ports, see {work / 'macro_inputs.log'}"}

    print(f"pnr: {build} {unit} flow", flush=True)
    if flow(work, build, unit, [], work / "flow.log") != 0:
        return {"error": f"flow failed, see {work / 'flow.log'}"}
    seconds = time.time() - start

    # Time the routed design at both corners
    print(f"pnr: {build} {unit} timing", flush=True)
    script = Path("syn/pnr_sta.tcl").resolve()
    if flow(work, build, unit, ["run", f"RUN_SCRIPT={script}"], work / "sta.log") != 0:
        return {"error": f"timing failed, see {work / 'sta.log'}"}
    text = (work / "sta.log").read_text()
    corners = {corner: (float(setup), float(hold)) for corner, setup, hold in
               re.findall(r"^pnr: corner (\w+) setup (\S+) hold (\S+)$", text, re.M)}
    if set(corners) != {"WC", "BC"}:
        return {"error": f"corners {sorted(corners)} in {work / 'sta.log'}, expected BC and WC"}

    metrics = read_metrics(work, nickname)
    missing = [key for key in FLOW_KEYS.values() if key not in metrics]
    if missing:
        return {"error": f"metrics missing: {', '.join(missing)}"}
    result = {name: metrics[key] for name, key in FLOW_KEYS.items()}
    unrouted = re.search(r"^pnr: unrouted (\d+)$", text, re.M)
    if not unrouted:
        return {"error": f"unrouted net count missing in {work / 'sta.log'}"}
    result["unrouted"] = int(unrouted.group(1))

    # Port sink latencies and the references carried from clock tree synthesis
    sinks = re.search(r"^pnr: port sinks WC (\S+) ps BC (\S+) ps$", text, re.M)
    references = re.search(r"^pnr: port references missing (\d+) moved (\d+)$", text, re.M)
    if not sinks or not references:
        return {"error": f"port sink latencies missing in {work / 'sta.log'}"}
    result["sinks"] = {"WC": sinks.group(1), "BC": sinks.group(2)}
    result["missing"] = int(references.group(1))
    result.update(corners=corners, seconds=seconds)
    return result


def verdict(result):
    if "error" in result:
        return f"failed: {result['error']}"
    problems = []
    if result["unrouted"]:
        problems.append(f"{result['unrouted']} open nets")
    if result["drc"]:
        problems.append(f"{result['drc']} DRC violations")
    if result["missing"]:
        problems.append(f"{result['missing']} port delays without a reference pin")
    for corner, (setup, hold) in sorted(result["corners"].items()):
        if setup < 0:
            problems.append(f"setup {setup} ps at {corner}")
        if hold < 0:
            problems.append(f"hold {hold} ps at {corner}")
    return "failed: " + ", ".join(problems) if problems else "pass"


def main():
    args = parse_args()
    if args.rtl_overlay:
        write_overlay(Path(args.rtl_overlay))
        return
    out = Path(args.out)
    rows = []
    for build in args.builds.split():
        for unit in args.units.split():
            result = run_one(out, build, unit)
            outcome = verdict(result)
            print(f"pnr: {build} {unit} {outcome}", flush=True)
            if "error" in result:
                rows.append(f"| {build} | {unit} | | | | | | | | | | | {outcome} |")
                continue
            wc, bc = result["corners"]["WC"], result["corners"]["BC"]
            rows.append(f"| {build} | {unit} | {result['cells']} | {result['area']:.0f} | {result['macros']} | "
                        f"{wc[0]:.1f} | {wc[1]:.1f} | {bc[0]:.1f} | {bc[1]:.1f} | "
                        f"{result['sinks']['WC']} | {result['sinks']['BC']} | "
                        f"{result['seconds'] / 60:.0f} | {outcome} |")
    header = ["| Build | Unit | Cells | Area (um2) | Macros | WC setup (ps) | WC hold (ps) | BC setup (ps) "
              "| BC hold (ps) | WC port sinks (ps) | BC port sinks (ps) | Minutes | Result |",
              "| --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |"]
    summary = "\n".join(header + rows) + "\n"
    (out / "summary.md").write_text(summary)
    print(summary, end="")
    failed = sum("failed" in row for row in rows)
    print(f"pnr: {len(rows) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
