#!/usr/bin/env bash
# =============================================================================
# equiv.sh
# Equivalence of a routed netlist with its RTL
# =============================================================================
# Usage: tools/equiv.sh TOP FILELIST NETLIST STAGES WORKDIR [THREADS]
#
# gatesyn writes the RTL reference and eqcheck proves the netlist against it.
# eqcheck refuses inputs in its own folder and paths through links, so the
# inputs are copied one folder below a real working folder. Only exit 0 is a
# proof; 1 is a difference, 2 no answer, 3 to 5 a refused job.

set -u
top=$1
filelist=$2
netlist=$3
stages=$4
work=$5
threads=${6:-4}
lib=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
cp "$(realpath "$netlist")" "$work/in/net.v" || exit 5
cp -r "$(realpath "$stages")" "$work/in/stages" || exit 5

# -----------------------------------------------------------------------------
# Reference
# -----------------------------------------------------------------------------
gatesyn ref --top "$top" --lib "$lib" --ignore-assertions -o "$work/in/ref.v" \
  --findings "$work/in/ref.found" -F "$filelist" > "$work/ref.log" 2>&1 || exit 5

# The reference reads past the end of a table in the solver as x (findings
# 'x'), so an x of the RTL may take any value in the netlist.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/ref.found"; then
  golden_x=dont_care
fi

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: ['$lib']
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: 7200
report_json: report.json
log_file: eqcheck.log
JOB

cd "$work" || exit 5
eqcheck --config job.yaml > run.log 2>&1
status=$?
tail -5 run.log
echo "equivalence $top: exit $status (golden_x $golden_x)"
exit $status
