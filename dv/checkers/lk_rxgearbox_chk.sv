// Receive gearbox checker

module lk_rxgearbox_chk (
    input logic         clk,
    input logic         rst,
    input logic         clear,
    input logic [  2:0] cfg_fmt,
    input logic         in_valid,
    input logic [  4:0] in_chunks,
    input logic         unit_valid,
    input logic [  1:0] unit_part,
    input logic [  4:0] fill_reg,
    input logic [255:0] source_reg,
    input logic [ 15:0] held_reg
);

  `include "lk_defs.vh"

  logic fmt_68b;
  logic fmt_lat;
  logic half_open;
  logic [255:0] source_expect;
  logic [15:0] held_expect;

  // Derive the rotation selects and held mask from the fill level
  always_comb begin
    for (int chunk = 0; chunk < 16; chunk++) begin
      source_expect[16*chunk+:16] = 16'd1 << ((chunk - int'(fill_reg)) & 15);
      held_expect[chunk] = chunk < int'(fill_reg);
    end
  end

  assign fmt_68b = cfg_fmt == `LK_FMT_68B;
  assign fmt_lat = (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);

  // Track whether a latency-optimized first half went out alone
  always_ff @(posedge clk) begin
    if (rst || clear) begin
      half_open <= 1'b0;
    end else if (unit_valid && fmt_lat) begin
      half_open <= unit_part[0] && (half_open || !unit_part[1]);
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Inputs
  a_chunks_range :
  assert property (in_valid |-> in_chunks <= 5'd16);
  a_no_x_valid :
  assert property (!$isunknown({in_valid, clear}));

  // Fill level
  a_fill_range :
  assert property (fill_reg <= (fmt_68b ? 5'd16 : 5'd15));
  a_clear_empties :
  assert property (clear |=> fill_reg == 5'd0);
  a_reset_empties :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> fill_reg == 5'd0);

  // Registered selects agree with the fill level
  a_source_matches_fill :
  assert property (source_reg == source_expect);
  a_held_matches_fill :
  assert property (held_reg == held_expect);

  // Unit reports
  a_unit_needs_beat :
  assert property (unit_valid |-> in_valid && !clear);
  a_unit_no_x :
  assert property (unit_valid |-> !$isunknown(unit_part));
  a_part_nonzero :
  assert property (unit_valid |-> unit_part != 2'b00);
  a_part_whole :
  assert property (unit_valid && !fmt_lat |-> unit_part == 2'b11);
  a_second_needs_first :
  assert property (unit_valid && fmt_lat && unit_part == 2'b10 |-> half_open);
  a_first_alone_closed :
  assert property (unit_valid && fmt_lat && unit_part == 2'b01 |-> !half_open);

  // A full beat finishes one flit, and sixteen groups come in seventeen beats
  a_full_beat_flit :
  assert property (
      in_valid && !clear && !fmt_68b && in_chunks == 5'd16 |-> unit_valid && unit_part == 2'b11);
  a_full_beat_group :
  assert property (
      in_valid && !clear && fmt_68b && in_chunks == 5'd16 |-> unit_valid == (fill_reg != 5'd0));

endmodule

bind lk_rxgearbox lk_rxgearbox_chk u_lk_rxgearbox_chk (
    .clk       (clk),
    .rst       (rst),
    .clear     (clear),
    .cfg_fmt   (cfg_fmt),
    .in_valid  (in_valid),
    .in_chunks (in_chunks),
    .unit_valid(unit_valid),
    .unit_part (unit_part),
    .fill_reg  (fill_reg),
    .source_reg(source_reg),
    .held_reg  (held_reg)
);
