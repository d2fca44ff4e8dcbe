#!/usr/bin/env bash
# Two-lane equivalence of the lane-count units
#
# Usage: formal/equiv/lanes.sh [build] [unit ...]

set -uo pipefail

# The last commit before any unit took NUM_LANES, the last before the counter bank took
# it, and the last before the register block took it, which is after its split
base=1069bbd
bank_base=19870c1
csr_base=a3393a8
build="${1:-build}/equiv"
shift || true
units=("$@")
if [ "${#units[@]}" -eq 0 ]; then
  units=(rsl_tokenize rsl_chain rsl_qpre rsl_qmul rsl_rcount_counter rsl_rcount rsl_quant rsl_pwr
    rsl_pack_wr rsl_csr rsl_proxy rsl_venc)
fi
jobs="${EQUIV_JOBS:-2}"

export TMPDIR=/tmp
cd "$(dirname "$0")/../.."
root=$(pwd)

if ! command -v eqy >/dev/null; then
  echo "equiv: FAIL, eqy is not on PATH"
  exit 1
fi
for commit in "$base" "$bank_base" "$csr_base"; do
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

# Take out the named port connections of one instance, and the comma left before its ")"
drop_ports() {
  INSTANCE="$1" PORTS="$2" perl -0pe '
    s{(\) \Q$ENV{INSTANCE}\E \()(.*?)(\n\s*\);)}{
      my ($head, $body, $tail) = ($1, $2, $3);
      $body = join("", grep { !/^\s*\.(?:$ENV{PORTS})\s*\(/ } split(/(?=\n)/, $body));
      $body =~ s/,(\s*)\z/$1/;
      "$head$body$tail"
    }se'
}

# Give every instance of a module the named parameter overrides
add_overrides() {
  MODULE="$1" OVERRIDES="$2" perl -0pe '
    s{^(  \Q$ENV{MODULE}\E #\(\n)}{$1      $ENV{OVERRIDES},\n}mg or
      s{^(  \Q$ENV{MODULE}\E) (u_\w+ \()}{$1 #(\n      $ENV{OVERRIDES}\n  ) $2}mg'
}

# Edit the old parent so that its instances take the overrides of the new one, each
# written as its two-lane value
edit_gold() {
  case "$1" in
    rsl_venc)
      add_overrides rsl_csr '.NUM_LANES(2),
      .RD_DATA_W(256)' |
        add_overrides rsl_fetch '.NUM_LANES(2),
      .RD_DATA_W(256)' |
        add_overrides rsl_proxy '.NUM_LANES(2)' |
        add_overrides rsl_dct '.NUM_LANES(2)' |
        add_overrides rsl_sbuf '.NUM_LANES(2)' |
        add_overrides rsl_rcount '.NUM_LANES(2)' |
        add_overrides rsl_quant '.NUM_LANES(2)' |
        add_overrides rsl_ent '.NUM_LANES(2)'
      ;;
    *) cat ;;
  esac
}

# Edit the new parent. The luma stream between the DCT and the slice buffers is idle at
# two lanes, which luma_idle checks on both sub-modules.
edit_gate() {
  case "$1" in
    rsl_venc)
      drop_ports u_dct 'cfg_chroma444|m_luma_\w+' | drop_ports u_sbuf 's_luma_\w+'
      ;;
    *) cat ;;
  esac
}

