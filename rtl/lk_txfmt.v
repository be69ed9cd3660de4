// Transmit formatter
module lk_txfmt #(
    parameter MODULES = 1
) (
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
    tx_ack_done_nak,
    tx_nak_sampled
);
  `include "lk_defs.vh"

  localparam BEAT_W = `LK_DATA_W;
  localparam UNIT_BYTES = `LK_68B_GROUP_BYTES;
  localparam UNIT_W = 8 * UNIT_BYTES;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam LATE_BYTES = `LK_CHUNK_BYTES;
  localparam LATE_W = 8 * LATE_BYTES;
  localparam DATA_W = MODULES * BEAT_W;
  localparam LANES = MODULES * `LK_LANES;

  input wire clk;
  input wire rst;
  input wire t2_valid;
  input wire [DATA_W-1:0] t2_data;
  input wire [MODULES*KIND_BITS-1:0] t2_kind;
  input wire [LANES-1:0] t2_stack;
  input wire t2_unit;
  input wire [`LK_SEQ_W-1:0] t2_seq;
  input wire t2_explicit;
  input wire [MODULES*PART_W-1:0] t2_crc_part;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [DATA_W-1:0] m_raw_data;
  output wire hold;
  output wire t3_valid;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;
  output wire tx_nak_sampled;

  wire [MODULES-1:0] module_valid;
  wire [MODULES*UNIT_W-1:0] unit_image;
  wire [MODULES*UNIT_BYTES-1:0] unit_image_par;
  wire [MODULES*LATE_W-1:0] unit_late;
  wire [MODULES*LATE_BYTES-1:0] unit_late_par;
  wire [MODULES-1:0] module_must;
  wire [MODULES-1:0] module_carries_ack;

  // The modules advance in lockstep, so the unit needs completion or carries
  // an ack when any module's slot does.
  wire unit_valid = module_valid[0];
  wire unit_must = |module_must;
  wire unit_carries_ack = |module_carries_ack;

  // Assemble each module's slot and its late header bytes (T3)
  genvar module_index;

  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      lk_txasm #(
          .MODULES     (MODULES),
          .MODULE_INDEX(module_index)
      ) u_asm (
          .clk             (clk),
          .rst             (rst),
          .t2_valid        (t2_valid),
          .t2_data         (t2_data[module_index*BEAT_W+:BEAT_W]),
          .t2_kind         (t2_kind[module_index*KIND_BITS+:KIND_BITS]),
          .t2_stack        (t2_stack[module_index*`LK_LANES+:`LK_LANES]),
          .t2_unit         (t2_unit),
          .t2_seq          (t2_seq),
          .t2_explicit     (t2_explicit),
          .t2_crc_part     (t2_crc_part[module_index*PART_W+:PART_W]),
          .cfg_fmt         (cfg_fmt),
          .raw_active      (raw_active),
          .ack_num         (ack_num),
          .ack_nak         (ack_nak),
          .hold            (hold),
          .unit_valid      (module_valid[module_index]),
          .unit_image      (unit_image[module_index*UNIT_W+:UNIT_W]),
          .unit_image_par  (unit_image_par[module_index*UNIT_BYTES+:UNIT_BYTES]),
          .unit_late       (unit_late[module_index*LATE_W+:LATE_W]),
          .unit_late_par   (unit_late_par[module_index*LATE_BYTES+:LATE_BYTES]),
          .unit_must       (module_must[module_index]),
          .unit_carries_ack(module_carries_ack[module_index])
      );
    end
  endgenerate

  assign t3_valid = unit_valid;

  // Leave the other modules' copies of the shared flops unread
  // Every module's stage loads its valid flop from the same inputs, so
  // module 0's valid serves all of them.
  generate
    if (MODULES > 1) begin : g_copies
      wire unused_copies = &module_valid[MODULES-1:1];
    end
  endgenerate

  // Pack into raw beats (T4)
  lk_txgearbox #(
      .MODULES(MODULES)
  ) u_gearbox (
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
      .ack_nak         (ack_nak),
      .m_raw_valid     (m_raw_valid),
      .m_raw_ready     (m_raw_ready),
      .m_raw_data      (m_raw_data),
      .hold            (hold),
      .gb_need_fill    (gb_need_fill),
      .tx_ack_done     (tx_ack_done),
      .tx_ack_done_num (tx_ack_done_num),
      .tx_ack_done_nak (tx_ack_done_nak),
      .tx_nak_sampled  (tx_nak_sampled)
  );

endmodule
