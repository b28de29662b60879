#!/usr/bin/env python3
# Port and macro input cones of a synthesized block

import argparse
import gzip
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[sS]?[bBhHdDoO][0-9a-fA-FxXzZ_]+|\d+|[\[\]{}(),.;:=]")
CONSTANT = re.compile(r"(\d+)'[sS]?([bBhHdDoO])")
CELL_LIBS = ["AO", "INVBUF", "OA", "SEQ", "SIMPLE"]


def parse_args():
    parser = argparse.ArgumentParser(description="Trace every RAM macro input pin and output port of a "
                                     "netlist back to flops, macros, constants and input ports")
    parser.add_argument("netlist", help="netlist.v of make synth")
    parser.add_argument("--top", default="", help="module to read, by default the last one")
    parser.add_argument("--libs", default="", help="cell libraries, by default the platform's slow corner "
                        "and the macro models")
    parser.add_argument("--list", type=int, default=20, help="port-fed pins to list")
    parser.add_argument("--ports", default="", help="write the combinational port paths and the outputs "
                        "not driven straight by a register to this file")
    return parser.parse_args()


def open_text(path):
    return gzip.open(path, "rt") if str(path).endswith(".gz") else open(path)


def read_libs(paths):
    # Pin directions, clock pins and sequential cells of every library cell
    cells = {}
    for path in paths:
        cell = pin = None
        with open_text(path) as handle:
            for line in handle:
                match = re.match(r"\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    cell = cells.setdefault(match.group(1), {"out": set(), "in": set(), "clock": set(),
                                                             "seq": False})
                    pin = None
                    continue
                if cell is None:
                    continue
                match = re.match(r"\s*(?:pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", line)
                if match:
                    pin = match.group(1)
                    continue
                match = re.match(r"\s*direction\s*:\s*\"?(\w+)", line)
                if match and pin:
                    cell["out" if match.group(1) == "output" else "in"].add(pin)
                    continue
                if re.match(r"\s*clock\s*:\s*true", line) and pin:
                    cell["clock"].add(pin)
                elif re.match(r"\s*(ff|latch|memory)\s*\(", line):
                    cell["seq"] = True
    return cells


def default_libs():
    # Slow-corner cell libraries of the platform and the macro models of make synth
    platform = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/lib/NLDM"
    libs = [next(platform.glob(f"asap7sc7p5t_{kind}_RVT_SS_nldm_*.lib*")) for kind in CELL_LIBS]
    models = Path(__file__).resolve().parent / "macros"
    libs += [platform / f"{model.stem}.lib" for model in sorted(models.glob("*.sv"))]
    return libs


class Netlist:
    def __init__(self, text, top):
        self.ranges = {}
        self.inputs = []
        self.outputs = []
        self.assigns = []
        self.instances = []
        text = re.sub(r"\(\*.*?\*\)|/\*.*?\*/", " ", text, flags=re.S)
        modules = re.findall(r"^\s*module\s+(\S+?)\s*\((.*?)^\s*endmodule", text, re.M | re.S)
        bodies = {name: body for name, body in modules}
        if not bodies or (top and top not in bodies):
            raise ValueError(f"module {top or 'definition'} missing")
        self.top = top or modules[-1][0]
        statements = ("(" + bodies[self.top]).split(";")
        for statement in statements[1:]:
            tokens = TOKEN.findall(statement)
            if not tokens:
                continue
            if tokens[0] in ("input", "output", "inout", "wire", "reg"):
                self.declare(tokens)
            elif tokens[0] == "assign":
                equal = tokens.index("=")
                left, _ = self.expand(tokens, 1)
                right, _ = self.expand(tokens, equal + 1)
                self.assigns.append((left, right))
            elif len(tokens) > 2 and tokens[2] == "(":
                self.instances.append((tokens[0], tokens[1], self.connections(tokens)))

    def declare(self, tokens):
        width = None
        index = 1
        if tokens[index] == "[":
            width = (int(tokens[index + 1]), int(tokens[index + 3]))
            index += 5
        name = tokens[index]
        if width:
            self.ranges[name] = width
        if tokens[0] == "input":
            self.inputs.append(name)
        elif tokens[0] == "output":
            self.outputs.append(name)

    def bits(self, name, high=None, low=None):
        if high is None:
            if name not in self.ranges:
                return [name]
            high, low = self.ranges[name]
        step = -1 if high >= low else 1
        return [f"{name}[{i}]" for i in range(high, low + step, step)]

    def expand(self, tokens, index):
        # Bits of one expression, most significant first
        token = tokens[index]
        if token == "{":
            if re.fullmatch(r"\d+", tokens[index + 1]) and tokens[index + 2] == "{":
                count = int(tokens[index + 1])
                inner, index = self.expand(tokens, index + 2)
                return inner * count, index + 1
            result = []
            index += 1
            while tokens[index] != "}":
                part, index = self.expand(tokens, index)
                result += part
                if tokens[index] == ",":
                    index += 1
            return result, index + 1
        constant = CONSTANT.match(token)
        if constant:
            return ["'const"] * int(constant.group(1)), index + 1
        if index + 1 < len(tokens) and tokens[index + 1] == "[":
            high = int(tokens[index + 2])
            if tokens[index + 3] == ":":
                low = int(tokens[index + 4])
                return self.bits(token, high, low), index + 6
            return [f"{token}[{high}]"], index + 4
        return self.bits(token), index + 1

    def connections(self, tokens):
        pins = {}
        index = 3
        while index < len(tokens) and tokens[index] == ".":
            pin = tokens[index + 1]
            if tokens[index + 3] == ")":
                pins[pin] = []
                index += 4
            else:
                pins[pin], index = self.expand(tokens, index + 3)
                index += 1
            if index < len(tokens) and tokens[index] == ",":
                index += 1
        return pins


