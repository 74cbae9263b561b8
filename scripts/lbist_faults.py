#!/usr/bin/env python3
"""Stuck-at fault grading of the logic BIST against the cache controller model's netlist."""

import argparse
import hashlib
import multiprocessing
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
SYNTH = "tools/lbist_faults.sh"
MODEL_FILES = "dv/lbist/cc_model.f"
TB_FILES = "dv/lbist/faults.f"
TB_TOP = "tb_lbist_faults"
SAMPLE_PATH = "dv/lbist/fault_sample.tsv"
SAMPLE_SIZE = 150
SAMPLE_SEED = 1021
COVERAGE_AIM = 95.0
PROOF_CONFLICTS = 1000000
PROOF_TIMEOUT = 120
REFUTE_CHECKS = 200

# Scan flops of the model by instance name. Flops R[1009] and up are xcap
# and xrd (paths 30 and 31), and xrf and xnf are not scanned.
KNOWN_FLOPS = 1009
MASKED_FLOPS = 12
OTHER_FLOPS = 39
KNOWN_PATHS = 30
SCAN_PATHS = 32

# First flop of each field of the model's scan state
FIELDS = ((0, "hreq"), (35, "queue"), (175, "wr_ptr"), (177, "rd_ptr"), (179, "count"),
          (182, "lk"), (217, "byp"), (633, "res"), (641, "plru"), (881, "own"), (913, "dreq"),
          (928, "count16"), (944, "rdsum"), (952, "cp"), (1000, "obs"), (1009, "xcap"),
          (1013, "xrd"))

# Model inputs in a session, and what each free input is
SESSION_INPUTS = {"i_rst": 0, "i_test_mode": 1, "i_host_valid": 0, "i_host_write": 0,
                  "i_host_set": 0, "i_host_tag": 0, "i_tag_ready": 0, "i_tag_rdata": 0,
                  "i_dat_ready": 0, "i_dat_rdata": 0}
FREE_INPUTS = ("i_scan_en", "i_scan_in")
CLOCKS = ("i_clk", "i_cc_clk")

CAUSES = (
    ("host", "host inputs held by test mode"),
    ("rdata", "read-data side of the compares behind the bypass"),
    ("ready", "tag-ready/pop logic"),
    ("fold", "byte fold of the data read data into rdsum"),
    ("masked", "nets reaching only the masked paths"),
    ("ports", "outputs that no scan flop captures"),
    ("tp", "control points held off (TP_EN 0)"),
    ("unread", "nets that no cell or port reads"),
    ("other", "other"),
)
SUPPORT_CAUSE = {"i_host_valid": "host", "i_host_write": "host", "i_host_set": "host",
                 "i_host_tag": "host", "i_tag_rdata": "rdata", "i_tag_ready": "ready",
                 "i_dat_rdata": "fold", "i_tp_en": "tp"}


def run(command, log, env=None):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                              env=env).returncode


# Netlist and cell models

def parse_expr(text):
    """Verilog expression of ~ & ^ | ?: and constants, as a nested tuple."""
    tokens = re.findall(r"1'b[01]|\w+|[~&|^?:()]", text)
    position = [0]

    def peek():
        return tokens[position[0]] if position[0] < len(tokens) else None

    def take():
        position[0] += 1
        return tokens[position[0] - 1]

    def primary():
        token = take()
        if token == "~":
            return ("not", primary())
        if token == "(":
            inner = choice()
            take()
            return inner
        if token.startswith("1'b"):
            return ("const", int(token[-1]))
        return ("pin", token)

    def binary(operators, below):
        def level():
            left = below()
            while peek() in operators:
                left = (take(), left, below())
            return left
        return level

    def choice():
        select = binary(("|",), binary(("^",), binary(("&",), primary)))()
        if peek() == "?":
            take()
            high = choice()
            take()
            return ("?", select, high, choice())
        return select

    return choice()


def expr_pins(expr):
    if expr[0] == "pin":
        return {expr[1]}
    return set().union(*[expr_pins(part) for part in expr[1:] if isinstance(part, tuple)])


def parse_cells(path):
    """Cell models: outputs with their expressions, and for a flop its clock and data."""
    cells = {}
    text = open(path).read()
    for match in re.finditer(r"module (\w+)\((.*?)\);(.*?)endmodule", text, re.S):
        body = match.group(3)
        cell = {"outputs": re.findall(r"output (\w+);", body),
                "inputs": re.findall(r"input (\w+);", body), "expr": {}, "flop": None}
        flop = re.search(r"always @\(posedge (\w+)\)\s*(\w+) <= (.*?);", body)
        if flop:
            cell["flop"] = (flop.group(1), flop.group(2), parse_expr(flop.group(3)))
        for out, expr in re.findall(r"assign (\w+) = (.*?);", body):
            cell["expr"][out] = parse_expr(expr)
        cells[match.group(1)] = cell
    return cells


