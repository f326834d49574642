#!/usr/bin/env python3
import contextlib
import io
import os
import re
import subprocess
import sys
import tempfile

HERE = os.path.dirname(os.path.abspath(__file__))
REPORT = os.path.join(HERE, "report.py")
PARTITIONS = "inu_tnr_front inu_tnr_back inu_snr_mean"
UNITS = ["inu_rx", "inu_stg", "inu_mem", "inu_mrg", "inu_tnr", "inu_snr", "inu_stat", "inu_csr"]
LAYOUTS = ["inu_mem", "inu_snr_mean"]

sys.path.insert(0, HERE)
import report  # noqa: E402


# SYNTHESIS INPUTS
# Cells of each unit as (cell, count, area of one), in the layout of Yosys's stat -liberty

UNIT_CELLS = {
    "inu_rx": [("AND2x2_ASAP7_75t_R", 812, 0.08748), ("DFFHQNx1_ASAP7_75t_R", 1904, 0.2916),
               ("fakeram7_256x32", 2, 262.4)],
    "inu_stg": [("AO21x1_ASAP7_75t_R", 6021, 0.08748), ("DFFHQNx1_ASAP7_75t_R", 3380, 0.2916),
                ("fakeram7_2048x39", 4, 2063.6)],
    "inu_mem": [("INVx1_ASAP7_75t_R", 1584, 0.04374), ("DFFHQNx1_ASAP7_75t_R", 569, 0.2916)],
    "inu_mrg": [("XNOR2x2_ASAP7_75t_R", 28334, 0.16038), ("DFFASRHQNx1_ASAP7_75t_R", 3572, 0.37908),
                ("fakeram7_256x256", 1, 2218.7)],
    "inu_tnr": [("MAJx2_ASAP7_75t_R", 68079, 0.13122), ("DFFHQNx1_ASAP7_75t_R", 11791, 0.2916)],
    "inu_snr": [("OA211x2_ASAP7_75t_R", 78532, 0.11664), ("DFFHQNx1_ASAP7_75t_R", 6386, 0.2916),
                ("fakeram7_64x256", 8, 1031.3)],
    "inu_stat": [("NAND2x1_ASAP7_75t_R", 10670, 0.08748), ("DFFHQNx1_ASAP7_75t_R", 2372, 0.2916),
                 ("fakeram_512x8", 8, 241.3)],
    "inu_csr": [("AO222x2_ASAP7_75t_R", 46391, 0.17496), ("DFFHQNx1_ASAP7_75t_R", 8186, 0.2916)],
}
GLUE_CELLS = [("DFFASRHQNx1_ASAP7_75t_R", 2, 0.37908), ("BUFx2_ASAP7_75t_R", 22, 0.07290)]


def area_text(area):
    return f"{area:.6g}" if area < 1000 else f"{area:.2E}"


def cell_line(cell, count, one):
    return f"{count:>9} {area_text(count * one):>8}   {cell}"


def stat_block(name, cells, submodules=()):
    total = sum(count for _, count, _ in cells)
    area = sum(count * one for _, count, one in cells)
    lines = [f"=== {name} ===", "",
             "        +----------Local Count, excluding submodules.",
             "        |        +-Local Area, excluding submodules.",
             "        |        | ",
             f"{total * 3:>9}        - wires", f"{total * 4:>9}        - wire bits",
             f"{40:>9}        - ports", f"{900:>9}        - port bits",
             f"{total:>9} {area_text(area):>8} cells"]
    for cell, count, one in sorted(cells):
        lines.append(cell_line(cell, count, one))
    if submodules:
        lines.append(f"{len(submodules):>9}        - submodules")
        for sub in submodules:
            lines.append(f"{1:>9}        -   {sub}")
    lines += ["", f"   Chip area for module '\\{name}': {area:.6f}",
              "     of which used for sequential elements: 0.000000 (0.00%)", ""]
    return "\n".join(lines) + "\n"


