#!/bin/sh
# usage: plant.sh BUG.sed BUILD_DIR
# Applies one deliberate test bug to a copy of its model and passes only if the checker fails on the
# expected property. The committed models are never changed.
bug=$1
out=$2
name=$(basename "$bug" .sed)
model=$(sed -n 's/^# model: //p' "$bug")
mkdir -p "$out"
copy="$out/$name.m"
sed -f "$bug" "$model" > "$copy"
if cmp -s "$model" "$copy"; then
  echo "$name: FAIL, the patch does not change $model"
  exit 1
fi
if "$(dirname "$0")/check.sh" "$copy" "$out" > "$out/$name.run" 2>&1; then
  echo "$name: FAIL, survived ($(cat "$out/$name.run"))"
  exit 1
fi
found=$(sed -n '/error trace for the error/{n;n;p;q;}' "$out/$name.log" | sed 's/^[[:space:]]*//')
# a bug file may name more than one property, as the two checker threads can reach different traces first
sed -n 's/^# expect: //p' "$bug" | while read -r expect; do
  case $found in
    *"$expect"*) exit 1 ;;
  esac
done
if [ $? -eq 1 ]; then
  depth=$(grep -c ' fired\.$' "$out/$name.log")
  echo "$name: caught by \"$found\" after $depth steps"
else
  echo "$name: FAIL, expected $(sed -n 's/^# expect: //p' "$bug" | paste -sd/), got \"${found:-no error trace}\""
  exit 1
fi
