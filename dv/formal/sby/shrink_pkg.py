#!/usr/bin/env python3
"""Copy a package with some of its localparams set to smaller values, for proofs at small sizes."""

import re
import sys


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: shrink_pkg.py PACKAGE OUTPUT [NAME=VALUE ...]")
    text = open(sys.argv[1]).read()
    for setting in sys.argv[3:]:
        name, _, value = setting.partition("=")
        pattern = re.compile(r"(localparam\s+int\s+unsigned\s+" + re.escape(name) + r"\s*=\s*)[^;]+;")
        text, found = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if found != 1:
            sys.exit(f"shrink_pkg.py: {name} found {found} times in {sys.argv[1]}")
    with open(sys.argv[2], "w") as out:
        out.write(f"// Written by shrink_pkg.py from {sys.argv[1]} with {' '.join(sys.argv[3:])}\n")
        out.write(text)


if __name__ == "__main__":
    main()
