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
build_only=0
key_only=0
defines=()
params=()
plusargs=()

# Arguments
while [ $# -gt 0 ]; do
  case "$1" in
    -F | -f) list=$(realpath "$2"); shift 2 ;;
    --top | -top) top=$2; shift 2 ;;
    --seed | -seed) seed=$2; shift 2 ;;
    --build-only) build_only=1; shift ;;
    --build-key) key_only=1; shift ;;
    -D*) defines+=("$1"); shift ;;
    +define+*) defines+=("-D${1#+define+}"); shift ;;
    -G*) params+=("$1"); shift ;;
    +*) plusargs+=("$1"); shift ;;
    *) echo "vsim.sh: unknown argument $1" >&2; exit 2 ;;
  esac
done
[ -n "$list" ] && [ -n "$top" ] || {
  echo "usage: vsim.sh -F LIST --top TOP [--build-only | --build-key] [--seed N] [-DNAME[=V]] [-GNAME=V] [+plusarg...]" >&2
  exit 2
}

# A define that the file list sets already changes nothing, so it is dropped
# to let those tests share one build
listed=$(sed -n 's/^+define+//p' "$list")
kept=()
for define in "${defines[@]+"${defines[@]}"}"; do
  grep -qxF -- "${define#-D}" <<< "$listed" || kept+=("$define")
done
defines=("${kept[@]+"${kept[@]}"}")

# Test groups. Every group that the top module includes under an `ifdef
# NSD_TB_*_TESTS is compiled into one model, so the tests of one hardware build
# share it. The groups stay out of the key, and a group given by a test is
# already among them.
groups=()
top_source=$(dirname "$list")/$top.sv
if [ -f "$top_source" ]; then
  mapfile -t groups < <(sed -n 's/^[[:space:]]*`ifdef[[:space:]]\{1,\}\(NSD_TB_[A-Z0-9_]*_TESTS\)\b.*/\1/p' \
    "$top_source" | sort -u)
fi
kept=()
for define in "${defines[@]+"${defines[@]}"}"; do
  name=${define#-D}
  printf '%s\n' "${groups[@]+"${groups[@]}"}" | grep -qxF -- "${name%%=*}" || kept+=("$define")
done
defines=("${kept[@]+"${kept[@]}"}")
group_defines=()
for group in "${groups[@]+"${groups[@]}"}"; do
  group_defines+=("-D$group")
done

coverage=()
if [ "${VSIM_COVERAGE:-0}" = 1 ]; then
  coverage=(--coverage-line --coverage-user)
fi

# Build, shared by every test of the same file list, top, defines, parameters
# and coverage
key=$(printf '%s\n' "$list" "$top" "${defines[@]+"${defines[@]}"}" "${params[@]+"${params[@]}"}" \
  "${coverage[@]+"${coverage[@]}"}" | sha1sum | cut -c1-12)
obj=$cache/$top-$key
if [ "$key_only" = 1 ]; then
  echo "$top-$key"
  exit 0
fi
mkdir -p "$obj"
(
  flock 9
  # The stamp is taken before the build, so a source saved during it forces the next one
  if [ ! -x "$obj/V$top" ] || [ ! -f "$obj/stamp" ] || [ -n "$(find "$root/rtl" "$root/dv" \
      -newer "$obj/stamp" \( -name '*.sv' -o -name '*.svh' -o -name '*.c' -o -name '*.h' \
      -o -name '*.f' \) -print -quit)" ]; then
    touch "$obj/stamp.next"
    # Tasks and functions are kept out of line. Inlined at every call, the
    # test program became one coroutine of about 400,000 lines, which took
    # Verilator 15 to 35 minutes and ended in an internal fault for some
    # builds. Out-of-line functions that read module variables are reported
    # as IMPURE, which is waived. make test compares every outcome with the
    # simulator's.
    "$verilator" --main --exe --timing --assert --x-assign unique --x-initial unique \
      -fno-inline-funcs -Wno-IMPURE \
      -Wno-fatal -Wno-lint -Wno-style --error-limit 20 -O2 --Mdir "$obj" --top-module "$top" \
      -LDFLAGS -lm "${coverage[@]+"${coverage[@]}"}" "${group_defines[@]+"${group_defines[@]}"}" \
      "${defines[@]+"${defines[@]}"}" "${params[@]+"${params[@]}"}" -F "$list" \
      > "$obj/build.log" 2>&1 || { tail -40 "$obj/build.log" >&2; exit 1; }

    # Run-once (Slow) code is compiled without optimization
    make -C "$obj" -f "V$top.mk" -j "${VSIM_BUILD_JOBS:-4}" OPT_FAST=-O2 OPT_SLOW=-O0 "V$top" \
      >> "$obj/build.log" 2>&1 || { tail -40 "$obj/build.log" >&2; exit 1; }
    mv "$obj/stamp.next" "$obj/stamp"
  fi
) 9> "$obj.lock"

[ "$build_only" = 1 ] && exit 0

# Run. Verilator ends with status 0 after $error, so the result line decides.
status=0
"$obj/V$top" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+error+limit+100000 "${plusargs[@]+"${plusargs[@]}"}" > run.log 2>&1 || status=$?
cat run.log
if [ "$status" -ne 0 ] || ! grep -q '^TEST PASSED ' run.log || grep -q '^TEST FAILED' run.log; then
  exit 1
fi
