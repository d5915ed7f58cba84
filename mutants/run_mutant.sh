#!/usr/bin/env bash
# Applies mutant ID of mutants/mutants.tsv to a copy of the tree in OUT/ID, runs its test there
# and writes OUT/ID.verdict: KILLED (run-time check failure), SURVIVED or INVALID.
# Usage: mutants/run_mutant.sh ID OUT [TIMEOUT_SECONDS], from the repository root.
set -uo pipefail
id=$1 out=$2 limit=${3:-300}
row=$(awk -F'\t' -v id="$id" '$1 == id' mutants/mutants.tsv)
IFS=$'\t' read -r _ file line kind old new test waiver <<< "$row"
copy=$out/$id verdict=$out/$id.verdict
say() { printf '%s\t%s\t%s:%s\t%s\t%s\t%s\n' "$id" "$kind" "$file" "$line" "$test" "$1" "$2" > "$verdict"; }

[ -n "$row" ] || { mkdir -p "$out"; say INVALID "no such mutant"; exit 1; }
# The whole tree but the build folders, so that every fragment the Makefile includes is there.
top=${out%%/*}
rm -rf "$copy" && mkdir -p "$copy"
# The run's CPU time, its own and its children's (the test's build and run), for the budget.
trap 'times > "$out/$id.times"' EXIT
for item in *; do
  case $item in build | "$top") ;; *) cp -r "$item" "$copy"/ ;; esac
done
# The old text must sit exactly once on its line; anything else means the table is stale.
if ! awk -v n="$line" -v old="$old" -v new="$new" '
    NR == n { at = index($0, old); rest = substr($0, at + length(old))
              if (at == 0 || index(rest, old)) exit 1
              $0 = substr($0, 1, at - 1) new rest; done = 1 }
    { print } END { exit !done }' "$file" > "$copy/$file"; then
  say INVALID "stale table: old text not once on $file:$line"; exit 1
fi

log=$copy/build/logs/$test.log result=$copy/build/results/$test.result
# A mutant run only needs its verdict, so its test builds without coverage, and a companion's
# top-level test unoptimised on two jobs: its C++ build, not its run, is most of a mutant's time.
companion_vflags='--build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"'
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$copy" -s BUILD=build COV_VFLAGS= TEST_TIMEOUT="$limit" \
  TB_TIMEOUT="$limit" FUNNEL_TIMEOUT="$limit" WATCH_TIMEOUT="$limit" \
  FUNNEL_VFLAGS="$companion_vflags" WATCH_VFLAGS="$companion_vflags" "build/results/$test.result" \
  > "$copy/make.log" 2>&1
status=$(cat "$result" 2>/dev/null)
# A kill is a checker, comparison or watchdog failure at run time: a $error or $fatal message,
# or a testbench's own ERROR line under its TEST FAILED verdict (the watch unit's benches count
# their errors and report them so). A setup failure prints no ERROR line and kills nothing.
evidence=$(grep -m1 -E '%(Error|Fatal)' "$log" 2>/dev/null | grep -v 'converge' | cut -c1-150)
if [ -z "$evidence" ] && grep -q '^TEST FAILED' "$log" 2>/dev/null; then
  evidence=$(grep -m1 '^ERROR' "$log" | cut -c1-150)
fi
case $status in
  PASS) say SURVIVED "test passed${waiver:+ (waived: $waiver)}" ;;
  "FAIL run"*) if [ -n "$evidence" ]; then say KILLED "$evidence"
               else say INVALID "run failed with no check message (time-out or crash)"; fi ;;
  "FAIL build"*) say INVALID "build error: see $copy/make.log" ;;
  *) say INVALID "no result: see $copy/make.log" ;;
esac
