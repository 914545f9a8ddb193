#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/.."

table=mutants/table.tsv
enabled=mutants/enabled.txt
waivers=mutants/waivers.txt
timeout_s=${MUTANT_TIMEOUT:-600}
proof_timeout_s=${MUTANT_PROOF_TIMEOUT:-1200}
work=${MUTANT_BUILD:-build/mutants}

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
  while IFS=$'\t' read -r id test; do
    case "$test" in
      eqy:*) [ -f "${test#eqy:}" ] || problems+=("mutant $id names ${test#eqy:}, which does not exist") ;;
      elab:full | elab:small | top:* | verilator:*) ;;
      *:[0-9]*) [ -d "dv/unit/${test%%:*}" ] || problems+=("mutant $id names test $test, which has no testbench") ;;
      *) problems+=("mutant $id names test $test of no known kind") ;;
    esac
  done < <(rows | cut -f1,9)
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
out=${2:-$work/$id.result}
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

# The drawn line moves when lines above it change, so it is followed through
# every edit since the commit that added the row. A line inside an edit is
# gone, and a change of indentation alone is no edit, as in the text compare.
drawn=$line
since=$(git log --reverse --format=%H -S"$id"$'\t'"$(field "$id" 2)"$'\t'"$file"$'\t'"$line"$'\t' -- "$table" \
  2>/dev/null | head -n 1 || true)
