#!/bin/bash
# tools/equiv_top.sh WORKDIR TOP FILELIST CFG SYNTH_NETLIST ROUTED_NETLIST STAGES MACRO_MODEL..
set -euo pipefail

work=$1
top=$2
filelist=$(realpath "$3")
cfg=$4
synthesized=$(realpath "$5")
routed=$(realpath "$6")
stages=$(realpath "$7")
shift 7
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# INPUTS
# The checker refuses inputs in its working folder and paths through links, so each job gets a
# folder of its own with the inputs copied one folder below it.
rm -rf "$work"
mkdir -p "$work/synth/in" "$work/routed/in"
work=$(realpath "$work")
boxes=()
libraries="'$cells'"
for model in "$@"; do
  macro=$(basename "$model" .sv)
  boxes+=(--blackbox "$macro")
  libraries+=", '$sram/${macro}_typ_1p20V_25C.lib'"
done
mapfile -t sources < <(grep -v '^\s*$' "$filelist")
gatesyn ref --top "$top" -D SRG_SRAM_MACROS "-GCFG=$cfg" "${boxes[@]}" \
  --findings "$work/synth/in/findings.txt" -o "$work/synth/in/ref.v" "${sources[@]}" "$@" \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }
cp "$synthesized" "$work/synth/in/net.v"
cp -r "$stages" "$work/synth/in/stages"
cp "$synthesized" "$work/routed/in/golden.v"
cp "$routed" "$work/routed/in/net.v"

# UNKNOWN VALUES
# Reads past the end of an array are x in the RTL and any value in the netlist, so where the
# reference holds such x the netlist may take any value there. The pass line names it.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/synth/in/findings.txt"; then
  golden_x=dont_care
fi

# JOBS
# The routed netlist is proved in two steps, because one proof against the RTL ran out of time.
# The synthesized netlist is proved against the RTL with the stages of synthesis as hints, and the
# routed netlist against the synthesized one register by register, since the router adds buffers
# and resizes cells but moves no register. The macros are read from their Liberty views rather
# than the reference's box file, because the stages name them too and are not read without a
# definition.
cat > "$work/synth/job.yaml" <<JOB
input_paths: ['in/ref.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
search: ${EQUIV_SEARCH:-moved}
budget_wall_s: $EQUIV_WALL
threads: 2
report_json: 'report.json'
log_file: 'equiv.log'
JOB

cat > "$work/routed/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
registers: paired
clock: ['clk_i']
budget_wall_s: $EQUIV_WALL
threads: 2
report_json: 'report.json'
log_file: 'equiv.log'
JOB

# RUNS
# Only exit 0 is a pass. Exit 2 (no answer within the budget) fails like a difference.
run_job() {
  local name=$1 what=$2 status=0 start
  start=$(date +%s)
  (cd "$work/$name" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
  tail -5 "$work/$name/run.log"
  case $status in
    0) echo "equivalence: $what proved in $(( $(date +%s) - start )) s" ;;
    1) echo "equivalence: $what differ" ;;
    2) echo "equivalence: $what, no answer within $EQUIV_WALL s" ;;
    *) echo "equivalence: $what, the checker stopped with exit $status" ;;
  esac
  return $status
}

failed=0
run_job routed "routed netlist against synthesized netlist" || failed=1
run_job synth "synthesized netlist against RTL (golden_x $golden_x)" || failed=1
exit $failed
