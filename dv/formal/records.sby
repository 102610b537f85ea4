[tasks]
order default
live default
cover

[options]
order: mode prove
order: depth 5
live: mode prove
live: depth 3
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

--pycode-begin--
sources = [
    "../../rtl/apz_pkg.sv",
    "../../rtl/apz_regs_pkg.sv",
    "../../rtl/apz_ram_pkg.sv",
    "../../rtl/apz_crc32_step.sv",
    "../../rtl/apz_ram_1r1w_tiled.sv",
    "../../rtl/apz_ram_1r1w.sv",
    "../../rtl/apz_decbuf.sv",
    "../../rtl/apz_iterctl.sv",
    "../../rtl/apz_fifo.sv",
    "../../rtl/apz_dma_resp.sv",
    "../../rtl/apz_dma_wr.sv",
    "../../rtl/apz_dma.sv",
    "../../rtl/apz_jobmgr.sv",
    "apz_siso_env.sv",
    "apz_dma_env.sv",
    "../tb/top/apz_live_bound_pkg.sv",
    "apz_records_formal.sv",
]
names = " ".join(path.split("/")[-1] for path in sources)
top = "apz_records_formal"

# the record response task adds the neighbour bounds and takes the other assertions as proved
defines = "-D FORMAL -D APZ_N_OUTER=4"
if task == "live":
    defines += " -D RECORD_RESPONSE"

output("[script]")
output(f"read_slang -U SYNTHESIS {defines} --blackboxed-module apz_decbuf {names} --top {top}")
output("cutpoint -blackbox")
output(f"prep -top {top}")
output("memory_map")
output("opt_clean")
output(f"chformal -remove {top}/u_dma.u_wr.a_aw_4k {top}/u_dma.u_wr.a_aw_shape {top}/u_dma.a_drain_bound")
output(f"chformal -remove {top}/u_ctl.a_in_stop_ends {top}/u_ctl.a_out_stop_ends "
       f"{top}/u_ctl.a_in_cancel_held {top}/u_ctl.a_out_cancel_held {top}/u_ctl.a_read_owned")
if task == "live":
    output(f"chformal -assert2assume {top}/* {top}/l_* {top}/f_sizes %u %d")

output("[files]")
for path in sources:
    output(path)
--pycode-end--