def synth_stat(unit_cells=None):
    unit_cells = unit_cells or UNIT_CELLS
    names = {unit: f"{unit}$inu_top.u_{unit[4:]}" for unit in unit_cells}
    text = ("Found gzip magic in file `asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz', decompressing "
            "using zlib.\n\n16. Printing statistics.\n\n")
    text += stat_block("inu_top", GLUE_CELLS, [names[unit] for unit in unit_cells])
    for unit, cells in unit_cells.items():
        text += stat_block(names[unit], cells)
    total = sum(count for cells in list(unit_cells.values()) + [GLUE_CELLS]
                for _, count, _ in cells)
    text += ("=== design hierarchy ===\n\n"
             "        +----------Count including submodules.\n"
             "        |        +-Area including submodules.\n"
             "        |        | \n"
             f"{total:>9} 8.12E+04 inu_top\n")
    for unit, cells in unit_cells.items():
        text += f"{sum(count for _, count, _ in cells):>9} 1.00E+03 {names[unit]}\n"
    return text


STA_LOG = """OpenSTA 3.1.0 GITDIR-NOT Copyright (c) 2026, Parallax Software, Inc.
License GPLv3: GNU GPL version 3 <http://gnu.org/licenses/gpl.html>

This is free software, and you are free to change and redistribute it
under certain conditions; type `show_copying' for details. 
This program comes with ABSOLUTELY NO WARRANTY; for details type `show_warranty'.
Warning 1212: asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz line 13156, timing group from output port.
cells without a timing model: 0
worst setup slack (ps): 512.6
total negative slack (ps): 0.0
max_delay/setup group clk

                                     Required  Actual
Endpoint                               Delay   Delay   Slack
------------------------------------------------------------
u_tnr.u_back.blend_q[3]$_DFF_P_/D (DFFHQNx1_ASAP7_75t_R) 2152.52 1640.00  512.60 (MET)

Startpoint: u_tnr.u_back.wgt_q[2]$_DFF_P_
            (rising edge-triggered flip-flop clocked by clk)
Endpoint: u_tnr.u_back.blend_q[3]$_DFF_P_
          (rising edge-triggered flip-flop clocked by clk)
Path Group: clk
Path Type: max

Fanout     Cap    Slew   Delay    Time   Description
-----------------------------------------------------------------------------
                  0.00    0.00    0.00   clock clk (rise edge)
                          0.00    0.00   clock network delay (ideal)
                  0.00    0.00    0.00 ^ u_tnr.u_back.wgt_q[2]$_DFF_P_/CLK (DFFHQNx1_ASAP7_75t_R)
     1    0.53   18.22 1640.00 1640.00 ^ u_tnr.u_back.blend_q[3]$_DFF_P_/D (DFFHQNx1_ASAP7_75t_R)
                               1640.00   data arrival time

                  0.00 2222.00 2222.00   clock clk (rise edge)
                          0.00 2222.00   clock network delay (ideal)
                        -50.00 2172.00   clock uncertainty
                          0.00 2172.00   clock reconvergence pessimism
                               2172.00 ^ u_tnr.u_back.blend_q[3]$_DFF_P_/CLK (DFFHQNx1_ASAP7_75t_R)
                        -19.48 2152.52   library setup time
                               2152.52   data required time
-----------------------------------------------------------------------------
                               2152.52   data required time
                               -1640.00   data arrival time
-----------------------------------------------------------------------------
                                512.52   slack (MET)


"""

LISTED = [("inu_stg", "sht_i", "sht_ready_o"), ("inu_mem", "m_axi_awready_i", "wr_req_ready_o")]

ARCHITECTURE = """Architecture
============

The block merges two exposures.

Paths through a unit
--------------------

The units have no combinational path from an input to an output except those below.

.. list-table::
   :header-rows: 1

   * - Unit
     - From
     - To
     - Why
   * - ``inu_stg``
     - ``sht_i``
     - ``sht_ready_o``
     - The ingress link answers in the cycle of the beat.
   * - ``inu_mem``
     - ``m_axi_awready_i``
     - ``wr_req_ready_o``
     - A write request is granted in the cycle its address is taken on the AW channel.

Partitions
----------

A unit too large to route is laid out as partitions.
"""


def port_paths():
    lines = [f"ports {top} {300 + index} {200 + index}"
             for index, top in enumerate(UNITS + PARTITIONS.split())]
    lines += [f"path {unit} {source} {sink}" for unit, source, sink in LISTED]
    return "\n".join(lines) + "\n"


def synth_inputs():
    return {"synth_stat.txt": synth_stat(), "sta.log": STA_LOG, "port_paths.txt": port_paths(),
            "architecture.rst": ARCHITECTURE}


