#!/usr/bin/env python3
"""Netlist unit cutter"""

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE_START = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()")
TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bodhBODH][0-9a-fA-FxXzZ_]+|\d+|//[^\n]*|/\*.*?\*/|\S", re.S)
CONSTANT_OR_MARK = re.compile(r"[^\w$]|\d+('[bodhBODH][0-9a-fA-FxXzZ_]+)?")
KEYWORDS = {"input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1", "tri"}
DECLARATIONS = {"input", "output", "inout", "wire", "reg", "supply0", "supply1", "tri"}

# Output pins of the standard cells
CELL_OUTPUTS = {"Y", "QN", "Q", "H", "L", "CON", "SN"}


class NetlistError(Exception):
    pass


def bare(name):
    """Drop the escape and the closing space of a name"""
    return name[1:].strip() if name.startswith("\\") else name.strip()


def read_modules(path):
    """Split a netlist file into modules"""
    return read_modules_text(path.read_text(), str(path))


def read_modules_text(text, path="netlist"):
    """Split a netlist into modules, each kept as its lines"""
    modules = {}
    order = []
    current = None
    for number, line in enumerate(text.splitlines(keepends=True), 1):
        if current is None:
            match = MODULE_START.match(line)
            if match:
                current = bare(match.group(1))
                if current in modules:
                    raise NetlistError(f"{path}:{number}: module {current} is given twice")
                modules[current] = [line]
                order.append(current)
            elif line.strip() and not line.lstrip().startswith(("//", "/*", "(*", "`timescale")):
                raise NetlistError(f"{path}:{number}: text outside a module")
            continue
        modules[current].append(line)
        if MODULE_END.match(line):
            current = None
    if current is not None:
        raise NetlistError(f"{path}: module {current} has no end")
    return modules, order


def instances(lines):
    """List the instances of a module as (line index, master, name)"""
    found = []
    for index, line in enumerate(lines[1:], 1):
        match = INSTANCE_START.match(line)
        if match and match.group(2) not in KEYWORDS:
            found.append((index, bare(match.group(2)), bare(match.group(4))))
    return found


def statements(lines):
    """Split the text of a module into statements, each a list of tokens"""
    found = []
    current = []
    for token in TOKEN.findall("".join(lines)):
        if token.startswith(("//", "/*")):
            continue
        if token == ";":
            found.append(current)
            current = []
        else:
            current.append(bare(token) if token.startswith("\\") else token)
    return found


def connections(tokens):
    """Map the pins of an instance statement to the names in their connection"""
    pins = {}
    index = 0
    while index < len(tokens):
        if tokens[index] == "." and index + 2 < len(tokens) and tokens[index + 2] == "(":
            pin = tokens[index + 1]
            depth = 0
            names = []
            index += 2
            while index < len(tokens):
                token = tokens[index]
                if token == "(":
                    depth += 1
                elif token == ")":
                    depth -= 1
                    if depth == 0:
                        break
                elif not CONSTANT_OR_MARK.fullmatch(token):
                    names.append(token)
                index += 1
            pins[pin] = names
        index += 1
    return pins


def port_directions(lines):
    """Map the ports of a module to their direction"""
    directions = {}
    for tokens in statements(lines)[1:]:
        if tokens and tokens[0] in ("input", "output", "inout"):
            for token in tokens[1:]:
                if not CONSTANT_OR_MARK.fullmatch(token):
                    directions[token] = tokens[0]
    return directions


def reads_port(lines, port):
    """Tell whether a module uses a port anywhere but in its declarations"""
    for tokens in statements(lines)[1:]:
        if tokens and tokens[0] in DECLARATIONS:
            continue
        if port in tokens:
            return True
    return False


def below(modules, name):
    """List a module and every module that it holds, in netlist order"""
    wanted = [name]
    for _, master, _ in instances(modules[name]):
        if master in modules and master not in wanted:
            for inner in below(modules, master):
                if inner not in wanted:
                    wanted.append(inner)
    return wanted


def unit_master(modules, top, instance):
    """Name the module of one instance of the top"""
    for _, master, name in instances(modules[top]):
        if name == instance:
            if master not in modules:
                raise NetlistError(f"instance {instance} of {top} is a library cell ({master})")
            return master
    raise NetlistError(f"{top} has no instance {instance}")


