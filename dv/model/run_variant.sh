#!/usr/bin/env bash
# ============================================================================
# run_variant.sh : build and check one model variant
# ============================================================================
#
# usage: run_variant.sh MODEL NAME EXPECT [CONST=VALUE ...]
# EXPECT is "pass", or the text of the property that must fail.

set -u

model=$1
name=$2
expect=$3
shift 3

build=${MODEL_BUILD:-build/model}
threads=${MODEL_THREADS:-2}
limit=${MODEL_LIMIT:-300}
rumur=${RUMUR:-rumur}
cc=${MODEL_CC:-cc}

mkdir -p "$build"
src="$build/$name.m"
log="$build/$name.log"
summary="$build/summary.txt"

fail() {
  printf '%-24s FAIL  %s\n' "$name" "$1" | tee -a "$summary"
  exit 1
}

command -v "$rumur" > /dev/null || fail "rumur not found"

# variant copy with its constants set
cp "$model" "$src"
for setting in "$@"; do
  key=${setting%%=*}
  value=${setting#*=}
  grep -q "^  $key *: .*;" "$src" || fail "no constant $key"
  sed -i "s/^  $key *: .*;/  $key : $value;/" "$src"
done

"$rumur" --quiet --threads "$threads" --deadlock-detection off --pack-state off \
  --output "$build/$name.c" "$src" || fail "rumur"
"$cc" -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || fail "cc"

start=$(date +%s)
timeout "$limit" "$build/$name" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
[ $status -eq 124 ] && fail "time limit of $limit s"

states=$(sed -n 's/^\s*\([0-9]*\) states, .*/\1/p' "$log" | tail -1)
[ -n "$states" ] || fail "no state count in $log"

if [ "$expect" = pass ]; then
  grep -q 'No error found' "$log" || fail "expected pass, see $log"
  [ $status -eq 0 ] || fail "exit status $status"
  result="pass"
else
  grep -q '^\s*1 error(s) found' "$log" || fail "expected one counterexample, see $log"
  failed=$(grep -A3 'error trace for the error' "$log" | grep -m1 -E 'failed|Assertion')
  case "$failed" in
    *"$expect"*) ;;
    *) fail "wrong property: $failed" ;;
  esac
  steps=$(grep -c '^Rule ' "$log")
  result="counterexample, $steps rules"
fi

printf '%-24s OK    %10s states %5s s  %s\n' "$name" "$states" "$seconds" "$result" | tee -a "$summary"
