#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover point figures
# ============================================================================
import argparse
import glob
import os
import re
import sys

HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
MODULE = re.compile(r"^\s*module\s+(\w+)", re.MULTILINE)
COVERGROUP = re.compile(r"^\s*covergroup\s+(\w+)", re.MULTILINE)
COVER_PROPERTY = re.compile(r"(?:(\w+)\s*:\s*)?cover\s+property\b")
ANON_GROUP = "__vlAnonCG_"

# Verilator marks the arms of a case as line points, so they are counted as
# branches here too, beside the if, else and conditional operator points.
BRANCH_LINE_COMMENTS = {"case"}


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = fields.get("n", "")
        self.kind = fields["t"]
        self.page = fields.get("page", "")
        self.comment = fields.get("o", "")
        self.bin = fields.get("bin", "")
        self.hier = fields.get("h", "")
        self.lines = expand(fields.get("S", ""), self.line)
        self.count = count

    @property
    def module(self):
        # Parameterized copies of a module carry a suffix after "__"
        name = self.page.split("/", 1)[1] if "/" in self.page else ""
        return name.split("__", 1)[0]

    @property
    def key(self):
        return (self.file, self.line, self.column, self.kind, self.comment)


class Fatal(Exception):
    pass


def expand(ranges, line):
    if not ranges:
        return [line]
    lines = []
    for part in ranges.split(","):
        if "-" in part:
            low, high = part.split("-", 1)
            lines.extend(range(int(low), int(high) + 1))
        else:
            lines.append(int(part))
    return lines


# ----------------------------------------------------------------------------
# Inputs
# ----------------------------------------------------------------------------
def read_data(paths):
    points = {}
    for path in paths:
        if not os.path.isfile(path):
            raise Fatal(f"{path}: coverage database missing")
        with open(path, errors="replace") as handle:
            text = handle.read().splitlines()
        if not text or text[0].strip() != HEADER:
            raise Fatal(f"{path}:1: not a coverage database (no '{HEADER}' line)")
        for number, line in enumerate(text[1:], 2):
            if not line.strip() or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise Fatal(f"{path}:{number}: line not understood: {line[:80]}")
            try:
                fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
                point = Point(fields, int(match.group(2)))
            except (KeyError, ValueError) as error:
                raise Fatal(f"{path}:{number}: point not understood ({error}): {line[:80]}")
            ident = (point.key, point.hier, point.bin)
            if ident in points:
                points[ident].count += point.count
            else:
                points[ident] = point
    if not points:
        raise Fatal("the coverage databases hold no point")
    return list(points.values())


def check_runs(results, runs_dir):
    """Every passing run must have left its own database."""
    if not os.path.isfile(results):
        raise Fatal(f"{results}: results of the runs missing")
    missing = []
    passed = 0
    with open(results) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.rstrip("\n").split("\t")
            if len(fields) < 3 or "/" not in fields[0]:
                raise Fatal(f"{results}:{number}: line not understood: {line.strip()[:80]}")
            if fields[2] != "pass":
                continue
            passed += 1
            bench, test = fields[0].split("/", 1)
            path = os.path.join(runs_dir, bench, "cache", "coverage", f"{test}.{fields[1]}.dat")
            if not os.path.isfile(path):
                missing.append(path)
    if missing:
        raise Fatal(f"{len(missing)} passing run(s) left no database, first {missing[0]}")
    if not passed:
        raise Fatal(f"{results}: no run passed")
    return passed


def rtl_modules(rtl_dir):
    modules = {}
    files = sorted(glob.glob(os.path.join(rtl_dir, "*.v")))
    if not files:
        raise Fatal(f"{rtl_dir}: no RTL file")
    for path in files:
        with open(path) as handle:
            for name in MODULE.findall(handle.read()):
                modules[name] = path
    return modules


def plan_groups(paths):
    groups = []
    for path in paths:
        with open(path) as handle:
            groups.extend(COVERGROUP.findall(handle.read()))
    if not groups:
        raise Fatal("the test plan names no covergroup")
    return groups


def plan_properties(paths):
    properties = []
    for path in paths:
        with open(path) as handle:
            text = handle.read()
        for match in COVER_PROPERTY.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            if not match.group(1):
                raise Fatal(f"{path}:{line}: cover property without a label")
            properties.append((path, match.group(1)))
    return properties