class Graph:
    def __init__(self, netlist, cells):
        # Drivers of every bit, combinational cells and assigns alike
        self.driver = {}
        self.sources = []
        self.kinds = []
        self.targets = []
        self.starts = {}
        self.loads = defaultdict(list)
        self.clocks = set()
        self.macros = []
        for left, right in netlist.assigns:
            for target, source in zip(left, right):
                self.add(None, [target], [source])
        for kind, name, pins in netlist.instances:
            cell = cells.get(kind)
            if cell is None:
                raise ValueError(f"cell {kind} is in no library")
            if cell["seq"] or kind.startswith("fake"):
                for pin in cell["out"]:
                    for bit in pins.get(pin, []):
                        self.starts[bit] = kind
                for pin in cell["in"] - cell["clock"]:
                    for bit in pins.get(pin, []):
                        self.loads[bit].append(None)
                for pin in cell["clock"]:
                    self.clocks.update(pins.get(pin, []))
                if kind.startswith("fake"):
                    self.macros.append((kind, name, pins, cell))
                continue
            outputs = [bit for pin in cell["out"] for bit in pins.get(pin, [])]
            self.add(kind, outputs, [bit for pin in cell["in"] for bit in pins.get(pin, [])])
        self.ports = {bit for name in netlist.inputs for bit in netlist.bits(name)}
        self.output_bits = {bit for name in netlist.outputs for bit in netlist.bits(name)}
        self.memo = {}

    def add(self, kind, outputs, inputs):
        for bit in outputs:
            self.driver[bit] = len(self.sources)
        for bit in inputs:
            self.loads[bit].append(len(self.sources))
        self.sources.append(inputs)
        self.kinds.append(kind)
        self.targets.append(outputs)

    def cone(self, root):
        # Input ports of the cone, whether a flop, macro or constant also feeds it, and whether
        # anything but constants does
        memo = self.memo
        stack = [(root, False)]
        while stack:
            bit, ready = stack.pop()
            if bit in memo:
                continue
            if bit in self.ports:
                memo[bit] = (frozenset([bit]), False, True)
                continue
            if bit in self.starts:
                memo[bit] = (frozenset(), True, True)
                continue
            if bit == "'const" or bit not in self.driver:
                memo[bit] = (frozenset(), True, False)
                continue
            inputs = self.sources[self.driver[bit]]
            if not ready:
                stack.append((bit, True))
                stack.extend((source, False) for source in inputs if source not in memo)
                continue
            port_bits = frozenset().union(*(memo[source][0] for source in inputs)) if inputs else frozenset()
            internal = not inputs or any(memo[source][1] for source in inputs)
            live = any(memo[source][2] for source in inputs)
            memo[bit] = (port_bits, internal, live)
        return memo[root]

    def alias(self, bit):
        # Follow plain assigns back to the net that a cell, flop or port drives
        seen = set()
        while bit in self.driver and bit not in seen:
            index = self.driver[bit]
            if self.kinds[index] is not None or len(self.sources[index]) != 1:
                break
            seen.add(bit)
            bit = self.sources[index][0]
        return bit

    def stage(self, bit):
        # What drives an output bit: a register, a constant, a port, or logic
        bit = self.alias(bit)
        if bit in self.starts:
            return "register"
        if bit in self.ports:
            return "input port"
        if not self.cone(bit)[2]:
            return "constant"

        # Buffers and inverters after a register are logic too, but named apart
        while bit in self.driver and len(self.sources[self.driver[bit]]) == 1:
            bit = self.alias(self.sources[self.driver[bit]][0])
            if bit in self.starts:
                return "buffer or inverter"
        return "logic"

    def captured(self, bit):
        # Whether an input bit reaches registers and macros through plain assigns only
        loads = list(self.loads.get(bit, []))
        if not loads:
            return None
        while loads:
            index = loads.pop()
            if index is None:
                continue
            if self.kinds[index] is not None:
                return False
            for target in self.targets[index]:
                if target in self.output_bits or target not in self.loads:
                    return False
                loads += self.loads[target]
        return True


