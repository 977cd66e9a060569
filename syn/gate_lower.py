"""A synthesized netlist rewritten for Verilator, each standard cell as one statement."""

import gzip
import re
from dataclasses import dataclass, field

TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!*+^()']|&|\|)")


class LibertyError(Exception):
    pass


@dataclass
class Cell:
    name: str
    directions: dict = field(default_factory=dict)
    functions: dict = field(default_factory=dict)
    state: tuple = ()
    kind: str = "comb"
    storage: dict = field(default_factory=dict)


def tokens(function):
    found = TOKEN.findall(function)
    if "".join(found) != re.sub(r"\s+", "", function):
        raise LibertyError(f"cannot read function {function!r}")
    return found


def to_verilog(function, names):
    """Liberty function as a Verilog expression; names maps each pin or state variable to
    what it becomes. Operands written side by side are ANDed, as in Liberty."""
    out = []
    previous = None
    for token in tokens(function):
        operand_start = token == "(" or token == "!" or token in names or token in "01"
        if previous is not None and operand_start and (previous in names or previous in "01)'"):
            out.append("&")
        if token == "!":
            out.append("~")
        elif token == "*":
            out.append("&")
        elif token == "+":
            out.append("|")
        elif token == "'":
            out[-1:] = ["~(" + out[-1] + ")"]
        elif token in ("0", "1"):
            out.append(f"1'b{token}")
        elif token in names:
            out.append(names[token])
        elif token in "()^&|":
            out.append(token)
        else:
            raise LibertyError(f"unknown name {token} in {function!r}")
        previous = token
    return " ".join(out)


def read_liberty(paths):
    """Pins, functions and flop or latch groups of every cell in the libraries."""
    cells = {}
    for path in paths:
        opener = gzip.open if str(path).endswith(".gz") else open
        with opener(path, "rt") as library:
            depth = 0
            cell = pin = group = None
            for line in library:
                stripped = line.strip()
                match = re.match(r"(cell|pin|ff|latch)\s*\(([^)]*)\)\s*\{", stripped)
                if match:
                    kind, argument = match.groups()
                    if kind == "cell" and depth == 1:
                        cell = Cell(argument.strip().strip('"'))
                        cells[cell.name] = cell
                    elif kind == "pin" and cell and depth == 2:
                        pin = argument.strip().strip('"')
                    elif kind in ("ff", "latch") and cell and depth == 2:
                        cell.kind = kind
                        cell.state = tuple(name.strip() for name in argument.split(","))
                        group = kind
                elif depth == 3 and pin and cell:
                    attribute = re.match(r"(direction|function)\s*:\s*\"?([^\";]*)\"?\s*;", stripped)
                    if attribute and attribute.group(1) == "direction":
                        cell.directions[pin] = attribute.group(2).strip()
                    elif attribute:
                        cell.functions[pin] = attribute.group(2).strip()
                elif depth == 3 and group and cell:
                    attribute = re.match(r"(\w+)\s*:\s*\"?([^\";]*)\"?\s*;", stripped)
                    if attribute:
                        cell.storage[attribute.group(1)] = attribute.group(2).strip()
                depth += line.count("{") - line.count("}")
                if depth <= 3:
                    group = None if depth <= 2 else group
                if depth <= 2:
                    pin = None
                if depth <= 1:
                    cell = None
    return cells


def usable(cell):
    """Every output has a function, and a flop or latch has what it needs to be written."""
    outputs = [pin for pin, direction in cell.directions.items() if direction == "output"]
    if not outputs or any(pin not in cell.functions for pin in outputs):
        return False
    if cell.kind == "ff":
        return "clocked_on" in cell.storage and "next_state" in cell.storage
    if cell.kind == "latch":
        return "enable" in cell.storage and "data_in" in cell.storage
    return True


