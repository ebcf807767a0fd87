#!/usr/bin/env bash
# ============================================================================
# prove.sh : one SymbiYosys proof and its result line
# ============================================================================
set -u

name=$1
shift
rtl=${FORMAL_RTL:-rtl}
out=${FORMAL_BUILD:-build/formal}
limit=${FORMAL_TIME:-1800}

mkdir -p "$out"
sed -E "s#^([a-z_]+: *)?rtl/#\1$rtl/#" "dv/formal/$name/$name.sby" > "$out/$name.sby"

# a proof without tasks runs once
if ! grep -q '^\[tasks\]' "$out/$name.sby"; then
  set -- run
fi

# every task must pass; a time-out or an undecided result fails
for task in "$@"; do
  dir=$out/${name}_$task
  if [ "$task" = run ]; then
    timeout "$limit" sby -f -d "$dir" "$out/$name.sby" > "$dir.log" 2>&1
  else
    timeout "$limit" sby -f -d "$dir" "$out/$name.sby" "$task" > "$dir.log" 2>&1
  fi
  status=$(awk 'NR == 1 { print $1 }' "$dir/status" 2>/dev/null)
  case "$status" in
    PASS)
      ;;
    FAIL)
      what=$(grep -m1 -oE "failed (assertion|cover statement) [^ ]+|unreached cover statement" "$dir.log")
      echo "FAIL formal-$name: $task, ${what:-failed}, see $dir.log"
      exit 1
      ;;
    "")
      echo "FAIL formal-$name: $task, no result within $limit s, see $dir.log"
      exit 1
      ;;
    *)
      echo "FAIL formal-$name: $task, $status, see $dir.log"
      exit 1
      ;;
  esac
done
echo "PASS formal-$name"
