#!/usr/bin/env python3
"""Splits a netlist that keeps its units into one file per module, and writes the eqcheck job of
one module.

  equiv_job.py split NETLIST TOP OUT [SYNTHESIZED]
                                         OUT/<module>/netlist.v for every module, names printed
  equiv_job.py job --top MODULE ...      the job of one module, on standard output

Paths in a job are relative to the build folder, where eqcheck runs.
"""
import argparse
import re
import sys
from pathlib import Path

MODULE_RE = re.compile(r"^module\s+\\?([A-Za-z_][\w$]*)\s*[(;]")


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


OUTPUT_PINS = {"X", "Y", "Q", "Q_N", "GCLK", "L_HI", "L_LO"}
DECLARATION_RE = re.compile(r"^\s*(input|output|inout|wire)\s*(\[(\d+):(\d+)\])?\s*([^;]*);", re.M)
INSTANCE_RE = re.compile(r"^\s*([\w$]+)\s+(\\\S+\s|[\w$\[\].]+)\s*\((.*)\)\s*$", re.S)


def declarations(text):
    """Direction and bits, most significant first, of every port and wire of a module."""
    found = {}
    for kind, _, high, low, names in DECLARATION_RE.findall(text):
        for name in names.split(","):
            name = name.strip()
            if not name:
                continue
            if high:
                step = -1 if int(high) >= int(low) else 1
                bits = [f"{name}[{bit}]" for bit in range(int(high), int(low) + step, step)]
            else:
                bits = [name]
            if kind != "wire" or name not in found:
                found[name] = (kind, bits)
    return found


def pins_of(body):
    """Pin name and connection text of an instance, in order."""
    pins = []
    position = 0
    while True:
        start = body.find(".", position)
        if start < 0:
            return pins
        open_at = body.find("(", start)
        name = body[start + 1:open_at].strip()
        depth, index = 0, open_at
        while True:
            if body[index] == "\\":
                index = body.index(" ", index)
            elif body[index] == "(":
                depth += 1
            elif body[index] == ")":
                depth -= 1
                if depth == 0:
                    break
            index += 1
        pins.append((name, body[open_at + 1:index]))
        position = index + 1


def bits_of(connection, wires):
    """The nets of a connection, one a bit, most significant first."""
    bits = []
    text = connection.strip()
    if text.startswith("{"):
        text = text[1:text.rindex("}")]
    for token in [item.strip() for item in re.split(r",(?![^\[]*\])", text) if item.strip()]:
        if token in wires and len(wires[token][1]) > 1:
            bits += wires[token][1]
        else:
            bits.append(token)
    return bits


def statements(text):
    return [statement for statement in text.split(";")]


def unit_pins(top_text, modules):
    """For every instance of a module in the top: instance, pin, bit index, net, direction."""
    wires = declarations(top_text)
    rows = []
    for statement in statements(top_text):
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) not in modules:
            continue
        ports = declarations(modules[match.group(1)])
        for pin, connection in pins_of(match.group(3)):
            direction, names = ports[pin]
            nets = bits_of(connection, wires)
            if len(nets) != len(names):
                raise SystemExit(f"unparsed connection of {match.group(2).strip()}.{pin}")
            for name, net in zip(names, nets):
                rows.append((match.group(2).strip(), pin, name, net, direction))
    return rows


def read_inside(module_text):
    """Port bits that some cell of the module reads."""
    ports = declarations(module_text)
    read = set()
    for statement in statements(module_text):
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) in ("module", "input", "output", "inout", "wire", "assign"):
            continue
        for pin, connection in pins_of(match.group(3)):
            if pin not in OUTPUT_PINS:
                read.update(bits_of(connection, ports))
    return read


def reconnect_unread(modules, top, synthesized):
    """Box input bits of the top that have lost their driver, tied again as in synthesis.

    The router can leave an input bit of a unit that the unit never reads on a net with no driver.
    That net has no pin of any cell, but eqcheck compares every pin of a black box. Where the unit
    reads the bit nowhere inside, its value cannot matter, so the bit is tied to the same unit
    output or top port as in the synthesized netlist. A bit that is read inside is left as it is,
    and the check then refuses it.
    """
    text = modules[top]
    rows = unit_pins(text, modules)
    ports = declarations(text)
    driven = {bit for kind, bits in ports.values() if kind == "input" for bit in bits}
    driven |= {net for _, _, _, net, direction in rows if direction == "output"}
    for statement in statements(text):
        match = INSTANCE_RE.match(statement)
        if match and match.group(1) not in modules and match.group(1) not in ("module", "wire"):
            for pin, connection in pins_of(match.group(3)):
                if pin in OUTPUT_PINS:
                    driven.add(connection.strip())
    lost = [row for row in rows if row[4] == "input" and row[3] not in driven
            and not re.match(r"\d+'", row[3])]
    if not lost:
        return 0, []
    golden_modules = read_modules(synthesized)
    golden_rows = unit_pins(golden_modules[top], golden_modules)
    golden_net = {(row[0], row[2]): row[3] for row in golden_rows}
    golden_driver = {row[3]: (row[0], row[2]) for row in golden_rows if row[4] == "output"}
    routed_net = {(row[0], row[2]): row[3] for row in rows if row[4] == "output"}
    golden_inputs = {bit for kind, bits in declarations(golden_modules[top]).values()
                     if kind == "input" for bit in bits}
    golden_cells = buffers(golden_modules[top], golden_modules)
    routed_inverters = {net_in: net_out
                        for net_out, (net_in, inverting) in buffers(text, modules).items()
                        if inverting}
    cells_of = dict((row[1], row[0]) for row in unit_cells(text, modules))
    inside = {}
    swaps = {}
    left = []
    for instance, pin, name, net, _ in lost:
        cell = cells_of[instance]
        if cell not in inside:
            inside[cell] = read_inside(modules[cell])
        source = golden_net.get((instance, name))
        if name in inside[cell] or source is None:
            left.append(f"{instance}.{name}")
            continue
        # Back through the buffers and inverters of the synthesized top to a unit or a port
        inverted = False
        while source in golden_cells:
            source, inverting = golden_cells[source]
            inverted ^= inverting
        if source in golden_inputs:
            routed = source
        elif source in golden_driver and golden_driver[source] in routed_net:
            routed = routed_net[golden_driver[source]]
        else:
            routed = None
        if routed is not None and inverted:
            routed = routed_inverters.get(routed)
        if routed is None:
            left.append(f"{instance}.{name}")
        else:
            swaps[(instance, name)] = routed
    modules[top] = rewrite(text, modules, swaps)
    return len(swaps), left


