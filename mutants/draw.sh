#!/usr/bin/env bash
# Draws the mutant lines of mutants/mutants.tsv: one shuf, on a fixed seed, over the candidate
# statement lines of one file set, then the first control and the first data lines in shuffled
# order. Prints file, line, kind and the line's text; with --all, every candidate in shuffled
# order (the order a re-draw walks). Run from the repository root.
#   mutants/draw.sh [--all] [--set monitor|funnel|watch] [SEED]
# monitor (the default): the monitor's units, not its top; 15 control and 15 data lines, seed
#   apron-trace-mutants-1 (rows m01 to m30).
# funnel, watch: the files of rtl/apron_<set>.f that rtl/apron_trace.f does not list, the top
#   included; 5 control and 5 data lines, seed apron-trace-mutants-<set>-1 (rows m31 to m40 for
#   the funnel, m41 to m50 for the watch unit).
set -euo pipefail
all=0 set=monitor
while [ $# -gt 0 ]; do
  case $1 in
    --all) all=1; shift ;;
    --set) set=${2:?--set needs monitor, funnel or watch}; shift 2 ;;
    *) break ;;
  esac
done
# The companions' own counter, strobe, flag and index names (their counters are not called
# count, and their per-source and per-slot flags are bits of vectors): control too.
companion_control='pop|winner|candidate|passed|discarded|stall|malformed|since'
companion_control+='|session|queued|enable|armed|fire|hit|^(seq|out)_en$|and_next|allowed|mapped'
case $set in
  monitor) per_kind=15 default_seed=apron-trace-mutants-1 extra_control= ;;
  funnel | watch) per_kind=5 default_seed=apron-trace-mutants-$set-1 extra_control=$companion_control ;;
  *) echo "draw.sh: unknown set '$set' (monitor, funnel or watch)" >&2; exit 2 ;;
esac
seed=${1:-$default_seed}

set_files() {
  local file
  if [ "$set" = monitor ]; then
    # The monitor's units only: not the top, nor the trace funnel and watch companion blocks.
    for file in rtl/apron_*.v; do
      case $file in rtl/apron_trace.v | rtl/apron_funnel*.v | rtl/apron_watch*.v) continue ;; esac
      echo "$file"
    done
  else
    # A companion's own files, in file-list order; the units it shares with the monitor are
    # drawn in the monitor's set.
    grep -E '^rtl/.*\.v$' "rtl/apron_$set.f" | grep -vxF -f <(grep -E '^rtl/.*\.v$' rtl/apron_trace.f)
  fi
}

# A candidate carries logic on one line: an if condition, or a whole assignment whose right
# side is an expression. Not candidates: declarations, reset values, register updates and
# renames (a bare name on the right). Kind: control for conditions, one-bit signals and
# state, valid, flag, counter, pointer, class and mask vectors; data for the rest.
candidates() {
  local files
  files=$(set_files)
  [ -n "$files" ] || { echo "draw.sh: no files in set '$set'" >&2; exit 1; }
  for file in $files; do
    awk -v file="$file" -v extra="$extra_control" '
      { sub(/\r$/, "") }
      match($0, /^[ \t]*(input|output)?[ \t]*(reg|wire)[ \t]+(\[[^]]*\])?[ \t]*[A-Za-z_][A-Za-z0-9_]*/) {
        decl = substr($0, RSTART, RLENGTH); name = decl; sub(/.*[^A-Za-z0-9_]/, "", name)
        one_bit[name] = (decl !~ /\[/)
      }
      { lines[NR] = $0 }
      END {
        for (n = 1; n <= NR; n++) {
          text = lines[n]
          if (text ~ /if[ \t]*\(![ \t]*rst_n\)/) { in_reset = 1; continue }
          if (in_reset) { if (text ~ /^[ \t]*end([ \t]|$)/) in_reset = 0; continue }
          if (text ~ /^[ \t]*(\/\/|localparam|parameter|input|output|reg|wire|integer|for)/) continue
          kind = ""
          if (text ~ /^[ \t]*(end[ \t]+else[ \t]+)?if[ \t]*\(.*\)[ \t]*begin[ \t]*$/) kind = "control"
          else if (text ~ /^[ \t]*(assign[ \t]+)?[A-Za-z_`][^=]*[^=!<>]<?=[^=].*;[ \t]*$/) {
            body = text; sub(/^[ \t]*(default|[`A-Z_0-9, ]+)[ \t]*:[ \t]*/, "", body)
            lhs = body; sub(/^[ \t]*(assign[ \t]+)?/, "", lhs); sub(/[ \t]*<?=.*/, "", lhs)
            rhs = body; sub(/^[^=]*=[ \t]*/, "", rhs); sub(/[ \t]*;[ \t]*$/, "", rhs)
            if (rhs ~ /^[A-Za-z_][A-Za-z0-9_]*$/) continue
            base = lhs; sub(/\[.*/, "", base)
            if (base ~ /state|valid|wrong|flag|count|inflight|ptr|level|index|left|age|class|sticky|irq|pulse|mask|insert_at|bits|elapsed|^(retired|dropped|records)_next$/ \
                || (one_bit[base] && lhs !~ /\[/) || (extra != "" && base ~ extra)) kind = "control"
            else kind = "data"
          }
          if (kind != "") { gsub(/\t/, " ", text); printf "%s\t%d\t%s\t%s\n", file, n, kind, text }
        }
      }' "$file"
  done
}

random_bytes() { openssl enc -aes-256-ctr -md sha256 -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

candidates | shuf --random-source=<(random_bytes) \
  | awk -F'\t' -v all="$all" -v n="$per_kind" 'all { print; next }
      $3 == "control" && c < n { c++; print } $3 == "data" && d < n { d++; print }'
