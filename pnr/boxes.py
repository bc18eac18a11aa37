#!/usr/bin/env python3
# Black boxes at the layout's ports

import argparse
import json
import re
import sys
from pathlib import Path

TOKEN = re.compile(r"\\\S+\s(?:\[\d+\])?|[A-Za-z_][\w$]*(?:\[\d+\])?|\d+'[bh][0-9a-fA-FxXzZ]+")
CONNECTION = re.compile(r"^\s*\.(\w+)\((.*)\),?$")


def parse_arguments():
    parser = argparse.ArgumentParser(description="Lift black boxes out of a netlist to its ports, "
                                     "or put them back")
    parser.add_argument("action", choices=["lift", "restore"])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True, help="netlist to write")
    parser.add_argument("--map", required=True, help="record of the lifted pins")
    parser.add_argument("--box", action="append", default=[], help="module of a black box")
    parser.add_argument("--buffer", help="buffer cell, input pin and output pin, for lift")
    return parser.parse_args()


def bits_of(expression):
    return [token.rstrip() if token.endswith(" ") else token
            for token in TOKEN.findall(expression)]


def base_of(net):
    return re.sub(r"\s*\[\d+\]$", "", net).rstrip()


def box_blocks(text, modules):
    names = "|".join(re.escape(module) + r"(?:__[0-9a-f]+)?" for module in modules)
    return list(re.finditer(rf"^  ({names}) (\S+) \(\n(.*?)\n  \);\n", text, re.M | re.S))


def lift(arguments):
    text = Path(arguments.netlist).read_text()
    cell, cell_input, cell_output = arguments.buffer.split()
    blocks = box_blocks(text, arguments.box)
    if not blocks:
        sys.exit(f"boxes: no instance of {', '.join(arguments.box)} in {arguments.netlist}")

    # Find the nets that the rest of the netlist uses
    rest = text
    for block in reversed(blocks):
        rest = rest[:block.start()] + rest[block.end():]
    header = re.search(r"^module (\w+)\s*\((.*?)\);", rest, re.M | re.S)
    top_ports = set(bits_of(header.group(2)))
    clock_ports = {port for port in top_ports if port.endswith("clk_i")}
    used = set()
    for line in rest[header.end():].splitlines():
        if CONNECTION.match(line) or line.lstrip().startswith("assign "):
            used.update(bits_of(line.split("(", 1)[-1] if "(" in line else line[8:]))

    # Take each box pin to ports, but for clocks, constants and nets between boxes alone
    record = {"boxes": [], "ports": []}
    declarations = []
    buffers = []
    box_nets = {}
    for block in blocks:
        module, instance = block.group(1), block.group(2)
        box = {"module": module, "instance": instance, "pins": []}
        for line in block.group(3).splitlines():
            match = CONNECTION.match(line)
            if not match:
                sys.exit(f"boxes: cannot read the connection {line.strip()!r} of {instance}")
            pin, nets = match.group(1), bits_of(match.group(2))
            if pin.endswith("_o"):
                direction = "input"
            elif pin.endswith(("_i", "_ni")):
                direction = "output"
            else:
                sys.exit(f"boxes: pin {pin} of {instance} ends in neither _i nor _o")
            port = re.sub(r"\W", "_", f"{instance}_{pin}")
            lifted = [net for net in nets
                      if not ("'" in net or net in clock_ports or
                              (net not in used and base_of(net) not in top_ports))]
            bits = []
            index = len(lifted)
            for net in nets:
                if "'" in net:
                    bits.append(["constant", net])
                elif net in clock_ports:
                    bits.append(["net", net])
                elif net not in used and base_of(net) not in top_ports:
                    bits.append(["box_net", box_nets.setdefault(net, f"box_net_{len(box_nets)}")])
                else:
                    index -= 1
                    bits.append(["port", f"{port}[{index}]"])
                    if direction == "output":
                        source, sink = net, f"{port}[{index}]"
                    else:
                        source, sink = f"{port}[{index}]", net
                    buffers.append(f"  {cell} lift_{port}_{index} (\n"
                                   f"    .{cell_input}({source}),\n    .{cell_output}({sink})\n  );\n")
            if lifted:
                declarations.append(f"  {direction} [{len(lifted) - 1}:0] {port};\n")
                record["ports"].append(port)
            box["pins"].append({"name": pin, "bits": bits})
        record["boxes"].append(box)
    record["box_nets"] = sorted(box_nets.values())

    # Write the netlist with the boxes taken out and their pins at ports
    ports = ", ".join(record["ports"])
    body = re.sub(r"^  wire (\S+);\n", lambda m: "" if m.group(1) in box_nets else m.group(0),
                  rest[header.end():], flags=re.M)
    body = "\n" + "".join(declarations) + body.replace("\nendmodule", "\n" + "".join(buffers) +
                                                       "endmodule", 1)
    out = rest[:header.start()] + f"module {header.group(1)}({header.group(2)}, {ports});" + body
    Path(arguments.out).write_text(out)
    Path(arguments.map).write_text(json.dumps(record, indent=1) + "\n")
    print(f"boxes: lifted {len(blocks)} boxes to {len(record['ports'])} ports with "
          f"{len(buffers)} buffers, {len(box_nets)} nets join boxes alone")


def restore(arguments):
    text = Path(arguments.netlist).read_text()
    record = json.loads(Path(arguments.map).read_text())
    lifted = set(record["ports"])

    # Take the lifted ports out of the port list and make them wires
    header = re.search(r"^module (\w+)\s*\((.*?)\);", text, re.M | re.S)
    ports = [port.strip() for port in header.group(2).split(",")]
    missing = lifted - set(ports)
    if missing:
        sys.exit(f"boxes: the netlist lacks the ports {', '.join(sorted(missing))}")
    kept = ",\n    ".join(port for port in ports if port not in lifted)
    text = text[:header.start()] + f"module {header.group(1)} ({kept});" + text[header.end():]
    text, count = re.subn(r"^\s*(?:input|output)(\s*\[\d+:\d+\])?\s+(\w+);$",
                          lambda m: f" wire{m.group(1) or ''} {m.group(2)};"
                          if m.group(2) in lifted else m.group(0), text, flags=re.M)

    # Put the boxes back on their pins
    lines = [f" wire {net};\n" for net in record["box_nets"]]
    for box in record["boxes"]:
        pins = []
        for pin in box["pins"]:
            bits = [value for _, value in pin["bits"]]
            pins.append(f"    .{pin['name']}({{ {', '.join(bits)} }})")
        lines.append(f" {box['module']} {box['instance']} (\n" + ",\n".join(pins) + "\n );\n")
    position = text.rindex("endmodule")
    text = text[:position] + "".join(lines) + text[position:]
    Path(arguments.out).write_text(text)
    print(f"boxes: put {len(record['boxes'])} boxes back on {len(lifted)} ports")


def main():
    arguments = parse_arguments()
    if arguments.action == "lift":
        if not arguments.buffer or not arguments.box:
            sys.exit("boxes: lift needs --box and --buffer")
        lift(arguments)
    else:
        restore(arguments)
    return 0


if __name__ == "__main__":
    sys.exit(main())