# LAYOUT INPUTS
# Step logs end in the line of GNU time that the flow's TIME_CMD prints and the table of
# genElapsedTime.py

STEPS = ["1_1_yosys_canonicalize", "1_2_yosys", "1_synth", "2_1_floorplan", "2_2_floorplan_macro",
         "2_3_floorplan_tapcell", "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop",
         "3_3_place_gp", "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
         "5_3_fillcell", "6_1_fill", "6_report", "6_1_merge"]

ROUTE_LOG = """[INFO DRT-0195] Start 0th optimization iteration.
    Completing 10% with 0 violations.
    elapsed time = 00:00:02, memory = 1520.52 (MB).
    Completing 100% with 212 violations.
    elapsed time = 00:00:31, memory = 1830.10 (MB).
[INFO DRT-0199]   Number of violations = 212.
Viol/Layer          M1     M2     M3
Metal Spacing        0     41     13
Short                2    120     36
[INFO DRT-0195] Start 1st optimization iteration.
    Completing 100% with 0 violations.
    elapsed time = 00:00:44, memory = 1901.77 (MB).
[INFO DRT-0199]   Number of violations = 0.
[INFO DRT-0198] Complete detail routing.
Total wire length = 61234 um.
[INFO DRT-0267] cpu time = 00:20:11, elapsed time = 00:05:03, memory = 2874.11 (MB), peak = 3120.54 (MB)
"""

FINAL_REPORT_LOG = """Report metrics stage 6, finish...

==========================================================================
finish report_design_area
--------------------------------------------------------------------------
Design area 1882 um^2 51% utilization.
"""

DRC_ENTRIES = """violation type: Short
\tsrcs: net:_0123_ net:_0456_
\tbbox = (12.3450, 45.6000) - (12.4170, 45.6360) on Layer M2
violation type: Metal Spacing
\tsrcs: net:u_ctl.state_q[1] obstruction: 
\tcomment: parallel run length 0.072
\tbbox = (30.0000, 8.2800) - (30.0360, 8.3160) on Layer M3
"""


def path_report(corner, check):
    group, path_type, role = {
        "setup": ("clk", "max", "rising edge-triggered flip-flop clocked by clk"),
        "hold": ("clk", "min", "rising edge-triggered flip-flop clocked by clk"),
        "recovery": ("asynchronous", "max", "recovery check against rising-edge clock clk"),
        "removal": ("asynchronous", "min", "removal check against rising-edge clock clk"),
    }[check]
    return f"""pnr report: {corner} {check}
Startpoint: rst_ni (input port clocked by clk)
Endpoint: u_ctl.state_q[0]$_DFF_PN0_
          ({role})
Path Group: {group}
Path Type: {path_type}
Corner: {corner}

Fanout     Cap    Slew   Delay    Time   Description
-----------------------------------------------------------------------------
                          0.00    0.00   clock clk (rise edge)
                          0.00    0.00   clock network delay (propagated)
                        880.00  880.00 ^ input external delay
    20   15.05  111.50   50.25  930.25 ^ rst_ni (in)
                                930.25   data arrival time

                       2222.00 2222.00   clock clk (rise edge)
                          0.00 2222.00   clock network delay (propagated)
                        -50.00 2172.00   clock uncertainty
                               2158.81   data required time
-----------------------------------------------------------------------------
                               2158.81   data required time
                               -930.25   data arrival time
-----------------------------------------------------------------------------
                               1228.55   slack (MET)


"""


def sta_log():
    text = """OpenROAD 26Q2 
Features included (+) or not (-): +GPU +GUI +Python
[INFO ORD-0030] Using 1 thread(s).
[WARNING ORD-2056] The following 18 liberty cell(s) do not have LEF masters and will be marked as dont-use:
  DFFHQNV4Xx1_ASAP7_75t_R
pnr build: full
pnr cells: 3083 standard, 0 macros
pnr area (um2): standard 961.3, macros 0.0, core 1882.4
pnr utilization (%): 51.1
pnr cells without a timing model: 0
pnr nets: 3838 routed, 0 unrouted
pnr WC setup (ps): worst 104.1, total negative 0.0
pnr WC hold (ps): worst 8.3, total negative 0.0
pnr BC setup (ps): worst 264.1, total negative 0.0
pnr BC hold (ps): worst 10.1, total negative 0.0
pnr WC recovery (ps): worst 1066.9, total negative 0.0, endpoints 412
pnr WC removal (ps): worst 31.6, total negative 0.0, endpoints 412
pnr BC recovery (ps): worst 1208.2, total negative 0.0, endpoints 412
pnr BC removal (ps): worst 17.7, total negative 0.0, endpoints 412
"""
    for corner in ("WC", "BC"):
        for check in ("setup", "hold", "recovery", "removal"):
            text += path_report(corner, check)
    return text


