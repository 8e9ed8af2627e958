#!/usr/bin/env bash
# =============================================================================
# run.sh
# Equivalence proofs of surviving mutants
# =============================================================================

set -uo pipefail

cd "$(dirname "$0")/../../.."
source dv/mutants/locate.sh
table=dv/mutants/mutants.tsv
proved=dv/mutants/proved.tsv
out=build/equiv
mkdir -p "$out"
export TMPDIR=/tmp

parallel=${JOBS:-$(nproc)}
failed=0
passed=0

# Ids given on the command line run from their own proof files
if [ "$#" -gt 0 ]; then
  list=$(for id in "$@"; do
    proof=dv/mutants/equivalence/$id.ys
    [ -f "$proof" ] || proof=dv/mutants/equivalence/$id.eqy
    printf '%s\t%s\n' "$id" "$proof"
  done)
else
  list=$(cat "$proved")
fi

# One proof. Its verdict goes to $out/ID.status.
prove_row() {
  local id=$1 proof=$2 row file line old new indent start status side compare region_proof

  # Mutated copy of the one file
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutant $id: not in $table"
    echo fail > "$out/$id.status"
    return
  fi
  IFS=$'\t' read -r _ _ _ file line old new _ <<< "$row"
  line=$(mutant_line "$file" "$line" "$old")
  if [ -z "$line" ]; then
    echo "mutant $id: its line is gone from $file"
    echo fail > "$out/$id.status"
    return
  fi
  mkdir -p "$out/$id/$(dirname "$file")"
  indent=$(sed -n "${line}p" "$file" | sed -E 's/^(\s*).*/\1/')
  NEW_LINE="$indent$new" LINE_NO="$line" \
    perl -pe 'if ($. == $ENV{LINE_NO}) { $_ = "$ENV{NEW_LINE}\n" }' "$file" > "$out/$id/$file"

  # Proof, by eqy or, for a Yosys script, by identical netlists of both sides
  # or by the comparison script beside it
  start=$SECONDS
  if [[ "$proof" == *.ys ]]; then
    # Each side runs in its own process and tree, because Yosys numbers its
    # internal names across one session
    status=0
    for side in gold gate; do
      rm -rf "${out:?}/$id/$side"
      mkdir -p "$out/$id/$side/dv/mutants"
      cp -r rtl "$out/$id/$side"/
      cp -r dv/mutants/equivalence "$out/$id/$side/dv/mutants"/
      [ "$side" = gate ] && cp "$out/$id/$file" "$out/$id/$side/$file"
      (cd "$out/$id/$side" && yosys -q -s "$OLDPWD/$proof") > "$out/$id/$side.log" 2>&1 || status=1
    done
    compare=${proof%.ys}.prove.ys
    if [ -f "$compare" ]; then
      if [ "$status" -eq 0 ] &&
         (cd "$out/$id" && yosys -q -l prove.log -s "$OLDPWD/$compare") > "$out/$id/prove.out" 2>&1; then
        echo "mutant $id: proved equivalent from reset ($((SECONDS - start)) s)"
        echo pass > "$out/$id.status"
      else
        echo "mutant $id: NOT PROVED (a side failed or a compared signal may differ, see $out/$id)"
        echo fail > "$out/$id.status"
      fi
      return
    fi
    if [ "$status" -ne 0 ] || [ ! -s "$out/$id/gold/netlist.il" ] ||
       ! cmp -s "$out/$id/gold/netlist.il" "$out/$id/gate/netlist.il"; then
      echo "mutant $id: NOT PROVED (a side failed or the netlists differ, see $out/$id)"
      echo fail > "$out/$id.status"
      return
    fi

    # A script that cuts the fault out of the netlist into region.il has a
    # second script proving that region equal from reset
    region_proof=${proof%.ys}_region.ys
    if [ ! -f "$region_proof" ]; then
      echo "mutant $id: proved equivalent, identical netlists ($((SECONDS - start)) s)"
      echo pass > "$out/$id.status"
    elif (cd "$out/$id" && yosys -q -l region.log -s "$OLDPWD/$region_proof") > /dev/null 2>&1; then
      echo "mutant $id: proved equivalent, identical netlists outside a region proved from reset ($((SECONDS - start)) s)"
      echo pass > "$out/$id.status"
    else
      echo "mutant $id: NOT PROVED (the region proof failed, see $out/$id/region.log)"
      echo fail > "$out/$id.status"
    fi
    return
  fi
  eqy -f -d "$out/$id/eqy" "$proof" > "$out/$id/eqy.log" 2>&1
  status=$?
  if [ "$status" -eq 0 ] && [ -f "$out/$id/eqy/PASS" ]; then
    echo "mutant $id: proved equivalent ($((SECONDS - start)) s)"
    echo pass > "$out/$id.status"
  else
    echo "mutant $id: NOT PROVED (exit $status, see $out/$id/eqy.log)"
    echo fail > "$out/$id.status"
  fi
}

# =============================================================================
# Proofs, JOBS at a time
# =============================================================================

ids=()
while IFS=$'\t' read -r id proof _; do
  [[ "$id" =~ ^[0-9]+$ ]] || continue
  ids+=("$id")
  mkdir -p "$out/$id"
  rm -f "$out/$id.status"
  while (($(jobs -rp | wc -l) >= parallel)); do wait -n; done
  prove_row "$id" "$proof" < /dev/null &
done <<< "$list"
wait

for id in "${ids[@]}"; do
  if [ "$(cat "$out/$id.status" 2>/dev/null)" = pass ]; then
    passed=$((passed + 1))
  else
    [ -f "$out/$id.status" ] || echo "mutant $id: no result"
    failed=$((failed + 1))
  fi
done

echo "equivalence: $passed proved, $failed not proved"
[ "$failed" -eq 0 ] && [ "$passed" -gt 0 ]
