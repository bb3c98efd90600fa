#!/usr/bin/env python3
# ============================================================================
# draw.py : draw one-line RTL faults for mutation runs
# ============================================================================
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault that dv/mutants/run.py
# plants in a copy of rtl/ to show that the named test catches it. No row is
# ever applied to the design itself.
# Rows are drawn by dv/mutants/draw.py with shuf, and the seed of each draw is
# in its row. Later draws only add rows.
"""
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "seed"]

# Wiring and wrappers hold no unit logic
EXCLUDED = {"rtl/sm_top.v", "rtl/sm_sync.v", "rtl/sm_reset_sync.v", "rtl/sm_ram_2p.v"}

SKIPPED_LINE = re.compile(
    r"^\s*(`|input\b|output\b|inout\b|wire\b|reg\b|integer\b|genvar\b|localparam\b|"
    r"parameter\b|module\b|endmodule\b|always\b|for\b|end\b|begin\b|else\s*$|"
    r"else begin\s*$|default\b|endcase\b|generate\b|endgenerate\b|function\b|"
    r"endfunction\b|initial\b|\.\w+\s*\(|\)\s*;|assert\b|property\b|\S+\s*\(\s*$)")
GENERATE_IF = re.compile(r"\bif\s*\(.*\)\s*begin\s*:")
CONDITION = re.compile(r"\bif\s*\(|==|!=|&&|\|\|")
RESET_IF = re.compile(r"\bif\s*\(\s*!\s*\w*(rst|por)\w*\s*\)")
ZERO_ONE = re.compile(r"(\{[^{}]+\{)?1'b([01])(\})?")


# ----------------------------------------------------------------------------
# Operators
# ----------------------------------------------------------------------------
def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end():index]
                return code[:match.end()] + "!(" + inner + ")" + code[index:]
    return None


def swap_equality(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    other = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + other + code[match.end():]


def swap_logic(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    other = "||" if match.group(0) == "&&" else "&&"
    return code[:match.start()] + other + code[match.end():]


def stuck_reset(code, in_reset):
    if not in_reset or "<=" not in code:
        return None
    right = code.index("<=") + 2
    match = ZERO_ONE.search(code, right)
    if not match:
        return None
    bit = "1" if match.group(2) == "0" else "0"
    text = (match.group(1) or "") + "1'b" + bit + (match.group(3) or "")
    return code[:match.start()] + text + code[match.end():]


def in_replication(code, position):
    for match in re.finditer(r"\{\s*(\([^{}]*?\)|\w+)\s*\{", code):
        if match.start(1) <= position < match.end(1):
            return True
    return False


def outside_brackets(code, position):
    if in_replication(code, position):
        return False
    depth = 0
    for char in code[:position]:
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
    return depth == 0


def off_by_one(code):
    start = code.index("<=") + 2 if "<=" in code and not CONDITION.search(code) else 0
    for match in re.finditer(r"(\d+)'([dDhH])([0-9a-fA-F_]+)|(?<!['\w])(\d+)(?![\w'{])",
                             code[start:]):
        position = start + match.start()
        if not outside_brackets(code, position) or code[position - 1:position] == "{":
            continue
        if match.group(1):
            width, base, digits = match.group(1), match.group(2), match.group(3)
            radix = 16 if base in "hH" else 10
            value = int(digits.replace("_", ""), radix)
            limit = 1 << int(width)
            changed = value + 1 if value + 1 < limit else value - 1
            text = f"{width}'{base}{changed:x}" if radix == 16 else f"{width}'{base}{changed}"
        else:
            text = str(int(match.group(4)) + 1)
        return code[:position] + text + code[start + match.end():]
    return None


def drop_term(code):
    if "=" not in code:
        return None
    operand = r"~?[A-Za-z_][\w.]*(\[[^\]]*\])*|\d+'[bdhBDH][0-9a-fA-F_]+"
    matches = [m for m in re.finditer(r"\s(\||&|\^|\+|-)\s(" + operand + r")(?=\s*[;)])", code)
               if not in_replication(code, m.start())]
    if not matches:
        return None
    match = matches[-1]
    return code[:match.start()] + code[match.end():]


def drop_invert(code):
    match = re.search(r"~(?=[A-Za-z_(])", code)
    if not match:
        return None
    return code[:match.start()] + code[match.end():]


CONTROL_OPERATORS = ["invert_condition", "swap_equality", "swap_logic", "stuck_reset",
                     "off_by_one"]
DATA_OPERATORS = ["drop_term", "drop_invert", "off_by_one"]


def apply(operator, code, in_reset):
    if operator == "stuck_reset":
        return stuck_reset(code, in_reset)
    return globals()[operator](code)


# ----------------------------------------------------------------------------
# Candidate lines
# ----------------------------------------------------------------------------
def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index], text[index:])


def candidates(path):
    found = []
    in_reset = False
    with open(path) as handle:
        lines = handle.read().splitlines()
    for number, text in enumerate(lines, 1):
        code, _ = split_comment(text)
        if RESET_IF.search(code):
            in_reset = True
            continue
        if re.search(r"\bend\b.*\belse\b|^\s*else\b", code):
            in_reset = False
        if not code.strip() or SKIPPED_LINE.match(code) or GENERATE_IF.search(code):
            continue
        control = bool(CONDITION.search(code)) or (in_reset and "<=" in code)
        operators = CONTROL_OPERATORS if control else DATA_OPERATORS
        usable = [op for op in operators if apply(op, code, in_reset) not in (None, code)]
        if usable:
            found.append((number, text, "control" if control else "data", usable, in_reset))
    return found


# ----------------------------------------------------------------------------
# Seeded shuf
# ----------------------------------------------------------------------------
def random_source(seed, label):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for counter in range(4096):
        handle.write(hashlib.sha256(f"{seed}:{label}:{counter}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, seed, label):
    if not items:
        return []
    source = random_source(seed, label)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    finally:
        os.unlink(source)
    return result.stdout.splitlines()


# ----------------------------------------------------------------------------
# Catching test
# ----------------------------------------------------------------------------
def list_sources(flist):
    # RTL files of a file list and of the lists it names with -f
    with open(flist) as handle:
        words = handle.read().split()
    files = []
    for index, word in enumerate(words):
        if word == "-f" and index + 1 < len(words) and os.path.exists(words[index + 1]):
            files += [w for w in list_sources(words[index + 1]) if w not in files]
        elif word.startswith("rtl/") and word.endswith(".v") and word not in files:
            files.append(word)
    return files


def bench_tests():
    mapping = {}
    unit_dir = os.path.join("dv", "unit")
    for unit in sorted(os.listdir(unit_dir)) if os.path.isdir(unit_dir) else []:
        flist = os.path.join(unit_dir, unit, "tb.f")
        if not os.path.exists(flist):
            continue
        files = list_sources(flist)
        test_list = os.path.join(unit_dir, unit, "tests.list")
        test = "default"
        if os.path.exists(test_list):
            with open(test_list) as handle:
                names = [l.split()[0] for l in handle if l.split() and not l.startswith("#")]
            test = names[0] if names else test
        for path in files:
            if path not in mapping or len(files) < mapping[path][0]:
                mapping[path] = (len(files), f"{unit}/{test}")
    return {path: test for path, (_, test) in mapping.items()}


def top_test():
    with open(os.path.join("dv", "tests", "tests.list")) as handle:
        for line in handle:
            fields = line.split("#", 1)[0].split()
            if fields:
                return f"top/{fields[0]}"
    raise SystemExit("dv/tests/tests.list lists no test")


def changed_lines(path, revision):
    # new-side line numbers of the hunks of git diff against the revision; a
    # file that the revision does not hold comes out as one added hunk
    result = subprocess.run(["git", "diff", "--unified=0", "--no-color", revision, "--", path],
                            capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"git diff {revision} -- {path}: {result.stderr.strip()}")
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def unit_files():
    with open("rtl/sm_top.f") as handle:
        words = handle.read().split()
    return [w for w in words if w.endswith(".v") and w not in EXCLUDED]


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def read_table(path):
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True, help="rows to add, half control")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--files", nargs="*", help="RTL files, all units when absent")
    parser.add_argument("--since", help="draw only from lines added or changed since this git revision")
    parser.add_argument("--test", help="catching test of every drawn row, bench/test, in place of "
                        "the first test of the smallest unit bench that holds the file")
    args = parser.parse_args()

    rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows}
    tests = bench_tests()

    pools = {"control": {}, "data": {}}
    details = {}
    for path in args.files or unit_files():
        fresh = changed_lines(path, args.since) if args.since else None
        for number, text, kind, usable, in_reset in candidates(path):
            if (path, str(number)) in taken or (fresh is not None and number not in fresh):
                continue
            key = f"{path}:{number}"
            pools[kind].setdefault(path, []).append(key)
            details[key] = (path, number, text, kind, usable, in_reset)

    # Spread each class over the files: shuffle the files and the lines of
    # each file, then take one line a file in turn
    picked = []
    control_count = (args.count + 1) // 2
    for kind, count in (("control", control_count), ("data", args.count - control_count)):
        files = shuf(sorted(pools[kind]), len(pools[kind]), args.seed, kind)
        queues = [shuf(pools[kind][f], len(pools[kind][f]), args.seed, f"{kind}:{f}")
                  for f in files]
        chosen = []
        while len(chosen) < count and any(queues):
            for queue in queues:
                if queue and len(chosen) < count:
                    chosen.append(queue.pop(0))
        picked.extend(chosen)

    next_id = max([int(r["id"][1:]) for r in rows] or [0]) + 1
    added = []
    for key in picked:
        path, number, text, kind, usable, in_reset = details[key]
        operator = shuf(usable, 1, args.seed, key)[0]
        code, comment = split_comment(text)
        new = (apply(operator, code, in_reset) + comment).strip()
        added.append({"id": f"M{next_id:03d}", "file": path, "line": str(number),
                      "class": kind, "operator": operator, "old": text.strip(),
                      "new": new, "test": args.test or tests.get(path) or top_test(),
                      "seed": str(args.seed)})
        next_id += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a") as out:
        if not exists:
            out.write(HEADER)
            out.write("\t".join(COLUMNS) + "\n")
        for row in added:
            out.write("\t".join(row[c] for c in COLUMNS) + "\n")
    print(f"added {len(added)} rows ({sum(r['class'] == 'control' for r in added)} control) "
          f"to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
