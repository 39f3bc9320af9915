module tkd_psd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psd_spec_valid,
    input logic [ 11:0] psd_spec_bin,
    input logic         psd_det_pulse,
    input logic [  4:0] psd_det_count,
    input logic         psd_det_overflow,
    input logic [191:0] psd_det_center,
    input logic [207:0] psd_det_width,
    input logic [191:0] psd_det_power,
    input logic [ 11:0] psd_floor,
    input logic         psd_floor_valid,
    input logic         pass_active,
    input logic         pass_bank,
    input logic         period_done,
    input logic         acc_read,
    input logic         acc_read_bank,
    input logic         acc_write,
    input logic         acc_write_bank,
    input logic         scan_active,
    input logic         step_valid,
    input logic [ 15:0] smooth_window,
    input logic [ 15:0] smooth_sum,
    input logic         det_run,
    input logic         det_cand,
    input logic         pass_start,
    input logic         entry_keep,
    input logic         power_valid,
    input logic [ 33:0] power_full
);

  localparam int ENTRIES = 16;
  localparam logic [11:0] HALF = 12'd2048;

  logic [ 11:0] chk_step;
  logic [ 11:0] chk_last_step;
  logic         chk_last_valid;
  logic [610:0] chk_published;

  assign chk_step = psd_spec_bin ^ HALF;
  assign chk_published = {
    psd_det_count,
    psd_det_overflow,
    psd_det_center,
    psd_det_width,
    psd_det_power,
    psd_floor,
    psd_floor_valid
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_last_valid <= 1'b0;
      chk_last_step  <= '0;
    end else begin
      chk_last_valid <= psd_spec_valid;
      chk_last_step  <= chk_step;
    end
  end

  // published table
  a_pulse_single :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_pulse |=> !psd_det_pulse)
  else $error("tkd_psd: publish pulse longer than one cycle");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_count <= 5'(ENTRIES))
  else $error("tkd_psd: detection count %0d above %0d", psd_det_count, ENTRIES);

  a_overflow_full :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_overflow |-> psd_det_count == 5'(ENTRIES))
  else $error("tkd_psd: overflow flagged with a table that is not full");

  a_published_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !psd_det_pulse |-> $stable(chk_published))
  else $error("tkd_psd: published outputs changed without a publish pulse");

  a_pulse_valid :
  assert property (@(posedge clk) disable iff (!rst_n) psd_det_pulse |-> psd_floor_valid)
  else $error("tkd_psd: table published without a valid floor");

  generate
    for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_entry
      a_empty_zero :
      assert property (@(posedge clk) disable iff (!rst_n) 5'(entry) >= psd_det_count |->
          psd_det_center[entry*12+:12] == '0 && psd_det_width[entry*13+:13] == '0 &&
          psd_det_power[entry*12+:12] == '0)
      else $error("tkd_psd: entry %0d above the count is not zero", entry);

      a_filled_width :
      assert property (@(posedge clk) disable iff (!rst_n) 5'(entry) < psd_det_count |->
          psd_det_width[entry*13+:13] != '0 && psd_det_width[entry*13+:13] <= 13'd4096)
      else $error("tkd_psd: entry %0d has width %0d", entry, psd_det_width[entry*13+:13]);
    end
  endgenerate

  // spectrum stream, one whole pass in frequency order
  a_spec_first :
  assert property (@(posedge clk) disable iff (!rst_n) psd_spec_valid && !chk_last_valid |->
      chk_step == '0)
  else $error("tkd_psd: spectrum pass starts at bin %0d", psd_spec_bin);

  a_spec_order :
  assert property (@(posedge clk) disable iff (!rst_n) psd_spec_valid && chk_last_valid |->
      chk_step == chk_last_step + 12'd1)
  else $error("tkd_psd: spectrum bin %0d out of order", psd_spec_bin);

  a_spec_whole :
  assert property (@(posedge clk) disable iff (!rst_n) !psd_spec_valid && chk_last_valid |->
      chk_last_step == 12'hfff)
  else $error("tkd_psd: spectrum pass ended early");

  // double buffer
  a_pass_overlap :
  assert property (@(posedge clk) disable iff (!rst_n) period_done |-> !pass_active)
  else $error("tkd_psd: period ended while the previous pass was still reading");

  a_bank_read :
  assert property (@(posedge clk) disable iff (!rst_n) pass_active && acc_read |->
      acc_read_bank != pass_bank)
  else $error("tkd_psd: accumulator read and pass read on one bank");

  a_bank_write :
  assert property (@(posedge clk) disable iff (!rst_n) pass_active && acc_write |->
      acc_write_bank != pass_bank)
  else $error("tkd_psd: accumulator write into the bank under its pass");

  // the window keeps every bin power below 2^31
  a_power_bound :
  assert property (@(posedge clk) disable iff (!rst_n) power_valid |-> power_full < 34'h0_8000_0000)
  else $error("tkd_psd: bin power %0d above 2^31", power_full);

  // floor and detector
  a_scan_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(scan_active && step_valid))
  else $error("tkd_psd: histogram scan overlaps a pass");

  a_smooth_empty :
  assert property (@(posedge clk) disable iff (!rst_n) smooth_window == '0 |-> smooth_sum == '0)
  else $error("tkd_psd: moving sum %0d with no step in its window", smooth_sum);

  a_detect_state :
  assert property (@(posedge clk) disable iff (!rst_n) !(det_run && det_cand))
  else $error("tkd_psd: detector in a run with a streak open");

  a_table_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(pass_start && entry_keep))
  else $error("tkd_psd: table entry written in the cycle the table clears");

endmodule

bind tkd_psd tkd_psd_chk u_tkd_psd_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psd_spec_valid(psd_spec_valid),
    .psd_spec_bin(psd_spec_bin),
    .psd_det_pulse(psd_det_pulse),
    .psd_det_count(psd_det_count),
    .psd_det_overflow(psd_det_overflow),
    .psd_det_center(psd_det_center),
    .psd_det_width(psd_det_width),
    .psd_det_power(psd_det_power),
    .psd_floor(psd_floor),
    .psd_floor_valid(psd_floor_valid),
    .pass_active(u_welch.pass_active),
    .pass_bank(u_welch.pass_bank),
    .period_done(u_welch.acc_period_done_s4),
    .acc_read(u_welch.acc_read_s0),
    .acc_read_bank(u_welch.pwr_tag[u_welch.TAG_BANK]),
    .acc_write(u_welch.acc_valid_s4),
    .acc_write_bank(u_welch.acc_tag_s4[u_welch.TAG_BANK]),
    .scan_active(u_floor.scan_active),
    .step_valid(step_valid),
    .smooth_window(u_smooth.smooth_valid_pipe),
    .smooth_sum(u_smooth.smooth_sum),
    .det_run(u_detect.det_run),
    .det_cand(u_detect.det_cand),
    .pass_start(pass_start),
    .entry_keep(u_table.entry_keep_s6),
    .power_valid(u_welch.u_power.pwr_valid_pipe[3]),
    .power_full(u_welch.u_power.pwr_full_s4)
);
