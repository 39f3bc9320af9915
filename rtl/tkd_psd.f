-F common.f
-F fft.f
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
