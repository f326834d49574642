#!/usr/bin/env python3
"""Builds and runs the top-level cases, the unit testbenches and the script self-tests."""
import argparse
import concurrent.futures
import fnmatch
import glob
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
BUILD = os.path.join(ROOT, "build", "tb")  # --build-dir moves it
CASES = os.path.join(ROOT, "dv", "tests", "cases")
UNITS = os.path.join(ROOT, "dv", "unit")
MODEL = os.path.join(ROOT, "dv", "model")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_issues.txt")
DEFAULTS = {"MAX_WIDTH": 3840, "IN_BITS": 12, "MAX_STAGGER": 64}
VERILATOR = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal"]
# Line coverage gives the line and branch points, user coverage the cover statements. Toggle and
# expression coverage are left out because the report reads neither and they triple the build.
COVERAGE = ["--coverage-line", "--coverage-user"]
# Unit testbenches run for seconds, so their C++ is compiled without optimization, which
# takes a fraction of the build time. Loops unroll only up to 16 iterations, because the
# unroller otherwise spends minutes on the loops of the inu_stg testbench's memory model.
UNIT_OPTIONS = ["-CFLAGS", "-O0", "--unroll-count", "16"]
RESULTS = "results.json"  # verdicts of the last full run, for the coverage report
# Top-level runs start from a random state: every variable without an initializer and every
# X assignment gets its own random value, and the run seeds that randomization.
TOP_RANDOM_BUILD = ["--x-initial", "unique", "--x-assign", "unique"]
TOP_RANDOM_RUN = ["+verilator+rand+reset+2"]
WAIVERS = os.path.join(ROOT, "dv", "coverage_waivers.txt")
# Self-tests of the Python scripts, each passing with exit code 0
SCRIPT_TESTS = [("model/test_model", os.path.join(MODEL, "test_model.py")),
                ("syn/test_report", os.path.join(ROOT, "syn", "test_report.py"))]

print_lock = threading.Lock()


class Result:
    def __init__(self, name, ok, seconds, reason="", log=""):
        self.name, self.ok, self.seconds, self.reason, self.log = name, ok, seconds, reason, log


# PROCESS GROUPS
# Every child leads a process group of its own, so that a time-out ends the compilers and
# simulators below it as well. The groups are then out of reach of the terminal's interrupt,
# so an interrupt or a termination of the runner ends every live group itself.
live_groups = set()
groups_lock = threading.Lock()
stopping = False


def end_all(signum, frame):
    global stopping
    with groups_lock:
        stopping = True
        for pid in live_groups:
            try:
                os.killpg(pid, signal.SIGKILL)
            except OSError:
                pass
    os._exit(128 + signum)


def run_group(cmd, cwd, timeout, env=None, grace=0):
    """Runs a command in a process group of its own and returns (exit code or None on timeout,
    output). On a time-out the whole group is killed, after SIGTERM and grace seconds if grace
    is set, so that a runner below can end its own groups first."""
    with groups_lock:
        if stopping:
            return 127, "runner is stopping\n"
        try:
            p = subprocess.Popen(cmd, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                 text=True, errors="replace", env=env, start_new_session=True)
        except OSError as e:
            return 127, f"cannot run {cmd[0]}: {e}\n"
        live_groups.add(p.pid)
    try:
        text, _ = p.communicate(timeout=timeout)
        return p.returncode, text
    except subprocess.TimeoutExpired:
        if grace:
            try:
                os.killpg(p.pid, signal.SIGTERM)
                p.wait(grace)
            except (OSError, subprocess.TimeoutExpired):
                pass
        try:
            os.killpg(p.pid, signal.SIGKILL)
        except OSError:
            pass
        try:
            text, _ = p.communicate(timeout=30)
        except subprocess.TimeoutExpired:
            text = "output not collected: a process outside the group holds it\n"
        return None, text or ""
    finally:
        with groups_lock:
            live_groups.discard(p.pid)