if [ -n "$since" ] && git cat-file -e "$since:$file" 2>/dev/null; then
  line=$(git diff -U0 -w "$since" -- "$file" | awk -v target="$drawn" '
    /^@@ / {
      split($2, before, ",")
      split($3, after, ",")
      start = -before[1]
      count = (2 in before) ? before[2] : 1
      added = (2 in after) ? after[2] : 1
      if (count > 0 && target >= start && target < start + count) gone = 1
      else if ((count > 0 && start + count - 1 < target) || (count == 0 && start < target)) shift += added - count
    }
    END { print gone ? 0 : target + shift }')
fi
if [ "$line" = 0 ]; then
  record FAIL "$name" GONE "line $file:$drawn was edited since the row was drawn, so the row leaves the table" "$out"
  exit 0
fi

copy=$work/$id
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

where="$file:$line by $test"
if [ "$line" != "$drawn" ]; then where="$file:$line (drawn at line $drawn) by $test"; fi
log=$copy/run.log

waiver_of() {
  awk -v id="$1" '$1 == id { $1 = ""; sub(/^ +/, ""); print; exit }' "$waivers" 2>/dev/null || true
}

# EQUIVALENCE PROOF
# The proof runs in a folder that holds the copy with the line restored as
# gold/ and the mutated copy as gate/, so a configuration names both sides by
# those prefixes. Gold is not read from the working tree, which may change
# while the proof runs.
if [[ "$test" == eqy:* ]]; then
  config=${test#eqy:}
  if [ ! -f "$config" ]; then
    record FAIL "$name" MISSING "proof configuration $config not found, $where" "$out"
    exit 0
  fi
  if ! awk '/^\[/ { section = $1 } section == "[gate]"' "$config" | grep -qF "gate/$file"; then
    record FAIL "$name" MISSING "$config does not read gate/$file, so it cannot prove this mutant, $where" "$out"
    exit 0
  fi
  stage=$copy/build/eqy
  mkdir -p "$stage/gold"
  tar -C "$copy" -cf - --exclude=./build . | tar -xf - -C "$stage/gold"
  REPLACEMENT="$current" awk -v number="$line" 'NR == number { print ENVIRON["REPLACEMENT"]; next } { print }' \
    "$copy/$file" > "$stage/gold/$file"
  ln -sfn "$(cd "$copy" && pwd)" "$stage/gate"
  rc=0
  (
    cd "$stage"
    timeout "$proof_timeout_s" eqy -f -j "${MUTANT_PROOF_JOBS:-2}" -d run "$OLDPWD/$config"
  ) > "$log" 2>&1 || rc=$?
  status=none
  for word in PASS FAIL UNKNOWN ERROR TIMEOUT; do
    if [ -e "$stage/run/$word" ]; then status=$word; fi
  done
  if [ $rc -eq 0 ] && [ "$status" = PASS ] && grep -q 'DONE (PASS, rc=0)' "$log"; then
    record PASS "$name" EQUIVALENT "equivalent, $where" "$out"
  elif [ $rc -eq 124 ]; then
    record FAIL "$name" TIMEOUT "proof undecided after $proof_timeout_s s, $where" "$out" "$log"
  else
    record FAIL "$name" UNPROVED "proof ended with exit $rc and status $status, $where" "$out" "$log"
  fi
  exit 0
fi

# ELABORATION CHECK
# A failure kills only when a finding names the mutated file and either its
# line or the signal that the line assigns, and the same check passes on the
# copy with the line restored.
if [[ "$test" == elab:* ]]; then
  size=${test#elab:}
  (
    unset MAKEFLAGS MFLAGS MAKELEVEL
    make -C "$copy" "build/elab/$size.result" JOBS=1
  ) > "$log" 2>&1 || true
  raw=$(cut -f3 "$copy/build/elab/$size.result" 2>/dev/null || echo MISSING)
  findings=$copy/build/elab/$size.log
  signal=$(printf '%s\n' "$old" | sed -nE 's/^(assign[[:space:]]+)?([A-Za-z_][A-Za-z0-9_]*).*/\2/p')
  named=0
  if [ -f "$findings" ]; then
    if grep -qE "(^|[^0-9A-Za-z_/])${file//./\\.}:$line([^0-9]|$)" "$findings"; then
      named=1
    elif [ -n "$signal" ] && grep -F "$file:" "$findings" | grep -qw -- "$signal"; then
      named=1
    fi
  fi

  REPLACEMENT="$current" awk -v number="$line" 'NR == number { print ENVIRON["REPLACEMENT"]; next } { print }' \
    "$copy/$file" > "$copy/$file.restored"
  mv "$copy/$file.restored" "$copy/$file"
  (
    unset MAKEFLAGS MFLAGS MAKELEVEL
    make -C "$copy" BUILD=build/restored "build/restored/elab/$size.result" JOBS=1
  ) >> "$log" 2>&1 || true
  base=$(cut -f3 "$copy/build/restored/elab/$size.result" 2>/dev/null || echo MISSING)

  if [ "$base" != PASS ]; then
    record FAIL "$name" MISSING "check $test gives $base without the mutant, so it tells nothing, $where" "$out" "$log"
  elif [ "$raw" = FAIL ] && [ $named -eq 1 ]; then
    record PASS "$name" KILLED "killed by the elaboration check, $where" "$out"
  elif [ "$raw" = FAIL ]; then
    record FAIL "$name" UNNAMED "check $test failed, but no finding names $file:$line or ${signal:-its signal}, $where" \
      "$out" "$findings"
  elif [ "$raw" = PASS ]; then
    reason=$(waiver_of "$id")
    if [ -n "$reason" ]; then
      record PASS "$name" SURVIVED "survived, waived: $reason" "$out"
    else
      record FAIL "$name" SURVIVED "survived, $where" "$out" "$log"
    fi
  else
    record FAIL "$name" MISSING "check $test did not run ($raw), $where" "$out" "$log"
  fi
  exit 0
fi

# SIMULATION TEST
case "$test" in
  top:* | verilator:*) result="$copy/build/test/${test/://}.result" ;;
  *) result="$copy/build/test/unit/${test/://}.result" ;;
esac
(
  unset MAKEFLAGS MFLAGS MAKELEVEL
  make -C "$copy" test-one TEST="$test" TEST_TIMEOUT="$timeout_s" JOBS=1
) > "$log" 2>&1 || true
raw=$(cut -f3 "$result" 2>/dev/null || echo MISSING)

case "$raw" in
  FAIL) record PASS "$name" KILLED "killed, $where" "$out" ;;
  PASS)
    reason=$(waiver_of "$id")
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