def buffers(text, modules):
    """Output net of each buffer and inverter of a module: its input net and whether it inverts."""
    found = {}
    for statement in statements(text):
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) in modules:
            continue
        kind = re.match(r"sg13g2_(buf|inv)_\d+$", match.group(1))
        if not kind:
            continue
        pins = dict((pin, connection.strip()) for pin, connection in pins_of(match.group(3)))
        output = pins.get("X", pins.get("Y"))
        if output and "A" in pins:
            found[output] = (pins["A"], kind.group(1) == "inv")
    return found


def unit_cells(text, modules):
    found = []
    for statement in statements(text):
        match = INSTANCE_RE.match(statement)
        if match and match.group(1) in modules:
            found.append((match.group(1), match.group(2).strip()))
    return found


def rewrite(text, modules, swaps):
    """The top with the given instance bits connected to other nets."""
    wires = declarations(text)
    parts = statements(text)
    for number, statement in enumerate(parts):
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) not in modules:
            continue
        instance = match.group(2).strip()
        if not any(key[0] == instance for key in swaps):
            continue
        ports = declarations(modules[match.group(1)])
        pins = []
        for pin, connection in pins_of(match.group(3)):
            names = ports[pin][1]
            nets = bits_of(connection, wires)
            if any((instance, name) in swaps for name in names):
                nets = [swaps.get((instance, name), net) for name, net in zip(names, nets)]
                connection = "{" + ", ".join(nets) + "}"
            pins.append(f".{pin}({connection})")
        head = statement[:statement.index(match.group(2)) + len(match.group(2))]
        parts[number] = head + " (" + ", ".join(pins) + ")"
    return ";".join(parts)


def read_modules(netlist):
    modules = {}
    current = None
    with open(netlist) as handle:
        for line in handle:
            if current is None:
                match = MODULE_RE.match(line)
                if match:
                    current = match.group(1)
                    if current in modules:
                        raise SystemExit(f"module {current} written twice in {netlist}")
                    modules[current] = [line]
                elif line.strip() and not line.lstrip().startswith(("//", "/*", "*", "`")):
                    raise SystemExit(f"unparsed line outside a module in {netlist}: {line.rstrip()}")
            else:
                modules[current].append(line)
                if line.startswith("endmodule"):
                    current = None
    if current is not None:
        raise SystemExit(f"module {current} has no endmodule in {netlist}")
    return {name: "".join(text) for name, text in modules.items()}


def split(netlist, top, out, synthesized=None):
    """One file per module. The top keeps only its own text, so its units stay black boxes."""
    modules = read_modules(netlist)
    if top not in modules:
        raise SystemExit(f"no module {top} in {netlist}")
    if synthesized:
        count, left = reconnect_unread(modules, top, synthesized)
        with open(Path(out) / "reconnected.txt", "w") as handle:
            handle.write(f"{count} unit input bits that the unit does not read, tied as in synthesis\n")
            for name in left:
                handle.write(f"left without a driver: {name}\n")
    for name, text in modules.items():
        folder = Path(out) / name
        folder.mkdir(parents=True, exist_ok=True)
        (folder / "netlist.v").write_text(text)
    units = sorted(name for name in modules if name != top)
    print(" ".join(units + [top]))


def job(args):
    folder = f"{args.out}/{args.top}"
    reference = f"{folder}/ref.v"
    boxes = reference + ".boxes"
    # Registers are free (mode replace): synthesis merges and drops registers, so they do not
    # pair one to one. An x of the RTL is not a don't-care unless the job is named for it: the
    # netlist must agree whatever it holds.
    lines = [
        "input_paths:",
        f"  - {quoted([reference, boxes])}",
        f"  - {quoted([f'{folder}/netlist.v', boxes])}",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted([args.lib])}",
        "mode: replace",
        f"golden_x: {'dont_care' if args.x_dont_care else 'free'}",
        "coarse_cells: true",
        f"clock: {quoted(args.clock)}",
    ]
    if args.hints:
        lines.append(f"hints: {quoted(args.hints)}")
    lines += [
        f"report_json: '{folder}/report.json'",
        f"log_file: '{folder}/eqcheck.log'",
        f"budget_wall_s: {args.wall}",
        f"threads: {args.threads}",
    ]
    print("\n".join(lines))


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "split":
        if len(sys.argv) not in (5, 6):
            raise SystemExit("usage: equiv_job.py split NETLIST TOP OUT [SYNTHESIZED_NETLIST]")
        split(*sys.argv[2:])
        return
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["job"])
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", required=True)
    parser.add_argument("--clock", action="append", required=True)
    parser.add_argument("--wall", type=int, required=True)
    parser.add_argument("--threads", type=int, default=1)
    parser.add_argument("--hints", action="append", default=[])
    parser.add_argument("--x-dont-care", action="store_true")
    parser.add_argument("--out", default="syn/equiv")
    job(parser.parse_args())


if __name__ == "__main__":
    main()