def step_log(step, index):
    body = {"5_2_route": ROUTE_LOG, "6_report": FINAL_REPORT_LOG}.get(step, "")
    return (f"OpenROAD 26Q2 \n[INFO ORD-0030] Using 1 thread(s).\n{body}"
            f"Elapsed time: 0:{10 + index:02d}.38[h:]min:sec. CPU time: user 11.27 sys 1.04 (99%). "
            f"Peak memory: {401716 + 1000 * index}KB.\n"
            "Log                        Elapsed/s Peak Memory/MB  sha1sum .odb [0:20)\n"
            f"{step:<26} {10 + index:>9} {392 + index:>14} dd8dc84465c59160fe6c\n")


def pnr_inputs():
    files = {}
    for unit in LAYOUTS:
        logs = f"logs/asap7/inuvik/{unit}/"
        for index, step in enumerate(STEPS):
            files[logs + step + ".log"] = step_log(step, index)
        files[logs + "6_sta.log"] = sta_log()
        files[f"reports/asap7/inuvik/{unit}/5_route_drc.rpt"] = ""
    return files


# RUNS

def run(files, args, process=False):
    """Writes the files to a fresh folder and runs report.py on them, in this interpreter
    unless process is set, which keeps the many cases fast."""
    with tempfile.TemporaryDirectory() as work:
        for name, text in files.items():
            path = os.path.join(work, name)
            os.makedirs(os.path.dirname(path), exist_ok=True)
            with open(path, "w") as handle:
                handle.write(text)
        args = [arg.replace("{work}", work) for arg in args]
        if process:
            result = subprocess.run([sys.executable, REPORT] + args, capture_output=True,
                                    text=True, timeout=60)
            return result.returncode, result.stdout + result.stderr
        output = io.StringIO()
        saved = sys.argv
        sys.argv = [REPORT] + args
        try:
            with contextlib.redirect_stdout(output):
                report.main()
            code = 0
        except SystemExit as stop:
            code = stop.code or 0
        finally:
            sys.argv = saved
    return code, output.getvalue()


def run_synth(files, process=False):
    return run(files, ["synth", "--partitions", PARTITIONS, "{work}/synth_stat.txt",
                       "{work}/sta.log", "{work}/port_paths.txt", "{work}/architecture.rst"],
               process)


def run_pnr(files, units=LAYOUTS, process=False):
    return run(files, ["pnr", "--partitions", PARTITIONS, "{work}"] + list(units), process)


def expect(result, verdict, text=""):
    """verdict is met, MISSED (a verdict of report.py) or FAIL (a check that could not pass)."""
    code, output = result
    assert "Traceback" not in output, output
    if verdict == "met":
        assert code == 0 and "FAIL" not in output and "MISSED" not in output, output
    elif verdict == "MISSED":
        assert code == 1 and "MISSED" in output and "FAIL" not in output, output
    else:
        assert code == 1 and re.search(r"^FAIL: ", output, re.M), output
    assert text in output, f"expected {text!r} in:\n{output}"


def replaced(files, name, old, new, count=1):
    assert files[name].count(old) == count, (name, old)
    files = dict(files)
    files[name] = files[name].replace(old, new)
    return files


def appended(files, name, text):
    files = dict(files)
    files[name] += text
    return files


def without(files, name):
    files = dict(files)
    del files[name]
    return files


# SYNTHESIS CASES

def test_synth_good():
    code, output = run_synth(synth_inputs(), process=True)
    expect((code, output), "met")
    assert re.search(r"^worst setup slack at the slow corner: 512\.6 ps .*: met$", output, re.M)
    assert re.search(r"^input-to-output paths of the units and partitions: as listed$", output,
                     re.M)
    flops = sum(count for cells in list(UNIT_CELLS.values()) + [GLUE_CELLS]
                for cell, count, _ in cells if cell.startswith("DFF"))
    assert f"flip-flop bits: {flops}\n" in output, output


