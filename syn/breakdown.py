#!/usr/bin/env python3
# ============================================================================
# breakdown.py : cells, area and registers of each tile unit
# ============================================================================

import re
import sys
from collections import Counter, defaultdict

# Instance prefixes of each unit, most specific first
UNITS = [
    ("request router input buffers", r"u_tile\.u_req_router\.g_in\["),
    ("request router, rest", r"u_tile\.u_req_router\."),
    ("response router input buffers", r"u_tile\.u_rsp_router\.g_in\["),
    ("response router, rest", r"u_tile\.u_rsp_router\."),
    ("reorder buffer", r"u_tile\.u_ini\.u_rob\."),
    ("initiator port, rest", r"u_tile\.u_ini\."),
    ("target port", r"u_tile\.u_targ\."),
    ("reduction half of the crossings", r"u_tile\.u_cdc\.g_red\w*\.|u_tile\.u_cdc\.u_red"),
    ("clock crossings", r"u_tile\.u_cdc\."),
    ("reduction engine", r"u_tile\.g_reduce\.u_reduce\."),
    ("register block", r"u_tile\.u_csr\."),
    ("reset synchronizers", r"u_tile\.u_\w+_rst_sync\."),
]
OTHER = "tile top level"

OUTPUT_PINS = {"Y", "QN", "Q", "CON", "SN", "rdata_out"}
CELL_START = re.compile(r"^\s+(\w+)\s+(\\\S+|\S+)\s+\($")
PIN = re.compile(r"^\s+\.(\w+)\((.*)\),?$")


def unit_of(name):
    name = name.lstrip("\\")
    for label, pattern in UNITS:
        if re.match(pattern, name):
            return label
    return None


def read_areas(path):
    areas = {}
    for line in open(path):
        words = line.split()
        if len(words) == 3 and words[2].endswith("_R") or len(words) == 3 and "regfile" in words[2]:
            count, total = int(words[0]), float(words[1])
            areas[words[2]] = total / count
    return areas


def nets_of(text):
    text = text.strip()
    if text.startswith("{"):
        return [net.strip() for net in text.strip("{}").split(",") if net.strip()]
    return [text] if text else []


def main(netlist_path, cells_path):
    areas = read_areas(cells_path)

    # Cells with their pins
    cells = []
    current = None
    for line in open(netlist_path):
        if current is None:
            match = CELL_START.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire"):
                current = [match.group(1), match.group(2), [], []]
            continue
        if line.strip() == ");":
            cells.append(current)
            current = None
            continue
        match = PIN.match(line)
        if match:
            pin, nets = match.group(1), nets_of(match.group(2))
            (current[3] if pin in OUTPUT_PINS else current[2]).extend(nets)

    # Sinks of every net
    sinks = defaultdict(list)
    for index, (_, _, inputs, _) in enumerate(cells):
        for net in inputs:
            sinks[net].append(index)

    # A named cell belongs to its unit. An unnamed cell belongs to the unit
    # that most of its loads belong to.
    units = [unit_of(name) if not name.startswith("_") else None for _, name, _, _ in cells]
    named = [not name.startswith("_") for _, name, _, _ in cells]
    resolved = [named[index] for index in range(len(cells))]
    for index in range(len(cells)):
        if resolved[index]:
            continue
        stack = [(index, False)]
        while stack:
            cell, expanded = stack.pop()
            if resolved[cell]:
                continue
            loads = [load for net in cells[cell][3] for load in sinks.get(net, [])]
            if not expanded:
                stack.append((cell, True))
                stack.extend((load, False) for load in loads if not resolved[load])
                continue
            votes = Counter(units[load] for load in loads if resolved[load])
            units[cell] = votes.most_common(1)[0][0] if votes else None
            resolved[cell] = True

    # Totals
    totals = defaultdict(lambda: [0, 0.0, 0, 0])
    for index, (kind, _, _, _) in enumerate(cells):
        row = totals[units[index] or OTHER]
        row[0] += 1
        row[1] += areas.get(kind, 0.0)
        if kind.startswith("DFF"):
            row[2] += 1
        if "regfile" in kind:
            row[3] += 1

    print(f"{'Unit':32} {'Cells':>9} {'Area um2':>10} {'Registers':>10} {'Macros':>7}")
    labels = [label for label, _ in UNITS] + [OTHER]
    sums = [0, 0.0, 0, 0]
    for label in labels:
        row = totals.get(label, [0, 0.0, 0, 0])
        sums = [total + value for total, value in zip(sums, row)]
        print(f"{label:32} {row[0]:9,d} {row[1]:10,.0f} {row[2]:10,d} {row[3]:7,d}")
    print(f"{'tile':32} {sums[0]:9,d} {sums[1]:10,.0f} {sums[2]:10,d} {sums[3]:7,d}")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
