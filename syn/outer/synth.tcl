yosys -import
set out $::env(OUT)
set top $::env(TOP)
set name $::env(NAME)
set rtl {rtl/apz_pkg.sv rtl/apz_maxstar.sv rtl/apz_ram_pkg.sv rtl/apz_ram_1r1w.sv
  rtl/apz_ram_1r1w_tiled.sv rtl/apz_outer_pkg.sv rtl/apz_outer_acs.sv
  rtl/apz_outer_recursion.sv rtl/apz_outer_engine.sv}
set seq_lib $out/lib/SEQ_RVT_SS_nldm_220123.lib
set comb_lib $out/combinational.lib

read_slang -D SYNTHESIS {*}$rtl --top $top {*}$::env(PARAMS)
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
tee -o $out/$name.stat.txt stat -liberty $comb_lib -liberty $seq_lib
write_verilog -noattr $out/$name.v
