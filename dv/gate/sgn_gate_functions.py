#!/usr/bin/env python3

import gzip
import re
import sys

USAGE = "usage: sgn_gate_functions.py OUTPUT NETLIST LIBERTY..."
TOKEN = re.compile(r"\s*(?:([A-Za-z_][A-Za-z0-9_\[\]]*)|(.))")


# LIBERTY FUNCTIONS
class Expression:
    def __init__(self, text):
        self.tokens = [(name, symbol) for name, symbol in TOKEN.findall(text) if name or symbol.strip()]
        self.position = 0

    def peek(self):
        return self.tokens[self.position] if self.position < len(self.tokens) else ("", "")

    def take(self):
        token = self.peek()
        self.position += 1
        return token

    def parse(self):
        tree = self.parse_or()
        if self.position != len(self.tokens):
            raise ValueError("trailing tokens")
        return tree

    def parse_or(self):
        terms = [self.parse_and()]
        while self.peek()[1] in ("+", "|"):
            self.take()
            terms.append(self.parse_and())
        return terms[0] if len(terms) == 1 else ("|", terms)

    # Liberty also reads two operands side by side as an AND.
    def parse_and(self):
        factors = [self.parse_xor()]
        while True:
            name, symbol = self.peek()
            if symbol in ("*", "&"):
                self.take()
            elif not (name or symbol in ("(", "!")):
                break
            factors.append(self.parse_xor())
        return factors[0] if len(factors) == 1 else ("&", factors)

    def parse_xor(self):
        operands = [self.parse_not()]
        while self.peek()[1] == "^":
            self.take()
            operands.append(self.parse_not())
        return operands[0] if len(operands) == 1 else ("^", operands)

    def parse_not(self):
        if self.peek()[1] == "!":
            self.take()
            return ("~", [self.parse_not()])
        tree = self.parse_primary()
        while self.peek()[1] == "'":
            self.take()
            tree = ("~", [tree])
        return tree

    def parse_primary(self):
        name, symbol = self.take()
        if symbol == "(":
            tree = self.parse_or()
            if self.take()[1] != ")":
                raise ValueError("unbalanced parenthesis")
            return tree
        if name:
            return ("pin", name)
        if symbol in ("0", "1"):
            return ("const", symbol)
        raise ValueError(f"unexpected {symbol!r}")


def pins_of(tree):
    if tree[0] == "pin":
        return {tree[1]}
    if tree[0] == "const":
        return set()
    return set().union(*(pins_of(operand) for operand in tree[1]))


def to_verilog(tree, nets):
    kind, value = tree
    if kind == "pin":
        return nets[value]
    if kind == "const":
        return "1'b" + value
    if kind == "~":
        return "~" + to_verilog(value[0], nets)
    return "(" + f" {kind} ".join(to_verilog(operand, nets) for operand in value) + ")"


# LIBERTY CELLS
# A cell maps each output pin to its function and, for a flop, its state names to the clock and
# next-state functions.
def read_liberty(path, cells):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt") as handle:
        text = re.sub(r"/\*.*?\*/", "", handle.read(), flags=re.S)
    text = text.replace("\\\n", " ")

    stack = []
    cell = None
    for line in text.splitlines():
        line = line.strip()
        group = re.match(r"(\w+)\s*\(([^)]*)\)\s*\{", line)
        if group:
            kind, name = group.group(1), group.group(2).strip().strip('"')
            stack.append((kind, name))
            if kind == "cell" and len(stack) == 2:
                cell = {"outputs": {}, "inputs": set(), "ff": None, "other_state": False}
                cells[name] = cell
            elif cell is not None and len(stack) == 3 and kind == "ff":
                cell["ff"] = {"states": [state.strip() for state in name.split(",")]}
            elif cell is not None and len(stack) == 3 and kind in ("latch", "statetable", "ff_bank", "latch_bank"):
                cell["other_state"] = True
            if line.endswith("}"):
                stack.pop()
            continue
        if line.startswith("}"):
            if stack:
                stack.pop()
            if len(stack) < 2:
                cell = None
            continue
        attribute = re.match(r'(\w+)\s*:\s*"?([^";]*)"?\s*;', line)
        if not attribute or cell is None or len(stack) != 3:
            continue
        key, value = attribute.group(1), attribute.group(2).strip()
        kind, name = stack[-1]
        if kind == "pin" and key == "direction":
            if value == "input":
                cell["inputs"].add(name)
            elif value == "output":
                cell["outputs"].setdefault(name, None)
        elif kind == "pin" and key == "function":
            cell["outputs"][name] = value
        elif kind == "ff" and key in ("clocked_on", "next_state", "clear", "preset"):
            cell["ff"][key] = value


