#!/usr/bin/env python3
"""Drops the parameter values that Yosys writes on black-box instances.

OpenSTA cannot read them, and every part is synthesized with its defaults.
"""

import os
import re
import sys

for path in sys.argv[1:]:
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"#\(\s*(?:\.\w+\([^()]*\)\s*,?\s*)*\)\s*", "", text)
    with open(path + ".part", "w") as handle:
        handle.write(text)
    os.replace(path + ".part", path)
