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
