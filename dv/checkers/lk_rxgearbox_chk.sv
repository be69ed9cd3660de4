// Receive gearbox checker

module lk_rxgearbox_chk (
    input logic         clk,
    input logic         rst,
    input logic         clear,
    input logic [  2:0] cfg_fmt,
    input logic         in_valid,
    input logic         next_skip,
    input logic [  3:0] next_skip_chunk,
    input logic [  4:0] next_skip_chunks,
    input logic         unit_valid,
    input logic [  1:0] unit_part,
    input logic [  4:0] fill_reg,
    input logic [  5:0] sum_reg,
    input logic [255:0] source_reg,
    input logic [ 15:0] from_residue_reg,
    input logic         flit_full_reg,
    input logic         group_full_reg,
    input logic         unit_full_reg,
    input logic         group_fmt_reg
);

  `include "lk_defs.vh"

  logic fmt_68b;
  logic fmt_lat;
  logic half_open;
  logic [255:0] source_expect;
  logic [15:0] held_expect;
  int sum;
  logic skip_seen;
  logic [3:0] skip_chunk_seen;
  logic [4:0] skip_chunks_seen;
  logic [4:0] chunks_reg;
  int offset;
  logic [9:0] next_skip_info;

  assign next_skip_info = {next_skip, next_skip_chunk, next_skip_chunks};

  // Keep the block that the last beat was announced with
  always_ff @(posedge clk) begin
    skip_seen <= next_skip;
    skip_chunk_seen <= next_skip_chunk;
    skip_chunks_seen <= next_skip_chunks;
  end

  // Count the data chunks of the beat, as the gearbox adds them to its fill
  always_ff @(posedge clk) begin
    if (rst) chunks_reg <= 5'd16;
    else chunks_reg <= next_skip ? 5'd16 - next_skip_chunks : 5'd16;
  end

  // Derive the selects and merge mask from the fill level and block
  always_comb begin
    for (int chunk = 0; chunk < 16; chunk++) begin
      offset = (chunk - int'(fill_reg)) & 15;
      if (skip_seen && offset >= int'(skip_chunk_seen)) offset = offset + int'(skip_chunks_seen);
      source_expect[16*chunk+:16] = 16'd1 << (offset & 15);
    end
    sum = int'(fill_reg) + int'(chunks_reg);
    for (int chunk = 0; chunk < 16; chunk++) held_expect[chunk] = chunk < int'(fill_reg);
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
  a_skip_in_beat :
  assert property (next_skip |-> 6'(next_skip_chunk) + 6'(next_skip_chunks) <= 6'd16);
  a_skip_known :
  assert property (!$isunknown(next_skip));
  a_skip_place_known :
  assert property (next_skip |-> !$isunknown({next_skip_chunk, next_skip_chunks}));
  a_skip_moves_with_beat :
  assert property (!$past(rst) && !$past(clear) && !clear && !$stable(next_skip_info) |-> in_valid);
  a_no_x_valid :
  assert property (!$isunknown({in_valid, clear}));

  // Fill level
  a_fill_range :
  assert property (fill_reg <= (fmt_68b ? 5'd16 : 5'd15));
  a_clear_empties :
  assert property (clear |=> fill_reg == 5'd0);
  a_reset_empties :
  assert property (@(posedge clk) disable iff (1'b0) rst |=> fill_reg == 5'd0);

  // Registered selects and chunk count agree with the fill level and block
  a_source_matches_fill :
  assert property (!$past(rst) |-> source_reg == source_expect);
  a_merge_matches_fill :
  assert property (from_residue_reg == (held_expect & ~((fmt_lat && sum >= 24) ? 16'h00ff : 16'h0000)));
  a_sum_matches_fill :
  assert property (sum_reg == 6'(sum));
  a_wide_selects :
  assert property (unit_full_reg == (fmt_68b ? group_full_reg : flit_full_reg) &&
                   group_fmt_reg == fmt_68b);
  a_ends_match_fill :
  assert property (!$past(
      rst
  ) |-> flit_full_reg == (sum >= 16) && group_full_reg == (sum >= 17));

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
      in_valid && !clear && !fmt_68b && chunks_reg == 5'd16 |-> unit_valid && unit_part == 2'b11);
  a_full_beat_group :
  assert property (
      in_valid && !clear && fmt_68b && chunks_reg == 5'd16 |-> unit_valid == (fill_reg != 5'd0));

endmodule

bind lk_rxgearbox lk_rxgearbox_chk u_lk_rxgearbox_chk (
    .clk             (clk),
    .rst             (rst),
    .clear           (clear),
    .cfg_fmt         (fmt_reg),
    .in_valid        (in_valid),
    .next_skip       (next_skip),
    .next_skip_chunk (next_skip_chunk),
    .next_skip_chunks(next_skip_chunks),
    .unit_valid      (unit_valid),
    .unit_part       (unit_part),
    .fill_reg        (fill_reg),
    .sum_reg         (sum_reg),
    .source_reg      (source_reg),
    .from_residue_reg(from_residue_reg),
    .flit_full_reg   (flit_full_reg),
    .group_full_reg  (group_full_reg),
    .unit_full_reg   (unit_full_reg),
    .group_fmt_reg   (group_fmt_reg)
);
