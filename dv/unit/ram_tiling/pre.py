#!/usr/bin/env python3
"""Write the RAM shapes that the shipped builds tile with macros into the testbench's include."""
import json
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
INCLUDE = os.path.join(ROOT, "build", "ram_tiling", "ram_tiling_shapes.svh")
WRAPPERS = {"inu_ram_1p": "inu_ram_macro", "inu_ram_1r1w": "inu_regfile_macro"}
THRESHOLD = 4096  # bits past which a wrapper maps to macros


def shipped_builds():
    """MAX_WIDTH, IN_BITS, MAX_STAGGER of every build named by BUILDS in the Makefile."""
    with open(os.path.join(ROOT, "Makefile")) as f:
        m = re.search(r"^BUILDS\s*:?=\s*(.+)$", f.read(), re.M)
    if not m:
        sys.exit("Makefile names no BUILDS")
    builds = [tuple(int(v) for v in b.split("_")) for b in m.group(1).split()]
    if not builds or any(len(b) != 3 for b in builds):
        sys.exit(f"cannot read BUILDS: {m.group(1)}")
    return builds


def instances(ast):
    """(path, module, DEPTH, WIDTH) of every wrapper and macro tiling in the elaborated design.
    Instances of one module with the same parameters share one body, which the dump names by
    its address after the first."""
    bodies = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("kind") == "InstanceBody":
                bodies[node["addr"]] = node
            for v in node.values():
                collect(v)
        elif isinstance(node, list):
            for v in node:
                collect(v)

    found = []

    def walk(node, path):
        if isinstance(node, dict):
            if node.get("kind") == "Instance":
                here = f"{path}.{node['name']}" if path else node["name"]
                body = node["body"]
                if isinstance(body, str):
                    body = bodies[int(body.split()[0])]
                if body["name"] in list(WRAPPERS) + list(WRAPPERS.values()):
                    params = {m["name"]: m.get("value", "") for m in body.get("members", [])
                              if m.get("kind") == "Parameter"}
                    depth, width = (int(params[k].split("'d")[-1]) for k in ("DEPTH", "WIDTH"))
                    found.append((here, body["name"], depth, width))
                walk(body, here)
                return
            if node.get("kind") == "GenerateBlock":
                if node.get("isUninstantiated"):
                    return
                if node.get("branchKind") == "LoopIteration":
                    path = f"{path}[{node.get('constructIndex')}]"
                elif node.get("name"):
                    path = f"{path}.{node['name']}"
            elif node.get("kind") == "GenerateBlockArray":
                path = f"{path}.{node['name']}"
            for v in node.values():
                walk(v, path)
        elif isinstance(node, list):
            for v in node:
                walk(v, path)

    collect(ast)
    walk(ast["design"], "")
    return found


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.dirname(INCLUDE)
    os.makedirs(out, exist_ok=True)
    shapes = {module: set() for module in WRAPPERS.values()}
    for width, bits, stagger in shipped_builds():
        tag = f"{width}_{bits}_{stagger}"
        dump = os.path.join(out, f"ast_{tag}.json")
        cmd = ["slang", "-q", "-f", "rtl/inu.f", "syn/sim/fakeram_models.sv", "--top", "inu_top",
               "-DINU_ASAP7_MACROS", f"-GMAX_WIDTH={width}", f"-GIN_BITS={bits}",
               f"-GMAX_STAGGER={stagger}", "--ast-json", dump]
        if subprocess.call(cmd, cwd=ROOT) != 0:
            sys.exit(f"slang failed on build {tag}")
        with open(dump) as f:
            found = instances(json.load(f))
        os.remove(dump)

        # every wrapper past the threshold holds exactly one tiling of its own shape
        big = [(p, m, d, w) for p, m, d, w in found if m in WRAPPERS and d * w > THRESHOLD]
        tiles = [(p, m, d, w) for p, m, d, w in found if m in WRAPPERS.values()]
        for path, module, depth, width in big:
            if not any(t[0].startswith(path + ".") and t[1:] == (WRAPPERS[module], depth, width)
                       for t in tiles):
                sys.exit(f"build {tag}: {path} ({depth}x{width}) has no macro tiling")
        if len(tiles) != len(big):
            sys.exit(f"build {tag}: {len(tiles)} tilings for {len(big)} wrappers past {THRESHOLD} bits")
        for path, module, depth, width in tiles:
            print(f"{tag} {path} {module} {depth}x{width}")
            shapes[module].add((depth, width))

    for module, found in shapes.items():
        if not found:
            sys.exit(f"no instance of {module} in the shipped builds")
    ram = sorted(shapes["inu_ram_macro"])
    reg = sorted(shapes["inu_regfile_macro"])

    def table(name, size, values):
        return f"localparam int unsigned {name}[{size}] = '{{{', '.join(str(v) for v in values)}}};\n"

    os.makedirs(os.path.dirname(INCLUDE), exist_ok=True)
    with open(INCLUDE, "w") as f:
        f.write("// Written by dv/unit/ram_tiling/pre.py from the shipped builds.\n")
        f.write(f"localparam int unsigned RamN = {len(ram)};\n")
        f.write(table("RamDepth", "RamN", [d for d, _ in ram]))
        f.write(table("RamWidth", "RamN", [w for _, w in ram]))
        f.write(f"localparam int unsigned FileN = {len(reg)};\n")
        f.write(table("FileDepth", "FileN", [d for d, _ in reg]))
        f.write(table("FileWidth", "FileN", [w for _, w in reg]))
    print(f"{len(ram)} one-port and {len(reg)} register-file shapes")


if __name__ == "__main__":
    main()
