#!/usr/bin/env python3
"""Write register-file views whose M4 signal pins reach deeper into the macro.

The platform's register files have 24 nm square pins on M4 at the left edge, with the M4
supply rails starting 24 nm further in. A via from M5 onto such a pin has no room for its M4
enclosure, so each signal pin is drawn as a bar of the given depth, and the supply rails and
the M4 blockage start a clearance behind it. Nothing else of the view changes.

The platform's register files have no layout behind their views, so the rewritten view is an
assumption about the macro. The layout settings ask for pins 0.5 um deep with the rails and
blockage 0.1 um behind them, and the register file finally used must offer pins that deep, or
another way in from M5, for the layouts to hold.
"""

import argparse
import re
import sys
from pathlib import Path

RECT = re.compile(r"^(\s*RECT\s+)(\S+)(\s+)(\S+)(\s+)(\S+)(\s+)(\S+)(\s*;.*)$")


def rewrite(text, depth, clearance):
    inner = depth + clearance
    out = []
    use = None
    layer = None
    in_obs = False
    pins = 0
    for line in text.splitlines():
        words = line.split()
        if words[:1] == ["PIN"]:
            use = None
        elif words[:1] == ["USE"]:
            use = words[1]
        elif words[:1] == ["OBS"]:
            in_obs = True
        elif words[:1] == ["END"] and in_obs and len(words) == 1:
            in_obs = False
        elif words[:1] == ["LAYER"]:
            layer = words[1]
        elif words[:1] == ["RECT"] and layer == "M4":
            match = RECT.match(line)
            if not match:
                raise ValueError(f"cannot read '{line}'")
            x1, x2 = float(match.group(2)), float(match.group(6))
            if in_obs or use in ("POWER", "GROUND"):
                if x1 < inner:
                    x1 = inner
            elif use == "SIGNAL" and x1 == 0.0:
                x2 = max(x2, depth)
                pins += 1
            line = (f"{match.group(1)}{x1:.3f}{match.group(3)}{match.group(4)}{match.group(5)}"
                    f"{x2:.3f}{match.group(7)}{match.group(8)}{match.group(9)}")
        out.append(line)
    if pins == 0:
        raise ValueError("no M4 signal pin at the left edge")
    return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--depth", type=float, required=True, help="pin depth in um")
    parser.add_argument("--clearance", type=float, default=0.1,
                        help="M4 gap between a pin's end and the rails and blockage, in um")
    parser.add_argument("--out", required=True, help="folder for the new views")
    parser.add_argument("lefs", nargs="+")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    for lef in map(Path, args.lefs):
        try:
            text = rewrite(lef.read_text(), args.depth, args.clearance)
        except (OSError, ValueError) as error:
            print(f"regfile_pins: {lef}: {error}", file=sys.stderr)
            return 1
        target = out / lef.name
        if not target.exists() or target.read_text() != text:
            target.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
