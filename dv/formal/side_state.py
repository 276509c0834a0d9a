#!/usr/bin/env python3
"""Write the Yosys script that binds a wrapper's state_a and state_b to the flops of two copies."""

import argparse
import json
import re
import sys

FLOP_TYPES = {
    "$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe", "$sdffce",
    "$dffsr", "$dffsre", "$ff",
}
PLAIN_NAME = re.compile(r"^[A-Za-z_][A-Za-z0-9_.]*$")


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("json", help="flattened design written by write_json")
    parser.add_argument("script", help="Yosys script to write")
    parser.add_argument("--top", required=True, help="formal wrapper module")
    parser.add_argument("--wrapper", required=True, help="wrapper source, as read_slang sees it")
    parser.add_argument("--filelist", default="rtl/mrw.f")
    parser.add_argument("--pair", action="append", required=True, metavar="A=B",
                        help="instance path of the first copy and of the second copy")
    return parser.parse_args()


def bit_names(module):
    # A plain public name for every bit, so the script can refer to it.
    names = {}
    for name, net in sorted(module["netnames"].items(), key=lambda item: len(item[0])):
        if net.get("hide_name") or not PLAIN_NAME.match(name):
            continue
        offset = net.get("offset", 0)
        upto = net.get("upto", 0)
        width = len(net["bits"])
        for i, bit in enumerate(net["bits"]):
            if isinstance(bit, int) and bit not in names:
                index = (offset + width - 1 - i) if upto else (offset + i)
                names[bit] = (name, index)
    return names


def runs(bits):
    # Split (wire, index) pairs into runs of rising indices of one wire.
    found = []
    for position, (wire, index) in enumerate(bits):
        if found and found[-1][2] == wire and found[-1][4] + 1 == index and found[-1][1] + 1 == position:
            low, _, _, first, _ = found[-1]
            found[-1] = (low, position, wire, first, index)
        else:
            found.append((position, position, wire, index, index))
    return found


def cell_path(name):
    return name.split("$driver$", 1)[1] if "$driver$" in name else name.lstrip("\\")


def main():
    args = parse_args()
    with open(args.json, encoding="utf-8") as handle:
        design = json.load(handle)
    module = design["modules"].get(args.top)
    if module is None:
        sys.exit(f"side_state: module {args.top} not in {args.json}")
    names = bit_names(module)

    pairs = []
    for text in args.pair:
        first, _, second = text.partition("=")
        if not first or not second:
            sys.exit(f"side_state: '{text}' is not A=B")
        pairs.append((first + ".", second + "."))

    # CELLS UNDER EACH COPY
    cells = {}
    for name, cell in module["cells"].items():
        path = cell_path(name)
        for first, second in pairs:
            if path.startswith(first) or path.startswith(second):
                if cell["type"] not in FLOP_TYPES and (
                        cell["type"].startswith("$mem") or "latch" in cell["type"]):
                    sys.exit(f"side_state: {path} is a {cell['type']}, which the pairing does not take")
                if cell["type"] in FLOP_TYPES:
                    cells[path] = cell

    # PAIRING BY NAME
    bits_a = []
    bits_b = []
    seen_b = set()
    for path in sorted(cells):
        prefix = next((p for p in pairs if path.startswith(p[0])), None)
        if prefix is None:
            continue
        twin = prefix[1] + path[len(prefix[0]):]
        if twin not in cells:
            sys.exit(f"side_state: {path} has no twin {twin}")
        cell_a = cells[path]
        cell_b = cells[twin]
        if cell_a["type"] != cell_b["type"] or cell_a["parameters"] != cell_b["parameters"]:
            sys.exit(f"side_state: {path} and {twin} differ in type or parameters")
        seen_b.add(twin)
        for bit_a, bit_b in zip(cell_a["connections"]["Q"], cell_b["connections"]["Q"]):
            if bit_a not in names or bit_b not in names:
                sys.exit(f"side_state: an output bit of {path} or {twin} has no usable name")
            bits_a.append(names[bit_a])
            bits_b.append(names[bit_b])
    unpaired = [p for p in cells if any(p.startswith(s) for _, s in pairs) and p not in seen_b]
    if unpaired:
        sys.exit(f"side_state: {len(unpaired)} flops of the second copy have no twin, first {unpaired[0]}")
    if not bits_a:
        sys.exit("side_state: no flops found under " + ", ".join(p[0] for p in pairs))

    # SCRIPT
    # One connection per run of consecutive bits of one wire, both sides in the same order.
    with open(args.script, "w", encoding="utf-8") as handle:
        handle.write(f"read_slang -f {args.filelist} {args.wrapper} --top {args.top} "
                     f"-G STATE_W={len(bits_a)}\n")
        handle.write(f"prep -top {args.top}\n")
        handle.write("flatten\n")
        handle.write(f"delete -input {args.top}/w:state_a {args.top}/w:state_b\n")
        handle.write(f"cd {args.top}\n")
        for vector, bits in (("state_a", bits_a), ("state_b", bits_b)):
            for low, high, wire, first, last in runs(bits):
                handle.write(f"connect -set {vector}[{high}:{low}] {wire}[{last}:{first}]\n")
        handle.write("cd\n")
    print(f"side_state: {len(cells) // 2} flops, {len(bits_a)} bits a side")
    return 0


if __name__ == "__main__":
    sys.exit(main())