def run(cmd, cwd, log, timeout, env=None):
    """Runs a command, appends its output to log, returns (exit code or None on timeout, text)."""
    start = time.time()
    code, text = run_group(cmd, cwd, timeout, env)
    with open(log, "a") as f:
        f.write(f"$ {' '.join(cmd)}   (in {cwd}, {time.time() - start:.1f} s)\n{text}\n")
    return code, text


def cores():
    """CPUs this process may run on, which taskset and CI containers can limit."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 2


def build_env():
    """Environment of a Verilator build. Where ccache is installed it keeps the objects of
    unchanged C++ files, such as the Verilator runtime, across builds and mutant copies. Paths
    are taken relative to the tree so that copies of it hit the same entries."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", os.path.join(ROOT, "build", "ccache"))
        env["CCACHE_BASEDIR"] = ROOT
        env.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def first_error(text):
    for line in text.splitlines():
        if line.startswith("%Error") or line.startswith("Traceback") or "Error:" in line:
            return line.strip()[:200]
    lines = [l for l in text.splitlines() if l.strip()]
    return lines[-1].strip()[:200] if lines else "no output"


# BUILD PARAMETERS OF A CASE
def case_params(case):
    params = dict(DEFAULTS)
    for key in ("build", "params", "parameters"):
        if isinstance(case.get(key), dict):
            for k, v in case[key].items():
                if k.upper() in params:
                    params[k.upper()] = int(v)
    for k in list(params):
        for variant in (k, k.lower()):
            if variant in case and not isinstance(case[variant], (dict, list)):
                params[k] = int(case[variant])
    return params


def param_tag(params, coverage):
    tag = f"w{params['MAX_WIDTH']}_b{params['IN_BITS']}_s{params['MAX_STAGGER']}"
    return tag + ("_cov" if coverage else "")


def rtl_sources():
    flist = os.path.join(ROOT, "rtl", "inu.f")
    if os.path.exists(flist):
        return ["-f", "rtl/inu.f"]
    files = sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True))
    pkg = os.path.join(ROOT, "rtl", "common", "inu_pkg.sv")
    files = [pkg] + [f for f in files if f != pkg]
    return ["+incdir+rtl/common"] + [os.path.relpath(f, ROOT) for f in files]


def build_top(params, coverage, threads, timeout):
    tag = param_tag(params, coverage)
    mdir = os.path.join(BUILD, tag)
    os.makedirs(mdir, exist_ok=True)
    log = os.path.join(mdir, "build.log")
    open(log, "w").close()
    cmd = VERILATOR + TOP_RANDOM_BUILD + ["-j", str(threads), "--top-module", "tb_top", "--Mdir", mdir,
                                          "-o", "Vtb_top"]
    cmd += [f"-G{k}={v}" for k, v in params.items()]
    if coverage:
        cmd += COVERAGE
    cmd += rtl_sources() + ["-f", "dv/tb/tb.f"]
    start = time.time()
    code, text = run(cmd, ROOT, log, timeout, build_env())
    binary = os.path.join(mdir, "Vtb_top")
    ok = code == 0 and os.path.exists(binary)
    reason = "" if ok else ("build timed out" if code is None else "build error: " + first_error(text))
    with print_lock:
        print(f"{'BUILT' if ok else 'BUILD FAILED'} {tag} {time.time() - start:.1f}s"
              + ("" if ok else f": {reason} (log {os.path.relpath(log, ROOT)})"), flush=True)
    return ok, binary, reason


