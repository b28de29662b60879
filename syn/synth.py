#!/usr/bin/env python3
# Synthesis and timing runs

import argparse
import concurrent.futures
import gzip
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

UNITS = ["parser", "classifier", "flow", "matcher", "verifier", "correlator", "egress", "control"]
CELL_LIBS = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]
GROUPS = ["in2reg", "reg2out", "reg2reg", "in2out"]


def parse_args():
    parser = argparse.ArgumentParser(description="Synthesize units and builds for ASAP7 and time them")
    parser.add_argument("--rtl", default="rtl", help="RTL folder to read")
    parser.add_argument("--out", default="build/synth", help="output folder")
    parser.add_argument("--builds", default="large small")
    parser.add_argument("--units", default=" ".join(UNITS))
    parser.add_argument("--whole", default="", help="builds also run with thr_top as the top")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=5400, help="seconds per tool run")
    parser.add_argument("--abc-fast", default="", help="build:unit pairs mapped with the shorter ABC script")
    return parser.parse_args()


def write_filelist(rtl, build, path):
    unit_dirs = sorted(d for d in rtl.iterdir() if d.is_dir() and d.name != "prim")
    packages = [f for d in unit_dirs for f in sorted(d.glob("*_pkg.sv"))]
    prims = sorted((rtl / "prim").glob("*.sv"))
    units = [f for d in unit_dirs for f in sorted(d.glob("*.sv")) if not f.name.endswith("_pkg.sv")]
    lines = ["+define+THR_SMALL"] if build == "small" else []
    lines.append(f"+incdir+{rtl}")
    lines += [str(f) for f in [rtl / "thr_pkg.sv", *packages, *prims, *units, rtl / "thr_top.sv"]]
    path.write_text("\n".join(lines) + "\n")


def unpack_libs(out):
    platform = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    lib_dir = out / "lib"
    lib_dir.mkdir(parents=True, exist_ok=True)
    cells = []
    for kind in CELL_LIBS:
        source = next(platform.glob(f"asap7sc7p5t_{kind}_RVT_SS_nldm_*.lib*"))
        target = lib_dir / source.name.removesuffix(".gz")
        if not target.exists():
            opener = gzip.open if source.suffix == ".gz" else open
            with opener(source, "rb") as src, open(target, "wb") as dst:
                shutil.copyfileobj(src, dst)
        cells.append(str(target))
    macros = [str(platform / f"{model.stem}.lib") for model in sorted(Path("syn/macros").glob("*.sv"))]
    return cells, macros


def read_lef(name):
    lef = Path(os.environ["FLOW_HOME"]) / f"platforms/asap7/lef/{name}.lef"
    text = lef.read_text()
    size = re.search(r"^\s*SIZE ([\d.]+) BY ([\d.]+) ;", text, re.M)
    width = len(re.findall(r"^\s*PIN (?:rd_out|rdata_out)\[\d+\]$", text, re.M))
    address = len(re.findall(r"^\s*PIN (?:addr_in|raddr_in)\[\d+\]$", text, re.M))
    if not size or not width or not address:
        raise ValueError(f"size or pins missing in {lef}")
    return float(size.group(1)) * float(size.group(2)), width << address


def macro_totals(macros):
    area = bits = 0
    for name, count in macros.items():
        macro_area, macro_bits = read_lef(name)
        area += count * macro_area
        bits += count * macro_bits
    return area, bits


def run_tool(command, env, log, timeout):
    try:
        with open(log, "w") as handle:
            result = subprocess.run(command, env=env, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout)
        return None if result.returncode == 0 else f"exit code {result.returncode}"
    except subprocess.TimeoutExpired:
        return f"time-out after {timeout} s"


def parse_stat(log):
    text = log.read_text()
    start = text.rfind("Printing statistics")
    if start < 0:
        raise ValueError("statistics missing")
    stat = text[start:]
    cells = re.search(r"^\s+(\d+)(?:\s+\S+)?\s+cells$", stat, re.M)
    if not cells:
        raise ValueError("cell count missing")
    macros = {}
    for count, name in re.findall(r"^\s+(\d+)\s+\S*\s*(fake\w+)$", stat, re.M):
        macros[name] = int(count)
    return int(cells.group(1)), macros


def parse_path(block):
    start = re.search(r"^Startpoint: (\S+)", block, re.M)
    end = re.search(r"^Endpoint: (\S+)", block, re.M)
    group = re.search(r"^Path Group: (\S+)", block, re.M)
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)", block, re.M)
    if not (start and end and group and slack):
        raise ValueError("path report incomplete")
    arrival = block.split("data arrival time")[0]
    data = arrival.split("clock network delay")[-1]
    stages = re.findall(r"^\s*[\d.-]+\s+[\d.-]+\s+[\^v]\s+(\S+)/\S+ \(\S+\)$", data, re.M)
    depth = len([instance for instance in stages if instance not in (start.group(1), end.group(1))])
    return {"group": group.group(1), "start": start.group(1), "end": end.group(1),
            "slack": float(slack.group(1)), "depth": depth}


def parse_setup(report):
    text = report.read_text()
    if "No paths found" in text and "Startpoint" not in text:
        return []
    blocks = [b for b in re.split(r"(?=^Startpoint: )", text, flags=re.M) if b.startswith("Startpoint")]
    if not blocks:
        raise ValueError("no paths in setup report")
    return [parse_path(b) for b in blocks]