def test_synth_timing_log():
    good = synth_inputs()
    expect(run_synth(without(good, "sta.log")), "FAIL", "missing report")
    expect(run_synth(replaced(good, "sta.log", "(ps): 512.6", "(ps): none")), "FAIL",
           "no timed path")
    expect(run_synth(replaced(good, "sta.log", "(ps): 512.6",
                              "(ps): 1000000019043269116898905829602460421849088.0")), "FAIL",
           "no path's slack")
    expect(run_synth(replaced(good, "sta.log", "worst setup slack (ps): 512.6\n", "")), "FAIL",
           "no worst setup slack")
    expect(run_synth(replaced(good, "sta.log", "(ps): 512.6", "(ps): 512.6\nworst setup slack "
                                                             "(ps): 600.0")), "FAIL", "2 times")
    expect(run_synth(replaced(good, "sta.log", "total negative slack (ps): 0.0\n", "")), "FAIL",
           "no total negative slack")
    expect(run_synth(replaced(good, "sta.log", "(ps): 512.6", "(ps): -7.2")), "MISSED")


def test_synth_untimed_cells():
    good = synth_inputs()
    expect(run_synth(replaced(good, "sta.log", "model: 0", "model: 18475")), "FAIL",
           "18475 cells without a timing model")
    expect(run_synth(replaced(good, "sta.log", "cells without a timing model: 0\n", "")), "FAIL",
           "no count of cells without a timing model")
    black_box = ("Warning 198: 1_2_yosys.v line 37150, module AND2x2_ASAP7_75t_R not found. "
                 "Creating black box for _31586_.\ncells without")
    expect(run_synth(replaced(good, "sta.log", "cells without", black_box)), "FAIL",
           "did not link")


def test_synth_timing_errors_and_reports():
    good = synth_inputs()
    expect(run_synth(replaced(good, "sta.log", "max_delay/setup",
                              "Error: sta.tcl, 12 cannot read file 1_2_yosys.v.\nmax_delay/setup")),
           "FAIL", "reported an error")
    cut = good["sta.log"][:good["sta.log"].index("max_delay/setup")]
    expect(run_synth(dict(good, **{"sta.log": cut})), "FAIL", "no path report")
    expect(run_synth(dict(good, **{"sta.log": cut + "No paths found.\n"})), "FAIL",
           "found no path")


def test_synth_statistics():
    good = synth_inputs()
    stat = good["synth_stat.txt"]
    hierarchy = stat[stat.index("=== design hierarchy ==="):]
    expect(run_synth(replaced(good, "synth_stat.txt", hierarchy, "")), "FAIL",
           "no design hierarchy block")
    expect(run_synth(replaced(good, "synth_stat.txt", "8.12E+04 inu_top", "8.12E+04 top")), "FAIL",
           "no total for inu_top")
    cells = dict(UNIT_CELLS)
    del cells["inu_csr"]
    expect(run_synth(dict(good, **{"synth_stat.txt": synth_stat(cells)})), "FAIL",
           "expected one statistics block of inu_csr, found 0")
    inverters = cell_line("INVx1_ASAP7_75t_R", 1584, 0.04374)
    expect(run_synth(replaced(good, "synth_stat.txt", inverters,
                              f"{1584:>9} {'-':>8}   INVx1_ASAP7_75t_R")), "FAIL", "no area")
    expect(run_synth(replaced(good, "synth_stat.txt", inverters,
                              cell_line("INVx1_ASAP7_75t_R", 1583, 0.04374))), "FAIL", "sums to")
    latch = dict(UNIT_CELLS, inu_mem=UNIT_CELLS["inu_mem"] + [("DHLx1_ASAP7_75t_R", 1, 0.2)])
    expect(run_synth(dict(good, **{"synth_stat.txt": synth_stat(latch)})), "FAIL", "1 latches")
    large = dict(UNIT_CELLS, inu_snr=UNIT_CELLS["inu_snr"] + [("fakeram7_2048x39", 8, 2063.6)])
    expect(run_synth(dict(good, **{"synth_stat.txt": synth_stat(large)})), "MISSED",
           "kbit against at most 640 kbit: MISSED")


