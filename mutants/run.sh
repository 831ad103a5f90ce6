#!/usr/bin/env bash
# =============================================================================
# run.sh : apply each enabled mutant to a copy and run its test
# =============================================================================
# usage: run.sh [ID...]   (default: every row whose unit is in mutants/enabled.txt)
# These are deliberate test bugs, applied only to copies under build/mutants.
set -u
cd "$(dirname "$0")/.." || exit 1
[ -f mutants/table.csv ] || { echo "FAIL no mutant table"; exit 1; }
mkdir -p build/mutants

rows=$(python3 - "$@" <<'PY'
import csv, sys
wanted = set(sys.argv[1:])
enabled = {l.split()[0] for l in open("mutants/enabled.txt")
           if l.strip() and not l.startswith("#")}
for row in csv.DictReader(l for l in open("mutants/table.csv") if not l.startswith("#")):
    unit = row["file"].split("/")[1]
    if (wanted and row["id"] in wanted) or (not wanted and unit in enabled):
        print(row["id"], row["test"])
PY
)
if [ -z "$rows" ]; then
  echo "FAIL no mutant rows selected"
  exit 1
fi

run_row() {
  id=$1
  test=$2
  copy=build/mutants/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy/"
  if ! python3 - "$id" "$copy" <<'PY'
import csv, sys
mid, copy = sys.argv[1], sys.argv[2]
rows = csv.DictReader(l for l in open("mutants/table.csv") if not l.startswith("#"))
row = next(r for r in rows if r["id"] == mid)
path = f"{copy}/{row['file']}"
lines = open(path).read().split("\n")
index = int(row["line"]) - 1
if index >= len(lines) or lines[index].strip() != row["old"]:
    sys.exit(1)
lines[index] = lines[index].replace(row["old"], row["new"])
open(path, "w").write("\n".join(lines))
PY
  then
    echo "GONE $id (line changed since the draw)"
    return
  fi
  spec=$(grep -E "^$test\s" dv/tests.txt | head -1)
  if [ -z "$spec" ]; then
    echo "FAIL $id: test $test is not in dv/tests.txt"
    return
  fi
  read -r _ key flist top seed plusargs <<<"$spec"
  if ! (cd "$copy" && BUILD_JOBS=2 bash dv/scripts/build_sim.sh "$key" "$flist" "$top" >/dev/null); then
    echo "BUILD-ERROR $id (not a kill)"
    return
  fi
  log=$copy/run.log
  # shellcheck disable=SC2086
  timeout "${MUTANT_TIMEOUT:-900}" "$copy/build/sim/$key/V$top" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +seed="$seed" $plusargs >"$log" 2>&1
  rc=$?
  if [ $rc = 124 ]; then
    echo "TIMEOUT $id (wall clock, not a kill)"
  elif [ $rc != 0 ] || ! grep -q "TEST PASSED" "$log"; then
    echo "KILLED $id by $test"
  else
    echo "SURVIVED $id ($test passed)"
  fi
  rm -rf "$copy/build/sim"
}
export -f run_row

echo "$rows" | xargs -P "${MUTANT_JOBS:-4}" -L 1 bash -c 'run_row "$@"' _ | tee build/mutants/results.txt
killed=$(grep -c "^KILLED" build/mutants/results.txt)
total=$(echo "$rows" | wc -l)
waived=$(grep -v '^#' mutants/waived.txt 2>/dev/null | grep -c .)
echo "mutants: $killed killed of $total run, $waived waived"
bad=0
while read -r status id _; do
  [ "$status" = KILLED ] && continue
  [ "$status" = GONE ] && continue
  grep -q "^$id\b" mutants/waived.txt 2>/dev/null && continue
  bad=1
done <build/mutants/results.txt
[ "$bad" = 0 ]
