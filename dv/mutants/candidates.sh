#!/bin/sh
# Lists the RTL lines a one-line fault may be drawn from, as file:line, one per line: statements
# of every unit folder of rtl/ (package, configuration and technology folders left out) that
# assign a value or test a condition; declarations, port connections, comments and lines
# without an operator are left out. Usage (from the repository root): dv/mutants/candidates.sh
set -eu
for f in $(find rtl -name '*.sv' ! -path 'rtl/pkg/*' ! -path 'rtl/cfg/*' ! -path 'rtl/tech/*' \
    | sort); do
  awk -v f="$f" '
    { line = $0; sub(/\/\/.*/, "", line) }
    line ~ /^[ \t]*$/ { next }
    line ~ /^[ \t]*(input|output|inout|logic|wire|reg|parameter|localparam|typedef|import|module|function|endfunction|genvar|int|bit)[ \t]/ { next }
    line ~ /^[ \t]*\./ { next }
    line ~ /\$(error|fatal|warning|info|display)/ { next }
    line ~ /(<=|[^=!<>]=[^=]|\bif[ \t]*\(|\?|==|!=)/ { print f ":" NR }
  ' "$f"
done
