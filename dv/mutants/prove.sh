#!/usr/bin/env bash
# Sequential equivalence of a mutant row and the design, module by module
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

usage() {
  echo "usage: dv/mutants/prove.sh [-r] ID MODULE" >&2
  echo "  -r  build both sides with FL_REDUCED_SIZES" >&2
  exit 2
}

defines=""
if [[ ${1:-} == -r ]]; then
  defines="-D FL_REDUCED_SIZES" && shift
fi
(($# == 2)) || usage
id=$1
module=$2
work=$(realpath -m "${BUILD:-build}/proofs/$id")
rm -rf "$work"
mkdir -p "$work/mutant"
cp -r rtl include "$work/mutant/"

# Plant the row as run.py does, by its text, so a moved line still counts
python3 - "$id" "$work/mutant" <<'EOF'
import pathlib
import sys
sys.path.insert(0, "dv/mutants")
import run
rows = [row for row in run.read_table() if row["id"] == sys.argv[1]]
if not rows:
    sys.exit(f"{sys.argv[1]} is not in the table")
problem = run.plant(rows[0], pathlib.Path(sys.argv[2]))
if problem == "line gone":
    sys.exit(f"{sys.argv[1]}: old text not found")
row = rows[0]
print(f"{row['id']} {row['file']}:{row['line']}{' ' + problem if problem else ''}")
print(f"  old: {row['old']}")
print(f"  new: {row['new']}")
EOF

# Both sides flattened to an AIG with the asynchronous resets as plain
# inputs. Every flop and RAM word starts at zero on both sides, so dsec
# compares them from one common state and the reset input reaches the
# reset values from there.
for side in original mutant; do
  root=.
  [[ $side == mutant ]] && root=$work/mutant
  (cd "$root" && yosys -q -l "$work/$side.log" -p "
    read_slang -f rtl/fl_amo_f.f --top $module $defines
    hierarchy -top $module
    proc; flatten; opt_clean
    memory -nomap; memory_map; opt -fast -nodffe -nosdff
    async2sync; dffunmap
    setundef -undriven -zero
    setundef -init -zero
    techmap; opt -fast -nodffe -nosdff; dffunmap
    setundef -zero; aigmap
    write_aiger -zinit $work/$side.aig")
done

# dsec prints one verdict, and anything else fails
yosys-abc -c "dsec $work/original.aig $work/mutant.aig" | tee "$work/dsec.log"
grep -q 'Networks are equivalent' "$work/dsec.log" || { echo "$id: not proved equivalent"; exit 1; }
echo "$id: equivalent to the design in $module"