def parse_netlist(path):
    text = re.sub(r"/\*.*?\*/|//[^\n]*", "", open(path).read(), flags=re.S)
    header = re.search(r"module (\w+)\((.*?)\);", text, re.S)
    ports = []
    declarations = re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", text, re.M)
    for kind, msb, name in declarations:
        ports.append((kind, name, int(msb) + 1 if msb else 0))
    instances = []
    for match in re.finditer(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*?)\);", text, re.M | re.S):
        if match.group(1) in ("module", "input", "output", "wire"):
            continue
        pins = dict(re.findall(r"\.(\w+)\(\s*([^()]*?)\s*\)", match.group(3)))
        instances.append((match.group(2), match.group(1), pins))
    return header.group(2), ports, instances


def port_bits(name, width):
    return [name] if width == 0 else [f"{name}[{i}]" for i in range(width)]


class Netlist:
    def __init__(self, folder):
        self.cells = parse_cells(os.path.join(folder, "cells.v"))
        path = os.path.join(folder, "netlist.v")
        self.port_list, self.ports, self.instances = parse_netlist(path)
        body = [line for line in open(path) if not line.startswith("/*")]
        self.digest = hashlib.sha256("".join(body).encode()).hexdigest()[:16]

        # Nets: the model inputs, then every cell output in netlist order
        self.nets = []
        self.driver = []
        self.index = {}
        self.outputs = []
        for kind, name, width in self.ports:
            for bit in port_bits(name, width):
                if kind == "input":
                    self.add_net(bit, "input")
                else:
                    self.outputs.append(bit)
        for number, (instance, cell, pins) in enumerate(self.instances):
            if cell not in self.cells:
                sys.exit(f"lbist_faults: no model of cell {cell}")
            for out in self.cells[cell]["outputs"]:
                self.add_net(pins[out], f"{instance.strip()} {cell}.{out}")
        self.readers = [[] for _ in self.nets]
        for number, (instance, cell, pins) in enumerate(self.instances):
            for pin in self.cells[cell]["inputs"]:
                if pins.get(pin) not in self.index:
                    sys.exit(f"lbist_faults: {instance} pin {pin} reads an undriven net")
                self.readers[self.index[pins[pin]]].append((number, pin))

    def add_net(self, name, driver):
        if name in self.index:
            sys.exit(f"lbist_faults: net {name} has two drivers")
        self.index[name] = len(self.nets)
        self.nets.append(name)
        self.driver.append(driver)

    def base(self, net):
        return net.split("[")[0]

    def write_instrumented(self, path, sites):
        """The netlist with a fault site on each net of the list: stuck-at-0 and
        stuck-at-1 bits of site s, fault number 2s and 2s + 1."""
        site = {net: number for number, net in enumerate(sites)}
        lines = ["// Instrumented copy of the model netlist, written by scripts/lbist_faults.py",
                 f"module cnm_cc_model_faults({self.port_list}, i_stuck_0, i_stuck_1);"]
        for kind, name, width in self.ports:
            lines.append(f"  {kind} {f'[{width - 1}:0] ' if width else ''}{name};")
        lines += [f"  input [{len(sites) - 1}:0] i_stuck_{value};" for value in (0, 1)]
        for number, net in enumerate(self.nets):
            driven = f"n{number}"
            if number in site:
                driven = f"d{number}"
                lines.append(f"  wire d{number};")
                lines.append(f"  wire n{number} = (d{number} & ~i_stuck_0[{site[number]}]) | "
                             f"i_stuck_1[{site[number]}];")
            else:
                lines.append(f"  wire n{number};")
            if self.driver[number] == "input":
                lines.append(f"  assign {driven} = {net};")
        for instance, cell, pins in self.instances:
            outputs = self.cells[cell]["outputs"]
            connections = []
            for pin, net in pins.items():
                number = self.index[net]
                driven = pin in outputs and number in site
                connections.append(f".{pin}({'d' if driven else 'n'}{number})")
            lines.append(f"  {cell} {instance} ({', '.join(connections)});")
        for bit in self.outputs:
            lines.append(f"  assign {bit} = n{self.index[bit]};")
        lines.append("endmodule")
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def flop_kinds(self):
        """Instance number of every flop: 'known' in paths 0 to 29, else 'masked'."""
        kinds = {}
        counts = {"known": 0, "masked": 0, "other": 0}
        for number, (instance, cell, pins) in enumerate(self.instances):
            if not self.cells[cell]["flop"]:
                continue
            name = instance.lstrip("\\")
            scan = re.match(r"r_q\[(\d+)\]", name)
            if scan:
                kind = "known" if int(scan.group(1)) < KNOWN_FLOPS else "masked"
            elif re.match(r"(g_way\[\d+\]\.g_cp\[\d+\]\.u_cp|g_obs\[\d+\]\.u_obs|u_obs_req)\.",
                          name):
                kind = "known"
            elif re.match(r"(xrf|xnf)\b", name):
                kind = "other"
            else:
                sys.exit(f"lbist_faults: flop {name} is not a flop of the model")
            counts[kind] += 1
            kinds[number] = "known" if kind == "known" else "masked"
        if counts != {"known": KNOWN_FLOPS, "masked": MASKED_FLOPS, "other": OTHER_FLOPS}:
            sys.exit(f"lbist_faults: netlist flops {counts} do not match the model")
        return kinds


