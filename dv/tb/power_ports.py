#!/usr/bin/env python3
"""Write the port lists of the power and replay testbenches from the top's own port declarations."""
import argparse
import pathlib
import re
import sys

PORT = re.compile(r"^\s*(input|output)\s+wire\s*(\[[^\]]+\])?\s*(\w+)\s*,?\s*$")
CLOCK = "clk"
GENERATED = "// written by dv/tb/power_ports.py from the port list of {top}, not edited by hand\n"


class PortError(Exception):
    pass


def read_ports(path, top):
    """Ports of the top as (direction, range text, name), in their order."""
    lines = pathlib.Path(path).read_text().splitlines()
    opening = f"module {top} ("
    if opening not in (line.strip() for line in lines):
        raise PortError(f"{path}: no line '{opening}' opening an ANSI port list")
    first = [line.strip() for line in lines].index(opening) + 1
    ports = []
    for number in range(first, len(lines)):
        line = lines[number].split("//")[0]
        if line.strip() == ");":
            break
        if not line.strip():
            continue
        match = PORT.match(line)
        if not match:
            raise PortError(f"{path}:{number + 1}: port line not understood: {line.strip()}")
        ports.append((match.group(1), (match.group(2) or "").replace(" ", ""), match.group(3)))
    else:
        raise PortError(f"{path}: the port list of {top} does not end")
    names = [name for _, _, name in ports]
    if CLOCK not in names:
        raise PortError(f"{path}: {top} has no port {CLOCK}")
    if len(set(names)) != len(names):
        raise PortError(f"{path}: a port of {top} is declared twice")
    return ports


def netlist_port_names(path, top):
    """Port names of the top module of a synthesized netlist."""
    text = pathlib.Path(path).read_text(errors="replace")
    match = re.search(rf"^\s*module\s+\\?{top}\s*\((.*?)\)\s*;", text, re.MULTILINE | re.DOTALL)
    if not match:
        raise PortError(f"{path}: no module {top}")
    return [name.strip().lstrip("\\") for name in match.group(1).split(",") if name.strip()]


def concatenation(name, signals):
    body = ", \\\n".join(f"    {signal}" for signal in signals)
    return f"`define {name} {{ \\\n{body} \\\n}}\n"


def write_files(ports, top, folder):
    folder.mkdir(parents=True, exist_ok=True)
    note = GENERATED.format(top=top)
    inputs = [name for direction, _, name in ports if direction == "input" and name != CLOCK]
    outputs = [name for direction, _, name in ports if direction == "output"]
    range_width = max(len(width) for _, width, _ in ports)

    # sampled inputs and compared outputs
    (folder / "bln_power_ports.svh").write_text(
        note + concatenation("BLN_POWER_INPUTS", inputs) + "\n" + concatenation("BLN_POWER_OUTPUTS", outputs))

    # ports of the behavioural testbench, after its own first port
    lines = [f"    {direction:6} wire {width:>{range_width}} {name}" for direction, width, name in ports]
    (folder / "bln_rdt_ports.svh").write_text(note + ",\n".join(lines) + "\n")

    # signals of the replay, which drives every input
    lines = []
    for direction, width, name in ports:
        kind = "reg " if direction == "input" else "wire"
        lines.append(f"  {kind} {width:>{range_width}} {name};")
    (folder / "bln_rdt_signals.svh").write_text(note + "\n".join(lines) + "\n")

    # the engine, every port by name
    connections = ",\n".join(f"      .{name}({name})" for _, _, name in ports)
    (folder / "bln_rdt_instance.svh").write_text(note + f"  {top} dut (\n{connections}\n  );\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True, help="file that declares the top")
    parser.add_argument("--top", default="bln_rdt")
    parser.add_argument("--out", help="folder for the includes")
    parser.add_argument("--netlist", help="synthesized netlist whose top must have exactly these ports")
    args = parser.parse_args()

    try:
        ports = read_ports(args.source, args.top)
        if args.out:
            write_files(ports, args.top, pathlib.Path(args.out))
        if args.netlist:
            declared = sorted(name for _, _, name in ports)
            synthesized = sorted(netlist_port_names(args.netlist, args.top))
            if declared != synthesized:
                missing = sorted(set(declared) - set(synthesized))
                extra = sorted(set(synthesized) - set(declared))
                raise PortError(f"{args.netlist}: ports unlike the source, missing {missing}, extra {extra}")
    except (OSError, PortError) as error:
        print(f"power ports: FAIL, {error}")
        return 1
    print(f"power ports: {len(ports)} ports of {args.top} from {args.source}"
          f"{', and the netlist has the same' if args.netlist else ''}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
