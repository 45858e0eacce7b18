#!/usr/bin/env python3
"""Drops the parameter values that Yosys writes on black-box instances.

OpenSTA cannot read them, and every part is synthesized with its defaults.
"""

import re
import sys

for path in sys.argv[1:]:
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"#\(\s*(?:\.\w+\([^()]*\)\s*,?\s*)*\)\s*", "", text)
    with open(path, "w") as handle:
        handle.write(text)
