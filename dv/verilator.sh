#!/usr/bin/env bash
# ============================================================================
# verilator.sh : build and run one testbench in Verilator
# ============================================================================
set -uo pipefail

usage() {
  echo "usage: verilator.sh compile FLIST TOP DIR" >&2
  echo "       verilator.sh run FLIST TOP DIR SEED [PLUSARGS...]" >&2
  exit 2
}

[ $# -ge 4 ] || usage
verb=$1
flist=$2
top=$3
dir=$4
shift 4

here=$(cd "$(dirname "$0")" && pwd)

# Job slots of one build, taken by the C++ compile jobs and by the threads of
# the Verilator front end
jobs=${VLT_JOBS:-4}

case "$verb" in
  compile)
    # Verilator creates only the last level of --Mdir
    mkdir -p "$dir"

    # A bench folder may hold waivers of its own build, and a bench that
    # selects another slot table takes the waivers of the four-slot tables
    bench_waivers=()
    if [ -f "$(dirname "$flist")/waivers.vlt" ]; then
      bench_waivers=("$(dirname "$flist")/waivers.vlt")
    fi
    if grep -q '^+define+SM_CONFIG_' "$flist"; then
      bench_waivers+=(rtl/lint/waivers_tables.vlt "$here/tb/tb_tables.vlt")
    fi

    # The run-time library is compiled alike for every bench of one option
    # set, so a compiler cache shared by the benches of the build folder
    # compiles it once (dv/objcache.sh). It is used where the machine has one.
    objcache=()
    if command -v ccache >/dev/null 2>&1; then
      export CCACHE_DIR=${CCACHE_DIR:-$(cd "$dir/../.." && pwd)/ccache}
      export CCACHE_NOHASHDIR=1
      VLT_LIBRARY_DIR="$(verilator --getenv VERILATOR_ROOT)/include"
      export VLT_LIBRARY_DIR
      objcache=("OBJCACHE=$here/objcache.sh")
    fi

    # Split, grouping and optimization levels of the generated code, see
    # dv/README.rst section 8 for the figures behind them. Verilator
    # groups the C++ into as many units as it has compile jobs unless told
    # otherwise, so the groups are set apart from the job slots to keep the
    # CPU time of a build the same for any number of slots. The code stays
    # below -O2, at which the C++ compiler gets some coroutines of the
    # testbench's waiting tasks wrong (section 8.1).
    # shellcheck disable=SC2086
    verilator --binary --timing --timescale 1ns/1ps -Irtl/include \
      --x-initial unique \
      -j "$jobs" --output-groups "${VLT_GROUPS:-4}" -fno-inline-funcs \
      --output-split "${VLT_SPLIT:-4000}" --output-split-cfuncs "${VLT_FUNC_SPLIT:-400}" \
      -MAKEFLAGS "OPT_FAST=${VLT_OPT_FAST:--O1} OPT_SLOW=${VLT_OPT_SLOW:--O0} OPT_GLOBAL=${VLT_OPT_GLOBAL:--O1} ${objcache[*]}" \
      "$here/tb/tb_waivers.vlt" "${bench_waivers[@]}" ${VLT_OPTS:-} \
      --top-module "$top" -f "$flist" --Mdir "$dir" -o "V$top" || exit $?
    [ -x "$dir/V$top" ] || { echo "verilator.sh: no executable $dir/V$top" >&2; exit 1; }

    # The objects, archives and precompiled headers are removed once linked,
    # to keep the disk use of a full regression down. The runs need only the
    # executable, and a later build compiles them again.
    find "$dir" -maxdepth 1 -type f \( -name '*.o' -o -name '*.a' -o -name '*.gch' \) -delete ||
      echo "verilator.sh: build products left in $dir" >&2
    ;;

  run)
    [ $# -ge 1 ] || usage
    seed=$1
    shift

    # Every run writes its own coverage file, which a build without
    # coverage never opens
    test=default
    options=()
    for word in "$@"; do
      case "$word" in
        +TEST=*) test=${word#+TEST=} ;;
        # Verilator can randomize the start values of every variable but not
        # of one module, so the whole model starts random
        +random_init=*) options+=("+verilator+rand+reset+2") ;;
      esac
    done
    mkdir -p "$dir/coverage"
    rm -f "$dir/coverage/$test.$seed.dat"
    exec "$dir/V$top" "+verilator+seed+$seed" "${options[@]}" \
      "+verilator+coverage+file+$dir/coverage/$test.$seed.dat" "$@"
    ;;

  *)
    usage
    ;;
esac
