#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants of dv/mutants/mutants.tsv.

draw: picks lines with shuf across the eight units, half in control logic, and writes the
      table (deliberate test bugs). An existing table only grows.
run:  applies each row to a copy of the tree and runs the row's test there. A kill is a test
      failure; a build error or a wall-clock time-out is not. A survivor passes only through
      dv/mutants/verdicts.tsv: proved equivalent by its eqy file (run again here), or waived
      with a reason (two at most).
"""
import argparse
import concurrent.futures as cf
import os
import re
import shutil
import subprocess
import signal
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import end_all, run_group  # noqa: E402

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
VERDICTS = os.path.join(ROOT, "dv", "mutants", "verdicts.tsv")
WORK = os.path.join(ROOT, "build", "mutants")
HEADER = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
VERDICT_HEADER = ["id", "verdict", "proof", "reason"]
MAX_WAIVED = 2
EQY_TIMEOUT = 1800
UNITS = ["rx", "stg", "mem", "mrg", "tnr", "snr", "stat", "csr"]
QUOTA = {"rx": 4, "stg": 4, "mem": 3, "mrg": 4, "tnr": 4, "snr": 4, "stat": 3, "csr": 4}
SEED = "inuvik-mutants"
TIMEOUT = 1200

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r" >= ", " > "),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(
    r"valid|ready|state|cnt|count|ptr|last|sof|eol|eof|sol|full|empty|busy|pend|hold|free|"
    r"alloc|err|done|start|flush|pop|push|req|take|fire|lock|apply|commit|drop|bypass|grant|"
    r"open|close|release|pair|absent|stall|advance", re.I)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|logic|localparam|parameter|"
                  r"typedef|function|endfunction|return|assert|cover|\$|begin|end\b|case|"
                  r"endcase|default|generate|genvar|for\b|initial|always)")


def mutate(text):
    for pattern, repl in OPERATORS:
        # Nonblocking assignments use <= too; only the right-hand side is mutated.
        head, sep, tail = text.partition("<=") if "<=" in text and pattern not in ("==",) else (
            "", "", text)
        target = tail if sep else text
        new, n = re.subn(pattern, repl, target, count=1)
        if n:
            return (head + sep + new) if sep else new
    return None


def candidates(unit):
    rows = []
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl", unit))):
        if not name.endswith(".sv"):
            continue
        rel = f"rtl/{unit}/{name}"
        lines = open(os.path.join(ROOT, rel)).read().splitlines()
        for num, text in enumerate(lines, 1):
            code = text.split("//")[0].rstrip()
            if not code.strip() or SKIP.match(code) or "INU_" in code:
                continue
            new = mutate(code)
            if new is None or new == code:
                continue
            kind = "control" if CONTROL.search(code) else "data"
            rows.append((rel, num, code, new, kind))
    return rows


def shuf(items, count, salt):
    if not items or count <= 0:
        return []
    keyed = "\n".join(str(i) for i in range(len(items))) + "\n"
    src = os.path.join(WORK, f"seed_{salt}")
    os.makedirs(WORK, exist_ok=True)
    with open(src, "wb") as f:
        f.write((SEED + salt).encode() * 4096)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={src}"], input=keyed,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def read_table():
    if not os.path.exists(TABLE):
        return []
    rows = []
    for line in open(TABLE).read().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(HEADER, line.split("\t"))))
    return rows


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as f:
        f.write("\t".join(HEADER) + "\n")
        for r in rows:
            f.write("\t".join(str(r[h]) for h in HEADER) + "\n")


def draw(units):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    have = {u: sum(1 for r in rows if r["unit"] == u) for u in UNITS}
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for unit in units:
        need = QUOTA[unit] - have[unit]
        if need <= 0:
            continue
        pool = [c for c in candidates(unit) if (c[0], str(c[1])) not in taken]
        control = [c for c in pool if c[4] == "control"]
        data = [c for c in pool if c[4] == "data"]
        pick = shuf(control, (need + 1) // 2, unit + "c") + shuf(data, need // 2, unit + "d")
        for rel, num, old, new, kind in pick:
            rows.append({"id": next_id, "unit": unit, "kind": kind, "file": rel, "line": num,
                         "old": old.strip(), "new": new.strip(), "test": f"unit/{unit}"})
            next_id += 1
    write_table(rows)
    print(f"{len(rows)} rows in the table")


def read_verdicts():
    """Verdicts of surviving rows by id, or raises ValueError on a malformed line."""
    if not os.path.exists(VERDICTS):
        return {}
    verdicts = {}
    lines = open(VERDICTS).read().splitlines()
    if not lines or lines[0].split("\t") != VERDICT_HEADER:
        raise ValueError(f"{os.path.relpath(VERDICTS, ROOT)}: header must be "
                         + " ".join(VERDICT_HEADER))
    for num, line in enumerate(lines[1:], 2):
        if not line.strip():
            continue
        fields = line.split("\t")
        if len(fields) != len(VERDICT_HEADER):
            raise ValueError(f"{os.path.relpath(VERDICTS, ROOT)}:{num}: {len(fields)} fields")
        v = dict(zip(VERDICT_HEADER, fields))
        if v["verdict"] not in ("equivalent", "waived") or not v["reason"].strip():
            raise ValueError(f"{os.path.relpath(VERDICTS, ROOT)}:{num}: verdict must be "
                             "equivalent or waived, with a reason")
        if v["verdict"] == "equivalent" and not v["proof"].endswith(".eqy"):
            raise ValueError(f"{os.path.relpath(VERDICTS, ROOT)}:{num}: no eqy file")
        verdicts[v["id"]] = v
    return verdicts


def squash(text):
    return " ".join(text.split())


def find_line(lines, row):
    """Line number of the row's old text: at its recorded line, else the line that holds it,
    whitespace aside, and of several such lines the one nearest to the recorded line."""
    num = int(row["line"])
    old = squash(row["old"])
    if num <= len(lines) and old in squash(lines[num - 1]):
        return num
    hits = [i + 1 for i, text in enumerate(lines) if old in squash(text)]
    if not hits:
        return None
    return min(hits, key=lambda h: (abs(h - num), h))


def prove(row, verdict, gate):
    """Runs the row's eqy file on the original tree and the mutant copy; (ok, note)."""
    src = os.path.join(ROOT, verdict["proof"])
    if not os.path.exists(src):
        return False, f"missing {verdict['proof']}"
    out = os.path.join(WORK, "eqy", f"m{int(row['id']):02d}")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    text = open(src).read().replace("@GOLD@", ROOT).replace("@GATE@", gate)
    cfg = os.path.join(out, "proof.eqy")
    open(cfg, "w").write(text)
    env = dict(os.environ, TMPDIR="/tmp")
    code, log = run_group(["eqy", "-f", "-j", "2", "proof.eqy"], out, EQY_TIMEOUT, env)
    if code == 127 and log.startswith("cannot run"):
        return False, "eqy not found"
    if code is None:
        return False, "eqy timed out"
    open(os.path.join(out, "eqy.log"), "w").write(log)
    if code == 0 and re.search(r"DONE \(PASS, rc=0\)", log):
        return True, f"proved by {verdict['proof']}"
    last = [l for l in log.splitlines() if l.strip()][-1:] or ["no output"]
    return False, f"eqy did not prove it ({last[0].strip()[:120]})"


