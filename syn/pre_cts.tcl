# clock-tree synthesis rejects a second clock on the i_clk port (CTS-0114) when it finds the
# clock nets from the clocks, so the net is named instead
if {[[ord::get_db_block] findNet i_clk] ne "NULL"} {
  set ::env(CTS_ARGS) "-sink_clustering_enable -repair_clock_nets -clk_nets i_clk"
}

source [file join [file dirname [info script]] repair_limit.tcl]
