[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -I . tkd_sch_alloc.v tkd_sch_alloc_formal.sv --top tkd_sch_alloc_formal
prep -top tkd_sch_alloc_formal

[files]
../../rtl/sch/tkd_sch_alloc.v
../../rtl/include/tkd_defs.vh
../../rtl/include/tkd_sch_defs.vh
tkd_sch_alloc_formal.sv
