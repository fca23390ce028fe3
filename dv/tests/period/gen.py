#!/usr/bin/env python3
# Inputs of a CTU period run

import runpy
import sys
from pathlib import Path

# Hand the run to the P-picture generator, whose clip and expected files the harness reads
generator = Path(__file__).resolve().parents[1] / "top_p" / "gen.py"
print(f"period: inputs from {generator.parent.name}/{generator.name}", flush=True)
sys.argv = [str(generator), *sys.argv[1:]]
runpy.run_path(str(generator), run_name="__main__")
