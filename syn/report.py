#!/usr/bin/env python3
"""Print the synthesis and layout figures from the OpenROAD flow's reports."""
import glob
import os
import re
import sys

TARGET_KBIT = 640.0
TOP = "inu_top"
UNITS = ["inu_rx", "inu_stg", "inu_mem", "inu_mrg", "inu_tnr", "inu_snr", "inu_stat", "inu_csr"]
CORNERS = ["WC", "BC"]

MACRO_RE = re.compile(r"fake(?:ram7?|regfile)_(\d+)x(\d+)$")
FLOP_RE = re.compile(r"(?:ASYNC_)?DFF\w*_ASAP7|SDF\w*_ASAP7")
LATCH_RE = re.compile(r"D[HL]L\w*_ASAP7")
COUNT_RE = re.compile(r"^\s*(\d+)\s+(-|[\d.]+(?:[eE][+-]?\d+)?)\s+(\S+)\s*$")
# A slack beyond a microsecond at a 2.2 ns clock can only be the timer's infinity
SLACK_LIMIT_PS = 1.0e6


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


def figure(pattern, text, what):
    """The groups of the one line that matches pattern."""
    matches = list(re.finditer(pattern, text, re.M))
    if not matches:
        fail(f"no {what}")
    if len(matches) > 1:
        fail(f"{what} given {len(matches)} times")
    return matches[0].groups()


def slack_figure(text, what):
    """A slack figure in ps. The timing scripts print none where no path was timed."""
    if text == "none":
        fail(f"{what}: no timed path")
    value = float(text)
    if abs(value) > SLACK_LIMIT_PS:
        fail(f"{what}: {text} ps is no path's slack")
    return value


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
    if hier is None:
        fail("no design hierarchy block in the synthesis report")
    match = re.search(rf"^\s*(\d+)\s+\S+\s+{TOP}\s*$", hier, re.M)
    if not match:
        fail(f"no total for {TOP} in the design hierarchy block")
    if int(match.group(1)) != total["cells"]:
        fail(f"units sum to {total['cells']} cells, design hierarchy says {match.group(1)}")
    return total, units


def parse_sta(text):
    """Worst setup slack and total negative slack in picoseconds from the timing log."""
    error = re.search(r"^\s*(?:Error|\[ERROR).*$", text, re.M)
    if error:
        fail(f"the timing run reported an error: {error.group(0).strip()}")
    missing = re.search(r"^.*module \S+ not found.*$", text, re.M)
    if missing:
        fail(f"a cell of the netlist did not link: {missing.group(0).strip()}")
    (untimed,) = figure(r"^cells without a timing model: (\d+)$", text,
                        "count of cells without a timing model in the timing log")
    if int(untimed):
        fail(f"{untimed} cells without a timing model in the timing run")
    (worst,) = figure(r"^worst setup slack \(ps\): (none|-?[\d.]+)$", text,
                      "worst setup slack in the timing log")
    (tns,) = figure(r"^total negative slack \(ps\): (-?[\d.]+)$", text,
                    "total negative slack in the timing log")
    if re.search(r"^No paths found\.$", text, re.M):
        fail("a path report of the timing run found no path")
    if not re.search(r"^\s*-?[\d.]+\s+slack \((?:MET|VIOLATED)\)$", text, re.M):
        fail("no path report in the timing log")
    return slack_figure(worst, "worst setup slack"), float(tns)


def layout_tops(partitions):
    """The units and the partitions that syn/Makefile lays out in place of their unit."""
    names = partitions.split()
    for name in names:
        if name in UNITS or not any(name.startswith(unit + "_") for unit in UNITS):
            fail(f"partition {name} is not named after its unit")
    if len(set(names)) != len(names):
        fail("a partition is given twice")
    return UNITS + names


