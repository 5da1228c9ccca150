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


TIE_CELLS = {"sg13g2_tielo": ("L_LO", 0), "sg13g2_tiehi": ("L_HI", 1)}
LITERAL_RE = re.compile(r"1'[bh]([01])$")
ASSIGN_RE = re.compile(r"\s*assign\s+(\\\S+\s|[\w$\[\]]+)\s*=\s*(.*\S)\s*$", re.S)


def bit_name(token, wires):
    """A net of a connection by its bit name, also where a one-bit vector is named whole."""
    token = token.strip()
    if token in wires and len(wires[token][1]) == 1:
        return wires[token][1][0]
    return token


def cell_drivers(text, modules=()):
    """Net driven by each output pin of a cell of a module: the cell and the pin."""
    wires = declarations(text)
    found = {}
    for statement in statements(text):
        assign = ASSIGN_RE.match(statement)
        if assign:
            found[bit_name(assign.group(1), wires)] = ("assign", None, assign.group(2).strip())
            continue
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) in modules or match.group(1) in (
                "module", "input", "output", "inout", "wire"):
            continue
        for pin, connection in pins_of(match.group(3)):
            if pin in OUTPUT_PINS:
                found[bit_name(connection, wires)] = (match.group(1), match.group(2).strip(), pin)
    return found


def constant_tracer(text, modules=()):
    """For a module, a function that gives the value a net takes from a tie cell or a literal,
    followed back through buffers and inverters, or None."""
    wires = declarations(text)
    drivers = cell_drivers(text, modules)
    through = {bit_name(output, wires): (bit_name(source, wires), inverting)
               for output, (source, inverting) in buffers(text, modules).items()}
    # A plain assign passes its net on, or its complement
    for output, (cell, _, source) in drivers.items():
        plain = re.fullmatch(r"(~?)\s*(\\\S+|[\w$]+(?:\[\d+\])?|1'[bh][01])", source or "")
        if cell == "assign" and plain:
            through[output] = (bit_name(plain.group(2), wires), plain.group(1) == "~")

    def constant(net):
        net = bit_name(net, wires)
        inverted = 0
        seen = set()
        while net in through and net not in seen:
            seen.add(net)
            net, inverting = through[net]
            inverted ^= inverting
        literal = LITERAL_RE.match(net)
        if literal:
            return int(literal.group(1)) ^ inverted
        cell, _, pin = drivers.get(net, (None, None, None))
        if cell in TIE_CELLS and TIE_CELLS[cell][0] == pin:
            return TIE_CELLS[cell][1] ^ inverted
        return None
    return constant


def top_reads(text, modules):
    """Nets of the top that something reads: a pin of a cell, an input pin of a unit, an output
    port or an assign."""
    wires = declarations(text)
    read = {bit for kind, bits in wires.values() if kind in ("output", "inout") for bit in bits}
    read |= {bit_name(net, wires) for _, _, _, net, direction in unit_pins(text, modules)
             if direction != "output"}
    for statement in statements(text):
        if re.match(r"\s*assign\b", statement):
            names = re.findall(r"\\\S+|[\w$]+(?:\[\d+\])?", statement)
            read |= {bit_name(name, wires) for name in names}
            continue
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) in modules or match.group(1) in ("module", "wire"):
            continue
        for pin, connection in pins_of(match.group(3)):
            if pin not in OUTPUT_PINS:
                read |= {bit_name(net, wires) for net in bits_of(connection, wires)}
    return read


def unique_name(text, stem, taken):
    number = len(taken)
    while f"{stem}{number}" in text or f"{stem}{number}" in taken:
        number += 1
    taken.add(f"{stem}{number}")
    return f"{stem}{number}"


