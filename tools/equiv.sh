#!/usr/bin/env bash
# =============================================================================
# equiv.sh : eqcheck of a netlist of vp_top against its RTL
# =============================================================================

# Usage: equiv.sh NETLIST STAGES_DIR FILE_LIST LIB_DIR WORK_DIR [NAME=VALUE ..]
set -euo pipefail

netlist=$(realpath "$1")
stages=$(realpath "$2")
file_list=$(realpath "$3")
lib_dir=$(realpath "$4")
work=$(realpath -m "$5")
shift 5

# Defines of the build, as synthesis had them
defines=(-D VP_ASAP7 -D SYNTHESIS)
for define in "$@"; do
  defines+=(-D "$define")
done

# Slow-corner cells, as synthesis mapped to them
libs=(
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
)
lib_options=()
lib_yaml=""
for lib in "${libs[@]}"; do
  lib_options+=(--lib "$lib_dir/$lib")
  lib_yaml+="${lib_yaml:+, }'$lib_dir/$lib'"
done

# -----------------------------------------------------------------------------
# Inputs, one folder below the working folder
# -----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder down
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

(cd "$(dirname "$file_list")" &&
  gatesyn ref --top vp_top "${lib_options[@]}" "${defines[@]}" \
    -I "$(dirname "$file_list")" -F "$file_list" \
    --findings "$work/in/findings.txt" -o "$work/in/ref.v") \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

# The reset is held for the first cycles, as the testbenches do, and every
# register is then compared from the reset on. The wall-clock budget bounds a
# run that cannot decide, which ends as no answer.
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: vp_top
verilog_design2_top: vp_top
liberty_files: [$lib_yaml]
mode: replace
golden_x: free
coarse_cells: true
clock: [clk_i]
hints: ['in/stages']
report_json: report.json
log_file: eqcheck.log
budget_wall_s: ${EQUIV_BUDGET_S:-1800}
threads: ${EQUIV_THREADS:-2}
EOF

# Only exit 0 is a proof
cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -5 run.log
case $status in
  0) echo "equivalence: proved" ;;
  1) echo "equivalence: not equivalent" ;;
  2) echo "equivalence: no answer within the budget" ;;
  *) echo "equivalence: refused or could not run (exit $status)" ;;
esac
exit $status