def trace(netlist, cells):
    graph = Graph(netlist, cells)
    pins = []
    for kind, name, connections, cell in graph.macros:
        for pin in sorted(cell["in"] - cell["clock"]):
            bits = connections.get(pin, [])
            for position, bit in enumerate(bits):
                port_bits, internal, _ = graph.cone(bit)
                pins.append({"macro": name.lstrip("\\"), "kind": kind, "pin": pin, "bit": len(bits) - 1 - position,
                             "net": bit, "ports": port_bits, "internal": internal})
    return graph, pins


def spans(bits, order):
    # Bus bits as ranges, ports in declaration order
    indices = defaultdict(list)
    for bit in bits:
        name, _, index = bit.partition("[")
        indices[name].append(int(index.rstrip("]")) if index else None)
    result = []
    for name in sorted(indices, key=order.index):
        values = sorted(indices[name], reverse=True)
        if values == [None]:
            result.append(name)
            continue
        high = low = values[0]
        for value in values[1:] + [None]:
            if value is not None and value == low - 1:
                low = value
                continue
            result.append(f"{name}[{high}]" if high == low else f"{name}[{high}:{low}]")
            high = low = value
    return result


def port_paths(netlist, graph):
    # Input ports behind each output through combinational cells, and what drives each output
    order = netlist.inputs + netlist.outputs
    through = {}
    stages = defaultdict(lambda: defaultdict(list))
    for name in netlist.outputs:
        reached = []
        sources = set()
        for bit in netlist.bits(name):
            port_bits = graph.cone(bit)[0]
            if port_bits:
                reached.append(bit)
                sources |= port_bits
            stages[graph.stage(bit)][name].append(bit)
        if reached:
            through[name] = (reached, sources)

    # Inputs by their first load
    loads = defaultdict(list)
    for name in netlist.inputs:
        for bit in netlist.bits(name):
            captured = graph.captured(bit)
            if bit in graph.clocks:
                loads["clock"].append(bit)
            elif captured is None:
                loads["unused"].append(bit)
            else:
                loads["register" if captured else "logic"].append(bit)
    return order, through, stages, loads


def plural(count, noun):
    return f"{count} {noun}" if count == 1 else f"{count} {noun}s"


