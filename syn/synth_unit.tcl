# yosys -c syn/synth_unit.tcl from the repository root, with GDR_TOP and GDR_PARAMS set, and
# GDR_RUN naming the output folder when it is not the top
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set top $::env(GDR_TOP)
set out build/synth/[expr {[info exists ::env(GDR_RUN)] ? $::env(GDR_RUN) : $top}]
set period 1876
file mkdir $out

set std_libs [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib.gz]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set macros {fakeram7_64x256 fakeram7_256x256 fakeram7_2048x39
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64}
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*}

# packages first, every other module from the library directory
set params {}
foreach param $::env(GDR_PARAMS) {
  lappend params -G $param
}
foreach macro $macros {
  yosys read_liberty -lib $lib_dir/$macro.lib
}
# a synthesis-only wrapper sits in syn/
set top_file rtl/$top.sv
if {![file exists $top_file]} {
  set top_file syn/$top.sv
}
# modules named in GDR_KEEP are mapped on their own, as in their unit runs, and flattened only
# after mapping, so their paths do not depend on how abc maps the rest of a whole top
set keep [expr {[info exists ::env(GDR_KEEP)] ? $::env(GDR_KEEP) : {}}]
set hierarchy [expr {[llength $keep] ? {--keep-hierarchy} : {}}]
yosys read_slang -D GDR_ASAP7_MACROS -D SYNTHESIS -I rtl {*}$params {*}$hierarchy --top $top \
  rtl/gdr_pkg.sv {*}[glob rtl/gdr_*_pkg.sv] $top_file -y rtl --libext .sv
yosys hierarchy -top $top
foreach module $keep {
  yosys setattr -mod -set keep_hierarchy 1 $module\$*
}
yosys synth -top $top -flatten
# name flops after their registers
yosys rename -wire -suffix _reg {t:$_*DFF*}
yosys dfflibmap -liberty $seq_lib {*}$dont_use

# delay-driven mapping with fanout buffering, as the stock flow does
set script [open $out/abc.script w]
puts $script "&get -n\n&st\n&dch\n&nf\n&put\nbuffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898"
close $constr
set abc_libs {}
foreach lib [concat $std_libs [list $seq_lib]] {
  lappend abc_libs -liberty $lib
}
yosys abc -D $period -script $out/abc.script -constr $out/abc.constr {*}$abc_libs {*}$dont_use

if {[llength $keep]} {
  yosys setattr -mod -unset keep_hierarchy *
  yosys flatten
}
yosys setundef -zero
yosys hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys tee -o $out/stat.txt stat {*}$abc_libs
yosys write_verilog -noattr -noexpr $out/$top.v