def run_one(row):
    out = os.path.join(WORK, f"m{int(row['id']):02d}")
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    # The csr testbench builds its register include from the C header in sw/.
    for part in ("rtl", "dv", "scripts", "lint", "sw"):
        shutil.copytree(os.path.join(ROOT, part), os.path.join(out, part),
                        ignore=shutil.ignore_patterns("__pycache__"))
    path = os.path.join(out, row["file"])
    if not os.path.exists(path):
        return row, "line gone"
    lines = open(path).read().split("\n")
    num = find_line(lines, row)
    if num is None:
        return row, "line gone"
    text = lines[num - 1]
    if row["old"] in text:
        lines[num - 1] = text.replace(row["old"], row["new"], 1)
    else:
        # realigned line: the code is replaced whole, its indent and comment kept
        code, sep, comment = text.partition("//")
        indent = code[:len(code) - len(code.lstrip())]
        lines[num - 1] = indent + row["new"] + (" " + sep + comment if sep else "")
    open(path, "w").write("\n".join(lines))
    row["at"] = num
    # The copy shares the object cache of the tree, so unchanged C++ files are not compiled again.
    env = dict(os.environ, CCACHE_DIR=os.path.join(ROOT, "build", "ccache"))
    # On a time-out the runner gets SIGTERM first, so that it ends the groups of its own builds.
    code, text = run_group([sys.executable, "scripts/run_tests.py", "--test", row["test"], "--jobs", "1"],
                           out, TIMEOUT, env, grace=10)
    if code is None:
        return row, "timeout (not a kill)"
    m = re.search(r"^(\d+) passed, (\d+) failed", text, re.M)
    if not m or int(m.group(1)) + int(m.group(2)) == 0:
        return row, "no result (not a kill)"
    if int(m.group(2)) == 0:
        return row, "survived"
    if re.search(r"FAIL\s+\S+.*(build (error|timed out)|pre\.py |gen_case |missing dv/)", text):
        return row, "build error (not a kill)"
    if re.search(r"FAIL\s+\S+.*simulation timed out", text):
        return row, "timeout (not a kill)"
    return row, "killed"