# At two lanes the DCT drives its luma outputs with zeros and reads neither its chroma
# format nor the luma ready, and the slice buffers drive s_luma_ready low and read no
# other luma port. Each is checked on the module alone. Its sub-modules are black boxes, cut
# out before the outputs are proved, so that their outputs are free.
luma_idle() {
  local work="$1"
  yosys -q -l "$work/luma_idle.log" -p "
    read_verilog -sv -I$root/rtl $root/rtl/rsl_dct.v $root/rtl/rsl_sbuf.v
    read_verilog -sv -lib -I$root/rtl $(printf " $root/rtl/%s.v" rsl_dct_feed rsl_dct_lane \
    rsl_dct_luma rsl_fifo rsl_clkgate rsl_sbuf_bank rsl_sbuf_bank3 rsl_sbuf_rd rsl_sbuf_rd3 \
    rsl_sbuf_wr rsl_sbuf_wr3)
    hierarchy -check
    proc
    memory
    opt -purge
    select -assert-none rsl_dct/w:cfg_chroma444 rsl_dct/w:m_luma_ready %u %co1 rsl_dct/c:* %i
    select -assert-none rsl_sbuf/w:s_luma_valid rsl_sbuf/w:s_luma_data %u rsl_sbuf/w:s_luma_col \
      %u rsl_sbuf/w:s_luma_tag %u %co1 rsl_sbuf/c:* %i
    delete t:rsl_* t:\$paramod*
    sat -seq 1 -verify -prove m_luma_valid 1'b0 -prove m_luma_data 256'd0 -prove m_luma_col 3'd0 \
      -prove m_luma_tag 32'd0 rsl_dct
    sat -seq 1 -verify -prove s_luma_ready 1'b0 rsl_sbuf
  " >/dev/null 2>&1
}

# A parent's own logic against its old copy, with every sub-module a black box. An
# instance is merged with its old one only if name, type, parameters and ports match,
# otherwise the outputs of the two stay apart and the proof fails.
parent_equiv() {
  local unit="$1" commit="$2" work="$build/$1" start=$SECONDS child
  shift 2
  local children=("$@")
  rm -rf "$work"
  mkdir -p "$work"

  git show "$commit:rtl/$unit.v" | sed "s/^module $unit /module gold /" | edit_gold "$unit" \
    >"$work/gold.v"
  sed "s/^module $unit /module gate /" "rtl/$unit.v" | edit_gate "$unit" >"$work/gate.v"
  local lib_list
  lib_list=$(for child in "${children[@]}"; do printf ' %s' "$root/rtl/$child.v"; done)
  cat >"$work/$unit.ys" <<YS
read_verilog -sv -I$root/rtl $root/$work/gold.v $root/$work/gate.v
read_verilog -sv -lib -I$root/rtl$lib_list
hierarchy -check
proc
opt_clean
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
select -assert-none c:u_*_gold c:u_*_gate
equiv_simple -seq 5
equiv_induct -seq 5
equiv_status -assert
YS
  echo "equiv: $unit (own logic) at default parameters against $commit running"
  if yosys -q -l "$work/yosys.log" "$work/$unit.ys" >/dev/null 2>&1 &&
    grep -q "Equivalence successfully proven" "$work/yosys.log"; then
    echo "equiv: $unit PASS, $(grep -o -E '[0-9]+ are proven' "$work/yosys.log" | tail -n 1)" \
      "\$equiv cells, $((SECONDS - start)) s"
    return 0
  fi
  echo "equiv: $unit FAIL, log $work/yosys.log"
  grep -E "ERROR|unproven|Unproven" "$work/yosys.log" | head -n 8 | sed 's/^/equiv:   /'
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
    rsl_quant) echo rsl_quant.v rsl_qpre.v rsl_qmul.v rsl_rw_rom.v rsl_rs_rom.v rsl_fifo.v ;;
    rsl_pwr) echo rsl_pwr.v ;;
    rsl_pack_wr) echo rsl_pack_wr.v rsl_fifo.v ;;
    rsl_csr)
      echo rsl_csr.v rsl_csr_regs.v rsl_csr_queue.v rsl_csr_frame.v rsl_csr_check.v \
        rsl_csr_result.v rsl_csr_proxy.v rsl_fifo.v rsl_spram.v rsl_spram_tile.v \
        macros/fakeram7_256x256.v macros/fakeram7_64x256.v macros/fakeram_256x128.v \
        macros/fakeram_256x64.v macros/fakeram7_128x64.v macros/fakeram7_256x32.v \
        macros/fakeram7_256x34.v macros/fakeram7_2048x39.v macros/fakeram_512x8.v
      ;;
    *) return 1 ;;
  esac
}

