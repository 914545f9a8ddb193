#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

table=mutants/table.tsv
enabled=mutants/enabled.txt
waivers=mutants/waivers.txt
timeout_s=${MUTANT_TIMEOUT:-600}

rows() {
  [ -f "$table" ] || return 0
  awk -F'\t' '!/^#/ && $1 != "id" && NF' "$table"
}

enabled_units() {
  [ -f "$enabled" ] || return 0
  awk '!/^#/ && NF { print $1 }' "$enabled"
}

field() {
  awk -F'\t' -v id="$1" -v column="$2" '!/^#/ && $1 == id { print $column; exit }' "$table"
}

record() {
  local status=$1 name=$2 raw=$3 detail=$4 out=$5 log=${6:-}
  mkdir -p "$(dirname "$out")"
  printf '%s\t%s\t%s\t%s\n' "$status" "$name" "$raw" "$detail" > "$out"
  printf '%-6s %s  %s\n' "$status" "$name" "$detail"
  if [ "$status" = FAIL ] && [ -n "$log" ] && [ -f "$log" ]; then
    tail -n 15 "$log" | sed 's/^/       | /'
  fi
}

# ROWS OF ENABLED UNITS
if [ "${1:-}" = --list ]; then
  units=" $(enabled_units | tr '\n' ' ') "
  rows | while IFS= read -r row; do
    id=${row%%$'\t'*}
    unit=$(printf '%s\n' "$row" | cut -f2)
    if [[ "$units" == *" $unit "* ]]; then echo "$id"; fi
  done
  exit 0
fi

# TABLE AND WAIVER CHECK
if [ "${1:-}" = --check ]; then
  out=$2
  problems=()
  units=$(enabled_units | wc -l)
  if [ "$units" -gt 0 ] && [ ! -f "$table" ]; then
    problems+=("$enabled names units but $table does not exist")
  fi
  for unit in $(enabled_units); do
    if ! rows | cut -f2 | grep -qx "$unit"; then
      problems+=("enabled unit $unit has no row")
    fi
  done
  waived=0
  if [ -f "$waivers" ]; then
    while read -r id reason; do
      [ -z "$id" ] || [[ "$id" == \#* ]] && continue
      waived=$((waived + 1))
      [ -n "$reason" ] || problems+=("waiver of mutant $id gives no reason")
      [ -n "$(field "$id" 1 2>/dev/null)" ] || problems+=("waiver names mutant $id, which is not in the table")
    done < "$waivers"
  fi
  [ "$waived" -le 2 ] || problems+=("$waived waived mutants, at most 2 are allowed")
  if [ ${#problems[@]} -eq 0 ]; then
    record PASS mutants:table PASS "$(rows | wc -l) rows, $(bash "$0" --list | wc -l) enabled, $waived waived" "$out"
  else
    record FAIL mutants:table FAIL "$(IFS=';'; echo "${problems[*]}")" "$out"
  fi
  exit 0
fi

# ONE MUTANT
if [ $# -lt 1 ]; then
  echo "usage: mutants/run.sh --list | --check RESULT | ID [RESULT]" >&2
  exit 2
fi
id=$1
out=${2:-build/mutants/$id.result}
name=mutant:$id
file=$(field "$id" 3)
line=$(field "$id" 4)
old=$(field "$id" 7)
new=$(field "$id" 8)
test=$(field "$id" 9)
if [ -z "$file" ] || [ -z "$test" ]; then
  record FAIL "$name" MISSING "no row $id in $table" "$out"
  exit 0
fi

copy=build/mutants/$id
rm -rf "$copy"
mkdir -p "$copy"
tar -cf - --exclude=./build --exclude=./.git . | tar -xf - -C "$copy"

current=$(sed -n "${line}p" "$copy/$file")
indent=${current%%[![:space:]]*}
stripped=${current#"$indent"}
stripped=${stripped%"${stripped##*[![:space:]]}"}
if [ "$stripped" != "$old" ]; then
  record FAIL "$name" GONE "line $file:$line no longer reads as drawn, so the row leaves the table" "$out"
  exit 0
fi
if [ -n "$new" ]; then replacement="$indent$new"; else replacement=""; fi
REPLACEMENT="$replacement" awk -v number="$line" 'NR == number { print ENVIRON["REPLACEMENT"]; next } { print }' \
  "$copy/$file" > "$copy/$file.mutant"
mv "$copy/$file.mutant" "$copy/$file"

case "$test" in
  top:* | verilator:*) result="$copy/build/test/${test/://}.result" ;;
  *) result="$copy/build/test/unit/${test/://}.result" ;;
esac
log=$copy/run.log
(
  unset MAKEFLAGS MFLAGS MAKELEVEL
  make -C "$copy" test-one TEST="$test" TEST_TIMEOUT="$timeout_s" JOBS=1
) > "$log" 2>&1 || true
raw=$(cut -f3 "$result" 2>/dev/null || echo MISSING)

where="$file:$line by $test"
case "$raw" in
  FAIL) record PASS "$name" KILLED "killed, $where" "$out" ;;
  PASS)
    reason=$(awk -v id="$id" '$1 == id { $1 = ""; sub(/^ +/, ""); print; exit }' "$waivers" 2>/dev/null || true)
    if [ -n "$reason" ]; then
      record PASS "$name" SURVIVED "survived, waived: $reason" "$out"
    else
      record FAIL "$name" SURVIVED "survived, $where" "$out" "$log"
    fi
    ;;
  BUILD) record FAIL "$name" BUILD "build error is no kill, so the row leaves the table, $where" "$out" "$log" ;;
  TIMEOUT) record FAIL "$name" TIMEOUT "wall-clock time-out after $timeout_s s is no kill, $where" "$out" "$log" ;;
  *) record FAIL "$name" MISSING "test $test did not run ($raw), $where" "$out" "$log" ;;
esac
