#!/usr/bin/env python3
"""Cuts the boxes of an eqcheck reference that the routed netlist no longer holds to free inputs."""

import argparse
import gzip
import re
import sys
from pathlib import Path


def read_text(path):
    with open(path, "rb") as handle:
        compressed = handle.read(2) == b"\x1f\x8b"
    if compressed:
        with gzip.open(path, "rt") as handle:
            return handle.read()
    return path.read_text()


def block_body(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "{":
            depth += 1
        elif text[index] == "}":
            depth -= 1
            if depth == 0:
                return text[start:index]
    raise ValueError(f"unbalanced braces after offset {start}")


def liberty_outputs(path):
    """Output pins of each cell of a Liberty file, as {cell: {pin: width}}."""
    text = read_text(path)
    widths = {}
    for match in re.finditer(r"\btype\s*\(\s*(\w+)\s*\)\s*\{", text):
        width = re.search(r"bit_width\s*:\s*(\d+)", block_body(text, match.end() - 1))
        if width:
            widths[match.group(1)] = int(width.group(1))
    cells = {}
    for cell in re.finditer(r"\bcell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{", text):
        body = block_body(text, cell.end() - 1)
        pins = {}
        for pin in re.finditer(r"\b(pin|bus)\s*\(\s*(\w+)\s*\)\s*\{", body):
            pin_body = block_body(body, pin.end() - 1)
            if not re.search(r"direction\s*:\s*output\b", pin_body):
                continue
            if pin.group(1) == "pin":
                pins[pin.group(2)] = 1
            else:
                bus_type = re.search(r"bus_type\s*:\s*\"?(\w+)", pin_body)
                if not bus_type or bus_type.group(1) not in widths:
                    raise ValueError(f"{path}: bus {pin.group(2)} of {cell.group(1)} has no known width")
                pins[pin.group(2)] = widths[bus_type.group(1)]
        cells[cell.group(1)] = pins
    return cells


def module_outputs(path):
    """Output ports of each module of a Verilog file of black boxes, as {module: {port: width}}."""
    modules = {}
    for module in re.finditer(r"^module\s+(\w+)\b(.*?)^endmodule", read_text(path), re.M | re.S):
        ports = {}
        for port in re.finditer(r"^\s*output\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;", module.group(2), re.M):
            msb, lsb = port.group(1), port.group(2)
            ports[port.group(3)] = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        modules[module.group(1)] = ports
    return modules


def instance_names(text, types):
    pattern = r"^\s*(" + "|".join(map(re.escape, types)) + r")\s+(\\\S+|\w+)\s*\("
    return {match.group(2) for match in re.finditer(pattern, text, re.M)}


def add_inputs(text, top, inputs, path):
    header = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not header:
        raise ValueError(f"{path}: no module {top} with a port list")
    ports = header.group(1).rstrip() + "".join(f", {name}" for name, _ in inputs)
    declarations = "".join(f"  input [{width - 1}:0] {name};\n" for name, width in inputs)
    return f"{text[:header.start()]}module {top}({ports});\n{declarations}{text[header.end():].lstrip(chr(10))}"


def copy_stages(arguments, inputs, boxes):
    """The stages as hints, with the cut inputs and the black-box modules the reference has."""
    if not arguments.stages or not arguments.stages_out or not (inputs or re.search(r"^module\b", boxes, re.M)):
        return
    arguments.stages_out.mkdir(parents=True, exist_ok=True)
    for stage in sorted(arguments.stages.iterdir()):
        target = arguments.stages_out / stage.name
        if stage.suffix != ".v":
            target.write_bytes(stage.read_bytes())
            continue
        text = read_text(stage)
        if inputs:
            text = add_inputs(text, arguments.top, inputs, stage)
        target.write_text(text + boxes)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--reference", type=Path, required=True)
    parser.add_argument("--routed", type=Path, required=True)
    parser.add_argument("--boxes", type=Path, help="Verilog of the black-box modules")
    parser.add_argument("--lib", type=Path, action="append", default=[], help="Liberty of a macro")
    parser.add_argument("--list", type=Path, required=True, help="table of the cut boxes")
    parser.add_argument("--stages", type=Path, help="synthesis stages to copy as hints")
    parser.add_argument("--stages-out", type=Path, help="folder of the copied stages")
    arguments = parser.parse_args()

    outputs = {}
    for lib in arguments.lib:
        outputs.update(liberty_outputs(lib))
    if arguments.boxes and arguments.boxes.is_file():
        outputs.update(module_outputs(arguments.boxes))
    if not outputs:
        arguments.list.write_text("")
        copy_stages(arguments, [], "")
        return 0

    reference = read_text(arguments.reference)
    routed = read_text(arguments.routed)
    routed_boxes = instance_names(routed, outputs)

    # Each box of the reference whose instance is gone from the routed netlist
    cut = []
    inputs = []
    pattern = (r"^  (" + "|".join(map(re.escape, outputs)) + r") +(\\\S+ |\w+) *\(\n(.*?)^  \);\n")

    def replace(match):
        cell, name = match.group(1), match.group(2).strip()
        if name in routed_boxes:
            return match.group(0)
        connections = dict(re.findall(r"^\s*\.(\w+)\((.*)\),?$", match.group(3), re.M))
        index = len({row[0] for row in cut})
        assigns = []
        for pin, width in outputs[cell].items():
            net = connections.get(pin, "").strip()
            if not net:
                continue
            if re.match(r"^\d*'", net):
                raise ValueError(f"{name}: output {pin} drives a constant")
            port = f"cut_box_{index}_{pin}"
            inputs.append((port, width))
            assigns.append(f"  assign {net} = {port};\n")
            cut.append((name, cell, pin, port, width))
        if not assigns:
            cut.append((name, cell, "-", "-", 0))
        return "".join(assigns)

    reference = re.sub(pattern, replace, reference, flags=re.M | re.S)
    if inputs:
        reference = add_inputs(reference, arguments.top, inputs, arguments.reference)
        routed = add_inputs(routed, arguments.top, inputs, arguments.routed)
        arguments.reference.write_text(reference)
        arguments.routed.write_text(routed)
    copy_stages(arguments, inputs, arguments.boxes.read_text() if arguments.boxes and arguments.boxes.is_file() else "")
    arguments.list.write_text("".join(f"{name}\t{cell}\t{pin}\t{port}\t{width}\n"
                                      for name, cell, pin, port, width in cut))
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, ValueError) as error:
        print(f"pnr_cut_boxes: {error}", file=sys.stderr)
        sys.exit(1)
