#!/usr/bin/env python3
"""Checks the testbench models against the stand-in DUT (inu_tb_selftest_dut).

Builds tb_top with INU_TB_SELFTEST in build/tb/selftest/ and runs cases that must pass and
cases that must fail with a given reason. It is not part of the regression of the design.
"""
import os
import random
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
BUILD = os.path.join(ROOT, "build", "tb", "selftest")


def frames(rng, count, width=64, height=8, err="0", mode="exact"):
    """Stimulus and expectation lines of `count` frames through the loopback."""
    stim, exp = [], []
    beats = width // 2
    for _ in range(count):
        exp.append(f"F {mode} {err}")
        for y in range(height):
            for x in range(beats):
                stim.append(f"B 0 {rng.getrandbits(32):08x} {int(x == 0 and y == 0)} {int(x == beats - 1)}")
            for x in range(beats):
                p0, p1 = rng.getrandbits(12), rng.getrandbits(12)
                eof = x == beats - 1 and y == height - 1
                word = (p1 << 16) | p0 | (0x80000000 if eof else 0)
                sof = x == 0 and y == 0
                last = x == beats - 1
                stim.append(f"B 1 {word:08x} {int(sof)} {int(last)}")
                data = ((word >> 16) << 20) | (word & 0xFFFF)
                user = int(sof) | (2 if eof else 0)
                exp.append(f"D {data:010x} {user} {int(last)}")
            if rng.random() < 0.3:
                stim.append(f"I {rng.randint(1, 40)}")
    return stim, exp


def case_basic(rng):
    stim = ["M rlat 120", "M blat 60", "M bw 75", "S 70", "W 084 00000101", "R 084 00000101 ffffffff",
            "W 088 12345678", "R 088 12340000 ffff0000", "P 000 00000000 00000000 100",
            "R 3fc 00000000 ffffffff"]
    s, e = frames(rng, 3)
    stim += s[:200] + ["T 300"] + s[200:] + ["E"]
    return stim, e


def case_errors(rng):
    stim = ["M rlat 450", "M bw 60", "M rerr 0 2", "M werr 1 3", "S 90"]
    s1, e1 = frames(rng, 1, err="x")
    s2, e2 = frames(rng, 2, err="x", mode="struct")
    s3, e3 = frames(rng, 1, err="x", mode="any")
    s4, e4 = frames(rng, 1, err="x")
    stim += s1 + s2 + s3 + s4 + ["E"]
    return stim, e1 + e2 + e3 + e4


def case_reset(rng):
    stim = ["M rlat 200", "S 100"]
    s1, e1 = frames(rng, 1)
    s2, e2 = frames(rng, 1)
    s3, e3 = frames(rng, 1)
    stim += s1 + ["I 3000"] + s2[:300] + ["Z 7", "W 084 00000003", "R 084 00000003 ffffffff"] + s3 + ["E"]
    return stim, e1 + e2 + ["Z"] + e3


def case_bandwidth(rng):
    """Long lines only, four times the memory demand of a loopback frame, memory at 30%."""
    stim = ["M rlat 450", "M blat 100", "M bw 30"]
    exp = []
    for _ in range(4):
        for _ in range(64 * 16):
            stim.append(f"B 0 {rng.getrandbits(32):08x} 0 0")
    s, e = frames(rng, 1)
    return stim + ["I 12000"] + s + ["E"], e


def corrupt_data(lines):
    out = list(lines)
    for i, line in enumerate(out):
        if line.startswith("D") and i > 40:
            f = line.split()
            f[1] = f"{int(f[1], 16) ^ 1:010x}"
            out[i] = " ".join(f)
            return out
    raise RuntimeError("nothing to corrupt")


