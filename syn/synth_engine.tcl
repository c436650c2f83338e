# yosys -c syn/synth_engine.tcl, from the repository root, with GDR_LANES set (96 if not)
set lib_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set out build/synth_engine
file mkdir $out
set lanes [expr {[info exists ::env(GDR_LANES)] ? $::env(GDR_LANES) : 96}]
set period 1876

set std_libs [list \
  $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
set seq_lib $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
set rtl [list rtl/gdr_pkg.sv rtl/gdr_bg_pkg.sv rtl/gdr_ldpc_pkg.sv rtl/gdr_fifo.sv \
  rtl/gdr_ram_1r1w.sv rtl/gdr_circ_shifter.sv rtl/gdr_bg_rom.sv rtl/gdr_ldpc_fetch.sv \
  rtl/gdr_ldpc_sched.sv rtl/gdr_ldpc_lane_array.sv rtl/gdr_ldpc_readout.sv \
  rtl/gdr_ldpc_core.sv]

# register files stay macros
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  yosys read_liberty -lib $lib_dir/$macro.lib
}
yosys read_slang -D GDR_ASAP7_MACROS -D SYNTHESIS -I rtl --top gdr_ldpc_core -G LANES=$lanes {*}$rtl
yosys synth -top gdr_ldpc_core -flatten
# name flops after their registers
yosys rename -wire -suffix _reg {t:$_*DFF*}

set abc_libs {}
foreach lib [concat $std_libs [list $seq_lib]] {
  lappend abc_libs -liberty $lib
}
yosys dfflibmap -liberty $seq_lib -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*

# delay-driven mapping with fanout buffering, as the stock flow does
set script [open $out/abc.script w]
puts $script "&get -n\n&st\n&dch\n&nf\n&put\nbuffer -c\ntopo\nstime -c\nupsize -c\ndnsize -c"
close $script
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898"
close $constr
yosys abc -D $period -script $out/abc.script -constr $out/abc.constr {*}$abc_libs \
  -dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7*
yosys setundef -zero
yosys hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge
yosys tee -o $out/stat_$lanes.txt stat {*}$abc_libs
yosys write_verilog -noattr -noexpr $out/gdr_ldpc_core_$lanes.v
