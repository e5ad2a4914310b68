#!/usr/bin/env bash
# Replay protocol model checks

set -u

model_dir="$(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)"
build_dir="${1:-build/model}"
time_limit=300
cc="${CC:-cc}"
failures=0

# Check the tools
if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL: rumur not found; install it with: apt-get install rumur"
  exit 1
fi
if ! command -v "$cc" >/dev/null 2>&1; then
  echo "FAIL: C compiler '$cc' not found"
  exit 1
fi
mkdir -p "$build_dir" || exit 1
echo "$(rumur --version 2>&1 | head -n 1), build folder $build_dir"

# Generate, compile and run one model
#   name, source, expected ("pass" or the text of the expected violation)
check_model() {
  local name="$1"
  local source="$2"
  local expected="$3"
  local log="$build_dir/$name.log"
  local status

  echo "[$name] generating and compiling"
  if ! rumur --quiet --deadlock-detection stuck --output "$build_dir/$name.c" "$source" \
      >"$build_dir/$name.gen.log" 2>&1; then
    echo "[$name] FAIL: rumur could not generate the verifier"
    cat "$build_dir/$name.gen.log"
    failures=$((failures + 1))
    return
  fi
  if ! "$cc" -std=gnu11 -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread \
      >"$build_dir/$name.cc.log" 2>&1; then
    echo "[$name] FAIL: the verifier does not compile"
    cat "$build_dir/$name.cc.log"
    failures=$((failures + 1))
    return
  fi

  echo "[$name] checking (limit ${time_limit} s)"
  local start=$SECONDS
  timeout "$time_limit" "$build_dir/$name" >"$log" 2>&1
  status=$?
  local elapsed=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1)

  if [ "$status" -eq 124 ]; then
    echo "[$name] FAIL: timed out after ${time_limit} s"
    failures=$((failures + 1))
    return
  fi
  if [ -z "$states" ]; then
    echo "[$name] FAIL: no result in $log (exit status $status)"
    failures=$((failures + 1))
    return
  fi

  if [ "$expected" = "pass" ]; then
    if [ "$status" -eq 0 ] && grep -q 'No error found' "$log"; then
      echo "[$name] PASS: $states, ${elapsed} s"
    else
      echo "[$name] FAIL: $states, ${elapsed} s"
      grep -A 2 -E 'error trace for|not hit' "$log" | head -n 20
      failures=$((failures + 1))
    fi
  else
    if [ "$status" -ne 0 ] && grep -A 2 'error trace for' "$log" | grep -qF "$expected"; then
      echo "[$name] PASS: expected violation \"$expected\" found, $states, ${elapsed} s"
    else
      echo "[$name] FAIL: expected violation \"$expected\" not found (exit status $status)"
      grep -A 2 -E 'error trace for|not hit' "$log" | head -n 20
      failures=$((failures + 1))
    fi
  fi
}

# Derive a variant of a model by its constants
make_variant() {
  local source="$1"
  local target="$2"
  shift 2
  sed "$@" "$source" >"$target"
}

check_model replay_msg "$model_dir/replay_msg.m" pass
check_model replay_pipe "$model_dir/replay_pipe.m" pass
check_model replay_drift "$model_dir/replay_drift.m" pass

# Free-running timer on a fast clock
make_variant "$model_dir/replay_drift.m" "$build_dir/replay_drift_free.m" \
  -e 's/ANCHOR_ENABLE: true;/ANCHOR_ENABLE: false;/' \
  -e 's/SLOW_SLIPS: true;/SLOW_SLIPS: false;/'
check_model replay_drift_free "$build_dir/replay_drift_free.m" \
  "good first transmission erased"

# Anchored timer after gaps long enough for up to three slips, which it must realign
make_variant "$model_dir/replay_drift.m" "$build_dir/replay_drift_gap.m" \
  -e 's/MAX_LOSS_RUN: 1;/MAX_LOSS_RUN: 9;/'
check_model replay_drift_gap "$build_dir/replay_drift_gap.m" pass

# Four slips of a fast clock in one gap put the timer past the first packet's deadline
make_variant "$model_dir/replay_drift.m" "$build_dir/replay_drift_long_gap.m" \
  -e 's/SLOW_SLIPS: true;/SLOW_SLIPS: false;/' \
  -e 's/MAX_LOSS_RUN: 1;/MAX_LOSS_RUN: 12;/'
check_model replay_drift_long_gap "$build_dir/replay_drift_long_gap.m" \
  "good first transmission erased"

if [ "$failures" -ne 0 ]; then
  echo "model checks: $failures failed"
  exit 1
fi
echo "model checks: all passed"