# ONE TOP-LEVEL CASE
def run_case(name, path, case, binary, build_reason, coverage, timeout):
    start = time.time()
    out = os.path.join(BUILD, "run", name)
    os.makedirs(out, exist_ok=True)
    for stale in ("stim.txt", "expect.txt", "dram.txt", "out.txt", "sim.log", "coverage.dat", "run.log",
                  "in.txt", "out_first.txt", "drops.json"):
        if os.path.exists(os.path.join(out, stale)):
            os.remove(os.path.join(out, stale))
    log = os.path.join(out, "run.log")
    open(log, "w").close()

    def fail(reason):
        return Result(name, False, time.time() - start, reason, log)

    if binary is None:
        return fail(build_reason)

    gen = os.path.join(MODEL, "gen_case.py")
    if not os.path.exists(gen):
        return fail("missing dv/model/gen_case.py")

    def generate(options):
        code, text = run([sys.executable, gen, path, out] + options, ROOT, log, timeout)
        if code != 0:
            return "gen_case " + ("timed out" if code is None else f"exit {code}: {first_error(text)}")
        for need in ("stim.txt", "expect.txt", "dram.txt"):
            if not os.path.exists(os.path.join(out, need)):
                return f"gen_case wrote no {need}"
        return ""

    def simulate():
        seed = case.get("tb_seed", case.get("seed", 1))
        cmd = [binary, f"+case_dir={out}", f"+seed={int(seed)}", "+verilator+quiet"] + TOP_RANDOM_RUN
        cmd.append(f"+verilator+seed+{int(seed) % 0x7FFFFFFF + 1}")
        if "max_cycles" in case:
            cmd.append(f"+max_cycles={int(case['max_cycles'])}")
        if coverage:
            cmd.append(f"+verilator+coverage+file+{os.path.join(out, 'coverage.dat')}")
        code, text = run(cmd, out, log, int(case.get("timeout_s", timeout)))
        with open(os.path.join(out, "sim.log"), "w") as f:
            f.write(text)
        verdicts = [l for l in text.splitlines() if l.startswith("TEST PASSED") or l.startswith("TEST FAILED")]
        if code is None:
            return f"simulation timed out after {int(case.get('timeout_s', timeout))} s", text
        if not verdicts:
            return f"no verdict (exit {code}): {first_error(text)}", text
        if verdicts[-1] != "TEST PASSED" or code != 0 or any(v.startswith("TEST FAILED") for v in verdicts):
            bad = [v for v in verdicts if v.startswith("TEST FAILED")]
            return (bad[0] if bad else f"exit {code}").replace("TEST FAILED: ", ""), text
        return "", text

    # An overflow case runs twice: the first run shows where beats were dropped, and the second
    # compares everything against the model given those drops. Both runs must be the same cycle
    # for cycle, which the output logs show.
    overflow = "overflow" in case
    error = generate(["--learn"] if overflow else [])
    if error:
        return fail(error)
    error, text = simulate()
    if error:
        return fail(("first run: " if overflow else "") + error)
    drops_note = ""
    if overflow:
        first = os.path.join(out, "out_first.txt")
        os.replace(os.path.join(out, "out.txt"), first)
        shutil.copy(first, os.path.join(out, "out.txt"))
        code, text = run([sys.executable, os.path.join(MODEL, "overflow.py"), path, out], ROOT, log, timeout)
        if code != 0:
            return fail(("overflow timed out" if code is None else first_error(text)))
        drops_note = "; ".join(l.strip() for l in text.splitlines() if l.startswith("overflow: drop"))
        error = generate(["--drops", os.path.join(out, "drops.json")])
        if error:
            return fail(error)
        error, text = simulate()
        if error:
            return fail("second run: " + error)
        with open(first) as f1, open(os.path.join(out, "out.txt")) as f2:
            if f1.read() != f2.read():
                return fail("the second run of an overflow case differs from the first at the output")

    peak = re.search(r"APB read 0x018 = (\d+)", text)
    note = "; ".join(n for n in (f"SFIFO_PEAK {peak.group(1)}" if peak else "", drops_note) if n)

    kind = case.get("measure")
    if isinstance(kind, dict):
        kind = kind.get("kind", "measure")
    if kind:
        meas = os.path.join(MODEL, "measure.py")
        if not os.path.exists(meas):
            return fail("missing dv/model/measure.py")
        code, text = run([sys.executable, meas, path, out], ROOT, log, timeout)
        if code != 0:
            return fail(f"measure {kind} " + ("timed out" if code is None else f"exit {code}: {first_error(text)}"))
        lines = [l for l in text.splitlines() if l.strip()]
        result = f"{kind}: {lines[-1].strip()}" if lines else kind
        return Result(name, True, time.time() - start, "; ".join(n for n in (result, note) if n), log)
    return Result(name, True, time.time() - start, note, log)


