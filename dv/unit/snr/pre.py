#!/usr/bin/env python3
"""Write the spatial-filter vectors into the run folder given as the only argument."""
import os
import subprocess
import sys

here = os.path.dirname(os.path.abspath(__file__))
sys.exit(subprocess.call([sys.executable, os.path.join(here, "gen_snr.py"), "--out", sys.argv[1],
                          "--seed", "1"]))
