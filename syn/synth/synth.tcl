# Rossland-VENC hierarchical synthesis

yosys -import

set repo $::env(REPO_DIR)
set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set libs $::env(SYNTH_LIBS)
set macro_libs $::env(SYNTH_MACRO_LIBS)
set dont_use {}
foreach cell $::env(SYNTH_DONT_USE) {
  lappend dont_use -dont_use $cell
}
set lib_args {}
foreach lib [concat $libs $macro_libs] {
  lappend lib_args -liberty $lib
}

# Read the cells and macros as black boxes
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs {*}$macro_libs

# Read the RTL, leaving the macros and the separately synthesized modules as black boxes
set macro_args {}
foreach lib $macro_libs {
  lappend macro_args --blackboxed-module [file rootname [file tail $lib]]
}
foreach module $::env(SYNTH_BLACKBOXES) {
  if { $module != $top } {
    lappend macro_args --blackboxed-module $module
  }
}
set params {}
foreach pair $::env(SYNTH_PARAMS) {
  lappend params -G $pair
}
read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top $top \
  -I$repo/rtl -f $repo/rtl/rsl_venc.f {*}$macro_args {*}$params
setattr -unset init
hierarchy -check -top $top
tee -o $out/hierarchy.txt ls

# Give each bit of a register marked keep its own kept flop. The frontend puts the
# attribute on the wire only, and wreduce and opt_merge would fold copies of a
# register that exist to split its fanout. Skip the step when nothing is marked,
# because an empty techmap alone still changes the netlists of the other modules.
set kept_flops {w:* a:keep %i %ci1:+[Q] t:$*dff* t:$_*DFF*_ %u %i}
tee -q -o $out/kept_flops.txt select -count {*}$kept_flops
set kept_file [open $out/kept_flops.txt]
set kept_count [lindex [read $kept_file] 0]
close $kept_file
if { $kept_count > 0 } {
  techmap {*}$kept_flops
  setattr -set keep 1 {*}$kept_flops
  tee -q -o $out/kept_flops.txt select -count {*}$kept_flops
}

# Map each module once, keeping the hierarchy
synth -top $top -noabc -noshare \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

# Map flops and logic to the cells
dfflibmap {*}$lib_args {*}$dont_use
opt
setundef -zero
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script {*}$lib_args {*}$dont_use \
  -constr $out/abc.constr -D $::env(SYNTH_PERIOD)
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
insbuf -buf BUFx2_ASAP7_75t_R A Y

# Report and write the netlist
tee -o $out/check.txt check
tee -o $out/stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -noexpr -nohex -nodec $out/netlist.v
