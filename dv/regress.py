#!/usr/bin/env python3
# ============================================================================
# regress.py : build and run every self-checking testbench
# ============================================================================
import argparse
import heapq
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import jobs  # noqa: E402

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
BUILDS_FILE = "builds.tsv"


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
        self.cpu = 0.0


class Run:
    def __init__(self, bench, name, seed, plusargs):
        self.bench = bench
        self.name = name
        self.seed = seed
        self.plusargs = plusargs
        self.status = None
        self.detail = ""
        self.seconds = 0.0
        self.cpu = 0.0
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


def read_left_out(path):
    # Runs that a regression leaves out, as "bench/test seed reason". Every
    # entry needs a reason and must name a listed run.
    entries = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or "/" not in fields[0] or not fields[1].isdigit():
                raise ValueError(f"{path}:{number}: expected 'bench/test seed reason'")
            entries[(fields[0], int(fields[1]))] = fields[2]
    return entries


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
RUNNING = set()
RUNNING_LOCK = threading.Lock()


def call(command, root, log, timeout, env=None):
    """Exit code (None on a time-out), wall and CPU seconds of one command."""
    start = time.monotonic()
    expired = threading.Event()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=root, stdout=out,
                                   stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL,
                                   start_new_session=True,
                                   env=env or jobs.child_env())
        with RUNNING_LOCK:
            RUNNING.add(process.pid)

        def stop():
            expired.set()
            kill_group(process.pid)

        timer = threading.Timer(timeout, stop)
        timer.daemon = True
        timer.start()

        # wait4 gives the CPU time of the command and of every process it
        # waited for, which the load of the machine changes far less than
        # the wall-clock time
        try:
            _, status, usage = os.wait4(process.pid, 0)
        finally:
            timer.cancel()
            with RUNNING_LOCK:
                RUNNING.discard(process.pid)
        process.returncode = os.waitstatus_to_exitcode(status)
    code = None if expired.is_set() else process.returncode
    return code, time.monotonic() - start, usage.ru_utime + usage.ru_stime


def kill_group(pid):
    try:
        os.killpg(pid, signal.SIGKILL)
    except OSError:
        pass


def stop_running():
    with RUNNING_LOCK:
        for pid in RUNNING:
            kill_group(pid)


def build(bench, args, slots):
    folder = os.path.join(args.build, bench.name)
    log = os.path.join(folder, "build.log")
    command = shlex.split(args.compile) + [bench.flist, "tb", cache_dir(bench, args)]
    env = jobs.child_env(**({args.slots_var: slots} if args.slots_var else {}))
    try:
        os.makedirs(folder, exist_ok=True)
        code, bench.seconds, bench.cpu = call(command, args.root, log, args.build_timeout, env)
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
    plusargs = list(run.plusargs) + args.plusarg
    if run.bench.named:
        plusargs.insert(0, f"+TEST={run.name}")
    command = shlex.split(args.run) + [run.bench.flist, "tb",
                                       cache_dir(run.bench, args),
                                       str(run.seed)] + plusargs
    # A full disk or a lost log is a failed run, never a crash of the
    # regression that would hide the results of the other runs
    try:
        code, run.seconds, run.cpu = call(command, args.root, run.log, args.timeout)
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


