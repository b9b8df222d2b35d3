#!/usr/bin/env python3
"""Own logic of a parent unit as a block of its own, with its children as black boxes around it."""

import argparse
import re
import sys

BUFFER = "BUFx2_ASAP7_75t_R"


def declarations(text):
    widths = {}
    directions = {}
    for kind, msb, lsb, names in re.findall(
        r"^\s*(input|output|wire)\s*(?:\[(\d+):(\d+)\])?\s*([^;]+);", text, re.M
    ):
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        low = min(int(msb), int(lsb)) if msb else None
        for name in names.split(","):
            name = name.strip()
            widths[name] = (width, low)
            if kind != "wire":
                directions[name] = kind
    return widths, directions


def bits_of(expression, widths):
    """Scalar bits of a connection, most significant first."""
    expression = expression.strip()
    if expression.startswith("{"):
        parts = [part.strip() for part in expression[1:-1].split(",")]
    else:
        parts = [expression]
    bits = []
    for part in parts:
        if not part:
            continue
        if re.match(r"^\d+'", part):
            raise SystemExit(f"pnr_shell: constant {part} on a box pin is not handled")
        if part.endswith("]") or part.startswith("\\"):
            bits.append(part)
            continue
        width, low = widths.get(part, (1, None))
        if low is None:
            bits.append(part)
        else:
            bits.extend(f"{part}[{index}]" for index in range(low + width - 1, low - 1, -1))
    return bits