def parse_paths(text, tops):
    """Port bits and input-to-output paths of each unit and partition, from syn/port_paths.tcl."""
    ports = {}
    paths = {}
    for line in text.splitlines():
        fields = line.split()
        if (len(fields) == 4 and fields[0] == "ports" and fields[1] in tops
                and fields[2].isdigit() and fields[3].isdigit()):
            if fields[1] in ports:
                fail(f"port count of {fields[1]} given twice in the port-path report")
            ports[fields[1]] = (int(fields[2]), int(fields[3]))
            paths[fields[1]] = set()
        elif len(fields) == 4 and fields[0] == "path" and fields[1] in ports:
            paths[fields[1]].add((fields[2], fields[3]))
        else:
            fail(f"unparsed line in the port-path report: {line!r}")
    missing = [top for top in tops if top not in ports]
    if missing:
        fail(f"no port count for {', '.join(missing)} in the port-path report")
    return ports, paths


def list_table_rows(text, where):
    """Cells of each row of the first list-table in text, header included."""
    lines = text.splitlines()
    start = next((index for index, line in enumerate(lines)
                  if line.strip() == ".. list-table::"), None)
    if start is None:
        fail(f"no list-table in {where}")
    rows = []
    for line in lines[start + 1:]:
        if not line.strip() or re.match(r"^   :[\w-]+:", line):
            continue
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif (line.startswith("     - ") or line.rstrip() == "     -") and rows:
            rows[-1].append(line[7:])
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.startswith(" "):
            fail(f"unparsed line in the list-table of {where}: {line.strip()!r}")
        else:
            break
    return rows


def listed_paths(text, tops):
    """The paths that the architecture note lists under Paths through a unit."""
    section = re.search(r"^Paths through a unit\n-+\n(.*?)(?=^\S[^\n]*\n[-=]{3,}\n|\Z)", text,
                        re.M | re.S)
    if not section:
        fail("no section Paths through a unit in the architecture note")
    where = "the section Paths through a unit"
    rows = list_table_rows(section.group(1), where)
    if not rows or rows[0] != ["Unit", "From", "To", "Why"]:
        fail(f"the list-table of {where} does not begin with the header Unit, From, To, Why")
    listed = {unit: set() for unit in tops}
    for row in rows[1:]:
        cells = [re.fullmatch(r"``(\w+)``", cell) for cell in row[:3]]
        if len(row) != 4 or not all(cells):
            fail(f"unparsed row in the list-table of {where}: {' | '.join(row)!r}")
        unit, source, sink = (cell.group(1) for cell in cells)
        if unit not in listed:
            fail(f"unknown unit or partition {unit} in the listed paths")
        if (source, sink) in listed[unit]:
            fail(f"path {source} -> {sink} of {unit} listed twice")
        listed[unit].add((source, sink))
    # A partition keeps the port names of its unit. It may carry a path of its unit, which
    # the unit's links need, but never one of its own between two partitions.
    for top in listed:
        if top in UNITS:
            continue
        unit = next(name for name in UNITS if top.startswith(name + "_"))
        for source, sink in sorted(listed[top] - listed[unit]):
            fail(f"path {source} -> {sink} listed for partition {top} but not for its unit "
                 f"{unit}")
    return listed


