#!/usr/bin/env python3

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

WIRE_ALLOWANCE_PS = 200
HOLD_SKEW_PS = 10
TABLE_HEADER = ["block", "port", "direction", "max_ps", "min_ps", "note"]
IDENTIFIER = r"[A-Za-z_][A-Za-z0-9_$]*"
KEYWORDS = {
    "assign", "begin", "end", "for", "generate", "endgenerate", "genvar", "if", "else",
    "input", "output", "inout", "wire", "reg", "localparam", "parameter", "integer",
    "signed", "module", "endmodule",
}


class BudgetError(Exception):
    pass


# BUDGET TABLE
class Row:
    def __init__(self, line, block, port, direction, max_ps, min_ps):
        self.line = line
        self.block = block
        self.port = port
        self.direction = direction
        self.max_ps = max_ps
        self.min_ps = min_ps
        self.used = False

    def rank(self, block, port):
        """Precedence of this row for a port, lower first, or None where it does not apply."""
        if self.block not in (block, "*"):
            return None
        if self.port == port:
            port_rank = 0
        elif fnmatch.fnmatchcase(port, self.port):
            port_rank = 1
        else:
            return None
        return (self.block == "*", port_rank, self.line)


def read_table(path):
    rows = []
    lines = path.read_text().split("\n")
    if lines and lines[-1] == "":
        lines.pop()
    if not lines or lines[0].split("\t") != TABLE_HEADER:
        raise BudgetError(f"{path}:1: the header must be {' '.join(TABLE_HEADER)}")
    for number, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) not in (5, 6):
            raise BudgetError(f"{path}:{number}: expected 5 or 6 tab-separated fields")
        block, port, direction, max_ps, min_ps = fields[:5]
        if not (block == "*" or re.fullmatch(IDENTIFIER, block)):
            raise BudgetError(f"{path}:{number}: block '{block}' is not a module name or *")
        if not re.fullmatch(r"[A-Za-z0-9_*?]+", port):
            raise BudgetError(f"{path}:{number}: port '{port}' is not a name or glob")
        if direction not in ("in", "out"):
            raise BudgetError(f"{path}:{number}: direction must be in or out")
        if not re.fullmatch(r"-?[0-9]+", max_ps) or not re.fullmatch(r"-?[0-9]+", min_ps):
            raise BudgetError(f"{path}:{number}: delays must be whole picoseconds")
        rows.append(Row(number, block, port, direction, int(max_ps), int(min_ps)))
    return rows


def budget(rows, block, port, direction):
    ranked = [(row.rank(block, port), row) for row in rows if row.direction == direction]
    ranked = [(rank, row) for rank, row in ranked if rank is not None]
    if not ranked:
        raise BudgetError(f"{block}.{port}: no row and no default for direction {direction}")
    row = min(ranked, key=lambda item: item[0])[1]
    row.used = True
    return row


def read_period(paths):
    periods = set()
    for path in paths:
        found = re.findall(r"^set clock_period ([0-9]+)\s*$", path.read_text(), re.M)
        if len(found) != 1:
            raise BudgetError(f"{path}: no single 'set clock_period' line")
        periods.add(int(found[0]))
    if len(periods) != 1:
        raise BudgetError(f"the constraint files give different periods: {sorted(periods)}")
    return periods.pop()


# RTL
def expand_list(path, root, include_dirs):
    files = []
    words = []
    for line in path.read_text().split("\n"):
        line = re.sub(r"(//|#).*", "", line)
        words += line.split()
    index = 0
    while index < len(words):
        word = words[index].replace("${CM_ROOT}", str(root))
        if word in ("-f", "-F"):
            index += 1
            name = Path(words[index].replace("${CM_ROOT}", str(root)))
            if word == "-F" and not name.is_absolute():
                name = path.parent / name
            files += expand_list(name, root, include_dirs)
        elif word.startswith("+incdir+"):
            include_dirs += [Path(folder) for folder in word.split("+")[2:] if folder]
        elif word.startswith("-") or word.startswith("+"):
            raise BudgetError(f"{path}: cannot read the option {word}")
        else:
            name = Path(word)
            files.append(name if name.is_absolute() else path.parent / name)
        index += 1
    return files


