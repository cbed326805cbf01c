#!/bin/sh
# run one proof and write its result line: run_proof.sh NAME OUTDIR
name=$1
mkdir -p "$2"
out=$(cd "$2" && pwd)
cd "$(dirname "$0")" || exit 1
sby_file=$name.sby
start=$(date +%s)
rm -rf "$out/$name" "$out/$name.result"
${SBY:-sby} -f -d "$out/$name" "$sby_file" >"$out/$name.log" 2>&1
result=$(cut -d' ' -f1 "$out/$name/status" 2>/dev/null)
[ -n "$result" ] || result=ERROR
if grep -q '^mode bmc' "$sby_file"; then
  bound="depth $(sed -n 's/^depth //p' "$sby_file")"
else
  bound=unbounded
fi
echo "formal $name: $result $bound ($(($(date +%s) - start)) s)" >"$out/$name.result"
