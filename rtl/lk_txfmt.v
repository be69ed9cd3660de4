// Transmit formatter
module lk_txfmt (
    clk,
    rst,
    t2_valid,
    t2_data,
    t2_kind,
    t2_stack,
    t2_unit,
    t2_seq,
    t2_explicit,
    t2_crc_part,
    cfg_fmt,
    raw_active,
    par_tx_en,
    par_tx_n,
    ack_num,
    ack_nak,
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    hold,
    t3_valid,
    gb_need_fill,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak
);
  `include "lk_defs.vh"

  localparam BEAT_W = `LK_DATA_W;
  localparam UNIT_BYTES = `LK_68B_GROUP_BYTES;
  localparam UNIT_W = 8 * UNIT_BYTES;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam LATE_BYTES = `LK_CHUNK_BYTES;
  localparam LATE_W = 8 * LATE_BYTES;

  input wire clk;
  input wire rst;
  input wire t2_valid;
  input wire [BEAT_W-1:0] t2_data;
  input wire [KIND_BITS-1:0] t2_kind;
  input wire [`LK_LANES-1:0] t2_stack;
  input wire t2_unit;
  input wire [`LK_SEQ_W-1:0] t2_seq;
  input wire t2_explicit;
  input wire [PART_W-1:0] t2_crc_part;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [BEAT_W-1:0] m_raw_data;
  output wire hold;
  output wire t3_valid;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;

  wire unit_valid;
  wire [UNIT_W-1:0] unit_image;
  wire [UNIT_BYTES-1:0] unit_image_par;
  wire [LATE_W-1:0] unit_late;
  wire [LATE_BYTES-1:0] unit_late_par;
  wire unit_must;
  wire unit_carries_ack;
  wire unit_nak;

  // Assemble the unit and its late header bytes (T3)
  lk_txasm u_asm (
      .clk             (clk),
      .rst             (rst),
      .t2_valid        (t2_valid),
      .t2_data         (t2_data),
      .t2_kind         (t2_kind),
      .t2_stack        (t2_stack),
      .t2_unit         (t2_unit),
      .t2_seq          (t2_seq),
      .t2_explicit     (t2_explicit),
      .t2_crc_part     (t2_crc_part),
      .cfg_fmt         (cfg_fmt),
      .raw_active      (raw_active),
      .ack_num         (ack_num),
      .ack_nak         (ack_nak),
      .hold            (hold),
      .unit_valid      (unit_valid),
      .unit_image      (unit_image),
      .unit_image_par  (unit_image_par),
      .unit_late       (unit_late),
      .unit_late_par   (unit_late_par),
      .unit_must       (unit_must),
      .unit_carries_ack(unit_carries_ack),
      .unit_nak        (unit_nak)
  );

  assign t3_valid = unit_valid;

  // Pack into raw beats (T4)
  lk_txgearbox u_gearbox (
      .clk             (clk),
      .rst             (rst),
      .cfg_fmt         (cfg_fmt),
      .raw_active      (raw_active),
      .par_tx_en       (par_tx_en),
      .par_tx_n        (par_tx_n),
      .unit_valid      (unit_valid),
      .unit_image      (unit_image),
      .unit_image_par  (unit_image_par),
      .unit_late       (unit_late),
      .unit_late_par   (unit_late_par),
      .unit_must       (unit_must),
      .unit_carries_ack(unit_carries_ack),
      .ack_num         (ack_num),
      .ack_nak         (unit_nak),
      .m_raw_valid     (m_raw_valid),
      .m_raw_ready     (m_raw_ready),
      .m_raw_data      (m_raw_data),
      .hold            (hold),
      .gb_need_fill    (gb_need_fill),
      .tx_ack_done     (tx_ack_done),
      .tx_ack_done_num (tx_ack_done_num),
      .tx_ack_done_nak (tx_ack_done_nak)
  );

endmodule
