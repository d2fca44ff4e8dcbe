#!/usr/bin/env bash
# Two-lane slice buffers against an earlier commit

set -euo pipefail

commit="${1:-1069bbd}"
work="${2:-build}/sbuf_equiv"
export TMPDIR=/tmp
cd "$(dirname "$0")/../.."

gold="$work/gold"
submodules=(rsl_sbuf_wr rsl_sbuf_bank rsl_sbuf_rd rsl_clkgate)
shared=(rsl_fifo.v rsl_spram_tile.v rsl_spram.v rsl_scan_pos.v rsl_scan_raster.v rsl_scan_rot.v
  rsl_scan.v rsl_sbuf_wr.v rsl_sbuf_bank.v rsl_sbuf_ahead.v rsl_sbuf_rd.v rsl_sbuf.v
  macros/fakeram7_256x32.v macros/fakeram7_64x256.v)
added=(rsl_scan_odd_bank.v rsl_scan_odd_row.v rsl_scan_word.v rsl_sbuf_lane.v rsl_sbuf_wr3.v
  rsl_sbuf_bank3.v rsl_sbuf_rd3.v)

# Take the RTL of the earlier commit
echo "sbuf_equiv: rtl/ of $commit into $gold"
rm -rf "$work"
mkdir -p "$gold"
git archive "$commit" rtl | tar -x -C "$gold"

# The sub-modules must be the same text, so that only rsl_sbuf itself is compared
for file in "${shared[@]}" rsl_defs.vh; do
  if [ "$file" != rsl_sbuf.v ] && ! cmp -s "rtl/$file" "$gold/rtl/$file"; then
    echo "sbuf_equiv: FAIL, rtl/$file differs from $commit, compare it on its own"
    exit 1
  fi
done
echo "sbuf_equiv: every sub-module of rsl_sbuf is the same text as in $commit"

# Elaborate both tops with the sub-modules as black boxes and the open clock gate of the proofs
boxes=()
for module in "${submodules[@]}"; do boxes+=(--blackboxed-module "$module"); done
elaborate() {
  local rtl="$1" out="$2"
  shift 2
  yosys -q -p "read_slang -I$rtl $* formal/common/rsl_clkgate.sv --top rsl_sbuf ${boxes[*]};
    hierarchy -top rsl_sbuf; proc; opt_clean; write_rtlil $out" >"$out.log" 2>&1 ||
    { echo "sbuf_equiv: FAIL, elaboration of $rtl, see $out.log"; exit 1; }
}
elaborate "$gold/rtl" "$work/gold_generate.il" "${shared[@]/#/$gold/rtl/}"
elaborate rtl "$work/gate_generate.il" "${shared[@]/#/rtl/}" "${added[@]/#/rtl/}"

# Drop the generate scope of the two-lane branch from the names of both sides, so that a
# commit after the lane count can be the reference too
for side in gold gate; do
  sed -e 's/\\g_two\./\\/g; s/\$g_two\./$/g; s/"g_two /"/g' "$work/${side}_generate.il" \
    >"$work/$side.il"
done

# Both tops must give their sub-modules the same parameters
for side in gold gate; do
  awk '/^  cell \\rsl_/ { inside = 1; print } inside && /parameter/ { print } /^  end/ { inside = 0 }' \
    "$work/$side.il" >"$work/$side.params"
done
if ! diff -q "$work/gold.params" "$work/gate.params" >/dev/null; then
  echo "sbuf_equiv: FAIL, the sub-modules get other parameters"
  exit 1
fi
echo "sbuf_equiv: sub-module parameters equal"

# Compare the tops with every sub-module connection cut into ports, from one zero state. The
# luma stream is tied off on both sides, because two lanes ignore it.
yosys -q -p "read_rtlil $work/gate.il; delete rsl_sbuf/w:s_luma_*; rename rsl_sbuf gate;
  read_rtlil -overwrite $work/gold.il; delete rsl_sbuf/w:s_luma_*; rename rsl_sbuf gold;
  memory -nomap; memory_map; opt_clean;
  expose -evert gold/t:rsl_* gate/t:rsl_*;
  miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter; hierarchy -top miter;
  setundef -zero -init; async2sync; write_rtlil $work/miter.il" >"$work/miter.log" 2>&1 ||
  { echo "sbuf_equiv: FAIL, miter, see $work/miter.log"; exit 1; }

cat >"$work/miter.sby" <<EOF
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil miter.il
prep -top miter

[files]
$PWD/$work/miter.il
EOF

echo "sbuf_equiv: proving the miter (abc pdr)"
if sby -f -d "$work/prove" "$work/miter.sby" >"$work/prove.log" 2>&1 &&
  grep -q "DONE (PASS" "$work/prove.log"; then
  echo "sbuf_equiv: PASS, rsl_sbuf at default parameters equals $commit (unbounded)"
else
  echo "sbuf_equiv: FAIL, see $work/prove.log"
  exit 1
fi
