// Transmit formatter checker

module lk_txfmt_chk #(
    parameter int MODULES = 1
) (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    t2_valid,
    t2_kind,
    t2_data,
    t2_unit,
    hold,
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    t3_valid,
    t3_image,
    t3_valid_last,
    t3_image_last,
    t3_hdr,
    t3_hdr_ack,
    t3_hdr_last,
    t3_hdr_ack_last,
    ack_nak,
    unit_carries_ack,
    tx_nak_sampled,
    tx_ack_done_nak,
    t2_seq,
    obuf_count,
    obuf_write,
    res_chunks,
    res_must,
    consume,
    drain,
    gb_need_fill,
    tx_ack_done,
    par_on,
    par_left,
    block_now,
    block_start,
    block_chunks,
    unit_chunks,
    shift_hot,
    block_ahead
);
  `include "lk_defs.vh"

  localparam logic [1:0] ObufDepth = 2'd2;
  localparam logic [5:0] ResBeat = 6'd16;
  localparam logic [5:0] ResMax = 6'd32;
  localparam int UnitW = 8 * `LK_68B_GROUP_BYTES;
  localparam int Lanes = MODULES * `LK_LANES;
  localparam int HdrW = `LK_LANES * `LK_HDR_W;

  input logic clk;
  input logic rst;
  input logic [`LK_FMT_W-1:0] cfg_fmt;
  input logic raw_active;
  input logic t2_valid;
  input logic [Lanes*`LK_KIND_W-1:0] t2_kind;
  input logic [MODULES*`LK_DATA_W-1:0] t2_data;
  input logic t2_unit;
  input logic hold;
  input logic m_raw_valid;
  input logic m_raw_ready;
  input logic [MODULES*`LK_DATA_W-1:0] m_raw_data;
  input logic t3_valid;
  input logic [UnitW-1:0] t3_image;
  input logic t3_valid_last;
  input logic [UnitW-1:0] t3_image_last;
  input logic [HdrW-1:0] t3_hdr;
  input logic [`LK_LANES-1:0] t3_hdr_ack;
  input logic [HdrW-1:0] t3_hdr_last;
  input logic [`LK_LANES-1:0] t3_hdr_ack_last;
  input logic ack_nak;
  input logic unit_carries_ack;
  input logic tx_nak_sampled;
  input logic tx_ack_done_nak;
  input logic [`LK_SEQ_W-1:0] t2_seq;
  input logic [1:0] obuf_count;
  input logic obuf_write;
  input logic [5:0] res_chunks;
  input logic res_must;
  input logic consume;
  input logic drain;
  input logic gb_need_fill;
  input logic tx_ack_done;
  input logic par_on;
  input logic [14:0] par_left;
  input logic block_now;
  input logic [5:0] block_start;
  input logic [4:0] block_chunks;
  input logic [5:0] unit_chunks;
  input logic [`LK_CHUNKS-1:0] shift_hot;
  input logic [`LK_68B_GROUP_CHUNKS-1:0] block_ahead;

  logic fmt_68b;
  logic [Lanes-1:0] nop_lane_dirty;
  logic [Lanes-1:0] payload_lane;
  logic [MODULES-1:0] nop_slot_dirty;
  logic [MODULES-1:0] slot_payload;
  logic stream_start;
  logic t3_unit;
  logic [`LK_SEQ_W-1:0] t3_seq;

  assign fmt_68b = (cfg_fmt == `LK_FMT_68B);

  // Find NOP lanes and 256B NOP slots that carry data
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      payload_lane[lane]   = (t2_kind[lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD);
      nop_lane_dirty[lane] = !payload_lane[lane] && (t2_data[lane*`LK_LANE_W+:`LK_LANE_W] != '0);
    end
    for (int slot = 0; slot < MODULES; slot++) begin
      slot_payload[slot] = payload_lane[slot*`LK_LANES];
      nop_slot_dirty[slot] = !slot_payload[slot] &&
          (t2_data[slot*`LK_DATA_W+:`LK_DATA_W] != '0);
    end
  end

  // Follow the number of the unit in T3
  always_ff @(posedge clk) begin
    if (t2_valid && !hold) begin
      t3_unit <= t2_unit;
      t3_seq  <= t2_seq;
    end
  end

  // Mark the first unit of a stream
  always_ff @(posedge clk) begin
    if (rst || !raw_active) stream_start <= 1'b1;
    else if (consume) stream_start <= 1'b0;
  end

  // Output buffer never overflows
  a_no_overflow :
  assert property (@(posedge clk) disable iff (rst) obuf_write |-> obuf_count < ObufDepth);

  a_count_range :
  assert property (@(posedge clk) disable iff (rst) obuf_count <= ObufDepth);

  // The disable condition reads rst as it is after the clock edge, the
  // expressions read it as it was before. A reset of one cycle that a
  // testbench drives on the clock edge is therefore seen by the expressions
  // only, so these two properties also test the sampled rst.
  a_valid_matches_count :
  assert property (@(posedge clk) disable iff (rst) !rst |-> m_raw_valid == (obuf_count != 0));

  // T3 keeps its word under hold
  a_t3_kept :
  assert property (@(posedge clk) disable iff (rst)
      !rst && hold && t3_valid |=> !raw_active || (t3_valid && $stable(
      t3_image
  )));

  // Raw port holds its beat until taken
  a_valid_held :
  assert property (@(posedge clk) disable iff (rst)
      m_raw_valid && !m_raw_ready && raw_active |=> m_raw_valid);

  a_data_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_raw_valid && !m_raw_ready && raw_active |=> $stable(
      m_raw_data
  ));

  // Hold is a function of registered state only
  a_hold_registered :
  assert property (@(posedge clk) disable iff (rst)
      hold == (raw_active && (obuf_count == ObufDepth || res_chunks >= ResBeat)));

  // Gearbox residue stays within two beats, and without parity on the grid
  // of the format
  a_res_range :
  assert property (@(posedge clk) disable iff (rst) res_chunks <= ResMax);

  a_res_256b_empty :
  assert property (@(posedge clk) disable iff (rst) !fmt_68b && !par_on |-> res_chunks == 0);

  a_drain_alone :
  assert property (@(posedge clk) disable iff (rst) !(consume && drain));

  // Whole beats in the residue always drain before more input
  a_drain_progress :
  assert property (@(posedge clk) disable iff (rst)
      raw_active && res_chunks >= ResBeat && obuf_count < ObufDepth |-> drain);

  // Fill request matches a must-complete tail that a drain does not finish
  a_fill_request :
  assert property (@(posedge clk) disable iff (rst)
      gb_need_fill == (res_must && res_chunks[3:0] != 4'd0));

  // Nothing leaves or completes while the raw interface is down
  a_quiet_when_down :
  assert property (@(posedge clk) disable iff (rst)
      !raw_active |=> !m_raw_valid && !tx_ack_done && !t3_valid && res_chunks == 0);

  // NOP lanes from T2 have an all-zero body
  a_nop_body_zero :
  assert property (@(posedge clk) disable iff (rst)
      t2_valid && !hold && raw_active && cfg_fmt != `LK_FMT_RAW |->
      (fmt_68b ? (nop_lane_dirty == '0) : (nop_slot_dirty == '0)));

  // A retry unit is a word with payload
  a_unit_has_payload :
  assert property (@(posedge clk) disable iff (rst)
      t2_valid && !hold && raw_active && cfg_fmt != `LK_FMT_RAW |->
      t2_unit == (fmt_68b ? (payload_lane != '0) : (slot_payload != '0)));

  // The format settles before the first unit of a stream
  // The capability exchange applies it while the raw interface is active.
  a_fmt_settled :
  assert property (@(posedge clk) disable iff (rst) raw_active && !$stable(
      cfg_fmt
  ) |-> !t2_valid && !t3_valid && res_chunks == 0);

  // The first unit of a stream goes whole to phase 0, with no block ahead of any chunk
  a_start_geometry :
  assert property (@(posedge clk) disable iff (rst)
      consume && stream_start |-> shift_hot == `LK_CHUNKS'(1) && !block_now && block_ahead == '0);

  // A block starts on its own size and stays inside one beat
  a_block_aligned :
  assert property (@(posedge clk) disable iff (rst)
      consume && block_now |-> block_start < 2 * ResBeat &&
      (int'(block_start) % int'(block_chunks)) == 0 &&
      (int'(block_start) / 16) == ((int'(block_start) + int'(block_chunks) - 1) / 16));

  // A block cuts a unit only in 68B, and never behind its last chunk
  a_block_cut :
  assert property (@(posedge clk) disable iff (rst)
      consume && block_now |-> par_on && int'(par_left) < int'(unit_chunks) && (fmt_68b || par_left == 0));

  // The block count stays within one gap
  a_gap_range :
  assert property (@(posedge clk) disable iff (rst) par_left <= 15'd16384);

  // Report as sent with a NAK only a unit that took the NAK
  // The count holds the units that took the NAK and have not been reported sent. A flush
  // discards them.
  logic [2:0] nak_units_open;

  always_ff @(posedge clk) begin
    if (rst || !raw_active) nak_units_open <= '0;
    else nak_units_open <= nak_units_open + 3'(tx_nak_sampled) - 3'(tx_ack_done && tx_ack_done_nak);
  end

  a_nak_sampled :
  assert property (@(posedge clk) disable iff (rst)
      tx_nak_sampled |-> consume && unit_carries_ack && ack_nak);

  a_nak_done_sampled :
  assert property (@(posedge clk) disable iff (rst)
      tx_ack_done && tx_ack_done_nak |-> nak_units_open != '0);

  a_nak_units_bounded :
  assert property (@(posedge clk) disable iff (rst) nak_units_open < 3'd5);

  // The modules' stages advance in lockstep
  if (MODULES > 1) begin : g_lockstep
    a_module_valid :
    assert property (@(posedge clk) disable iff (rst) t3_valid_last == t3_valid);

    a_module_image_kept :
    assert property (@(posedge clk) disable iff (rst)
        !rst && hold && t3_valid |=> !raw_active || $stable(
        t3_image_last
    ));

    // Module 0 carries the number of a numbered 256B unit, module 1 the ack
    a_m2_seq_header :
    assert property (@(posedge clk) disable iff (rst)
        t3_valid && !fmt_68b && cfg_fmt != `LK_FMT_RAW && t3_unit |->
        !t3_hdr_ack[0] && t3_hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_SEQ &&
        t3_hdr[`LK_HDR_NUM] == t3_seq);

    a_m2_ack_header :
    assert property (@(posedge clk) disable iff (rst)
        t3_valid && !fmt_68b && cfg_fmt != `LK_FMT_RAW |->
        t3_hdr_ack_last[0] && t3_hdr_last[`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK &&
        (t3_unit || (t3_hdr_ack[0] && t3_hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK)));

    // Both groups of a 68B unit carry the same number
    a_m2_68b_number :
    assert property (@(posedge clk) disable iff (rst)
        t3_valid && fmt_68b |-> t3_hdr_ack == 4'b1010 && t3_hdr_ack_last == 4'b1010 &&
        t3_hdr[`LK_HDR_NUM] == t3_hdr_last[`LK_HDR_NUM]);

    c_m2_nop_numbered :
    cover property (@(posedge clk) t3_valid && !fmt_68b && t3_unit &&
                    t3_hdr[`LK_HDR_TYPE] == `LK_TYPE_NOP);
    c_m2_nop_unit :
    cover property (@(posedge clk) t3_valid && !fmt_68b && !t3_unit && cfg_fmt != `LK_FMT_RAW);
  end

endmodule

bind lk_txfmt lk_txfmt_chk #(
    .MODULES(MODULES)
) u_lk_txfmt_chk (
    .clk            (clk),
    .rst            (rst),
    .cfg_fmt        (cfg_fmt),
    .raw_active     (raw_active),
    .t2_valid       (t2_valid),
    .t2_kind        (t2_kind),
    .t2_data        (t2_data),
    .t2_unit        (t2_unit),
    .hold           (hold),
    .m_raw_valid    (m_raw_valid),
    .m_raw_ready    (m_raw_ready),
    .m_raw_data     (m_raw_data),
    .t3_valid       (g_module[0].u_asm.t3_valid_reg),
    .t3_image       (g_module[0].u_asm.t3_image_reg),
    .t3_valid_last  (g_module[MODULES-1].u_asm.t3_valid_reg),
    .t3_image_last  (g_module[MODULES-1].u_asm.t3_image_reg),
    .t3_hdr         (g_module[0].u_asm.t3_hdr_reg),
    .t3_hdr_ack     (g_module[0].u_asm.t3_hdr_ack_reg),
    .t3_hdr_last    (g_module[MODULES-1].u_asm.t3_hdr_reg),
    .t3_hdr_ack_last(g_module[MODULES-1].u_asm.t3_hdr_ack_reg),
    .ack_nak        (ack_nak),
    .unit_carries_ack(unit_carries_ack),
    .tx_nak_sampled (tx_nak_sampled),
    .tx_ack_done_nak(tx_ack_done_nak),
    .t2_seq         (t2_seq),
    .obuf_count     (u_gearbox.u_ctl.obuf_count_reg),
    .obuf_write     (u_gearbox.u_ctl.obuf_write),
    .res_chunks     (u_gearbox.u_ctl.res_chunks_reg),
    .res_must       (u_gearbox.u_ctl.res_must_reg),
    .consume        (u_gearbox.consume),
    .drain          (u_gearbox.drain),
    .gb_need_fill   (gb_need_fill),
    .tx_ack_done    (tx_ack_done),
    .par_on         (u_gearbox.u_ctl.par_on),
    .par_left       (u_gearbox.u_ctl.par_left_reg),
    .block_now      (u_gearbox.u_ctl.block_now_reg),
    .block_start    (u_gearbox.u_ctl.block_start_reg),
    .block_chunks   (u_gearbox.u_ctl.block_chunks),
    .unit_chunks    (u_gearbox.u_ctl.unit_chunks),
    .shift_hot      (u_gearbox.g_module[0].g_slice[0].u_slice.shift_hot_reg),
    .block_ahead    (u_gearbox.g_module[0].g_slice[0].u_slice.block_ahead_reg)
);
