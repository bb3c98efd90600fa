#!/usr/bin/env bash
# ============================================================================
# sim.sh : build and run one testbench in Poppy
# ============================================================================
set -uo pipefail

usage() {
  echo "usage: sim.sh compile FLIST TOP CACHE" >&2
  echo "       sim.sh run FLIST TOP CACHE SEED [PLUSARGS...]" >&2
  exit 2
}

[ $# -ge 4 ] || usage
verb=$1
flist=$2
top=$3
cache=$4
shift 4

case "$verb" in
  compile)
    mkdir -p "$cache"
    status_file="$cache/build.status"
    rm -f "$status_file"

    # Build into the cache and stop at time zero. Code at time zero still
    # runs, so its exit code is ignored and the status file decides.
    poppy sim -f "$flist" --top "$top" --cache "$cache" -timeout 0 \
      --threads 1 --build-threads 1 --status "$status_file" --status-ended
    if [ ! -s "$status_file" ]; then
      echo "sim.sh: no build status written" >&2
      exit 1
    fi
    case "$(head -n 1 "$status_file")" in
      stopped* | ran*) exit 0 ;;
      *)
        echo "sim.sh: build refused: $(head -n 1 "$status_file")" >&2
        exit 1
        ;;
    esac
    ;;

  run)
    [ $# -ge 1 ] || usage
    seed=$1
    shift

    # +random_init=MODULE starts that module's registers from values drawn
    # from the run's seed instead of from X
    options=()
    for word in "$@"; do
      case "$word" in
        +random_init=*)
          options+=(--two-state="random:$seed" --two-state-module "${word#+random_init=}")
          ;;
      esac
    done
    # A failing run stops at its 100th error. A mutant that floods a bound
    # checker with errors every cycle otherwise runs for many minutes before
    # the bench's cycle watchdog ends it. Each build and run is one job of
    # the regression's job count, so it simulates on one thread; more
    # threads gave no speed-up on the top-level bench and cost CPU time.
    exec poppy sim -f "$flist" --top "$top" --cache "$cache" --seed "$seed" \
      --threads 1 --build-threads 1 --stop-after-errors 100 \
      "${options[@]}" "$@"
    ;;

  *)
    usage
    ;;
esac