def synth(partitions, stat_path, sta_path, paths_path, arch_path):
    total, units = parse_stat(read(stat_path))
    slack, tns = parse_sta(read(sta_path))
    ports, paths = parse_paths(read(paths_path), layout_tops(partitions))
    listed = listed_paths(read(arch_path), ports)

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
    print(f"{'unit':<14} {'cells':>8} {'flops':>7} {'macros':>6} {'macro bits':>10} "
          f"{'std um2':>9} {'macro um2':>10} {'in bits':>7} {'out bits':>8} {'paths':>5} "
          f"{'listed':>6}")
    paths_ok = True
    for name, unit in units.items():
        line = (f"{name:<14} {unit['cells']:>8} {unit['flops']:>7} {unit['macro_count']:>6} "
                f"{unit['macro_bits']:>10} {unit['std_area']:>9.1f} {unit['macro_area']:>10.1f}")
        if name in ports:
            line += (f" {ports[name][0]:>7} {ports[name][1]:>8} {len(paths[name]):>5} "
                     f"{len(listed[name]):>6}")
            paths_ok = paths_ok and paths[name] == listed[name]
        print(line)
    # make synth flattens a partition into its unit, so a partition row shows only its ports
    for name in ports:
        if name not in UNITS:
            print(f"{name:<14} {'':>8} {'':>7} {'':>6} {'':>10} {'':>9} {'':>10} "
                  f"{ports[name][0]:>7} {ports[name][1]:>8} {len(paths[name]):>5} "
                  f"{len(listed[name]):>6}")
            paths_ok = paths_ok and paths[name] == listed[name]
    for name in ports:
        for source, sink in sorted(paths[name] - listed[name]):
            print(f"unlisted path in {name}: {source} -> {sink}")
        for source, sink in sorted(listed[name] - paths[name]):
            print(f"listed path not found in {name}: {source} -> {sink}")
    print(f"input-to-output paths of the units and partitions: "
          f"{'as listed' if paths_ok else 'MISSED'}")
    return 0 if storage <= TARGET_KBIT and slack >= 0.0 and paths_ok else 1


# LAYOUT

CHECKS = [("setup", "hold"), ("recovery", "removal")]
TIME_LINE = r"^Elapsed time: ([\d:.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$"
STEP_FAILED = (r"^(?:Command exited with non-zero status \d+|Command terminated by signal \d+"
               r"|\[ERROR.*)$")


def elapsed_seconds(text):
    """GNU time's %E field, [h:]mm:ss.ss."""
    seconds = 0.0
    for field in text.split(":"):
        seconds = seconds * 60 + float(field)
    return seconds


def drc_violations(text, unit):
    """Entries of the router's DRC report: a type, its sources, an optional comment, a box."""
    count = 0
    expect = "type"
    for line in text.splitlines():
        if not line.strip():
            continue
        if expect == "type" and re.match(r"^\s*violation type: \S", line):
            count += 1
            expect = "srcs"
        elif expect == "srcs" and re.match(r"^\s*srcs:", line):
            expect = "bbox"
        elif expect == "bbox" and re.match(r"^\s*(?:comment|congestion information): ", line):
            expect = "box only"
        elif expect in ("bbox", "box only") and re.match(
                r"^\s*bbox = \(\s*-?[\d.]+,\s*-?[\d.]+\s*\) - \(\s*-?[\d.]+,\s*-?[\d.]+\s*\) "
                r"on Layer \S+$", line):
            expect = "type"
        else:
            fail(f"{unit}: unparsed line in the DRC report: {line.strip()!r}")
    if expect != "type":
        fail(f"{unit}: the DRC report ends inside a violation")
    return count


def path_reports(text, unit):
    """Each corner's path report of each check must show a path that ends in a slack."""
    parts = re.split(r"^pnr report: (\S+) (\S+)$", text, flags=re.M)
    sections = {}
    for corner, check, body in zip(parts[1::3], parts[2::3], parts[3::3]):
        if (corner, check) in sections:
            fail(f"{unit}: path report of {corner} {check} given twice")
        sections[(corner, check)] = body
    for corner in CORNERS:
        for check in (name for pair in CHECKS for name in pair):
            body = sections.get((corner, check))
            where = f"{unit}: path report of {corner} {check}"
            if body is None:
                fail(f"{where} missing")
            if re.search(r"^No paths found\.$", body, re.M):
                fail(f"{where} found no path")
            if not re.search(r"^\s*-?[\d.]+\s+slack \((?:MET|VIOLATED)\)$", body, re.M):
                fail(f"{where} shows no slack")
            if check in CHECKS[1] and not re.search(rf"\({check} check against ", body):
                fail(f"{where} shows no {check} check")