def strip_text(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    text = re.sub(r"//[^\n]*", " ", text)
    text = re.sub(r"\(\*.*?\*\)", " ", text, flags=re.S)
    return re.sub(r"`include\s+\"[^\"]*\"", " ", text)


def matching(text, start, opening, closing):
    """Index just past the bracket that closes the one at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == opening:
            depth += 1
        elif text[index] == closing:
            depth -= 1
            if depth == 0:
                return index + 1
    raise BudgetError(f"unbalanced {opening}{closing} in '{text[start:start + 60]}'")


def names_in(expression):
    """Identifiers of an expression outside its indexes and ranges."""
    outside = []
    depth = 0
    for char in expression:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0:
            outside.append(char)
    plain = re.sub(r"[0-9]*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+", " ", "".join(outside))
    return set(re.findall(IDENTIFIER, plain)) - KEYWORDS


class Module:
    def __init__(self, name, path, parameters, header, body):
        self.name = name
        self.path = path
        self.parameters = parameters
        self.header = header
        self.body = body
        self.ports = {}
        self.parse_ports()

    def parse_ports(self):
        ansi = re.search(r"\b(input|output|inout)\b", self.header)
        pieces = self.header.split(",") if ansi else self.body.split(";")
        listed = None if ansi else names_in(self.header)
        direction = None
        for piece in pieces:
            piece = piece.strip()
            match = re.match(r"(input|output|inout)\b(.*)", piece, re.S)
            if match:
                direction = match.group(1)
                names = sorted(names_in(match.group(2)))
            elif ansi and direction:
                names = sorted(names_in(piece))
            else:
                continue
            if not names or (ansi and len(names) != 1):
                raise BudgetError(f"{self.path}: cannot read the port declaration '{piece}'")
            for name in names:
                if listed is None or name in listed:
                    self.ports[name] = direction
        if listed is not None and listed != set(self.ports):
            raise BudgetError(f"{self.path}: no direction found for the ports "
                              f"{sorted(listed - set(self.ports))} of {self.name}")
        if not self.ports:
            raise BudgetError(f"{self.path}: module {self.name} has no ports that can be read")
        if "inout" in self.ports.values():
            raise BudgetError(f"{self.path}: module {self.name} has an inout port")


def read_modules(files):
    modules = {}
    for path in files:
        text = strip_text(path.read_text())
        for match in re.finditer(r"\bmodule\s+(" + IDENTIFIER + r")\s*", text):
            index = match.end()
            parameters = ""
            if text[index] == "#":
                start = text.index("(", index)
                index = matching(text, start, "(", ")")
                parameters = text[start:index]
                index = text.index("(", index)
            if text[index] != "(":
                raise BudgetError(f"{path}: cannot read the header of {match.group(1)}")
            end = matching(text, index, "(", ")")
            body_end = text.index("endmodule", end)
            name = match.group(1)
            if name in modules:
                raise BudgetError(f"{path}: module {name} is defined twice")
            modules[name] = (path, parameters, text[index + 1:end - 1], text[end:body_end])
    return modules


def constant_names(text):
    names = set(re.findall(r"\b(?:parameter|localparam|genvar)\b(?:\s+(?:integer|signed))?"
                           r"(?:\s*\[[^\]]*\])?\s+(" + IDENTIFIER + ")", text))
    return names | set(re.findall(r"\bgenvar\s+([^;]*);", text))


class Wrapper:
    """The nets, assignments and instances of a module that holds only wiring."""

    def __init__(self, module, constants):
        self.module = module
        self.nets = set(module.ports)
        self.constants = constants | constant_names(module.parameters + module.body)
        self.assigns = []
        self.instances = []
        self.parse(module.body)

    def parse(self, body):
        text = body.strip()
        if not text.startswith(";"):
            raise BudgetError(f"{self.module.path}: cannot read past the port list")
        text = text[1:]
        while True:
            text = text.strip()
            if not text:
                return
            word = re.match(IDENTIFIER, text)
            if not word:
                raise BudgetError(f"{self.module.path}: cannot read '{text[:60]}'")
            word = word.group(0)
            if word in ("generate", "endgenerate", "end", "else"):
                text = text[len(word):]
                text = re.sub(r"^\s*:\s*" + IDENTIFIER, "", text) if word == "end" else text
            elif word == "begin":
                text = re.sub(r"^begin\s*(:\s*" + IDENTIFIER + ")?", "", text)
            elif word in ("for", "if"):
                start = text.index("(")
                text = text[matching(text, start, "(", ")"):]
            elif word in ("localparam", "parameter", "genvar", "integer", "input", "output"):
                text = text[text.index(";") + 1:]
            elif word == "wire":
                statement, text = text.split(";", 1)
                self.declare(statement)
            elif word == "assign":
                statement, text = text.split(";", 1)
                target, _, source = statement[len("assign"):].partition("=")
                if not source:
                    raise BudgetError(f"{self.module.path}: cannot read '{statement.strip()}'")
                self.assigns.append((names_in(target), names_in(source)))
            else:
                text = self.instance(word, text)

    def declare(self, statement):
        head, _, source = statement.partition("=")
        names = names_in(head[len("wire"):]) - {"signed"}
        if not names:
            raise BudgetError(f"{self.module.path}: cannot read '{statement.strip()}'")
        self.nets |= names
        if source:
            self.assigns.append((names, names_in(source)))

    def instance(self, kind, text):
        match = re.match(IDENTIFIER + r"\s*", text)
        index = match.end()
        if text[index] == "#":
            index = matching(text, text.index("(", index), "(", ")")
        match = re.compile(r"\s*(" + IDENTIFIER + r")\s*(\[[^\]]*\])?\s*\(").match(text, index)
        if not match:
            raise BudgetError(f"{self.module.path}: cannot read '{text[:60]}'")
        end = matching(text, match.end() - 1, "(", ")")
        connections = {}
        inner = text[match.end():end - 1]
        position = 0
        while inner[position:].strip():
            found = re.compile(r"\s*\.(" + IDENTIFIER + r")\s*\(").match(inner, position)
            if not found:
                raise BudgetError(f"{self.module.path}: instance {match.group(1)} is not "
                                  f"connected by name near '{inner[position:position + 40]}'")
            close = matching(inner, found.end() - 1, "(", ")")
            connections[found.group(1)] = inner[found.end():close - 1].strip()
            position = close
            comma = re.compile(r"\s*,").match(inner, position)
            position = comma.end() if comma else position
        rest = text[end:].lstrip()
        if not rest.startswith(";"):
            raise BudgetError(f"{self.module.path}: no ';' after instance {match.group(1)}")
        self.instances.append((kind, match.group(1), connections))
        return rest[1:]


# CONNECTIONS
class Design:
    def __init__(self, modules, constants, top, units, splits):
        self.sources = modules
        self.constants = constants
        self.parsed = {}
        self.top = top
        self.units = set(units)
        self.splits = splits
        self.parent = {}
        self.edges = defaultdict(set)
        self.endpoints = defaultdict(list)
        self.blocks = {}
        self.chip_inputs = set()
        self.chip_outputs = set()
        wrapper = Wrapper(self.module(top), constants)
        self.walk(top, wrapper, None)
        for port, direction in wrapper.module.ports.items():
            net = self.find((top, port))
            (self.chip_inputs if direction == "input" else self.chip_outputs).add(net)

    def module(self, name):
        if name not in self.parsed:
            if name not in self.sources:
                raise BudgetError(f"module {name} is not in the file list")
            self.parsed[name] = Module(name, *self.sources[name])
        return self.parsed[name]

    def find(self, net):
        self.parent.setdefault(net, net)
        while self.parent[net] != net:
            self.parent[net] = self.parent[self.parent[net]]
            net = self.parent[net]
        return net

    def join(self, first, second):
        self.parent[self.find(first)] = self.find(second)

    def walk(self, path, wrapper, blocks):
        for targets, sources in wrapper.assigns:
            for name in targets | sources:
                if name not in wrapper.nets | wrapper.constants:
                    raise BudgetError(f"{wrapper.module.path}: '{name}' is not a net of "
                                      f"{wrapper.module.name}")
            for target in targets - wrapper.constants:
                for source in sources - wrapper.constants:
                    self.edges[(path, source)].add((path, target))
        for kind, name, connections in wrapper.instances:
            child = self.module(kind)
            unknown = set(connections) - set(child.ports)
            if unknown:
                raise BudgetError(f"{path}.{name}: {kind} has no port {sorted(unknown)}")
            if path == self.top and kind in self.splits:
                role, inner = "wrapper", set(self.splits[kind])
            elif path == self.top:
                role, inner = ("block" if kind in self.units else "top logic"), None
            elif kind in blocks:
                role, inner = "block", blocks
            elif any(block in self.reachable(kind) for block in blocks):
                role, inner = "wrapper", blocks
            else:
                raise BudgetError(f"{path}.{name}: {kind} is neither a laid-out block nor "
                                  f"wiring around one")
            ties = {}
            for port, expression in connections.items():
                names = names_in(expression)
                names -= wrapper.constants
                for net in names - wrapper.nets:
                    raise BudgetError(f"{path}.{name}.{port}: '{net}' is not a net of "
                                      f"{wrapper.module.name}")
                ties[port] = "net" if names else ("constant" if expression else "open")
                for net in names:
                    if role == "wrapper":
                        self.join((path, net), (f"{path}.{name}", port))
                    else:
                        self.endpoints[(path, net)].append((kind, f"{path}.{name}", port))
            if role == "wrapper":
                self.walk(f"{path}.{name}", Wrapper(child, self.constants), inner)
            else:
                self.blocks[f"{path}.{name}"] = (kind, role, ties)

    def reachable(self, name):
        found = set()
        pending = [name]
        while pending:
            module = self.module(pending.pop())
            for kind in re.findall(r"^\s*(" + IDENTIFIER + r")\s+(?:#|" + IDENTIFIER + r"\s*\()",
                                   module.body, re.M):
                if kind in self.sources and kind not in found:
                    found.add(kind)
                    pending.append(kind)
        return found

    def classes(self):
        """Endpoints and directed edges between net classes."""
        endpoints = defaultdict(list)
        for net, items in self.endpoints.items():
            endpoints[self.find(net)] += items
        edges = defaultdict(set)
        for net, targets in self.edges.items():
            for target in targets:
                if self.find(net) != self.find(target):
                    edges[self.find(net)].add(self.find(target))
        return endpoints, edges


def spread(start, edges):
    seen = {start}
    pending = [start]
    while pending:
        for net in edges.get(pending.pop(), ()):
            if net not in seen:
                seen.add(net)
                pending.append(net)
    return seen


# CHECK
def check(design, rows, period):
    endpoints, edges = design.classes()
    backward = defaultdict(set)
    for net, targets in edges.items():
        for target in targets:
            backward[target].add(net)
    where = defaultdict(set)
    for net, items in endpoints.items():
        for kind, instance, port in items:
            where[(instance, port)].add(net)
    failures = []
    counts = defaultdict(int)
    pairs = 0
    worst = None
    clock_net = design.find((design.top, "clk"))
    for instance, (kind, role, ties) in sorted(design.blocks.items()):
        module = design.module(kind)
        for port, direction in sorted(module.ports.items()):
            side = "in" if direction == "input" else "out"
            tie = ties.get(port, "open")
            if tie != "net":
                if side == "in" and tie == "open":
                    failures.append(f"{instance}.{port}: input left open")
                counts[f"{tie} {side}put"] += 1
                continue
            nets = where[(instance, port)]
            if port == "clk" or clock_net in nets:
                if not (port == "clk" and nets == {clock_net}):
                    failures.append(f"{instance}.{port}: clk is not on the clock net alone")
                counts["clock"] += 1
                continue
            mine = budget(rows, kind, port, side)
            if side == "in":
                sources = set().union(*(spread(net, backward) for net in nets))
                drivers = [item for source in sources for item in endpoints.get(source, ())
                           if design.module(item[0]).ports[item[2]] == "output"]
                if sources & design.chip_inputs:
                    counts["input from a chip port"] += 1
                elif drivers:
                    counts["border input"] += 1
                else:
                    failures.append(f"{instance}.{port}: no driver found")
                continue
            sinks = set().union(*(spread(net, edges) for net in nets))
            receivers = {item for sink in sinks for item in endpoints.get(sink, ())
                         if design.module(item[0]).ports[item[2]] == "input"}
            if receivers:
                counts["border output"] += 1
            elif sinks & design.chip_outputs:
                counts["output to a chip port"] += 1
            else:
                counts["unread output"] += 1
            for other_kind, other, other_port in sorted(receivers):
                theirs = budget(rows, other_kind, other_port, "in")
                pairs += 1
                setup = mine.max_ps + theirs.max_ps - period - WIRE_ALLOWANCE_PS
                hold = -mine.min_ps - HOLD_SKEW_PS - theirs.min_ps
                name = f"{instance}.{port} -> {other}.{other_port}"
                if setup < 0:
                    failures.append(f"{name}: output max {mine.max_ps} + input max "
                                    f"{theirs.max_ps} is {-setup} ps short of "
                                    f"{period + WIRE_ALLOWANCE_PS}")
                if hold < 0:
                    failures.append(f"{name}: input min {theirs.min_ps} is {-hold} ps above "
                                    f"what output min {mine.min_ps} guarantees")
                if worst is None or min(setup, hold) < worst[0]:
                    worst = (min(setup, hold), name)
    for port, direction in design.module(design.top).ports.items():
        if port != "clk":
            budget(rows, design.top, port, "in" if direction == "input" else "out")
    for row in rows:
        if not row.used:
            failures.append(f"budget table line {row.line}: {row.block} {row.port} "
                            f"{row.direction} matches no port of a block")
    return failures, counts, pairs, worst


def main():
    parser = argparse.ArgumentParser(
        description="Check the port budgets against the borders between laid-out blocks.")
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--sdc", type=Path, action="append", required=True,
                        help="constraint file that sets clock_period, given once each")
    parser.add_argument("--files", type=Path, required=True, help="RTL file list")
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="units of the top, by module")
    parser.add_argument("--split", action="append", default=[],
                        help="UNIT=MODULES for a unit laid out as these modules")
    args = parser.parse_args()
    try:
        splits = {}
        for item in args.split:
            unit, _, blocks = item.partition("=")
            if not blocks.split():
                raise BudgetError(f"--split {item}: no modules")
            splits[unit] = blocks.split()
        rows = read_table(args.table)
        period = read_period(args.sdc)
        root = Path.cwd()
        include_dirs = []
        modules = read_modules(expand_list(args.files, root, include_dirs))
        constants = set()
        for folder in include_dirs:
            for path in sorted(folder.glob("*.vh")):
                constants |= constant_names(strip_text(path.read_text()))
        design = Design(modules, constants, args.top, args.units.split(), splits)
        failures, counts, pairs, worst = check(design, rows, period)
    except (BudgetError, OSError, ValueError) as error:
        print(f"check_budgets: {error}")
        return 1
    for failure in failures:
        print(f"check_budgets: {failure}")
    summary = ", ".join(f"{count} {name}" for name, count in sorted(counts.items()))
    print(f"check_budgets: {len(design.blocks)} blocks, ports: {summary}")
    if worst:
        print(f"check_budgets: {pairs} border pairs, least margin {worst[0]} ps at {worst[1]}")
    if failures or not pairs:
        print("check_budgets: FAILED")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
