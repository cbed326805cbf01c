#!/bin/sh
# run one proof and write its result line: run_proof.sh NAME OUTDIR, where NAME is a .sby file
# or FILE.TASK for one task of a file with tasks
name=$1
mkdir -p "$2"
out=$(cd "$2" && pwd)
cd "$(dirname "$0")" || exit 1
sby_file=${name%%.*}.sby
task=
case $name in *.*) task=${name#*.} ;; esac
start=$(date +%s)
rm -rf "$out/$name" "$out/$name.result"
${SBY:-sby} -f -d "$out/$name" "$sby_file" $task >"$out/$name.log" 2>&1
result=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null)
[ -n "$result" ] || result=ERROR
if grep -q '^mode bmc' "$sby_file"; then
  bound="depth $(sed -n 's/^depth //p' "$sby_file")"
elif grep -q '^smtbmc' "$sby_file"; then
  bound="unbounded, k-induction depth $(sed -n 's/^depth //p' "$sby_file")"
else
  bound=unbounded
fi
# a reach run passes when its assertion fails, at the step of the trace, and only when that
# step lies within the depth of the bank proof of the nine invariants (steps 0 to depth - 1), or
# at any step when that proof is unbounded
if grep -q '^expect fail' "$sby_file"; then
  proof_depth=$(sed -n 's/^depth //p' bank_prove.sby)
  proof_bound="bank proof's depth $proof_depth"
  if grep -q '^mode prove' bank_prove.sby; then
    proof_depth=unbounded
    proof_bound="unbounded bank proof"
  fi
  step=$(sed -n 's/.*failed assertion .* step \([0-9]*\)$/\1/p' "$out/$name.log" | head -n 1)
  bound="depth $(${SBY:-sby} --dumpcfg "$sby_file" $task | sed -n 's/^depth //p') searched"
  case $result in
    FAIL)
      if [ -z "$step" ] || [ -z "$proof_depth" ]; then
        result=ERROR
      elif [ "$proof_depth" = unbounded ] || [ "$step" -lt "$proof_depth" ]; then
        result="PASS reached in step $step, within the"
        bound=$proof_bound
      else
        result="FAIL reached in step $step, beyond the"
        bound=$proof_bound
      fi
      ;;
    PASS) result="FAIL not reached within" ;;
  esac
fi
echo "formal $name: $result $bound ($(($(date +%s) - start)) s)" >"$out/$name.result"
