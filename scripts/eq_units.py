#!/usr/bin/env python3
# =============================================================================
# eq_units.py : split oq_top's netlist into equivalence parts
# =============================================================================

import argparse
import re
import shutil
import sys
from pathlib import Path

MODULE = re.compile(r"^module\s+(\S+?)\s*\(", re.MULTILINE)
INSTANCE = re.compile(r"^(\s*)(\\\S+|[A-Za-z_][\w$]*)(\s+)(?:#\((?:[^()\n]|\([^()\n]*\))*\)\s*)?"
                      r"(\\\S+\s|[A-Za-z_][\w$\[\]\.]*)\s*\(", re.MULTILINE)
VARIANT = re.compile(r"^(.*?)(?:__[0-9a-f]+)?(?:\$v?\d+)?$")
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
LITERAL = re.compile(r"^(\d+)'(s?)([hdbo])([0-9a-fA-F_]+)$")
CLOCK = re.compile(r"^i_(\w+_)?clk$")
PORTS = re.compile(r"^module\s+\S+?\s*\(([^)]*)\)", re.MULTILINE)


class SplitError(Exception):
    pass


def base_name(name):
    return VARIANT.match(name).group(1)


def part_name(module):
    return "unit_" + re.sub(r"\W", "_", module)


def read_words(path):
    return path.read_text().split()


# -----------------------------------------------------------------------------
# Netlists and boxes
# -----------------------------------------------------------------------------

def read_modules(path):
    text = path.read_text()
    modules = {}
    for match in MODULE.finditer(text):
        end = text.find("\nendmodule", match.start())
        if end < 0:
            raise SplitError(f"{path}: module {match.group(1)} has no endmodule")
        modules[match.group(1)] = text[match.start():end + len("\nendmodule")] + "\n"
    if not modules:
        raise SplitError(f"{path}: no module")
    return modules


def children(body, names):
    return {match.group(2) for match in INSTANCE.finditer(body) if match.group(2) in names}


def instance_modules(body, names):
    # Instance name -> module, for instances of the modules in names
    found = {}
    for match in INSTANCE.finditer(body):
        if match.group(2) in names:
            found[match.group(4).strip().lstrip("\\")] = match.group(2)
    return found


def rename_places(body, boxes_by_instance):
    # Each instance of a box takes the box that its place has in the reference
    def replace(match):
        indent, module, space, instance = match.group(1, 2, 3, 4)
        box = boxes_by_instance.get(instance.strip().lstrip("\\"))
        if box is None:
            return match.group(0)
        return f"{indent}{box}{space}{instance.rstrip()} ("
    return INSTANCE.sub(replace, body)


def reference_places(folder, pattern):
    # Instance name -> box name in a part's reference
    boxes, _ = read_boxes(folder / "in" / "ref.v.boxes", pattern)
    return instance_modules((folder / "in" / "ref.v").read_text(), boxes), boxes


def rename_module(body, old, new):
    return re.sub(r"^module\s+" + re.escape(old) + r"(?=\s*\()", "module " + new, body, count=1,
                  flags=re.MULTILINE)


def literal_value(text):
    text = text.strip()
    if text.lstrip("-").isdigit():
        return int(text)
    match = LITERAL.match(text)
    if not match:
        raise SplitError(f"parameter value '{text}' is not a number")
    width, signed, radix, digits = match.groups()
    value = int(digits.replace("_", ""), {"h": 16, "d": 10, "b": 2, "o": 8}[radix])
    width = int(width)
    if signed and value >= 1 << (width - 1):
        value -= 1 << width
    return value


def read_boxes(path, pattern):
    # Box name -> (module, {parameter: value}), and the text of each box
    comment = re.compile(pattern)
    boxes = {}
    for line in path.read_text().splitlines():
        match = comment.match(line)
        if match:
            box, module, parameters = match.groups()
            values = {name: literal_value(value) for name, value in PARAMETER.findall(parameters)}
            boxes[box] = (module, values)
    bodies = read_modules(path) if "module" in path.read_text() else {}
    for box in bodies:
        boxes.setdefault(box, (box, {}))
    return boxes, bodies


def box_for(module, boxes, path):
    found = [box for box, (name, _) in boxes.items() if name == module]
    if len(found) != 1:
        raise SplitError(f"{path}: module {module} is a box with {len(found)} sets of parameters, "
                         "and the netlist does not tell its places apart")
    return found[0]


def clocks(body):
    ports = re.sub(r"\s+", "", PORTS.match(body).group(1)).split(",")
    return [port for port in ports if CLOCK.match(port)]


# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------

