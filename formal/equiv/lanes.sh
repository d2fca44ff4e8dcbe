#!/usr/bin/env bash
# Two-lane equivalence of the lane-count units
#
# Usage: formal/equiv/lanes.sh [build] [unit ...]

set -uo pipefail

# The last commit before any unit took NUM_LANES, and the last before the counter bank
# took it
base=1069bbd
bank_base=19870c1
build="${1:-build}/equiv"
shift || true
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  units=(rsl_tokenize rsl_chain rsl_qpre rsl_qmul rsl_rcount_counter rsl_rcount)
fi
jobs="${EQUIV_JOBS:-2}"

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
root=$(pwd)

if ! command -v eqy >/dev/null; then
  echo "equiv: FAIL, eqy is not on PATH"
  exit 1
fi
for commit in "$base" "$bank_base"; do
  if ! git cat-file -e "$commit^{commit}" 2>/dev/null; then
    echo "equiv: FAIL, commit $commit is not in this clone"
    exit 1
  fi
done

# The counter bank's own logic, with its counters, weighting stage and clock gates as
# black boxes, against its copy before it took NUM_LANES. The counters and the weighting
# stage are proved above. Their instances pass NUM_LANES, equal to its default at two
# lanes, and the override is taken out of the copy so that each black box instance
# matches its old one by name, type and parameters, and is checked at its inputs.
bank_equiv() {
  local work="$build/rsl_rcount" start=$SECONDS
  rm -rf "$work"
  mkdir -p "$work"
  git show "$bank_base:rtl/rsl_rcount.v" | sed 's/^module rsl_rcount /module gold_rcount /' \
    >"$work/gold.v"
  sed 's/^module rsl_rcount /module gate_rcount /' rtl/rsl_rcount.v |
    perl -0pe 's/(rsl_qpre|rsl_rcount_counter) #\(\s*\.NUM_LANES\(NUM_LANES\)\s*\)/$1/g' \
      >"$work/gate.v"
  cat >"$work/rsl_rcount.ys" <<YS
read_verilog -sv -I$root/rtl $root/$work/gold.v $root/$work/gate.v $root/rtl/rsl_fifo.v $root/rtl/rsl_rs_rom.v
read_verilog -sv -lib -I$root/rtl $root/rtl/rsl_clkgate.v $root/rtl/rsl_qpre.v $root/rtl/rsl_rcount_counter.v
hierarchy -check
proc
memory -nomap
memory_map
flatten
opt_clean
async2sync
equiv_make gold_rcount gate_rcount equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
  echo "equiv: rsl_rcount (bank logic) at default parameters against $bank_base running"
  if yosys -q -l "$work/yosys.log" "$work/rsl_rcount.ys" >/dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$work/yosys.log"; then
    echo "equiv: rsl_rcount PASS, $(grep -o -E '[0-9]+ are proven' "$work/yosys.log" | tail -n 1)" \
      "\$equiv cells, $((SECONDS - start)) s"
    return 0
  fi
  echo "equiv: rsl_rcount FAIL, log $work/yosys.log"
  grep -E "ERROR|unproven" "$work/yosys.log" | head -n 8 | sed 's/^/equiv:   /'
  return 1
}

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
  if [ "$unit" = rsl_rcount ]; then
    bank_equiv || failed=$((failed + 1))
    continue
  fi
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
