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
# step lies within the depth of the bank proof (steps 0 to depth - 1)
if grep -q '^expect fail' "$sby_file"; then
  proof_depth=$(sed -n 's/^depth //p' bank.sby)
  step=$(sed -n 's/.*failed assertion .* step \([0-9]*\)$/\1/p' "$out/$name.log" | head -n 1)
  case $result in
    FAIL)
      if [ -n "$step" ] && [ "$step" -lt "$proof_depth" ]; then
        result="PASS reached in step $step, within the bank proof's"
        bound="depth $proof_depth"
      elif [ -n "$step" ]; then
        result="FAIL reached in step $step, beyond the bank proof's"
        bound="depth $proof_depth"
      else
        result=ERROR
      fi
      ;;
    PASS) result="FAIL not reached within" ;;
  esac
fi
echo "formal $name: $result $bound ($(($(date +%s) - start)) s)" >"$out/$name.result"
