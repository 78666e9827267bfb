#!/usr/bin/env bash
# Run every mutant of the table against its test, each on its own copy of the RTL
#
# usage: dv/mutants/run.sh [--record] [BUILD_DIR] [ID...]
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
table=$here/mutants.tsv
waivers=$here/waivers.txt
timeout=${MUTANT_TIMEOUT:-1200}

record=0
if [ "${1:-}" = "--record" ]; then
  record=1
  shift
fi
build=${1:-$root/build/mutants}
shift || true
mkdir -p "$build"
build=$(cd "$build" && pwd)
results=$build/results.tsv

if [ -z "${NAT_SIM_CMD:-}" ]; then
  echo "NAT_SIM_CMD is not set, so no mutant can run"
  echo "0 killed, 0 survived"
  exit 1
fi

# Waivers: at most two, each with a reason
declare -A waived
waiver_count=0
if [ -f "$waivers" ]; then
  while read -r id reason; do
    case "$id" in "" | \#*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "waiver of $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
    waiver_count=$((waiver_count + 1))
  done <"$waivers"
fi
if [ "$waiver_count" -gt 2 ]; then
  echo "$waiver_count waivers, at most two are allowed"
  exit 1
fi

# Unit tests are named after their bench, and the runner picks that bench with --bench
bench_of() {
  case "$1" in
    sched_*) echo sched ;;
    desc_*) echo desc ;;
    *) echo top ;;
  esac
}

runner_has_bench=0
if python3 "$root/dv/run_tests.py" --help 2>/dev/null | grep -q -- "--bench"; then
  runner_has_bench=1
fi

# Copy of the sources a test reads
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$root/rtl" "$root/dv" "$root/sw" "$1/"
  rm -rf "$1/dv/mutants"
}

# Run one test in a copy and print killed, survived, timeout, no build or not run
run_test() {
  local copy=$1 name=$2 seed=$3 bench
  bench=$(bench_of "$name")
  local options=(--build "$copy/build" --test "$name" --seed "$seed" --known /dev/null
    --timeout "$timeout")
  if [ "$bench" != top ]; then
    if [ "$runner_has_bench" = 0 ]; then
      echo "not run|the test runner has no --bench option for unit tests"
      return
    fi
    options+=(--bench "$bench")
  fi
  local output
  output=$(cd "$copy" && python3 dv/run_tests.py "${options[@]}" </dev/null 2>&1)
  local verdict
  verdict=$(printf '%s\n' "$output" | grep -E "^(PASS|FAIL) " | head -n 1)
  local log=$copy/build/logs/${name}_${seed}.log
  case "$verdict" in
    PASS*) echo "survived|" ;;
    FAIL*"timed out after"*) echo "timeout|${verdict#*: }" ;;
    FAIL*)
      if [ -f "$log" ] && grep -qE "^(INFO test |TEST (PASSED|FAILED) )" "$log"; then
        echo "killed|${verdict#*: }"
      else
        echo "no build|${verdict#*: }"
      fi
      ;;
    *) echo "not run|$(printf '%s\n' "$output" | tail -n 1)" ;;
  esac
}

# Rows of the table, optionally only the given ids
rows=$(grep -v -e '^#' -e '^id	' "$table" | awk -F'\t' 'NF >= 9')
if [ $# -gt 0 ]; then
  pattern=$(printf '^%s\t|' "$@")
  rows=$(printf '%s\n' "$rows" | grep -E "${pattern%|}")
fi

# The tests must pass on the unmutated copy first, or they prove nothing
declare -A baseline
make_copy "$build/baseline"
while IFS=$'\t' read -r test; do
  [ "$test" = tbd ] && continue
  read -r name seed <<<"$test"
  result=$(run_test "$build/baseline" "$name" "${seed:-1}")
  baseline[$test]=${result%%|*}
  echo "baseline $name seed ${seed:-1}: ${result%%|*} ${result#*|}"
done < <(printf '%s\n' "$rows" | cut -f9 | sort -u)

killed=0
survived=0
failed_runs=0
: >"$results"
while IFS=$'\t' read -r id file line unit class operator old new test status; do
  copy=$build/$id
  make_copy "$copy"
  detail=""

  # Apply the mutation where the old text still stands
  applied=$(python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
try:
    lines = open(path).read().split("\n")
except OSError:
    print("gone")
    sys.exit()
if not (0 < number <= len(lines) and lines[number - 1] == old):
    matches = [index for index, text in enumerate(lines) if text == old]
    if len(matches) != 1:
        print("gone")
        sys.exit()
    number = matches[0] + 1
lines[number - 1] = new
open(path, "w").write("\n".join(lines))
print(number)
EOF
)

  if [ "$applied" = gone ]; then
    outcome="line gone"
  elif ! slang --quiet -F "$copy/rtl/nat_ats.f" -F "$copy/rtl/nat_checkers.f" --top nat_ats \
    </dev/null >"$copy/build.log" 2>&1; then
    outcome="no build"
    detail="see $copy/build.log"
  elif [ "$test" = tbd ]; then
    outcome="survived"
    detail="no test named"
  elif [ "${baseline[$test]}" != survived ]; then
    outcome="not run"
    detail="$test does not pass on the unmutated RTL"
  else
    read -r name seed <<<"$test"
    result=$(run_test "$copy" "$name" "${seed:-1}")
    outcome=${result%%|*}
    detail=${result#*|}
  fi
  [ -n "$applied" ] && [ "$applied" != gone ] && [ "$applied" != "$line" ] &&
    detail="line moved to $applied${detail:+, $detail}"

  case "$outcome" in
    killed) killed=$((killed + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ -n "${waived[$id]:-}" ]; then
        detail="waived: ${waived[$id]}"
      else
        failed_runs=$((failed_runs + 1))
      fi
      ;;
    timeout | "not run") failed_runs=$((failed_runs + 1)) ;;
  esac
  printf '%-4s %-7s %-8s %-20s %-24s %s %s\n' "$id" "$unit" "$class" "$operator" "$test" \
    "$outcome" "${detail:+($detail)}"
  printf '%s\t%s\t%s\n' "$id" "$outcome" "$detail" >>"$results"
done <<<"$rows"

# Status column of the table
if [ "$record" = 1 ]; then
  python3 - "$table" "$results" <<'EOF'
import sys
table, results = sys.argv[1], sys.argv[2]
status = {}
for line in open(results).read().splitlines():
    fields = line.split("\t")
    status[fields[0]] = fields[1]
out = []
for line in open(table).read().splitlines():
    fields = line.split("\t")
    if not line.startswith("#") and fields[0] in status:
        fields += [""] * (10 - len(fields))
        fields[9] = status[fields[0]]
        line = "\t".join(fields)
    out.append(line)
open(table, "w").write("\n".join(out) + "\n")
EOF
fi

echo "$killed killed, $survived survived"
[ "$failed_runs" -eq 0 ]
