#!/usr/bin/env python3
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "idft"))

import gen  # noqa: E402

if __name__ == "__main__":
    gen.main(sys.argv[1])