def join(args):
    """The routed shell with its ports to the children turned into wires and the children put back,
    as one flat module with the parent's name and ports, so instance names match the reference."""
    text = open(args.netlist).read()
    shell_name = args.top + "_shell"
    header = re.search(r"module\s+" + re.escape(shell_name) + r"\s*\((.*?)\);", text, re.S)
    if not header:
        raise SystemExit(f"pnr_shell: no module {shell_name} in {args.netlist}")
    ports = [port.strip() for port in header.group(1).split(",")]
    ports = [port for port in ports if port not in ("to_boxes", "from_boxes")]
    end = text.index("endmodule", header.end())
    body = text[header.end():end]
    body, count_to = re.subn(r"^(\s*)output(\s*\[\d+:\d+\]\s*)to_boxes;", r"\1wire\2to_boxes;", body, flags=re.M)
    body, count_from = re.subn(r"^(\s*)input(\s*\[\d+:\d+\]\s*)from_boxes;", r"\1wire\2from_boxes;", body, flags=re.M)
    if count_to + count_from == 0:
        raise SystemExit(f"pnr_shell: {args.netlist} has no ports to the children")
    children = open(args.children).read()
    with open(args.out, "w") as out:
        out.write(text[:header.start()])
        out.write(f"module {args.top}({', '.join(ports)});")
        out.write(body)
        out.write(children)
        out.write(text[end:])
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("step", choices=["split", "join"])
    parser.add_argument("--netlist", required=True, help="parent netlist (split) or routed shell (join)")
    parser.add_argument("--boxes", help="box ports from gatesyn ref")
    parser.add_argument("--top", required=True)
    parser.add_argument("--shell", help="shell to write")
    parser.add_argument("--children", required=True, help="child instances, written by split")
    parser.add_argument("--out", help="parent netlist to write from the routed shell")
    args = parser.parse_args()
    if args.step == "join":
        return join(args)

    # Box ports
    box_text = open(args.boxes).read()
    box_ports = {}
    for name, body in re.findall(r"module\s+(\S+)\s*\(.*?\);(.*?)endmodule", box_text, re.S):
        widths, directions = declarations(body)
        box_ports[name] = {port: (directions[port], widths[port][0]) for port in directions}

    text = open(args.netlist).read()
    header = re.search(r"module\s+" + re.escape(args.top) + r"\s*\((.*?)\);", text, re.S)
    if not header:
        raise SystemExit(f"pnr_shell: no module {args.top} in {args.netlist}")
    end = text.index("endmodule", header.end())
    body = text[header.end():end]
    top_ports = [port.strip() for port in header.group(1).split(",")]
    widths, directions = declarations(body)

    # Box instances
    # A box's parameters are dropped, because the reference has one box for each module
    instance_re = re.compile(r"^  (\S+) (?:#\(.*?\)\) )?(\\\S+ |\S+)\s*\((.*?)\n  \);\n", re.S | re.M)
    instances = []
    kept = []
    last = 0
    for match in instance_re.finditer(body):
        module = match.group(1)
        if module not in box_ports:
            continue
        kept.append(body[last:match.start()])
        last = match.end()
        pins = {}
        for pin, expression in re.findall(r"\.(\w+)\((.*?)\)(?=,\s*\n|\s*$)", match.group(3), re.S):
            pins[pin] = bits_of(expression, widths)
        for pin, (direction, width) in box_ports[module].items():
            if pin in pins and len(pins[pin]) != width:
                raise SystemExit(f"pnr_shell: {match.group(2)}.{pin} has {len(pins[pin])} bits, not {width}")
        instances.append((module, match.group(2).strip(), pins))
    kept.append(body[last:])
    if not instances:
        raise SystemExit("pnr_shell: no box instance in the netlist")

    def top_input(bit):
        name = bit.split("[")[0]
        return directions.get(name) == "input"

    # Ports facing the boxes
    # A net that feeds box inputs leaves the shell once, whatever number of pins it feeds. A box
    # input fed straight from an input of the parent bypasses the shell.
    to_index = {}
    from_index = {}
    connections = []
    for module, name, pins in instances:
        wired = {}
        for pin, (direction, width) in box_ports[module].items():
            bits = pins.get(pin)
            if bits is None:
                wired[pin] = None
                continue
            ends = []
            for bit in bits:
                if direction == "input":
                    if top_input(bit):
                        ends.append(bit)
                    else:
                        to_index.setdefault(bit, len(to_index))
                        ends.append(f"to_boxes[{to_index[bit]}]")
                else:
                    if bit in from_index:
                        raise SystemExit(f"pnr_shell: {bit} is driven by two box pins")
                    from_index[bit] = len(from_index)
                    ends.append(f"from_boxes[{from_index[bit]}]")
            wired[pin] = ends
        connections.append((module, name, wired))

    # Shell
    shell_name = args.top + "_shell"
    port_list = top_ports + (["to_boxes"] if to_index else []) + (["from_boxes"] if from_index else [])
    with open(args.shell, "w") as out:
        out.write(f"// Own logic of {args.top} without its child units, written by pnr_shell.py\n")
        out.write(f"module {shell_name}({', '.join(port_list)});\n")
        if to_index:
            out.write(f"  output [{len(to_index) - 1}:0] to_boxes;\n")
        if from_index:
            out.write(f"  input [{len(from_index) - 1}:0] from_boxes;\n")
        out.write("".join(kept))
        for bit, index in to_index.items():
            out.write(f"  {BUFFER} shell_to_{index} (\n    .A({bit}),\n    .Y(to_boxes[{index}])\n  );\n")
        for bit, index in from_index.items():
            out.write(f"  {BUFFER} shell_from_{index} (\n    .A(from_boxes[{index}]),\n    .Y({bit})\n  );\n")
        out.write("endmodule\n")

    # Children, put back into the routed shell by join
    with open(args.children, "w") as out:
        out.write(f"// Child units of {args.top} around its shell, written by pnr_shell.py\n")
        for module, name, wired in connections:
            pins = []
            for pin, ends in wired.items():
                pins.append(f".{pin}()" if ends is None else f".{pin}({{ {', '.join(ends)} }})")
            out.write(f"  {module} {name} (\n    " + ",\n    ".join(pins) + "\n  );\n")

    print(f"pnr_shell: {len(instances)} boxes, {len(to_index)} ports to them, {len(from_index)} from them")


if __name__ == "__main__":
    sys.exit(main())