def tie_unread_outputs(modules, top, golden_modules):
    """Unit output bits that have lost their driver and that nothing reads, driven as in synthesis.

    Where the top leaves a unit output bit unread (its pin on an unconnected net, or no pin at
    all), the router can remove the bit's driver inside the unit, and eqcheck refuses an output
    without a source. The split first checks in the routed top that no cell, no unit input, no
    port and no assign reads the net of the bit. It then follows the bit's driver in the
    synthesized module back through buffers and inverters, and where that ends at a tie cell or a
    literal it drives the bit of the routed module with a tie cell of that value. A bit that no cell
    reads cannot change any observable output, so tying it as in synthesis hides nothing. A bit
    that is read, or whose synthesized driver is not a constant, is left as it is, and the unit's
    job then fails.
    """
    text = modules[top]
    read = top_reads(text, modules)
    wires = declarations(text)
    nets = {}
    for instance, _, name, net, direction in unit_pins(text, modules):
        if direction == "output":
            nets[(instance, name)] = bit_name(net, wires)
    instances = {}
    for cell, instance in unit_cells(text, modules):
        instances.setdefault(cell, []).append(instance)
    tied = {}
    left = []
    for cell in sorted(instances):
        ports = declarations(modules[cell])
        driven = set(cell_drivers(modules[cell]))
        constant = constant_tracer(golden_modules[cell]) if cell in golden_modules else None
        lost = [bit for kind, bits in ports.values() if kind == "output" for bit in bits
                if bit not in driven]
        ties = []
        taken = set()
        for bit in lost:
            if any(nets.get((instance, bit)) in read for instance in instances[cell]):
                left.append(f"{cell}.{bit} (read in the top)")
                continue
            value = constant(bit) if constant else None
            if value is None:
                left.append(f"{cell}.{bit} (no constant in synthesis)")
                continue
            kind = "sg13g2_tiehi" if value else "sg13g2_tielo"
            name = unique_name(modules[cell], "tie_unread_", taken)
            ties.append(f"  {kind} {name} (.{TIE_CELLS[kind][0]}({bit}));\n")
            tied.setdefault(cell, []).append((bit, value))
        if ties:
            end = modules[cell].rindex("endmodule")
            modules[cell] = modules[cell][:end] + "".join(ties) + modules[cell][end:]
    return tied, left


def bit_ranges(bits):
    """Bits and their values as ranges of one port and one value: name[high:low]=value."""
    groups = []
    for bit, value in bits:
        match = re.match(r"(.*)\[(\d+)\]$", bit)
        name, index = (match.group(1), int(match.group(2))) if match else (bit, None)
        last = groups[-1] if groups else None
        if (last and index is not None and last[0] == name and last[3] == value
                and last[2] is not None and abs(last[2] - index) == 1
                and (last[1] == last[2] or (last[1] - last[2]) * (last[2] - index) > 0)):
            last[2] = index
        else:
            groups.append([name, index, index, value])
    text = []
    for name, first, last, value in groups:
        if first is None:
            text.append(f"{name}={value}")
        elif first == last:
            text.append(f"{name}[{first}]={value}")
        else:
            text.append(f"{name}[{first}:{last}]={value}")
    return " ".join(text)


