[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal tkd_fifo.v
read_verilog -formal -sv tkd_fifo_formal.sv
prep -top tkd_fifo_formal

[files]
../../rtl/common/tkd_fifo.v
tkd_fifo_formal.sv