# ONE UNIT TESTBENCH
def unit_benches(unit):
    """(test name, testbench file, file list, further sources) of every tb_*.sv in a unit folder.
    A bench whose name extends another bench of the folder (tb_inu_stg_w1280 of tb_inu_stg) is a
    wrapper of it, and is built from that bench's sources unless it has a file list of its own."""
    src = os.path.join(UNITS, unit)
    tops = [os.path.splitext(os.path.basename(tb))[0]
            for tb in sorted(glob.glob(os.path.join(src, "tb_*.sv")))]
    benches = []
    for top in tops:
        stem = top[3:]
        short = stem[4:] if stem.startswith("inu_") else stem
        wrapped = [t for t in tops if top.startswith(t + "_")]
        own = [f"files_{stem}.f", f"files_{short}.f"]
        flist = next((c for c in own if os.path.exists(os.path.join(src, c))), None)
        extra = []
        if flist is None and wrapped:
            inner = max(wrapped, key=len)
            flist = next(b[2] for b in benches if b[1] == inner)
            extra = next(b[3] for b in benches if b[1] == inner) + [inner + ".sv"]
        if flist is None and os.path.exists(os.path.join(src, "files.f")):
            flist = "files.f"
        name = f"unit/{unit}" if short == unit else f"unit/{unit}/{short}"
        benches.append((name, top, flist, extra))
    if not benches and os.listdir(src):
        benches.append((f"unit/{unit}", f"tb_{unit}", None, []))
    return benches


def run_unit(unit, name, top, flist, extra, coverage, threads, timeout):
    start = time.time()
    src = os.path.join(UNITS, unit)
    rel = os.path.relpath(src, ROOT)
    out = os.path.dirname(coverage_file(name))
    shutil.rmtree(out, ignore_errors=True)
    os.makedirs(out)
    log = os.path.join(out, "run.log")
    open(log, "w").close()

    def fail(reason):
        return Result(name, False, time.time() - start, reason, log)

    if not os.path.exists(os.path.join(src, top + ".sv")):
        return fail(f"missing {rel}/{top}.sv")
    if flist is None:
        return fail(f"missing {rel}/files.f")
    pre = os.path.join(src, "pre.py")
    if os.path.exists(pre):
        code, text = run([sys.executable, pre, out], ROOT, log, timeout)
        if code != 0:
            return fail("pre.py " + ("timed out" if code is None else f"exit {code}: {first_error(text)}"))
    # file lists name their files from the top of the work tree
    cmd = VERILATOR + UNIT_OPTIONS + ["-j", str(threads), "-f", f"{rel}/{flist}"]
    cmd += [f"{rel}/{f}" for f in extra] + [f"{rel}/{top}.sv",
                                     "--top-module", top, "--Mdir", out, "-o", f"V{top}"]
    cmd += COVERAGE if coverage else []
    code, text = run(cmd, ROOT, log, timeout, build_env())
    binary = os.path.join(out, f"V{top}")
    if code != 0 or not os.path.exists(binary):
        return fail("build " + ("timed out" if code is None else f"error: {first_error(text)}"))
    cmd = [binary, "+verilator+quiet"]
    if coverage:
        cmd.append(f"+verilator+coverage+file+{os.path.join(out, 'coverage.dat')}")
    code, text = run(cmd, out, log, timeout)
    if code is None:
        return fail("simulation timed out")
    lines = text.splitlines()
    if any(l.startswith("TEST FAILED") for l in lines):
        return fail(next(l for l in lines if l.startswith("TEST FAILED")).replace("TEST FAILED: ", ""))
    if code != 0:
        return fail(f"exit {code}: {first_error(text)}")
    if not any(l.startswith("TEST PASSED") for l in lines):
        return fail("no TEST PASSED line")
    return Result(name, True, time.time() - start, "", log)


