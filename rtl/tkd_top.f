-F common.f
-F fft.f
reg/tkd_reg_axil.v
reg/tkd_reg_counter.v
reg/tkd_reg_lane.v
reg/tkd_reg_tree.v
reg/tkd_reg_global.v
reg/tkd_reg.v
psd/tkd_psd_window_rom.v
psd/tkd_psd_window.v
psd/tkd_psd_power.v
psd/tkd_psd_welch.v
psd/tkd_psd_log2.v
psd/tkd_psd_pass.v
psd/tkd_psd_floor.v
psd/tkd_psd_smooth.v
psd/tkd_psd_detect.v
psd/tkd_psd_table.v
psd/tkd_psd.v
ddc/tkd_ddc_sine_rom.v
ddc/tkd_ddc_droop_rom.v
ddc/tkd_ddc_sum8.v
ddc/tkd_ddc_round_sat.v
ddc/tkd_ddc_mixer.v
ddc/tkd_ddc_cic.v
ddc/tkd_ddc_hb.v
ddc/tkd_ddc_droop.v
ddc/tkd_ddc_lane.v
ddc/tkd_ddc.v
cap/tkd_cap_lane.v
cap/tkd_cap_ring.v
cap/tkd_cap_ana.v
cap/tkd_cap.v
cyc/tkd_cyc_input.v
cyc/tkd_cyc_window.v
cyc/tkd_cyc_prefilter.v
cyc/tkd_cyc_square.v
cyc/tkd_cyc_gen.v
cyc/tkd_cyc_lag.v
cyc/tkd_cyc_cordic.v
cyc/tkd_cyc_bin_power.v
cyc/tkd_cyc_spectra.v
cyc/tkd_cyc_search.v
cyc/tkd_cyc_log2.v
cyc/tkd_cyc_quality.v
cyc/tkd_cyc_lines.v
cyc/tkd_cyc_near.v
cyc/tkd_cyc_interp.v
cyc/tkd_cyc_bank.v
cyc/tkd_cyc.v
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
tim/tkd_tim_rrc_rom.v
tim/tkd_tim_rot.v
tim/tkd_tim_nco.v
tim/tkd_tim_horner.v
tim/tkd_tim_farrow.v
tim/tkd_tim_rrc.v
tim/tkd_tim_level.v
tim/tkd_tim_gardner.v
tim/tkd_tim.v
car/tkd_car_point_rom.v
car/tkd_car_noise_rom.v
car/tkd_car_update.v
car/tkd_car_taps.v
car/tkd_car_phase.v
car/tkd_car_fir.v
car/tkd_car_rotate.v
car/tkd_car_cma.v
car/tkd_car_points.v
car/tkd_car_slicer.v
car/tkd_car_error.v
car/tkd_car_noise.v
car/tkd_car_cordic.v
car/tkd_car_apsk_acc.v
car/tkd_car_apsk_check.v
car/tkd_car_apsk_est.v
car/tkd_car_apsk.v
car/tkd_car_lag_est.v
car/tkd_car_lag_phase.v
car/tkd_car_lag.v
car/tkd_car.v
cum/tkd_cum_exp_rom.v
cum/tkd_cum_rsqrt_rom.v
cum/tkd_cum_program.v
cum/tkd_cum_norm.v
cum/tkd_cum_mul.v
cum/tkd_cum_add.v
cum/tkd_cum_noise.v
cum/tkd_cum_lag.v
cum/tkd_cum_power.v
cum/tkd_cum_block.v
cum/tkd_cum_accum.v
cum/tkd_cum_engine.v
cum/tkd_cum.v
llr/tkd_llr_point_rom.v
llr/tkd_llr_decision_rom.v
llr/tkd_llr_demap.v
llr/tkd_llr_m2m4.v
llr/tkd_llr_monitor.v
llr/tkd_llr_pack.v
llr/tkd_llr_scale.v
llr/tkd_llr.v
dma/tkd_dma_input.v
dma/tkd_dma_ring_addr.v
dma/tkd_dma_fetch.v
dma/tkd_dma_store.v
dma/tkd_dma_complete.v
dma/tkd_dma_stop.v
dma/tkd_dma_slots.v
dma/tkd_dma_lane.v
dma/tkd_dma_join.v
dma/tkd_dma_write.v
dma/tkd_dma_read.v
dma/tkd_dma.v
tkd_top.v
