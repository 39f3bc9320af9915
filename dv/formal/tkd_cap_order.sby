[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -I . -DTKD_BUILD_LANES=2 -DTKD_BUILD_POOL=256 tkd_cap_lane.v tkd_cap_ring.v tkd_cap_ana.v tkd_cap.v tkd_cap_order_formal.sv --top tkd_cap_order_formal
prep -top tkd_cap_order_formal
# a part select past the end of a vector reads as x, which is left free here
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/cap/tkd_cap_lane.v
../../rtl/cap/tkd_cap_ring.v
../../rtl/cap/tkd_cap_ana.v
../../rtl/cap/tkd_cap.v
../../rtl/include/tkd_defs.vh
../../rtl/include/tkd_cap_defs.vh
tkd_cap_order_formal.sv
tkd_cap_formal_dut.svh
