yosys -import

# run by the synth target of the Makefile, with these settings in the environment
foreach name {SYN_TOP SYN_PARAMS SYN_OUT LIB_DIR RTL_F MACRO_MODELS FLOW_HOME} {
  if {![info exists ::env($name)]} {
    error "$name is not set"
  }
}
set top $::env(SYN_TOP)
set out $::env(SYN_OUT)
set libs [lsort [glob $::env(LIB_DIR)/asap7sc7p5t_*.lib]]
set macros [lsort [glob $::env(LIB_DIR)/fake*.lib]]
set dont_use {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $cell
}
set liberty {}
foreach lib $libs {
  lappend liberty -liberty $lib
}

# standard cells as black boxes with known pin directions
foreach lib $libs {
  read_liberty -lib -overwrite -setattr liberty_cell $lib
}

# the macros stay black boxes, with the pins of their Liberty views
read_slang -DSYNTHESIS -DCM_MACRO_BLACKBOX --ignore-assertions -f $::env(RTL_F) \
  {*}$::env(MACRO_MODELS) --top $top {*}$::env(SYN_PARAMS)
setattr -unset init
hierarchy -check -top $top

synth -top $top -flatten -noabc \
  -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
opt -purge

# registers keep the names of their nets in the timing reports
yosys rename -wire -suffix _reg {t:$_*DFF*}

# flops first, then the combinational logic at the target clock
dfflibmap -liberty $::env(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib {*}$dont_use
opt
setundef -zero
set constraints [open $out.abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
# ABC buffers every net past a fanout of eight, flop outputs included, because the flops are
# weak drivers and the timer here has no repair step. The largest units take the quick mapping
# script, as the full one runs for over half an hour on them.
set period 3000
set sizing "buffer -p -N 8; upsize -D $period; dnsize -D $period; stime -p"
if {[info exists ::env(SYN_ABC)] && $::env(SYN_ABC) eq "fast"} {
  set script "strash; &get -n; &nf -D $period; &put; $sizing"
} else {
  set script "strash; &get -n; &fraig -x; &put; scorr; dc2; dretime; strash; &get -n; &dch -f;\
    &nf -D $period; &put; $sizing"
}
abc {*}$liberty {*}$dont_use -constr $out.abc.constr -D $period \
  -script "+[string map {{ } ,} $script]"

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# An output wired straight to an input, such as an identity strap copied into a header, gets a
# buffer, so that the timer sees a path and can tell where the output comes from.
insbuf -buf BUFx2_ASAP7_75t_R A Y
check -assert -mapped

set macro_liberty {}
foreach lib $macros {
  lappend macro_liberty -liberty $lib
}
tee -o $out.stat.txt stat {*}$liberty {*}$macro_liberty
write_verilog -noattr -noexpr -nohex -nodec $out.v
