#!/usr/bin/env python3
"""Writes the stimulus and expectation of the inu_tnr unit testbench into the given folder."""
import os
import subprocess
import sys

out = sys.argv[1] if len(sys.argv) > 1 else "."
script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "tnr_vectors.py")
sys.exit(subprocess.call([sys.executable, script, "--out", out]))
