#!/bin/sh
# Run one configuration and compare the verdict with its expect line.
set -u
config=$1
build=$2
limit=$3
threads=${4:-2}
name=$(basename "$config" .m)
case $name in
  bank*) model=bank.m ;;
  *) model=epoch.m ;;
esac
expect=$(sed -n 's/^-- expect: //p' "$config")
log=$build/$name.log

cat "$config" "$model" > "$build/$name.m" || exit 1
rumur --quiet --deadlock-detection off --threads "$threads" --output "$build/$name.c" "$build/$name.m" || exit 1
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || exit 1

start=$(date +%s)
timeout "$limit" "$build/$name" > "$log" 2>&1
status=$?
seconds=$(( $(date +%s) - start ))
states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$log" | tail -n 1)

if [ $status -eq 124 ]; then
  echo "$name: FAIL, no verdict within $limit s"
  exit 1
fi
if [ "$expect" = "No error found." ]; then
  if [ $status -eq 0 ] && grep -q "No error found." "$log"; then
    echo "$name: pass, $states states in $seconds s"
    exit 0
  fi
else
  if [ $status -ne 0 ] && grep -qF "$expect" "$log"; then
    echo "$name: pass, expected counterexample found, $states states in $seconds s"
    exit 0
  fi
fi
echo "$name: FAIL, expected '$expect', see $log"
exit 1
