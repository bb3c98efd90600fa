#!/usr/bin/env bash
# ============================================================================
# objcache.sh : compiler cache for the Verilator run-time library
# ============================================================================
# Verilator's make puts this command before each compile. The run-time
# library is compiled alike for every bench, so only its sources go through
# ccache, and the generated code, which no other bench shares, is compiled
# directly to spare the cache its work on misses.
source=${!#}
case "$source" in
  "$VLT_LIBRARY_DIR"/*) exec ccache "$@" ;;
esac
exec "$@"
