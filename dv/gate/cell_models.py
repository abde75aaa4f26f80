#!/usr/bin/env python3
"""Write plain Verilog models of the standard cells a netlist uses, from the liberty files."""

import argparse
import gzip
import io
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


def evaluate(node, values):
    if isinstance(node, str):
        return node == "1" if node in ("0", "1") else values[node]
    operator, children = node
    results = [evaluate(child, values) for child in children]
    if operator == "~":
        return not results[0]
    if operator == "&":
        return all(results)
    if operator == "|":
        return any(results)
    return sum(results) % 2 == 1


def read_once(tree):
    """The function as a formula that reads each pin once, if it has one.

    The liberty files give most functions as sums of products, which read a
    pin in several products. A net folded into such a pin would be copied."""
    names = sorted(set(leaves(tree)))
    if not names or len(names) > 8:
        return tree
    count = len(names)
    table = tuple(evaluate(tree, {name: bool(index >> bit & 1) for bit, name in enumerate(names)})
                  for index in range(2 ** count))
    return decompose(names, table) or tree


def decompose(names, table):
    """A read-once formula of a truth table over names (bit i of the index is names[i])."""
    count = len(names)
    if not any(table):
        return "0"
    if all(table):
        return "1"
    # drop the names the function does not depend on
    for bit in range(count):
        if all(table[index] == table[index | 1 << bit] for index in range(2 ** count)
               if not index & 1 << bit):
            rest = names[:bit] + names[bit + 1:]
            return decompose(rest, tuple(table[index] for index in range(2 ** count)
                                         if not index & 1 << bit))
    if count == 1:
        return names[0] if table == (False, True) else ("~", [names[0]])
    for mask in range(1, 2 ** count - 1, 2):
        first = [bit for bit in range(count) if mask >> bit & 1]
        second = [bit for bit in range(count) if not mask >> bit & 1]

        def index_of(row, column):
            index = 0
            for position, bit in enumerate(first):
                index |= (row >> position & 1) << bit
            for position, bit in enumerate(second):
                index |= (column >> position & 1) << bit
            return index

        rows = [tuple(table[index_of(row, column)] for column in range(2 ** len(second)))
                for row in range(2 ** len(first))]
        zero = tuple([False] * 2 ** len(second))
        one = tuple([True] * 2 ** len(second))
        distinct = set(rows)
        if len(distinct) != 2:
            continue
        for operator, fixed in (("&", zero), ("|", one), ("^", None)):
            if fixed is not None and fixed not in distinct:
                continue
            pattern = rows[0] if fixed is None else next(row for row in distinct if row != fixed)
            if fixed is None and tuple(not value for value in pattern) not in distinct:
                continue
            if operator == "&":
                outer = tuple(row != zero for row in rows)
            elif operator == "|":
                outer = tuple(row == one for row in rows)
            else:
                outer = tuple(row != pattern for row in rows)
            left = decompose([names[bit] for bit in first], outer)
            right = decompose([names[bit] for bit in second], pattern)
            if left is None or right is None:
                continue
            children = []
            for part in (left, right):
                children += part[1] if isinstance(part, tuple) and part[0] == operator else [part]
            return (operator, children)
    return None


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
class Flop:
    """A flop's state, its edges and the branches of its process, on pin names."""

    def __init__(self, state, pins, kind, events, branches, next_state, release):
        self.state = state
        self.pins = pins
        self.kind = kind
        self.events = events
        self.branches = branches
        self.next_state = next_state
        self.release = release


class Latch:
    def __init__(self, state, enable, data):
        self.state = state
        self.enable = enable
        self.data = data