def pnr_unit(work, unit):
    logs = os.path.join(work, "logs", "asap7", "inuvik", unit)
    reports = os.path.join(work, "reports", "asap7", "inuvik", unit)
    row = {"unit": unit}

    # Run time and peak memory of every step. The flow keeps the log of a failed step, and
    # GNU time still gives its figures, so each log is read for the failure as well.
    steps = sorted(glob.glob(os.path.join(logs, "*.log")))
    if not steps:
        fail(f"{unit}: no flow logs in {logs}")
    seconds = 0.0
    peak = 0
    for path in steps:
        name = os.path.basename(path)
        if name.endswith(".tmp.log"):
            fail(f"{unit}: step {name} did not finish")
        if name == "6_sta.log":
            continue
        text = read(path)
        failed = re.search(STEP_FAILED, text, re.M)
        if failed:
            fail(f"{unit}: step {name} failed: {failed.group(0)}")
        timing = re.findall(TIME_LINE, text, re.M)
        if not timing:
            fail(f"{unit}: no elapsed time in {name}")
        for elapsed, memory in timing:
            seconds += elapsed_seconds(elapsed)
            peak = max(peak, int(memory))
    row["hours"] = seconds / 3600.0
    row["peak_gb"] = peak / 1024.0 / 1024.0

    # Router violations, from the report and from the router's last count
    row["drc"] = drc_violations(read(os.path.join(reports, "5_route_drc.rpt")), unit)
    counts = re.findall(r"Number of violations = (\d+)\.", read(os.path.join(logs, "5_2_route.log")))
    if not counts:
        fail(f"{unit}: no violation count in the detailed route log")
    if int(counts[-1]) != row["drc"]:
        fail(f"{unit}: router log ends at {counts[-1]} violations, the DRC report lists "
             f"{row['drc']}")

    # Utilization from the flow's final report
    final = read(os.path.join(logs, "6_report.log"))
    (util,) = figure(r"^Design area [\d.]+ um\^2 ([\d.]+)% utilization\.$", final,
                     f"design area in the final report of {unit}")
    row["util"] = float(util)

    # Cells, area, nets and slack per corner from pnr_sta.tcl
    sta = read(os.path.join(logs, "6_sta.log"))
    error = re.search(r"^\s*(?:Error|\[ERROR).*$", sta, re.M)
    if error:
        fail(f"{unit}: the corner timing run reported an error: {error.group(0).strip()}")
    (row["build"],) = figure(r"^pnr build: (full|reduced \(.*\))$", sta, f"build of {unit}")
    std, macros = figure(r"^pnr cells: (\d+) standard, (\d+) macros$", sta,
                         f"cell count of {unit}")
    row["cells"], row["macros"] = int(std), int(macros)
    area = figure(r"^pnr area \(um2\): standard ([\d.]+), macros ([\d.]+), core ([\d.]+)$", sta,
                  f"area of {unit}")
    row["std_area"], row["macro_area"] = float(area[0]), float(area[1])
    (untimed,) = figure(r"^pnr cells without a timing model: (\d+)$", sta,
                        f"count of cells without a timing model of {unit}")
    if int(untimed):
        fail(f"{unit}: {untimed} cells without a timing model")
    routed, unrouted = figure(r"^pnr nets: (\d+) routed, (\d+) unrouted$", sta,
                              f"net count of {unit}")
    row["routed"], row["unrouted"] = int(routed), int(unrouted)
    if row["routed"] == 0:
        fail(f"{unit}: no routed net")
    endpoints = set()
    for corner in CORNERS:
        for check in CHECKS[0]:
            worst, tns = figure(rf"^pnr {corner} {check} \(ps\): worst (none|-?[\d.]+), "
                                rf"total negative (-?[\d.]+)$", sta,
                                f"{corner} {check} slack of {unit}")
            row[f"{corner}_{check}"] = (slack_figure(worst, f"{unit}: {corner} {check}"),
                                        float(tns))
        # The reset is timed when every corner has recovery and removal checks on it
        for check in CHECKS[1]:
            found = figure(rf"^pnr {corner} {check} \(ps\): (?:none, endpoints 0|worst "
                           rf"(-?[\d.]+), total negative (-?[\d.]+), endpoints (\d+))$", sta,
                           f"{corner} {check} slack of {unit}")
            if found[0] is None or int(found[2]) == 0:
                fail(f"{unit}: the reset is not timed, no {check} check at {corner}")
            row[f"{corner}_{check}"] = (slack_figure(found[0], f"{unit}: {corner} {check}"),
                                        float(found[1]))
            endpoints.add(int(found[2]))
    if len(endpoints) != 1:
        fail(f"{unit}: recovery and removal time different pin counts at the two corners: "
             f"{', '.join(str(count) for count in sorted(endpoints))}")
    row["reset_pins"] = endpoints.pop()
    path_reports(sta, unit)

    row["met"] = (row["unrouted"] == 0 and row["drc"] == 0
                  and all(row[f"{c}_{k}"][0] >= 0.0
                          for c in CORNERS for pair in CHECKS for k in pair))
    return row