def reconnect_unread(modules, top, synthesized, tied=None):
    """Box input bits of the top that have lost their driver, tied again as in synthesis.

    The router can leave an input bit of a unit that the unit never reads on a net with no driver.
    That net has no pin of any cell, but eqcheck compares every pin of a black box. Where the unit
    reads the bit nowhere inside, its value cannot matter, so the bit is tied to the same unit
    output or top port as in the synthesized netlist. A bit that is read inside is left as it is,
    and the check then refuses it.

    Two more sources are followed. Where the synthesized source is a unit output bit that
    tie_unread_outputs drove again (tied, by module) and whose pin the routed top leaves open, the
    pin is connected to a new wire and the input bit is moved onto it, so that both sides of the
    top's job join the same pins. Where the source is a constant of the synthesized top, the bit
    is moved onto a new tie cell of that value. The net that lost its driver is never given one,
    so a cell of the top that still reads it is refused as before.
    """
    tied = tied or {}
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
        return 0, [], []
    golden_modules = read_modules(synthesized)
    golden_rows = unit_pins(golden_modules[top], golden_modules)
    golden_net = {(row[0], row[2]): row[3] for row in golden_rows}
    golden_driver = {row[3]: (row[0], row[2]) for row in golden_rows if row[4] == "output"}
    routed_net = {(row[0], row[2]): row[3] for row in rows if row[4] == "output"}
    golden_inputs = {bit for kind, bits in declarations(golden_modules[top]).values()
                     if kind == "input" for bit in bits}
    golden_cells = buffers(golden_modules[top], golden_modules)
    golden_constant = constant_tracer(golden_modules[top], golden_modules)
    routed_inverters = {net_in: net_out
                        for net_out, (net_in, inverting) in buffers(text, modules).items()
                        if inverting}
    cells_of = dict((row[1], row[0]) for row in unit_cells(text, modules))
    pins_of_cell = {cell: {name: pin for pin, (kind, names) in declarations(modules[cell]).items()
                           if kind == "output" for name in names}
                    for cell in set(cells_of.values())}
    tied_bits = {(cell, bit) for cell, bits in tied.items() for bit, _ in bits}
    inside = {}
    swaps = {}
    opened = {}
    constants = {}
    taken = set()
    notes = []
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
        box = golden_driver.get(source)
        if source in golden_inputs:
            routed = source
        elif box and box in routed_net:
            routed = routed_net[box]
        elif (box and not inverted and box[0] in cells_of
              and (cells_of[box[0]], box[1]) in tied_bits):
            # Unit output pin that the routed top left open
            if box not in opened:
                opened[box] = unique_name(text, "reconnect_", taken)
            routed = opened[box]
            inverted = False
            notes.append(f"joined to an open unit output: {instance}.{name} "
                         f"to {box[0]}.{box[1]}")
        elif golden_constant(source) is not None:
            value = golden_constant(source) ^ inverted
            if value not in constants:
                constants[value] = unique_name(text, "reconnect_", taken)
            routed = constants[value]
            inverted = False
            notes.append(f"tied to a constant of the top: {instance}.{name}={value}")
        else:
            routed = None
        if routed is not None and inverted:
            routed = routed_inverters.get(routed)
        if routed is None:
            left.append(f"{instance}.{name}")
        else:
            swaps[(instance, name)] = routed
    added = {}
    for (instance, name), wire in opened.items():
        added.setdefault(instance, {})[name] = wire
    modules[top] = rewrite(text, modules, swaps, added, pins_of_cell, taken)
    new_wires = sorted(taken)
    if new_wires:
        header = modules[top].index(";") + 1
        modules[top] = (modules[top][:header] + "\n"
                        + "".join(f" wire {wire};\n" for wire in new_wires)
                        + modules[top][header:])
    if constants:
        end = modules[top].rindex("endmodule")
        cells = []
        names = set()
        for value, wire in sorted(constants.items()):
            kind = "sg13g2_tiehi" if value else "sg13g2_tielo"
            cells.append(f" {kind} {unique_name(modules[top], 'tie_unread_', names)} "
                         f"(.{TIE_CELLS[kind][0]}({wire}));\n")
        modules[top] = modules[top][:end] + "".join(cells) + modules[top][end:]
    return len(swaps), left, notes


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


def rewrite(text, modules, swaps, added=None, output_pins=None, taken=None):
    """The top with the given instance bits connected to other nets, and with the output pins
    that it lacks connected where added names a wire for one of their bits. The other bits of
    such a pin get new wires of their own, named into taken."""
    added = added or {}
    wires = declarations(text)
    parts = statements(text)
    for number, statement in enumerate(parts):
        match = INSTANCE_RE.match(statement)
        if not match or match.group(1) not in modules:
            continue
        instance = match.group(2).strip()
        if not any(key[0] == instance for key in swaps) and instance not in added:
            continue
        ports = declarations(modules[match.group(1)])
        pins = []
        present = set()
        for pin, connection in pins_of(match.group(3)):
            present.add(pin)
            names = ports[pin][1]
            nets = bits_of(connection, wires)
            if any((instance, name) in swaps for name in names):
                nets = [swaps.get((instance, name), net) for name, net in zip(names, nets)]
                connection = "{" + ", ".join(nets) + "}"
            pins.append(f".{pin}({connection})")
        # Open output pins, in the order of the module's ports
        opened = {output_pins[match.group(1)][name] for name in added.get(instance, {})}
        for pin in [pin for pin in ports if pin in opened and pin not in present]:
            nets = [added[instance].get(name) or unique_name(text, "reconnect_", taken)
                    for name in ports[pin][1]]
            pins.append(f".{pin}({{{', '.join(nets)}}})")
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
        tied, outputs_left = tie_unread_outputs(modules, top, read_modules(synthesized))
        count, left, notes = reconnect_unread(modules, top, synthesized, tied)
        with open(Path(out) / "reconnected.txt", "w") as handle:
            handle.write(f"{count} unit input bits that the unit does not read, tied as in synthesis\n")
            for note in notes:
                handle.write(f"{note}\n")
            for name in left:
                handle.write(f"left without a driver: {name}\n")
            total = sum(len(bits) for bits in tied.values())
            handle.write(f"{total} unit output bits that nothing reads, driven as in synthesis\n")
            for cell, bits in sorted(tied.items()):
                handle.write(f"{cell} ({len(bits)}): {bit_ranges(bits)}\n")
            for name in outputs_left:
                handle.write(f"output left without a driver: {name}\n")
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
