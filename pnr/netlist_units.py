#!/usr/bin/env python3
"""Netlist unit cutter"""

import argparse
import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)")
MODULE_END = re.compile(r"^\s*endmodule\b")
INSTANCE_START = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(\\\S+\s|[A-Za-z_][\w$]*)(\s*\()")
KEYWORDS = {"input", "output", "inout", "wire", "assign", "reg", "supply0", "supply1", "tri"}
CONSTANT_OR_MARK = re.compile(r"[^\w$]|\d+('[bodhBODH][0-9a-fA-FxXzZ_]+)?")
DECLARATIONS = {"input", "output", "inout", "wire", "reg", "supply0", "supply1", "tri"}
TOKEN = re.compile(r"\\\S+|[A-Za-z_][\w$]*|\d+'[bodhBODH][0-9a-fA-FxXzZ_]+|\d+|//[^\n]*|/\*.*?\*/|\S", re.S)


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


def unread_outputs(modules, top, instance, master):
    """List the outputs of a unit that nothing in the top reads"""
    top_statements = statements(modules[top])
    ports = set(top_statements[0][2:]) if top_statements else set()
    uses = {}
    for tokens in top_statements[1:]:
        if tokens and tokens[0] in DECLARATIONS:
            continue
        for name in set(tokens):
            uses[name] = uses.get(name, 0) + 1
    unit_statements = statements(modules[master])
    outputs = set()
    for tokens in unit_statements[1:]:
        if tokens and tokens[0] == "output":
            outputs.update(token for token in tokens[1:] if re.match(r"[A-Za-z_]", token))
    for tokens in top_statements[1:]:
        if len(tokens) > 1 and tokens[1] == instance and tokens[0] == master:
            pins = connections(tokens)
            return sorted(pin for pin in outputs
                          if all(uses.get(name, 0) <= 1 and name not in ports for name in pins.get(pin, [])))
    raise NetlistError(f"{top} has no instance {instance}")


def drop_outputs(lines, dropped):
    """Take outputs off the header of a module and keep them as wires"""
    if not dropped:
        return lines
    text = "".join(lines)
    header_end = text.index(";")
    header = text[:header_end]
    open_index = header.index("(")
    names = [name.strip() for name in header[open_index + 1:header.rindex(")")].split(",")]
    kept = [name for name in names if bare(name) not in dropped]
    text = header[:open_index + 1] + ", ".join(kept) + ")" + text[header_end:]
    declaration = re.compile(r"^(\s*)output(\s[^;]*?)(\\\S+\s|[A-Za-z_][\w$]*)(\s*;)", re.M)

    def as_wire(match):
        if bare(match.group(3)) in dropped:
            return f"{match.group(1)}wire{match.group(2)}{match.group(3)}{match.group(4)}"
        return match.group(0)

    return declaration.sub(as_wire, text).splitlines(keepends=True)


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


def cut_unit(modules, order, top, instance, name, dropped):
    """Write the module of one instance, and all that it holds, under the given name"""
    master = unit_master(modules, top, instance)
    wanted = below(modules, master)
    clashes = [inner for inner in wanted if inner == name and inner != master]
    if clashes:
        raise NetlistError(f"module {name} is already in the netlist")
    text = []
    for module in order:
        if module in wanted:
            lines = modules[module]
            text.extend(drop_outputs(rename_module(lines, name), dropped) if module == master else lines)
    print(f"netlist units: {instance} of {top} is module {master}, written as {name} "
          f"with {len(wanted) - 1} modules below it")
    return text


def cut_top(modules, top, boxes):
    """Write the top alone, with the modules of the given instances as boxes"""
    lines = list(modules[top])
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist", type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", help="instance of the top whose module is written")
    parser.add_argument("--name", help="name of the written module (the module's own by default)")
    parser.add_argument("--unread", type=Path,
                        help="take the unit's outputs that nothing in the top reads off it, and list them here")
    parser.add_argument("--boxes", nargs="+", default=[], metavar="INSTANCE=BOX",
                        help="write the top alone, with these instances as boxes")
    parser.add_argument("-o", "--output", type=Path, required=True)
    arguments = parser.parse_args()

    try:
        modules, order = read_modules(arguments.netlist)
        if arguments.top not in modules:
            raise NetlistError(f"{arguments.netlist} has no module {arguments.top}")
        if arguments.unit and arguments.boxes:
            raise NetlistError("give either --unit or --boxes")
        if arguments.unit:
            master = unit_master(modules, arguments.top, arguments.unit)
            dropped = []
            if arguments.unread:
                dropped = unread_outputs(modules, arguments.top, arguments.unit, master)
                arguments.unread.write_text("".join(f"{name}\n" for name in dropped))
                for name in dropped:
                    print(f"netlist units: output {name} of {arguments.unit} is read by nothing in {arguments.top}")
            text = cut_unit(modules, order, arguments.top, arguments.unit, arguments.name or master, set(dropped))
        elif arguments.boxes:
            boxes = dict(pair.split("=", 1) for pair in arguments.boxes)
            text = cut_top(modules, arguments.top, boxes)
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
