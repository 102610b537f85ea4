yosys -import
set out $::env(OUT)
set top $::env(TOP)
set rtl {}
foreach line [split [string trim [read [open rtl/apz_inner_siso.f]]] "\n"] { lappend rtl $line }
set seq_lib $out/lib/SEQ_RVT_SS_nldm_220123.lib
set comb_lib $out/combinational.lib

read_slang -D SYNTHESIS {*}$rtl --top $top
synth -top $top -flatten
dfflibmap -liberty $seq_lib

set constr $out/abc.constr
set handle [open $constr w]
puts $handle "set_driving_cell BUFx2_ASAP7_75t_R"
puts $handle "set_load 3.898"
close $handle
abc -script $::env(FLOW_HOME)/scripts/abc_speed.script -liberty $comb_lib -constr $constr -D 1876

opt_clean
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/$top.stat.txt stat -liberty $comb_lib -liberty $seq_lib
write_verilog -noattr $out/$top.v
