#!/usr/bin/env python3
# ============================================================================
# regress.py : build and run every self-checking testbench
# ============================================================================
import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

# A run passes when the simulator exits 0, no line reports a failure, and one
# line reports this run's own pass: "TEST <name> PASSED" or "PASS <name>" for
# a named test, or a bench's closing "N passed, 0 failed" with N above zero.
NAMED_PASS = [re.compile(r"^\s*TEST\s+(\S+)\s+PASSED\b"),
              re.compile(r"^\s*PASS\s+(\S+)\s*$")]
CLOSING = re.compile(r"^\s*(\d+) passed, (\d+) failed\s*$")
FAIL_LINES = [re.compile(r"^\s*TEST\s+.*FAILED\b"),
              re.compile(r"^\s*FAIL\b")]

TOP_BENCH = "top"
TAIL_LINES = 15


class Bench:
    def __init__(self, name, flist, test_list, named):
        self.name = name
        self.flist = flist
        self.test_list = test_list
        self.named = named
        self.tests = []
        self.error = None
        self.built = False
        self.seconds = 0.0


class Run:
    def __init__(self, bench, name, seed, plusargs):
        self.bench = bench
        self.name = name
        self.seed = seed
        self.plusargs = plusargs
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.log = None

    @property
    def ident(self):
        return f"{self.bench.name}/{self.name}"


# ----------------------------------------------------------------------------
# Test lists
# ----------------------------------------------------------------------------
def read_list(path):
    entries = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.split("#", 1)[0].strip()
            if not text:
                continue
            fields = text.split()
            if len(fields) < 2 or not fields[1].isdigit():
                raise ValueError(f"{path}:{number}: expected 'name seed [plusargs]'")
            extra = fields[2:]
            for word in extra:
                if not word.startswith("+"):
                    raise ValueError(f"{path}:{number}: '{word}' is not a plusarg")
            entries.append((fields[0], int(fields[1]), extra))
    if not entries:
        raise ValueError(f"{path}: lists no test")
    return entries


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 1)
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: a known issue needs a reason")
            known[fields[0]] = fields[1]
    return known


def find_benches(root):
    benches = []

    for group in ("unit", "system"):
        group_dir = os.path.join("dv", group)
        if not os.path.isdir(os.path.join(root, group_dir)):
            continue
        for name in sorted(os.listdir(os.path.join(root, group_dir))):
            folder = os.path.join(group_dir, name)
            if not os.path.isdir(os.path.join(root, folder)):
                continue
            test_list = os.path.join(folder, "tests.list")
            named = os.path.exists(os.path.join(root, test_list))
            benches.append(Bench(name, os.path.join(folder, "tb.f"),
                                 test_list if named else None, named))

    benches.append(Bench(TOP_BENCH, os.path.join("dv", "tb", "tb.f"),
                         os.path.join("dv", "tests", "tests.list"), True))

    for bench in benches:
        if not os.path.exists(os.path.join(root, bench.flist)):
            bench.error = f"missing {bench.flist}"
            bench.tests = [Run(bench, "build", 0, [])]
            continue
        if bench.test_list is None:
            bench.tests = [Run(bench, "default", 1, [])]
            continue
        if not os.path.exists(os.path.join(root, bench.test_list)):
            bench.error = f"missing {bench.test_list}"
            bench.tests = [Run(bench, "list", 0, [])]
            continue
        try:
            entries = read_list(os.path.join(root, bench.test_list))
        except (OSError, ValueError) as error:
            bench.error = str(error)
            bench.tests = [Run(bench, "list", 0, [])]
            continue
        bench.tests = [Run(bench, n, s, p) for n, s, p in entries]
    return benches


# ----------------------------------------------------------------------------
# Simulator calls
# ----------------------------------------------------------------------------
def call(command, root, log, timeout):
    start = time.monotonic()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=root, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def build(bench, args):
    folder = os.path.join(args.build, bench.name)
    log = os.path.join(folder, "build.log")
    command = shlex.split(args.compile) + [bench.flist, "tb", cache_dir(bench, args)]
    try:
        os.makedirs(folder, exist_ok=True)
        code, bench.seconds = call(command, args.root, log, args.build_timeout)
    except OSError as error:
        bench.error = f"build could not start: {error}"
        return bench
    if code is None:
        bench.error = f"build timed out, log {log}"
    elif code != 0:
        bench.error = f"build failed (exit {code}), log {log}"
    else:
        bench.built = True
    return bench