def rename_module(lines, name):
    """Give the first line of a module another name"""
    match = MODULE_START.match(lines[0])
    return [lines[0][: match.start(1)] + name + lines[0][match.end(1):]] + lines[1:]


def cut_unit(modules, order, top, instance, name):
    """Write the module of one instance, and all that it holds, under the given name"""
    master = unit_master(modules, top, instance)
    wanted = below(modules, master)
    if name != master and name in modules:
        raise NetlistError(f"module {name} is already in the netlist")
    text = []
    for module in order:
        if module in wanted:
            lines = modules[module]
            text.extend(rename_module(lines, name) if module == master else lines)
    print(f"netlist units: {instance} of {top} is module {master}, written as {name} "
          f"with {len(wanted) - 1} modules below it")
    return text


def sourceless_pins(modules, top):
    """List the unit input pins of the top whose nets have no source

    A net has a source if it is an input of the top, or if an output pin of a
    cell or an output of a unit drives it, or if an assignment drives it.
    """
    top_statements = statements(modules[top])
    directions = port_directions(modules[top])
    sources = {name for name, direction in directions.items() if direction == "input"}
    unit_pins = []
    for tokens in top_statements[1:]:
        if not tokens or tokens[0] in DECLARATIONS:
            continue
        if tokens[0] == "assign":
            sources.update(token for token in tokens[1:tokens.index("=")]
                           if not CONSTANT_OR_MARK.fullmatch(token))
            continue
        if len(tokens) < 2:
            continue
        master, name = tokens[0], tokens[1]
        pins = connections(tokens)
        if master in modules:
            unit_directions = port_directions(modules[master])
            for pin, names in pins.items():
                if unit_directions.get(pin) == "output":
                    sources.update(names)
                else:
                    unit_pins.append((name, master, pin, names))
        else:
            for pin, names in pins.items():
                if pin in CELL_OUTPUTS:
                    sources.update(names)
    return [(name, master, pin, names) for name, master, pin, names in unit_pins
            if names and not any(net in sources for net in names)]