def cell_model(cell):
    pins = {group.args[0]: group for group in cell.find("pin")}
    inputs = [name for name, pin in pins.items() if pin.attrs.get("direction") == "input"]
    outputs = [name for name, pin in pins.items() if pin.attrs.get("direction") == "output"]
    if not outputs:
        raise ValueError("no output pin")
    body = []
    states = {}
    flop = None
    latch = None

    flops = cell.find("ff")
    latches = cell.find("latch")
    tables = cell.find("statetable")
    if len(flops) + len(latches) + len(tables) > 1:
        raise ValueError("more than one state element")

    for group in flops:
        state, inverse = group.args
        states[state] = state
        states[inverse] = f"~{state}"
        clock_edge, _, clock_pin, _ = edge_of(group.attrs["clocked_on"], "clocked_on")
        next_state = Expression(group.attrs["next_state"])
        asynchronous = []
        for kind, value in (("clear", "1'b0"), ("preset", "1'b1")):
            if kind in group.attrs:
                assert_edge, release_edge, pin, active = edge_of(group.attrs[kind], kind)
                asynchronous.append((kind, value, assert_edge, release_edge, pin, active))
        events = " or ".join([f"{clock_edge} {clock_pin}"]
                             + [f"{a[2]} {a[4]}" for a in asynchronous])
        release = None
        if len(asynchronous) == 2:
            both = group.attrs.get("clear_preset_var1")
            if both not in ("L", "H"):
                raise ValueError(f"clear_preset_var1 {both} with clear and preset")
            both_value = "1'b0" if both == "L" else "1'b1"
            # the one whose value the state takes with both held comes first
            if both_value != asynchronous[0][1]:
                asynchronous.reverse()
            # Releasing one of the two while the other is held gives the state
            # the held one's value. No edge of the main process shows that.
            release = " or ".join(f"{a[3]} {a[4]}" for a in asynchronous)
        branches = [(a[5], a[1]) for a in asynchronous]
        flop = Flop(state, [clock_pin] + [a[4] for a in asynchronous],
                    "always" if release else "always_ff", events, branches, next_state, release)
        body.append(f"  reg {state};")
        body += flop_lines(flop, [(state, next_state.verilog())], "  ")

    for group in latches:
        state, inverse = group.args
        states[state] = state
        states[inverse] = f"~{state}"
        if set(group.attrs) & {"clear", "preset"}:
            raise ValueError("latch with clear or preset")
        latch = Latch(state, Expression(group.attrs["enable"]).verilog(),
                      Expression(group.attrs["data_in"]).verilog())

    for table in tables:
        state, enable, data = statetable_latch(table, inputs)
        states[state] = state
        latch = Latch(state, enable, data)

    if latch:
        body.append(f"  reg {latch.state};")
        body += latch_lines(latch, latch.state)

    if body:
        body.append("")
    functions = {}
    for name in outputs:
        pin = pins[name]
        function = pin.attrs.get("function") or pin.attrs.get("state_function")
        if function is None:
            raise ValueError(f"output {name} has no function")
        expression = Expression(function)
        unknown = expression.names() - set(inputs) - set(states)
        if unknown:
            raise ValueError(f"output {name} reads {sorted(unknown)}")
        expression.tree = read_once(expression.tree)
        functions[name] = expression
        body.append(f"  assign {name} = {expression.verilog(states)};")

    return CellModel(inputs, outputs, states, body, functions, flop, latch)


def nets_renamer(rename):
    """A function that writes pin names as the nets in rename."""
    rename = rename or {}
    return lambda text: NAME_RE.sub(lambda match: rename.get(match.group(0), match.group(0)), text)


def flop_lines(flop, members, indent, rename=None):
    """One process, or two, for flops of one kind on the same nets."""
    on_nets = nets_renamer(rename)

    def asynchronous_lines():
        lines = []
        prefix = "if"
        for active, value in flop.branches:
            lines.append(f"{indent}  {prefix} ({on_nets(active)}) begin")
            lines += [f"{indent}    {state} <= {value};" for state, _ in members]
            lines.append(f"{indent}  end")
            prefix = "else if"
        return lines

    lines = [f"{indent}{flop.kind} @({on_nets(flop.events)}) begin"] + asynchronous_lines()
    if flop.branches:
        lines.append(f"{indent}  else begin")
    inner = indent + ("    " if flop.branches else "  ")
    lines += [f"{inner}{state} <= {data};" for state, data in members]
    if flop.branches:
        lines.append(f"{indent}  end")
    lines.append(f"{indent}end")
    if flop.release:
        lines.append(f"{indent}always @({on_nets(flop.release)}) begin")
        lines += asynchronous_lines()
        lines.append(f"{indent}end")
    return lines


