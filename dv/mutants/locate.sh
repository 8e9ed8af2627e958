# =============================================================================
# locate.sh
# Finds a mutant's line again by its text
# =============================================================================

# mutant_line FILE LINE TEXT prints the number of the line of FILE whose text,
# with white space squeezed, equals TEXT, nearest to LINE. It prints nothing
# when no line matches, so a moved or realigned line is still found.
mutant_line() {
  local file=$1 line=$2 squeezed
  squeezed=$(sed -E 's/\s+/ /g' <<< "$3")
  sed -E 's/^\s+//; s/\s+/ /g' "$file" | grep -nxF -- "$squeezed" | cut -d: -f1 |
    awk -v want="$line" '{ d = $1 - want; if (d < 0) d = -d }
                         NR == 1 || d < best { best = d; pick = $1 }
                         END { if (NR) print pick }'
}