def read_table(path, width, what):
    rows = []
    if not os.path.exists(path):
        raise Fatal(f"{path}: {what} missing")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, width)
            if len(fields) <= width:
                raise Fatal(f"{path}:{number}: expected {width} fields and a reason")
            rows.append((number, fields))
    return rows


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
class FileFigures:
    def __init__(self, path):
        self.path = path
        self.lines = {}
        self.branches = {}
        self.excluded = set()

    def add(self, point):
        for line in point.lines:
            self.lines[line] = self.lines.get(line, 0) + point.count
        if point.kind == "branch" or point.comment in BRANCH_LINE_COMMENTS:
            key = point.key
            self.branches[key] = self.branches.get(key, 0) + point.count


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_figures(points, modules, exclusions, exclusions_path, errors):
    rtl_files = set(modules.values())
    code = [p for p in points if p.kind in ("line", "branch") and p.module in modules]
    for point in points:
        if point.kind in ("line", "branch") and point.file in rtl_files \
                and point.module not in modules:
            raise Fatal(f"point at {point.file}:{point.line} belongs to no RTL module "
                        f"(page {point.page})")

    # Functions of the include files compute geometry constants, at
    # elaboration or once at the start of a run, so they are only reported
    rtl_points = [p for p in code if p.file in rtl_files]
    included = [p for p in code if p.file not in rtl_files]
    if included:
        reached = sum(1 for p in included if p.count)
        print(f"coverage: {len(included)} points of RTL modules in include files, "
              f"{reached} reached, not counted")
    if not rtl_points:
        raise Fatal("no line or branch point of an RTL module in the databases")

    # Exclusions name a point by file, line and Verilator comment
    excluded = {}
    for number, (where, comment, reason) in exclusions:
        if ":" not in where or not where.rsplit(":", 1)[1].isdigit():
            raise Fatal(f"{exclusions_path}:{number}: expected FILE:LINE, got '{where}'")
        path, line = where.rsplit(":", 1)
        matched = [p for p in rtl_points
                   if p.file == path and p.line == int(line) and p.comment == comment]
        if not matched:
            errors.append(f"{exclusions_path}:{number}: no {comment} point at {where}")
            continue
        reached = sum(p.count for p in matched)
        if reached:
            errors.append(f"{exclusions_path}:{number}: excluded point {where} {comment} "
                          f"was reached {reached} times")
            continue
        for p in matched:
            excluded[p.key] = reason

    # A line that only excluded points hold is left out of the count
    files = {}
    for point in rtl_points:
        figures = files.setdefault(point.file, FileFigures(point.file))
        if point.key in excluded:
            figures.excluded.add(point.key)
        else:
            figures.add(point)
    return files


def cover_points(points, groups, properties, errors):
    rows = []

    bins = {}
    for point in points:
        if point.kind != "covergroup":
            continue
        name = point.hier
        if name.startswith(ANON_GROUP):
            name = name[len(ANON_GROUP):]
        bins[name] = bins.get(name, 0) + point.count
    for group in groups:
        members = sorted(n for n in bins if n.split(".", 1)[0] == group)
        if not members:
            errors.append(f"covergroup {group} has no bin in the databases")
        rows.extend((n, bins[n]) for n in members)

    hits = {}
    for point in points:
        if point.kind == "user":
            ident = (point.file, point.comment)
            hits[ident] = hits.get(ident, 0) + point.count
    for path, label in properties:
        if (path, label) not in hits:
            errors.append(f"cover property {label} of {path} is not in the databases")
            continue
        checker = os.path.splitext(os.path.basename(path))[0]
        rows.append((f"{checker}.{label}", hits[(path, label)]))
    return rows


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def source_line(path, number, cache):
    if path not in cache:
        try:
            with open(path, errors="replace") as handle:
                cache[path] = handle.read().splitlines()
        except OSError:
            cache[path] = []
    text = cache[path]
    return text[number - 1].strip() if 0 < number <= len(text) else ""


