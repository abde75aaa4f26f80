#!/usr/bin/env python3
"""Write plain Verilog models of the standard cells a netlist uses, from the liberty files."""

import argparse
import gzip
import re
import sys

CELL_RE = re.compile(r"\bcell\s*\(\s*\"?([A-Za-z0-9_]+)\"?\s*\)\s*\{")
INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\(",
                         re.M)
KEYWORDS = {"module", "input", "output", "inout", "wire", "reg", "assign", "endmodule"}


def fail(message):
    print(f"cell_models: {message}", file=sys.stderr)
    sys.exit(1)


# LIBERTY READER
class Group:
    def __init__(self, kind, args):
        self.kind = kind
        self.args = args
        self.attrs = {}
        self.groups = []

    def find(self, kind):
        return [group for group in self.groups if group.kind == kind]


TOKEN_RE = re.compile(r'\s+|\\\n|/\*.*?\*/|"(?:[^"\\]|\\.)*"|[(){};:,]|[^\s(){};:,"]+', re.S)


def tokens(text):
    for match in TOKEN_RE.finditer(text):
        token = match.group(0)
        if token.isspace() or token.startswith("/*") or token == "\\\n":
            continue
        yield token


def unquote(token):
    if token.startswith('"'):
        return token[1:-1].replace("\\\n", " ")
    return token


class Tokens:
    def __init__(self, text):
        self.items = list(tokens(text))
        self.position = 0

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else None

    def take(self):
        token = self.peek()
        if token is None:
            raise ValueError("unexpected end of text")
        self.position += 1
        return token


def parse_group(stream, kind, args):
    """Read a group body up to its closing brace."""
    group = Group(kind, args)
    while True:
        name = stream.take()
        if name == "}":
            return group
        token = stream.take()
        if token == ":":
            # a simple attribute holds one value, and its semicolon is optional
            group.attrs[name] = unquote(stream.take())
            if stream.peek() == ";":
                stream.take()
        elif token == "(":
            values = []
            while (token := stream.take()) != ")":
                if token != ",":
                    values.append(unquote(token))
            if stream.peek() == "{":
                stream.take()
                group.groups.append(parse_group(stream, name, values))
            elif stream.peek() == ";":
                stream.take()
        else:
            raise ValueError(f"unexpected {token!r} after {name}")


def read_cells(paths, wanted):
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt", encoding="utf-8") as handle:
            text = handle.read()
        for match in CELL_RE.finditer(text):
            name = match.group(1)
            if name not in wanted or name in cells:
                continue
            depth = 0
            end = match.end() - 1
            for end in range(match.end() - 1, len(text)):
                if text[end] == "{":
                    depth += 1
                elif text[end] == "}":
                    depth -= 1
                    if depth == 0:
                        break
            body = text[match.end():end + 1]
            try:
                cells[name] = (parse_group(Tokens(body), "cell", [name]), path)
            except ValueError as error:
                fail(f"cannot read cell {name} in {path}: {error}")
    return cells