def drop_connections(lines, instance, pins):
    """Take the connections of some pins off one instance"""
    text = "".join(lines)
    start = None
    for match in re.finditer(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+\s|[A-Za-z_][\w$]*)\s*\(", text, re.M):
        if bare(match.group(2)) == instance and match.group(1) not in KEYWORDS:
            start = match.start()
            break
    if start is None:
        raise NetlistError(f"no instance {instance}")
    end = text.index(");", start)
    body = text[start:end]
    for pin in pins:
        body, count = re.subn(r"\s*\.%s\s*\([^()]*\)\s*,?" % re.escape(pin), "", body)
        if count != 1:
            raise NetlistError(f"pin {pin} of {instance} is connected {count} times")
    body = re.sub(r",\s*$", "", body)
    return (text[:start] + body + text[end:]).splitlines(keepends=True)


def drop_box_ports(text, box, pins):
    """Take ports off the header and the declarations of one box"""
    match = re.search(r"^module\s+%s\s*\(" % re.escape(box), text, re.M)
    if not match:
        raise NetlistError(f"no box {box}")
    end = text.index("endmodule", match.start())
    header_end = text.index(";", match.start())
    names = [name.strip() for name in text[match.end():text.rindex(")", 0, header_end)].split(",")]
    kept = [name for name in names if bare(name) not in pins]
    if len(names) - len(kept) != len(pins):
        raise NetlistError(f"a dropped pin is not a port of box {box}")
    body = text[header_end:end]
    for pin in pins:
        body, count = re.subn(r"^\s*input\b[^;]*?\b%s\s*;\s*\n" % re.escape(pin), "", body, flags=re.M)
        if count != 1:
            raise NetlistError(f"input {pin} of box {box} is declared {count} times")
    return text[:match.end()] + ", ".join(kept) + ")" + body + text[end:]


def cut_top(modules, top, boxes, dropped_path):
    """Write the top alone, with the modules of the given instances as boxes

    A unit input whose net has no source in the top is left out, and listed,
    if the unit never reads it. The layout leaves such nets when it gives the
    other loads of a constant their own tie cells.
    """
    lines = list(modules[top])
    dropped = []
    for name, master, pin, names in sourceless_pins(modules, top):
        if reads_port(modules[master], pin):
            raise NetlistError(f"input {pin} of {name} has no source in {top}, and {master} reads it")
        print(f"netlist units: input {pin} of {name} has no source in {top} and is read by nothing in "
              f"{master}, so it is left out")
        dropped.append((name, boxes.get(name, master), pin))
    for name in sorted({name for name, _, _ in dropped}):
        lines = drop_connections(lines, name, [pin for other, _, pin in dropped if other == name])
    dropped_path.write_text("".join(f"{name} {box} {pin}\n" for name, box, pin in dropped))

    seen = set()
    for index, master, name in instances(lines):
        if master not in modules:
            continue
        if name not in boxes:
            raise NetlistError(f"instance {name} of {top} ({master}) is given no box")
        match = INSTANCE_START.match(lines[index])
        lines[index] = lines[index][: match.start(2)] + boxes[name] + lines[index][match.end(2):]
        seen.add(name)
        print(f"netlist units: {name} of {top} ({master}) becomes box {boxes[name]}")
    missing = sorted(set(boxes) - seen)
    if missing:
        raise NetlistError(f"{top} has no module instance {', '.join(missing)}")
    return lines


def drop_from_reference(reference, boxes_file, dropped_path):
    """Take the pins left out of the top's netlist off its reference and boxes"""
    dropped = [line.split() for line in dropped_path.read_text().splitlines() if line.strip()]
    if not dropped:
        return
    lines = reference.read_text().splitlines(keepends=True)
    for name in sorted({name for name, _, _ in dropped}):
        lines = drop_connections(lines, name, [pin for other, _, pin in dropped if other == name])
    reference.write_text("".join(lines))

    text = boxes_file.read_text()
    for box in sorted({box for _, box, _ in dropped}):
        text = drop_box_ports(text, box, {pin for _, other, pin in dropped if other == box})
    boxes_file.write_text(text)
    for name, box, pin in dropped:
        print(f"netlist units: input {pin} of {name} ({box}) left out of the reference")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path, nargs="?")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", help="instance of the top whose module is written")
    parser.add_argument("--name", help="name of the written module (the module's own by default)")
    parser.add_argument("--boxes", nargs="+", default=[], metavar="INSTANCE=BOX",
                        help="write the top alone, with these instances as boxes")
    parser.add_argument("--dropped", type=Path,
                        help="with --boxes: list the unit inputs left out here; with --reference: read them")
    parser.add_argument("--reference", type=Path,
                        help="take the listed inputs off this reference of the top and its boxes file")
    parser.add_argument("-o", "--output", type=Path)
    arguments = parser.parse_args()

    try:
        if arguments.reference:
            if not arguments.dropped:
                raise NetlistError("--reference needs --dropped")
            drop_from_reference(arguments.reference, Path(f"{arguments.reference}.boxes"), arguments.dropped)
            return 0
        if not arguments.netlist:
            raise NetlistError("give the netlist")
        modules, order = read_modules(arguments.netlist)
        if arguments.top not in modules:
            raise NetlistError(f"{arguments.netlist} has no module {arguments.top}")
        if not arguments.output:
            raise NetlistError("give -o")
        if arguments.unit and arguments.boxes:
            raise NetlistError("give either --unit or --boxes")
        if arguments.unit:
            master = unit_master(modules, arguments.top, arguments.unit)
            text = cut_unit(modules, order, arguments.top, arguments.unit, arguments.name or master)
        elif arguments.boxes:
            if not arguments.dropped:
                raise NetlistError("--boxes needs --dropped")
            boxes = dict(pair.split("=", 1) for pair in arguments.boxes)
            text = cut_top(modules, arguments.top, boxes, arguments.dropped)
        else:
            raise NetlistError("give --unit or --boxes")
    except (NetlistError, OSError) as error:
        print(f"netlist units: {error}", file=sys.stderr)
        return 1

    # Count the library cells written
    written, _ = read_modules_text("".join(text))
    cells = sum(1 for lines in written.values() for _, master, _ in instances(lines) if master not in written)
    arguments.output.write_text("".join(text))
    print(f"netlist units: {arguments.output} holds {cells} cells")
    return 0


if __name__ == "__main__":
    sys.exit(main())
