`verilator_config

// the sisos and the extrinsic memory are counted in their unit and core builds, at -O1; their
// counters in the top build, which runs at -O0, cost more time than the rest of the design
coverage_off -file "*rtl/apz_inner_*"
coverage_off -file "*rtl/apz_outer_*"
coverage_off -file "*rtl/apz_ileave*"
coverage_off -file "*rtl/apz_maxstar.sv"
