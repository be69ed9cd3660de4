// Transmit retry

module lk_txretry #(
    parameter MODULES = 1
) (
    clk,
    rst,
    t1_valid,
    t1_data,
    t1_kind,
    t1_stack,
    t1_unit_stack,
    hold,
    cfg_fmt,
    cfg_retry,
    raw_active,
    tx_may_send,
    raw_reset_seen,
    credit_ok,
    fill_ok,
    trail_near,
    rx_ack_valid,
    rx_ack_num,
    rx_ack_nak,
    replay_threshold,
    t2_valid,
    t2_data,
    t2_kind,
    t2_stack,
    t2_unit,
    t2_seq,
    t2_explicit,
    t2_crc_part,
    win_used,
    replay_busy,
    replay_tail,
    charge_valid,
    charge_chunks,
    stack_unacked,
    retrain_req,
    ev_replay,
    ce_replay_timeout,
    ce_replay_roll,
    ue_ack_window
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam KIND_BITS = LANES * `LK_KIND_W;
  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam MODULE_PART_W = `LK_CHUNKS * 32;
  localparam PART_W = MODULE_PART_W * MODULES;
  localparam SEQ_W = `LK_SEQ_W;
  localparam WIN_W = `LK_WIN_W;
  localparam AW = `LK_RAM_AW;
  localparam TIMER_W = `LK_TIMER_W;
  localparam CHARGE_W = (MODULES > 1) ? 6 : 5;

  input wire clk;
  input wire rst;
  input wire t1_valid;
  input wire [DATA_W-1:0] t1_data;
  input wire [KIND_BITS-1:0] t1_kind;
  input wire [LANES-1:0] t1_stack;
  input wire [1:0] t1_unit_stack;
  input wire hold;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire cfg_retry;
  input wire raw_active;
  input wire tx_may_send;
  input wire raw_reset_seen;
  input wire credit_ok;
  input wire fill_ok;
  input wire trail_near;
  input wire rx_ack_valid;
  input wire [SEQ_W-1:0] rx_ack_num;
  input wire rx_ack_nak;
  input wire [TIMER_W-1:0] replay_threshold;
  output wire t2_valid;
  output wire [DATA_W-1:0] t2_data;
  output wire [KIND_BITS-1:0] t2_kind;
  output wire [LANES-1:0] t2_stack;
  output wire t2_unit;
  output wire [SEQ_W-1:0] t2_seq;
  output wire t2_explicit;
  output wire [PART_W-1:0] t2_crc_part;
  output wire [WIN_W-1:0] win_used;
  output wire replay_busy;
  output wire replay_tail;
  output wire charge_valid;
  output wire [CHARGE_W-1:0] charge_chunks;
  output wire [1:0] stack_unacked;
  output wire retrain_req;
  output wire ev_replay;
  output wire ce_replay_timeout;
  output wire ce_replay_roll;
  output wire ue_ack_window;

  // Control to the slices
  wire [`LK_FMT_W-1:0] fmt;
  wire unit_phase;
  wire load_t2;
  wire emit_nop;
  wire retry_on_load;
  wire [AW-1:0] next_seq_load;
  wire [AW-1:0] una_load;
  wire [AW-1:0] rp_ptr_load;
  wire ram_room;
  wire read_on;
  wire seq_unit_ready;
  wire seq_skip_ready;
  wire seq_trail_ready;

  lk_txretry_ctl #(
      .MODULES(MODULES)
  ) u_ctl (
      .clk              (clk),
      .rst              (rst),
      .t1_valid         (t1_valid),
      .t1_kind          (t1_kind),
      .t1_stack         (t1_stack),
      .t1_unit_stack    (t1_unit_stack),
      .hold             (hold),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .raw_active       (raw_active),
      .tx_may_send      (tx_may_send),
      .raw_reset_seen   (raw_reset_seen),
      .credit_ok        (credit_ok),
      .fill_ok          (fill_ok),
      .trail_near       (trail_near),
      .rx_ack_valid     (rx_ack_valid),
      .rx_ack_num       (rx_ack_num),
      .rx_ack_nak       (rx_ack_nak),
      .replay_threshold (replay_threshold),
      .t2_valid         (t2_valid),
      .t2_kind          (t2_kind),
      .t2_stack         (t2_stack),
      .t2_unit          (t2_unit),
      .t2_seq           (t2_seq),
      .t2_explicit      (t2_explicit),
      .win_used         (win_used),
      .replay_busy      (replay_busy),
      .replay_tail      (replay_tail),
      .charge_valid     (charge_valid),
      .charge_chunks    (charge_chunks),
      .stack_unacked    (stack_unacked),
      .retrain_req      (retrain_req),
      .ev_replay        (ev_replay),
      .ce_replay_timeout(ce_replay_timeout),
      .ce_replay_roll   (ce_replay_roll),
      .ue_ack_window    (ue_ack_window),
      .fmt              (fmt),
      .unit_phase       (unit_phase),
      .load_t2          (load_t2),
      .emit_nop         (emit_nop),
      .retry_on_load    (retry_on_load),
      .next_seq_load    (next_seq_load),
      .una_load         (una_load),
      .rp_ptr_load      (rp_ptr_load),
      .ram_room         (ram_room),
      .read_on          (read_on),
      .seq_unit_ready   (seq_unit_ready),
      .seq_skip_ready   (seq_skip_ready),
      .seq_trail_ready  (seq_trail_ready)
  );

  // Place one data slice for each module
  genvar module_index;

  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      lk_txretry_slice u_slice (
          .clk            (clk),
          .t1_valid       (t1_valid),
          .hold           (hold),
          .fmt            (fmt),
          .unit_phase     (unit_phase),
          .load_t2        (load_t2),
          .emit_nop       (emit_nop),
          .retry_on_load  (retry_on_load),
          .next_seq_load  (next_seq_load),
          .una_load       (una_load),
          .rp_ptr_load    (rp_ptr_load),
          .ram_room       (ram_room),
          .read_on        (read_on),
          .seq_unit_ready (seq_unit_ready),
          .seq_skip_ready (seq_skip_ready),
          .seq_trail_ready(seq_trail_ready),
          .t1_data        (t1_data[module_index*`LK_DATA_W+:`LK_DATA_W]),
          .t2_data        (t2_data[module_index*`LK_DATA_W+:`LK_DATA_W]),
          .t2_crc_part    (t2_crc_part[module_index*MODULE_PART_W+:MODULE_PART_W])
      );
    end
  endgenerate

endmodule
