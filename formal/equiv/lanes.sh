#!/usr/bin/env bash
# Two-lane equivalence of the lane-count units
#
# Usage: formal/equiv/lanes.sh [build] [unit ...]

set -uo pipefail

# The last commit before any unit took NUM_LANES
base=1069bbd
build="${1:-build}/equiv"
shift || true
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  units=(rsl_tokenize rsl_chain rsl_qpre rsl_qmul rsl_rcount_counter)
fi
jobs="${EQUIV_JOBS:-2}"

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
root=$(pwd)

if ! command -v eqy >/dev/null; then
  echo "equiv: FAIL, eqy is not on PATH"
  exit 1
fi
if ! git cat-file -e "$base^{commit}" 2>/dev/null; then
  echo "equiv: FAIL, commit $base is not in this clone"
  exit 1
fi

# RTL files of each unit, the unit first
unit_files() {
  case "$1" in
    rsl_tokenize) echo rsl_tokenize.v ;;
    rsl_chain) echo rsl_chain.v ;;
    rsl_qpre) echo rsl_qpre.v rsl_rw_rom.v ;;
    rsl_qmul) echo rsl_qmul.v ;;
    rsl_rcount_counter)
      echo rsl_rcount_counter.v rsl_qmul.v rsl_tokenize.v rsl_chain.v rsl_code.v
      ;;
    *) return 1 ;;
  esac
}

failed=0
for unit in "${units[@]}"; do
  if ! files=$(unit_files "$unit"); then
    echo "equiv: FAIL, no file list for $unit"
    failed=$((failed + 1))
    continue
  fi
  work="$build/$unit"
  rm -rf "$work"
  mkdir -p "$work/gold"

  # Take the base copy. Where a module has gained the padding input, give its base copy
  # the same port unused, so that both sides match and the proof covers every value of it.
  for file in $files rsl_defs.vh rsl_token.vh; do
    git show "$base:rtl/$file" >"$work/gold/$file"
  done
  for file in $files; do
    if grep -q -E '^ *input wire \[1:0\] s_pad,' "rtl/$file"; then
      sed -i -E 's/^( *input wire +(\[[^]]*\] +)?s_last,)$/\1\n    input wire [1:0] s_pad,/' \
        "$work/gold/$file"
    fi
  done

  gold_list=$(for file in $files; do printf ' %s' "$root/$work/gold/$file"; done)
  gate_list=$(for file in $files; do printf ' %s' "$root/rtl/$file"; done)
  # Leave the tokenizer's nonzero flags and local runs unmatched. One side folds bits of
  # them to constants that the other side reads, so a cut there would part equal terms.
  cat >"$work/$unit.eqy" <<EQY
[gold]
read_verilog -I$root/$work/gold$gold_list
prep -flatten -top $unit
memory_map
opt_clean

[gate]
read_verilog -I$root/rtl$gate_list
prep -flatten -top $unit
memory_map
opt_clean

[match *]
gold-nomatch *nonzero_next*
gold-nomatch *local_next*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
EQY

  echo "equiv: $unit at default parameters against $base running"
  start=$SECONDS
  eqy -j "$jobs" -f -d "$work/run" "$work/$unit.eqy" >"$work/eqy.log" 2>&1
  rc=$?
  partitions=$(grep -c "Successfully proved equivalence of partition" "$work/eqy.log")
  if [ "$rc" -eq 0 ] && grep -q "DONE (PASS" "$work/eqy.log"; then
    echo "equiv: $unit PASS, $partitions partitions proved, $((SECONDS - start)) s"
  else
    echo "equiv: $unit FAIL (eqy exit $rc), log $work/eqy.log"
    grep -E "ERROR|Failed|unproven|failed" "$work/eqy.log" | head -n 8 | sed 's/^/equiv:   /'
    failed=$((failed + 1))
  fi
done

echo "equiv: $((${#units[@]} - failed)) passed, $failed failed"
[ "$failed" -eq 0 ]
