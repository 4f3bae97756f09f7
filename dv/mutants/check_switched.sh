#!/usr/bin/env bash
# Switched form equivalence check
#
#   check_switched.sh [--ignore wire]... id...
set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root" || exit 2
ignore=()
ids=()
while [ $# -gt 0 ]; do
  case $1 in
    --ignore) ignore+=("${2:?}"); shift ;;
    -*) echo "usage: check_switched.sh [--ignore wire]... id..." >&2; exit 2 ;;
    *) ids+=("$1") ;;
  esac
  shift
done
[ ${#ids[@]} -gt 0 ] || { echo "usage: check_switched.sh [--ignore wire]... id..." >&2; exit 2; }

failed=0
for id in "${ids[@]}"; do
  out=build/mutants/switched/$id
  rm -rf "$out"
  mkdir -p "$out"
  file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' dv/mutants/mutants.tsv)
  if [ -z "$file" ] || ! grep -q "^$id	" dv/mutants/switched.tsv; then
    echo "switched: $id FAILED (no row or no switched form)"
    failed=$((failed + 1))
    continue
  fi
  module=$(basename "$file" .v)

  # Write the plain mutant and the switched form with the switch tied high, then the product
  # and the switched form with it tied low, each under a module name of its own
  ID=$id python3 - "$file" "$module" "$out" <<'EOF' || { echo "switched: $id FAILED (lines not found)"; failed=$((failed + 1)); continue; }
import os
import re
import sys

path, module, out = sys.argv[1:]
row_id = os.environ["ID"]
row = next(l.rstrip("\n").split("\t") for l in open("dv/mutants/mutants.tsv") if l.startswith(row_id + "\t"))
switched = next(l.rstrip("\n").split("\t") for l in open("dv/mutants/switched.tsv") if l.startswith(row_id + "\t"))
product = open(path).read().split("\n")


# Find a line by its text as run.sh does, the occurrence nearest the drawn line, never a tie
def locate(text, drawn):
    found = [n for n, line in enumerate(product) if line.replace("\t", " ") == text]
    if not found:
        sys.exit(1)
    found.sort(key=lambda n: abs(n + 1 - drawn))
    if len(found) > 1 and abs(found[0] + 1 - drawn) == abs(found[1] + 1 - drawn):
        sys.exit(1)
    return found[0]


own = locate(row[6], int(row[3]))
mutant = list(product)
mutant[own] = row[7]
switch_form = list(product)
switch_form[locate(switched[2], own + 1) if len(switched) > 2 and switched[2] else own] = switched[1]


def write(lines, name, level):
    text = "\n".join(lines).replace("module " + module, "module " + name, 1)
    if level is not None:
        text = re.sub(r"\n *\);\n", "\n);\n  wire pgt_mutant_%s = 1'b%d;\n" % (row_id.lower(), level), text, count=1)
    open(os.path.join(out, name + ".v"), "w").write(text)


write(mutant, "gold1", None)
write(switch_form, "gate1", 1)
write(product, "gold0", None)
write(switch_form, "gate0", 0)
EOF

  # Prove each pair equal by induction over the matched registers
  : >"$out/ignore"
  [ ${#ignore[@]} -eq 0 ] || printf '%s\n' "${ignore[@]}" >"$out/ignore"
  others=$(ls rtl/lib/*.v rtl/common/*.v "$(dirname "$file")"/*.v | grep -vxF "$file" | tr '\n' ' ')
  for level in 1 0; do
    script=""
    for side in gold gate; do
      script+="read_slang -Irtl/include $others $out/$side$level.v --top $side$level; hierarchy -top $side$level; "
      script+="proc; flatten; memory; memory_map; opt_clean; async2sync; rename $side$level $side; design -stash $side; "
    done
    script+="design -copy-from gold -as gold gold; design -copy-from gate -as gate gate; "
    script+="equiv_make -blacklist $out/ignore gold gate equiv; hierarchy -top equiv; "
    script+="equiv_simple -seq 2; equiv_induct -seq 4; equiv_status -assert"
    if yosys -q -l "$out/switch$level.log" -p "$script" >/dev/null 2>&1 &&
      grep -q "Equivalence successfully proven" "$out/switch$level.log"; then
      echo "switched: $id with the switch at $level passed"
    else
      echo "switched: $id with the switch at $level FAILED (see $out/switch$level.log)"
      failed=$((failed + 1))
    fi
  done
done

if [ "$failed" -eq 0 ]; then
  echo "PASS switched forms of ${ids[*]}"
else
  echo "FAIL switched forms: $failed checks failed"
  exit 1
fi