# ----------------------------------------------------------------------------
# Scheduling
# ----------------------------------------------------------------------------
class Scheduler:
    """Builds and runs, longest expected first, within the job slots."""

    def __init__(self, args, slots, costs, known, release):
        self.args = args
        self.slots = slots
        self.costs = costs
        self.known = known
        self.release = release
        self.done = queue.Queue()
        self.builds = []
        self.runs = []
        self.count = 0
        self.flying = 0
        self.building = 0

    def push(self, heap, priority, item):
        self.count += 1
        heapq.heappush(heap, (-priority, self.count, item))

    def add_build(self, bench):
        # A build counts with its longest run, and the top-level bench goes
        # first among equals because it is the longest build
        longest = 0.0
        if not self.args.build_only:
            longest = max((self.costs.run(bench.name, r.name, r.seed) for r in bench.tests),
                          default=0.0)
        priority = self.costs.build(bench.name) + longest
        self.push(self.builds, priority + (0.5 if bench.name == TOP_BENCH else 0.0), bench)

    def best(self):
        choices = []
        if self.builds and self.building < self.args.build_jobs:
            choices.append((self.builds[0], self.builds))
        if self.runs:
            choices.append((self.runs[0], self.runs))
        if not choices:
            return None
        return min(choices, key=lambda choice: choice[0][:2])[1]

    def start(self, heap, held):
        _, _, item = heapq.heappop(heap)
        self.flying += 1
        if heap is self.builds:
            self.building += 1

        def body():
            try:
                if heap is self.builds:
                    build(item, self.args, len(held))
                else:
                    simulate(item, self.args)
            except Exception as error:
                # A job that crashes fails, so its result is never lost
                if heap is self.builds:
                    item.error = f"build crashed: {error}"
                else:
                    item.status, item.detail = "fail", f"regression error: {error}"
            finally:
                self.slots.release(held)
                self.done.put((heap is self.builds, item))

        threading.Thread(target=body, daemon=True).start()

    def finish(self, was_build, item):
        self.flying -= 1
        if not was_build:
            self.release.done(item)
            report(item, self.known)
        else:
            self.building -= 1
            state = "built" if item.built else "FAILED"
            print(f"BUILD  {item.name:44s} {item.seconds:7.1f} s  {state}")
            if item.built and not self.args.build_only:
                for run in item.tests:
                    self.push(self.runs, self.costs.run(item.name, run.name, run.seed), run)
            elif not item.built and not self.args.build_only:
                for run in item.tests:
                    run.status = "build"
                    run.detail = item.error
                    report(run, {})
                self.release.drop(item)
        sys.stdout.flush()

    def drain(self):
        while True:
            try:
                self.finish(*self.done.get_nowait())
            except queue.Empty:
                return

    def run(self, benches):
        for bench in benches:
            self.add_build(bench)
        while True:
            self.drain()
            if not (self.builds or self.runs or self.flying):
                return
            if self.best() is None:
                self.finish(*self.done.get())
                continue

            # The choice is made once a slot is held, because a build that
            # ended meanwhile may have made a longer run ready
            held = self.slots.acquire(1)
            self.drain()
            heap = self.best()
            if heap is None:
                self.slots.release(held)
                continue
            # A build takes the further slots that are free now and compiles
            # with as many jobs, because waiting for them would leave the
            # slot it holds idle. Its CPU time is the same for any count.
            if heap is self.builds:
                wanted = min(self.args.build_slots, self.slots.capacity)
                if wanted > 1:
                    held += self.slots.take_free(wanted - 1)
            self.start(heap, held)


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
    reason = known.get(f"{run.ident}:{run.seed}", known.get(run.ident))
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
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1,
                        help="jobs at once, within the slots of make's jobserver when it has one")
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per run")
    parser.add_argument("--build-jobs", type=int, help="benches built at once, --jobs when absent")
    parser.add_argument("--slots-var",
                        help="environment variable with the compile jobs of one build; a build "
                             "takes that many slots and gets the number it holds in it")
    parser.add_argument("--costs", help="table of expected seconds per run")
    parser.add_argument("--cost-column", default="simulator", help="column of --costs to use")
    parser.add_argument("--build-timeout", type=float, help="seconds per build, --timeout when absent")
    parser.add_argument("--known", action="append", default=["dv/tests/known_issues.list"],
                        help="further known-issues list, read beside the default one")
    parser.add_argument("--select", action="append", default=[],
                        help="bench/test to run, all when absent")
    parser.add_argument("--bench", action="append", default=[],
                        help="bench whose tests are run, all when absent")
    parser.add_argument("--build-only", action="store_true", help="build the benches, run nothing")
    parser.add_argument("--results", help="tab-separated results file")
    parser.add_argument("--leave-out", help="list of runs this regression leaves out, with reasons")
    parser.add_argument("--plusarg", action="append", default=[],
                        help="plusarg added to every run")
    parser.add_argument("--drop-caches", action="store_true",
                        help="remove each bench's build cache once its last test has run")
    args = parser.parse_args()
    args.root = os.path.abspath(args.root)
    args.build = os.path.abspath(args.build)
    if args.build_jobs is None:
        args.build_jobs = args.jobs
    if args.build_timeout is None:
        args.build_timeout = args.timeout
    args.build_slots = 1
    if args.slots_var:
        try:
            args.build_slots = max(1, int(os.environ.get(args.slots_var, "1")))
        except ValueError:
            parser.error(f"{args.slots_var} is not a number")
    jobs.exit_on_signals()

    known = {}
    for path in args.known:
        try:
            known.update(read_known(os.path.join(args.root, path)))
        except ValueError as error:
            print(f"FAIL   {path}: {error}")
            return close(args, 0, [f"list    {path}"])

    benches = find_benches(args.root)
    every_listed = {(r.ident, r.seed) for b in benches for r in b.tests}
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

    if args.leave_out:
        try:
            left_out = read_left_out(os.path.join(args.root, args.leave_out))
        except (OSError, ValueError) as error:
            print(f"FAIL   {args.leave_out}: {error}")
            return close(args, 0, [f"list    {args.leave_out}"])
        stale = sorted(k for k in left_out if k not in every_listed)
        for ident, seed in stale:
            print(f"FAIL   {ident} seed={seed}: left out by {args.leave_out} but not listed")
        if stale:
            return close(args, 0, [f"list    {args.leave_out}"])
        for bench in benches:
            kept = []
            for run in bench.tests:
                reason = left_out.get((run.ident, run.seed))
                if reason is None:
                    kept.append(run)
                else:
                    print(f"LEFT   {run.ident + ' seed=' + str(run.seed):44s} {reason}")
            bench.tests = kept
        benches = [b for b in benches if b.tests]

    # Build every bench once and run its tests from its cache, the longest
    # expected first, in the slots that make grants or in --jobs of its own
    slots = jobs.Slots(args.jobs)
    try:
        costs = jobs.Costs(args.costs, args.cost_column)
    except (OSError, ValueError) as error:
        print(f"FAIL   {args.costs}: {error}")
        return close(args, 0, [f"costs   {args.costs}"])
    print(f"NOTE   jobs in {slots.source}" + (f"; {costs.note}" if costs.note else ""))

    release = CacheRelease(args, [r for b in benches if not b.error for r in b.tests])
    for bench in benches:
        if bench.error and not args.build_only:
            for run in bench.tests:
                run.status = "build"
                run.detail = bench.error
                report(run, {})
            release.drop(bench)
    try:
        Scheduler(args, slots, costs, known, release).run([b for b in benches if not b.error])
    finally:
        stop_running()
        slots.close()

    if args.build_only:
        failed = [b for b in benches if b.error]
        for bench in failed:
            print(f"FAIL   {bench.name}: {bench.error}")
        print(f"{len(benches) - len(failed)} benches built, {len(failed)} failed")
        return 1 if failed else 0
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
                    out.write(f"{run.ident}\t{run.seed}\t{run.status}\t{run.detail}\t"
                              f"{run.seconds:.1f}\t{run.cpu:.1f}\n")
            builds = os.path.join(os.path.dirname(os.path.abspath(args.results)), BUILDS_FILE)
            with open(builds, "w") as out:
                for bench in benches:
                    state = "built" if bench.built else "failed"
                    out.write(f"{bench.name}\t{state}\t{bench.seconds:.1f}\t{bench.cpu:.1f}\n")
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
