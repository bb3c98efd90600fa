#!/usr/bin/env python3
# ============================================================================
# run.py : formal proofs of the harnesses, and their planted faults
# ============================================================================
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))

sys.path.insert(0, os.path.dirname(HERE))
import jobs as job_slots  # noqa: E402

JOB_COLUMNS = ["job", "top", "harness", "params", "engine", "depth", "timeout"]
FAULT_COLUMNS = ["id", "job", "file", "line", "old", "new", "property"]
FAULT_DEPTH = 60


def read_table(path, columns):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == columns[0]:
                continue
            if len(fields) != len(columns):
                raise SystemExit(f"{path}:{number}: expected {len(columns)} columns, found {len(fields)}")
            rows.append(dict(zip(columns, fields)))
    return rows


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3:
                raise SystemExit(f"{path}:{number}: a row needs a job, a property and a reason")
            known[fields[0]] = (fields[1], fields[2])
    return known


def rtl_files(rtl_dir):
    # every source of the shipped file list except the top, whose size the
    # harnesses never need
    files = []
    with open(os.path.join(rtl_dir, "sm_top.f")) as handle:
        for line in handle:
            name = line.strip()
            if name.endswith(".v") and os.path.basename(name) != "sm_top.v":
                files.append(os.path.join(rtl_dir, os.path.basename(name)))
    return files


# ----------------------------------------------------------------------------
# Job files
# ----------------------------------------------------------------------------
def combinational(job):
    # A harness without a clock has no latch, and abc's bounded search
    # refuses such a network, so its bounded runs go to smtbmc instead.
    with open(os.path.join(HERE, job["harness"])) as handle:
        return "posedge" not in handle.read()


def write_sby(job, folder, rtl_dir):
    sources = rtl_files(rtl_dir)
    harness = os.path.join(HERE, job["harness"])
    params = " ".join(f"-G {pair}" for pair in job["params"].split(",") if pair)
    names = " ".join(os.path.basename(path) for path in sources + [harness])
    if job["engine"] == "bmc":
        options = f"mode bmc\ndepth {job['depth']}\n"
        engine = "smtbmc yices" if combinational(job) else "abc bmc3"
    elif job["engine"] == "cover":
        options = f"mode cover\ndepth {job['depth']}\n"
        engine = "smtbmc yices"
    elif job["engine"].startswith("smtbmc"):
        options = f"mode prove\ndepth {job['depth']}\n"
        engine = job["engine"]
    else:
        options = "mode prove\n"
        engine = job["engine"]
    text = (
        "[options]\n" + options + "\n"
        "[engines]\n" + engine + "\n\n"
        "[script]\n"
        f"read_slang --top {job['top']} {params} {names}\n"
        f"prep -top {job['top']}\nflatten\nmemory_map\ntechmap t:$shiftx\nsetundef -anyseq\nopt -fast\n\n"
        "[files]\n"
        + "".join(f"{os.path.join(rtl_dir, 'include', name)}\n"
                  for name in sorted(os.listdir(os.path.join(rtl_dir, "include"))) if name.endswith(".vh"))
        + "".join(f"{path}\n" for path in sources + [harness])
    )
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, job["job"] + ".sby")
    with open(path, "w") as handle:
        handle.write(text)
    return path


def run_slotted(slots, job, folder, rtl_dir):
    held = slots.acquire(1)
    try:
        return run_job(job, folder, rtl_dir)
    finally:
        slots.release(held)


def run_job(job, folder, rtl_dir):
    sby = write_sby(job, folder, rtl_dir)
    work = os.path.join(folder, job["job"])
    start = time.time()
    env = job_slots.child_env(TMPDIR="/tmp")
    try:
        result = subprocess.run(["sby", "-f", "-d", work, sby], cwd=folder, env=env,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=int(job["timeout"]))
        output = result.stdout
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode() if isinstance(expired.stdout, bytes) else (expired.stdout or "")
        output += "\nTIMEOUT\n"
    seconds = time.time() - start
    with open(os.path.join(folder, job["job"] + ".log"), "w") as handle:
        handle.write(output)
    status = "ERROR"
    match = re.search(r"DONE \((PASS|FAIL|UNKNOWN|ERROR|TIMEOUT)", output)
    if "TIMEOUT\n" in output:
        status = "TIMEOUT"
    elif match:
        status = match.group(1)
    failed = sorted(set(re.findall(r"failed assertion \S+?\.(\w+) at", output)))
    failed += sorted(set(re.findall(r"Unreached cover statement at \S+ (?:\S+\.)?(\w+)$", output, re.M)))
    return status, seconds, failed


def proof_kind(job):
    if job["engine"] == "bmc":
        return f"bounded, depth {job['depth']}"
    if job["engine"] == "cover":
        return f"cover, depth {job['depth']}"
    if job["engine"].startswith("smtbmc"):
        return f"unbounded ({job['depth']}-induction, {job['engine'].split()[1]})"
    return f"unbounded ({job['engine']})"