def judge(row, result, verdicts):
    """(passed, text) of one row from its run result and its entry in the verdict file."""
    v = verdicts.get(str(row["id"]))
    if result == "killed":
        return True, "killed" + (f" (its {v['verdict']} entry is stale)" if v else "")
    if result != "survived" or v is None:
        return False, result
    if v["verdict"] == "waived":
        return True, f"survived, waived: {v['reason']}"
    ok, note = prove(row, v, os.path.join(WORK, f"m{int(row['id']):02d}"))
    return ok, f"survived, {'equivalent' if ok else 'NOT proved'}: {note}; {v['reason']}"


def run(units, jobs):
    rows = [r for r in read_table() if r["unit"] in units]
    try:
        verdicts = read_verdicts()
    except ValueError as e:
        print(f"bad verdict file: {e}")
        print("0 passed, 1 failed")
        return 1
    if not rows:
        print("no mutants selected")
        print("0 passed, 1 failed")
        return 1
    start = time.time()
    passed = failed = 0
    waived = sum(1 for v in verdicts.values() if v["verdict"] == "waived")

    def run_and_judge(row):
        row, result = run_one(row)
        return (row,) + judge(row, result, verdicts)

    with cf.ThreadPoolExecutor(max_workers=jobs) as ex:
        for row, ok, text in ex.map(run_and_judge, rows):
            passed, failed = passed + ok, failed + (not ok)
            where = f"{row['file']}:{row.get('at', row['line'])}"
            print(f"{'PASS' if ok else 'FAIL'} mutant {row['id']} {row['unit']} {where} "
                  f"{row['old']!r} -> {row['new']!r}: {text}", flush=True)
    if waived > MAX_WAIVED:
        print(f"FAIL {waived} rows waived, {MAX_WAIVED} at most")
        failed += 1
    print(f"run time {time.time() - start:.0f} s")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("action", choices=["draw", "run", "list"])
    ap.add_argument("--units", default=",".join(UNITS))
    ap.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    args = ap.parse_args()
    signal.signal(signal.SIGTERM, end_all)
    signal.signal(signal.SIGINT, end_all)
    units = [u for u in args.units.split(",") if u]
    if args.action == "draw":
        draw(units)
    elif args.action == "list":
        for r in read_table():
            print("\t".join(str(r[h]) for h in HEADER))
    else:
        sys.exit(run(units, args.jobs))


if __name__ == "__main__":
    main()
