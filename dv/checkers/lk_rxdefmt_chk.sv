// Receive deformatter checker

module lk_rxdefmt_chk #(
    parameter int MODULES = 1
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 s_raw_valid,
    input logic                 raw_active,
    input logic                 par_rx_en,
    input logic [          1:0] par_rx_n,
    input logic                 rx_par_beat_valid,
    input logic                 rx_par_block,
    input logic [          3:0] rx_par_block_chunk,
    input logic [          2:0] cfg_fmt,
    input logic [          2:0] gearbox_fmt,
    input logic                 r1_valid,
    input logic                 r2_valid,
    input logic [          1:0] r2_part,
    input logic [4*MODULES-1:0] r2_crc_ok,
    input logic [  MODULES-1:0] ce_crc,
    input logic [  MODULES-1:0] module_valid,
    input logic [2*MODULES-1:0] module_part
);

  `include "lk_defs.vh"

  logic fmt_lat;
  logic half_open;
  int   block_chunks;

  assign fmt_lat = (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);

  // Track an open latency-optimized flit at R2
  always_ff @(posedge clk) begin
    if (rst || !raw_active) begin
      half_open <= 1'b0;
    end else if (r2_valid && fmt_lat) begin
      half_open <= r2_part[0] && (half_open || !r2_part[1]);
    end
  end

  // Take the block length from the N code of the beat's cycle
  always_ff @(posedge clk) begin
    case (par_rx_n)
      `LK_PAR_N1: block_chunks <= 4;
      `LK_PAR_N2: block_chunks <= 8;
      default: block_chunks <= 16;
    endcase
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Both format copies agree once they have been loaded
  logic loaded = 1'b0;

  always @(posedge clk) loaded <= 1'b1;

  a_fmt_copies :
  assert property (@(posedge clk) disable iff (1'b0) loaded |-> gearbox_fmt == cfg_fmt);

  // Known values
  a_no_x_valid :
  assert property (!$isunknown({r2_valid, ce_crc, module_valid, raw_active, s_raw_valid}));
  a_no_x_report :
  assert property (r2_valid |-> !$isunknown({r2_part, r2_crc_ok}));

  // Reset and link-down behaviour
  a_reset_quiet :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> !r2_valid && !(|ce_crc) && !r1_valid);
  a_inactive_flush :
  assert property (!raw_active |=> !r2_valid && !r1_valid);

  // Fixed latency: every report comes three cycles after an accepted beat
  a_fixed_latency :
  assert property (r2_valid |-> $past(s_raw_valid && raw_active, 3));

  // Parity configuration holds while the link is up
  a_par_stable_active :
  assert property (raw_active && $past(raw_active) |-> $stable(par_rx_en) && $stable(par_rx_n));

  // Parity beat contract: one report per beat taken with parity expected,
  // a cycle after the beat, and each block 4N chunks long inside the beat
  a_par_no_x :
  assert property (!$isunknown({rx_par_beat_valid, rx_par_block}));
  a_par_chunk_known :
  assert property (rx_par_block |-> !$isunknown(rx_par_block_chunk));
  a_par_beat_valid :
  assert property (!$past(
      rst
  ) |-> rx_par_beat_valid == $past(
      s_raw_valid && raw_active && par_rx_en
  ));
  a_par_block_in_beat :
  assert property (rx_par_block |-> rx_par_beat_valid);
  a_par_block_aligned :
  assert property (rx_par_block |->
                   (int'(rx_par_block_chunk) % block_chunks == 0) &&
                   (int'(rx_par_block_chunk) + block_chunks <= 16));

  // Report contents
  a_part_nonzero :
  assert property (r2_valid |-> r2_part != 2'b00);
  a_part_whole :
  assert property (r2_valid && !fmt_lat |-> r2_part == 2'b11);
  a_raw_good :
  assert property (r2_valid && cfg_fmt == `LK_FMT_RAW |-> &r2_crc_ok);
  a_ce_with_valid :
  assert property (|ce_crc |-> r2_valid);

  // Each module's log follows its own lanes
  for (genvar m = 0; m < MODULES; m++) begin : g_module
    a_ce_matches_flags :
    assert property (r2_valid |-> ce_crc[m] == (r2_crc_ok[4*m+:4] != 4'hF));

    // The modules are in lockstep, so every module reports in the same cycle
    // with the same halves as module 0, whose report stands for the unit
    a_lockstep_valid :
    assert property (module_valid[m] == r2_valid);
    a_lockstep_part :
    assert property (r2_valid |-> module_part[2*m+:2] == r2_part);
  end
  a_second_needs_first :
  assert property (r2_valid && fmt_lat && r2_part == 2'b10 |-> half_open);
  a_first_alone_closed :
  assert property (r2_valid && fmt_lat && r2_part == 2'b01 |-> !half_open);

endmodule

bind lk_rxdefmt lk_rxdefmt_chk #(
    .MODULES(MODULES)
) u_lk_rxdefmt_chk (
    .clk               (clk),
    .rst               (rst),
    .s_raw_valid       (s_raw_valid),
    .raw_active        (raw_active),
    .par_rx_en         (par_rx_en),
    .par_rx_n          (par_rx_n),
    .rx_par_beat_valid (rx_par_beat_valid),
    .rx_par_block      (rx_par_block),
    .rx_par_block_chunk(rx_par_block_chunk),
    .cfg_fmt           (g_module[0].u_check.fmt_reg),
    .gearbox_fmt       (g_module[0].u_gearbox.fmt_reg),
    .r1_valid          (g_module[0].u_check.r1_valid_reg),
    .r2_valid          (r2_valid),
    .r2_part           (r2_part),
    .r2_crc_ok         (r2_crc_ok),
    .ce_crc            (ce_crc),
    .module_valid      (module_valid),
    .module_part       (module_part)
);
