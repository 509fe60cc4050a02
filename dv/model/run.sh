#!/bin/sh
# Usage: dv/model/run.sh [build-dir]
# Checks each queue protocol model, then checks that each negative variant fails with its expected message.

set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build_dir=${1:-${MODEL_BUILD_DIR:-$model_dir/../../build/model}}
time_limit=${MODEL_TIME_LIMIT:-600}
mkdir -p "$build_dir" || exit 1
build_dir=$(cd "$build_dir" && pwd)

for tool in rumur gcc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (apt-get install -y rumur gcc coreutils)"
    exit 1
  fi
done

passed=0
failed=0

# BUILD AND RUN ONE MODEL
# $1 source, $2 name, $3 threads; leaves the log in $build_dir/$2.log and sets run_status
check() {
  source=$1
  name=$2
  threads=$3
  log=$build_dir/$name.log
  run_status=generate
  rumur --quiet --pack-state off --deadlock-detection stuck --threads "$threads" --colour off \
    --output "$build_dir/$name.c" "$source" >"$log" 2>&1 || return
  run_status=compile
  gcc -O2 -mcx16 -o "$build_dir/$name" "$build_dir/$name.c" -lpthread >>"$log" 2>&1 || return
  start=$(date +%s)
  timeout "$time_limit" "$build_dir/$name" >>"$log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, \([0-9][0-9]*\) rules fired.*/\1 states, \2 rules/p' "$log" | tail -n 1)
  if [ "$code" -eq 124 ]; then
    run_status=timeout
  elif grep -q "No error found" "$log" && [ "$code" -eq 0 ]; then
    run_status=pass
  elif grep -q "error(s) found" "$log"; then
    run_status=error
  else
    run_status=crash
  fi
}

report() {
  printf '%-28s %-8s %-34s %4ss  %s\n' "$1" "$2" "${states:-no count}" "${seconds:-0}" "$3"
}

# MODELS OF THE DESIGN
for model in unv_queue_msgs unv_queue_pipe unv_queue_db; do
  states=
  seconds=
  check "$model_dir/$model.m" "$model" 2
  if [ "$run_status" = pass ]; then
    passed=$((passed + 1))
    report "$model" pass ""
  else
    failed=$((failed + 1))
    report "$model" FAIL "$run_status, see $build_dir/$model.log"
    grep -m 1 -E "failed|deadlock|liveness" "$build_dir/$model.log"
  fi
done

# NEGATIVE VARIANTS
# model, variant, size overrides (sed script), expected message
while IFS='|' read -r model variant sizes expected; do
  [ -n "$model" ] || continue
  name=${model}_v$variant
  sed -e "s/^  VARIANT: 0;/  VARIANT: $variant;/" -e "$sizes" "$model_dir/$model.m" >"$build_dir/$name.m"
  states=
  seconds=
  check "$build_dir/$name.m" "$name" 1
  if [ "$run_status" = error ] && grep -q "$expected" "$build_dir/$name.log"; then
    passed=$((passed + 1))
    report "$name" caught "$expected"
  else
    failed=$((failed + 1))
    report "$name" MISSED "$run_status, expected \"$expected\", see $build_dir/$name.log"
  fi
done <<'VARIANTS'
unv_queue_msgs|1||interrupt passed its CQE
unv_queue_msgs|2||SQ head reported past an SQE
unv_queue_msgs|3||CQE visible before its data
unv_queue_pipe|1||CQE lands on a slot the host owns
unv_queue_pipe|2||SQ slot fetched past the written tail
unv_queue_pipe|3||fetch head within the written tail
unv_queue_pipe|4||no completion waits for a CQ slot
unv_queue_db|1||CQ head doorbell checked against an old head
unv_queue_db|2||CQ head doorbell checked against an old head
unv_queue_db|3||CQ head doorbell checked against an old head
VARIANTS

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
