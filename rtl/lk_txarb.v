// Transmit arbiter

module lk_txarb #(
    parameter MODULES = 1
) (
    clk,
    rst,
    s_flit0_valid,
    s_flit0_ready,
    s_flit0_data,
    s_flit0_lane_valid,
    s_flit1_valid,
    s_flit1_ready,
    s_flit1_data,
    s_flit1_lane_valid,
    cfg_fmt,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    cfg_retimer,
    cfg_credits,
    cfg_valid,
    par_tx_en,
    par_tx_n,
    tx_may_send,
    stack_tx_open,
    stack_tx_drain,
    stack_flush,
    raw_active,
    hold,
    win_used,
    replay_busy,
    replay_tail,
    trail_near,
    ack_req,
    tx_ack_done,
    gb_need_fill,
    t2_valid,
    t3_valid,
    charge_valid,
    charge_chunks,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    t1_valid,
    t1_data,
    t1_kind,
    t1_stack,
    t1_unit_stack,
    credit_ok,
    fill_ok,
    stack_queue_empty
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam LANE_W = `LK_LANE_W;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam KIND_BITS = LANES * `LK_KIND_W;
  localparam CHARGE_W = 4 + MODULES;
  localparam COUNTS = LANES + 1;
  localparam SLICES = `LK_TXARB_SLICES;
  localparam SLICE_W = `LK_LANE_W / `LK_TXARB_SLICES;
  localparam SELECT_W = LANES * (LANES + 1) / 2;
  localparam TABLE_W = COUNTS * COUNTS * 2 * SELECT_W;

  input wire clk;
  input wire rst;
  input wire s_flit0_valid;
  output wire s_flit0_ready;
  input wire [DATA_W-1:0] s_flit0_data;
  input wire [LANES-1:0] s_flit0_lane_valid;
  input wire s_flit1_valid;
  output wire s_flit1_ready;
  input wire [DATA_W-1:0] s_flit1_data;
  input wire [LANES-1:0] s_flit1_lane_valid;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire [`LK_MUX_W-1:0] cfg_mux;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_partner_limit;
  input wire cfg_retimer;
  input wire [`LK_CREDIT_W-1:0] cfg_credits;
  input wire cfg_valid;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire tx_may_send;
  input wire [1:0] stack_tx_open;
  input wire [1:0] stack_tx_drain;
  input wire [1:0] stack_flush;
  input wire raw_active;
  input wire hold;
  input wire [`LK_WIN_W-1:0] win_used;
  input wire replay_busy;
  input wire replay_tail;
  output wire trail_near;
  input wire ack_req;
  input wire tx_ack_done;
  input wire gb_need_fill;
  input wire t2_valid;
  input wire t3_valid;
  input wire charge_valid;
  input wire [CHARGE_W-1:0] charge_chunks;
  input wire [MODULES-1:0] rx_credit_valid;
  input wire [3*MODULES-1:0] rx_credit_low;
  input wire [MODULES-1:0] rx_credit_full_valid;
  input wire [`LK_NOP_CREDIT_W*MODULES-1:0] rx_credit_full;
  output wire t1_valid;
  output wire [DATA_W-1:0] t1_data;
  output wire [KIND_BITS-1:0] t1_kind;
  output wire [LANES-1:0] t1_stack;
  output wire [1:0] t1_unit_stack;
  output wire credit_ok;
  output wire fill_ok;
  output wire [1:0] stack_queue_empty;

  wire fmt_68b;
  wire port_pause;
  wire [DATA_W-1:0] head_data0;
  wire [DATA_W-1:0] head_data1;
  wire [LANE_COUNT_W-1:0] head_count0;
  wire [LANE_COUNT_W-1:0] head_count1;
  wire [COUNTS-1:0] head_onehot0;
  wire [COUNTS-1:0] head_onehot1;
  wire head_enable0;
  wire head_enable1;
  wire [COUNTS-1:0] head_held0;
  wire [COUNTS-1:0] head_held1;
  wire [COUNTS-1:0] pop_onehot0;
  wire [COUNTS-1:0] pop_onehot1;
  wire [1:0] queue_empty;
  wire [TABLE_W-1:0] select_table;
  wire payload_gate;
  wire word_to_t2;
  wire t1_valid_next;
  wire word_aligned;

  // Queue each stack's lanes
  lk_txqueue #(
      .MODULES(MODULES)
  ) u_queue0 (
      .clk              (clk),
      .rst              (rst),
      .fmt_68b          (fmt_68b),
      .stack_open       (stack_tx_open[0]),
      .drain            (stack_tx_drain[0]),
      .flush            (stack_flush[0]),
      .pause            (port_pause),
      .s_valid          (s_flit0_valid),
      .s_ready          (s_flit0_ready),
      .s_data           (s_flit0_data),
      .s_lane_valid     (s_flit0_lane_valid),
      .pop_onehot       (pop_onehot0),
      .head_data        (head_data0),
      .head_count       (head_count0),
      .head_count_onehot(head_onehot0),
      .head_enable      (head_enable0),
      .head_held        (head_held0),
      .empty            (queue_empty[0])
  );

  lk_txqueue #(
      .MODULES(MODULES)
  ) u_queue1 (
      .clk              (clk),
      .rst              (rst),
      .fmt_68b          (fmt_68b),
      .stack_open       (stack_tx_open[1]),
      .drain            (stack_tx_drain[1]),
      .flush            (stack_flush[1]),
      .pause            (port_pause),
      .s_valid          (s_flit1_valid),
      .s_ready          (s_flit1_ready),
      .s_data           (s_flit1_data),
      .s_lane_valid     (s_flit1_lane_valid),
      .pop_onehot       (pop_onehot1),
      .head_data        (head_data1),
      .head_count       (head_count1),
      .head_count_onehot(head_onehot1),
      .head_enable      (head_enable1),
      .head_held        (head_held1),
      .empty            (queue_empty[1])
  );

  // Decide what T1 issues
  lk_txarb_ctl #(
      .MODULES(MODULES)
  ) u_ctl (
      .clk              (clk),
      .rst              (rst),
      .cfg_fmt          (cfg_fmt),
      .cfg_mux          (cfg_mux),
      .cfg_stack_en     (cfg_stack_en),
      .cfg_partner_limit(cfg_partner_limit),
      .par_tx_en        (par_tx_en),
      .par_tx_n         (par_tx_n),
      .tx_may_send      (tx_may_send),
      .stack_tx_open    (stack_tx_open),
      .stack_tx_drain   (stack_tx_drain),
      .stack_flush      (stack_flush),
      .raw_active       (raw_active),
      .hold             (hold),
      .win_used         (win_used),
      .replay_busy      (replay_busy),
      .replay_tail      (replay_tail),
      .trail_near       (trail_near),
      .ack_req          (ack_req),
      .tx_ack_done      (tx_ack_done),
      .gb_need_fill     (gb_need_fill),
      .t2_valid         (t2_valid),
      .t3_valid         (t3_valid),
      .charge_valid     (charge_valid),
      .head_count0      (head_count0),
      .head_count1      (head_count1),
      .head_onehot0     (head_onehot0),
      .head_onehot1     (head_onehot1),
      .queue_empty      (queue_empty),
      .credit_ok        (credit_ok),
      .fill_ok          (fill_ok),
      .fmt_68b          (fmt_68b),
      .port_pause       (port_pause),
      .pop_onehot0      (pop_onehot0),
      .pop_onehot1      (pop_onehot1),
      .select_table     (select_table),
      .payload_gate     (payload_gate),
      .word_to_t2       (word_to_t2),
      .t1_valid_next    (t1_valid_next),
      .word_aligned     (word_aligned),
      .t1_valid         (t1_valid),
      .t1_kind          (t1_kind),
      .t1_stack         (t1_stack),
      .t1_unit_stack    (t1_unit_stack),
      .stack_queue_empty(stack_queue_empty)
  );

  // Steer the T1 data slice by slice
  // Slice k holds bits k * SLICE_W to k * SLICE_W + SLICE_W - 1 of every lane.
  genvar slice;
  genvar lane;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [LANES*SLICE_W-1:0] slice_head0;
      wire [LANES*SLICE_W-1:0] slice_head1;
      wire [LANES*SLICE_W-1:0] slice_data;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign slice_head0[lane*SLICE_W+:SLICE_W] = head_data0[lane*LANE_W+slice*SLICE_W+:SLICE_W];
        assign slice_head1[lane*SLICE_W+:SLICE_W] = head_data1[lane*LANE_W+slice*SLICE_W+:SLICE_W];
        assign t1_data[lane*LANE_W+slice*SLICE_W+:SLICE_W] = slice_data[lane*SLICE_W+:SLICE_W];
      end

      lk_txarb_slice #(
          .MODULES(MODULES)
      ) u_slice (
          .clk         (clk),
          .hold        (hold),
          .payload_gate(payload_gate),
          .fmt_68b     (fmt_68b),
          .s_valid0    (s_flit0_valid),
          .s_valid1    (s_flit1_valid),
          .lane_valid0 (s_flit0_lane_valid),
          .lane_valid1 (s_flit1_lane_valid),
          .head_enable0(head_enable0),
          .head_enable1(head_enable1),
          .head_held0  (head_held0),
          .head_held1  (head_held1),
          .select_table(select_table),
          .head_data0  (slice_head0),
          .head_data1  (slice_head1),
          .t1_data     (slice_data)
      );
    end
  endgenerate

  // Count retimer credits
  lk_txcredit #(
      .MODULES(MODULES)
  ) u_credit (
      .clk                 (clk),
      .rst                 (rst),
      .cfg_valid           (cfg_valid),
      .cfg_retimer         (cfg_retimer),
      .cfg_credits         (cfg_credits),
      .raw_active          (raw_active),
      .fmt_68b             (fmt_68b),
      .word_to_t2          (word_to_t2),
      .t1_valid_next       (t1_valid_next),
      .word_aligned        (word_aligned),
      .charge_valid        (charge_valid),
      .charge_chunks       (charge_chunks),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .credit_ok           (credit_ok),
      .fill_ok             (fill_ok)
  );

endmodule
