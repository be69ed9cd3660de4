// Receive stack demultiplexer

module lk_rxdemux #(
    parameter MODULES = 1
) (
    clk,
    rst,
    raw_active,
    cfg_mux,
    cfg_local_limit,
    cfg_stack_en,
    r3_valid,
    r3_data,
    r3_lane_deliver,
    r3_lane_stack,
    r3_slot_present,
    r3_slot_valid,
    r3_slot_kind,
    r3_slot_stack,
    m_flit0_valid,
    m_flit0_data,
    m_flit0_lane_valid,
    m_flit1_valid,
    m_flit1_data,
    m_flit1_lane_valid,
    ue_slot_rule
);

  `include "lk_defs.vh"

  localparam STACKS = 2;
  localparam LANES = MODULES * `LK_LANES;
  localparam DATA_W = MODULES * `LK_DATA_W;
  localparam KIND_VEC_W = LANES * `LK_KIND_W;

  input wire clk;
  input wire rst;
  input wire raw_active;
  input wire [`LK_MUX_W-1:0] cfg_mux;
  input wire [STACKS-1:0] cfg_local_limit;
  input wire [STACKS-1:0] cfg_stack_en;
  input wire r3_valid;
  input wire [DATA_W-1:0] r3_data;
  input wire [LANES-1:0] r3_lane_deliver;
  input wire [LANES-1:0] r3_lane_stack;
  input wire [LANES-1:0] r3_slot_present;
  input wire [LANES-1:0] r3_slot_valid;
  input wire [KIND_VEC_W-1:0] r3_slot_kind;
  input wire [LANES-1:0] r3_slot_stack;
  output wire m_flit0_valid;
  output wire [DATA_W-1:0] m_flit0_data;
  output wire [LANES-1:0] m_flit0_lane_valid;
  output wire m_flit1_valid;
  output wire [DATA_W-1:0] m_flit1_data;
  output wire [LANES-1:0] m_flit1_lane_valid;
  output wire ue_slot_rule;

  reg [DATA_W-1:0] data_reg;
  reg [LANES-1:0] lane0_reg;
  reg [LANES-1:0] lane1_reg;
  reg valid0_reg;
  reg valid1_reg;
  reg ue_slot_rule_reg;
  reg last_payload_reg;
  reg last_stack_reg;
  reg last_payload_next;
  reg last_stack_next;
  reg violation;
  reg [STACKS-1:0] limited;
  integer lane;

  wire [LANES-1:0] deliver;
  wire [LANES-1:0] lane0_next;
  wire [LANES-1:0] lane1_next;
  wire [LANES-1:0] slot_present;
  wire [LANES-1:0] slot_payload;

  // Steer lanes to their stack, keeping lane positions
  assign deliver = r3_valid ? r3_lane_deliver : {LANES{1'b0}};
  assign lane0_next = deliver & ~r3_lane_stack & {LANES{cfg_stack_en[0]}};
  assign lane1_next = deliver & r3_lane_stack & {LANES{cfg_stack_en[1]}};

  always @(posedge clk) begin
    if (rst) begin
      valid0_reg <= 1'b0;
      valid1_reg <= 1'b0;
      lane0_reg  <= {LANES{1'b0}};
      lane1_reg  <= {LANES{1'b0}};
    end else begin
      valid0_reg <= |lane0_next;
      valid1_reg <= |lane1_next;
      lane0_reg  <= lane0_next;
      lane1_reg  <= lane1_next;
    end
  end

  always @(posedge clk) begin
    if (|deliver) begin
      data_reg <= r3_data;
    end
  end

  // Pick the stacks that must not take adjacent slots
  always @* begin
    case (cfg_mux)
      `LK_MUX_STATIC: limited = {STACKS{1'b1}};
      `LK_MUX_DYNAMIC: limited = cfg_local_limit;
      default: limited = {STACKS{1'b0}};
    endcase
  end

  // Mark slot positions. A position without a good slot breaks adjacency.
  assign slot_present = r3_valid ? r3_slot_present : {LANES{1'b0}};

  genvar slot;
  generate
    for (slot = 0; slot < LANES; slot = slot + 1) begin : g_slot
      assign slot_payload[slot] = r3_slot_valid[slot] &&
          (r3_slot_kind[slot*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD);
    end
  endgenerate

  // Walk the slots in lane order, which is the slot order of the link
  always @* begin
    last_payload_next = last_payload_reg;
    last_stack_next = last_stack_reg;
    violation = 1'b0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      if (slot_present[lane]) begin
        if (slot_payload[lane] && last_payload_next && (last_stack_next == r3_slot_stack[lane]) &&
            limited[r3_slot_stack[lane]]) begin
          violation = 1'b1;
        end
        last_payload_next = slot_payload[lane];
        last_stack_next   = r3_slot_stack[lane];
      end
    end
  end

  // Forget the last slot when the raw interface leaves Active
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      last_payload_reg <= 1'b0;
      last_stack_reg   <= 1'b0;
    end else begin
      last_payload_reg <= last_payload_next;
      last_stack_reg   <= last_stack_next;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      ue_slot_rule_reg <= 1'b0;
    end else begin
      ue_slot_rule_reg <= violation;
    end
  end

  // Keep valid low in the first reset cycle, before the register clears
  assign m_flit0_valid = valid0_reg && !rst;
  assign m_flit0_data = data_reg;
  assign m_flit0_lane_valid = lane0_reg;
  assign m_flit1_valid = valid1_reg && !rst;
  assign m_flit1_data = data_reg;
  assign m_flit1_lane_valid = lane1_reg;
  assign ue_slot_rule = ue_slot_rule_reg;

endmodule
