#!/usr/bin/env python3
# =============================================================================
# regfile_abstracts.py : register-file LEF copies with closed M4 obstruction
# =============================================================================

import pathlib
import re
import sys

LAYER = "M4"
NUMBER = r"-?\d+(?:\.\d+)?"


class AbstractError(Exception):
    pass


# -----------------------------------------------------------------------------
# One abstract
# -----------------------------------------------------------------------------

def close_obstruction(text, name):
    size = re.search(rf"^\s*SIZE ({NUMBER}) BY ({NUMBER}) ;", text, re.M)
    if not size:
        raise AbstractError(f"{name}: no SIZE")
    width, height = size.groups()

    block = re.search(r"^\s*OBS\s*$(.*?)^\s*END\s*$", text, re.M | re.S)
    if not block:
        raise AbstractError(f"{name}: no OBS section")

    layer = re.compile(rf"(LAYER {LAYER} ;\s*)((?:RECT [^;]*;\s*)+)")
    found = layer.search(block.group(1))
    if not found:
        raise AbstractError(f"{name}: no {LAYER} obstruction")

    # One rectangle over the whole outline, as in the fakeram7 abstracts
    trailing = re.search(r"\s*$", found.group(2)).group(0)
    outline = f"RECT 0 0 {width} {height} ;"
    closed = layer.sub(lambda m: m.group(1) + outline + trailing, block.group(1), count=1)
    return text[:block.start(1)] + closed + text[block.end(1):]


# -----------------------------------------------------------------------------
# Copies
# -----------------------------------------------------------------------------

def main():
    if len(sys.argv) < 4:
        sys.exit("usage: regfile_abstracts.py PLATFORM_LEF_DIR OUT_DIR MACRO...")
    source = pathlib.Path(sys.argv[1])
    target = pathlib.Path(sys.argv[2])
    target.mkdir(parents=True, exist_ok=True)
    try:
        for name in sys.argv[3:]:
            path = source / f"{name}.lef"
            if not path.is_file():
                raise AbstractError(f"{path}: missing")
            text = close_obstruction(path.read_text(), name)
            (target / path.name).write_text(text)
            print(f"{name}: {LAYER} obstruction closed to the outline")
    except AbstractError as error:
        print(f"FAIL {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
