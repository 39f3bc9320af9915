# m032 changes sch_llr_close_lane only while sch_llr_close_valid is low, where the interface leaves the lane open
# and tkd_llr does not read it. Both designs are tkd_sch seen through m032_wrap, which passes every other port and
# gives the close lane qualified by its valid. The submodules, the same in both, are black boxes, so the proof
# covers the logic of tkd_sch.v. m032_ports.tcl stops the proof when the wrapper's ports no longer match tkd_sch.
[gold]
tcl m032_ports.tcl
read_verilog -sv -I include gold/rtl/common/tkd_drr.v gold/rtl/sch/tkd_sch_idx.v gold/rtl/sch/tkd_sch_job.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_alloc.v gold/rtl/sch/tkd_sch_place.v gold/rtl/sch/tkd_sch_lane_calc.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_lane_ctl.v gold/rtl/sch/tkd_sch_lane_run.v gold/rtl/sch/tkd_sch_claim.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_lane_tune.v gold/rtl/sch/tkd_sch_lane_confirm.v gold/rtl/sch/tkd_sch_lane_ring.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_lane_ovf.v gold/rtl/sch/tkd_sch_lane_wait.v gold/rtl/sch/tkd_sch_lane_record.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_lane_stop.v gold/rtl/sch/tkd_sch_lane_bank.v gold/rtl/sch/tkd_sch_lane_outcome.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_lane_class.v gold/rtl/sch/tkd_sch_lane_burst.v
read_verilog -sv -I include gold/rtl/sch/tkd_sch_rec.v gold/rtl/sch/tkd_sch_lane.v gold/rtl/sch/tkd_sch.v m032_wrap.v
blackbox tkd_sch_lane tkd_sch_idx tkd_sch_alloc tkd_sch_job tkd_sch_claim tkd_sch_rec tkd_drr
prep -top m032_wrap
flatten
memory_map
opt_clean

[gate]
read_verilog -sv -I include gate/rtl/common/tkd_drr.v gate/rtl/sch/tkd_sch_idx.v gate/rtl/sch/tkd_sch_job.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_alloc.v gate/rtl/sch/tkd_sch_place.v gate/rtl/sch/tkd_sch_lane_calc.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_lane_ctl.v gate/rtl/sch/tkd_sch_lane_run.v gate/rtl/sch/tkd_sch_claim.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_lane_tune.v gate/rtl/sch/tkd_sch_lane_confirm.v gate/rtl/sch/tkd_sch_lane_ring.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_lane_ovf.v gate/rtl/sch/tkd_sch_lane_wait.v gate/rtl/sch/tkd_sch_lane_record.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_lane_stop.v gate/rtl/sch/tkd_sch_lane_bank.v gate/rtl/sch/tkd_sch_lane_outcome.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_lane_class.v gate/rtl/sch/tkd_sch_lane_burst.v
read_verilog -sv -I include gate/rtl/sch/tkd_sch_rec.v gate/rtl/sch/tkd_sch_lane.v gate/rtl/sch/tkd_sch.v m032_wrap.v
blackbox tkd_sch_lane tkd_sch_idx tkd_sch_alloc tkd_sch_job tkd_sch_claim tkd_sch_rec tkd_drr
prep -top m032_wrap
flatten
memory_map
opt_clean

[match *]
gold-nomatch *sch_llr_close_lane*
gate-nomatch *sch_llr_close_lane*

# one partition per net instead of per bit, and the drivers of the valid and of the expiry grant inside the
# partition of the qualified lane, because a cut at either would leave it free of the close requests it is made from
[collect *]
join *

[partition *]
amend *sch_llr_close_valid
amend *lane_close_grant

[strategy sat]
use sat
depth 5
