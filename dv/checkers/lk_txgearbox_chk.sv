// Transmit gearbox checker

module lk_txgearbox_chk #(
    parameter int MODULES = 1
) (
    clk,
    rst,
    raw_active,
    consume,
    drain,
    fmt_68b,
    par_on,
    par_n1,
    par_n2,
    block_now_reg,
    block_start_reg,
    block_chunks,
    res_chunks_reg,
    shift_reg,
    res_block_reg,
    obuf_count_reg,
    obuf_load,
    obuf_pop,
    block_ahead_reg,
    shift_hot_reg,
    slice_fmt,
    slice_block_now,
    slice_ahead,
    slice_shift_hot,
    slice_block_sel,
    slice_unit_sel,
    last_fmt,
    last_block_now,
    last_ahead,
    last_shift_hot,
    last_block_sel,
    last_unit_sel
);
  `include "lk_defs.vh"

  localparam int Slices = `LK_GB_SLICES;
  localparam int UnitChunks = `LK_68B_GROUP_CHUNKS;
  localparam int WinChunks = 3 * `LK_CHUNKS;
  localparam int SelW = WinChunks * UnitChunks;
  // Format and parity flops of a slice: fmt_68b, par_on, par_n1, par_n2
  localparam int FmtW = 4;
  localparam logic [5:0] ResBeat = 6'd16;
  localparam logic [1:0] ObufFull = 2'd2;

  input logic clk;
  input logic rst;
  input logic raw_active;
  input logic consume;
  input logic drain;
  input logic fmt_68b;
  input logic par_on;
  input logic par_n1;
  input logic par_n2;
  input logic block_now_reg;
  input logic [5:0] block_start_reg;
  input logic [4:0] block_chunks;
  input logic [5:0] res_chunks_reg;
  input logic [3:0] shift_reg;
  input logic res_block_reg;
  input logic [1:0] obuf_count_reg;
  input logic [1:0] obuf_load;
  input logic obuf_pop;
  input logic [UnitChunks-1:0] block_ahead_reg;
  input logic [`LK_CHUNKS-1:0] shift_hot_reg;
  input logic [Slices*FmtW-1:0] slice_fmt;
  input logic [Slices-1:0] slice_block_now;
  input logic [Slices*UnitChunks-1:0] slice_ahead;
  input logic [Slices*`LK_CHUNKS-1:0] slice_shift_hot;
  input logic [Slices*WinChunks-1:0] slice_block_sel;
  input logic [Slices*SelW-1:0] slice_unit_sel;
  input logic [Slices*FmtW-1:0] last_fmt;
  input logic [Slices-1:0] last_block_now;
  input logic [Slices*UnitChunks-1:0] last_ahead;
  input logic [Slices*`LK_CHUNKS-1:0] last_shift_hot;
  input logic [Slices*WinChunks-1:0] last_block_sel;
  input logic [Slices*SelW-1:0] last_unit_sel;

  logic [3:0] shift;
  logic [3:0] phase;
  logic block_in_unit;
  logic block_before;
  logic split_seen_reg;
  logic split_then_down_reg;
  logic block_in_beat;
  logic beat_block;
  logic [4:0] res_par_low_reg;
  logic [1:0] obuf_block_reg;
  logic obuf_head_block;
  logic obuf_tail_block;
  logic flush_prev_reg;
  logic [5:0] res_after;

  // Find the chunk where the placed unit starts
  // A block ahead of the unit moves the unit behind it. Only a 68B group can
  // hold a block, after the chunks that block_ahead_reg marks.
  always_comb begin
    shift = 4'd0;
    for (int chunk = 0; chunk < `LK_CHUNKS; chunk++) begin
      if (shift_hot_reg[chunk]) shift = 4'(chunk);
    end
  end

  assign block_in_unit = consume && block_ahead_reg[0];
  assign block_before = consume && block_now_reg && !block_ahead_reg[0];
  assign phase = shift + (block_before ? block_chunks[3:0] : 4'd0);

  // Follow a group split by a block across a drop of the raw interface
  always_ff @(posedge clk) begin
    if (rst) begin
      split_seen_reg <= 1'b0;
      split_then_down_reg <= 1'b0;
    end else begin
      if (block_in_unit && fmt_68b) split_seen_reg <= 1'b1;
      if (split_seen_reg && !raw_active) split_then_down_reg <= 1'b1;
    end
  end

  // Follow the parity chunks through the residue and the output buffer
  // The gearbox keeps only a flag for a block in the low residue beat, so
  // the model keeps its size and which buffered beat holds a block.
  assign block_in_beat = block_now_reg && (block_start_reg < ResBeat);
  assign beat_block = res_block_reg || (consume && block_in_beat);

  always_ff @(posedge clk) begin
    if (rst || !raw_active) begin
      res_par_low_reg <= 5'd0;
    end else if (consume) begin
      res_par_low_reg <= (block_now_reg && !block_in_beat) ? block_chunks : 5'd0;
    end else if (drain) begin
      res_par_low_reg <= 5'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (obuf_load[0]) obuf_block_reg[0] <= beat_block;
    else if (obuf_pop) obuf_block_reg[0] <= obuf_block_reg[1];
    if (obuf_load[1]) obuf_block_reg[1] <= beat_block;
  end

  assign obuf_head_block = (obuf_count_reg != 2'd0) && !obuf_pop && obuf_block_reg[0];
  assign obuf_tail_block = (obuf_count_reg == ObufFull) && obuf_block_reg[1];

  // Note a flush of the last cycle
  always_ff @(posedge clk) flush_prev_reg <= rst || !raw_active;

  assign res_after = res_chunks_reg + (fmt_68b ? 6'd17 : 6'd16) +
      (block_now_reg ? {1'b0, block_chunks} : 6'd0);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // No unit is consumed in the cycle after a flush
  // The geometry flops take the start geometry in that cycle, from the stream
  // start flag alone, so a consume there would place the unit wrongly.
  a_idle_after_flush :
  assert property (flush_prev_reg |-> !consume);

  // The shift flop holds the residue phase after the unit
  a_shift :
  assert property (consume |-> shift_reg == res_after[3:0]);

  // Only one block is in flight
  a_one_block :
  assert property (((res_par_low_reg != 5'd0) + obuf_head_block + obuf_tail_block +
                    (consume && block_now_reg)) <= 1);

  // The block flag of the residue follows its parity chunks
  a_res_block_flag :
  assert property (res_block_reg == (res_par_low_reg != 5'd0));

  // Parity chunks never outnumber the residue
  a_res_par_inside :
  assert property ({1'b0, res_par_low_reg} <= res_chunks_reg);

  // Every slice loads the same geometry as the control unit
  // The copies are loaded in the same cycles, so any difference means that a
  // slice placed its columns of a beat differently from the others.
  for (genvar slice = 0; slice < Slices; slice++) begin : g_slice
    a_slice_fmt :
    assert property (slice_fmt[slice*FmtW+:FmtW] == {fmt_68b, par_on, par_n1, par_n2});
    a_slice_block_now :
    assert property (slice_block_now[slice] == block_now_reg);
  end

  for (genvar slice = 1; slice < Slices; slice++) begin : g_other
    a_slice_ahead :
    assert property (slice_ahead[slice*UnitChunks+:UnitChunks] == block_ahead_reg);
    a_slice_shift :
    assert property (slice_shift_hot[slice*`LK_CHUNKS+:`LK_CHUNKS] == shift_hot_reg);
    a_slice_block_sel :
    assert property (slice_block_sel[slice*WinChunks+:WinChunks] == slice_block_sel[WinChunks-1:0]);
    a_slice_unit_sel :
    assert property (slice_unit_sel[slice*SelW+:SelW] == slice_unit_sel[SelW-1:0]);
  end

  // Every module's slices load the same geometry as module 0's
  // The streams advance in lockstep, so the last module places its unit,
  // its block and its residue exactly where module 0 does.
  if (MODULES > 1) begin : g_lockstep
    a_module_fmt :
    assert property (last_fmt == slice_fmt);
    a_module_block_now :
    assert property (last_block_now == slice_block_now);
    a_module_ahead :
    assert property (last_ahead == slice_ahead);
    a_module_shift :
    assert property (last_shift_hot == slice_shift_hot);
    a_module_block_sel :
    assert property (last_block_sel == slice_block_sel);
    a_module_unit_sel :
    assert property (last_unit_sel == slice_unit_sel);
  end

  // Blocks placed per N
  c_tx_block_n1 :
  cover property ((block_in_unit || block_before) && par_n1);
  c_tx_block_n2 :
  cover property ((block_in_unit || block_before) && par_n2);
  c_tx_block_n4 :
  cover property ((block_in_unit || block_before) && !par_n1 && !par_n2);

  // Phases of 256-byte flits
  c_phase_0 :
  cover property (consume && !fmt_68b && (phase == 4'd0));
  c_phase_64 :
  cover property (consume && !fmt_68b && (phase == 4'd4));
  c_phase_128 :
  cover property (consume && !fmt_68b && (phase == 4'd8));
  c_phase_192 :
  cover property (consume && !fmt_68b && (phase == 4'd12));

  // 68B groups around blocks
  c_block_in_group :
  cover property (fmt_68b && block_in_unit);
  c_block_in_group_after_retrain :
  cover property (fmt_68b && block_in_unit && split_then_down_reg);

endmodule

bind lk_txgearbox lk_txgearbox_chk #(
    .MODULES(MODULES)
) u_lk_txgearbox_chk (
    .clk            (clk),
    .rst            (rst),
    .raw_active     (raw_active),
    .consume        (consume),
    .drain          (drain),
    .fmt_68b        (u_ctl.fmt_68b),
    .par_on         (u_ctl.par_on),
    .par_n1         (u_ctl.par_n1),
    .par_n2         (u_ctl.par_n2),
    .block_now_reg  (u_ctl.block_now_reg),
    .block_start_reg(u_ctl.block_start_reg),
    .block_chunks   (u_ctl.block_chunks),
    .res_chunks_reg (u_ctl.res_chunks_reg),
    .shift_reg      (u_ctl.shift_reg),
    .res_block_reg  (u_ctl.res_block_reg),
    .obuf_count_reg (u_ctl.obuf_count_reg),
    .obuf_load      (obuf_load),
    .obuf_pop       (obuf_pop),
    .block_ahead_reg(g_module[0].g_slice[0].u_slice.block_ahead_reg),
    .shift_hot_reg  (g_module[0].g_slice[0].u_slice.shift_hot_reg),
    .slice_fmt      ({
      g_module[0].g_slice[3].u_slice.fmt_68b,
      g_module[0].g_slice[3].u_slice.par_on,
      g_module[0].g_slice[3].u_slice.par_n1,
      g_module[0].g_slice[3].u_slice.par_n2,
      g_module[0].g_slice[2].u_slice.fmt_68b,
      g_module[0].g_slice[2].u_slice.par_on,
      g_module[0].g_slice[2].u_slice.par_n1,
      g_module[0].g_slice[2].u_slice.par_n2,
      g_module[0].g_slice[1].u_slice.fmt_68b,
      g_module[0].g_slice[1].u_slice.par_on,
      g_module[0].g_slice[1].u_slice.par_n1,
      g_module[0].g_slice[1].u_slice.par_n2,
      g_module[0].g_slice[0].u_slice.fmt_68b,
      g_module[0].g_slice[0].u_slice.par_on,
      g_module[0].g_slice[0].u_slice.par_n1,
      g_module[0].g_slice[0].u_slice.par_n2
    }),
    .slice_block_now({
      g_module[0].g_slice[3].u_slice.block_now_reg,
      g_module[0].g_slice[2].u_slice.block_now_reg,
      g_module[0].g_slice[1].u_slice.block_now_reg,
      g_module[0].g_slice[0].u_slice.block_now_reg
    }),
    .slice_ahead    ({
      g_module[0].g_slice[3].u_slice.block_ahead_reg,
      g_module[0].g_slice[2].u_slice.block_ahead_reg,
      g_module[0].g_slice[1].u_slice.block_ahead_reg,
      g_module[0].g_slice[0].u_slice.block_ahead_reg
    }),
    .slice_shift_hot({
      g_module[0].g_slice[3].u_slice.shift_hot_reg,
      g_module[0].g_slice[2].u_slice.shift_hot_reg,
      g_module[0].g_slice[1].u_slice.shift_hot_reg,
      g_module[0].g_slice[0].u_slice.shift_hot_reg
    }),
    .slice_block_sel({
      g_module[0].g_slice[3].u_slice.block_sel_reg,
      g_module[0].g_slice[2].u_slice.block_sel_reg,
      g_module[0].g_slice[1].u_slice.block_sel_reg,
      g_module[0].g_slice[0].u_slice.block_sel_reg
    }),
    .slice_unit_sel ({
      g_module[0].g_slice[3].u_slice.unit_sel,
      g_module[0].g_slice[2].u_slice.unit_sel,
      g_module[0].g_slice[1].u_slice.unit_sel,
      g_module[0].g_slice[0].u_slice.unit_sel
    }),
    .last_fmt      ({
      g_module[MODULES-1].g_slice[3].u_slice.fmt_68b,
      g_module[MODULES-1].g_slice[3].u_slice.par_on,
      g_module[MODULES-1].g_slice[3].u_slice.par_n1,
      g_module[MODULES-1].g_slice[3].u_slice.par_n2,
      g_module[MODULES-1].g_slice[2].u_slice.fmt_68b,
      g_module[MODULES-1].g_slice[2].u_slice.par_on,
      g_module[MODULES-1].g_slice[2].u_slice.par_n1,
      g_module[MODULES-1].g_slice[2].u_slice.par_n2,
      g_module[MODULES-1].g_slice[1].u_slice.fmt_68b,
      g_module[MODULES-1].g_slice[1].u_slice.par_on,
      g_module[MODULES-1].g_slice[1].u_slice.par_n1,
      g_module[MODULES-1].g_slice[1].u_slice.par_n2,
      g_module[MODULES-1].g_slice[0].u_slice.fmt_68b,
      g_module[MODULES-1].g_slice[0].u_slice.par_on,
      g_module[MODULES-1].g_slice[0].u_slice.par_n1,
      g_module[MODULES-1].g_slice[0].u_slice.par_n2
    }),
    .last_block_now({
      g_module[MODULES-1].g_slice[3].u_slice.block_now_reg,
      g_module[MODULES-1].g_slice[2].u_slice.block_now_reg,
      g_module[MODULES-1].g_slice[1].u_slice.block_now_reg,
      g_module[MODULES-1].g_slice[0].u_slice.block_now_reg
    }),
    .last_ahead    ({
      g_module[MODULES-1].g_slice[3].u_slice.block_ahead_reg,
      g_module[MODULES-1].g_slice[2].u_slice.block_ahead_reg,
      g_module[MODULES-1].g_slice[1].u_slice.block_ahead_reg,
      g_module[MODULES-1].g_slice[0].u_slice.block_ahead_reg
    }),
    .last_shift_hot({
      g_module[MODULES-1].g_slice[3].u_slice.shift_hot_reg,
      g_module[MODULES-1].g_slice[2].u_slice.shift_hot_reg,
      g_module[MODULES-1].g_slice[1].u_slice.shift_hot_reg,
      g_module[MODULES-1].g_slice[0].u_slice.shift_hot_reg
    }),
    .last_block_sel({
      g_module[MODULES-1].g_slice[3].u_slice.block_sel_reg,
      g_module[MODULES-1].g_slice[2].u_slice.block_sel_reg,
      g_module[MODULES-1].g_slice[1].u_slice.block_sel_reg,
      g_module[MODULES-1].g_slice[0].u_slice.block_sel_reg
    }),
    .last_unit_sel ({
      g_module[MODULES-1].g_slice[3].u_slice.unit_sel,
      g_module[MODULES-1].g_slice[2].u_slice.unit_sel,
      g_module[MODULES-1].g_slice[1].u_slice.unit_sel,
      g_module[MODULES-1].g_slice[0].u_slice.unit_sel
    })
);
