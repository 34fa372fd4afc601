#!/usr/bin/env python3
import importlib.util
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", "..", "..", ".."))

# the block's own table and configurations, with the proof steps of the HARQ rows
spec = importlib.util.spec_from_file_location("prove_rows", os.path.join(ROOT, "dv", "mutants", "eqy", "prove.py"))
prove_rows = importlib.util.module_from_spec(spec)
spec.loader.exec_module(prove_rows)
prove_rows.TABLE = os.path.join(ROOT, "dv", "fe", "mutants", "mutants.tsv")
prove_rows.HERE = HERE

# the property directed proofs of F05 take about an hour on two jobs
if __name__ == "__main__":
    defaults = {"--build": os.path.join(ROOT, "build", "eqy-fe"), "--timeout": "10800"}
    for option, value in defaults.items():
        if option not in sys.argv:
            sys.argv[1:1] = [option, value]
    prove_rows.main()
