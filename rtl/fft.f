common/tkd_fft_sdf.v
common/tkd_fft_sdf2.v
common/tkd_fft_bf.v
common/tkd_fft_delay_ram.v
common/tkd_fft_delay_flop.v
common/tkd_fft_cmul.v
common/tkd_fft_twiddle.v
common/tkd_fft_twiddle_rom.v
