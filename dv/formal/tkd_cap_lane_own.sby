[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . -DTKD_BUILD_LANES=2 -DTKD_BUILD_POOL=256 tkd_cap_lane.v tkd_cap_ring.v tkd_cap_lane_own_formal.sv --top tkd_cap_lane_own_formal
prep -top tkd_cap_lane_own_formal

[files]
../../rtl/cap/tkd_cap_lane.v
../../rtl/cap/tkd_cap_ring.v
../../rtl/include/tkd_defs.vh
../../rtl/include/tkd_cap_defs.vh
tkd_cap_lane_own_formal.sv