def pnr(partitions, work, units):
    tops = layout_tops(partitions)
    unknown = [unit for unit in units if unit not in tops]
    if unknown:
        fail(f"unknown units or partitions: {', '.join(unknown)}")
    rows = [pnr_unit(work, unit) for unit in units]
    slack_heads = " ".join(f"{c + ' ' + k:>17}" for c in CORNERS for k in CHECKS[0])
    print(f"{'unit':<14} {'cells':>7} {'macros':>6} {'std um2':>9} {'macro um2':>10} {'util%':>5} "
          f"{slack_heads} {'routed':>7} {'unrouted':>8} {'DRC':>4} {'hours':>5} {'peak GB':>7} "
          f"verdict")
    for row in rows:
        slacks = " ".join(f"{row[f'{c}_{k}'][0]:>8.1f}/{row[f'{c}_{k}'][1]:<8.1f}"
                          for c in CORNERS for k in CHECKS[0])
        print(f"{row['unit']:<14} {row['cells']:>7} {row['macros']:>6} {row['std_area']:>9.1f} "
              f"{row['macro_area']:>10.1f} {row['util']:>5.1f} {slacks} {row['routed']:>7} "
              f"{row['unrouted']:>8} {row['drc']:>4} {row['hours']:>5.2f} {row['peak_gb']:>7.1f} "
              f"{'met' if row['met'] else 'MISSED':<7} {row['build']}")
    print("slack columns: worst/total negative in ps")
    print()
    reset_heads = " ".join(f"{c + ' ' + k:>17}" for c in CORNERS for k in CHECKS[1])
    print(f"{'unit':<14} {reset_heads} {'reset pins':>10}")
    for row in rows:
        slacks = " ".join(f"{row[f'{c}_{k}'][0]:>8.1f}/{row[f'{c}_{k}'][1]:<8.1f}"
                          for c in CORNERS for k in CHECKS[1])
        print(f"{row['unit']:<14} {slacks} {row['reset_pins']:>10}")
    print("reset columns: worst/total negative in ps of the recovery and removal checks, and the "
          "reset pins they time")
    return 0 if all(row["met"] for row in rows) else 1


def main():
    args = sys.argv[1:]
    if len(args) >= 3 and args[1] == "--partitions":
        mode, partitions, rest = args[0], args[2], args[3:]
        if mode == "synth" and len(rest) == 4:
            sys.exit(synth(partitions, *rest))
        if mode == "pnr" and len(rest) >= 2:
            sys.exit(pnr(partitions, rest[0], rest[1:]))
    fail("usage: report.py synth --partitions 'partition...' synth_stat.txt sta.log "
         "port_paths.txt architecture.rst | report.py pnr --partitions 'partition...' work_dir "
         "unit...")


if __name__ == "__main__":
    main()
