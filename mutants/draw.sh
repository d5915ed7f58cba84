#!/usr/bin/env bash
# Draws the mutant lines of mutants/mutants.tsv: one shuf, on a fixed seed, over the candidate
# statement lines of the monitor's units, then the first 15 control and the first 15 data lines in
# shuffled order. Prints file, line, kind and the line's text; with --all, every candidate in
# shuffled order (the order a re-draw walks). Run from the repository root.
set -euo pipefail
all=0
if [ "${1:-}" = --all ]; then all=1; shift; fi
seed=${1:-apron-trace-mutants-1}

# A candidate carries logic on one line: an if condition, or a whole assignment whose right
# side is an expression. Not candidates: declarations, reset values, register updates and
# renames (a bare name on the right). Kind: control for conditions, one-bit signals and
# state, valid, flag, counter, pointer, class and mask vectors; data for the rest.
candidates() {
  # The monitor's units only: not the top, nor the trace funnel and watch companion blocks.
  for file in rtl/apron_*.v; do
    case $file in rtl/apron_trace.v | rtl/apron_funnel*.v | rtl/apron_watch*.v) continue ;; esac
    awk -v file="$file" '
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
                || (one_bit[base] && lhs !~ /\[/)) kind = "control"
            else kind = "data"
          }
          if (kind != "") { gsub(/\t/, " ", text); printf "%s\t%d\t%s\t%s\n", file, n, kind, text }
        }
      }' "$file"
  done
}

random_bytes() { openssl enc -aes-256-ctr -md sha256 -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null; }

candidates | shuf --random-source=<(random_bytes) \
  | awk -F'\t' -v all="$all" 'all { print; next }
      $3 == "control" && c < 15 { c++; print } $3 == "data" && d < 15 { d++; print }'
