#!/usr/bin/env bash
# =============================================================================
# vsim.sh
# Verilator build and run with the simulator's argument shape
# =============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cache=${VSIM_CACHE:-$root/build/vsim}
verilator=${VERILATOR:-verilator}

list=""
top=""
seed=1
defines=()
plusargs=()

# Arguments
while [ $# -gt 0 ]; do
  case "$1" in
    -F | -f) list=$(realpath "$2"); shift 2 ;;
    --top | -top) top=$2; shift 2 ;;
    --seed | -seed) seed=$2; shift 2 ;;
    -D*) defines+=("$1"); shift ;;
    +define+*) defines+=("-D${1#+define+}"); shift ;;
    +*) plusargs+=("$1"); shift ;;
    *) echo "vsim.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
[ -n "$list" ] && [ -n "$top" ] || {
  echo "usage: vsim.sh -F LIST --top TOP [--seed N] [-DNAME[=V]] [+plusarg...]" >&2
  exit 2
}

coverage=()
if [ "${VSIM_COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user)
fi

# Build, shared by every test of the same file list, top, defines and coverage
key=$(printf '%s\n' "$list" "$top" "${defines[@]+"${defines[@]}"}" "${coverage[@]+"${coverage[@]}"}" \
  | sha1sum | cut -c1-12)
obj=$cache/$top-$key
mkdir -p "$obj"
(
  flock 9
  # The stamp is taken before the build, so a source saved during it forces the next one
  if [ ! -x "$obj/V$top" ] || [ ! -f "$obj/stamp" ] || [ -n "$(find "$root/rtl" "$root/dv" \
      -newer "$obj/stamp" \( -name '*.sv' -o -name '*.svh' -o -name '*.c' -o -name '*.h' \
      -o -name '*.f' \) -print -quit)" ]; then
    touch "$obj/stamp.next"
    "$verilator" --binary --timing --assert --x-assign unique --x-initial unique \
      -Wno-fatal -Wno-lint -Wno-style --error-limit 20 -O2 --Mdir "$obj" --top-module "$top" \
      -j 4 -CFLAGS "-O1" -LDFLAGS -lm \
      "${coverage[@]+"${coverage[@]}"}" "${defines[@]+"${defines[@]}"}" -F "$list" \
      > "$obj/build.log" 2>&1 || { tail -40 "$obj/build.log" >&2; exit 1; }
    mv "$obj/stamp.next" "$obj/stamp"
  fi
) 9> "$obj.lock"

# Run. Verilator ends with status 0 after $error, so the result line decides.
status=0
"$obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+error+limit+100000 "${plusargs[@]+"${plusargs[@]}"}" > run.log 2>&1 || status=$?
cat run.log
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED ' run.log || grep -q '^TEST FAILED' run.log; then
  exit 1
fi
