module tkd_cyc_spectra (
    clk,
    rst_n,
    clear,
    in_valid,
    in_first,
    in_a,
    in_b,
    core_b_valid,
    a_valid,
    a_last,
    a_bin,
    a_power0,
    a_power1,
    a_value0,
    a_value1,
    b_valid,
    b_last,
    b_bin,
    b_power0,
    b_power1,
    b_value0,
    b_value1,
    store_re,
    store_raddr,
    store_rdata
);

  `include "tkd_defs.vh"
  `include "tkd_cyc_defs.vh"

  localparam POWER_LAT = 5;
  localparam PAIR_W = 2 * TKD_CPX_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_first;
  input wire [PAIR_W-1:0] in_a;
  input wire [PAIR_W-1:0] in_b;
  output wire core_b_valid;
  output wire a_valid;
  output wire a_last;
  output wire [CYC_HALF_W-1:0] a_bin;
  output wire [CYC_POW_W-1:0] a_power0;
  output wire [CYC_POW_W-1:0] a_power1;
  output wire [2*CYC_FFT_W-1:0] a_value0;
  output wire [2*CYC_FFT_W-1:0] a_value1;
  output wire b_valid;
  output wire b_last;
  output wire [CYC_HALF_W-1:0] b_bin;
  output wire [CYC_POW_W-1:0] b_power0;
  output wire [CYC_POW_W-1:0] b_power1;
  output wire [2*CYC_FFT_W-1:0] b_value0;
  output wire [2*CYC_FFT_W-1:0] b_value1;
  input wire store_re;
  input wire [CYC_HALF_W-1:0] store_raddr;
  output wire [2*CYC_FFT_W-1:0] store_rdata;

  integer stage;

  // fft cores, A takes |x|^2 then x^4, B takes x^2 then x^8
  wire core_valid[0:1];
  wire core_first[0:1];
  wire core_last[0:1];
  wire [CYC_HALF_W-1:0] core_bin[0:1];
  wire [CYC_FFT_W-1:0] core_re0[0:1];
  wire [CYC_FFT_W-1:0] core_im0[0:1];
  wire [CYC_FFT_W-1:0] core_re1[0:1];
  wire [CYC_FFT_W-1:0] core_im1[0:1];
  reg core_fed;

  // an aborted job can still have bins leaving the cores, so bins count only
  // after the first input of the running job, whose in_first resyncs them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_fed <= 1'b0;
    end else if (clear) begin
      core_fed <= 1'b0;
    end else if (in_valid && in_first) begin
      core_fed <= 1'b1;
    end
  end

  assign core_b_valid = core_valid[1] && core_fed;

  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_core
      wire [PAIR_W-1:0] core_in = (core == 0) ? in_a : in_b;

      tkd_fft_sdf2 #(
          .LOG2N     (TKD_CYC_LOG2N),
          .IN_W      (CYC_SMP_W),
          .OUT_W     (CYC_FFT_W),
          .TW_W      (16),
          .SHIFT_MASK(CYC_SHIFT_MASK)
      ) u_fft (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (in_valid),
          .in_first (in_first),
          .in0_re   (core_in[0+:CYC_SMP_W]),
          .in0_im   (core_in[CYC_SMP_W+:CYC_SMP_W]),
          .in1_re   (core_in[TKD_CPX_W+:CYC_SMP_W]),
          .in1_im   (core_in[TKD_CPX_W+CYC_SMP_W+:CYC_SMP_W]),
          .out_valid(core_valid[core]),
          .out_first(core_first[core]),
          .out_last (core_last[core]),
          .out_bin  (core_bin[core]),
          .out0_re  (core_re0[core]),
          .out0_im  (core_im0[core]),
          .out1_re  (core_re1[core]),
          .out1_im  (core_im1[core])
      );
    end
  endgenerate

  // bin powers, with the frame control delayed alongside
  wire [CYC_POW_W-1:0] bin_power0[0:1];
  wire [CYC_POW_W-1:0] bin_power1[0:1];
  reg [POWER_LAT-1:0] bin_valid[0:1];
  reg [POWER_LAT-1:0] bin_last[0:1];
  reg [CYC_HALF_W-1:0] bin_index[0:1][0:POWER_LAT-1];
  reg [2*CYC_FFT_W-1:0] bin_value0[0:1][0:POWER_LAT-1];
  reg [2*CYC_FFT_W-1:0] bin_value1[0:1][0:POWER_LAT-1];
  wire bin_unused = core_first[0] ^ core_first[1];

  generate
    for (core = 0; core < 2; core = core + 1) begin : g_power
      tkd_cyc_bin_power u_power0 (
          .clk      (clk),
          .in_re    (core_re0[core]),
          .in_im    (core_im0[core]),
          .out_power(bin_power0[core])
      );

      tkd_cyc_bin_power u_power1 (
          .clk      (clk),
          .in_re    (core_re1[core]),
          .in_im    (core_im1[core]),
          .out_power(bin_power1[core])
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bin_valid[core] <= {POWER_LAT{1'b0}};
          bin_last[core]  <= {POWER_LAT{1'b0}};
        end else if (clear) begin
          bin_valid[core] <= {POWER_LAT{1'b0}};
          bin_last[core]  <= {POWER_LAT{1'b0}};
        end else begin
          bin_valid[core] <= {bin_valid[core][POWER_LAT-2:0], core_valid[core] && core_fed};
          bin_last[core]  <= {bin_last[core][POWER_LAT-2:0], core_valid[core] && core_fed && core_last[core]};
        end
      end

      always @(posedge clk) begin
        bin_index[core][0]  <= core_bin[core];
        bin_value0[core][0] <= {core_re0[core], core_im0[core]};
        bin_value1[core][0] <= {core_re1[core], core_im1[core]};
        for (stage = 1; stage < POWER_LAT; stage = stage + 1) begin
          bin_index[core][stage]  <= bin_index[core][stage-1];
          bin_value0[core][stage] <= bin_value0[core][stage-1];
          bin_value1[core][stage] <= bin_value1[core][stage-1];
        end
      end
    end
  endgenerate

  assign a_valid  = bin_valid[0][POWER_LAT-1];
  assign a_last   = bin_last[0][POWER_LAT-1];
  assign a_bin    = bin_index[0][POWER_LAT-1];
  assign a_power0 = bin_power0[0];
  assign a_power1 = bin_power1[0];
  assign a_value0 = bin_value0[0][POWER_LAT-1];
  assign a_value1 = bin_value1[0][POWER_LAT-1];
  assign b_valid  = bin_valid[1][POWER_LAT-1];
  assign b_last   = bin_last[1][POWER_LAT-1];
  assign b_bin    = bin_index[1][POWER_LAT-1];
  assign b_power0 = bin_power0[1];
  assign b_power1 = bin_power1[1];
  assign b_value0 = bin_value0[1][POWER_LAT-1];
  assign b_value1 = bin_value1[1][POWER_LAT-1];

  // spectrum store, bins 0 to 4095 of |x|^2
  reg store_frame_done;
  reg store_we;
  reg [CYC_HALF_W-1:0] store_waddr;
  reg [2*CYC_FFT_W-1:0] store_wdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      store_we         <= 1'b0;
      store_frame_done <= 1'b0;
    end else if (clear) begin
      store_we         <= 1'b0;
      store_frame_done <= 1'b0;
    end else begin
      store_we <= core_valid[0] && core_fed && !store_frame_done;
      if (core_valid[0] && core_fed && core_last[0]) begin
        store_frame_done <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    store_waddr <= core_bin[0];
    store_wdata <= {core_re0[0], core_im0[0]};
  end

  tkd_ram_1r1w #(
      .WIDTH(2 * CYC_FFT_W),
      .DEPTH(CYC_PAIRS)
  ) u_store (
      .clk  (clk),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata)
  );

endmodule
