// Transmit formatter checker

module lk_txfmt_chk (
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
    obuf_count,
    obuf_write,
    res_chunks,
    res_must,
    consume,
    drain,
    gb_need_fill,
    tx_ack_done,
    refund_valid
);
  `include "lk_defs.vh"

  localparam logic [1:0] ObufDepth = 2'd2;
  localparam logic [4:0] ResFull = 5'd16;
  localparam int UnitW = 8 * `LK_68B_GROUP_BYTES;

  input logic clk;
  input logic rst;
  input logic [`LK_FMT_W-1:0] cfg_fmt;
  input logic raw_active;
  input logic t2_valid;
  input logic [`LK_LANES*`LK_KIND_W-1:0] t2_kind;
  input logic [`LK_DATA_W-1:0] t2_data;
  input logic t2_unit;
  input logic hold;
  input logic m_raw_valid;
  input logic m_raw_ready;
  input logic [`LK_DATA_W-1:0] m_raw_data;
  input logic t3_valid;
  input logic [UnitW-1:0] t3_image;
  input logic [1:0] obuf_count;
  input logic obuf_write;
  input logic [4:0] res_chunks;
  input logic res_must;
  input logic consume;
  input logic drain;
  input logic gb_need_fill;
  input logic tx_ack_done;
  input logic refund_valid;

  logic fmt_68b;
  logic [`LK_LANES-1:0] nop_lane_dirty;
  logic [`LK_LANES-1:0] payload_lane;

  assign fmt_68b = (cfg_fmt == `LK_FMT_68B);

  // Find NOP lanes that carry data
  always_comb begin
    for (int lane = 0; lane < `LK_LANES; lane++) begin
      payload_lane[lane]   = (t2_kind[lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD);
      nop_lane_dirty[lane] = !payload_lane[lane] && (t2_data[lane*`LK_LANE_W+:`LK_LANE_W] != '0);
    end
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
      hold == (raw_active && (obuf_count == ObufDepth || res_chunks == ResFull)));

  // T3 keeps its word under hold
  a_t3_kept :
  assert property (@(posedge clk) disable iff (rst)
      !rst && hold && t3_valid |=> !raw_active || (t3_valid && $stable(
      t3_image
  )));

  // Gearbox residue stays on the grid of the format
  a_res_range :
  assert property (@(posedge clk) disable iff (rst) res_chunks <= ResFull);

  a_res_256b_empty :
  assert property (@(posedge clk) disable iff (rst) !fmt_68b |-> res_chunks == 0);

  a_drain_alone :
  assert property (@(posedge clk) disable iff (rst) !(consume && drain));

  // Full residue always drains before more input
  a_drain_progress :
  assert property (@(posedge clk) disable iff (rst)
      raw_active && res_chunks == ResFull && obuf_count < ObufDepth |-> drain);

  // Fill request matches a must-complete tail
  a_fill_request :
  assert property (@(posedge clk) disable iff (rst)
      gb_need_fill == (res_must && res_chunks != 0 && res_chunks != ResFull));

  // Nothing leaves or completes while the raw interface is down
  a_quiet_when_down :
  assert property (@(posedge clk) disable iff (rst)
      !raw_active |=> !m_raw_valid && !tx_ack_done && !t3_valid && res_chunks == 0);

  a_refund_only_down :
  assert property (@(posedge clk) disable iff (rst) refund_valid |-> !$past(raw_active));

  // NOP lanes from T2 have an all-zero body
  a_nop_body_zero :
  assert property (@(posedge clk) disable iff (rst)
      t2_valid && !hold && raw_active && cfg_fmt != `LK_FMT_RAW |->
      (fmt_68b ? (nop_lane_dirty == '0) :
       (t2_kind[`LK_KIND_W-1:0] == `LK_KIND_PAYLOAD || t2_data == '0)));

  // A retry unit is a word with payload
  a_unit_has_payload :
  assert property (@(posedge clk) disable iff (rst)
      t2_valid && !hold && raw_active && cfg_fmt != `LK_FMT_RAW |->
      t2_unit == (fmt_68b ? (payload_lane != '0) : payload_lane[0]));

endmodule

bind lk_txfmt lk_txfmt_chk u_lk_txfmt_chk (
    .clk         (clk),
    .rst         (rst),
    .cfg_fmt     (cfg_fmt),
    .raw_active  (raw_active),
    .t2_valid    (t2_valid),
    .t2_kind     (t2_kind),
    .t2_data     (t2_data),
    .t2_unit     (t2_unit),
    .hold        (hold),
    .m_raw_valid (m_raw_valid),
    .m_raw_ready (m_raw_ready),
    .m_raw_data  (m_raw_data),
    .t3_valid    (t3_valid_reg),
    .t3_image    (t3_image_reg),
    .obuf_count  (obuf_count_reg),
    .obuf_write  (obuf_write),
    .res_chunks  (res_chunks_reg),
    .res_must    (res_must_reg),
    .consume     (consume),
    .drain       (drain),
    .gb_need_fill(gb_need_fill),
    .tx_ack_done (tx_ack_done),
    .refund_valid(refund_valid)
);
