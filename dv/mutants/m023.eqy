[gold]
read_verilog -sv -I include gold.v
prep -top tkd_car_error

[gate]
read_verilog -sv -I include mutant.v
prep -top tkd_car_error

[strategy sat]
use sat
depth 5