def run_script_test(name, script, timeout):
    start = time.time()
    if not os.path.exists(script):
        return Result(name, False, 0.0, f"missing {os.path.relpath(script, ROOT)}")
    out = os.path.join(BUILD, os.path.dirname(name))
    os.makedirs(out, exist_ok=True)
    log = os.path.join(out, os.path.basename(name) + ".log")
    open(log, "w").close()
    code, text = run([sys.executable, script], ROOT, log, timeout)
    if code != 0:
        reason = "timed out" if code is None else f"exit {code}: {first_error(text)}"
        return Result(name, False, time.time() - start, reason, log)
    return Result(name, True, time.time() - start, "", log)


def load_known():
    """{test name: expected failure text} from the known-issues list. A line is 'test | text |
    reason', and the text must appear in the reason of the test's FAIL line."""
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as f:
            for number, line in enumerate(f, 1):
                line = line.strip()
                if not line or line.startswith("#"):
                    continue
                where = f"{os.path.relpath(KNOWN, ROOT)} line {number}"
                parts = [p.strip() for p in line.split("|", 2)]
                if len(parts) != 3 or not all(parts) or " " in parts[0]:
                    raise ValueError(f"{where}: expected 'test | failure text | reason'")
                if parts[0] in known:
                    raise ValueError(f"{where}: {parts[0]} is listed twice")
                known[parts[0]] = parts[1]
    return known


def load_known_or_empty():
    """The list for the verdicts printed while the run goes on. main reports a broken list."""
    try:
        return load_known()
    except (OSError, ValueError):
        return {}


def expected_failure(r, known):
    """A listed test that failed for the listed cause. Another cause is a failure."""
    return not r.ok and r.name in known and known[r.name] in r.reason


def selected(name, pattern, exact=()):
    if exact:
        return name in exact
    if not pattern:
        return True
    if any(ch in pattern for ch in "*?["):
        return fnmatch.fnmatch(name, pattern)
    return pattern in name


def fingerprint(args):
    """Hash of everything a run depends on: sources, testbenches, cases, scripts, the macro
    models, the shipped builds and the options."""
    digest = hashlib.sha256(f"coverage={args.coverage}".encode())
    for part in ("rtl", "dv", "sw", "scripts", "syn/sim", "syn/report.py", "syn/test_report.py",
                 "doc/architecture.rst", "Makefile"):
        top = os.path.join(ROOT, part)
        paths = [top] if os.path.isfile(top) else glob.glob(os.path.join(top, "**", "*"), recursive=True)
        for path in sorted(paths):
            if os.path.isfile(path) and "__pycache__" not in path:
                digest.update(os.path.relpath(path, ROOT).encode() + b"\0")
                with open(path, "rb") as f:
                    digest.update(f.read())
    return digest.hexdigest()


def save_results(results, key):
    with open(os.path.join(BUILD, RESULTS), "w") as f:
        json.dump({"fingerprint": key, "results": [vars(r) for r in results]}, f, indent=1)


def load_results(key):
    """Results of the last full run when it ran on exactly this tree, else None."""
    try:
        with open(os.path.join(BUILD, RESULTS)) as f:
            saved = json.load(f)
        if saved.get("fingerprint") != key:
            return None
        return [Result(**r) for r in saved["results"]]
    except (OSError, ValueError, TypeError, KeyError):
        return None


