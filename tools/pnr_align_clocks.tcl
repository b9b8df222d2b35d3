# Virtual clocks take the latency of the block's own tree from the clock tree on (PRE_CTS_TCL)
align_virtual_clocks -follow
