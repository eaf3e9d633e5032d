#!/usr/bin/env python3
"""Write a copy of rtl/dmt_pkg.sv with some of its constants set to smaller values.

Usage: shrink.py FOLDER NAME=VALUE...  The copy is written as FOLDER/dmt_pkg.sv
for an equivalence proof in a build folder. Every NAME must be a localparam of
the package, so that a renamed constant stops the proof rather than leaving it
at full size.
"""

import os
import re
import sys

HERE = os.path.dirname(os.path.abspath(__file__))


def main():
    if len(sys.argv) < 3 or any("=" not in word for word in sys.argv[2:]):
        sys.exit(__doc__.splitlines()[2])
    folder = sys.argv[1]
    root = os.path.dirname(os.path.dirname(os.path.dirname(HERE)))
    with open(os.path.join(root, "rtl", "dmt_pkg.sv"), encoding="utf-8") as handle:
        text = handle.read()
    for word in sys.argv[2:]:
        name, value = word.split("=", 1)
        pattern = re.compile(rf"(localparam\s+int\s+unsigned\s+{re.escape(name)}\s*=\s*)[^;]+;")
        text, count = pattern.subn(rf"\g<1>{value};", text)
        if count != 1:
            sys.exit(f"shrink: {name} is not a localparam of dmt_pkg")
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "dmt_pkg.sv"), "w", encoding="utf-8") as handle:
        handle.write(text)


if __name__ == "__main__":
    main()