def cache_dir(bench, args):
    return os.path.abspath(os.path.join(args.build, bench.name, "cache"))


def drop_cache(bench, args):
    path = cache_dir(bench, args)
    if not os.path.lexists(path):
        return None
    try:
        shutil.rmtree(path)
    except OSError as error:
        return f"NOTE   cache of {bench.name} not removed: {error}"
    return None


def judge(run, code, log):
    with open(log, errors="replace") as handle:
        lines = handle.read().splitlines()
    if code is None:
        return "timeout", "wall-clock time-out"
    for line in lines:
        closing = CLOSING.match(line)
        if any(p.match(line) for p in FAIL_LINES) or (closing and int(closing.group(2))):
            return "fail", f"exit {code}, printed '{line.strip()}'"
    if code != 0:
        return "fail", f"exit {code}"
    own = False
    for line in lines:
        closing = CLOSING.match(line)
        if closing and int(closing.group(1)) > 0:
            own = True
        for pattern in NAMED_PASS:
            match = pattern.match(line)
            if match and run.bench.named and match.group(1) == run.name:
                own = True
    if not own:
        return "fail", "exit 0 without its own pass line"
    return "pass", ""


def simulate(run, args):
    folder = os.path.join(args.build, run.bench.name)
    run.log = os.path.join(folder, f"{run.name}.{run.seed}.log")
    plusargs = list(run.plusargs)
    if run.bench.named:
        plusargs.insert(0, f"+TEST={run.name}")
    command = shlex.split(args.run) + [run.bench.flist, "tb",
                                       cache_dir(run.bench, args),
                                       str(run.seed)] + plusargs
    # A full disk or a lost log is a failed run, never a crash of the
    # regression that would hide the results of the other runs
    try:
        code, run.seconds = call(command, args.root, run.log, args.timeout)
        run.status, run.detail = judge(run, code, run.log)
    except OSError as error:
        run.status, run.detail = "fail", f"could not run: {error}"
    return run


class CacheRelease:
    def __init__(self, args, runs):
        self.args = args
        self.pending = {}
        for run in runs:
            self.pending[run.bench.name] = self.pending.get(run.bench.name, 0) + 1
        self.lock = threading.Lock()
        self.notes = []

    def done(self, run):
        if not self.args.drop_caches:
            return
        with self.lock:
            self.pending[run.bench.name] -= 1
            last = self.pending[run.bench.name] == 0
        if last:
            self.drop(run.bench)

    def drop(self, bench):
        if not self.args.drop_caches:
            return
        note = drop_cache(bench, self.args)
        if note:
            with self.lock:
                self.notes.append(note)


def simulate_and_release(run, args, release):
    try:
        return simulate(run, args)
    finally:
        release.done(run)


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def tail(path):
    try:
        with open(path, errors="replace") as handle:
            lines = handle.read().splitlines()
    except OSError:
        return
    for line in lines[-TAIL_LINES:]:
        print(f"    | {line}")


def report(run, known):
    label = f"{run.ident} seed={run.seed}" if run.seed else run.ident
    reason = known.get(run.ident)
    if run.status == "pass":
        note = "  (listed as a known issue)" if reason else ""
        print(f"PASS   {label:44s} {run.seconds:7.1f} s{note}")
        return
    if reason and run.status in ("fail", "timeout"):
        run.status = "known"
        print(f"KNOWN  {label:44s} {run.detail}; known issue: {reason}")
        return
    print(f"FAIL   {label:44s} {run.detail}")
    if run.log:
        print(f"    log {run.log}")
        tail(run.log)


