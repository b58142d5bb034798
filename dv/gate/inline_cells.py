import gzip
import re
import sys
from dataclasses import dataclass, field

TOKEN = re.compile(r"[A-Za-z_][A-Za-z0-9_]*|[01]|[!()*+^&|]|\s+")
HEADER = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_]*)\s+(\S.*?)\s*\(\s*$")
CONNECTION = re.compile(r"\s*\.([A-Za-z_][A-Za-z0-9_]*)\s*\((.*)\)\s*,?\s*$")


@dataclass
class Cell:
    outputs: dict = field(default_factory=dict)  # output pin -> function
    state: tuple = ()  # ff state names (IQ, IQN)
    clock: str = ""
    next_state: str = ""


# LIBERTY
def read_liberty(path):
    opener = gzip.open if path.endswith(".gz") else open
    cells, cell, pin, in_ff = {}, None, None, False
    with opener(path, "rt") as text:
        for line in text:
            line = line.strip()
            found = re.match(r"cell\s*\((\S+)\)", line)
            if found:
                cell = cells.setdefault(found.group(1).strip('"'), Cell())
                pin, in_ff = None, False
                continue
            if cell is None:
                continue
            found = re.match(r"pin\s*\((\S+)\)", line)
            if found:
                pin, in_ff = found.group(1).strip('"'), False
                continue
            found = re.match(r"ff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)", line)
            if found:
                cell.state, in_ff, pin = found.groups(), True, None
                continue
            found = re.match(r'(function|clocked_on|next_state)\s*:\s*"(.*)"', line)
            if not found:
                continue
            key, value = found.groups()
            if key == "function" and pin is not None:
                cell.outputs[pin] = value
            elif key == "clocked_on" and in_ff:
                cell.clock = value
            elif key == "next_state" and in_ff:
                cell.next_state = value
    return cells


def expression(function, nets):
    """The Liberty function in Verilog, with pin names replaced by the connected nets."""
    words = []
    for token in TOKEN.findall(function):
        if token.isspace():
            continue
        if token in nets:
            words.append(f"({nets[token]})")
        elif token in "01":
            words.append(f"1'b{token}")
        elif token in "!()^&|":
            words.append({"!": "~"}.get(token, token))
        elif token == "*":
            words.append("&")
        elif token == "+":
            words.append("|")
        else:
            raise ValueError(f"unknown name {token!r} in function {function!r}")
    return " ".join(words)


def net_text(text):
    # An escaped identifier ends at white space, which must be kept.
    text = text.strip()
    return text + " " if text.startswith("\\") else text


# NETLIST
# Instances of cells that no Liberty file defines, such as the RAM macros, are copied unchanged.
def convert(cells, source, out):
    count = 0
    statement = None
    for line in source:
        if statement is None:
            found = HEADER.match(line)
            if found and found.group(1) in cells:
                statement = [found.group(1), {}]
                continue
            out.write(line)
            continue
        if line.strip() == ");":
            write_cell(cells[statement[0]], statement[1], count, out)
            count += 1
            statement = None
            continue
        found = CONNECTION.match(line)
        if not found:
            raise ValueError(f"unparsed line in cell {statement[0]}: {line!r}")
        statement[1][found.group(1)] = net_text(found.group(2))
    if statement is not None:
        raise ValueError("netlist ends inside a cell")
    return count


def write_cell(cell, pins, index, out):
    nets = dict(pins)
    if cell.state:
        state = f"cell_state_{index}"
        out.write(f"  reg {state};\n")
        edge, clock = "posedge", cell.clock
        if clock.startswith("!"):
            edge, clock = "negedge", clock[1:]
        out.write(f"  always @({edge} {pins[clock]}) {state} <= "
                  f"{expression(cell.next_state, pins)};\n")
        nets[cell.state[0]] = state
        nets[cell.state[1]] = f"~{state}"
    for pin, function in cell.outputs.items():
        target = pins.get(pin, "")
        if target:
            out.write(f"  assign {target} = {expression(function, nets)};\n")


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: inline_cells.py OUT.v NETLIST.v LIBERTY... (Liberty files may be gzipped)")
    out_path, netlist, *libraries = sys.argv[1:]
    cells = {}
    for path in libraries:
        cells.update(read_liberty(path))
    for name, cell in cells.items():
        if cell.state and not (cell.clock and cell.next_state):
            raise ValueError(f"{name}: flop without clock or next state")
    with open(netlist) as source, open(out_path, "w") as out:
        count = convert(cells, source, out)
    print(f"inline_cells: {count} cells replaced by their functions")


if __name__ == "__main__":
    main()
