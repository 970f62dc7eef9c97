#!/bin/bash
# tools/equiv_unit.sh WORKDIR TOP REF_FILELIST CFG NETLIST STAGES MACRO_MODEL..
set -euo pipefail

work=$1
top=$2
reflist=$(realpath "$3")
cfg=$4
netlist=$(realpath "$5")
stages=$(realpath "$6")
shift 6
cells=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
sram=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_sram/lib

# INPUTS
# The checker refuses inputs in its working folder and paths through links, so the inputs are
# copied one folder below it. The reference is written from the RTL of REF_FILELIST, which may be
# another commit's, and the macros stay black boxes compared at their pins.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
boxes=()
libraries="'$cells'"
for model in "$@"; do
  macro=$(basename "$model" .sv)
  boxes+=(--blackbox "$macro")
  libraries+=", '$sram/${macro}_typ_1p20V_25C.lib'"
done
mapfile -t sources < <(grep -v '^\s*$' "$reflist")
gatesyn ref --top "$top" -D SRG_SRAM_MACROS "-GCFG=$cfg" "${boxes[@]}" \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" "${sources[@]}" "$@" \
  > "$work/ref.log" 2>&1 || { tail -20 "$work/ref.log"; exit 1; }
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

# UNKNOWN VALUES
# As in equiv_top.sh, an x of the reference may take any value only where the findings name one,
# and the pass line then says so.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
fi

# JOB
# The netlist is proved against the reference with its registers free (not paired by name) and the
# stages of its synthesis as hints. A unit split into modules renames every register, so the
# search under moved finds none of the reference's registers and ends without an answer (exit 2).
# The search therefore takes all registers.
cat > "$work/job.yaml" <<JOB
input_paths: ['in/ref.v', 'in/net.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libraries]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk_i']
hints: ['in/stages']
search: ${EQUIV_SEARCH:-all}
budget_wall_s: $EQUIV_WALL
budget_rss_gb: ${EQUIV_MEMORY:-8}
threads: 2
report_json: 'report.json'
log_file: 'equiv.log'
JOB

# RUN
# Only exit 0 is a pass. Exit 2 (no answer within the budget) fails like a difference.
status=0
start=$(date +%s)
(cd "$work" && /usr/bin/time -f '%e s wall, %U s user, %M KB peak' -o time.txt \
  eqcheck --config job.yaml > run.log 2>&1) || status=$?
tail -5 "$work/run.log"
cat "$work/time.txt"
case $status in
  0) echo "equivalence: $top proved equal to the reference in $(( $(date +%s) - start )) s" ;;
  1) echo "equivalence: $top differs from the reference" ;;
  2) echo "equivalence: $top, no answer within $EQUIV_WALL s" ;;
  *) echo "equivalence: $top, the checker stopped with exit $status" ;;
esac
exit $status
