#!/usr/bin/env python3
# =============================================================================
# upset_sites.py : copy flops of the netlist upset test
# =============================================================================

import argparse
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^\s*(DFFHQNx[0-9]_\w+)\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
COLUMN = re.compile(r"^\s*oq_column\b[^;]*?\s(\\\S+|\w+)\s*\(", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\S+)\s+(\\\S+|\w+)\s*\(", re.MULTILINE)
MODULE = re.compile(r"^module\s+(\S+?)\s*\(.*?^endmodule", re.MULTILINE | re.DOTALL)
COPY = re.compile(r"copy([012])_r\[(\d+)\]")

# Name, netlist, instance of oq_top that holds the register, pattern of the
# register's flop names inside it, copy to flip
SITES = [
    ("TOKEN",  "token position",              "column", "",                      r"u_token_ring\.u_token\.", 1),
    ("FIFO",   "end-of-column write pointer", "top",    "g_column[{column}].u_eoc", r"u_write\.u_ptr\.", 2),
    ("CONFIG", "pixel configuration bit",     "column", "",                      r"u_pixel\.u_config\.", 0),
]


def flops(text):
    return {name.lstrip("\\"): cell for cell, name in FLOP.findall(text)}


def kept_flops(text, top, instance):
    """Flops of an instance of the top module that synthesis kept as a module
    of its own, or None when the instance was flattened"""
    modules = {match.group(1): match.group(0) for match in MODULE.finditer(text)}
    if top not in modules:
        sys.exit(f"upset_sites: no module {top} in the top netlist")
    for module, name in INSTANCE.findall(modules[top]):
        if name.lstrip("\\") == instance and module in modules:
            return flops(modules[module])
    return None


def register_bits(names, pattern):
    """Bits of the register whose three copies are all flops, by the flop
    names of each copy"""
    bits = {}
    for name in names:
        if not re.search(pattern, name):
            continue
        copy = COPY.search(name)
        if not copy:
            continue
        key = (name[:copy.start()], int(copy.group(2)))
        bits.setdefault(key, {})[int(copy.group(1))] = name
    return {key: copies for key, copies in bits.items() if len(copies) == 3}


def escaped(name):
    return "\\" + name + " "


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="netlist of oq_top")
    parser.add_argument("--column", required=True, help="netlist of oq_column")
    parser.add_argument("--index", type=int, default=2, help="column of every site")
    parser.add_argument("--dut", default="tb_top.dut")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    top_text = Path(args.top).read_text()
    netlists = {"top": flops(top_text), "column": flops(Path(args.column).read_text())}
    dut = args.dut + "."

    columns = [name.lstrip("\\") for name in COLUMN.findall(top_text)]
    column_name = f"g_column[{args.index}].u_column"
    if column_name not in columns:
        sys.exit(f"upset_sites: no column instance {column_name} in {args.top}")

    lines = ["// Written by dv/netlist/upset_sites.py from the synthesized netlists", "",
             f"`define NETLIST_COLUMN {args.index}"]
    for key, title, netlist, instance, pattern, copy in SITES:
        instance = instance.format(column=args.index)
        names = netlists[netlist]
        scope = dut + escaped(column_name) + "." if netlist == "column" else dut
        if instance:
            kept = kept_flops(top_text, "oq_top", instance)
            if kept is None:
                pattern = re.escape(instance + ".") + ".*" + pattern
            else:
                names = kept
                scope = dut + escaped(instance) + "."
        bits = register_bits(names, pattern)
        if not bits:
            sys.exit(f"upset_sites: no triplicated flops of the {title} in the {netlist} netlist")
        copies = bits[min(bits)]
        lines.append(f"`define NETLIST_{key}_NAME \"{title}, copy {copy} of {copies[copy]}\"")
        lines.append(f"`define NETLIST_{key}_D {scope}{escaped(copies[copy])}.int_fwire_d")
        for index in range(3):
            lines.append(f"`define NETLIST_{key}_Q{index} {scope}{escaped(copies[index])}.QN")
        print(f"upset_sites: {title}: {copies[copy]}")
    Path(args.output).write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
