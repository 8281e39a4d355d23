#!/usr/bin/env python3
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import tables  # noqa: E402

out_dir = sys.argv[1]
os.makedirs(out_dir, exist_ok=True)
with open(os.path.join(out_dir, "qpp.txt"), "w") as f:
    for k, f1, f2 in tables.qpp_table():
        f.write("%d %d %d\n" % (k, f1, f2))
