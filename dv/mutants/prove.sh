#!/usr/bin/env bash
# Sequential equivalence of a mutant row and the design in one module, by eqy
set -euo pipefail
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
export TERM=${TERM:-xterm}

usage() {
  echo "usage: dv/mutants/prove.sh [-r] ID MODULE [SIGNAL]..." >&2
  echo "  -r      build both sides with FL_REDUCED_SIZES" >&2
  echo "  SIGNAL  net of MODULE that eqy must not pair between the two sides" >&2
  exit 2
}

defines=""
if [[ ${1:-} == -r ]]; then
  defines="-D FL_REDUCED_SIZES" && shift
fi
(($# >= 2)) || usage
id=$1
module=$2
shift 2
unpaired=("$@")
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

# Both sides elaborated from their own tree
for side in gold gate; do
  root=.
  [[ $side == gate ]] && root=$work/mutant
  (cd "$root" && yosys -q -l "$work/$side.log" -p "
    read_slang -f rtl/fl_amo_f.f --top $module $defines
    hierarchy -top $module
    proc
    write_rtlil $work/$side.il")
done

# RAMs become flops, so eqy pairs their words like any other state. The
# asynchronous resets become plain inputs, and every flop starts at zero on
# both sides, so a fault in a reset value meets the reset input from one
# common state. Without the zero start eqy would begin each side anywhere.
prepare="memory -nomap
memory_map
opt_clean
async2sync
setundef -init -zero"

# The listed nets stay unpaired, so the logic around the fault falls into
# one partition that pdr proves as a whole. The other partitions take the
# quick SAT induction first.
{
  printf '[gold]\nread_rtlil %s/gold.il\n%s\n\n' "$work" "$prepare"
  printf '[gate]\nread_rtlil %s/gate.il\n%s\n\n' "$work" "$prepare"
  if ((${#unpaired[@]})); then
    printf '[match *]\n'
    printf 'gold-nomatch %s\n' "${unpaired[@]}"
    printf '\n'
  fi
  printf '[strategy sat]\nuse sat\ndepth 5\n\n'
  printf '[strategy pdr]\nuse sby\nengine abc pdr\n'
} >"$work/$id.eqy"

# Only a PASS of every partition counts, and anything else fails
status=0
(cd "$work" && eqy -j 2 -d eqy "$id.eqy") >"$work/eqy.log" 2>&1 || status=$?
tail -n 3 "$work/eqy.log"
if ((status != 0)) || [[ ! -f $work/eqy/PASS ]]; then
  echo "$id: not proved equivalent, see $work/eqy.log"
  exit 1
fi
echo "$id: equivalent to the design in $module"
