-F common.f
llr/tkd_llr_point_rom.v
llr/tkd_llr_decision_rom.v
llr/tkd_llr_demap.v
llr/tkd_llr_m2m4.v
llr/tkd_llr_monitor.v
llr/tkd_llr_pack.v
llr/tkd_llr_scale.v
llr/tkd_llr.v
