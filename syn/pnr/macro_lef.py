#!/usr/bin/env python3
"""Register file views for the router."""

import re
import sys
from pathlib import Path


def widen_obstruction(text):
    size = re.search(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;", text, re.MULTILINE)
    if not size:
        raise ValueError("no SIZE line")
    width = size.group(1)
    lines = text.splitlines(keepends=True)
    in_obstruction = False
    layer = None
    changed = 0
    for index, line in enumerate(lines):
        words = line.split()
        if words[:1] == ["OBS"]:
            in_obstruction = True
        elif in_obstruction and words[:1] == ["END"]:
            in_obstruction = False
        elif in_obstruction and words[:1] == ["LAYER"]:
            layer = words[1]
        elif in_obstruction and layer == "M4" and words[:1] == ["RECT"]:
            _, _, bottom, _, top = words[:5]
            indent = line[:len(line) - len(line.lstrip())]
            lines[index] = f"{indent}RECT 0 {bottom} {width} {top.rstrip(';')} ;\n"
            changed += 1
    if changed == 0:
        raise ValueError("no M4 obstruction")
    return "".join(lines)


def main():
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    target.mkdir(parents=True, exist_ok=True)
    for path in sorted(source.glob("fakeregfile*.lef")):
        # Cover the strip along the pin edge, which the platform's view leaves
        # open on M4, because the router puts jogs there that break the
        # spacing to the obstruction beside them
        (target / path.name).write_text(widen_obstruction(path.read_text()))
        print(f"macro_lef: {path.name} written to {target}")


if __name__ == "__main__":
    main()
