#!/usr/bin/env python3
# =============================================================================
# regfile_abstract.py : 128-row register-file abstract with drawn-back straps
# =============================================================================
"""usage: regfile_abstract.py PLATFORM_LEF OUT_LEF

The M4 supply straps of the platform's 128-row register file run to 24 nm from
its pin column, closer than the 40 nm end-of-line spacing of M4, so every pin
reached on M4 is a DRC violation. The copy ends them where the 64-row register
file of the same platform ends its own, 72 nm from the pins. Nothing else of
the abstract changes.
"""

import re
import sys
from pathlib import Path

STRAP = re.compile(r"^(\s*RECT )0\.048( \S+ )8\.312( \S+ ;)$")
STRAP_START = "0.096"
STRAP_END = "8.264"


def main():
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    lines = source.read_text().splitlines()

    supply = None
    moved = 0
    for number, line in enumerate(lines):
        pin = re.match(r"\s*PIN (VDD|VSS)\s*$", line)
        if pin:
            supply = pin.group(1)
        elif supply and re.match(rf"\s*END {supply}\s*$", line):
            supply = None
        elif supply:
            strap = STRAP.match(line)
            if strap:
                lines[number] = f"{strap.group(1)}{STRAP_START}{strap.group(2)}{STRAP_END}{strap.group(3)}"
                moved += 1
    if moved == 0:
        sys.exit(f"{source}: no supply strap of the expected extent")

    target.parent.mkdir(parents=True, exist_ok=True)
    text = "\n".join(lines) + "\n"
    if not target.exists() or target.read_text() != text:
        target.write_text(text)
    print(moved)


if __name__ == "__main__":
    main()
