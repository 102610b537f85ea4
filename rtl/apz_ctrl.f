rtl/apz_pkg.sv
rtl/apz_regs_pkg.sv
rtl/apz_regs_counter.sv
rtl/apz_regs_ap.sv
rtl/apz_regs.sv
rtl/apz_jobmgr.sv
