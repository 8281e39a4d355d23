#!/usr/bin/env python3
"""Demapper vectors without 256QAM, for the ENABLE_256QAM = 0 build."""
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "demap"))

import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(sys.argv[1], enable_256=False)