def write_ports(path, netlist, graph):
    order, through, stages, loads = port_paths(netlist, graph)
    sources = {bit.split("[")[0] for _, port_bits in through.values() for bit in port_bits}
    pairs = {(name, bit.split("[")[0]) for name, (_, port_bits) in through.items() for bit in port_bits}
    unregistered = defaultdict(list)
    for stage in ("logic", "buffer or inverter", "input port"):
        for name, bits in stages[stage].items():
            unregistered[name] += bits
    counts = {
        "through": (len(through), sum(len(reached) for reached, _ in through.values()), len(sources), len(pairs)),
        "unregistered": (len(unregistered), sum(len(bits) for bits in unregistered.values())),
        "constant": (len(stages["constant"]), sum(len(bits) for bits in stages["constant"].values())),
    }
    lines = [f"Combinational port paths of {netlist.top}", ""]

    # Outputs reached from inputs
    outputs, bits, inputs, pair_count = counts["through"]
    lines.append(f"Outputs reached from an input port through combinational cells only: "
                 f"{plural(outputs, 'port')} ({plural(bits, 'bit')}) from {plural(inputs, 'input port')}, "
                 f"{plural(pair_count, 'input-output port pair')}")
    for name in netlist.outputs:
        if name in through:
            reached, port_bits = through[name]
            lines.append(f"  {', '.join(spans(reached, order))} from {', '.join(spans(port_bits, order))}")
    lines.append("")

    # Outputs with logic after their last register
    outputs, bits = counts["unregistered"]
    lines.append(f"Outputs not driven straight by a flop or RAM macro output pin: {plural(outputs, 'port')} "
                 f"({plural(bits, 'bit')}). Buffers and inverters count as logic.")
    for stage in ("logic", "buffer or inverter", "input port"):
        for name in netlist.outputs:
            if name in stages[stage]:
                lines.append(f"  {', '.join(spans(stages[stage][name], order))}: {stage}")
    lines.append("")
    outputs, bits = counts["constant"]
    lines.append(f"Constant outputs: {plural(outputs, 'port')} ({plural(bits, 'bit')})")
    for name in netlist.outputs:
        if name in stages["constant"]:
            lines.append(f"  {', '.join(spans(stages['constant'][name], order))}")
    lines.append("")

    # Inputs by their first load
    for kind, title in (("register", "Inputs wired straight to a flop or RAM macro input pin"),
                        ("logic", "Inputs that reach logic or an output before a register"),
                        ("clock", "Clock inputs"), ("unused", "Unused inputs")):
        names = {bit.split("[")[0] for bit in loads[kind]}
        lines.append(f"{title}: {plural(len(names), 'port')} ({plural(len(loads[kind]), 'bit')})")
        if kind != "logic":
            lines += [f"  {span}" for span in spans(loads[kind], order)]
    Path(path).write_text("\n".join(lines) + "\n")
    return counts


def main():
    args = parse_args()
    netlist_path = Path(args.netlist)
    libs = [Path(lib) for lib in args.libs.split()] or default_libs()
    print(f"macro_inputs: reading {len(libs)} libraries", flush=True)
    cells = read_libs(libs)
    print(f"macro_inputs: reading {netlist_path}", flush=True)
    try:
        netlist = Netlist(netlist_path.read_text(), args.top)
        graph, pins = trace(netlist, cells)
    except (OSError, ValueError, IndexError) as fault:
        print(f"macro_inputs: failed, {fault}")
        return 1

    # List the port paths for integration
    if args.ports:
        counts = write_ports(args.ports, netlist, graph)
        outputs, bits, inputs, pairs = counts["through"]
        print(f"macro_inputs: in-to-out {outputs} outputs ({bits} bits) from {inputs} inputs, {pairs} port pairs")
        outputs, bits = counts["unregistered"]
        print(f"macro_inputs: not driven by a register {outputs} outputs ({bits} bits)")
        outputs, bits = counts["constant"]
        print(f"macro_inputs: constant {outputs} outputs ({bits} bits)")
        print(f"macro_inputs: port paths in {args.ports}")

    # Sort the pins by where their cones start
    port_only = [pin for pin in pins if pin["ports"] and not pin["internal"]]
    mixed = [pin for pin in pins if pin["ports"] and pin["internal"]]
    port_nets = {pin["net"] for pin in port_only + mixed}
    port_names = defaultdict(int)
    for pin in port_only + mixed:
        for bit in pin["ports"]:
            port_names[bit.split("[")[0]] += 1
    print(f"macro_inputs: {len(graph.macros)} macros, {len(pins)} input pins")
    print(f"macro_inputs: {len(port_only)} pins fed only from input ports, {len(mixed)} fed from ports "
          f"and flops, {len(port_nets)} distinct nets")
    for name, count in sorted(port_names.items()):
        print(f"macro_inputs: port {name} reaches {count} pins")
    for pin in (port_only + mixed)[:args.list]:
        source = "ports only" if not pin["internal"] else "ports and flops"
        print(f"macro_inputs: {pin['macro']}/{pin['pin']}[{pin['bit']}] from {source}: "
              f"{' '.join(sorted(pin['ports'])[:4])}")
    verdict = "clean" if not port_only and not mixed else "port-fed macro inputs"
    print(f"macro_inputs: {verdict}")
    return 1 if port_only or mixed else 0


if __name__ == "__main__":
    sys.exit(main())
