#!/usr/bin/env python3
# ============================================================================
# compare.py : coverage of a run set without chosen runs
# ============================================================================
import argparse
import glob
import os
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import report  # noqa: E402
import jobs  # noqa: E402
import regress  # noqa: E402


class Plan:
    def __init__(self, args):
        self.modules = report.rtl_modules(args.rtl)
        self.rtl_files = set(self.modules.values())
        self.properties = set(report.plan_properties(
            sorted(glob.glob(os.path.join(args.checkers, "*.sv")))))
        self.excluded = set()
        for _, (where, comment, _) in report.read_table(args.exclusions, 2, "exclusion list"):
            path, line = where.rsplit(":", 1)
            self.excluded.add((path, int(line), comment))


# ----------------------------------------------------------------------------
# Items of one database
# ----------------------------------------------------------------------------
def items(points, plan):
    # Every item that report.py counts, and whether this database reached it
    found = {}

    def mark(item, count):
        found[item] = found.get(item, False) or count > 0

    for point in points:
        if point.kind in ("line", "branch") and point.module in plan.modules:
            if point.file not in plan.rtl_files:
                continue
            if (point.file, point.line, point.comment) in plan.excluded:
                continue
            for line in point.lines:
                mark(("line", point.file, line), point.count)
            if point.kind == "branch" or point.comment in report.BRANCH_LINE_COMMENTS:
                mark(("branch",) + point.key, point.count)
        elif point.kind == "covergroup":
            name = point.hier
            if name.startswith(report.ANON_GROUP):
                name = name[len(report.ANON_GROUP):]
            mark(("cover", name), point.count)
        elif point.kind == "user" and (point.file, point.comment) in plan.properties:
            mark(("cover", point.file, point.comment), point.count)
    return found


def read_runs(folders, plan):
    runs = {}
    for folder in folders:
        for path in sorted(glob.glob(os.path.join(folder, "*", "cache", "coverage", "*.dat"))):
            bench = path.split(os.sep)[-4]
            test, seed = os.path.basename(path)[:-len(".dat")].rsplit(".", 1)
            # A bench without RTL, such as the reference model's, leaves an
            # empty database
            with open(path, errors="replace") as handle:
                empty = not any(report.POINT.match(line) for line in handle)
            points = [] if empty else report.read_data([path])
            runs[(f"{bench}/{test}", int(seed))] = items(points, plan)
    if not runs:
        raise SystemExit("compare: no coverage database found")
    return runs


def read_costs(folders, table):
    # CPU seconds of these runs where their results are written, and of the
    # cost table otherwise
    costs = {}
    if table:
        for (bench, test, seed), seconds in jobs.Costs(table, "verilator").seconds.items():
            costs[(f"{bench}/{test}", seed)] = seconds
    for folder in folders:
        path = os.path.join(folder, "results.tsv")
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                if len(fields) >= 6:
                    costs[(fields[0], int(fields[1]))] = float(fields[5])
    return costs


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def merge(runs, keep):
    reached = {}
    for key in keep:
        for item, hit in runs[key].items():
            reached[item] = reached.get(item, False) or hit
    return reached


def figures(reached):
    files = {}
    for item, hit in reached.items():
        if item[0] == "cover":
            continue
        row = files.setdefault(item[1], [0, 0, 0, 0])
        column = 0 if item[0] == "line" else 2
        row[column] += int(hit)
        row[column + 1] += 1
    return files


def print_table(full, reduced):
    print(f"{'RTL file':34s} {'all runs':>15s} {'':15s}   {'without':>15s} {'':15s}")
    same = True
    totals = [[0] * 4, [0] * 4]
    for name in sorted(full):
        left = full[name]
        right = reduced.get(name, [0, 0, 0, 0])
        totals = [[a + b for a, b in zip(totals[0], left)], [a + b for a, b in zip(totals[1], right)]]
        mark = "" if left == right else "   differs"
        same = same and not mark
        print(f"{name:34s} {left[0]:6d}/{left[1]:<6d} {left[2]:6d}/{left[3]:<6d}     "
              f"{right[0]:6d}/{right[1]:<6d} {right[2]:6d}/{right[3]:<6d}{mark}")
    left, right = totals
    print(f"{'total':34s} {left[0]:6d}/{left[1]:<6d} {left[2]:6d}/{left[3]:<6d}     "
          f"{right[0]:6d}/{right[1]:<6d} {right[2]:6d}/{right[3]:<6d}")
    return same