def test_synth_port_paths():
    good = synth_inputs()
    expect(run_synth(replaced(good, "port_paths.txt", "ports inu_snr_mean", "ports inu_snr_mn")),
           "FAIL", "unparsed line in the port-path report")
    expect(run_synth(replaced(good, "port_paths.txt", "ports inu_tnr_back 309 209\n", "")), "FAIL",
           "no port count for inu_tnr_back")
    expect(run_synth(replaced(good, "port_paths.txt", "ports inu_mem 302 202\n",
                              "ports inu_mem 302 202\nports inu_mem 302 202\n")), "FAIL",
           "given twice")
    expect(run_synth(replaced(good, "port_paths.txt", "path inu_stg sht_i sht_ready_o\n", "")),
           "MISSED", "listed path not found in inu_stg: sht_i -> sht_ready_o")
    expect(run_synth(replaced(good, "port_paths.txt", "ports inu_csr 307 207\n",
                              "ports inu_csr 307 207\npath inu_csr psel_i pready_o\n")),
           "MISSED", "unlisted path in inu_csr: psel_i -> pready_o")
    expect(run_synth(replaced(good, "port_paths.txt", "\n", "\n\n", count=len(UNITS) + 5)),
           "FAIL", "unparsed line")


def test_synth_listed_paths():
    good = synth_inputs()
    expect(run_synth(replaced(good, "architecture.rst", "Paths through a unit", "Unit paths")),
           "FAIL", "no section Paths through a unit")
    expect(run_synth(replaced(good, "architecture.rst", ".. list-table::", ".. table::")), "FAIL",
           "no list-table")
    expect(run_synth(replaced(good, "architecture.rst", "     - ``sht_ready_o``",
                              "     - sht_ready_o")), "FAIL", "unparsed row")
    expect(run_synth(replaced(good, "architecture.rst", "   * - ``inu_mem``", "  * - ``inu_mem``")),
           "FAIL", "unparsed line in the list-table")
    expect(run_synth(replaced(good, "architecture.rst", "``inu_mem``", "``inu_memory``")), "FAIL",
           "unknown unit or partition inu_memory")


def partition_row(unit, source, sink):
    return f"   * - ``{unit}``\n     - ``{source}``\n     - ``{sink}``\n     - As above.\n"


def test_synth_partition_paths():
    good = synth_inputs()
    row = partition_row("inu_snr", "in_i", "in_ready_o")
    end = "\nPartitions\n"
    # A path of the unit that one of its partitions carries
    carried = replaced(good, "architecture.rst", end,
                       row + partition_row("inu_snr_mean", "in_i", "in_ready_o") + end)
    carried = appended(carried, "port_paths.txt",
                       "path inu_snr in_i in_ready_o\npath inu_snr_mean in_i in_ready_o\n")
    expect(run_synth(carried), "met")
    # A path between partitions that the unit does not have
    inner = replaced(good, "architecture.rst", end,
                     partition_row("inu_snr_mean", "in_i", "in_ready_o") + end)
    inner = appended(inner, "port_paths.txt", "path inu_snr_mean in_i in_ready_o\n")
    expect(run_synth(inner), "FAIL",
           "path in_i -> in_ready_o listed for partition inu_snr_mean but not for its unit inu_snr")
    # A path of the unit that a partition has but the note does not list against it
    unlisted = replaced(good, "architecture.rst", end, row + end)
    unlisted = appended(unlisted, "port_paths.txt",
                        "path inu_snr in_i in_ready_o\npath inu_snr_mean in_i in_ready_o\n")
    expect(run_synth(unlisted), "MISSED", "unlisted path in inu_snr_mean: in_i -> in_ready_o")


def test_real_architecture_note():
    with open(os.path.join(HERE, "..", "doc", "architecture.rst")) as handle:
        text = handle.read()
    tops = report.layout_tops(partitions_of_makefile())
    listed = report.listed_paths(text, tops)
    assert sum(len(paths) for paths in listed.values()) > 0


def partitions_of_makefile():
    with open(os.path.join(HERE, "Makefile")) as handle:
        lists = re.findall(r"^PARTITIONS_inu_\w+ := (.+)$", handle.read(), re.M)
    assert lists
    return " ".join(lists)


def test_usage():
    expect(run({}, ["synth", "a", "b", "c", "d"]), "FAIL", "usage")
    expect(run({}, ["pnr", "--partitions", PARTITIONS]), "FAIL", "usage")
    expect(run({}, ["pnr", "--partitions", "inu_snr", "{work}", "inu_mem"]), "FAIL",
           "not named after its unit")


