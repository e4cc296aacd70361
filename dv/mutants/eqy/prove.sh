#!/usr/bin/env bash
# ============================================================================
# prove.sh : equivalence proof of one mutant with eqy
# ============================================================================
#
# Usage: dv/mutants/eqy/prove.sh <id> [work folder]
#
# The gold side reads the RTL of the checkout and the gate side a copy with
# the mutant's line applied. The proof passes only when eqy ends with
# "DONE (PASS, rc=0)". A failed, undecided or broken proof exits 1.

set -euo pipefail

id=$1
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=$(mkdir -p "${2:-$root/build/mutants/eqy}" && cd "${2:-$root/build/mutants/eqy}" && pwd)/$id

if [ ! -f "$here/$id/$id.eqy" ]; then
  echo "$id: no proof in $here/$id" >&2
  exit 1
fi

# Gold and gate trees
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
cp -r "$root/rtl" "$work/gold/rtl"
cp -r "$root/rtl" "$work/gate/rtl"
cp "$root/formal/sw_build_pkg_formal.sv" "$work/gold/rtl/build/"
cp "$root/formal/sw_build_pkg_formal.sv" "$work/gate/rtl/build/"
cp "$here/$id/$id.eqy" "$work/"

# Mutant line, found as dv/mutants/run.py finds it
python3 - "$root/dv/mutants/mutants.tsv" "$id" "$work/gate" <<'PY'
import csv
import sys
from pathlib import Path

table, ident, tree = sys.argv[1:]
row = next((r for r in csv.DictReader(open(table), delimiter="\t") if r["id"] == ident), None)
if row is None:
    sys.exit(f"{ident}: not in {table}")
path = Path(tree) / row["file"]
lines = path.read_text().splitlines()
number = int(row["line"])
if number > len(lines) or lines[number - 1].strip() != row["old"]:
    matches = [n for n, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if len(matches) != 1:
        sys.exit(f"{ident}: line not found in {row['file']}")
    number = matches[0]
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + row["new"]
path.write_text("\n".join(lines) + "\n")
print(f"{ident}: {row['file']}:{number} mutated")
PY

# Proof
cd "$work"
rc=0
eqy -j "${JOBS:-$(nproc)}" -f "$id.eqy" > eqy.log 2>&1 || rc=$?
proved=$(grep -c 'Proved equivalence of partition' eqy.log || true)
echo "$id: $proved partitions proved"
grep -E 'Could not|Failed|ERROR' eqy.log | sed 's/^EQY [0-9:]* //' || true
if [ $rc -eq 0 ] && tail -n 1 eqy.log | grep -q 'DONE (PASS, rc=0)'; then
  echo "$id: PASS"
  exit 0
fi
echo "$id: FAIL (eqy exit $rc, see $work/eqy.log)"
exit 1
