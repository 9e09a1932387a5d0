#!/bin/sh
# usage: check.sh MODEL.m BUILD_DIR
set -e
model=$1
out=$2
name=$(basename "$model" .m)
# The pipeline clock is always enabled, so a deadlock there is a state that only repeats itself. The checker
# misses such states while it records scalarset schedules, so the pipeline runs without them.
case $name in
  *pipe*) deadlock=stuttering schedules="--scalarset-schedules off" ;;
  *) deadlock=stuck schedules= ;;
esac
mkdir -p "$out"
rumur --quiet --threads "${MODEL_THREADS:-2}" --deadlock-detection "$deadlock" $schedules --output "$out/$name.c" "$model"
cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
start=$(date +%s)
set +e
timeout "${MODEL_TIMEOUT:-300}" "$out/$name" > "$out/$name.log" 2>&1
status=$?
set -e
end=$(date +%s)
summary=$(grep -E '^[[:space:]]*[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -n 1 | sed 's/^[[:space:]]*//')
echo "$name: ${summary:-no summary}, wall $((end - start)) s, exit $status"
exit $status
