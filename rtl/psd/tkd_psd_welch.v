module tkd_psd_welch (
    clk,
    rst_n,
    fft_valid,
    fft_first,
    fft_last,
    fft_bin,
    fft_re,
    fft_im,
    cfg_enable,
    cfg_fcode,
    welch_drop,
    pass_start,
    pass_fcode,
    pass_valid,
    pass_step,
    pass_data
);

  `include "tkd_psd_defs.vh"

  localparam TAG_W = PSD_BIN_W + 3;
  localparam TAG_FIRST = PSD_BIN_W;
  localparam TAG_END = PSD_BIN_W + 1;
  localparam TAG_BANK = PSD_BIN_W + 2;
  localparam ACC_HI_W = PSD_ACC_W - PSD_ACC_LO_W;
  localparam PWR_HI_W = PSD_PWR_W - PSD_ACC_LO_W;
  localparam [PSD_FRAME_CNT_W-1:0] ONE_FRAME = 1;
  localparam [PSD_FRAME_CNT_W-1:0] TWO_FRAMES = 2;

  input wire clk;
  input wire rst_n;
  input wire fft_valid;
  input wire fft_first;
  input wire fft_last;
  input wire [PSD_BIN_W-1:0] fft_bin;
  input wire [PSD_FFT_OUT_W-1:0] fft_re;
  input wire [PSD_FFT_OUT_W-1:0] fft_im;
  input wire cfg_enable;
  input wire [PSD_FCODE_W-1:0] cfg_fcode;
  output reg welch_drop;
  output reg pass_start;
  output reg [PSD_FCODE_W-1:0] pass_fcode;
  output reg pass_valid;
  output reg [PSD_BIN_W-1:0] pass_step;
  output wire [PSD_ACC_W-1:0] pass_data;

  // period state
  reg welch_open;
  reg welch_bank;
  reg [PSD_FRAME_CNT_W-1:0] welch_frames;
  reg [PSD_FCODE_W-1:0] welch_fcode;
  reg [PSD_FCODE_W-1:0] welch_end_fcode;
  reg welch_frame_acc;
  reg welch_frame_first;
  reg welch_frame_last;
  reg welch_frame_bank;

  wire welch_frame_start;
  wire [PSD_FCODE_W-1:0] welch_new_fcode;
  wire [PSD_FRAME_CNT_W-1:0] welch_new_frames;
  wire welch_new_last;
  wire welch_tag_acc;
  wire welch_tag_first;
  wire welch_tag_last;
  wire welch_tag_bank;

  reg welch_valid_s0;
  reg [TAG_W-1:0] welch_tag_s0;
  reg [PSD_FFT_OUT_W-1:0] welch_re_s0;
  reg [PSD_FFT_OUT_W-1:0] welch_im_s0;

  wire pwr_valid;
  wire [TAG_W-1:0] pwr_tag;
  wire [PSD_PWR_W-1:0] pwr_value;

  // read-modify-write stages
  reg acc_valid_s1;
  reg acc_valid_s2;
  reg acc_valid_s3;
  reg acc_valid_s4;
  reg [TAG_W-1:0] acc_tag_s1;
  reg [TAG_W-1:0] acc_tag_s2;
  reg [TAG_W-1:0] acc_tag_s3;
  reg [TAG_W-1:0] acc_tag_s4;
  reg [PSD_PWR_W-1:0] acc_pwr_s1;
  reg [PSD_PWR_W-1:0] acc_pwr_s2;
  reg [PWR_HI_W-1:0] acc_pwr_hi_s3;
  reg [ACC_HI_W-1:0] acc_old_hi_s3;
  reg [PSD_ACC_LO_W-1:0] acc_lo_s3;
  reg acc_carry_s3;
  reg [PSD_ACC_LO_W-1:0] acc_lo_s4;
  reg [ACC_HI_W-1:0] acc_hi_s4;

  wire acc_read_s0;
  wire [PSD_ACC_W-1:0] acc_bank_s2;
  wire [PSD_ACC_W-1:0] acc_old_s2;
  wire [PSD_ACC_LO_W:0] acc_lo_sum_s2;
  wire acc_period_done_s4;

  // pass reader
  reg pass_active;
  reg pass_bank;
  reg [PSD_BIN_W-1:0] pass_count;
  reg pass_read_s1;
  reg [PSD_BIN_W-1:0] pass_step_s1;
  reg pass_bank_s1;
  reg pass_bank_s2;

  // banks
  wire bank0_we;
  wire bank1_we;
  wire bank0_re;
  wire bank1_re;
  wire [PSD_BIN_W-1:0] bank0_raddr;
  wire [PSD_BIN_W-1:0] bank1_raddr;
  wire [PSD_BIN_W-1:0] pass_addr;
  wire [PSD_ACC_W-1:0] bank0_rdata;
  wire [PSD_ACC_W-1:0] bank1_rdata;
  wire [PSD_ACC_W-1:0] acc_wdata_s4;

  // frame decisions, taken at the first bin and held for the frame
  assign welch_frame_start = fft_valid && fft_first;
  assign welch_new_fcode = welch_open ? welch_fcode : cfg_fcode;
  assign welch_new_frames = welch_open ? (welch_frames + 1'b1) : ONE_FRAME;
  assign welch_new_last = welch_new_frames == (TWO_FRAMES << welch_new_fcode);

  assign welch_tag_acc = welch_frame_start ? cfg_enable : welch_frame_acc;
  assign welch_tag_first = welch_frame_start ? !welch_open : welch_frame_first;
  assign welch_tag_last = welch_frame_start ? welch_new_last : welch_frame_last;
  assign welch_tag_bank = welch_frame_start ? welch_bank : welch_frame_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      welch_open <= 1'b0;
      welch_bank <= 1'b0;
      welch_frames <= {PSD_FRAME_CNT_W{1'b0}};
      welch_fcode <= {PSD_FCODE_W{1'b0}};
      welch_end_fcode <= {PSD_FCODE_W{1'b0}};
      welch_frame_acc <= 1'b0;
      welch_frame_first <= 1'b0;
      welch_frame_last <= 1'b0;
      welch_frame_bank <= 1'b0;
      welch_drop <= 1'b0;
    end else begin
      welch_drop <= welch_frame_start && !cfg_enable;
      if (welch_frame_start) begin
        welch_frame_acc   <= cfg_enable;
        welch_frame_first <= !welch_open;
        welch_frame_last  <= welch_new_last;
        welch_frame_bank  <= welch_bank;
        if (!cfg_enable) begin
          welch_open <= 1'b0;
        end else begin
          welch_open   <= !welch_new_last;
          welch_frames <= welch_new_frames;
          welch_fcode  <= welch_new_fcode;
          if (welch_new_last) begin
            welch_bank <= !welch_bank;
            welch_end_fcode <= welch_new_fcode;
          end
        end
      end
    end
  end

  // bin power
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      welch_valid_s0 <= 1'b0;
      welch_tag_s0   <= {TAG_W{1'b0}};
    end else begin
      welch_valid_s0 <= fft_valid && welch_tag_acc;
      welch_tag_s0[PSD_BIN_W-1:0] <= fft_bin;
      welch_tag_s0[TAG_FIRST] <= welch_tag_first;
      welch_tag_s0[TAG_END] <= welch_tag_last && fft_last;
      welch_tag_s0[TAG_BANK] <= welch_tag_bank;
    end
  end

  always @(posedge clk) begin
    welch_re_s0 <= fft_re;
    welch_im_s0 <= fft_im;
  end

  tkd_psd_power #(
      .TAG_W(TAG_W)
  ) u_power (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (welch_valid_s0),
      .in_tag   (welch_tag_s0),
      .in_re    (welch_re_s0),
      .in_im    (welch_im_s0),
      .pwr_valid(pwr_valid),
      .pwr_tag  (pwr_tag),
      .pwr_value(pwr_value)
  );

  // old sum, skipped in the first frame of a period. a bin comes back only
  // after 4096 outputs, so the read needs no bypass from the pending write
  assign acc_read_s0 = pwr_valid && !pwr_tag[TAG_FIRST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_s1 <= 1'b0;
      acc_valid_s2 <= 1'b0;
      acc_valid_s3 <= 1'b0;
      acc_valid_s4 <= 1'b0;
      acc_tag_s1   <= {TAG_W{1'b0}};
      acc_tag_s2   <= {TAG_W{1'b0}};
      acc_tag_s3   <= {TAG_W{1'b0}};
      acc_tag_s4   <= {TAG_W{1'b0}};
    end else begin
      acc_valid_s1 <= pwr_valid;
      acc_valid_s2 <= acc_valid_s1;
      acc_valid_s3 <= acc_valid_s2;
      acc_valid_s4 <= acc_valid_s3;
      acc_tag_s1   <= pwr_tag;
      acc_tag_s2   <= acc_tag_s1;
      acc_tag_s3   <= acc_tag_s2;
      acc_tag_s4   <= acc_tag_s3;
    end
  end

  always @(posedge clk) begin
    acc_pwr_s1 <= pwr_value;
    acc_pwr_s2 <= acc_pwr_s1;
  end

  // carry-split add
  assign acc_bank_s2 = acc_tag_s2[TAG_BANK] ? bank1_rdata : bank0_rdata;
  assign acc_old_s2 = acc_tag_s2[TAG_FIRST] ? {PSD_ACC_W{1'b0}} : acc_bank_s2;
  assign acc_lo_sum_s2 = {1'b0, acc_old_s2[PSD_ACC_LO_W-1:0]} +
      {1'b0, acc_pwr_s2[PSD_ACC_LO_W-1:0]};

  always @(posedge clk) begin
    acc_lo_s3 <= acc_lo_sum_s2[PSD_ACC_LO_W-1:0];
    acc_carry_s3 <= acc_lo_sum_s2[PSD_ACC_LO_W];
    acc_old_hi_s3 <= acc_old_s2[PSD_ACC_W-1:PSD_ACC_LO_W];
    acc_pwr_hi_s3 <= acc_pwr_s2[PSD_PWR_W-1:PSD_ACC_LO_W];
  end

  always @(posedge clk) begin
    acc_lo_s4 <= acc_lo_s3;
    acc_hi_s4 <= acc_old_hi_s3 + {{(ACC_HI_W - PWR_HI_W) {1'b0}}, acc_pwr_hi_s3} +
        {{(ACC_HI_W - 1) {1'b0}}, acc_carry_s3};
  end

  assign acc_wdata_s4 = {acc_hi_s4, acc_lo_s4};
  assign acc_period_done_s4 = acc_valid_s4 && acc_tag_s4[TAG_END];

  // pass over the finished bank, in frequency order
  assign pass_addr = pass_count ^ PSD_HALF_BIN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      pass_bank <= 1'b0;
      pass_count <= {PSD_BIN_W{1'b0}};
      pass_fcode <= {PSD_FCODE_W{1'b0}};
      pass_start <= 1'b0;
      pass_read_s1 <= 1'b0;
      pass_valid <= 1'b0;
      pass_step_s1 <= {PSD_BIN_W{1'b0}};
      pass_bank_s1 <= 1'b0;
      pass_step <= {PSD_BIN_W{1'b0}};
      pass_bank_s2 <= 1'b0;
    end else begin
      pass_start <= acc_period_done_s4;
      if (acc_period_done_s4) begin
        pass_active <= 1'b1;
        pass_bank   <= acc_tag_s4[TAG_BANK];
        pass_count  <= {PSD_BIN_W{1'b0}};
        pass_fcode  <= welch_end_fcode;
      end else if (pass_active) begin
        pass_count <= pass_count + 1'b1;
        if (pass_count == PSD_LAST_BIN) begin
          pass_active <= 1'b0;
        end
      end
      pass_read_s1 <= pass_active;
      pass_valid   <= pass_read_s1;
      pass_step_s1 <= pass_count;
      pass_bank_s1 <= pass_bank;
      pass_step    <= pass_step_s1;
      pass_bank_s2 <= pass_bank_s1;
    end
  end

  assign pass_data = pass_bank_s2 ? bank1_rdata : bank0_rdata;

  // bank ports. a period lasts at least two frames, so the pass is done before
  // its bank is accumulated again
  assign bank0_we = acc_valid_s4 && !acc_tag_s4[TAG_BANK];
  assign bank1_we = acc_valid_s4 && acc_tag_s4[TAG_BANK];
  assign bank0_re = (pass_active && !pass_bank) || (acc_read_s0 && !pwr_tag[TAG_BANK]);
  assign bank1_re = (pass_active && pass_bank) || (acc_read_s0 && pwr_tag[TAG_BANK]);
  assign bank0_raddr = (pass_active && !pass_bank) ? pass_addr : pwr_tag[PSD_BIN_W-1:0];
  assign bank1_raddr = (pass_active && pass_bank) ? pass_addr : pwr_tag[PSD_BIN_W-1:0];

  tkd_ram_1r1w #(
      .WIDTH(PSD_ACC_W),
      .DEPTH(PSD_N)
  ) u_bank0 (
      .clk  (clk),
      .we   (bank0_we),
      .waddr(acc_tag_s4[PSD_BIN_W-1:0]),
      .wdata(acc_wdata_s4),
      .re   (bank0_re),
      .raddr(bank0_raddr),
      .rdata(bank0_rdata)
  );

  tkd_ram_1r1w #(
      .WIDTH(PSD_ACC_W),
      .DEPTH(PSD_N)
  ) u_bank1 (
      .clk  (clk),
      .we   (bank1_we),
      .waddr(acc_tag_s4[PSD_BIN_W-1:0]),
      .wdata(acc_wdata_s4),
      .re   (bank1_re),
      .raddr(bank1_raddr),
      .rdata(bank1_rdata)
  );

endmodule
