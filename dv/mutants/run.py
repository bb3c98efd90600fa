#!/usr/bin/env python3
# ============================================================================
# run.py : plant each listed fault in a copy of rtl/ and run its test
# ============================================================================
import argparse
import concurrent.futures
import os
import shlex
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
import jobs  # noqa: E402

COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test", "seed"]
MAX_WAIVED = 2
STOP_AT_FAIL = "+STOP_AT_FAIL"


def read_table(path):
    rows = []
    if not os.path.exists(path):
        raise SystemExit(f"{path} is missing")
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}:{number}: expected {len(COLUMNS)} columns")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_reasons(path):
    reasons = {}
    if not os.path.exists(path):
        return reasons
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                raise SystemExit(f"{path}:{number}: a row needs a reason")
            reasons[fields[0]] = fields[1]
    return reasons


def read_waivers(path):
    waived = read_reasons(path)
    if len(waived) > MAX_WAIVED:
        raise SystemExit(f"{path}: at most {MAX_WAIVED} survivors may be waived")
    return waived


# ----------------------------------------------------------------------------
# Copy and plant
# ----------------------------------------------------------------------------
def make_copy(folder, source):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    shutil.copytree(os.path.join(source, "rtl"), os.path.join(folder, "rtl"))
    os.symlink(os.path.join(source, "dv"), os.path.join(folder, "dv"))


def remove_products(folder, copy):
    # Remove what a finished run built and keep its logs and results. A copy
    # also loses its rtl/ and the link to dv/, never the source behind it.
    problems = []

    def note(function, path, info):
        problems.append(f"{path}: {info[1]}")

    targets = []
    if copy:
        targets.append(os.path.join(folder, "rtl"))
        link = os.path.join(folder, "dv")
        if os.path.islink(link):
            try:
                os.unlink(link)
            except OSError as error:
                problems.append(f"{link}: {error}")
    test = os.path.join(folder, "test") if copy else folder
    if os.path.isdir(test):
        for bench in sorted(os.listdir(test)):
            targets.append(os.path.join(test, bench, "cache"))
    for path in targets:
        if os.path.isdir(path) and not os.path.islink(path):
            shutil.rmtree(path, onerror=note)
    return "; ".join(problems)


