// Transmit gearbox
module lk_txgearbox #(
    parameter MODULES = 1
) (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    par_tx_en,
    par_tx_n,
    unit_valid,
    unit_image,
    unit_image_par,
    unit_late,
    unit_late_par,
    unit_must,
    unit_carries_ack,
    ack_num,
    ack_nak,
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    hold,
    gb_need_fill,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak,
    tx_nak_sampled
);
  `include "lk_defs.vh"

  localparam BEAT_W = `LK_DATA_W;
  localparam CHUNK_W = 8 * `LK_CHUNK_BYTES;
  localparam BEAT_CHUNKS = `LK_CHUNKS;
  localparam UNIT_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam UNIT_W = UNIT_CHUNKS * CHUNK_W;
  localparam UNIT_BYTES = UNIT_CHUNKS * `LK_CHUNK_BYTES;
  localparam RES_CHUNKS = 2 * BEAT_CHUNKS;
  localparam WIN_CHUNKS = BEAT_CHUNKS + RES_CHUNKS;
  localparam LATE_BYTES = `LK_CHUNK_BYTES;
  localparam LATE_W = 8 * LATE_BYTES;
  localparam SLICES = `LK_GB_SLICES;
  localparam COLS = LATE_BYTES / SLICES;
  localparam SLICE_CHUNK_W = 8 * COLS;
  localparam OBUF_DEPTH = 2;

  input wire clk;
  input wire rst;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire unit_valid;
  input wire [MODULES*UNIT_W-1:0] unit_image;
  input wire [MODULES*UNIT_BYTES-1:0] unit_image_par;
  input wire [MODULES*LATE_W-1:0] unit_late;
  input wire [MODULES*LATE_BYTES-1:0] unit_late_par;
  input wire unit_must;
  input wire unit_carries_ack;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [MODULES*BEAT_W-1:0] m_raw_data;
  output wire hold;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;
  output wire tx_nak_sampled;

  // Steps and geometry from the control unit
  wire consume;
  wire drain;
  wire geo_load;
  wire geo_start;
  wire [BEAT_CHUNKS-1:0] after_near;
  wire [RES_CHUNKS-1:0] after_far;
  wire [UNIT_CHUNKS-1:0] after_ahead;
  wire after_block;
  wire [WIN_CHUNKS-1:0] after_block_sel;
  wire res_block;
  wire [OBUF_DEPTH-1:0] obuf_load;
  wire obuf_pop;

  lk_txgb_ctl u_ctl (
      .clk             (clk),
      .rst             (rst),
      .cfg_fmt         (cfg_fmt),
      .raw_active      (raw_active),
      .par_tx_en       (par_tx_en),
      .par_tx_n        (par_tx_n),
      .unit_valid      (unit_valid),
      .unit_must       (unit_must),
      .unit_carries_ack(unit_carries_ack),
      .ack_num         (ack_num),
      .ack_nak         (ack_nak),
      .m_raw_valid     (m_raw_valid),
      .m_raw_ready     (m_raw_ready),
      .hold            (hold),
      .gb_need_fill    (gb_need_fill),
      .tx_ack_done     (tx_ack_done),
      .tx_ack_done_num (tx_ack_done_num),
      .tx_ack_done_nak (tx_ack_done_nak),
      .tx_nak_sampled  (tx_nak_sampled),
      .consume         (consume),
      .drain           (drain),
      .geo_load        (geo_load),
      .geo_start       (geo_start),
      .after_near      (after_near),
      .after_far       (after_far),
      .after_ahead     (after_ahead),
      .after_block     (after_block),
      .after_block_sel (after_block_sel),
      .res_block       (res_block),
      .obuf_load       (obuf_load),
      .obuf_pop        (obuf_pop)
  );

  // Build each module's beats in its own slices under the shared control
  // Slice k of a module takes byte columns COLS*k to COLS*k+COLS-1 of every
  // chunk of that module's unit and beat.
  genvar module_index;
  genvar slice;
  genvar chunk;
  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      localparam IMAGE_BASE = module_index * UNIT_W;
      localparam PAR_BASE = module_index * UNIT_BYTES;
      localparam LATE_BASE = module_index * LATE_W;
      localparam LATE_PAR_BASE = module_index * LATE_BYTES;
      localparam BEAT_BASE = module_index * BEAT_W;

      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        localparam [`LK_GB_SLICE_W-1:0] INDEX = slice;
        wire [UNIT_CHUNKS*SLICE_CHUNK_W-1:0] image;
        wire [UNIT_CHUNKS*COLS-1:0] image_par;
        wire [BEAT_CHUNKS*SLICE_CHUNK_W-1:0] data;

        for (chunk = 0; chunk < UNIT_CHUNKS; chunk = chunk + 1) begin : g_image
          assign image[chunk*SLICE_CHUNK_W+:SLICE_CHUNK_W] =
              unit_image[IMAGE_BASE+chunk*CHUNK_W+slice*SLICE_CHUNK_W+:SLICE_CHUNK_W];
          assign image_par[chunk*COLS+:COLS] =
              unit_image_par[PAR_BASE+chunk*`LK_CHUNK_BYTES+slice*COLS+:COLS];
        end

        for (chunk = 0; chunk < BEAT_CHUNKS; chunk = chunk + 1) begin : g_data
          assign m_raw_data[BEAT_BASE+chunk*CHUNK_W+slice*SLICE_CHUNK_W+:SLICE_CHUNK_W] =
              data[chunk*SLICE_CHUNK_W+:SLICE_CHUNK_W];
        end

        lk_txgb_slice u_slice (
            .clk            (clk),
            .rst            (rst),
            .cfg_fmt        (cfg_fmt),
            .raw_active     (raw_active),
            .par_tx_en      (par_tx_en),
            .par_tx_n       (par_tx_n),
            .slice_index    (INDEX),
            .consume        (consume),
            .drain          (drain),
            .geo_load       (geo_load),
            .geo_start      (geo_start),
            .after_near     (after_near),
            .after_far      (after_far),
            .after_ahead    (after_ahead),
            .after_block    (after_block),
            .after_block_sel(after_block_sel),
            .res_block      (res_block),
            .obuf_load      (obuf_load),
            .obuf_pop       (obuf_pop),
            .unit_image     (image),
            .unit_image_par (image_par),
            .unit_late      (unit_late[LATE_BASE+slice*SLICE_CHUNK_W+:SLICE_CHUNK_W]),
            .unit_late_par  (unit_late_par[LATE_PAR_BASE+slice*COLS+:COLS]),
            .raw_data       (data)
        );
      end
    end
  endgenerate

endmodule