# Capture function as an and-inverter graph, for the untestability proofs

class Aig:
    def __init__(self):
        self.fanins = [None]
        self.names = {0: "c0"}
        self.table = {}
        self.added = []

    def input(self, name):
        self.fanins.append(None)
        self.names[len(self.fanins) - 1] = name
        return 2 * (len(self.fanins) - 1)

    def both(self, a, b):
        if a > b:
            a, b = b, a
        if a == 0 or a == b ^ 1:
            return 0
        if a == 1 or a == b:
            return b
        key = (a, b)
        if key not in self.table:
            self.fanins.append(key)
            self.table[key] = 2 * (len(self.fanins) - 1)
            self.added.append(key)
        return self.table[key]

    def either(self, a, b):
        return self.both(a ^ 1, b ^ 1) ^ 1

    def differ(self, a, b):
        return self.either(self.both(a, b ^ 1), self.both(a ^ 1, b))

    def evaluate(self, expr, pins):
        kind = expr[0]
        if kind == "pin":
            return pins[expr[1]]
        if kind == "const":
            return expr[1]
        if kind == "not":
            return self.evaluate(expr[1], pins) ^ 1
        if kind == "?":
            select = self.evaluate(expr[1], pins)
            return self.either(self.both(select, self.evaluate(expr[2], pins)),
                               self.both(select ^ 1, self.evaluate(expr[3], pins)))
        left, right = self.evaluate(expr[1], pins), self.evaluate(expr[2], pins)
        return {"&": self.both, "|": self.either, "^": self.differ}[kind](left, right)

    def mark(self):
        return len(self.fanins), len(self.added)

    def undo(self, mark):
        for key in self.added[mark[1]:]:
            del self.table[key]
        del self.added[mark[1]:]
        del self.fanins[mark[0]:]

    def blif(self, pairs, path):
        """Miter of literal pairs: satisfiable when any pair can differ."""
        nodes = set()
        stack = [lit >> 1 for pair in pairs for lit in pair]
        while stack:
            node = stack.pop()
            if node in nodes or node == 0:
                continue
            nodes.add(node)
            if self.fanins[node]:
                stack += [lit >> 1 for lit in self.fanins[node]]
        name = lambda node: self.names.get(node, f"n{node}")
        inputs = sorted(node for node in nodes if not self.fanins[node])
        lines = [".model miter", ".inputs " + " ".join(name(node) for node in inputs),
                 ".outputs " + " ".join(f"m{i}" for i in range(len(pairs))), ".names c0"]
        for node in sorted(nodes):
            if self.fanins[node]:
                a, b = self.fanins[node]
                lines += [f".names {name(a >> 1)} {name(b >> 1)} {name(node)}",
                          f"{1 - (a & 1)}{1 - (b & 1)} 1"]
        for i, (a, b) in enumerate(pairs):
            lines += [f".names {name(a >> 1)} {name(b >> 1)} m{i}",
                      f"{1 - (a & 1)}{b & 1} 1", f"{a & 1}{1 - (b & 1)} 1"]
        with open(path, "w") as handle:
            handle.write("\n".join(lines + [".end"]) + "\n")


