#!/usr/bin/env bash
# tools/synth_check.sh LOG MARGIN [SDC]
set -u
log=$1
margin=${2:-0}
sdc=${3:-}

fail() {
  echo "synthesis failed: $* ($log)" >&2
  exit 1
}

[[ -s $log ]] || fail "no log"

# CONSTRAINT WARNINGS
# A port delay against a reference pin warns once a line (SDC-002) and is kept. Any other SDC
# warning is a constraint that was dropped or a part of the design left untimed.
dropped=$(grep -E '\[SDC-[0-9]+\]' "$log" \
  | grep -Ev '\[SDC-002\] [^ ]+: set_(in|out)put_delay: -reference_pin is read as the clock at that pin$' \
  | head -1)
[[ -z $dropped ]] || fail "constraint not applied: ${dropped#*] }"

# MARGIN
applied=$(sed -n 's/^setup margin \([0-9.]*\) ns, taken from every path before its slack$/\1/p' "$log")
[[ $(wc -w <<< "$applied") == 1 ]] || fail "not exactly one line with the setup margin applied"
awk -v a="$applied" -v m="$margin" 'BEGIN { exit !(a + 0 == m + 0) }' \
  || fail "setup margin $applied ns applied, $margin ns asked"

# RESULT NOTE
# The margin is a setup uncertainty on every clock, so a met clock in FLOW-040 is a met margin.
[[ $(grep -c '\[FLOW-040\]' "$log") == 1 ]] || fail "not exactly one result note (FLOW-040)"
note=$(grep '\[FLOW-040\]' "$log")
pattern='; the clock of ([0-9.]+) ns is (met with ([0-9.]+) ns to spare|missed by ([0-9.]+) ns),'
[[ $note =~ $pattern ]] || fail "result note not understood: $note"
clock=${BASH_REMATCH[1]}
missed=${BASH_REMATCH[4]}
[[ -z $missed ]] \
  || fail "the clock of $clock ns with $margin ns of setup margin is missed by $missed ns"
[[ $note != *missed* ]] || fail "result note not understood: $note"

# CLOCK
# gatesyn relaxes a clock that one path misses by far (FLOW-042), and the note then gives the
# relaxed period, so the note's clock must be the constraints' period, which it rounds to 10 ps.
! grep -q '\[FLOW-042\]' "$log" || fail "clock relaxed: $(grep -m1 '\[FLOW-042\]' "$log")"
if [[ -n $sdc ]]; then
  periods=$(sed -n 's/^create_clock .*-period \([0-9.]*\) .*/\1/p' "$sdc")
  [[ $(wc -w <<< "$periods") == 1 ]] || fail "not exactly one clock period in $sdc"
  [[ $(printf '%.2f' "$periods") == $(printf '%.2f' "$clock") ]] \
    || fail "the result note times a clock of $clock ns, the constraints give $periods ns"
fi