def write_holes(path, files):
    cache = {}
    with open(path, "w") as out:
        for name in sorted(files):
            figures = files[name]
            lines = sorted(n for n, c in figures.lines.items() if c == 0)
            branches = sorted((k for k, c in figures.branches.items() if c == 0),
                              key=lambda k: (k[1], k[2]))
            if not lines and not branches:
                continue
            out.write(f"== {name}\n")
            for number in lines:
                out.write(f"line   {number:5d}  {source_line(name, number, cache)}\n")
            for key in branches:
                out.write(f"branch {key[1]:5d}  {key[4]:9s}  {source_line(name, key[1], cache)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", nargs="+", help="coverage databases")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--covergroups", action="append", default=[])
    parser.add_argument("--checkers", default="dv/checkers")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    parser.add_argument("--known", default="dv/coverage/known_misses.list")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--holes", help="file for the list of uncovered lines and branches")
    parser.add_argument("--results", help="results of the runs, each passing run checked "
                        "for its database under --runs")
    parser.add_argument("--runs", help="build folder of the runs")
    args = parser.parse_args()

    try:
        failures = report(args)
    except (Fatal, OSError) as error:
        print(f"FAIL   coverage: {error}")
        print("coverage: FAILED, the report could not be made")
        return 1
    if failures:
        print(f"coverage: FAILED, {failures} error(s) or miss(es) not in {args.known}")
        return 1
    print("coverage: PASSED")
    return 0


def report(args):
    if args.results:
        passed = check_runs(args.results, args.runs)
        print(f"coverage: {passed} passing runs, each with its database")
    points = read_data(args.data)
    modules = rtl_modules(args.rtl)
    groups = plan_groups(args.covergroups or ["dv/tb/sm_tb_cov.sv"])
    properties = plan_properties(sorted(glob.glob(os.path.join(args.checkers, "*.sv"))))
    exclusions = read_table(args.exclusions, 2, "exclusion list")
    known = {}
    for number, (what, figure, reason) in read_table(args.known, 2, "list of known misses"):
        try:
            known[what] = (float(figure), reason)
        except ValueError:
            raise Fatal(f"{args.known}:{number}: '{figure}' is not a figure")

    errors = []
    files = code_figures(points, modules, exclusions, args.exclusions, errors)
    rows = cover_points(points, groups, properties, errors)
    if args.holes:
        write_holes(args.holes, files)

    # Per-file table and totals
    figures = []
    print(f"{'RTL file':34s} {'lines':13s} {'%':>6s}   {'branches':13s} {'%':>6s}   {'excluded':>8s}")
    total = [0, 0, 0, 0, 0]
    for name in sorted(files):
        item = files[name]
        line_hit = sum(1 for c in item.lines.values() if c)
        branch_hit = sum(1 for c in item.branches.values() if c)
        counts = [line_hit, len(item.lines), branch_hit, len(item.branches), len(item.excluded)]
        total = [a + b for a, b in zip(total, counts)]
        line_pct = percent(line_hit, len(item.lines))
        branch_pct = percent(branch_hit, len(item.branches))
        print(f"{name:34s} {line_hit:6d}/{len(item.lines):<6d} {line_pct:6.1f}   "
              f"{branch_hit:6d}/{len(item.branches):<6d} {branch_pct:6.1f}   {len(item.excluded):8d}")
        figures.append((f"line:{name}", line_pct))
        figures.append((f"branch:{name}", branch_pct))
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':34s} {total[0]:6d}/{total[1]:<6d} {line_total:6.1f}   "
          f"{total[2]:6d}/{total[3]:<6d} {branch_total:6.1f}   {total[4]:8d}")
    figures.append(("line:total", line_total))
    figures.append(("branch:total", branch_total))
    print(f"coverage: line {line_total:.1f} %, branch {branch_total:.1f} % "
          f"of the RTL ({len(files)} files)")

    # Cover points of the test plan
    print()
    print(f"{'cover point':60s} {'hits':>10s}")
    for name, hits in rows:
        print(f"{name:60s} {hits:10d}{'' if hits else '   unhit'}")
    hit = sum(1 for _, h in rows if h)
    print(f"coverage: {hit} of {len(rows)} cover points hit")

    # Misses against the goal
    print()
    for error in errors:
        print(f"FAIL   {error}")
    failures = len(errors)
    used = set()
    for what, value in figures:
        if value >= args.goal:
            continue
        failures += judge(what, value, f"{value:.1f} %", known, used)
    for name, hits in rows:
        if not hits:
            failures += judge(f"cover:{name}", 0.0, "unhit", known, used)
    for what in sorted(set(known) - used):
        print(f"NOTE   {what:50s} listed as a miss but meets the goal now")
    return failures


def judge(what, value, shown, known, used):
    if what not in known:
        print(f"MISS   {what:50s} {shown}")
        return 1
    used.add(what)
    floor, reason = known[what]
    if value + 0.05 < floor:
        print(f"MISS   {what:50s} {shown}, below the listed {floor:.1f}")
        return 1
    print(f"KNOWN  {what:50s} {shown}; {reason}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
