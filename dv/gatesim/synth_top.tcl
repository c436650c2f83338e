# yosys -c dv/gatesim/synth_top.tcl from the repository root, with GDR_TOP,
# GDR_PARAMS, GDR_FILELIST (the build's file list) and GDR_OUT set.
# The cell mapping is the one of syn/synth_unit.tcl. Without GDR_ASAP7_MACROS
# every RAM wrapper holds a plain array, and those arrays stay behavioural
# arrays in the netlist, so it simulates without macro models.
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set top $::env(GDR_TOP)
set out $::env(GDR_OUT)
set period 1876
file mkdir $out

set std_libs [glob $lib_dir/asap7sc7p5t_*_RVT_SS_nldm_2*.lib.gz]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set dont_use {-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*}

set params {}
foreach param $::env(GDR_PARAMS) {
  lappend params -G $param
}
yosys read_slang -D SYNTHESIS {*}$params --top $top -f $::env(GDR_FILELIST)
yosys synth -top $top -flatten -run begin:fine

# map every array except the ones of the RAM wrappers
yosys opt -fast -full
yosys select -set wrapper_mems {t:$mem_v2 a:memid=*g_flops.mem %i}
yosys memory_map {t:$mem_v2 @wrapper_mems %d}
yosys opt -full
yosys techmap
yosys opt -fast
yosys abc
yosys opt -fast

yosys rename -wire -suffix _reg {t:$_*DFF*}
yosys dfflibmap -liberty $seq_lib {*}$dont_use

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
yosys write_rtlil $out/mapped.il

yosys setundef -zero
# constant ports of the kept arrays stay constants, which the Verilog backend
# needs to print them
yosys hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L {t:* t:$mem_v2 %d}
yosys opt_clean -purge
yosys tee -o $out/stat.txt stat {*}$abc_libs
yosys write_verilog -noattr $out/$top.v
