#!/usr/bin/env bash
# Prove a mutant equivalent: apply its row of dv/mutants/mutants.tsv to a copy of rtl/ and run the
# sequential miter of its rows in dv/mutants/equiv/miters.tsv, or else ID.eqy
#
# usage: dv/mutants/equiv/run.sh ID     (from the repository root; EQUIV_KIND=eqy runs ID.eqy
# where both exist)
set -eu

id=$1
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
miters=${MITER_TABLE:-dv/mutants/equiv/miters.tsv}
out=$(realpath -m "${EQUIV_OUT:-build/equiv}")/$id
root=$(pwd)

row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "no row $id in $table"
  exit 2
fi
IFS=$'\t' read -r _ _ file line old new _ <<<"$row"

# the gold side is rtl/ itself, the gate side a mutated copy
rm -rf "$out"
mkdir -p "$out"
ln -s "$root/rtl" "$out/gold"
cp -r "$root/rtl" "$out/gate"
if ! OLD=$old NEW=$new LINE=$line awk '
    NR == ENVIRON["LINE"] {
      at = index($0, ENVIRON["OLD"])
      if (at > 0) {
        found = 1
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
      }
    }
    { print }
    END { exit found ? 0 : 1 }' "$root/$file" >"$out/gate/${file#rtl/}"; then
  echo "old text not found at $file:$line"
  exit 2
fi
if cmp -s "$root/$file" "$out/gate/${file#rtl/}"; then
  echo "the mutation changed nothing in $file"
  exit 2
fi

if [ "${EQUIV_KIND:-}" != eqy ] &&
  awk -F'\t' -v id="$id" '$1 == id { found = 1 } END { exit !found }' "$root/$miters"; then
  exec python3 "$root/dv/mutants/equiv/miter.py" "$id" "$out" "$root/$miters"
fi
cd "$out"
eqy -f -d work "$root/dv/mutants/equiv/$id.eqy"