class Capture:
    """Next values of the known scan flops and the known scan outputs under the
    session's constant inputs, for any present state, scan enable and scan input."""

    def __init__(self, netlist, tp_en):
        self.netlist = netlist
        self.tp_en = tp_en
        self.aig = Aig()
        self.kinds = netlist.flop_kinds()
        self.lits = [None] * len(netlist.nets)
        constants = dict(SESSION_INPUTS, i_tp_en=tp_en)
        for number, net in enumerate(netlist.nets):
            if netlist.driver[number] != "input":
                continue
            base = netlist.base(net)
            if base in constants:
                self.lits[number] = constants[base]
            elif base in FREE_INPUTS:
                self.lits[number] = self.aig.input(re.sub(r"\W", "_", net))
            elif base not in CLOCKS:
                sys.exit(f"lbist_faults: no session value for model input {net}")
        self.state = {}
        for number, kind in self.kinds.items():
            cell = netlist.cells[netlist.instances[number][1]]
            self.state[number] = self.aig.input(f"s{number}")
            for out in cell["outputs"]:
                net = netlist.index[netlist.instances[number][2][out]]
                self.lits[net] = self.aig.evaluate(cell["expr"][out],
                                                   {cell["flop"][1]: self.state[number]})

        # Clocks reach only the clock pins of flops
        self.clock_readers = {}
        for number, (instance, cell, pins) in enumerate(netlist.instances):
            flop = netlist.cells[cell]["flop"]
            for pin in netlist.cells[cell]["inputs"]:
                is_clock = flop is not None and pin == flop[0]
                if is_clock != (netlist.base(pins[pin]) in CLOCKS):
                    sys.exit(f"lbist_faults: {instance} pin {pin} mixes clocks and logic")
                if is_clock:
                    self.clock_readers.setdefault(netlist.index[pins[pin]], []).append(number)

        # Combinational cells in order
        self.order = []
        waiting = {}
        ready = [number for number, lit in enumerate(self.lits) if lit is not None]
        for number, (instance, cell, pins) in enumerate(netlist.instances):
            if not netlist.cells[cell]["flop"]:
                waiting[number] = len(netlist.cells[cell]["inputs"])
                if waiting[number] == 0:
                    self.order.append(number)
                    self.compute(number)
                    ready += self.cell_outputs(number)
        while ready:
            for cell_number, pin in netlist.readers[ready.pop()]:
                if cell_number not in waiting:
                    continue
                waiting[cell_number] -= 1
                if waiting[cell_number] == 0:
                    self.order.append(cell_number)
                    self.compute(cell_number)
                    ready += self.cell_outputs(cell_number)
        if any(waiting.values()):
            sys.exit("lbist_faults: the netlist has a combinational loop")

        # Observed points: the data of the known scan flops and their scan outputs
        self.rank = {cell: position for position, cell in enumerate(self.order)}
        self.observed = {}
        for number, kind in self.kinds.items():
            instance, cell, pins = netlist.instances[number]
            for pin in expr_pins(netlist.cells[cell]["flop"][2]):
                self.observed.setdefault(netlist.index[pins[pin]], set()).add(kind)
        for c in range(SCAN_PATHS):
            self.observed.setdefault(netlist.index[f"o_scan_out[{c}]"], set()).add(
                "known" if c < KNOWN_PATHS else "masked")
        self.ports_read = {netlist.index[bit] for bit in netlist.outputs}
        self.support = self.supports()
        self.reach = self.reaches()
        for number, kind in self.kinds.items():
            for out in self.cell_outputs(number):
                if kind == "masked" and "known" in self.reach[out]:
                    sys.exit(f"lbist_faults: X-source flop {netlist.instances[number][0]} "
                             "reaches a known path")

    def cell_outputs(self, number):
        instance, cell, pins = self.netlist.instances[number]
        return [self.netlist.index[pins[out]] for out in self.netlist.cells[cell]["outputs"]]

    def compute(self, number):
        instance, cell, pins = self.netlist.instances[number]
        model = self.netlist.cells[cell]
        values = {pin: self.lits[self.netlist.index[pins[pin]]] for pin in model["inputs"]}
        for out in model["outputs"]:
            self.lits[self.netlist.index[pins[out]]] = self.aig.evaluate(model["expr"][out], values)

    def supports(self):
        """Model inputs in the combinational fan-in of every net."""
        support = [set() for _ in self.netlist.nets]
        for number, net in enumerate(self.netlist.nets):
            if self.netlist.driver[number] == "input":
                support[number].add(self.netlist.base(net))
        for cell_number in self.order:
            pins = self.netlist.instances[cell_number][2]
            inputs = set()
            for pin in self.netlist.cells[self.netlist.instances[cell_number][1]]["inputs"]:
                inputs |= support[self.netlist.index[pins[pin]]]
            for out in self.cell_outputs(cell_number):
                support[out] = inputs
        return support

    def reaches(self):
        """What every net reaches combinationally: known or masked flops, ports."""
        reach = [set(self.observed.get(net, ())) for net in range(len(self.netlist.nets))]
        for bit in self.netlist.outputs:
            if "known" not in reach[self.netlist.index[bit]]:
                reach[self.netlist.index[bit]].add("ports")
        for cell_number in reversed(self.order):
            pins = self.netlist.instances[cell_number][2]
            below = set()
            for out in self.cell_outputs(cell_number):
                below |= reach[out]
            for pin in self.netlist.cells[self.netlist.instances[cell_number][1]]["inputs"]:
                reach[self.netlist.index[pins[pin]]] |= below
        return reach

    def fields(self, net):
        """Scan fields whose flops the net reaches combinationally."""
        seen = set()
        found = set()
        stack = [net]
        while stack:
            current = stack.pop()
            if current in seen:
                continue
            seen.add(current)
            for cell_number, pin in self.netlist.readers[current]:
                if cell_number in self.rank:
                    stack += self.cell_outputs(cell_number)
                    continue
                name = self.netlist.instances[cell_number][0].lstrip("\\")
                scan = re.match(r"r_q\[(\d+)\]", name)
                if scan:
                    found.add([field for start, field in FIELDS if start <= int(scan.group(1))][-1])
                elif name.startswith("g_way"):
                    found.add("cp")
                elif name.startswith(("g_obs", "u_obs_req")):
                    found.add("obs")
                else:
                    found.add(name.split("[")[0])
        return ", ".join(sorted(found))

    def cause(self, net):
        for base, cause in SUPPORT_CAUSE.items():
            if base in self.support[net] and (cause != "tp" or not self.tp_en):
                return cause
        reach = set(self.reach[net])
        reach |= {self.kinds[cell] for cell in self.clock_readers.get(net, [])}
        if not reach and not self.netlist.readers[net] and net not in self.ports_read:
            return "unread"
        if "known" in reach or not reach:
            return "other"
        return "masked" if "masked" in reach else "ports"

    def prove(self, fault, folder):
        """('untestable', proof), ('testable', reason) or ('undecided', reason)."""
        net, value = fault // 2, fault % 2
        if net in self.clock_readers or self.netlist.base(self.netlist.nets[net]) in CLOCKS:
            held = {self.kinds.get(cell) for cell in self.clock_readers.get(net, [])}
            if "known" in held:
                return "testable", "clock of known scan flops"
            return "untestable", "clocks only flops outside paths 0 to 29"
        if self.lits[net] is None:
            return "undecided", "net outside the capture function"
        if self.lits[net] == value:
            return "untestable", f"net is constant {value} in a session"
        mark = self.aig.mark()
        changed = {net: value}
        cone = set()
        stack = [net]
        while stack:
            for cell_number, pin in self.netlist.readers[stack.pop()]:
                if cell_number in self.rank and cell_number not in cone:
                    cone.add(cell_number)
                    stack += self.cell_outputs(cell_number)
        for cell_number in sorted(cone, key=self.rank.get):
            pins = self.netlist.instances[cell_number][2]
            model = self.netlist.cells[self.netlist.instances[cell_number][1]]
            if not any(self.netlist.index[pins[pin]] in changed for pin in model["inputs"]):
                continue
            values = {pin: changed.get(self.netlist.index[pins[pin]],
                                       self.lits[self.netlist.index[pins[pin]]])
                      for pin in model["inputs"]}
            for out, expr in model["expr"].items():
                lit = self.aig.evaluate(expr, values)
                if lit != self.lits[self.netlist.index[pins[out]]]:
                    changed[self.netlist.index[pins[out]]] = lit
        pairs = [(self.lits[point], changed[point]) for point in changed
                 if "known" in self.observed.get(point, ())]
        if not pairs:
            self.aig.undo(mark)
            return "untestable", "no known scan flop or scan output sees a change"
        path = os.path.join(folder, f"miter_{self.tp_en}_{fault}.blif")
        self.aig.blif(pairs, path)
        self.aig.undo(mark)
        try:
            result = subprocess.run(["yosys-abc", "-c", f"read_blif {path}; strash; orpos; dsat -C "
                                     f"{PROOF_CONFLICTS}"], capture_output=True, text=True,
                                    timeout=PROOF_TIMEOUT).stdout
        except subprocess.TimeoutExpired:
            return "undecided", f"SAT time-out after {PROOF_TIMEOUT} s"
        os.remove(path)
        if re.search(r"^UNSATISFIABLE", result, re.M):
            return "untestable", (f"SAT: miter of {len(pairs)} observed "
                                  f"point{'s' if len(pairs) > 1 else ''} unsatisfiable")
        if re.search(r"^SATISFIABLE", result, re.M):
            return "testable", "SAT: a present state shows a difference"
        return "undecided", "SAT: " + (result.strip().splitlines() or ["no answer"])[-1][:80]