# BOOLEAN FUNCTIONS
# Liberty precedence, lowest first: + and |, then * & and juxtaposition, then
# ^, then the negations ! (prefix) and ' (suffix).
EXPR_RE = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[01]|[!'()+|*&^])")


class Expression:
    def __init__(self, text):
        self.text = text
        self.items = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = EXPR_RE.match(text, position)
            if not match:
                raise ValueError(f"cannot read function {self.text!r}")
            self.items.append(match.group(1))
            position = match.end()
            while position < len(text) and text[position].isspace():
                position += 1
        self.position = 0
        self.tree = self.parse_or()
        if self.position != len(self.items):
            raise ValueError(f"cannot read function {self.text!r}")

    def peek(self):
        return self.items[self.position] if self.position < len(self.items) else None

    def take(self):
        item = self.peek()
        self.position += 1
        return item

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek() in ("+", "|"):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else ("|", terms)

    def parse_and(self):
        factors = [self.parse_xor()]
        while self.peek() is not None and self.peek() not in ("+", "|", ")", "'", "^"):
            if self.peek() in ("*", "&"):
                self.take()
            factors.append(self.parse_xor())
        return factors[0] if len(factors) == 1 else ("&", factors)

    def parse_xor(self):
        terms = [self.parse_not()]
        while self.peek() == "^":
            self.take()
            terms.append(self.parse_not())
        return terms[0] if len(terms) == 1 else ("^", terms)

    def parse_not(self):
        if self.peek() == "!":
            self.take()
            node = ("~", [self.parse_not()])
        else:
            node = self.parse_atom()
        while self.peek() == "'":
            self.take()
            node = ("~", [node])
        return node

    def parse_atom(self):
        item = self.take()
        if item == "(":
            node = self.parse_or()
            if self.take() != ")":
                raise ValueError(f"unbalanced parentheses in {self.text!r}")
            return node
        if item is None or item in "+|*&^')":
            raise ValueError(f"cannot read function {self.text!r}")
        return item

    def names(self, node=None):
        node = self.tree if node is None else node
        if isinstance(node, str):
            return set() if node in ("0", "1") else {node}
        return set().union(*(self.names(child) for child in node[1]))

    def verilog(self, rename=None, node=None):
        rename = rename or {}
        node = self.tree if node is None else node
        if isinstance(node, str):
            if node in ("0", "1"):
                return f"1'b{node}"
            return rename.get(node, node)
        operator, children = node
        if operator == "~":
            return "~" + self.verilog(rename, children[0])
        parts = [self.verilog(rename, child) for child in children]
        return "(" + f" {operator} ".join(parts) + ")"


def edge_of(text, what):
    """An edge control for a single, possibly negated, pin."""
    expression = Expression(text)
    node = expression.tree
    if isinstance(node, str) and node not in ("0", "1"):
        return "posedge", "negedge", node, node
    if isinstance(node, tuple) and node[0] == "~" and isinstance(node[1][0], str):
        pin = node[1][0]
        return "negedge", "posedge", pin, f"!{pin}"
    raise ValueError(f"{what} {text!r} is not a single pin")


# STATE TABLES
def statetable_latch(group, inputs):
    """Return the enable and data of a latch described by a one-state statetable."""
    input_names = group.args[0].split()
    state_names = group.args[1].split()
    if len(state_names) != 1 or set(input_names) - set(inputs):
        raise ValueError(f"statetable {group.args} is not a latch on the cell's inputs")
    rows = []
    for row in group.attrs["table"].split(","):
        fields = [field.split() for field in row.split(":")]
        if len(fields) != 3 or len(fields[0]) != len(input_names):
            raise ValueError(f"cannot read statetable row {row!r}")
        rows.append(fields)

    def matches(pattern, value):
        return pattern == "-" or value in pattern.split("/")

    enable = set()
    data = set()
    count = len(input_names)
    for index in range(2 ** count):
        values = ["H" if index >> (count - 1 - bit) & 1 else "L" for bit in range(count)]
        outcome = set()
        for state in ("L", "H"):
            for pattern, current, following in rows:
                if all(matches(p, v) for p, v in zip(pattern, values)) and matches(current[0], state):
                    outcome.add(following[0])
                    break
            else:
                raise ValueError(f"statetable has no row for {values} with state {state}")
        if outcome == {"N"}:
            continue
        if len(outcome) != 1 or outcome - {"L", "H"}:
            raise ValueError(f"statetable next state {outcome} for {values} is not a latch")
        enable.add(index)
        if outcome == {"H"}:
            data.add(index)
    if not enable:
        raise ValueError("statetable never loads its state")
    all_inputs = set(range(2 ** count))
    # the data only matters where the latch is open
    return (state_names[0], sum_of_products(enable, set(), input_names),
            sum_of_products(data, all_inputs - enable, input_names))


def sum_of_products(ones, dont_care, names):
    """A short sum of products of the minterms in ones, by prime implicants."""
    count = len(names)
    if not ones:
        return "1'b0"
    if len(ones | dont_care) == 2 ** count and ones:
        return "1'b1"
    # an implicant is a (value, mask) pair, with the mask's bits free
    current = {(term, 0) for term in ones | dont_care}
    primes = set()
    while current:
        merged = set()
        used = set()
        for value, mask in current:
            for bit in range(count):
                flag = 1 << bit
                if mask & flag or value & flag:
                    continue
                partner = (value | flag, mask)
                if partner in current:
                    merged.add((value, mask | flag))
                    used.add((value, mask))
                    used.add(partner)
        primes |= current - used
        current = merged

    def covers(implicant, term):
        value, mask = implicant
        return term & ~mask == value

    chosen = []
    left = set(ones)
    while left:
        best = max(sorted(primes), key=lambda p: (len({t for t in left if covers(p, t)}), p[1]))
        chosen.append(best)
        left -= {term for term in left if covers(best, term)}
    products = []
    for value, mask in chosen:
        literals = []
        for position, name in enumerate(names):
            flag = 1 << (count - 1 - position)
            if not mask & flag:
                literals.append(name if value & flag else f"~{name}")
        products.append(" & ".join(literals))
    if len(products) == 1:
        return products[0]
    return " | ".join(f"({product})" if " & " in product else product for product in products)


# MODELS
def cell_model(cell):
    pins = {group.args[0]: group for group in cell.find("pin")}
    inputs = [name for name, pin in pins.items() if pin.attrs.get("direction") == "input"]
    outputs = [name for name, pin in pins.items() if pin.attrs.get("direction") == "output"]
    if not outputs:
        raise ValueError("no output pin")
    body = []
    states = {}

    flops = cell.find("ff")
    latches = cell.find("latch")
    tables = cell.find("statetable")
    if len(flops) + len(latches) + len(tables) > 1:
        raise ValueError("more than one state element")

    for flop in flops:
        state, inverse = flop.args
        states[state] = state
        states[inverse] = f"~{state}"
        clock_edge, _, clock_pin, _ = edge_of(flop.attrs["clocked_on"], "clocked_on")
        next_state = Expression(flop.attrs["next_state"]).verilog()
        asynchronous = []
        for kind, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if kind in flop.attrs:
                assert_edge, release_edge, pin, active = edge_of(flop.attrs[kind], kind)
                asynchronous.append((kind, value, assert_edge, release_edge, pin, active))
        body.append(f"  reg {state};")
        events = [f"{clock_edge} {clock_pin}"] + [f"{a[2]} {a[4]}" for a in asynchronous]
        if len(asynchronous) == 2:
            both = flop.attrs.get("clear_preset_var1")
            if both not in ("L", "H"):
                raise ValueError(f"clear_preset_var1 {both} with clear and preset")
            both_value = "1'b0" if both == "L" else "1'b1"
            # the one whose value the state takes with both held comes first
            first, second = asynchronous if both_value == asynchronous[0][1] else asynchronous[::-1]
            body.append("")
            body.append(f"  always @({' or '.join(events)}) begin")
            body.append(f"    if ({first[5]}) {state} <= {first[1]};")
            body.append(f"    else if ({second[5]}) {state} <= {second[1]};")
            body.append(f"    else {state} <= {next_state};")
            body.append("  end")
            # Releasing one of the two while the other is held gives the state
            # the held one's value. No edge of the first process shows that.
            body.append("")
            body.append(f"  always @({first[3]} {first[4]} or {second[3]} {second[4]}) begin")
            body.append(f"    if ({first[5]}) {state} <= {first[1]};")
            body.append(f"    else if ({second[5]}) {state} <= {second[1]};")
            body.append("  end")
        else:
            body.append("")
            body.append(f"  always_ff @({' or '.join(events)}) begin")
            prefix = "if"
            for _, value, _, _, _, active in asynchronous:
                body.append(f"    {prefix} ({active}) {state} <= {value};")
                prefix = "else if"
            body.append(f"    {'else ' if asynchronous else ''}{state} <= {next_state};")
            body.append("  end")

    for latch in latches:
        state, inverse = latch.args
        states[state] = state
        states[inverse] = f"~{state}"
        if set(latch.attrs) & {"clear", "preset"}:
            raise ValueError("latch with clear or preset")
        enable = Expression(latch.attrs["enable"]).verilog()
        data = Expression(latch.attrs["data_in"]).verilog()
        body.append(f"  reg {state};")
        body.append("")
        body.append("  always_latch begin")
        body.append(f"    if ({enable}) {state} = {data};")
        body.append("  end")

    for table in tables:
        state, enable, data = statetable_latch(table, inputs)
        states[state] = state
        body.append(f"  reg {state};")
        body.append("")
        body.append("  always_latch begin")
        body.append(f"    if ({enable}) {state} = {data};")
        body.append("  end")

    if body:
        body.append("")
    for name in outputs:
        pin = pins[name]
        function = pin.attrs.get("function") or pin.attrs.get("state_function")
        if function is None:
            raise ValueError(f"output {name} has no function")
        expression = Expression(function)
        unknown = expression.names() - set(inputs) - set(states)
        if unknown:
            raise ValueError(f"output {name} reads {sorted(unknown)}")
        body.append(f"  assign {name} = {expression.verilog(states)};")

    return CellModel(inputs, outputs, list(dict.fromkeys(
        value for value in states.values() if not value.startswith("~"))), body)


# a net, a bit of a net or a constant, which needs no parentheses
SIMPLE_RE = re.compile(r"^(?:\\\S+ |[A-Za-z_][A-Za-z0-9_$]*)(?:\s*\[\d+\])?\s*$|^\d+'[bdh][0-9a-fA-F]+$")
NAME_RE = re.compile(r"(?<![\w'$\\])[A-Za-z_][A-Za-z0-9_]*")


class CellModel:
    def __init__(self, inputs, outputs, states, body):
        self.inputs = inputs
        self.outputs = outputs
        self.states = states
        self.body = body

    def module(self, module_name):
        ports = [f"    input  {name}" for name in self.inputs]
        ports += [f"    output {name}" for name in self.outputs]
        return "\n".join([f"module {module_name} ("] + [",\n".join(ports)] + [");"] + self.body
                         + ["endmodule", ""])

    def inline(self, instance, connections):
        """The body for one instance, with its pins replaced by the connected nets."""
        names = {}
        for pin in self.inputs:
            net = connections[pin]
            names[pin] = net if SIMPLE_RE.match(net) else f"({net})"
        for pin in self.outputs:
            if connections.get(pin):
                names[pin] = connections[pin]
        # A state is named after its instance, as an escaped identifier.
        base = instance[1:].rstrip() if instance.startswith("\\") else instance
        for state in self.states:
            names[state] = f"\\{base}.{state} "
        lines = []
        for line in self.body:
            if not line:
                continue
            assigned = re.match(r"^\s*assign\s+(\w+)\s*=", line)
            if assigned and assigned.group(1) not in names:
                continue  # an output left open
            lines.append(NAME_RE.sub(lambda match: names.get(match.group(0), match.group(0)), line))
        return lines


# NETLIST REWRITE
# Each instance of a modelled cell in a netlist is replaced by the model's
# body, with the pins replaced by the connected nets. Verilator inlines small
# modules one instance at a time, and on a netlist of several hundred thousand
# cells that step alone took most of its time.
START_RE = re.compile(r"^(\s*)([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)\s*\(\s*$")
PIN_RE = re.compile(r"^\s*\.([A-Za-z_][A-Za-z0-9_]*)\s*\((.*)\)\s*,?\s*$")


def rewrite_netlist(source, target, models):
    counts = {}
    with open(source, encoding="utf-8") as handle, open(target, "w", encoding="utf-8") as out:
        out.write(f"// Generated by dv/gate/cell_models.py from {source}, with every cell\n"
                  "// instance replaced by its model\n")
        lines = iter(handle)
        for line in lines:
            match = START_RE.match(line)
            if not match or match.group(2) not in models:
                out.write(line)
                continue
            cell = match.group(2)
            instance = match.group(3).strip()
            connections = {}
            for pin_line in lines:
                if re.match(r"^\s*\);\s*$", pin_line):
                    break
                pin = PIN_RE.match(pin_line)
                if not pin:
                    fail(f"cannot read pin {pin_line.strip()!r} of {cell} {instance} in {source}")
                connections[pin.group(1)] = pin.group(2).strip() + (
                    " " if pin.group(2).strip().startswith("\\") else "")
            else:
                fail(f"instance {instance} of {cell} is not closed in {source}")
            model = models[cell]
            unknown = set(connections) - set(model.inputs) - set(model.outputs)
            missing = [pin for pin in model.inputs if not connections.get(pin, "").strip()]
            if unknown or missing:
                fail(f"{cell} {instance} in {source}: unknown pins {sorted(unknown)}, "
                     f"open inputs {missing}")
            for body_line in model.inline(match.group(3), connections):
                out.write(body_line + "\n")
            counts[cell] = counts.get(cell, 0) + 1
    return counts


def inline_wrapper(name, model, module_name):
    """A module around one rewritten instance, for the comparison with the platform's model."""
    lines = [f"module {module_name} ("]
    ports = [f"    input  {pin}" for pin in model.inputs] + [f"    output {pin}" for pin in model.outputs]
    lines += [",\n".join(ports), ");"]
    connections = {}
    # escaped, indexed nets, as the netlists have them
    for pin in model.inputs + model.outputs:
        net = f"\\net.{pin}[0] "
        lines.append(f"  wire {net};")
        connections[pin] = net
    for pin in model.inputs:
        lines.append(f"  assign {connections[pin]} = {pin};")
    for pin in model.outputs:
        lines.append(f"  assign {pin} = {connections[pin]};")
    lines += model.inline(f"\\u_cell.{name}$check ", connections)
    lines += ["endmodule", ""]
    return "\n".join(lines)


def used_cells(paths, suffix):
    used = {}
    for path in paths:
        with open(path, encoding="utf-8") as handle:
            text = handle.read()
        for name in INSTANCE_RE.findall(text):
            if name.endswith(suffix) and name not in KEYWORDS:
                used[name] = used.get(name, 0) + 1
    return used


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--lib", action="extend", nargs="+", required=True,
                        help="liberty files, which may be gzipped")
    parser.add_argument("--netlist", action="extend", nargs="+", required=True,
                        help="netlists and sources whose cell instances are modelled")
    parser.add_argument("--out", required=True, help="the cell models")
    parser.add_argument("--list", required=True, help="the cells, their pins and use counts")
    parser.add_argument("--check-out",
                        help="the models again, with _lean added to their names, and a module "
                             "<cell>_inline around one rewritten instance of each")
    parser.add_argument("--rewrite", nargs=2, action="append", default=[],
                        metavar=("NETLIST", "OUT"),
                        help="write NETLIST to OUT with every cell instance replaced by its model")
    parser.add_argument("--cell-suffix", default="_ASAP7_75t_R")
    args = parser.parse_args()

    used = used_cells(args.netlist, args.cell_suffix)
    if not used:
        fail("no standard cell in the netlists")
    cells = read_cells(args.lib, set(used))
    missing = sorted(set(used) - set(cells))
    if missing:
        fail(f"not in the liberty files: {' '.join(missing)}")

    header = [f"// Generated by dv/gate/cell_models.py from {' '.join(args.lib)}",
              "`timescale 1ns / 1ps", ""]
    models = {}
    rows = []
    for name in sorted(used):
        cell, path = cells[name]
        try:
            models[name] = cell_model(cell)
        except (ValueError, KeyError) as error:
            fail(f"cannot model {name} from {path}: {error}")
        model = models[name]
        rows.append(f"{name} {'sequential' if model.states else 'combinational'} {used[name]} "
                    f"{','.join(model.inputs) or '-'} {','.join(model.outputs)}")
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write("\n".join(header + [models[name].module(name) for name in sorted(models)]))
    with open(args.list, "w", encoding="utf-8") as handle:
        handle.write("\n".join(rows) + "\n")
    if args.check_out:
        with open(args.check_out, "w", encoding="utf-8") as handle:
            handle.write("\n".join(header))
            for name in sorted(models):
                handle.write(models[name].module(name + "_lean") + "\n")
                handle.write(inline_wrapper(name, models[name], name + "_inline") + "\n")
    sequential = sum(1 for model in models.values() if model.states)
    print(f"cell_models: {len(models)} cells ({sequential} sequential, "
          f"{sum(used.values())} instances) in {args.out}")
    for source, target in args.rewrite:
        counts = rewrite_netlist(source, target, models)
        print(f"cell_models: {sum(counts.values())} instances of {len(counts)} cells rewritten "
              f"in {target}")


if __name__ == "__main__":
    main()