# ----------------------------------------------------------------------------
# Planted faults
# ----------------------------------------------------------------------------
def plant(fault, folder, rtl_dir):
    rtl_copy = os.path.join(folder, "rtl")
    if os.path.exists(rtl_copy):
        shutil.rmtree(rtl_copy)
    shutil.copytree(rtl_dir, rtl_copy)
    path = os.path.join(rtl_copy, fault["file"])
    with open(path) as handle:
        lines = handle.readlines()
    index = int(fault["line"]) - 1
    if index >= len(lines) or fault["old"] not in lines[index]:
        raise SystemExit(f"fault {fault['id']}: line {fault['line']} of {fault['file']} does not hold its old text")
    lines[index] = lines[index].replace(fault["old"], fault["new"], 1)
    with open(path, "w") as handle:
        handle.writelines(lines)
    return rtl_copy


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", action="append", default=[])
    parser.add_argument("--faults", action="store_true")
    parser.add_argument("--slow", action="store_true")
    parser.add_argument("--rtl", default=os.path.join(ROOT, "rtl"))
    parser.add_argument("--bmc", type=int, default=0)
    args = parser.parse_args()

    for tool in ("sby", "yosys", "yosys-abc", "yosys-smtbmc", "yices-smt2", "bitwuzla"):
        if shutil.which(tool) is None:
            raise SystemExit(f"formal: {tool} is not installed")

    # The slow table holds proofs that take too long for every run; its jobs
    # run with --slow, and its planted faults with the others.
    quick = read_table(os.path.join(HERE, "jobs.tsv"), JOB_COLUMNS)
    slow = read_table(os.path.join(HERE, "jobs_slow.tsv"), JOB_COLUMNS)
    jobs = {job["job"]: job for job in quick + slow}
    known = read_known(os.path.join(HERE, "known_issues.list"))
    if args.bmc:
        for job in jobs.values():
            job["engine"], job["depth"] = "bmc", str(args.bmc)
    build = os.path.abspath(args.build)
    tasks = []
    if args.faults:
        for fault in read_table(os.path.join(HERE, "faults.tsv"), FAULT_COLUMNS):
            if args.only and fault["id"] not in args.only:
                continue
            folder = os.path.join(build, "faults", fault["id"])
            os.makedirs(folder, exist_ok=True)
            # A planted fault is looked for by a bounded search from reset on
            # the property alone, without the lemmas that help the proof.
            job = dict(jobs[fault["job"]], engine="bmc", depth=str(FAULT_DEPTH))
            with open(os.path.join(HERE, job["harness"])) as handle:
                if "parameter LEMMAS" in handle.read():
                    job["params"] = ",".join(pair for pair in (job["params"], "LEMMAS=0") if pair)
            tasks.append((fault, job, folder, plant(fault, folder, os.path.abspath(args.rtl))))
    else:
        for job in (slow if args.slow else quick):
            if args.only and job["job"] not in args.only:
                continue
            tasks.append((None, job, os.path.join(build, "proofs"), os.path.abspath(args.rtl)))
    if not tasks:
        raise SystemExit("formal: nothing selected")

    # The proofs with the widest limits start first
    tasks.sort(key=lambda task: -int(task[1]["timeout"]))

    # Each proof holds one of make's job slots, at most --jobs at once
    job_slots.exit_on_signals()
    slots = job_slots.Slots(args.jobs)
    print(f"formal: jobs in {slots.source}", flush=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=slots.capacity) as pool:
        futures = [(task, pool.submit(run_slotted, slots, task[1], task[2], task[3]))
                   for task in tasks]
        for (fault, job, _, _), future in futures:
            status, seconds, failed = future.result()
            if fault is None and job["job"] in known:
                # a listed failure stays visible but does not fail the target,
                # and a listed job that passes must leave the list
                prop, reason = known[job["job"]]
                ok = status == "FAIL" and failed == [prop]
                verdict = "known issue" if ok else "NOT AS LISTED"
                print(f"formal: {job['job']:<10} {status:<7} {verdict} ({', '.join(failed) or 'nothing failed'}), "
                      f"{proof_kind(job)}, {seconds:.0f} s: {reason}")
            elif fault is None:
                ok = status == "PASS"
                missed = f" ({', '.join(failed)})" if failed else ""
                print(f"formal: {job['job']:<10} {status:<7} {proof_kind(job)}, {seconds:.0f} s{missed}")
            else:
                ok = status == "FAIL" and fault["property"] in failed
                found = ", ".join(failed) if failed else "nothing"
                verdict = "found" if ok else "MISSED"
                print(f"formal fault: {fault['id']:<3} {job['job']:<10} {verdict} ({status}, {found}), {seconds:.0f} s")
            bad += not ok
    total = len(tasks)
    print(f"formal: {total - bad} of {total} as expected")
    sys.exit(1 if bad else 0)


if __name__ == "__main__":
    main()
