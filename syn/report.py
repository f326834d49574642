#!/usr/bin/env python3
"""Print the synthesis and layout figures from the OpenROAD flow's reports."""
import glob
import os
import re
import sys

TARGET_KBIT = 640.0
TOP = "inu_top"
UNITS = ["inu_rx", "inu_stg", "inu_mem", "inu_mrg", "inu_tnr", "inu_snr", "inu_stat", "inu_csr"]
# Units laid out as partitions, each partition as its own top
PARTITIONS = {
    "inu_tnr": ["inu_tnr_front", "inu_tnr_back", "inu_tnr_ctrl"],
}
PARTS = [part for unit in UNITS for part in PARTITIONS.get(unit, [])]
CHECKED = UNITS + PARTS
CORNERS = ["WC", "BC"]

MACRO_RE = re.compile(r"fake(?:ram7?|regfile)_(\d+)x(\d+)$")
FLOP_RE = re.compile(r"(?:ASYNC_)?DFF\w*_ASAP7|SDF\w*_ASAP7")
LATCH_RE = re.compile(r"D[HL]L\w*_ASAP7")
COUNT_RE = re.compile(r"^\s*(\d+)\s+(-|[\d.]+(?:[eE][+-]?\d+)?)\s+(\S+)\s*$")


def fail(msg):
    print(f"FAIL: {msg}")
    sys.exit(1)