# ----------------------------------------------------------------------------
# Choice of runs to leave out
# ----------------------------------------------------------------------------
def candidates(runs, listed, costs, least, one_test):
    # Further runs of a test only, so that every test keeps the first of
    # its runs here. The runs of a bench in one_test are seeds of its one
    # test.
    def test(ident):
        bench = ident.split("/", 1)[0]
        return bench if bench in one_test else ident

    first = {}
    for ident, seed in runs:
        first[test(ident)] = min(seed, first.get(test(ident), seed))
    chosen = [key for key in runs
              if key in listed and key[1] != first[test(key[0])] and costs.get(key, 0.0) >= least]
    return sorted(chosen, key=lambda key: costs.get(key, 0.0), reverse=True)


def choose(runs, order):
    # A run goes when every item it reaches is reached by another run that
    # stays, taken longest first
    hits = {}
    for found in runs.values():
        for item, hit in found.items():
            if hit:
                hits[item] = hits.get(item, 0) + 1
    gone = []
    for key in order:
        reached = [item for item, hit in runs[key].items() if hit]
        if all(hits[item] > 1 for item in reached):
            for item in reached:
                hits[item] -= 1
            gone.append(key)
    single = sorted(item for item, count in hits.items() if count == 1)
    return gone, single


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("runs", nargs="+", help="build folders of coverage runs")
    parser.add_argument("--leave-out", help="list of runs to leave out, as make coverage reads it")
    parser.add_argument("--choose", type=float, metavar="SECONDS",
                        help="choose further runs of at least this many CPU seconds to leave out")
    parser.add_argument("--one-test", action="append", default=[], metavar="BENCH",
                        help="bench whose runs are seeds of one test under several names")
    parser.add_argument("--costs", default="dv/run_costs.tsv",
                        help="cost table for runs whose results are not written")
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--checkers", default="dv/checkers")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.list")
    args = parser.parse_args()

    plan = Plan(args)
    runs = read_runs(args.runs, plan)
    costs = read_costs(args.runs, args.costs)
    print(f"compare: {len(runs)} databases read")

    gone = []
    if args.leave_out:
        listed = regress.read_left_out(args.leave_out)
        gone += [key for key in listed if key in runs]
    if args.choose is not None:
        listed = {(r.ident, r.seed) for b in regress.find_benches(".") for r in b.tests}
        order = candidates({k: v for k, v in runs.items() if k not in gone}, listed, costs,
                           args.choose, set(args.one_test))
        chosen, single = choose({k: v for k, v in runs.items() if k not in gone}, order)
        gone += chosen
        for key in chosen:
            print(f"CHOSEN {key[0]} {key[1]} {costs.get(key, 0.0):.1f} s")
        print(f"compare: {len(chosen)} runs chosen, {sum(costs.get(k, 0.0) for k in chosen):.1f} s "
              f"of CPU time; {len(single)} items then rest on one run")

    full = merge(runs, runs)
    reduced = merge(runs, [key for key in runs if key not in gone])
    same = print_table(figures(full), figures(reduced))

    holes_full = sorted(item for item, hit in full.items() if not hit)
    holes_reduced = sorted(item for item, hit in reduced.items() if not hit)
    for item in holes_full:
        print(f"HOLE   {' '.join(str(part) for part in item)}")
    lost = [item for item in holes_reduced if item not in holes_full]
    for item in lost:
        print(f"LOST   {' '.join(str(part) for part in item)}")
    cover = [item for item in full if item[0] == "cover"]
    hit_full = sum(full[item] for item in cover)
    hit_reduced = sum(reduced.get(item, False) for item in cover)
    print(f"compare: {len(runs) - len(gone)} of {len(runs)} runs kept; cover points "
          f"{hit_full}/{len(cover)} with all, {hit_reduced}/{len(cover)} without; "
          f"holes {len(holes_full)} with all, {len(holes_reduced)} without")
    same = same and not lost and hit_full == hit_reduced
    print("compare: the same" if same else "compare: DIFFERENT")
    return 0 if same else 1


if __name__ == "__main__":
    sys.exit(main())