def latch_lines(latch, state, rename=None):
    on_nets = nets_renamer(rename)
    load = f"    if ({on_nets(latch.enable)}) {state} = {on_nets(latch.data)};"
    return ["  always_latch begin", load, "  end"]


NAME_RE = re.compile(r"(?<![\w'$\\])[A-Za-z_][A-Za-z0-9_]*")


class CellModel:
    def __init__(self, inputs, outputs, states, body, functions, flop, latch):
        self.inputs = inputs
        self.outputs = outputs
        # the state names of the liberty file, each with its inverse
        self.states = states
        self.body = body
        self.functions = functions
        self.flop = flop
        self.latch = latch

    def module(self, module_name):
        ports = [f"    input  {name}" for name in self.inputs]
        ports += [f"    output {name}" for name in self.outputs]
        return "\n".join([f"module {module_name} ("] + [",\n".join(ports)] + [");"] + self.body
                         + ["endmodule", ""])

    def edge_pins(self):
        """The inputs that a process is sensitive to, which must stay nets."""
        if self.latch:
            return set(self.inputs)
        if self.flop:
            return set(self.flop.pins)
        return set()


# EXPRESSIONS ON NETS
# Verilog precedence of the operators written, highest first
ATOM, NOT, AND, XOR, OR = 5, 4, 3, 2, 1
PRECEDENCE = {"&": AND, "^": XOR, "|": OR}


NAMES = {}


def tree_names(node):
    """The names a function reads, in order of first use."""
    if id(node) not in NAMES:
        if isinstance(node, str):
            names = [] if node in ("0", "1") else [node]
        else:
            names = list(dict.fromkeys(name for child in node[1] for name in tree_names(child)))
        NAMES[id(node)] = (node, names)
    return NAMES[id(node)][1]


USES = {}


def leaves(node):
    if isinstance(node, str):
        return [] if node in ("0", "1") else [node]
    return [name for child in node[1] for name in leaves(child)]


def render(node, values):
    """The text and precedence of a function, with its names given by values."""
    if isinstance(node, str):
        if node in ("0", "1"):
            return f"1'b{node}", ATOM
        return values[node]
    operator, children = node
    if operator == "~":
        text, precedence = render(children[0], values)
        if precedence == NOT:
            # a negated text is ~ before an atom or a parenthesized group
            return text[1:], ATOM
        return ("~" + (text if precedence == ATOM else f"({text})")), NOT
    precedence = PRECEDENCE[operator]
    parts = []
    for child in children:
        text, inner = render(child, values)
        parts.append(text if inner >= precedence else f"({text})")
    return f" {operator} ".join(parts), precedence


# NETLIST REWRITE
# Each instance of a modelled cell is replaced by its model. Verilator inlines
# small modules one instance at a time, which on a netlist of several hundred
# thousand cells took most of its time, and its memory grows with the nets,
# statements and tokens it reads. So a net read by exactly one combinational or
# data input is written into that input's expression, a net that only copies
# another net or a state is written as that net, and flops of one kind on the
# same clock and reset nets share processes. Nets read by a clock, reset or
# latch pin, port nets and nets read outside the modelled cells stay declared.
START_RE = re.compile(r"^(\s*)([A-Za-z_][A-Za-z0-9_]*)\s+(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)\s*\(\s*$")
PIN_RE = re.compile(r"^\s*\.([A-Za-z_][A-Za-z0-9_]*)\s*\((.*)\)\s*,?\s*$")
WIRE_RE = re.compile(r"^\s*wire\s+(\\\S+\s|[A-Za-z_][A-Za-z0-9_$]*)\s*;\s*$")
PORT_RE = re.compile(r"^\s*(?:input|output|inout)\b(.*);\s*$")
COPY_RE = re.compile(r"^\s*assign\s+(\\\S+\s(?:\s*\[\d+\])?|[A-Za-z_][A-Za-z0-9_$]*(?:\s*\[\d+\])?)"
                     r"\s*=\s*(\\\S+\s(?:\s*\[\d+\])?|[A-Za-z_][A-Za-z0-9_$]*(?:\s*\[\d+\])?"
                     r"|\d+'[bh][01]+)\s*;\s*$")