CASES = [
    # name, builder, expectation edit, stimulus edit, expected verdict substring
    ("basic", case_basic, None, None, "TEST PASSED"),
    ("errors", case_errors, None, None, "TEST PASSED"),
    ("reset", case_reset, None, None, "TEST PASSED"),
    ("bandwidth", case_bandwidth, None, None, "TEST PASSED"),
    ("bad_data", case_basic, corrupt_data, None, "output mismatch (data)"),
    ("missing_frame", case_basic, lambda e: e + ["F exact 0", "D 0000000000 3 1"], None, "no output for"),
    ("extra_frame", case_basic, lambda e: e[: e.index("F exact 0", 1)], None, "extra output beat"),
    ("bad_err", case_basic, lambda e: [x.replace("F exact 0", "F exact 1") for x in e], None,
     "frame error bit 0"),
    ("bad_read", case_basic, None, lambda s: [x.replace("R 084 00000101", "R 084 00000102") for x in s],
     "APB read 0x084"),
    ("bad_poll", case_basic, None, lambda s: [x.replace("P 000 00000000 00000000", "P 000 00000001 00000001")
                                             for x in s], "poll of 0x000"),
    ("bad_setting", case_basic, None, lambda s: ["M speed 3"] + s, "unknown memory setting"),
    ("early_read", case_basic, None, None, "before the write of that burst returned B"),
    ("double_read", case_basic, None, None, "not written since its last read"),
    ("tready", case_basic, None, None, "s_axis_tready_o low outside reset"),
    ("awlen", case_basic, None, None, "len 7, not 15"),
    ("aw_drop", case_basic, None, None, "AW valid dropped"),
    ("watchdog", case_basic, None, lambda s: s[:-1] + ["I 100000", "E"], "watchdog"),
]


def build():
    os.makedirs(BUILD, exist_ok=True)
    cmd = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-j", "4",
           "-DINU_TB_SELFTEST", "+incdir+rtl/common", "rtl/common/inu_pkg.sv",
           "-f", "dv/tb/tb.f", "dv/tb/inu_tb_selftest_dut.sv",
           "--top-module", "tb_top", "-GMAX_WIDTH=1280", "--Mdir", BUILD, "-o", "Vtb_top"]
    r = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if r.returncode != 0:
        sys.stdout.write(r.stdout + r.stderr)
        sys.exit("build failed")


def main():
    build()
    failed = 0
    for name, builder, edit_exp, edit_stim, want in CASES:
        rng = random.Random(builder.__name__)
        stim, exp = builder(rng)
        if edit_exp:
            exp = edit_exp(exp)
        if edit_stim:
            stim = edit_stim(stim)
        d = os.path.join(BUILD, name)
        os.makedirs(d, exist_ok=True)
        with open(os.path.join(d, "stim.txt"), "w") as f:
            f.write("\n".join(stim) + "\n")
        with open(os.path.join(d, "expect.txt"), "w") as f:
            f.write("\n".join(exp) + "\n")
        extra = ["+max_cycles=60000", "+idle_timeout=20000"] if name in ("watchdog", "missing_frame") else []
        if builder is case_basic and edit_exp is None and edit_stim is None and name != "basic":
            extra.append(f"+selftest_fault={name}")
        r = subprocess.run([os.path.join(BUILD, "Vtb_top"), f"+case_dir={d}", "+verilator+quiet"] + extra,
                           capture_output=True, text=True, timeout=600)
        out = r.stdout + r.stderr
        with open(os.path.join(d, "sim.log"), "w") as f:
            f.write(out)
        verdict = [l for l in out.splitlines() if l.startswith("TEST ")]
        ok = bool(verdict) and want in out and (r.returncode == 0) == (want == "TEST PASSED")
        if name == "bandwidth":
            m = re.search(r"(\d+) data beats in (\d+) busy cycles \((\d+) per mille\) of \d+, (\d+) interleaved", out)
            ok = ok and m is not None and 280 <= int(m.group(3)) <= 330 and int(m.group(4)) > 0
            print(f"     bandwidth: {m.group(0) if m else 'no report'}")
        failed += not ok
        print(f"{'PASS' if ok else 'FAIL'} {name}: {verdict[-1] if verdict else 'no verdict'} (rc {r.returncode})")
    print(f"{len(CASES) - failed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
