#!/usr/bin/env python3
"""List the array selects whose index can take more values than the array has entries.

Each build of the lint corners is elaborated by slang into a JSON AST. An element select
with a signal index is listed when the index's width allows a value past the array's range,
and an indexed part select or an element select with a computed 32-bit index is listed
for reading by hand. The listing is read by hand; the script fails only when a build does
not elaborate.
"""

import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile

CORNERS = {
    "default": [],
    "min": ["-GNUM_CH=1", "-GLANES_PER_CH=1", "-GTAPS_PER_UI=32", "-GNUM_FSP=2"],
    "max": ["-GNUM_CH=4", "-GLANES_PER_CH=4", "-GTAPS_PER_UI=256", "-GNUM_FSP=8"],
    "odd": ["-GNUM_CH=3", "-GLANES_PER_CH=3", "-GTAPS_PER_UI=100", "-GNUM_FSP=5"],
    "wide": ["-GNUM_CH=1", "-GLANES_PER_CH=4", "-GTAPS_PER_UI=256", "-GNUM_FSP=2"],
}
MACRO_ARGS = ["-D", "MRW_MACROS", "rtl/sim/fakeram7_256x32.sv"]


def width(node_type):
    if not isinstance(node_type, dict):
        return None
    kind = node_type.get("kind")
    if kind == "ScalarType":
        return 1
    if kind == "PredefinedIntegerType":
        return {"byte": 8, "shortint": 16, "longint": 64}.get(node_type.get("name"), 32)
    if kind == "PackedArrayType":
        high, low = bounds(node_type["range"])
        element = width(node_type["elementType"])
        return None if element is None else (abs(high - low) + 1) * element
    if kind == "TypeAliasType":
        return width(node_type.get("target"))
    if kind == "EnumType":
        return width(node_type.get("baseType"))
    return None


def bounds(text):
    match = re.match(r"\[(-?\d+):(-?\d+)\]", text)
    return int(match.group(1)), int(match.group(2))


def array_range(node_type):
    if not isinstance(node_type, dict):
        return None
    if node_type.get("kind") == "TypeAliasType":
        return array_range(node_type.get("target"))
    if node_type.get("kind") in ("PackedArrayType", "FixedSizeUnpackedArrayType"):
        return bounds(node_type["range"])
    return None


def constant(node):
    return isinstance(node, dict) and ("constant" in node or node.get("kind") in (
        "IntegerLiteral", "UnbasedUnsizedIntegerLiteral"))


def scan(tree, found):
    stack = [tree]
    while stack:
        node = stack.pop()
        if isinstance(node, list):
            stack.extend(node)
            continue
        if not isinstance(node, dict):
            continue
        where = (node.get("source_file_start"), node.get("source_line_start"))
        if node.get("kind") == "ElementSelect" and not constant(node["selector"]):
            span = array_range(node["value"].get("type"))
            bits = width(node["selector"].get("type"))
            if span is not None:
                high, low = max(span), min(span)
                if bits is not None and bits < 32:
                    if low != 0 or (1 << bits) - 1 > high:
                        found["range"][where].add("[%d:%d] by a %d-bit index" % (span + (bits,)))
                elif node["selector"].get("kind") != "NamedValue":
                    found["read"][where].add("[%d:%d] by a computed index" % span)
        if node.get("kind") == "RangeSelect" and node.get("selectionKind") in (
                "IndexedUp", "IndexedDown") and not constant(node.get("left")):
            found["read"][where].add("indexed part select")
        stack.extend(node.values())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--rtl-f", default="rtl/mrw.f")
    parser.add_argument("--top", default="mrw_top")
    args = parser.parse_args()

    found = {"range": collections.defaultdict(set), "read": collections.defaultdict(set)}
    with tempfile.TemporaryDirectory() as work:
        for corner, params in CORNERS.items():
            for build, extra in (("flop", []), ("macro", MACRO_ARGS)):
                path = os.path.join(work, "%s_%s.json" % (corner, build))
                command = (["slang", "-q"] + extra + ["-f", args.rtl_f, "--top", args.top] +
                           params + ["--ast-json", path, "--ast-json-source-info",
                                     "--ast-json-detailed-types"])
                result = subprocess.run(command, capture_output=True, text=True, check=False)
                if result.returncode != 0:
                    sys.exit("slang failed on corner %s, %s build:\n%s%s" %
                             (corner, build, result.stdout, result.stderr))
                with open(path, encoding="utf-8") as handle:
                    scan(json.load(handle), found)
                print("index_ranges: corner %s, %s build elaborated" % (corner, build))

    for label, title in (("range", "index wider than its array"), ("read", "read by hand")):
        for (source, line), notes in sorted(found[label].items(), key=lambda item: str(item[0])):
            print("%s: %s:%s %s" % (title, source, line, "; ".join(sorted(notes))))
    return 0


if __name__ == "__main__":
    sys.exit(main())
