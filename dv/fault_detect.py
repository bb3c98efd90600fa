#!/usr/bin/env python3
# ============================================================================
# fault_detect.py : sum the fault detection figure over the campaign's parts
# ============================================================================
import re
import sys

CLASS = re.compile(r"^fault class (.+?)\s+detected\s+(\d+) of\s+(\d+)\s*$")
PART = re.compile(r"^fault detection part: (\d+) of (\d+)\s*$")
FIGURE = re.compile(r"^fault detection: (\d+) of (\d+) ")
AGREE = re.compile(r"^fault model agreement: design and model agree on (\d+) of (\d+)\s*$")

# The requirement: at least 99 % of the faults found, and the campaign must
# hold at least this many faults to count as the whole one
MIN_FAULTS = 600


def fail(text):
    print(f"fault-detect: {text}", file=sys.stderr)
    return 1


def main(logs):
    if not logs:
        return fail("no log of a part was found")
    classes = {}
    parts = {}
    count = None
    found = total = agree = 0
    for path in logs:
        seen_part = seen_figure = seen_agree = 0
        with open(path, errors="replace") as handle:
            for line in handle:
                line = line.rstrip("\n")
                if line.startswith("fault missed: "):
                    print(line)
                match = CLASS.match(line)
                if match:
                    name = match.group(1).strip()
                    det, tot = classes.get(name, (0, 0))
                    classes[name] = (det + int(match.group(2)), tot + int(match.group(3)))
                match = PART.match(line)
                if match:
                    seen_part += 1
                    part, of = int(match.group(1)), int(match.group(2))
                    if count is None:
                        count = of
                    elif count != of:
                        return fail(f"{path} names {of} parts, another log {count}")
                    parts[part] = parts.get(part, 0) + 1
                match = FIGURE.match(line)
                if match:
                    seen_figure += 1
                    found += int(match.group(1))
                    total += int(match.group(2))
                match = AGREE.match(line)
                if match:
                    seen_agree += 1
                    agree += int(match.group(1))
        if (seen_part, seen_figure, seen_agree) != (1, 1, 1):
            return fail(f"{path} does not hold exactly one part, figure and agreement line")
    if count is None or sorted(parts) != list(range(1, count + 1)) or len(logs) != count \
            or any(n != 1 for n in parts.values()):
        return fail("the logs do not hold every part exactly once")
    for name, (det, tot) in classes.items():
        print(f"fault class {name:38s} detected {det:3d} of {tot:3d}")
    share = 100.0 * found / total if total else 0.0
    print(f"fault detection: {found} of {total} ({share:.2f}%) in {count} parts")
    print(f"fault model agreement: design and model agree on {agree} of {total}")
    if total < MIN_FAULTS or agree != total or found * 100 < total * 99:
        return fail("the campaign misses its bound")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
