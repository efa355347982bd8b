# laypnr hook after the floorplan: the port clock follows the trees
#
# clk_io of the SDC takes the arrival of the clocks at the registers as its
# source latency, at every later step, report and write_sdc. The flow
# variable PNR_ALIGN_VIRTUAL_CLOCKS=1 was set and did not take effect in
# the stock flow here (warning LPN-0034 after the tree), so we call it.
align_virtual_clocks -follow