# Base commit of each unit
unit_base() {
  case "$1" in
    rsl_csr) echo "$csr_base" ;;
    *) echo "$base" ;;
  esac
}

# Purge unused named wires of the larger units, as the earlier eqy runs of the quantizer
# did. Its scale table otherwise gives over 4,000 partitions of mostly one bit each.
unit_clean() {
  case "$1" in
    rsl_quant | rsl_csr | rsl_pack_wr) echo "opt_clean -purge" ;;
    *) echo opt_clean ;;
  esac
}

# CONFIG at 0x030 is a register that the lane count brought, read as 0x00202002 on every
# two-lane build. Give the old register file the same read, so that the proof covers every
# other address and all of the logic behind them.
patch_gold() {
  local unit="$1" gold="$2"
  [ "$unit" = rsl_csr ] || return 0
  perl -0pi -e '
    s{(\n( *)localparam \[9:0\] WORD_RESULT_PROXY_BYTES = [^\n]*)}
      {$1\n$2localparam [9:0] WORD_CONFIG = REG_CONFIG[11:2];};
    s{(\n( *)WORD_RESULT_PROXY_BYTES: read_value = [^\n]*)}
      {$1\n$2WORD_CONFIG: read_value = 32'"'"'h00202002;}' "$gold/rsl_csr_regs.v"
  [ "$(grep -c WORD_CONFIG "$gold/rsl_csr_regs.v")" -eq 2 ]
}

failed=0
for unit in "${units[@]}"; do
  case "$unit" in
    rsl_rcount)
      bank_equiv || failed=$((failed + 1))
      continue
      ;;
    rsl_proxy)
      # Its sub-modules must be the old text, so that only rsl_proxy itself differs
      children=(rsl_proxy_mean rsl_proxy_plane rsl_proxy_drain rsl_clkgate)
      for child in "${children[@]}"; do
        if ! git diff --quiet "$base" -- "rtl/$child.v"; then
          echo "equiv: rsl_proxy FAIL, rtl/$child.v differs from $base"
          failed=$((failed + 1))
          continue 2
        fi
      done
      parent_equiv rsl_proxy "$base" "${children[@]}" || failed=$((failed + 1))
      continue
      ;;
    rsl_venc)
      mkdir -p "$build/rsl_venc_luma"
      if ! luma_idle "$build/rsl_venc_luma"; then
        echo "equiv: rsl_venc FAIL, the two-lane luma stream is not idle," \
          "log $build/rsl_venc_luma/luma_idle.log"
        failed=$((failed + 1))
        continue
      fi
      echo "equiv: rsl_venc, the two-lane luma stream of rsl_dct and rsl_sbuf is idle"
      parent_equiv rsl_venc "$base" rsl_csr rsl_fetch rsl_proxy rsl_alpha rsl_dct rsl_sbuf \
        rsl_rcount rsl_qsearch rsl_quant rsl_ent rsl_pack rsl_pwr || failed=$((failed + 1))
      continue
      ;;
  esac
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
  unit_commit=$(unit_base "$unit")
  for file in $files rsl_defs.vh rsl_token.vh rsl_lanes.vh; do
    mkdir -p "$(dirname "$work/gold/$file")"
    git show "$unit_commit:rtl/$file" >"$work/gold/$file"
  done
  clean=$(unit_clean "$unit")
  if ! patch_gold "$unit" "$work/gold"; then
    echo "equiv: FAIL, the copy of $unit at $unit_commit could not be edited"
    failed=$((failed + 1))
    continue
  fi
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
read_verilog -sv $root/formal/common/rsl_clkgate.sv
prep -flatten -top $unit
memory_map
$clean

[gate]
read_verilog -I$root/rtl$gate_list
read_verilog -sv $root/formal/common/rsl_clkgate.sv
prep -flatten -top $unit
memory_map
$clean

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

  echo "equiv: $unit at default parameters against $unit_commit running"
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
