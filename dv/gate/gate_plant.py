#!/usr/bin/env python3
"""Copy of a synthesized netlist whose flop behind one output bit has lost its reset."""

import argparse
import re
import sys

OUTPUT_PINS = {"Y", "QN", "Q", "GCLK", "CON", "SN", "H", "L"}
COMBINATIONAL = "_ASAP7_75t_R"
FLOP = "DFF"
STATEFUL = ("DFF", "ICG", "DHL", "DLL", "SDF")
SKIP = "u_reset_sync"
MAX_DEPTH = 4


def squeeze(text):
    return re.sub(r"\s+", "", text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("port", help="output port bit, for example m_axi_req_o[12]")
    parser.add_argument("output")
    args = parser.parse_args()

    with open(args.netlist, encoding="ascii") as handle:
        text = handle.read()

    # Statements of the netlist, with their offsets for the rewrite
    cells = {}
    drivers = {}
    aliases = {}
    instance = re.compile(r"^\s*(\w+)\s+(\\\S+|\w+)\s*\((.*)\)\s*$", re.S)
    pin = re.compile(r"\.(\w+)\s*\(([^()]*)\)")
    start = 0
    for end in (match.start() for match in re.finditer(";", text)):
        statement = text[start:end]
        body = re.sub(r"\(\*.*?\*\)", "", statement, flags=re.S)
        stripped = body.strip()
        if stripped.startswith("assign "):
            left, right = stripped[len("assign "):].split("=", 1)
            aliases[squeeze(left)] = squeeze(right)
        else:
            match = instance.match(body)
            if match and match.group(1) not in ("module", "input", "output", "wire", "reg"):
                name = match.group(2)
                pins = {pin_name: squeeze(net) for pin_name, net in pin.findall(match.group(3))}
                cells[name] = (match.group(1), pins, start, end)
                for pin_name, net in pins.items():
                    if pin_name in OUTPUT_PINS:
                        drivers[net] = name
        start = end + 1

    # Back from the port bit through the gates in front of it to the nearest flop. The
    # reset synchronizer is passed over, because the outputs are gated with its reset.
    found = []
    seen = set()
    port = squeeze(args.port)
    if port.endswith("[0]") and port not in drivers and port not in aliases:
        port = port[:-3]
    level = [(port, [])]
    for _ in range(MAX_DEPTH):
        following = []
        for net, path in level:
            while net in aliases:
                net = aliases[net]
            if net in seen or net not in drivers:
                continue
            seen.add(net)
            name = drivers[net]
            cell_type, pins, _, _ = cells[name]
            if cell_type.startswith(FLOP):
                if SKIP not in name:
                    found.append((name, path + [name]))
            elif cell_type.endswith(COMBINATIONAL) and not cell_type.startswith(STATEFUL):
                following += [(pins[pin_name], path + [name]) for pin_name in sorted(pins)
                              if pin_name not in OUTPUT_PINS]
        if found:
            break
        level = following
    if not found:
        sys.exit(f"gate_plant: no flop within {MAX_DEPTH} cells of {args.port}")
    name, path = sorted(found)[0]

    cell_type, pins, begin, end = cells[name]
    reset_pins = [pin_name for pin_name in ("RESETN", "SETN") if pin_name in pins]
    if not reset_pins:
        sys.exit(f"gate_plant: flop {name} ({cell_type}) has no asynchronous reset")
    statement = text[begin:end]
    for pin_name in reset_pins:
        statement = re.sub(r"\." + pin_name + r"\s*\([^()]*\)", f".{pin_name}(1'b1)", statement)
    with open(args.output, "w", encoding="ascii") as handle:
        handle.write(text[:begin] + statement + text[end:])
    print(f"gate_plant: {args.port} <- {' <- '.join(path)}")
    print(f"gate_plant: {cell_type} {name}: {', '.join(reset_pins)} tied to 1 "
          f"(were {', '.join(pins[p] for p in reset_pins)})")


if __name__ == "__main__":
    main()
