[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal tkd_recip_seed.v tkd_recip.v tkd_recip_share.v
read_verilog -formal -sv tkd_recip_share_formal.sv
prep -top tkd_recip_share_formal
# a pick past the last port selects outside req_x, so those bits are left free
flatten
techmap
opt -fast
setundef -anyseq

[files]
../../rtl/common/tkd_recip_seed.v
../../rtl/common/tkd_recip.v
../../rtl/common/tkd_recip_share.v
tkd_recip_share_formal.sv