def plant(row, folder):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "line gone: file missing"
    with open(path) as handle:
        lines = handle.read().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        # The line may have moved since the draw; its text decides
        places = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return "line gone"
        index = places[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def regress(args, root, build, tests, jobs_at_once=1, plusargs=()):
    # With more than one job the regression takes its further slots from
    # make itself, and with one it runs in the slot held for it here
    results = os.path.join(build, "results.tsv")
    command = shlex.split(args.regress) + ["--root", root, "--build", build,
                                           "--results", results,
                                           "--jobs", str(jobs_at_once),
                                           "--timeout", str(args.timeout),
                                           "--drop-caches"]
    for plusarg in plusargs:
        command += ["--plusarg", plusarg]
    for test in tests:
        command += ["--select", test]
    os.makedirs(build, exist_ok=True)
    with open(os.path.join(build, "regress.log"), "w") as log:
        subprocess.run(command, stdout=log, stderr=subprocess.STDOUT,
                       stdin=subprocess.DEVNULL,
                       env=jobs.child_env(keep_jobserver=jobs_at_once > 1),
                       pass_fds=jobs.jobserver_fds() if jobs_at_once > 1 else ())
    statuses = {}
    if os.path.exists(results):
        with open(results) as handle:
            for line in handle:
                fields = line.rstrip("\n").split("\t")
                statuses.setdefault(fields[0], []).append(fields[2])
    return statuses


def mutant(group, args, source, slots):
    row = group[0]
    folder = os.path.join(args.build, row["id"])
    held = slots.acquire(1)
    try:
        status, detail = plant_and_run(group, args, source, folder)
    except OSError as error:
        status, detail = "error", f"copy or run failed: {error}"
    finally:
        slots.release(held)

    # The verdict is read before the products go, and a removal that fails
    # only adds to the detail
    problem = remove_products(folder, copy=True)
    if problem:
        detail = "; ".join(filter(None, [detail, f"build products not removed: {problem}"]))
    return row, status, detail


def plant_and_run(group, args, source, folder):
    # Rows that share an id form one fault, planted together.
    row = group[0]
    make_copy(folder, source)
    for part in group:
        problem = plant(part, folder)
        if problem:
            return "error", f"{part['file']}:{part['line']} {problem}"
    # One failure decides a mutant, so a bench that honours STOP_AT_FAIL
    # ends the run there
    statuses = regress(args, folder, os.path.join(folder, "test"), [row["test"]],
                       plusargs=[STOP_AT_FAIL]).get(row["test"])
    if not statuses:
        return "error", "no result"
    if "build" in statuses:
        return "error", "does not build"
    if "timeout" in statuses:
        return "error", "wall-clock time-out"
    if "fail" in statuses or "known" in statuses:
        return "killed", ""
    return "survived", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--waivers", default="dv/mutants/waivers.list")
    parser.add_argument("--equivalent", default="dv/mutants/equivalent.list",
                        help="rows proved equivalent by make mutants-equiv")
    parser.add_argument("--build", required=True)
    parser.add_argument("--regress", required=True, help="regression command")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--only", action="append", default=[], help="mutant id")
    parser.add_argument("--list", help="file of mutant ids to run, one a line")
    parser.add_argument("--costs", help="table of expected seconds per run, longest mutants first")
    args = parser.parse_args()
    jobs.exit_on_signals()
    if args.list:
        with open(args.list) as handle:
            args.only += [line.split()[0] for line in handle
                          if line.strip() and not line.startswith("#")]
    args.build = os.path.abspath(args.build)
    source = os.path.abspath(".")

    rows = read_table(args.table)
    waived = read_waivers(args.waivers)
    equivalent = read_reasons(args.equivalent)
    if args.only:
        unknown = sorted(set(args.only) - {r["id"] for r in rows})
        if unknown:
            raise SystemExit(f"not in {args.table}: {' '.join(unknown)}")
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("no mutant to run")
        print("0 killed, 0 survived")
        return 1

    # Every catching test must pass on the clean design first
    tests = sorted({r["test"] for r in rows})
    clean_build = os.path.join(args.build, "clean")
    try:
        clean = regress(args, source, clean_build, tests, args.jobs)
    except OSError as error:
        print(f"ERROR  clean run failed: {error}")
        clean = {}
    broken = {t for t in tests if not clean.get(t) or set(clean[t]) != {"pass"}}
    for test in sorted(broken):
        print(f"ERROR  {test} does not pass on the clean design")
    problem = remove_products(clean_build, copy=False)
    if problem:
        print(f"NOTE   build products of the clean run not removed: {problem}")

    groups = {}
    for r in rows:
        groups.setdefault(r["id"], []).append(r)
    runnable = [g for g in groups.values() if g[0]["test"] not in broken]

    # The longest mutants start first: each builds its test's bench and runs
    # every seed of the test
    try:
        costs = jobs.Costs(args.costs, "simulator")
    except (OSError, ValueError) as error:
        raise SystemExit(f"{args.costs}: {error}")

    def cost(group):
        bench, test = group[0]["test"].split("/", 1)
        return costs.build(bench) + costs.test(bench, test)

    runnable.sort(key=cost, reverse=True)
    slots = jobs.Slots(args.jobs)
    print(f"NOTE   mutants in {slots.source}" + (f"; {costs.note}" if costs.note else ""))
    outcomes = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.capacity) as pool:
        for row, status, detail in pool.map(lambda g: mutant(g, args, source, slots), runnable):
            if status == "survived" and row["id"] in equivalent:
                status, detail = "equivalent", "proof in dv/mutants/equiv"
            elif status == "survived" and row["id"] in waived:
                status, detail = "waived", waived[row["id"]]
            outcomes.append((row, status, detail))
            label = f"{row['id']} {row['file']}:{row['line']} {row['operator']}"
            print(f"{status.upper():11s}{label:50s} {row['test']}  {detail}")

    killed = sum(s == "killed" for _, s, _ in outcomes)
    survived = sum(s == "survived" for _, s, _ in outcomes)
    proved = sum(s == "equivalent" for _, s, _ in outcomes)
    excused = sum(s == "waived" for _, s, _ in outcomes)
    other = len(groups) - killed - survived - proved - excused
    print(f"{killed} killed, {survived} survived, {proved} equivalent, {excused} waived, "
          f"{other} not run or in error")
    return 0 if survived == 0 and other == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