IDENT_RE = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*")
# Verilator's memory grew again with processes of a thousand flops.
FLOP_GROUP = 64
FOLD_DEPTH = 24  # levels of cells folded into one expression


def net_key(text):
    """One spelling for a net: an escaped name ends in one space."""
    text = text.strip()
    if text.startswith("\\"):
        name, _, rest = text.partition(" ")
        rest = re.sub(r"\s+", "", rest)
        return f"{name} {rest}" if rest else f"{name} "
    return re.sub(r"\s+", "", text)


def ident_key(token):
    return f"{token} " if token.startswith("\\") else token


COPY = Expression("A")


class Driver:
    """A modelled cell instance, or a plain assign between two nets (cell None)."""

    def __init__(self, cell, instance, connections):
        self.cell = cell
        self.instance = instance
        self.connections = connections


class ModuleRewrite:
    def __init__(self, header, body, models, source):
        self.models = models
        self.source = source
        self.header = header
        self.keep = []         # declarations, then other statements
        self.scalars = {}      # scalar wire key -> index in keep
        self.ports = set()
        self.pinned = set()
        self.drivers = []
        self.driven = {}       # net key -> (driver, output pin)
        self.readers = {}      # net key -> count of folding inputs
        self.counts = {}
        self.read(body)

    # READ
    def read(self, body):
        lines = iter(body)
        for line in lines:
            if line.lstrip().startswith("(*"):
                continue
            match = START_RE.match(line)
            if match and match.group(2) in self.models:
                cell = match.group(2)
                instance = match.group(3).strip()
                connections = {}
                for pin_line in lines:
                    if re.match(r"^\s*\);\s*$", pin_line):
                        break
                    pin = PIN_RE.match(pin_line)
                    if not pin:
                        fail(f"cannot read pin {pin_line.strip()!r} of {cell} {instance} in "
                             f"{self.source}")
                    connections[pin.group(1)] = pin.group(2).strip()
                else:
                    fail(f"instance {instance} of {cell} is not closed in {self.source}")
                self.add_cell(cell, instance, connections)
                continue
            copy = COPY_RE.match(line)
            if copy:
                self.add_driver(Driver(None, None, {"A": copy.group(2), "Y": copy.group(1)}),
                                ["A"], ["Y"], set())
                continue
            wire = WIRE_RE.match(line)
            if wire:
                self.scalars[net_key(wire.group(1))] = len(self.keep)
                self.keep.append(line)
                continue
            port = PORT_RE.match(line)
            if port:
                self.ports |= {ident_key(token) for token in IDENT_RE.findall(port.group(1))}
                self.keep.append(line)
                continue
            if not re.match(r"^\s*wire\b", line):
                self.pinned |= {ident_key(token) for token in IDENT_RE.findall(line)}
            self.keep.append(line)

    def add_cell(self, cell, instance, connections):
        model = self.models[cell]
        unknown = set(connections) - set(model.inputs) - set(model.outputs)
        missing = [pin for pin in model.inputs if not connections.get(pin, "").strip()]
        if unknown or missing:
            fail(f"{cell} {instance} in {self.source}: unknown pins {sorted(unknown)}, "
                 f"open inputs {missing}")
        self.add_driver(Driver(cell, instance, connections), model.inputs, model.outputs,
                        model.edge_pins())
        self.counts[cell] = self.counts.get(cell, 0) + 1

    def add_driver(self, driver, inputs, outputs, edge_pins):
        self.drivers.append(driver)
        uses = self.uses(driver)
        for pin in inputs:
            key = net_key(driver.connections[pin])
            if pin in edge_pins:
                self.pinned.add(key)
            else:
                # a pin that a function reads twice would copy the folded net twice
                self.readers[key] = self.readers.get(key, 0) + max(uses.get(pin, 0), 1)
        for pin in outputs:
            if driver.connections.get(pin, "").strip():
                key = net_key(driver.connections[pin])
                # a net with two drivers is left alone
                self.driven[key] = None if key in self.driven else (driver, pin)

    def uses(self, driver):
        """How often the functions of a driver read each of its pins."""
        if driver.cell not in USES:
            model = self.models.get(driver.cell)
            trees = [COPY.tree] if model is None else [model.functions[pin].tree
                                                      for pin in model.outputs]
            if model is not None and model.flop:
                trees.append(model.flop.next_state.tree)
            counts = {}
            for tree in trees:
                for name in leaves(tree):
                    counts[name] = counts.get(name, 0) + 1
            USES[driver.cell] = counts
        return USES[driver.cell]

    # FOLD
    def function(self, driver, pin):
        return COPY if driver.cell is None else self.models[driver.cell].functions[pin]

    def candidate(self, key):
        return (key in self.scalars and key not in self.ports and key not in self.pinned
                and self.driven.get(key) is not None and self.readers.get(key, 0) > 0)

    def plan(self):
        self.alias = {}
        self.folded = set()
        for key in self.driven:
            if self.candidate(key) and (self.readers[key] == 1 or self.is_alias(key, set())):
                self.folded.add(key)

    def is_alias(self, key, seen):
        """Whether a net is only another net or a state under a new name."""
        if key in self.alias:
            return self.alias[key]
        if not self.candidate(key) or key in seen:
            return False
        driver, pin = self.driven[key]
        tree = self.function(driver, pin).tree
        result = False
        if isinstance(tree, str) and tree not in ("0", "1"):
            if driver.cell is not None and tree in self.models[driver.cell].states:
                result = True
            else:
                source = net_key(driver.connections[tree])
                seen.add(key)
                result = (not self.candidate(source) or self.readers[source] > 1
                          or self.is_alias(source, seen))
        self.alias[key] = result
        return result

    def state_name(self, driver, state):
        base = driver.instance[1:] if driver.instance.startswith("\\") else driver.instance
        return f"\\{base}.{state} "

    def expression(self, driver, tree, depth, late):
        """Render a function of a driver, with its inputs' nets folded in."""
        values = {}
        states = self.models[driver.cell].states if driver.cell is not None else {}
        for name in tree_names(tree):
            if name in states:
                value = states[name]
                if value.startswith("~"):
                    values[name] = ("~" + self.state_name(driver, value[1:]), NOT)
                else:
                    values[name] = (self.state_name(driver, value), ATOM)
            else:
                values[name] = self.net_value(driver.connections[name], depth, late)
        return render(tree, values)

    def net_value(self, text, depth, late):
        key = net_key(text)
        if key not in self.folded:
            return text.strip() + (" " if text.strip().startswith("\\") else ""), ATOM
        if depth >= FOLD_DEPTH and not self.alias.get(key):
            # too deep: this net is declared after all
            self.folded.discard(key)
            late.append(key)
            return key, ATOM
        driver, pin = self.driven[key]
        return self.expression(driver, self.function(driver, pin).tree, depth + 1, late)

    # WRITE
    def write(self, out):
        self.plan()
        out.write("".join(line + "\n" for line in self.header))
        statements = []
        late = []
        flops = {}
        for driver in self.drivers:
            model = self.models.get(driver.cell)
            outputs = model.outputs if model else ["Y"]
            for pin in outputs:
                net = driver.connections.get(pin, "").strip()
                if not net or net_key(net) in self.folded:
                    continue
                text, _ = self.expression(driver, self.function(driver, pin).tree, 0, late)
                statements.append(f"  assign {net} = {text};")
            if model is None:
                continue
            rename = {pin: self.net_value(driver.connections[pin], 0, late)[0]
                      for pin in model.edge_pins()}
            if model.latch:
                statements += latch_lines(model.latch, self.state_name(driver, model.latch.state),
                                          rename)
            if model.flop:
                data, _ = self.expression(driver, model.flop.next_state.tree, 0, late)
                group = (driver.cell, tuple(sorted(rename.items())))
                flops.setdefault(group, []).append(
                    (self.state_name(driver, model.flop.state), data))
        while late:
            key = late.pop()
            driver, pin = self.driven[key]
            text, _ = self.expression(driver, self.function(driver, pin).tree, 0, late)
            statements.append(f"  assign {key} = {text};")
        folded = {self.scalars[key] for key in self.folded}
        out.write("".join(line + "\n" for index, line in enumerate(self.keep)
                          if index not in folded))
        for driver in self.drivers:
            model = self.models.get(driver.cell)
            if model and (model.flop or model.latch):
                state = model.flop.state if model.flop else model.latch.state
                out.write(f"  reg {self.state_name(driver, state)};\n")
        out.write("".join(line + "\n" for line in statements))
        for (cell, rename), members in flops.items():
            for first in range(0, len(members), FLOP_GROUP):
                lines = flop_lines(self.models[cell].flop, members[first:first + FLOP_GROUP], "  ",
                                   dict(rename))
                out.write("".join(line + "\n" for line in lines))
        return len(self.folded)


