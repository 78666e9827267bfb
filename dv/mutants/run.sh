#!/usr/bin/env bash
# Run every mutant of the table against its test, each on its own copy of the sources
#
# usage: dv/mutants/run.sh [--record] [--source DIR] [--jobs N] [BUILD_DIR] [ID...]
set -u

here=$(cd "$(dirname "$0")" && pwd)
table=$here/mutants.tsv
waivers=$here/waivers.txt
timeout=${MUTANT_TIMEOUT:-1200}
jobs=${MUTANT_JOBS:-4}
source=$(cd "$here/../.." && pwd)

record=0
while [ $# -gt 0 ]; do
  case "$1" in
    --record) record=1 ;;
    --source)
      source=$(cd "$2" && pwd) || exit 1
      shift
      ;;
    --jobs)
      jobs=$2
      shift
      ;;
    *) break ;;
  esac
  shift
done
build=${1:-$source/build/mutants}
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

# Copy of the sources a test reads
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r "$source/rtl" "$source/dv" "$source/sw" "$1/"
  rm -rf "$1/dv/mutants"
}

# Run one listed test in a copy and print killed, survived, timeout, no build or not run.
# The runner finds the bench of a unit test in its test list.
run_test() {
  local copy=$1 work=$2 name=$3 seed=$4
  local output
  output=$(cd "$copy" && python3 dv/run_tests.py --build "$work" --test "$name" \
    --seed "$seed" --known /dev/null --timeout "$timeout" </dev/null 2>&1)
  local verdict
  verdict=$(printf '%s\n' "$output" | grep -E "^(PASS|FAIL) " | head -n 1)
  local log=$work/logs/${name}_${seed}.log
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

# Proof of equivalence kept beside the table as <id>.sby with its <id>_*.sv files. It
# runs on the unmutated sources with the clock-gate model of the formal proofs.
run_proof() {
  local copy=$1 id=$2
  local proof=$copy/proof
  [ -f "$here/$id.sby" ] || return 1
  rm -rf "$proof"
  mkdir -p "$proof"
  ln -s "$build/baseline/rtl" "$proof/rtl"
  cp "$source/dv/formal/nat_formal_icg.sv" "$here/$id.sby" "$proof/"
  cp "$here/$id"_*.sv "$proof/" 2>/dev/null
  (cd "$proof" && timeout "$timeout" sby -f "$id.sby" </dev/null >"$proof/proof.log" 2>&1) &&
    grep -q "DONE (PASS" "$proof/proof.log"
}

# Rows of the table, optionally only the given ids
rows=$(grep -v -e '^#' -e '^id	' "$table" | awk -F'\t' 'NF >= 9')
if [ $# -gt 0 ]; then
  pattern=$(printf '^%s\t|' "$@")
  rows=$(printf '%s\n' "$rows" | grep -E "${pattern%|}")
fi

# Bounded pool of background jobs
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
}

# The tests must pass on the unmutated copy first, or they prove nothing
make_copy "$build/baseline"
mkdir -p "$build/verdicts"
rm -f "$build/verdicts"/*
tests=$(printf '%s\n' "$rows" | cut -f9 | grep -v '^tbd$' | sort -u)
index=0
while read -r name seed; do
  [ -n "$name" ] || continue
  index=$((index + 1))
  throttle
  # Each run gets its own build folder, so no two runs share a simulator cache
  run_test "$build/baseline" "$build/baseline/build_$index" "$name" "${seed:-1}" \
    >"$build/verdicts/baseline_$index" &
  printf '%s %s\n' "$name" "${seed:-1}" >"$build/verdicts/baseline_$index.test"
done <<<"$tests"
wait
declare -A baseline
for file in "$build"/verdicts/baseline_*.test; do
  [ -f "$file" ] || continue
  read -r name seed <"$file"
  result=$(cat "${file%.test}")
  baseline["$name $seed"]=${result%%|*}
  case "${result%%|*}" in
    survived) echo "baseline $name seed $seed: passes" ;;
    *) echo "baseline $name seed $seed: ${result%%|*} ${result#*|}" ;;
  esac
done

# One mutant: copy, apply, build check, test; writes id, outcome and detail
run_mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$build/$id detail="" outcome applied
  make_copy "$copy"

  # Apply the mutation where the old text still stands
  applied=$(
    python3 - "$copy/$file" "$line" "$old" "$new" <<'EOF'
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

  local name seed
  read -r name seed <<<"$test"
  seed=${seed:-1}
  if [ "$applied" = gone ]; then
    outcome="line gone"
  elif ! slang --quiet -F "$copy/rtl/nat_ats.f" -F "$copy/rtl/nat_checkers.f" --top nat_ats \
    </dev/null >"$copy/build.log" 2>&1; then
    outcome="no build"
    detail="see $copy/build.log"
  elif [ "$test" = tbd ]; then
    outcome="survived"
    detail="no test named"
  elif [ "${baseline[$name $seed]:-}" != survived ]; then
    outcome="not run"
    detail="$test does not pass on the unmutated sources"
  else
    local result
    result=$(run_test "$copy" "$copy/build" "$name" "$seed")
    outcome=${result%%|*}
    detail=${result#*|}
  fi
  if [ "$outcome" = survived ] && [ -f "$here/$id.sby" ]; then
    if run_proof "$copy" "$id"; then
      outcome="equivalent"
      detail="proved by $id.sby"
    else
      detail="proof $id.sby failed, see $copy/proof/proof.log"
    fi
  fi
  [ -n "$applied" ] && [ "$applied" != gone ] && [ "$applied" != "$line" ] &&
    detail="line moved to $applied${detail:+, $detail}"
  printf '%s\t%s\t%s\n' "$id" "$outcome" "$detail" >"$build/verdicts/$id"
}

while IFS=$'\t' read -r id file line unit class operator old new test status; do
  throttle
  run_mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done <<<"$rows"
wait

killed=0
equivalent=0
survived=0
failed_runs=0
: >"$results"
while IFS=$'\t' read -r id file line unit class operator old new test status; do
  if [ -f "$build/verdicts/$id" ]; then
    IFS=$'\t' read -r _ outcome detail <"$build/verdicts/$id"
  else
    outcome="not run"
    detail="no verdict written"
  fi
  case "$outcome" in
    killed) killed=$((killed + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    survived)
      survived=$((survived + 1))
      if [ -n "${waived[$id]:-}" ]; then
        detail="waived: ${waived[$id]}"
      else
        failed_runs=$((failed_runs + 1))
      fi
      ;;
    *) failed_runs=$((failed_runs + 1)) ;;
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

echo "$killed killed, $equivalent equivalent, $survived survived"
[ "$failed_runs" -eq 0 ]
