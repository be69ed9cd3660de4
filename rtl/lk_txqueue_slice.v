// Transmit lane queue data slice

module lk_txqueue_slice #(
    parameter MODULES = 1
) (
    clk,
    fmt_68b,
    s_valid,
    s_ready,
    s_lane_valid,
    s_data,
    wr_ptr,
    rd_ptr,
    empty,
    head_data
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam SLOTS = 2 * LANES;
  localparam PTR_W = $clog2(SLOTS);
  localparam LANE_SEL_W = $clog2(LANES);
  localparam SLICE_W = `LK_LANE_W / `LK_TXARB_SLICES;
  localparam SLICE_BITS = $clog2(SLICE_W);
  localparam DATA_W = LANES * SLICE_W;
  localparam [PTR_W:0] LANE_LIMIT = LANES[PTR_W:0];

  input wire clk;
  input wire fmt_68b;
  input wire s_valid;
  input wire s_ready;
  input wire [LANES-1:0] s_lane_valid;
  input wire [DATA_W-1:0] s_data;
  input wire [PTR_W-1:0] wr_ptr;
  input wire [PTR_W-1:0] rd_ptr;
  input wire empty;
  output wire [DATA_W-1:0] head_data;

  reg [LANES-1:0] lane_taken;
  reg flit_taken;
  reg group_taken;
  integer lane_index;
  integer port_lane;

  wire [SLOTS*SLICE_W-1:0] slot_data;
  wire [DATA_W-1:0] queue_head;

  // Mark the lanes of the offered beat
  // Lane i is written when the beat has more than i lanes. In 68B format that is any valid lane
  // from lane i on. In the 256-byte formats the first flit always goes, and a later lane goes
  // with the first lane of its own flit or of any later flit.
  always @* begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      flit_taken  = lane_index < `LK_LANES;
      group_taken = 1'b0;
      for (port_lane = 0; port_lane < LANES; port_lane = port_lane + 1) begin
        if (port_lane >= lane_index) begin
          group_taken = group_taken || s_lane_valid[port_lane];
        end
        if ((port_lane % `LK_LANES == 0) && (port_lane + `LK_LANES > lane_index)) begin
          flit_taken = flit_taken || s_lane_valid[port_lane];
        end
      end
      lane_taken[lane_index] = fmt_68b ? group_taken : flit_taken;
    end
  end

  // Write the beat's lanes from the write pointer on
  // Each slot decodes its lane from the registered write pointer, so the port's valid is the
  // last gate in front of the slot's own enable.
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [PTR_W-1:0] SLOT_INDEX = slot;
      wire [PTR_W-1:0] slot_lane;
      wire [LANE_SEL_W-1:0] lane_sel;
      wire lane_hit;
      wire write_enable;
      reg [SLICE_W-1:0] lane_reg;

      assign slot_lane = SLOT_INDEX - wr_ptr;
      assign lane_sel = slot_lane[LANE_SEL_W-1:0];
      assign lane_hit = ({1'b0, slot_lane} < LANE_LIMIT) && lane_taken[lane_sel];
      assign write_enable = s_valid && s_ready && lane_hit;

      always @(posedge clk) begin
        if (write_enable) begin
          lane_reg <= s_data[{lane_sel, {SLICE_BITS{1'b0}}}+:SLICE_W];
        end
      end

      assign slot_data[slot*SLICE_W+:SLICE_W] = lane_reg;
    end
  endgenerate

  // Read a beat of lanes from the read pointer on
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_head
      localparam [PTR_W-1:0] LANE_OFFSET = lane;
      wire [PTR_W-1:0] slot_index;

      assign slot_index = rd_ptr + LANE_OFFSET;
      assign queue_head[lane*SLICE_W+:SLICE_W] = slot_data[{
        slot_index, {SLICE_BITS{1'b0}}
      }+:SLICE_W];
    end
  endgenerate

  // Offer the port beat itself while the queue is empty
  assign head_data = empty ? s_data : queue_head;

endmodule
