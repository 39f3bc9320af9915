-F common.f
sch/tkd_sch_idx.v
sch/tkd_sch_job.v
sch/tkd_sch_alloc.v
sch/tkd_sch_place.v
sch/tkd_sch_lane_calc.v
sch/tkd_sch_lane_tune.v
sch/tkd_sch_lane_confirm.v
sch/tkd_sch_lane_ring.v
sch/tkd_sch_lane_bank.v
sch/tkd_sch_lane_outcome.v
sch/tkd_sch_lane_ctl.v
sch/tkd_sch_lane_ovf.v
sch/tkd_sch_lane_wait.v
sch/tkd_sch_lane_record.v
sch/tkd_sch_lane_stop.v
sch/tkd_sch_lane_class.v
sch/tkd_sch_lane_burst.v
sch/tkd_sch_lane_run.v
sch/tkd_sch_claim.v
sch/tkd_sch_rec.v
sch/tkd_sch_lane.v
sch/tkd_sch.v
