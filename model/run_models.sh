#!/bin/sh
# ============================================================================
# run_models.sh : check the protocol models and their fix switches
# ============================================================================
set -eu

out=${1:-build/model}
limit=300
mkdir -p "$out"

# Build one model file and run it, leaving the verifier's output in a log
check() {
  name=$1
  source=$2
  rumur --deadlock-detection stuck "$source" -o "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  start=$(date +%s.%N)
  timeout $limit "$out/$name" > "$out/$name.log" 2>&1 || true
  end=$(date +%s.%N)
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states,.*/\1/p' "$out/$name.log")
  seconds=$(printf '%.2f' "$(echo "$end - $start" | bc)")
  echo "$name: $states states, $seconds s"
}

status=0

# Models as specified
for model in message pipeline; do
  check "$model" "model/$model.m"
  if ! grep -q 'No error found' "$out/$model.log"; then
    echo "$model: FAILED, see $out/$model.log"
    status=1
  fi
done

# Each fix switched off must give a counterexample, or the model misses it
for switch in message:LATCH_MISMATCH message:DROP_UNISSUED \
              message:SLOT_KEEPS_ERROR message:HELD_ON_SLOT_PC \
              pipeline:SLOT_AT_COMPARE pipeline:STORE_WITH_RECORD \
              pipeline:DROP_UNISSUED; do
  model=${switch%%:*}
  constant=${switch#*:}
  name="${model}_no_$(echo "$constant" | tr 'A-Z' 'a-z')"
  sed "s/^\( *$constant *:\) *true;/\1 false;/" "model/$model.m" > "$out/$name.m"
  if ! grep -q "^ *$constant *: false;" "$out/$name.m"; then
    echo "$name: switch not found"
    status=1
    continue
  fi
  check "$name" "$out/$name.m"
  finding=$(grep -m 1 -o 'Assertion failed.*: .*\|liveness property .* violated\|deadlock' \
            "$out/$name.log" | sed 's/.*[0-9]: //' || true)
  if [ -z "$finding" ]; then
    echo "$name: no counterexample found"
    status=1
  else
    echo "$name: counterexample, $finding"
  fi
done

if [ $status -eq 0 ]; then
  echo PASS
fi
exit $status
