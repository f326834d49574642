#!/usr/bin/env python3
"""Print line storage, cell count and worst setup slack from the synthesis reports."""
import re
import sys

TARGET_KBIT = 640.0
TOP = "inu_top"

MACRO_RE = re.compile(r"fake(?:ram7?|regfile)_(\d+)x(\d+)$")
FLOP_RE = re.compile(r"(?:ASYNC_)?DFF\w*_ASAP7|SDF\w*_ASAP7")
LATCH_RE = re.compile(r"D[HL]L\w*_ASAP7")


def fail(msg):
    print(f"FAIL: {msg}")
    sys.exit(1)


def read(path):
    try:
        with open(path, encoding="utf-8") as handle:
            return handle.read()
    except OSError as err:
        fail(f"missing report: {err}")
    return ""


def parse_stat(text):
    """Cell counts of the flattened top from the statistics of Yosys 'stat -liberty'."""
    block = re.search(rf"^=== {TOP} ===$(.*?)^\s*Chip area for module '\\{TOP}'", text,
                      re.M | re.S)
    if not block:
        fail(f"no statistics block with a chip area for {TOP} in the synthesis report")
    lines = block.group(1).splitlines()
    total = None
    cells = {}
    for line in lines:
        if total is None:
            match = re.match(r"^\s*(\d+)\s+\S+\s+cells\s*$", line)
            if match:
                total = int(match.group(1))
            continue
        if not line.strip() or "Area for cell type" in line:
            continue
        match = re.match(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", line)
        if not match:
            fail(f"unparsed line in the cell list: {line.strip()!r}")
        cells[match.group(2)] = int(match.group(1))
    if total is None or not cells:
        fail("no cell list in the synthesis report")
    if sum(cells.values()) != total:
        fail(f"cell list sums to {sum(cells.values())}, report says {total} cells")
    generic = sorted(name for name in cells if name.startswith("$"))
    if generic:
        fail(f"unmapped cells in the netlist: {', '.join(generic)}")
    return total, cells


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


def main():
    if len(sys.argv) != 3:
        fail("usage: report.py synth_stat.txt sta.log")
    total, cells = parse_stat(read(sys.argv[1]))
    slack, tns = parse_sta(read(sys.argv[2]))

    macros = {}
    for name, count in cells.items():
        match = MACRO_RE.match(name)
        if match:
            macros[name] = (count, count * int(match.group(1)) * int(match.group(2)))
    if not macros:
        fail("no RAM macros in the netlist")
    flops = sum(count for name, count in cells.items() if FLOP_RE.match(name))
    if flops == 0:
        fail("no flip-flops in the netlist")
    latches = sum(count for name, count in cells.items() if LATCH_RE.match(name))
    if latches:
        fail(f"{latches} latches in the netlist")

    macro_count = sum(count for count, _ in macros.values())
    macro_bits = sum(bits for _, bits in macros.values())
    storage = (macro_bits + flops) / 1000.0

    print(f"cells: {total} ({macro_count} macros)")
    for name in sorted(macros):
        count, bits = macros[name]
        print(f"  {name}: {count}, {bits} bits")
    print(f"macro bits (physical): {macro_bits}")
    print(f"flip-flop bits: {flops}")
    verdict = "met" if storage <= TARGET_KBIT else "MISSED"
    print(f"line storage: {storage:.1f} kbit against at most {TARGET_KBIT:.0f} kbit: {verdict}")
    timing = "met" if slack >= 0.0 else "MISSED"
    print(f"worst setup slack at the slow corner: {slack:.1f} ps (total negative {tns:.1f} ps): "
          f"{timing}")
    sys.exit(0 if storage <= TARGET_KBIT and slack >= 0.0 else 1)


if __name__ == "__main__":
    main()