# LAYOUT CASES

def test_pnr_good():
    code, output = run_pnr(pnr_inputs(), process=True)
    expect((code, output), "met")
    rows = [line for line in output.splitlines() if line.startswith(("inu_mem ", "inu_snr_mean "))]
    assert len(rows) == 4, output
    assert all(" met " in row and row.endswith(" full") for row in rows[:2]), output
    reset = ["1066.9/0.0", "31.6/0.0", "1208.2/0.0", "17.7/0.0", "412"]
    assert rows[2].split()[1:] == reset, output
    seconds = sum(10.38 + index for index in range(len(STEPS)))
    assert f" {seconds / 3600.0:>5.2f} " in rows[0], output


def test_pnr_unit_names():
    good = pnr_inputs()
    expect(run_pnr(good, ["inu_snr_mn"]), "FAIL", "unknown units or partitions: inu_snr_mn")
    expect(run_pnr(good, ["inu_stat"]), "FAIL", "no flow logs")


def test_pnr_step_logs():
    good = pnr_inputs()
    logs = "logs/asap7/inuvik/inu_mem/"
    failed = step_log("5_1_grt", 13).replace("Elapsed", "Command exited with non-zero status 1\n"
                                              "Elapsed")
    expect(run_pnr(dict(good, **{logs + "5_1_grt.log": failed})), "FAIL",
           "step 5_1_grt.log failed")
    killed = step_log("5_2_route", 14).replace("Elapsed", "Command terminated by signal 9\nElapsed")
    expect(run_pnr(dict(good, **{logs + "5_2_route.log": killed})), "FAIL",
           "step 5_2_route.log failed")
    error = step_log("5_1_grt", 13).replace("Elapsed", "[ERROR GRT-0116] Global routing finished "
                                            "with congestion. Check the congestion regions.\n"
                                            "Elapsed")
    expect(run_pnr(dict(good, **{logs + "5_1_grt.log": error})), "FAIL", "[ERROR GRT-0116]")
    expect(run_pnr(dict(good, **{logs + "4_1_cts.tmp.log": "OpenROAD 26Q2 \n"})), "FAIL",
           "did not finish")
    untimed = step_log("3_3_place_gp", 9)
    untimed = untimed[:untimed.index("Elapsed")]
    expect(run_pnr(dict(good, **{logs + "3_3_place_gp.log": untimed})), "FAIL",
           "no elapsed time in 3_3_place_gp.log")
    expect(run_pnr(without(good, logs + "6_report.log")), "FAIL", "missing report")
    expect(run_pnr(replaced(good, logs + "6_report.log", "Design area", "design area")), "FAIL",
           "no design area")


def test_pnr_drc():
    good = pnr_inputs()
    drc = "reports/asap7/inuvik/inu_mem/5_route_drc.rpt"
    route = "logs/asap7/inuvik/inu_mem/5_2_route.log"
    violations = replaced(dict(good, **{drc: DRC_ENTRIES}), route, "violations = 0.",
                          "violations = 2.")
    expect(run_pnr(violations), "MISSED")
    expect(run_pnr(dict(good, **{drc: DRC_ENTRIES})), "FAIL",
           "router log ends at 0 violations, the DRC report lists 2")
    expect(run_pnr(replaced(good, route, "violations = 0.", "violations = 5.")), "FAIL",
           "router log ends at 5 violations, the DRC report lists 0")
    expect(run_pnr(without(good, drc)), "FAIL", "missing report")
    other = replaced(violations, drc, "violation type: Short", "Short violation")
    expect(run_pnr(other), "FAIL", "unparsed line in the DRC report")
    cut = replaced(violations, drc, "\tbbox = (30.0000, 8.2800) - (30.0360, 8.3160) on Layer M3\n",
                   "")
    expect(run_pnr(cut), "FAIL", "ends inside a violation")
    expect(run_pnr(replaced(good, route, "Number of violations", "Violations", count=2)), "FAIL",
           "no violation count")


