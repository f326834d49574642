#!/usr/bin/env python3
"""Translate the register header into SystemVerilog constants for the unit testbench."""
import re
import sys

OBJECT = re.compile(r"#define\s+(INU_\w+)\s+(.+?)\s*$")
FUNCTION = re.compile(r"#define\s+(INU_\w+)\((\w+)\)\s+(.+?)\s*$")
GUARD = re.compile(r"#(ifndef|define|endif)\s+INU_REGS_H\b|#endif\b")
NUMBER = re.compile(r"\b(?:0[xX]([0-9A-Fa-f]+)|(\d+))[uU]?\b")


def to_sv(expr):
    expr = re.sub(r"/\*.*?\*/", "", expr).strip()
    return NUMBER.sub(lambda m: "32'h" + m.group(1) if m.group(1) else "32'd" + m.group(2), expr)


def main(src, dst):
    # The testbench uses only some of the constants.
    out = ["// Generated from the register header by gen_regs_svh.py.",
           "// verilator lint_off UNUSEDPARAM"]
    in_comment = False
    for number, line in enumerate(open(src), 1):
        text = line.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        if not text or GUARD.match(text):
            continue
        if text.startswith("/*"):
            in_comment = "*/" not in text
            continue
        func = FUNCTION.match(text)
        obj = OBJECT.match(text)
        if func:
            name, arg, body = func.groups()
            out.append(f"function automatic int unsigned {name}(input int unsigned {arg});")
            out.append(f"  return int'({to_sv(body)});")
            out.append("endfunction")
        elif obj:
            name, body = obj.groups()
            out.append(f"localparam int unsigned {name} = {to_sv(body)};")
        else:
            sys.exit(f"{src}:{number}: line not understood: {text}")
    with open(dst, "w") as handle:
        handle.write("\n".join(out) + "\n")


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: gen_regs_svh.py inu_regs.h inu_regs.svh")
    main(sys.argv[1], sys.argv[2])