def split(args):
    # One part for the top and one for each kept module or variant. A part
    # holds its module and the modules below it that are not kept, and its
    # kept children are boxes under their names in the RTL.
    modules = read_modules(args.netlist)
    if args.top not in modules:
        raise SplitError(f"{args.netlist}: no module {args.top}")
    kept = [name for name in modules if name != args.top and base_name(name) in args.kept]
    missing = set(args.kept) - {base_name(name) for name in kept}
    if missing:
        raise SplitError(f"{args.netlist}: kept modules not found: {' '.join(sorted(missing))}")

    parents = {}
    places = {}
    order = []
    pending = [(args.top, "glue")]
    while pending:
        module, part = pending.pop(0)
        order.append(part)
        members = [module]
        boxes = set(args.boxes) if part == "glue" else set()
        for member in members:
            for child in sorted(children(modules[member], modules)):
                if child in kept:
                    boxes.add(base_name(child))
                    if child in parents and parents[child] != part:
                        raise SplitError(f"kept module {child} has two parents, {parents[child]} and {part}")
                    if child not in parents:
                        parents[child] = part
                        pending.append((child, part_name(child)))
                elif child not in members:
                    members.append(child)

        text = rename_module(modules[module], module, base_name(module))
        text += "".join(modules[member] for member in members[1:])
        folder = args.out / part
        for member in members:
            for instance, child in instance_modules(modules[member], kept).items():
                places.setdefault(child, []).append(instance)
        (folder / "in").mkdir(parents=True, exist_ok=True)
        (folder / "in" / "net.v").write_text(text)
        (folder / "top").write_text(base_name(module) + "\n")
        (folder / "boxes").write_text(" ".join(sorted(boxes)) + "\n")
        (folder / "parent").write_text(parents.get(module, "") + "\n")
        (folder / "clocks").write_text(" ".join(clocks(modules[module])) + "\n")
        (folder / "places").write_text(" ".join(places.get(module, [])) + "\n")

    (args.out / "parts.txt").write_text("\n".join(order) + "\n")
    print(f"eq_units: {len(order)} parts, {len(kept)} of them kept modules")


def parameters(args):
    # NAME=VALUE words of a part's module, from the boxes of its places in
    # the reference of its parent
    folder = args.out / args.part
    parent = read_words(folder / "parent")
    if not parent:
        return
    by_instance, boxes = reference_places(args.out / parent[0], args.box_comment)
    found = set()
    for place in read_words(folder / "places"):
        if place not in by_instance:
            raise SplitError(f"{parent[0]}: the reference has no box at {place}")
        found.add(by_instance[place])
    if len(found) != 1:
        raise SplitError(f"{args.part}: its places have {len(found)} sets of parameters in the reference")
    _, values = boxes[found.pop()]
    print(" ".join(f"{name}={value}" for name, value in values.items()))


def rename(args):
    # Kept children and columns take the boxes of their places in the
    # part's reference
    folder = args.out / args.part
    by_instance, _ = reference_places(folder, args.box_comment)
    net = folder / "in" / "net.v"
    net.write_text(rename_places(net.read_text(), by_instance))


def layout(args):
    # The routed netlist against the synthesized one, with the boxes of the
    # glue under their names in the RTL
    path = args.out / "glue" / "in" / "ref.v.boxes"
    boxes, bodies = read_boxes(path, args.box_comment)
    folder = args.out / "layout"
    (folder / "in").mkdir(parents=True, exist_ok=True)
    shutil.copyfile(args.netlist, folder / "in" / "ref.v")
    shutil.copyfile(args.routed, folder / "in" / "net.v")
    text = ""
    for name in args.boxes:
        text += "(* blackbox *)\n" + rename_module(bodies[box_for(name, boxes, path)], box_for(name, boxes, path), name)
    (folder / "in" / "ref.v.boxes").write_text(text)
    top = read_words(args.out / "glue" / "top")[0]
    (folder / "top").write_text(top + "\n")
    (folder / "clocks").write_text(" ".join(read_words(args.out / "glue" / "clocks")) + "\n")


def main():
    parser = argparse.ArgumentParser()
    steps = parser.add_subparsers(dest="step", required=True)

    step = steps.add_parser("split")
    step.add_argument("--netlist", required=True, type=Path)
    step.add_argument("--top", required=True)
    step.add_argument("--kept", nargs="+", required=True)
    step.add_argument("--boxes", nargs="*", default=[])

    for name in ("parameters", "rename"):
        step = steps.add_parser(name)
        step.add_argument("--part", required=True)
        step.add_argument("--box-comment", required=True)

    step = steps.add_parser("layout")
    step.add_argument("--netlist", required=True, type=Path)
    step.add_argument("--routed", required=True, type=Path)
    step.add_argument("--boxes", nargs="+", required=True)
    step.add_argument("--box-comment", required=True)

    for step in steps.choices.values():
        step.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    try:
        {"split": split, "parameters": parameters, "rename": rename, "layout": layout}[args.step](args)
    except (SplitError, OSError, KeyError, IndexError) as error:
        print(f"eq_units: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
