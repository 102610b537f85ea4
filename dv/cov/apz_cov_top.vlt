`verilator_config

// the sisos and the extrinsic memory are counted in their unit and core builds; their counters in
// the top build cost more time than the rest of the design
coverage_off -file "*rtl/apz_inner_*"
coverage_off -file "*rtl/apz_outer_*"
coverage_off -file "*rtl/apz_ileave*"
coverage_off -file "*rtl/apz_maxstar.sv"
