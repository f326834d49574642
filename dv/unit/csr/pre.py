#!/usr/bin/env python3
"""Turn the C register header into the include file that the csr testbench reads."""
import os
import subprocess
import sys

root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
out = os.path.join(root, "build", "csr")
os.makedirs(out, exist_ok=True)
sys.exit(subprocess.call([sys.executable, os.path.join(root, "dv", "unit", "csr", "gen_regs_svh.py"),
                          os.path.join(root, "sw", "inu_regs.h"), os.path.join(out, "inu_regs.svh")]))