def rewrite_lines(lines, out, models, source):
    """Rewrite netlist text, module by module; return the cells rewritten and the nets folded."""
    counts = {}
    folded = 0
    lines = iter(lines)
    for line in lines:
        line = line.rstrip("\n")
        if line.lstrip().startswith("(*"):
            continue
        if not re.match(r"^\s*module\b", line):
            out.write(line + "\n")
            continue
        header = [line]
        while not header[-1].rstrip().endswith(");"):
            header.append(next(lines).rstrip("\n"))
        body = []
        for body_line in lines:
            body_line = body_line.rstrip("\n")
            if re.match(r"^\s*endmodule\b", body_line):
                break
            body.append(body_line)
        else:
            fail(f"module {line.strip()} is not closed in {source}")
        module = ModuleRewrite(header, body, models, source)
        folded += module.write(out)
        out.write(body_line + "\n")
        for cell, count in module.counts.items():
            counts[cell] = counts.get(cell, 0) + count
    return counts, folded


def rewrite_netlist(source, target, models):
    with open(source, encoding="utf-8") as handle, open(target, "w", encoding="utf-8") as out:
        out.write(f"// Generated by dv/gate/cell_models.py from {source}, with every cell\n"
                  "// instance replaced by its model\n")
        return rewrite_lines(handle, out, models, source)


