-F common.f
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
