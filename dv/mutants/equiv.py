#!/usr/bin/env python3
# ============================================================================
# equiv.py : equivalence proofs of surviving mutants
# ============================================================================
import argparse
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run import plant, read_reasons, read_table  # noqa: E402


# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
def prove(row, config, args, source):
    folder = os.path.join(args.build, row["id"])
    if os.path.exists(folder):
        shutil.rmtree(folder)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(source, "rtl"), os.path.join(folder, side, "rtl"))

    problem = plant(row, os.path.join(folder, "gate"))
    if problem:
        return "error", problem
    with open(os.path.join(folder, "gold", row["file"])) as gold, \
         open(os.path.join(folder, "gate", row["file"])) as gate:
        if gold.read() == gate.read():
            return "error", "fault not planted"

    # An .eqy job compares the two copies partition by partition from any
    # state. An .sby job holds its own miter of both copies, which starts from
    # a reset, for a fault that only the reset state hides.
    tool = "sby" if config.endswith(".sby") else "eqy"
    if tool == "sby":
        shutil.copy(config, folder)
        config = os.path.basename(config)
    log = os.path.join(folder, f"{tool}.log")
    try:
        with open(log, "w") as handle:
            code = subprocess.run([tool, "-f", "-d", "work", config], cwd=folder,
                                  stdout=handle, stderr=subprocess.STDOUT,
                                  stdin=subprocess.DEVNULL, timeout=args.timeout).returncode
    except FileNotFoundError:
        return "error", f"{tool} is not installed"
    except subprocess.TimeoutExpired:
        return "error", f"no answer within {args.timeout:.0f} s"

    # Only a finished proof counts; a failed, unknown or broken one does not
    with open(log) as handle:
        lines = handle.read().splitlines()
    if code == 0 and lines and lines[-1].endswith("DONE (PASS, rc=0)"):
        return "proved", ""
    return "failed", f"exit {code}, see {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--list", default="dv/mutants/equivalent.list")
    parser.add_argument("--proofs", default="dv/mutants/equiv")
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=float, default=600.0)
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    source = os.path.abspath(".")

    rows = {r["id"]: r for r in read_table(args.table)}
    ids = list(read_reasons(args.list))
    configs = {name[:-4] for name in os.listdir(args.proofs) if name.endswith((".eqy", ".sby"))}
    failures = 0
    proved = 0
    for stray in sorted(configs - set(ids)):
        print(f"ERROR  {stray} has a proof but is not in {args.list}")
        failures += 1
    if not ids:
        print(f"no row in {args.list}")
        return 1

    for ident in ids:
        config = os.path.abspath(os.path.join(args.proofs, f"{ident}.eqy"))
        if not os.path.exists(config):
            config = config[:-4] + ".sby"
        if ident not in rows:
            status, detail = "error", f"not in {args.table}"
        elif not os.path.exists(config):
            status, detail = "error", f"{config} is missing"
        else:
            status, detail = prove(rows[ident], config, args, source)
        if status == "proved":
            proved += 1
        else:
            failures += 1
        print(f"{status.upper():8s} {ident}  {detail}")

    print(f"{proved} proved, {failures} not proved")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