def usable(cell):
    if cell["other_state"] or not cell["outputs"] or None in cell["outputs"].values():
        return False
    flop = cell["ff"]
    return flop is None or ("clear" not in flop and "preset" not in flop and "clocked_on" in flop)


# NETLIST
def instance_name(text):
    return text[1:].rstrip() if text.startswith("\\") else text


def write_cell(output, name, connections, cell):
    # An escaped name ends at white space, so one is kept before the closing parenthesis.
    nets = {pin: f"({net} )" if net else "1'bx" for pin, net in connections.items()}
    for pin in cell["inputs"]:
        nets.setdefault(pin, "1'bx")

    flop = cell["ff"]
    if flop:
        state = f"\\{instance_name(name)}.{flop['states'][0]} "
        clock = to_verilog(Expression(flop["clocked_on"]).parse(), nets)
        data = to_verilog(Expression(flop["next_state"]).parse(), nets)
        output.write(f"  reg {state};\n  always @(posedge {clock}) {state} <= {data};\n")
        nets[flop["states"][0]] = state
        if len(flop["states"]) > 1:
            nets[flop["states"][1]] = f"~{state}"

    for pin, function in cell["outputs"].items():
        net = connections.get(pin)
        if net:
            output.write(f"  assign {net} = {to_verilog(Expression(function).parse(), nets)};\n")


def main():
    if len(sys.argv) < 4:
        sys.exit(USAGE)
    output_path, netlist_path, liberty_paths = sys.argv[1], sys.argv[2], sys.argv[3:]

    cells = {}
    for path in liberty_paths:
        read_liberty(path, cells)

    # Cells without a function (the clock gate and the RAM macros) stay instances for their own models.
    header = re.compile(r"^  ([A-Za-z_]\w*) (\\\S+ |[A-Za-z_]\w*) \($")
    connection = re.compile(r"^    \.(\w+)\((.*)\),?$")
    replaced = {}
    kept = {}
    with open(netlist_path) as netlist, open(output_path, "w") as output:
        block = None
        for line in netlist:
            if block is not None:
                block["lines"].append(line)
                pin = connection.match(line.rstrip("\n"))
                if pin:
                    block["connections"][pin.group(1)] = pin.group(2).strip()
                elif line.strip() == ");":
                    cell = cells.get(block["type"])
                    if cell is not None and usable(cell):
                        write_cell(output, block["name"], block["connections"], cell)
                        replaced[block["type"]] = replaced.get(block["type"], 0) + 1
                    else:
                        output.writelines(block["lines"])
                        kept[block["type"]] = kept.get(block["type"], 0) + 1
                    block = None
                continue
            instance = header.match(line.rstrip("\n"))
            if instance and instance.group(1) not in ("module", "input", "output", "wire", "reg", "assign"):
                block = {"type": instance.group(1), "name": instance.group(2), "connections": {}, "lines": [line]}
                continue
            output.write(line)
        if block is not None:
            sys.exit("sgn_gate_functions: the netlist ends inside an instance")

    print(f"replaced {sum(replaced.values())} cells of {len(replaced)} types by their functions")
    for cell_type, count in sorted(kept.items()):
        print(f"kept {count} instances of {cell_type}")


if __name__ == "__main__":
    main()
