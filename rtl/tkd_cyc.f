-F common.f
-F fft.f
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
