bind tkd_fft_sdf2 tb_fft_out_chk #(
    .BIN_W(LOG2N - 1)
) tb_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .out_valid(out_valid),
    .out_first(out_first),
    .out_last(out_last),
    .out_bin(out_bin)
);
