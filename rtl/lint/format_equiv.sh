#!/usr/bin/env bash
# ============================================================================
# format_equiv.sh : netlists of two RTL trees compared
# ============================================================================
set -uo pipefail

usage() {
  echo "usage: format_equiv.sh BASE DIR [DEFINE...]" >&2
  echo "  compares rtl/ of git revision BASE with rtl/ of the work tree, in the" >&2
  echo "  default build and once more with each DEFINE set" >&2
  exit 2
}

[ $# -ge 2 ] || usage
base=$1
dir=$2
shift 2
top=sm_top
flist=rtl/sm_top.f

for tool in git yosys; do
  command -v "$tool" >/dev/null 2>&1 || { echo "format-equiv: $tool is not installed" >&2; exit 1; }
done

# ----------------------------------------------------------------------------
# Both trees
# ----------------------------------------------------------------------------
# Both trees are read from folders of the same depth, so that no path differs
# between the two netlists.
rm -rf "$dir/base" "$dir/work"
mkdir -p "$dir/base" "$dir/work"
git archive "$base" rtl | tar -x -C "$dir/base" || {
  echo "format-equiv: rtl/ of $base could not be read" >&2
  exit 1
}
cp -r rtl "$dir/work/"

# Every RTL file must be in the file list, or it would not be compared
status=0
for side in base work; do
  for file in "$dir/$side"/rtl/*.v; do
    name=rtl/$(basename "$file")
    grep -qx "$name" "$dir/$side/$flist" || {
      echo "format-equiv: $name of the $side tree is not in $flist" >&2
      status=1
    }
  done
done
[ "$status" -eq 0 ] || exit 1

# ----------------------------------------------------------------------------
# Canonical netlists
# ----------------------------------------------------------------------------
# The design is elaborated and its processes turned into cells, and the
# netlist is written without attributes, which would carry source lines.
netlist() {
  local side=$1 name=$2 define=$3
  local files option=""
  files=$(grep -v '^+' "$dir/$side/$flist" | tr '\n' ' ')
  [ -n "$define" ] && option="-D $define"
  (cd "$dir/$side" && yosys -q -l "$name.log" -p \
    "read_slang -I rtl/include $option --top $top $files; hierarchy -check -top $top; proc; opt_clean; write_verilog -noattr $name.v" \
    >/dev/null 2>&1)
}

files=$(grep -vc '^+' "$dir/work/$flist")
for define in "" "$@"; do
  name=netlist${define:+_$define}
  label=${define:-default build}
  netlist base "$name" "$define" & base_job=$!
  netlist work "$name" "$define" & work_job=$!
  wait "$base_job"; base_status=$?
  wait "$work_job"; work_status=$?

  for side in base work; do
    status_var=${side}_status
    if [ "${!status_var}" -ne 0 ] || ! grep -q "^module $top" "$dir/$side/$name.v" 2>/dev/null; then
      tail -n 20 "$dir/$side/$name.log" >&2 2>/dev/null
      echo "format-equiv: the $side tree gave no netlist ($label)" >&2
      exit 1
    fi
  done

  if cmp -s "$dir/base/$name.v" "$dir/work/$name.v"; then
    echo "format-equiv: rtl/ of $base and of the work tree give the same netlist ($label, $files files, $(wc -l <"$dir/work/$name.v") lines)"
  else
    diff "$dir/base/$name.v" "$dir/work/$name.v" | head -n 40 >&2
    echo "format-equiv: the netlists of rtl/ of $base and of the work tree differ ($label)" >&2
    status=1
  fi
done
exit "$status"
