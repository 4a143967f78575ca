#!/usr/bin/env bash
# ============================================================================
# run_model.sh
# Check one model configuration with rumur
# ============================================================================
#
# run_model.sh MODEL CONFIG BUILD LIMIT EXPECT [NAME=VALUE ...]
#
# EXPECT is pass (no error may be found) or fail (an error must be found,
# and when MESSAGE is set it must be that error).
# Every NAME=VALUE replaces the value of one constant of the model and must
# match exactly one declaration.

set -u

model=$1
config=$2
build=$3
limit=$4
expect=$5
shift 5

rumur_bin=${RUMUR:-rumur}
cc_bin=${CC:-cc}
cflags=${CFLAGS:--O2 -mcx16}

fail() {
  echo "$config: FAIL, $*"
  exit 1
}

command -v "$rumur_bin" > /dev/null || fail "$rumur_bin not found"
[[ -f $model ]] || fail "$model not found"
mkdir -p "$build" || fail "cannot make $build"

# Constants
source_file=$build/$config.m
cp "$model" "$source_file" || fail "cannot copy $model"
for setting in "$@"; do
  name=${setting%%=*}
  value=${setting#*=}
  count=$(grep -cE "^  $name +: [^;]+;" "$source_file")
  [[ $count -eq 1 ]] || fail "constant $name found $count times"
  sed -i -E "s/^(  $name +: )[^;]+;/\1$value;/" "$source_file"
done

# Build, one thread where a counterexample is wanted so that the search is
# breadth first and the trace is a shortest one
threads=()
[[ $expect != fail ]] || threads=(--threads 1)
"$rumur_bin" --deadlock-detection stuck --max-errors 1 "${threads[@]}" \
  --output "$build/$config.c" "$source_file" > "$build/$config.rumur.log" 2>&1 ||
  fail "rumur did not translate the model, see $build/$config.rumur.log"
# shellcheck disable=SC2086
"$cc_bin" $cflags -o "$build/$config" "$build/$config.c" -lpthread ||
  fail "the verifier did not compile"

# Run
log=$build/$config.log
start=$(date +%s)
status=0
timeout "$limit" "$build/$config" > "$log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
[[ $status -ne 124 ]] || fail "past $limit s, see $log"

states=$(grep -oE '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
found=$(grep -A2 'error trace for' "$log" | sed -n 3p | sed -E 's/^[[:space:]]+//')
depth=$(grep -cE '^Rule .* fired\.$' "$log")

case $expect in
  pass)
    if [[ $status -ne 0 ]] || ! grep -q 'No error found' "$log" || [[ -z $states ]]; then
      [[ -z $found ]] || echo "$config: $found"
      fail "status $status, see $log"
    fi
    echo "$config: PASS, $states, ${seconds} s"
    ;;
  fail)
    if [[ -z $found ]]; then
      fail "no counterexample, status $status, see $log"
    fi
    if [[ -n ${MESSAGE:-} && $found != "$MESSAGE" ]]; then
      fail "counterexample \"$found\" instead of \"$MESSAGE\", see $log"
    fi
    echo "$config: counterexample as expected, \"$found\" at depth $depth, ${seconds} s"
    ;;
  *)
    fail "expectation $expect is neither pass nor fail"
    ;;
esac
