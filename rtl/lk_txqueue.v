// Transmit lane queue

module lk_txqueue #(
    parameter MODULES = 1
) (
    clk,
    rst,
    fmt_68b,
    stack_open,
    drain,
    flush,
    pause,
    s_valid,
    s_ready,
    s_data,
    s_lane_valid,
    pop_onehot,
    head_data,
    head_count,
    head_count_onehot,
    head_enable,
    head_held,
    empty
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam LANE_W = `LK_LANE_W;
  localparam SLOTS = 2 * LANES;
  localparam PTR_W = $clog2(SLOTS);
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam ONEHOT_W = LANES + 1;
  localparam SLICES = `LK_TXARB_SLICES;
  localparam SLICE_W = `LK_LANE_W / `LK_TXARB_SLICES;

  input wire clk;
  input wire rst;
  input wire fmt_68b;
  input wire stack_open;
  input wire drain;
  input wire flush;
  input wire pause;
  input wire s_valid;
  output wire s_ready;
  input wire [DATA_W-1:0] s_data;
  input wire [LANES-1:0] s_lane_valid;
  input wire [ONEHOT_W-1:0] pop_onehot;
  output wire [DATA_W-1:0] head_data;
  output wire [LANE_COUNT_W-1:0] head_count;
  output wire [ONEHOT_W-1:0] head_count_onehot;
  output wire head_enable;
  output wire [ONEHOT_W-1:0] head_held;
  output wire empty;

  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;

  // Keep pointers, occupancy and ready
  lk_txqueue_ctl #(
      .MODULES(MODULES)
  ) u_ctl (
      .clk              (clk),
      .rst              (rst),
      .fmt_68b          (fmt_68b),
      .stack_open       (stack_open),
      .drain            (drain),
      .flush            (flush),
      .pause            (pause),
      .s_valid          (s_valid),
      .s_ready          (s_ready),
      .s_lane_valid     (s_lane_valid),
      .pop_onehot       (pop_onehot),
      .wr_ptr           (wr_ptr),
      .rd_ptr           (rd_ptr),
      .head_count       (head_count),
      .head_count_onehot(head_count_onehot),
      .head_enable      (head_enable),
      .head_held        (head_held),
      .empty            (empty)
  );

  // Hold the lanes slice by slice
  // Slice k holds bits k * SLICE_W to k * SLICE_W + SLICE_W - 1 of every lane.
  genvar slice;
  genvar lane;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [LANES*SLICE_W-1:0] slice_in;
      wire [LANES*SLICE_W-1:0] slice_head;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign slice_in[lane*SLICE_W+:SLICE_W] = s_data[lane*LANE_W+slice*SLICE_W+:SLICE_W];
        assign head_data[lane*LANE_W+slice*SLICE_W+:SLICE_W] = slice_head[lane*SLICE_W+:SLICE_W];
      end

      lk_txqueue_slice #(
          .MODULES(MODULES)
      ) u_slice (
          .clk         (clk),
          .fmt_68b     (fmt_68b),
          .s_valid     (s_valid),
          .s_ready     (s_ready),
          .s_lane_valid(s_lane_valid),
          .s_data      (slice_in),
          .wr_ptr      (wr_ptr),
          .rd_ptr      (rd_ptr),
          .empty       (empty),
          .head_data   (slice_head)
      );
    end
  endgenerate

endmodule
