#!/usr/bin/env bash
# Prints the candidate lines of the named RTL files as file:line:text, one a line.
# Usage: candidates.sh <file> ...
set -u

for file in "$@"; do
  awk -v file="$file" '
    { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]*\/\/.*$/, "", text) }

    # RESET BRANCHES
    # A flop reset value sets state rather than computing it, so the branch is left out.
    in_reset {
      words = text
      gsub(/[^A-Za-z0-9_]+/, " ", words)
      count = split(words, word, " ")
      for (i = 1; i <= count && in_reset; i++) {
        if (word[i] == "begin") depth++
        if (word[i] == "end" && --depth == 0) in_reset = 0
      }
      if (in_reset || text !~ /^end else if/) next
    }
    text ~ /^if *\(!([a-z_]*_)?rst_n\) *begin/ { in_reset = 1; depth = 1; next }
    text ~ /^if *\(!([a-z_]*_)?rst_n\)/ { next }

    # ENUMERATIONS
    in_enum { if (text ~ /}/) in_enum = 0; next }
    text ~ /enum[^{]*\{[^}]*$/ { in_enum = 1; next }

    # NOT STATEMENTS
    text == "" { next }
    text ~ /^(\/\*|\*)/ { next }
    text ~ /^(end|begin|endcase|endfunction|endmodule|endpackage|endgenerate|else|join)([^A-Za-z0-9_]|$)/ && text !~ /^(end )?else if/ { next }
    text ~ /^(module|package|import|input|output|inout|logic|wire|reg|bit|int|integer|genvar|localparam|parameter|typedef|struct|union|enum|function|task|always_ff|always_comb|always|initial|generate|for|automatic|`)([^A-Za-z0-9_]|$)/ { next }
    text ~ /^[A-Za-z_][A-Za-z0-9_:]*_t([^A-Za-z0-9_]|$)/ { next }
    text ~ /^\./ || text ~ /^\)/ || text ~ /^[A-Za-z_][A-Za-z0-9_]* +(#|u_|g_)/ { next }

    # STATEMENTS
    text ~ /^assign / ||
    text ~ /^(end else |else )?if *\(/ ||
    text ~ /^(unique |priority )?case[zx]? *\(/ ||
    text ~ /^return / ||
    text ~ /^[^=;(]*[^<>=!]<?= [^=]/ ||
    text ~ /^[A-Za-z0-9_'"'"'{}, :]+: / {
      print file ":" FNR ":" $0
    }
  ' "$file"
done