# Verilator does not run the platform's UDP flops, and with one module per cell instance it
# needs about 10 KB a cell. Each instance becomes an assign of its Liberty function, or a flop
# or latch of its own, on the nets it connects. Macros and the netlist's modules stay instances.
class Lowering:
    """Rewrites the cell instances of one netlist, module by module."""

    CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")

    def __init__(self, cells):
        self.cells = {name: cell for name, cell in cells.items() if usable(cell)}
        self.count = 0

    @staticmethod
    def operand(expression):
        expression = expression.strip()
        if not expression:
            return "1'bx"
        # An escaped name ends at white space
        return f"{expression} " if expression.startswith("\\") else expression

    def constant(self, expression):
        return {"1'h0": 0, "1'b0": 0, "1'h1": 1, "1'b1": 1}.get(expression.strip())

    def instance(self, cell, connections):
        """Statements for one cell instance."""
        cell = self.cells[cell]
        self.count += 1
        pins = {pin: self.operand(connections.get(pin, "")) for pin in cell.directions}
        lines = []
        names = dict(pins)
        if cell.kind in ("ff", "latch"):
            state = f"gate_state_{self.count}"
            names[cell.state[0]] = state
            if len(cell.state) > 1:
                names[cell.state[1]] = f"(~{state})"
            lines.append(f"  reg {state};")
            lines += self.storage(cell, state, pins)
        for pin, function in cell.functions.items():
            if cell.directions.get(pin) != "output":
                continue
            net = connections.get(pin, "").strip()
            if net:
                lines.append(f"  assign {self.operand(net)} = {to_verilog(function, names)};")
        return lines

    def condition(self, cell, attribute, pins):
        """Active-high clear or preset as an expression, or None where it is absent or tied off."""
        function = cell.storage.get(attribute)
        if not function:
            return None
        used = [token for token in tokens(function) if token in pins]
        values = [self.constant(pins[pin]) for pin in used]
        if used and all(value is not None for value in values):
            expression = to_verilog(function, {pin: str(value) for pin, value in zip(used, values)})
            if eval(expression.replace("~", "1-").replace("1'b", "")) == 0:
                return None
        return to_verilog(function, pins)

    def storage(self, cell, state, pins):
        storage = cell.storage
        clear = self.condition(cell, "clear", pins)
        preset = self.condition(cell, "preset", pins)
        if clear and preset and storage.get("clear_preset_var1") not in ("L", "H"):
            raise LibertyError(f"{cell.name}: clear and preset together give {storage.get('clear_preset_var1')}")
        # clear_preset_var1 says which wins when both are active
        branches = []
        if clear:
            branches.append((f"{state}_clear", "1'b0", clear))
        if preset:
            branches.append((f"{state}_preset", "1'b1", preset))
        if clear and preset and storage["clear_preset_var1"] == "H":
            branches.reverse()
        lines = [f"  wire {name} = {expression};" for name, _, expression in branches]

        if cell.kind == "ff":
            clock = storage["clocked_on"].replace(" ", "")
            if re.fullmatch(r"\w+", clock):
                edge = f"posedge {pins[clock]}"
            elif re.fullmatch(r"!\w+", clock):
                edge = f"negedge {pins[clock[1:]]}"
            else:
                raise LibertyError(f"{cell.name}: clock {clock}")
            events = " or ".join([edge] + [f"posedge {name}" for name, _, _ in branches])
            data = to_verilog(storage["next_state"], pins)
            statement = f"{state} <= {data};"
            for name, value, _ in reversed(branches):
                statement = f"if ({name}) {state} <= {value}; else {statement}"
            lines.append(f"  always @({events}) {statement}")
        else:
            enable = to_verilog(storage["enable"], pins)
            data = to_verilog(storage["data_in"], pins)
            statement = f"if ({enable}) {state} = {data};"
            for name, value, _ in reversed(branches):
                statement = f"if ({name}) {state} = {value}; else {statement}"
            lines.append(f"  always @* {statement}")
        return lines

    def lower(self, source, target, header_lines=None):
        """Copy source to target with every cell instance rewritten. header_lines maps a module
        name to lines that go right after its port list."""
        header_lines = header_lines or {}
        instance_start = re.compile(r"^\s+(\w+)\s+(\\\S+|\S+)\s*\($")
        module_start = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
        with open(source) as netlist, open(target, "w") as out:
            pending_header = None
            lines = iter(netlist)
            for line in lines:
                if line.lstrip().startswith("(*") and line.rstrip().endswith("*)"):
                    continue
                module = module_start.match(line)
                if module:
                    pending_header = header_lines.get(module.group(1))
                if pending_header is not None and line.rstrip().endswith(");"):
                    out.write(line)
                    out.writelines(f"{extra}\n" for extra in pending_header)
                    pending_header = None
                    continue
                start = instance_start.match(line)
                if start and start.group(1) in self.cells:
                    connections = {}
                    for inner in lines:
                        if inner.strip() == ");":
                            break
                        connection = self.CONNECTION.match(inner)
                        if not connection:
                            raise LibertyError(f"cannot read connection {inner.strip()!r}")
                        connections[connection.group(1)] = connection.group(2)
                    out.writelines(f"{statement}\n" for statement in self.instance(start.group(1), connections))
                    continue
                out.write(line)
        return self.count
