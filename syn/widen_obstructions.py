#!/usr/bin/env python3
"""Register-file abstracts with the M4 obstruction over the whole body."""

import re
import sys
from pathlib import Path

LAYER = "M4"
SIZE = re.compile(r"^\s*SIZE\s+([\d.]+)\s+BY\s+([\d.]+)\s*;\s*$")
RECT = re.compile(r"^(\s*)RECT\s+([\d.]+)\s+([\d.]+)\s+([\d.]+)\s+([\d.]+)\s*;\s*$")


class AbstractError(Exception):
    pass


def widen(text, name):
    """Return the abstract with its M4 obstruction widened, and the old and new rectangles."""
    lines = text.splitlines(keepends=True)

    # Find the body size
    sizes = [SIZE.match(line) for line in lines if SIZE.match(line)]
    if len(sizes) != 1:
        raise AbstractError(f"{name}: expected one SIZE line, found {len(sizes)}")
    width, height = sizes[0].group(1), sizes[0].group(2)

    # Find the M4 rectangles of the obstruction block
    try:
        start = next(index for index, line in enumerate(lines) if line.strip() == "OBS")
    except StopIteration:
        raise AbstractError(f"{name}: no OBS block") from None
    layer = None
    rects = []
    for index in range(start + 1, len(lines)):
        words = lines[index].split()
        if words[:1] == ["END"]:
            break
        if words[:1] == ["LAYER"]:
            layer = words[1]
        elif layer == LAYER:
            match = RECT.match(lines[index])
            if not match:
                raise AbstractError(f"{name}: cannot parse obstruction line: {lines[index].strip()}")
            rects.append((index, match))
    else:
        raise AbstractError(f"{name}: OBS block has no END")
    if not rects:
        raise AbstractError(f"{name}: no {LAYER} obstruction")

    # Replace them by one rectangle over the whole body
    indent = rects[0][1].group(1)
    old = [" ".join(match.group(2, 3, 4, 5)) for _, match in rects]
    new = f"0 0 {width} {height}"
    lines[rects[0][0]] = f"{indent}RECT {new} ;\n"
    for index, _ in reversed(rects[1:]):
        del lines[index]
    return "".join(lines), old, new


def main():
    if len(sys.argv) < 4:
        print("usage: widen_obstructions.py PLATFORM_LEF_DIR OUT_DIR MACRO...", file=sys.stderr)
        return 2
    source, target = Path(sys.argv[1]), Path(sys.argv[2])
    target.mkdir(parents=True, exist_ok=True)
    for name in sys.argv[3:]:
        try:
            text = (source / f"{name}.lef").read_text()
            widened, old, new = widen(text, name)
        except (OSError, AbstractError) as error:
            print(f"widen obstructions: FAILED, {error}", file=sys.stderr)
            return 1

        # Write through a temporary name so that a reader never sees half a file
        output = target / f"{name}.lef"
        partial = output.with_suffix(".lef.part")
        partial.write_text(widened)
        partial.replace(output)
        print(f"widen obstructions: {name} {LAYER} obstruction {', '.join(old)} -> {new}, in {output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