def test_pnr_nets_and_cells():
    good = pnr_inputs()
    sta = "logs/asap7/inuvik/inu_mem/6_sta.log"
    expect(run_pnr(replaced(good, sta, "3838 routed, 0 unrouted", "3835 routed, 3 unrouted")),
           "MISSED")
    expect(run_pnr(replaced(good, sta, "3838 routed, 0 unrouted", "0 routed, 3838 unrouted")),
           "FAIL", "no routed net")
    expect(run_pnr(replaced(good, sta, "pnr nets: 3838 routed, 0 unrouted\n", "")), "FAIL",
           "no net count")
    expect(run_pnr(replaced(good, sta, "model: 0", "model: 4343")), "FAIL",
           "4343 cells without a timing model")
    expect(run_pnr(replaced(good, sta, "pnr cells without a timing model: 0\n", "")), "FAIL",
           "no count of cells without a timing model")
    expect(run_pnr(without(good, sta)), "FAIL", "missing report")
    expect(run_pnr(replaced(good, sta, "pnr build: full\n",
                            "pnr build: full\n[ERROR STA-1112] Liberty cell not found.\n")),
           "FAIL", "reported an error")


def test_pnr_slack():
    good = pnr_inputs()
    sta = "logs/asap7/inuvik/inu_snr_mean/6_sta.log"
    expect(run_pnr(replaced(good, sta, "worst 10.1,", "worst -8.5,")), "MISSED")
    expect(run_pnr(replaced(good, sta, "worst 104.1,", "worst -0.4,")), "MISSED")
    bc = "".join(line for line in good[sta].splitlines(True)
                 if not line.startswith(("pnr BC setup", "pnr BC hold")))
    expect(run_pnr(dict(good, **{sta: bc})), "FAIL", "no BC setup slack")
    expect(run_pnr(replaced(good, sta, "worst 264.1,", "worst none,")), "FAIL", "no timed path")
    infinity = "1000000019043269116898905829602460421849088.0"
    expect(run_pnr(replaced(good, sta, "worst 264.1,", f"worst {infinity},")), "FAIL",
           "no path's slack")
    twice = replaced(good, sta, "pnr WC hold", "pnr WC setup (ps): worst 50.0, total negative "
                                               "0.0\npnr WC hold")
    expect(run_pnr(twice), "FAIL", "given 2 times")


def test_pnr_reset_timing():
    good = pnr_inputs()
    sta = "logs/asap7/inuvik/inu_mem/6_sta.log"
    expect(run_pnr(replaced(good, sta, "pnr BC removal (ps): worst 17.7, total negative 0.0, "
                                       "endpoints 412", "pnr BC removal (ps): none, endpoints 0")),
           "FAIL", "the reset is not timed, no removal check at BC")
    expect(run_pnr(replaced(good, sta, "pnr WC recovery (ps): worst 1066.9, total negative 0.0, "
                                       "endpoints 412\n", "")), "FAIL", "no WC recovery slack")
    expect(run_pnr(replaced(good, sta, "worst 17.7, total negative 0.0",
                            "worst -3.1, total negative -40.2")), "MISSED")
    expect(run_pnr(replaced(good, sta, "worst 1066.9, total negative 0.0",
                            "worst -12.0, total negative -12.0")), "MISSED")
    expect(run_pnr(replaced(good, sta, "0.0, endpoints 412\npnr BC recovery",
                            "0.0, endpoints 400\npnr BC recovery")), "FAIL",
           "different pin counts")


def test_pnr_path_reports():
    good = pnr_inputs()
    sta = "logs/asap7/inuvik/inu_mem/6_sta.log"
    section = path_report("BC", "removal")
    expect(run_pnr(replaced(good, sta, section, "")), "FAIL", "path report of BC removal missing")
    expect(run_pnr(replaced(good, sta, section, "pnr report: BC removal\nNo paths found.\n")),
           "FAIL", "path report of BC removal found no path")
    expect(run_pnr(replaced(good, sta, section, section.replace("removal check against",
                                                                "hold check against"))),
           "FAIL", "shows no removal check")
    expect(run_pnr(replaced(good, sta, section, section + path_report("BC", "removal"))), "FAIL",
           "given twice")
    setup = path_report("WC", "setup")
    expect(run_pnr(replaced(good, sta, setup, setup[:setup.index("Startpoint")])), "FAIL",
           "path report of WC setup shows no slack")


def main():
    tests = [v for k, v in sorted(globals().items()) if k.startswith("test_")]
    for t in tests:
        t()
        print("pass", t.__name__)
    print("all %d report self-tests passed" % len(tests))


if __name__ == "__main__":
    main()