def run_all(args, jobs):
    results = []
    if os.path.exists(os.path.join(BUILD, RESULTS)):
        os.remove(os.path.join(BUILD, RESULTS))

    # top-level cases
    cases = []
    for path in sorted(glob.glob(os.path.join(CASES, "*.json"))):
        name = os.path.splitext(os.path.basename(path))[0]
        if not selected(name, args.filter, args.test):
            continue
        try:
            with open(path) as f:
                case = json.load(f)
            if not isinstance(case, dict):
                raise ValueError("not an object")
            cases.append((name, path, case, case_params(case)))
        except (OSError, ValueError) as e:
            results.append(Result(name, False, 0.0, f"case file not readable: {e}"))
    for r in results:
        report(r, {})

    units = []
    if os.path.isdir(UNITS):
        for u in sorted(os.listdir(UNITS)):
            if os.path.isdir(os.path.join(UNITS, u)):
                units += [(u,) + b for b in unit_benches(u) if selected(b[0], args.filter, args.test)]
    script_tests = [test for test in SCRIPT_TESTS if selected(test[0], args.filter, args.test)]

    builds = {}
    for _, _, _, params in cases:
        builds[tuple(sorted(params.items()))] = params

    # Every build and run is one job of the pool, and a build compiles on one core, which keeps
    # all cores busy without oversubscribing them. The builds of the top go first because they
    # take longest, and each one's cases follow as soon as it is done.
    known = load_known_or_empty()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(build_top, p, args.coverage, 1, args.timeout): ("build", key)
                   for key, p in builds.items()}
        for u in units:
            pending[pool.submit(run_unit, *u, args.coverage, 1, args.timeout)] = ("test", None)
        for name, script in script_tests:
            pending[pool.submit(run_script_test, name, script, args.timeout)] = ("test", None)
        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for fut in done:
                kind, key = pending.pop(fut)
                if kind == "test":
                    r = fut.result()
                    results.append(r)
                    report(r, known)
                    continue
                ok, binary, reason = fut.result()
                for name, path, case, params in cases:
                    if tuple(sorted(params.items())) == key:
                        pending[pool.submit(run_case, name, path, case, binary if ok else None, reason,
                                            args.coverage, args.timeout)] = ("test", None)
    return results


def main():
    ap = argparse.ArgumentParser(description=__doc__)
    ap.add_argument("--filter", default="", help="substring or glob of test names")
    ap.add_argument("--test", action="append", default=[], help="run this test alone (exact name, repeatable)")
    ap.add_argument("--jobs", type=int, default=cores())
    ap.add_argument("--coverage", action="store_true", help="build and run with coverage")
    ap.add_argument("--report", action="store_true",
                    help="merge the coverage of the runs and check the targets and cover points")
    ap.add_argument("--reuse", action="store_true",
                    help="take the verdicts and coverage of the last full run if it ran on this tree")
    ap.add_argument("--timeout", type=int, default=1800, help="seconds for one build or one run")
    ap.add_argument("--build-dir", default="", help="build folder instead of build/tb")
    args = ap.parse_args()
    args.coverage |= args.report
    signal.signal(signal.SIGTERM, end_all)
    signal.signal(signal.SIGINT, end_all)
    global BUILD
    if args.build_dir:
        BUILD = os.path.abspath(args.build_dir)
    jobs = max(1, args.jobs)
    os.makedirs(BUILD, exist_ok=True)
    full = not args.filter and not args.test
    key = fingerprint(args) if full else None

    results = load_results(key) if args.reuse and full else None
    if results is not None:
        known = load_known_or_empty()
        print(f"verdicts and coverage of the last run on this tree ({os.path.relpath(BUILD, ROOT)}/{RESULTS})")
        for r in results:
            report(r, known)
    else:
        results = run_all(args, jobs)
        if full:
            save_results(results, key)

    # A list that cannot be read fails the run, and so does a line that names no test of a
    # full run.
    listing = []
    try:
        known = load_known()
    except (OSError, ValueError) as e:
        known = {}
        listing.append(Result("known_issues", False, 0.0, str(e)))
    if full:
        names = {r.name for r in results}
        for name in sorted(set(known) - names):
            listing.append(Result("known_issues", False, 0.0, f"{name} is listed but is no test"))
    for r in listing:
        report(r, known)
    results += listing
    passed = sum(1 for r in results if r.ok)
    xfail = [r for r in results if expected_failure(r, known)]
    failed = [r for r in results if not r.ok and not expected_failure(r, known)]
    for r in results:
        if r.ok and r.name in known:
            print(f"note: {r.name} passes but is listed in {os.path.relpath(KNOWN, ROOT)}")

    coverage_ok = True
    if args.report:
        coverage_ok = merge_coverage(results)

    if not results:
        print("no test found")
    if xfail:
        print(f"{len(xfail)} expected failures (known issues): {', '.join(r.name for r in xfail)}")
    if failed:
        print("failed: " + ", ".join(r.name for r in failed))
    print(f"{passed} passed, {len(failed)} failed")
    if args.report and not coverage_ok:
        print("coverage: target or cover points missed")
    sys.exit(0 if results and not failed and coverage_ok else 1)