def close(args, passed, names):
    where = os.path.relpath(args.build)
    for name in names:
        print(f"NOT PASSED  {where}  {name}")
    print(f"{passed} passed, {len(names)} failed")
    return 1 if names else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--compile", required=True, help="command that builds a bench")
    parser.add_argument("--run", required=True, help="command that runs one test")
    parser.add_argument("--root", default=".", help="repository or copy to test")
    parser.add_argument("--build", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per run")
    parser.add_argument("--build-jobs", type=int, help="benches built at once, --jobs when absent")
    parser.add_argument("--build-timeout", type=float, help="seconds per build, --timeout when absent")
    parser.add_argument("--known", action="append", default=["dv/tests/known_issues.list"],
                        help="further known-issues list, read beside the default one")
    parser.add_argument("--select", action="append", default=[],
                        help="bench/test to run, all when absent")
    parser.add_argument("--bench", action="append", default=[],
                        help="bench whose tests are run, all when absent")
    parser.add_argument("--build-only", action="store_true", help="build the benches, run nothing")
    parser.add_argument("--results", help="tab-separated results file")
    parser.add_argument("--drop-caches", action="store_true",
                        help="remove each bench's build cache once its last test has run")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    args.build = os.path.abspath(args.build)
    if args.build_jobs is None:
        args.build_jobs = args.jobs
    if args.build_timeout is None:
        args.build_timeout = args.timeout

    known = {}
    for path in args.known:
        try:
            known.update(read_known(os.path.join(args.root, path)))
        except ValueError as error:
            print(f"FAIL   {path}: {error}")
            return close(args, 0, [f"list    {path}"])

    benches = find_benches(args.root)
    if args.bench:
        unknown = sorted(set(args.bench) - {b.name for b in benches})
        if unknown:
            print(f"FAIL   {', '.join(unknown)}: no such bench")
            return close(args, 0, [f"bench   {name}" for name in unknown])
        benches = [b for b in benches if b.name in args.bench]
    if args.select:
        for bench in benches:
            bench.tests = [r for r in bench.tests if r.ident in args.select]
        benches = [b for b in benches if b.tests]
        found = {r.ident for b in benches for r in b.tests}
        missing = sorted(set(args.select) - found)
        for ident in missing:
            print(f"FAIL   {ident}: no such test")
        if missing:
            return close(args, 0, [f"select  {ident}" for ident in missing])

    # Build every bench once, the largest first, then run the tests from its
    # cache
    order = sorted((b for b in benches if not b.error),
                   key=lambda b: (b.name != TOP_BENCH, b.name))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.build_jobs) as pool:
        for bench in pool.map(lambda b: build(b, args), order):
            state = "built" if bench.built else "FAILED"
            print(f"BUILD  {bench.name:44s} {bench.seconds:7.1f} s  {state}", flush=True)

    if args.build_only:
        failed = [b for b in benches if b.error]
        for bench in failed:
            print(f"FAIL   {bench.name}: {bench.error}")
        print(f"{len(benches) - len(failed)} benches built, {len(failed)} failed")
        return 1 if failed else 0

    runs = [r for b in benches if not b.error for r in b.tests]
    release = CacheRelease(args, runs)
    for bench in benches:
        if bench.error:
            for run in bench.tests:
                run.status = "build"
                run.detail = bench.error
                report(run, {})
            release.drop(bench)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for run in pool.map(lambda r: simulate_and_release(r, args, release), runs):
            report(run, known)
    for note in release.notes:
        print(note)

    every = [r for b in benches for r in b.tests]

    # A known issue whose every run passed is stale and fails the target, so
    # that the lists name only tests that still fail
    stale = []
    for ident in sorted({r.ident for r in every if r.ident in known}):
        if all(r.status == "pass" for r in every if r.ident == ident):
            stale.append(ident)
            print(f"FAIL   {ident:44s} listed as a known issue but passes; remove the entry")
    unwritten = []
    if args.results:
        try:
            os.makedirs(os.path.dirname(os.path.abspath(args.results)), exist_ok=True)
            with open(args.results, "w") as out:
                for run in every:
                    out.write(f"{run.ident}\t{run.seed}\t{run.status}\t{run.detail}\n")
        except OSError as error:
            print(f"FAIL   {args.results}: {error}")
            unwritten.append(f"results {args.results}")

    passed = sum(r.status == "pass" for r in every)
    excused = sum(r.status == "known" for r in every)
    if excused:
        print(f"{excused} known issues ran and failed as listed in {' and '.join(args.known)}; "
              "they are not counted as failures")

    # Name every failure once more just above the closing line, because the
    # log of a long run keeps only its end
    names = []
    for run in every:
        if run.status not in ("pass", "known"):
            label = f"{run.ident} seed={run.seed}" if run.seed else run.ident
            names.append(f"{run.status or 'not run':8s}{label}")
    names += [f"{'stale':8s}{ident} (known issue that passed)" for ident in stale]
    names += unwritten
    if not every:
        print("no test was found")
        names.append("none    no test was found")
    return close(args, passed, names)


if __name__ == "__main__":
    sys.exit(main())
