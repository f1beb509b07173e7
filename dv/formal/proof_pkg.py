#!/usr/bin/env python3
"""Write a copy of the block's package with some sizes reduced, for the proofs.

usage: proof_pkg.py IN OUT NAME=VALUE...
"""
import re
import sys


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__.strip())
    source, target, settings = sys.argv[1], sys.argv[2], sys.argv[3:]
    text = open(source).read()
    for setting in settings:
        name, value = setting.split("=", 1)
        pattern = re.compile(r"(localparam int unsigned %s = )[^;]+;" % re.escape(name))
        text, count = pattern.subn(lambda match: match.group(1) + value + ";", text)
        if count != 1:
            sys.exit("proof_pkg.py: %s is set %d times in %s" % (name, count, source))
    with open(target, "w") as out:
        out.write("// written by dv/formal/proof_pkg.py from %s with %s\n" % (source, " ".join(settings)))
        out.write(text)


if __name__ == "__main__":
    main()