CAPTURE = {}


def prove_one(job):
    tp_en, fault, folder = job
    return fault, CAPTURE[tp_en].prove(fault, folder)


# Simulation

def verilator_build(netlist_folder, folder, count, jobs, optimize):
    command = ["verilator", "--binary", "--timing", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-f", TB_FILES, f"+define+CNM_FAULT_SITES={count}",
               os.path.join(netlist_folder, "cells.v"), os.path.join(folder, "cc_faults.v"),
               "--top-module", TB_TOP, "-Mdir", os.path.join(folder, "verilator"), "-o", "vsim",
               "-j", str(jobs), "--build-jobs", str(jobs),
               "-MAKEFLAGS", f"OPT_FAST={optimize} OPT_SLOW=-O0 OPT_GLOBAL=-O1"]
    env = {key: value for key, value in os.environ.items()
           if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    if run(command, os.path.join(folder, "build.log"), env) != 0:
        sys.exit(f"lbist_faults: Verilator build failed, see {folder}/build.log")
    return os.path.join(folder, "verilator", "vsim")


def grade(binary, folder, faults, tp_en, jobs, name):
    """Detected faults of the list and the load of detection, from parallel runs."""
    shares = [faults[share::jobs] for share in range(jobs)]
    runs = []
    for share, numbers in enumerate(shares):
        stem = os.path.join(folder, f"{name}_{share}")
        with open(stem + ".list", "w") as handle:
            handle.write("".join(f"{number} -1 {number}\n" for number in numbers))
        log = open(stem + ".log", "w")
        runs.append((stem, log, subprocess.Popen(
            [binary, f"+TP_EN={tp_en}", f"+FAULTS={stem}.list", f"+RESULTS={stem}.tsv",
             f"+TEST={name}"], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)))
    results = {}
    for stem, log, process in runs:
        code = process.wait()
        log.close()
        text = open(stem + ".log").read()
        if code != 0 or f"PASS {name}" not in text:
            sys.exit(f"lbist_faults: grading run failed, see {stem}.log")
        for line in open(stem + ".tsv"):
            number, detected, load = line.split()
            results[int(number)] = None if detected == "0" else int(load)
    missing = set(faults) - set(results)
    if missing:
        sys.exit(f"lbist_faults: {len(missing)} faults without a result in {name}")
    text = open(runs[0][0] + ".log").read()
    return results, (re.search(r"faults: settings (.*)", text).group(1),
                     re.search(r"fault-free signature (\w+)", text).group(1))


def synthesize(folder):
    os.makedirs(folder, exist_ok=True)
    synth = os.path.join(folder, "synth")
    if run([SYNTH, MODEL_FILES, synth], os.path.join(folder, "synth.log")) != 0:
        sys.exit(f"lbist_faults: synthesis failed, see {folder}/synth.log")
    return Netlist(synth)


def build(netlist, folder, sites, jobs, optimize):
    netlist.write_instrumented(os.path.join(folder, "cc_faults.v"), sites)
    return verilator_build(os.path.join(folder, "synth"), folder, len(sites), jobs, optimize)


# CI sample

def run_sample(args):
    folder = tempfile.mkdtemp(prefix="lbist-faults-")
    netlist = synthesize(folder)
    lines = [line.rstrip("\n").split("\t") for line in open(os.path.join(ROOT, args.sample))]
    digest = [line[2] for line in lines if line[0] == "# netlist"]
    settings = [line[2] for line in lines if line[0] == "# settings"]
    rows = [line for line in lines if not line[0].startswith("#")]
    if digest != [netlist.digest]:
        print(f"FAIL lbist_faults: the netlist ({netlist.digest}) is not the one of the sample "
              f"({digest}); run make lbist-faults and draw the sample again")
        return 1
    for row in rows:
        if netlist.nets[int(row[0]) // 2] != row[1]:
            print(f"FAIL lbist_faults: fault {row[0]} is not on net {row[1]}")
            return 1

    # Fault sites on the sampled nets only, which keeps the model small
    sites = sorted({int(row[0]) // 2 for row in rows})
    binary = build(netlist, folder, sites, 1, "-O0")
    listing = os.path.join(folder, "sample.list")
    with open(listing, "w") as handle:
        for row in rows:
            local = 2 * sites.index(int(row[0]) // 2) + int(row[0]) % 2
            handle.write(f"{local} {row[3]} {row[0]}\n")
    log = os.path.join(folder, "sample.log")
    code = run([binary, "+TP_EN=1", f"+FAULTS={listing}", "+TEST=lbist_faults_sample_run"], log)
    text = open(log).read()
    print(text, end="")
    if re.findall(r"faults: settings (.*)", text) != settings:
        print(f"FAIL lbist_faults: the settings of the testbench are not those of the sample "
              f"({settings}); run make lbist-faults and draw the sample again")
        return 1
    if code != 0 or "PASS lbist_faults_sample_run" not in text:
        print(f"lbist_faults: sample run failed, files kept in {folder}")
        return 1
    shutil.rmtree(folder)
    return 0


# Full grading

def fault_text(netlist, fault):
    net = fault // 2
    return f"{fault} {netlist.nets[net]} stuck-at-{fault % 2} ({netlist.driver[net]}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/faults")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--sample", help="run the committed sample of this file instead")
    parser.add_argument("--write-sample", action="store_true",
                        help="draw the CI sample from this grading into " + SAMPLE_PATH)
    args = parser.parse_args()
    if args.sample:
        return run_sample(args)

    start = time.time()
    folder = os.path.abspath(os.path.join(ROOT, args.build))
    netlist = synthesize(folder)
    faults = list(range(2 * len(netlist.nets)))
    with open(os.path.join(folder, "faults.tsv"), "w") as handle:
        handle.write("".join(f"{fault_text(netlist, fault)})\n" for fault in faults))
    binary = build(netlist, folder, list(range(len(netlist.nets))), args.jobs, "-O2")
    built = time.time()
    results = {}
    settings = {}
    for tp_en in (1, 0):
        results[tp_en], settings[tp_en] = grade(binary, folder, faults, tp_en, args.jobs,
                                                f"grade_tp{tp_en}")
    graded = time.time()

    # Proofs for every fault left undetected, and for a draw of detected
    # ones, which the prover must refute
    proof_folder = os.path.join(folder, "proofs")
    os.makedirs(proof_folder, exist_ok=True)
    jobs = []
    for tp_en in (1, 0):
        CAPTURE[tp_en] = Capture(netlist, tp_en)
        detected = [fault for fault in faults if results[tp_en][fault] is not None]
        checks = random.Random(SAMPLE_SEED).sample(detected, min(REFUTE_CHECKS, len(detected)))
        jobs += [(tp_en, fault, proof_folder) for fault in faults
                 if results[tp_en][fault] is None or fault in checks]
    with multiprocessing.get_context("fork").Pool(args.jobs) as pool:
        answers = pool.map(prove_one, jobs, chunksize=8)
    proofs = {(job[0], job[1]): answer for job, (fault, answer) in zip(jobs, answers)}
    contradictions = [key for key, answer in proofs.items()
                      if answer[0] == "untestable" and results[key[0]][key[1]] is not None]
    refuted = sum(1 for key, answer in proofs.items()
                  if results[key[0]][key[1]] is not None and answer[0] == "testable")
    checked = sum(1 for key in proofs if results[key[0]][key[1]] is not None)
    proved = time.time()

    # Figures
    total = len(faults)
    figures = {}
    for tp_en in (1, 0):
        kinds = [proofs[tp_en, fault][0] for fault in faults if results[tp_en][fault] is None]
        detected = total - len(kinds)
        untestable = kinds.count("untestable")
        figures[tp_en] = (detected, untestable, kinds.count("undecided"),
                          100.0 * detected / total, 100.0 * detected / (total - untestable))
    lines = [f"Logic BIST stuck-at fault grading of the cache controller model "
             f"(netlist {netlist.digest})", "",
             f"Netlist: {len(netlist.instances)} cells, {len(netlist.nets)} nets "
             f"({sum(1 for d in netlist.driver if d == 'input')} of them model inputs), "
             f"{total} faults.",
             f"Settings: {settings[1][0]}, and TP_EN 0 for the second grading.",
             f"Fault-free signatures: {settings[1][1]} with TP_EN 1 and {settings[0][1]} with "
             "TP_EN 0, each equal to the reference model's.",
             "A fault is dropped at the first load after which its MISR differs from the "
             "fault-free one.",
             "A dropped fault could only return to the fault-free signature by aliasing, with a "
             "probability of about 2^-32.", "",
             "| Figure | TP_EN 1 | TP_EN 0 |", "|---|---|---|"]
    for row, position in (("detected", 0), ("proved untestable", 1), ("proof undecided", 2)):
        lines.append(f"| {row} | {figures[1][position]} | {figures[0][position]} |")
    for row, position in (("coverage over all faults", 3),
                          ("coverage over faults not proved untestable", 4)):
        lines.append(f"| {row} | {figures[1][position]:.2f}% | {figures[0][position]:.2f}% |")
    verdict = "met" if figures[1][4] >= COVERAGE_AIM else "missed"
    lines += ["", f"Aim: {COVERAGE_AIM:.0f}% over the faults not proved untestable with TP_EN 1, "
              f"{verdict} ({figures[1][4]:.2f}%).",
              f"Proof check: {refuted} of {checked} detected faults drawn for the check were "
              "refuted by the prover.", ""]
    if contradictions:
        lines += [f"ERROR: {len(contradictions)} faults both detected and proved untestable: "
                  + ", ".join(f"{fault} (TP_EN {tp_en})" for tp_en, fault in contradictions), ""]

    # Undetected faults, untestable ones by cause
    for tp_en in (1, 0):
        capture = CAPTURE[tp_en]
        by_cause = {key: [] for key, _ in CAUSES}
        open_faults = []
        for fault in faults:
            if results[tp_en][fault] is not None:
                continue
            answer = proofs[tp_en, fault]
            if answer[0] == "untestable":
                by_cause[capture.cause(fault // 2)].append(f"  {fault_text(netlist, fault)}): "
                                                           f"{answer[1]}")
            else:
                open_faults.append(f"  {fault_text(netlist, fault)}, feeds "
                                   f"{capture.fields(fault // 2) or 'ports'}): {answer[0]}, "
                                   f"{answer[1]}")
        lines += [f"Untestable faults with TP_EN {tp_en}, by cause", "",
                  "| Cause | Faults |", "|---|---|"]
        lines += [f"| {text} | {len(by_cause[key])} |" for key, text in CAUSES if by_cause[key]]
        lines.append("")
        for key, text in CAUSES:
            if by_cause[key] and tp_en == 1:
                lines += [f"{text}:"] + by_cause[key] + [""]
        lines += [f"Undetected faults not proved untestable with TP_EN {tp_en}, by net: "
                  f"{len(open_faults)}", ""] + open_faults + [""]

    # CI sample, drawn with a fixed seed from this grading
    sample_rows = ["# Generated by scripts/lbist_faults.py from the full grading "
                   "(make lbist-faults); do not edit", f"# netlist\t\t{netlist.digest}",
                   f"# settings\t\t{settings[1][0]}", "# fault\tnet\tvalue\tdetected\tload"]
    for fault in sorted(random.Random(SAMPLE_SEED).sample(faults, SAMPLE_SIZE)):
        load = results[1][fault]
        sample_rows.append(f"{fault}\t{netlist.nets[fault // 2]}\t{fault % 2}\t"
                           f"{0 if load is None else 1}\t{'-' if load is None else load}")
    sample_path = os.path.join(folder, "fault_sample.tsv")
    with open(sample_path, "w") as handle:
        handle.write("\n".join(sample_rows) + "\n")
    committed = os.path.join(ROOT, SAMPLE_PATH)
    same = os.path.exists(committed) and open(committed).read() == open(sample_path).read()
    if args.write_sample:
        shutil.copy(sample_path, committed)
    lines += [f"CI sample: {SAMPLE_SIZE} faults, {'the same as' if same else 'differs from'} "
              f"{SAMPLE_PATH}{', which is now written' if args.write_sample and not same else ''}.",
              f"Run time: {time.time() - start:.0f} s with {args.jobs} processes (synthesis and "
              f"build {built - start:.0f} s, grading {graded - built:.0f} s, proofs "
              f"{proved - graded:.0f} s)."]
    with open(os.path.join(folder, "report.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if contradictions else 0


if __name__ == "__main__":
    sys.exit(main())
