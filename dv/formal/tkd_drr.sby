[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal tkd_drr.v
read_verilog -formal -sv tkd_drr_formal.sv
prep -top tkd_drr_formal

[files]
../../rtl/common/tkd_drr.v
tkd_drr_formal.sv
