#!/usr/bin/env python3
# Cuts one unit's activity out of the top-level SAIF dump. The unit's interface signals sit under the
# top's interface instances in the dump, so they are copied in under the unit's own port names
# (alloc.req_valid), which are the names its netlist gives them.
import re
import sys
from pathlib import Path


def read_saif(path):
    header = []
    nets = {}
    stack = []
    in_net = False
    for line in Path(path).read_text().splitlines():
        text = line.strip()
        if text.startswith("(INSTANCE "):
            stack.append(text.split(None, 1)[1])
        elif text == "(NET":
            in_net = True
        elif text == ")":
            if in_net:
                in_net = False
            elif stack:
                stack.pop()
        elif in_net:
            nets.setdefault("/".join(stack), []).append(text)
        elif not stack and text not in ("(SAIFILE", ")") and not text.startswith("//"):
            header.append(text)
    return header, nets


# The dump names a bit of a per-port vector port_cfg[3]\[5\], where the netlist has one flat vector.
def flatten(nets):
    element = re.compile(r"\((\w+)\[(\d+)\]\\\[(\d+)\\\] (.*)")
    widths = {}
    for net in nets:
        found = element.match(net)
        if found:
            name, bit = found.group(1), int(found.group(3))
            widths[name] = max(widths.get(name, 0), bit + 1)
    for net in nets:
        found = element.match(net)
        if found:
            name, index, bit, rest = found.groups()
            net = f"({name}\\[{int(index) * widths[name] + int(bit)}\\] {rest}"
        yield net


def port_bindings(top, instance):
    source = Path(top).read_text()
    found = re.search(rf"\b{instance}\s*\((.*?)\n\s*\);", source, re.DOTALL)
    if not found:
        sys.exit(f"unit_activity: no instance {instance} in {top}")
    return dict(re.findall(r"\.(\w+)\s*\(\s*(\w+)(?:\.\w+)?\s*\)", found.group(1)))


def main():
    if len(sys.argv) != 6:
        sys.exit("usage: unit_activity.py SAIF TOP_SV SCOPE INSTANCE OUTPUT")
    saif, top, scope, instance, output = sys.argv[1:]
    header, nets = read_saif(saif)
    unit = f"{scope}/{instance}"
    if unit not in nets:
        sys.exit(f"unit_activity: no activity of {unit} in {saif}")

    lines = list(nets[unit])
    for port, interface in port_bindings(top, instance).items():
        for net in flatten(nets.get(f"{scope}/{interface}", [])):
            lines.append(f"({port}.{net[1:]}")

    with open(output, "w") as handle:
        handle.write("(SAIFILE\n" + "\n".join(header) + f"\n(INSTANCE {instance}\n(NET\n")
        handle.write("\n".join(lines))
        handle.write("\n)\n)\n)\n")


if __name__ == "__main__":
    main()