def inline_wrapper(name, model, module_name):
    """A module around one rewritten instance, for the comparison with the platform's model."""
    lines = [f"module {module_name} ({', '.join(model.inputs + model.outputs)});"]
    for pin in model.inputs:
        lines.append(f"  input {pin};")
    for pin in model.outputs:
        lines.append(f"  output {pin};")
    # escaped, indexed nets, as the netlists have them, joined to the ports by
    # plain assigns, so that the rewrite folds them as it folds nets between cells
    for pin in model.inputs + model.outputs:
        lines.append(f"  wire \\net.{pin}[0] ;")
    for pin in model.inputs:
        lines.append(f"  assign \\net.{pin}[0]  = {pin};")
    for pin in model.outputs:
        lines.append(f"  assign {pin} = \\net.{pin}[0] ;")
    lines.append(f"  {name} \\u_cell.{name}$check  (")
    pins = [f"    .{pin}(\\net.{pin}[0] )" for pin in model.inputs + model.outputs]
    lines += [",\n".join(pins), "  );", "endmodule"]
    out = io.StringIO()
    rewrite_lines("\n".join(lines).split("\n"), out, {name: model}, module_name)
    return out.getvalue()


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
    # chains of copied nets are followed recursively
    sys.setrecursionlimit(20000)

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
        counts, folded = rewrite_netlist(source, target, models)
        print(f"cell_models: {sum(counts.values())} instances of {len(counts)} cells rewritten "
              f"in {target}, {folded} nets folded")


if __name__ == "__main__":
    main()
