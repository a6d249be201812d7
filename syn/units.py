#!/usr/bin/env python3
"""Sum the cells, flops and macros of each unit from a Yosys stat -json report."""
import json
import re
import sys

GROUPS_TOP = [
    ("ingress", ["sd_ingress"]),
    ("issue and context", ["sd_issue", "sd_context"]),
    ("loop", ["sd_loop"]),
    ("staging and dispatch", ["sd_staging"]),
    ("SHA-256 bank", ["sd_sha_bank"]),
    ("index", ["sd_index"]),
    ("record", ["sd_record"]),
    ("registers", ["sd_regs"]),
]
GROUPS_DELTA = [
    ("ingress", ["sd_delta_ingress"]),
    ("anchor", ["sd_delta_anchor"]),
    ("sketch", ["sd_delta_sketch"]),
    ("anchor table", ["sd_delta_table"]),
    ("store", ["sd_delta_store"]),
    ("match", ["sd_delta_match"]),
    ("emit", ["sd_delta_emit"]),
    ("result", ["sd_delta_result"]),
    ("registers", ["sd_delta_regs"]),
]


def base_name(module):
    return module.split("$")[0]


def count(modules, name):
    cells = flops = macros = 0
    for cell_type, number in modules[name]["num_cells_by_type"].items():
        if cell_type in modules:
            sub = count(modules, cell_type)
            cells += number * sub[0]
            flops += number * sub[1]
            macros += number * sub[2]
            continue
        cells += number
        if "DFF" in cell_type:
            flops += number
        if cell_type.startswith("fake"):
            macros += number
    return cells, flops, macros


def main():
    # Module names carry the escape of Verilog identifiers, cell types do not.
    modules = {
        name.lstrip("\\"): stat
        for name, stat in json.load(open(sys.argv[1]))["modules"].items()
    }
    by_base = {}
    for name in modules:
        by_base.setdefault(base_name(name), []).append(name)

    top_name = sys.argv[2] if len(sys.argv) > 2 else "sd_top"
    groups = GROUPS_DELTA if top_name == "sd_delta" else GROUPS_TOP
    top = [name for name in modules if base_name(name) == top_name]
    if len(top) != 1:
        sys.exit(f"units: no single {top_name} module")
    unit_names = set()
    rows = []
    for label, bases in groups:
        totals = [0, 0, 0]
        for base in bases:
            names = by_base.get(base, [])
            if len(names) != 1:
                sys.exit(f"units: expected one {base} module, found {len(names)}")
            unit_names.add(names[0])
            for i, value in enumerate(count(modules, names[0])):
                totals[i] += value
        rows.append((label, totals))

    # what is left in the top after the units are taken out
    glue = [0, 0, 0]
    for cell_type, number in modules[top[0]]["num_cells_by_type"].items():
        if cell_type in unit_names:
            continue
        if cell_type in modules:
            sub = count(modules, cell_type)
        else:
            sub = (1, int("DFF" in cell_type), int(cell_type.startswith("fake")))
        for i in range(3):
            glue[i] += number * sub[i]
    rows.append(("top level and reset synchronizer", glue))

    whole = [sum(row[1][i] for row in rows) for i in range(3)]
    if whole != list(count(modules, top[0])):
        sys.exit("units: unit rows do not add up to the design")
    for label, (cells, flops, macros) in rows:
        print(f"unit\t{label}\t{cells}\t{flops}\t{macros}")
    print(f"total\t{whole[0]}\t{whole[1]}\t{whole[2]}")


if __name__ == "__main__":
    main()