def parse_summary(report):
    text = report.read_text()
    worst = re.findall(r"^worst slack (max|min) (\S+)$", text, re.M)
    tns = re.search(r"^tns (?:max )?(\S+)$", text, re.M)
    values = dict(worst)
    if "max" not in values or "min" not in values or not tns:
        raise ValueError("summary incomplete")
    return float(values["max"]), float(values["min"]), float(tns.group(1))


def read_expected(path):
    expected = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                build, top, floor, _reason = line.split("\t", 3)
                expected[(build, top)] = float(floor)
    return expected


def run_job(build, top, args, out, cells, macros):
    job = out / build / top
    job.mkdir(parents=True, exist_ok=True)
    for name in ["netlist.v", "setup.rpt", "hold.rpt", "summary.rpt"]:
        (job / name).unlink(missing_ok=True)
    env = dict(os.environ, TMPDIR="/tmp", THR_TOP=top, THR_OUT=str(job),
               THR_FILELIST=str(out / f"{build}.f"), THR_CELL_LIBS=" ".join(cells),
               THR_MACRO_LIBS=" ".join(macros))
    if f"{build}:{top.removeprefix('thr_')}" in args.abc_fast.split():
        env["THR_ABC_FAST"] = "1"
    print(f"synth: {build} {top} yosys", flush=True)
    error = run_tool(["yosys", "-q", "-l", str(job / "yosys.log"), "-c", "syn/synth.tcl"], env,
                     job / "yosys.out", args.timeout)
    if error:
        return {"error": f"yosys {error}, see {job / 'yosys.log'}"}
    print(f"synth: {build} {top} sta", flush=True)
    error = run_tool(["sta", "-no_init", "-no_splash", "-exit", "syn/sta.tcl"], env, job / "sta.log",
                     args.timeout)
    if error:
        return {"error": f"sta {error}, see {job / 'sta.log'}"}
    sta_log = (job / "sta.log").read_text()
    if re.search(r"^(Error|\[ERROR)|not found|undefined", sta_log, re.M):
        return {"error": f"sta reported an error, see {job / 'sta.log'}"}
    try:
        cell_count, macro_counts = parse_stat(job / "yosys.log")
        paths = parse_setup(job / "setup.rpt")
        setup, hold, tns = parse_summary(job / "summary.rpt")
        macro_area, macro_bits = macro_totals(macro_counts)
    except (OSError, ValueError) as fault:
        return {"error": f"{fault} in {job}"}
    worst = min(paths, key=lambda path: path["slack"]) if paths else None
    return {"cells": cell_count, "macros": macro_counts, "macro_area": macro_area,
            "macro_bits": macro_bits, "setup": setup, "hold": hold, "tns": tns,
            "paths": paths, "worst": worst}


def verdict(result, expected):
    if "error" in result:
        return False, result["error"]
    if expected is None:
        return result["setup"] >= 0, "negative slack" if result["setup"] < 0 else "met"
    if result["setup"] >= 0:
        return False, "listed as failing but met, remove it from syn/expected_slack.tsv"
    if result["setup"] < expected:
        return False, f"slack below the listed {expected:.0f} ps"
    return True, "expected negative slack"


def main():
    args = parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rtl = Path(args.rtl)
    cells, macros = unpack_libs(out)
    expected = read_expected(Path("syn/expected_slack.tsv"))

    jobs = []
    for build in args.builds.split():
        write_filelist(rtl, build, out / f"{build}.f")
        jobs += [(build, f"thr_{unit}") for unit in args.units.split()]
        if build in args.whole.split():
            jobs.append((build, "thr_top"))

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Start the large matcher first, and leave the other heavy tops for last
        heaviest_first = sorted(jobs, key=lambda job: (job[1] == "thr_top",
                                                       job[1] == "thr_matcher" and job[0] != "large",
                                                       job[1] != "thr_matcher"))
        futures = {pool.submit(run_job, build, top, args, out, cells, macros): (build, top)
                   for build, top in heaviest_first}
        for future in concurrent.futures.as_completed(futures):
            build, top = futures[future]
            results[(build, top)] = future.result()
            print(f"synth: {build} {top} finished", flush=True)

    rows = ["| Build | Top | Cells | Macros | SRAM bits | Macro area (um2) | Setup WNS (ps) | TNS (ps) "
            "| Hold WNS (ps) | Worst path | Depth | Result |",
            "| --- | --- | ---: | --- | ---: | ---: | ---: | ---: | ---: | --- | ---: | --- |"]
    failures = 0
    for build, top in jobs:
        result = results[(build, top)]
        passed, note = verdict(result, expected.get((build, top)))
        failures += not passed
        if "error" in result:
            rows.append(f"| {build} | {top} | | | | | | | | | | failed: {note} |")
            continue
        macro_text = ", ".join(f"{count} {name}" for name, count in sorted(result["macros"].items()))
        worst = result["worst"]
        path_text = f"{worst['start']} to {worst['end']} ({worst['group']})" if worst else "none"
        depth = worst["depth"] if worst else ""
        rows.append(f"| {build} | {top} | {result['cells']} | {macro_text or 'none'} | "
                    f"{result['macro_bits']} | {result['macro_area']:.1f} | "
                    f"{result['setup']:.1f} | {result['tns']:.1f} | {result['hold']:.1f} | {path_text} | "
                    f"{depth} | {'pass' if passed else 'failed'}: {note} |")
    table = "\n".join(rows) + "\n"
    (out / "summary.md").write_text(table)
    print(table, end="")
    print(f"synth: {len(jobs) - failures} passed, {failures} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
