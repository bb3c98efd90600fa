#!/usr/bin/env bash
# ============================================================================
# format_check.sh : RTL files that the formatter would change
# ============================================================================
set -uo pipefail

usage() {
  echo "usage: format_check.sh FLAGS DIR FILE..." >&2
  exit 2
}

[ $# -ge 3 ] || usage
flags=$1
dir=$2
shift 2

command -v verible-verilog-format >/dev/null 2>&1 || {
  echo "format: verible-verilog-format is not installed" >&2
  exit 1
}
[ -f "$flags" ] || { echo "format: $flags is missing" >&2; exit 1; }
mkdir -p "$dir"

# ----------------------------------------------------------------------------
# Each file against its formatted copy
# ----------------------------------------------------------------------------
# A file that the formatter cannot read fails the check, because
# --failsafe_success=false turns the formatter's fallback to the input text
# into an error.
status=0
checked=0
for file in "$@"; do
  copy="$dir/$(basename "$file")"
  if ! verible-verilog-format --flagfile="$flags" --failsafe_success=false \
       "$file" >"$copy" 2>"$copy.err"; then
    sed 's/^/  /' "$copy.err" >&2
    echo "format: the formatter could not read $file" >&2
    status=1
  elif ! cmp -s "$file" "$copy"; then
    changed=$(diff "$file" "$copy" | grep -c '^>')
    echo "format: the formatter would change $changed lines of $file" >&2
    status=1
  fi
  checked=$((checked + 1))
done

if [ "$status" -eq 0 ]; then
  echo "format: $checked RTL files match the formatter"
else
  echo "format: run make format, then check the diff" >&2
fi
exit "$status"