def read(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read()
    except OSError as err:
        fail(f"missing report: {err}")
    return ""


# SYNTHESIS

def stat_blocks(text):
    """Split Yosys 'stat -liberty' output into its blocks, keyed by module name."""
    blocks = {}
    parts = re.split(r"^=== (.+?) ===$", text, flags=re.M)
    for name, body in zip(parts[1::2], parts[2::2]):
        blocks[name] = body
    return blocks


def parse_cells(name, body):
    """Cell counts and areas of one statistics block, submodule instances apart."""
    lines = body.splitlines()
    start = None
    total = None
    for index, line in enumerate(lines):
        match = COUNT_RE.match(line)
        if match and match.group(3) == "cells":
            start = index + 1
            total = int(match.group(1))
            break
    if start is None:
        fail(f"no cell count in the statistics of {name}")
    cells = {}
    submodules = {}
    target = cells
    for line in lines[start:]:
        if not line.strip():
            break
        match = COUNT_RE.match(line)
        if not match:
            fail(f"unparsed line in the cell list of {name}: {line.strip()!r}")
        count, area, cell = int(match.group(1)), match.group(2), match.group(3)
        if cell == "submodules":
            target = submodules
            continue
        if area == "-" and target is cells:
            fail(f"no area for cell {cell} in {name}")
        target[cell] = (count, 0.0 if area == "-" else float(area))
    if sum(count for count, _ in cells.values()) != total:
        fail(f"cell list of {name} sums to {sum(c for c, _ in cells.values())}, "
             f"report says {total} cells")
    generic = sorted(cell for cell in cells if cell.startswith("$"))
    if generic:
        fail(f"unmapped cells in {name}: {', '.join(generic)}")
    return cells, submodules


def summarize(cells):
    """Cells, flip-flops, macros, macro bits and area, standard cells and macros apart."""
    flops = sum(count for cell, (count, _) in cells.items() if FLOP_RE.match(cell))
    latches = sum(count for cell, (count, _) in cells.items() if LATCH_RE.match(cell))
    macros = {}
    for cell, (count, area) in cells.items():
        match = MACRO_RE.match(cell)
        if match:
            macros[cell] = (count, count * int(match.group(1)) * int(match.group(2)), area)
    std_area = sum(area for cell, (_, area) in cells.items() if cell not in macros)
    return {
        "cells": sum(count for count, _ in cells.values()),
        "flops": flops,
        "latches": latches,
        "macros": macros,
        "macro_count": sum(count for count, _, _ in macros.values()),
        "macro_bits": sum(bits for _, bits, _ in macros.values()),
        "std_area": std_area,
        "macro_area": sum(area for _, _, area in macros.values()),
    }


def parse_stat(text):
    """Totals of the top and figures of each kept unit."""
    blocks = stat_blocks(text)
    top_block = blocks.get(TOP)
    if top_block is None:
        fail(f"no statistics block for {TOP} in the synthesis report")
    glue, submodules = parse_cells(TOP, top_block)
    units = {}
    for unit in UNITS:
        names = [name for name in blocks if name.split("$")[0] == unit]
        if len(names) != 1:
            fail(f"expected one statistics block of {unit}, found {len(names)}")
        cells, nested = parse_cells(names[0], blocks[names[0]])
        if nested:
            fail(f"{unit} keeps submodules: {', '.join(nested)}")
        if submodules.get(names[0], (0, 0.0))[0] != 1:
            fail(f"{names[0]} is not instantiated once in {TOP}")
        units[unit] = summarize(cells)
    extra = sorted(set(submodules) - {name for name in blocks if name.split("$")[0] in UNITS})
    if extra:
        fail(f"{TOP} instantiates modules outside the units: {', '.join(extra)}")
    units["top level"] = summarize(glue)

    total = {key: sum(unit[key] for unit in units.values())
             for key in ("cells", "flops", "latches", "macro_count", "macro_bits", "std_area",
                         "macro_area")}
    macros = {}
    for unit in units.values():
        for cell, (count, bits, _) in unit["macros"].items():
            old = macros.get(cell, (0, 0))
            macros[cell] = (old[0] + count, old[1] + bits)
    total["macros"] = macros

    hier = blocks.get("design hierarchy")
    if hier is not None:
        match = re.search(rf"^\s*(\d+)\s+\S+\s+{TOP}\s*$", hier, re.M)
        if not match:
            fail(f"no total for {TOP} in the design hierarchy block")
        if int(match.group(1)) != total["cells"]:
            fail(f"units sum to {total['cells']} cells, design hierarchy says {match.group(1)}")
    return total, units


def parse_sta(text):
    """Worst setup slack in picoseconds from the timing log."""
    if re.search(r"^\s*Error", text, re.M):
        fail("the timing run reported an error")
    match = re.search(r"^worst setup slack \(ps\): (-?[\d.]+)$", text, re.M)
    if not match:
        fail("no worst setup slack in the timing log")
    tns = re.search(r"^total negative slack \(ps\): (-?[\d.]+)$", text, re.M)
    if not tns:
        fail("no total negative slack in the timing log")
    return float(match.group(1)), float(tns.group(1))


def parse_paths(text):
    """Port bits and input-to-output paths of each unit and partition, from syn/port_paths.tcl."""
    ports = {}
    paths = {unit: set() for unit in CHECKED}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 4 and fields[0] == "ports" and fields[1] in CHECKED:
            ports[fields[1]] = (int(fields[2]), int(fields[3]))
        elif len(fields) == 4 and fields[0] == "path" and fields[1] in CHECKED:
            paths[fields[1]].add((fields[2], fields[3]))
        else:
            fail(f"unparsed line in the port-path report: {line!r}")
    missing = [unit for unit in CHECKED if unit not in ports]
    if missing:
        fail(f"no port count for {', '.join(missing)} in the port-path report")
    return ports, paths


def listed_paths(text):
    """The paths that the architecture note lists under Paths through a unit."""
    section = re.search(r"^Paths through a unit\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{3,}\n|\Z)", text,
                        re.M | re.S)
    if not section:
        fail("no section Paths through a unit in the architecture note")
    rows = re.findall(r"^   \* - ``(inu_\w+)``\n     - ``(\w+)``\n     - ``(\w+)``$",
                      section.group(1), re.M)
    listed = {unit: set() for unit in CHECKED}
    for unit, source, sink in rows:
        if unit not in listed:
            fail(f"unknown unit {unit} in the listed paths")
        listed[unit].add((source, sink))
    return listed


def synth(stat_path, sta_path, paths_path, arch_path):
    total, units = parse_stat(read(stat_path))
    slack, tns = parse_sta(read(sta_path))
    ports, paths = parse_paths(read(paths_path))
    listed = listed_paths(read(arch_path))

    if not total["macros"]:
        fail("no RAM macros in the netlist")
    if total["flops"] == 0:
        fail("no flip-flops in the netlist")
    if total["latches"]:
        fail(f"{total['latches']} latches in the netlist")
    storage = (total["macro_bits"] + total["flops"]) / 1000.0

    print(f"cells: {total['cells']} ({total['macro_count']} macros)")
    for name in sorted(total["macros"]):
        count, bits = total["macros"][name]
        print(f"  {name}: {count}, {bits} bits")
    print(f"macro bits (physical): {total['macro_bits']}")
    print(f"flip-flop bits: {total['flops']}")
    print(f"area (um2): standard cells {total['std_area']:.1f}, macros {total['macro_area']:.1f}")
    verdict = "met" if storage <= TARGET_KBIT else "MISSED"
    print(f"line storage: {storage:.1f} kbit against at most {TARGET_KBIT:.0f} kbit: {verdict}")
    timing = "met" if slack >= 0.0 else "MISSED"
    print(f"worst setup slack at the slow corner: {slack:.1f} ps (total negative {tns:.1f} ps): "
          f"{timing}")

    print()
    print(f"{'unit':<10} {'cells':>8} {'flops':>7} {'macros':>6} {'macro bits':>10} "
          f"{'std um2':>9} {'macro um2':>10} {'in bits':>7} {'out bits':>8} {'paths':>5} "
          f"{'listed':>6}")
    paths_ok = True
    for name, unit in units.items():
        line = (f"{name:<10} {unit['cells']:>8} {unit['flops']:>7} {unit['macro_count']:>6} "
                f"{unit['macro_bits']:>10} {unit['std_area']:>9.1f} {unit['macro_area']:>10.1f}")
        if name in ports:
            line += (f" {ports[name][0]:>7} {ports[name][1]:>8} {len(paths[name]):>5} "
                     f"{len(listed[name]):>6}")
            paths_ok = paths_ok and paths[name] == listed[name]
        print(line)
    for name in PARTS:
        print(f"{name:<10} {'':>8} {'':>7} {'':>6} {'':>10} {'':>9} {'':>10} {ports[name][0]:>7} "
              f"{ports[name][1]:>8} {len(paths[name]):>5} {len(listed[name]):>6}")
        paths_ok = paths_ok and paths[name] == listed[name]
    for name in CHECKED:
        for source, sink in sorted(paths[name] - listed[name]):
            print(f"unlisted path in {name}: {source} -> {sink}")
        for source, sink in sorted(listed[name] - paths[name]):
            print(f"listed path not found in {name}: {source} -> {sink}")
    print(f"input-to-output paths of the units and partitions: "
          f"{'as listed' if paths_ok else 'MISSED'}")
    return 0 if storage <= TARGET_KBIT and slack >= 0.0 and paths_ok else 1


# LAYOUT

def elapsed_seconds(text):
    """GNU time's %E field, [h:]mm:ss.ss."""
    seconds = 0.0
    for field in text.split(":"):
        seconds = seconds * 60 + float(field)
    return seconds


def figure(pattern, text, what, unit):
    match = re.search(pattern, text, re.M)
    if not match:
        fail(f"{unit}: no {what}")
    return match.groups()


def pnr_unit(work, unit):
    logs = os.path.join(work, "logs", "asap7", "inuvik", unit)
    reports = os.path.join(work, "reports", "asap7", "inuvik", unit)
    row = {"unit": unit}

    # Run time and peak memory of every step
    steps = sorted(glob.glob(os.path.join(logs, "*.log")))
    if not steps:
        fail(f"{unit}: no flow logs in {logs}")
    seconds = 0.0
    peak = 0
    for path in steps:
        if path.endswith(".tmp.log"):
            fail(f"{unit}: step {os.path.basename(path)} did not finish")
        if path.endswith("6_sta.log"):
            continue
        timing = re.findall(r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$",
                            read(path), re.M)
        if not timing:
            fail(f"{unit}: no elapsed time in {os.path.basename(path)}")
        for elapsed, memory in timing:
            seconds += elapsed_seconds(elapsed)
            peak = max(peak, int(memory))
    row["hours"] = seconds / 3600.0
    row["peak_gb"] = peak / 1024.0 / 1024.0

    # Router violations, from the report and from the router's last count
    drc_text = read(os.path.join(reports, "5_route_drc.rpt"))
    row["drc"] = len(re.findall(r"^\s*violation type:", drc_text, re.M))
    counts = re.findall(r"Number of violations = (\d+)\.", read(os.path.join(logs, "5_2_route.log")))
    if not counts:
        fail(f"{unit}: no violation count in the detailed route log")
    if int(counts[-1]) != row["drc"]:
        fail(f"{unit}: router log ends at {counts[-1]} violations, the DRC report lists "
             f"{row['drc']}")

    # Utilization from the flow's final report
    final = read(os.path.join(logs, "6_report.log"))
    (util,) = figure(r"^Design area [\d.]+ um\^2 ([\d.]+)% utilization\.$", final,
                     "design area in the final report", unit)
    row["util"] = float(util)

    # Cells, area, nets and slack per corner from pnr_sta.tcl
    sta = read(os.path.join(logs, "6_sta.log"))
    if re.search(r"^\s*(?:Error|\[ERROR)", sta, re.M):
        fail(f"{unit}: the corner timing run reported an error")
    (row["build"],) = figure(r"^pnr build: (full|reduced \(.*\))$", sta, "build", unit)
    std, macros = figure(r"^pnr cells: (\d+) standard, (\d+) macros$", sta, "cell count", unit)
    row["cells"], row["macros"] = int(std), int(macros)
    area = figure(r"^pnr area \(um2\): standard ([\d.]+), macros ([\d.]+), core ([\d.]+)$", sta,
                  "area", unit)
    row["std_area"], row["macro_area"] = float(area[0]), float(area[1])
    routed, unrouted = figure(r"^pnr nets: (\d+) routed, (\d+) unrouted$", sta, "net count", unit)
    row["routed"], row["unrouted"] = int(routed), int(unrouted)
    for corner in CORNERS:
        for check in ("setup", "hold"):
            worst, tns = figure(rf"^pnr {corner} {check} \(ps\): worst (-?[\d.]+), "
                                rf"total negative (-?[\d.]+)$", sta, f"{corner} {check} slack",
                                unit)
            row[f"{corner}_{check}"] = (float(worst), float(tns))

    row["met"] = (row["unrouted"] == 0 and row["drc"] == 0
                  and all(row[f"{c}_{k}"][0] >= 0.0 for c in CORNERS for k in ("setup", "hold")))
    return row


def pnr(work, units):
    rows = [pnr_unit(work, unit) for unit in units]
    slack_heads = " ".join(f"{c + ' ' + k:>17}" for c in CORNERS for k in ("setup", "hold"))
    print(f"{'unit':<9} {'cells':>7} {'macros':>6} {'std um2':>9} {'macro um2':>10} {'util%':>5} "
          f"{slack_heads} {'routed':>7} {'unrouted':>8} {'DRC':>4} {'hours':>5} {'peak GB':>7} "
          f"verdict")
    for row in rows:
        slacks = " ".join(f"{row[f'{c}_{k}'][0]:>8.1f}/{row[f'{c}_{k}'][1]:<8.1f}"
                          for c in CORNERS for k in ("setup", "hold"))
        print(f"{row['unit']:<9} {row['cells']:>7} {row['macros']:>6} {row['std_area']:>9.1f} "
              f"{row['macro_area']:>10.1f} {row['util']:>5.1f} {slacks} {row['routed']:>7} "
              f"{row['unrouted']:>8} {row['drc']:>4} {row['hours']:>5.2f} {row['peak_gb']:>7.1f} "
              f"{'met' if row['met'] else 'MISSED':<7} {row['build']}")
    print("slack columns: worst/total negative in ps")
    return 0 if all(row["met"] for row in rows) else 1


def main():
    args = sys.argv[1:]
    if len(args) == 5 and args[0] == "synth":
        sys.exit(synth(*args[1:]))
    if len(args) >= 3 and args[0] == "pnr":
        unknown = [unit for unit in args[2:] if unit not in CHECKED]
        if unknown:
            fail(f"unknown units: {', '.join(unknown)}")
        sys.exit(pnr(args[1], args[2:]))
    fail("usage: report.py synth synth_stat.txt sta.log port_paths.txt architecture.rst | "
         "report.py pnr work_dir unit...")


if __name__ == "__main__":
    main()
