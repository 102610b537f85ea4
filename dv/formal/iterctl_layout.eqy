# the iteration controller as laid out, against the present text, run from the top of the tree:
# eqy -f -d build/eqy/iterctl_layout dv/formal/iterctl_layout.eqy

# the laid-out text is the parent of the rewrite that defines each abort and watchdog event once
[gold]
!mkdir -p build/eqy && git show 7a4f93781dc7e13d3fb0c6d5087f6dcae2d849ca:rtl/apz_iterctl.sv >build/eqy/apz_iterctl_layout.sv
read_slang -D SYNTHESIS --blackboxed-module apz_decbuf rtl/apz_pkg.sv rtl/apz_ram_pkg.sv rtl/apz_crc32_step.sv rtl/apz_ram_1r1w_tiled.sv rtl/apz_ram_1r1w.sv rtl/apz_decbuf.sv build/eqy/apz_iterctl_layout.sv --top apz_iterctl
prep -top apz_iterctl
memory_map

[gate]
read_slang -D SYNTHESIS --blackboxed-module apz_decbuf rtl/apz_pkg.sv rtl/apz_ram_pkg.sv rtl/apz_crc32_step.sv rtl/apz_ram_1r1w_tiled.sv rtl/apz_ram_1r1w.sv rtl/apz_decbuf.sv rtl/apz_iterctl.sv --top apz_iterctl
prep -top apz_iterctl
memory_map

# the laid-out text sets a stop only for a live codeword not yet done, which the present text
# leaves to the terms of the stop, so each partition that reads them takes in their logic
[partition *]
amend stopping
amend ded_now
amend abort_now
amend wdog_now

# the sat strategy also proves partitions whose registers differ
[strategy sby]
use sby
engine smtbmc yices
depth 5