def report(r, known):
    if r.ok:
        tag = "PASS"
    elif expected_failure(r, known):
        tag = "XFAIL"
    else:
        tag = "FAIL"
    text = f"{tag} {r.name} {r.seconds:.1f}s"
    if r.reason:
        text += f": {r.reason}"
    if tag == "FAIL" and r.name in known:
        text += f" (known issue expects '{known[r.name]}')"
    if not r.ok and r.log:
        text += f" (log {os.path.relpath(r.log, ROOT)})"
    with print_lock:
        print(text, flush=True)


# COVER POINTS
# A passing case counts the points that its model run reached in compared frames, and the
# counters that the testbench printed.
TB_COVER = [
    (r"cover: slverr ring read (\d+), ring write (\d+), reference read (\d+), reference write (\d+)",
     ["slverr_ring_read", "slverr_ring_write", "slverr_ref_read", "slverr_ref_write"]),
    (r"cover: resets (\d+), with reads outstanding (\d+), cutting an output frame (\d+)",
     ["reset_mid_frame", "reset_reads_outstanding", None]),
]


def cover_points(results):
    reached = {}
    for r in results:
        if not r.ok or "/" in r.name:
            continue
        out = os.path.join(BUILD, "run", r.name)
        try:
            with open(os.path.join(out, "case.json")) as f:
                meta = json.load(f)
            with open(os.path.join(out, "sim.log")) as f:
                log = f.read()
        except OSError:
            continue
        for point in meta.get("cover", {}):
            reached.setdefault(point, []).append(r.name)
        for pattern, names in TB_COVER:
            m = re.search(pattern, log)
            if not m:
                continue
            for name, value in zip(names, m.groups()):
                if name and int(value):
                    reached.setdefault(name, []).append(r.name)
    return reached


def coverage_file(name):
    if name.startswith("unit/"):
        return os.path.join(BUILD, "unit", name[len("unit/"):].replace("/", "_"), "coverage.dat")
    return os.path.join(BUILD, "run", name, "coverage.dat")


def merge_coverage(results):
    files = sorted(f for f in map(coverage_file, (r.name for r in results)) if os.path.exists(f))
    if not files:
        print("coverage: no coverage data written")
        return False
    merged = os.path.join(BUILD, "coverage.dat")
    code = subprocess.run(["verilator_coverage", "--write", merged] + files, cwd=ROOT).returncode
    if code != 0 or not os.path.exists(merged):
        print("coverage: verilator_coverage could not merge the runs")
        return False
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(BUILD, "coverage_annotated"), merged],
                   cwd=ROOT, stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT)
    print(f"coverage: {len(files)} runs merged into {os.path.relpath(merged, ROOT)}")
    points = os.path.join(BUILD, "cover_points.json")
    with open(points, "w") as f:
        json.dump(cover_points(results), f, indent=1)
    code = subprocess.run([sys.executable, os.path.join(ROOT, "scripts", "coverage_report.py"), merged,
                           "--points", points, "--holes", "12"], cwd=ROOT).returncode
    return code == 0


if __name__ == "__main__":
    main()
