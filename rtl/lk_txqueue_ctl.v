// Transmit lane queue control

module lk_txqueue_ctl #(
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
    s_lane_valid,
    pop_onehot,
    wr_ptr,
    rd_ptr,
    head_count,
    head_count_onehot,
    head_enable,
    head_held,
    empty
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam SLOTS = 2 * LANES;
  localparam PTR_W = $clog2(SLOTS);
  localparam COUNT_W = PTR_W + 1;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam READY_LIMIT_COUNT = SLOTS - LANES;
  localparam [COUNT_W-1:0] READY_LIMIT = READY_LIMIT_COUNT[COUNT_W-1:0];
  localparam [COUNT_W-1:0] BEAT_COUNT = LANES[COUNT_W-1:0];
  localparam [LANE_COUNT_W-1:0] BEAT_LANES = LANES[LANE_COUNT_W-1:0];
  localparam [LANE_COUNT_W-1:0] FLIT_LANES = `LK_LANES;
  localparam ONEHOT_W = LANES + 1;
  localparam [ONEHOT_W-1:0] ONEHOT_NONE = 1;

  input wire clk;
  input wire rst;
  input wire fmt_68b;
  input wire stack_open;
  input wire drain;
  input wire flush;
  input wire pause;
  input wire s_valid;
  output wire s_ready;
  input wire [LANES-1:0] s_lane_valid;
  input wire [ONEHOT_W-1:0] pop_onehot;
  output wire [PTR_W-1:0] wr_ptr;
  output wire [PTR_W-1:0] rd_ptr;
  output wire [LANE_COUNT_W-1:0] head_count;
  output wire [ONEHOT_W-1:0] head_count_onehot;
  output wire head_enable;
  output wire [ONEHOT_W-1:0] head_held;
  output wire empty;

  reg [COUNT_W-1:0] count_reg;
  reg [COUNT_W-1:0] count_next;
  reg [PTR_W-1:0] rd_ptr_reg;
  reg [PTR_W-1:0] rd_ptr_next;
  reg [PTR_W-1:0] wr_ptr_reg;
  reg [PTR_W-1:0] wr_ptr_next;
  reg ready_reg;
  reg open_reg;
  reg ready_next;
  reg [LANE_COUNT_W-1:0] beat_lanes;
  reg [LANE_COUNT_W-1:0] flit_lanes;
  reg [LANE_COUNT_W-1:0] group_lanes;
  reg [ONEHOT_W-1:0] flit_onehot;
  reg [ONEHOT_W-1:0] group_onehot;

  wire accept;
  wire send_open;
  wire [LANE_COUNT_W-1:0] push_count;
  wire queue_empty;
  wire [LANE_COUNT_W-1:0] queued_head;
  wire [ONEHOT_W-1:0] port_onehot;
  wire [ONEHOT_W-1:0] queued_onehot;
  wire port_take;
  wire [ONEHOT_W-1:0] push_onehot;
  wire [ONEHOT_W*ONEHOT_W*COUNT_W-1:0] count_grid;
  wire [ONEHOT_W*ONEHOT_W-1:0] room_grid;
  wire [ONEHOT_W*PTR_W-1:0] wr_ptr_pushed;
  wire [ONEHOT_W*PTR_W-1:0] ptr_popped;
  reg [COUNT_W-1:0] count_pushed;
  reg room_pushed;
  reg [COUNT_W-1:0] count_selected;
  reg room_selected;
  reg [PTR_W-1:0] ptr_selected;
  reg [PTR_W-1:0] wr_ptr_selected;
  integer pop_index;
  integer push_index;
  integer port_lane;

  assign accept = s_valid && s_ready;

  // Count the lanes of the offered beat
  // In the 256-byte formats the first flit is always there, and every further flit is marked by
  // the valid of its first lane. In 68B format the lanes are packed from lane 0.
  always @* begin
    flit_lanes = FLIT_LANES;
    for (port_lane = `LK_LANES; port_lane < LANES; port_lane = port_lane + `LK_LANES) begin
      if (s_lane_valid[port_lane]) begin
        flit_lanes = port_lane[LANE_COUNT_W-1:0] + FLIT_LANES;
      end
    end
    group_lanes = {LANE_COUNT_W{1'b0}};
    for (port_lane = 0; port_lane < LANES; port_lane = port_lane + 1) begin
      if (s_lane_valid[port_lane]) begin
        group_lanes = port_lane[LANE_COUNT_W-1:0] + 1'b1;
      end
    end
    beat_lanes = fmt_68b ? group_lanes : flit_lanes;
  end

  assign push_count = accept ? beat_lanes : {LANE_COUNT_W{1'b0}};

  // Offer the port beat itself while the queue is empty
  // A stack that closed its port for a power request still sends the lanes it queued.
  assign send_open = stack_open || drain;
  assign queue_empty = (count_reg == {COUNT_W{1'b0}});
  assign queued_head = (count_reg >= BEAT_COUNT) ? BEAT_LANES : count_reg[LANE_COUNT_W-1:0];
  assign head_count = (!send_open || flush) ? {LANE_COUNT_W{1'b0}} :
      queue_empty ? push_count : queued_head;

  // Give the arbiter the head count one-hot
  // Only the empty-queue case depends on the port's valid and lane valids, so the beat's count
  // is decoded straight into a one-hot and merged last, in front of the placement table. The
  // one-hot follows the open flag of the last cycle and ignores a flush, which keeps both late
  // inputs out of the placement. The arbiter issues no payload in a cycle that flushes a queue
  // or closes a stack, where the one-hot can differ from head_count. The data slices of the
  // arbiter build their own copies from head_enable and head_held, so the decode is written
  // without a priority chain.
  always @* begin
    group_onehot = {ONEHOT_W{1'b0}};
    flit_onehot = {ONEHOT_W{1'b0}};
    group_onehot[0] = !(|s_lane_valid);
    for (port_lane = 1; port_lane <= LANES; port_lane = port_lane + 1) begin
      group_onehot[port_lane] = s_lane_valid[port_lane-1];
      for (pop_index = port_lane; pop_index < LANES; pop_index = pop_index + 1) begin
        group_onehot[port_lane] = group_onehot[port_lane] && !s_lane_valid[pop_index];
      end
    end
    for (port_lane = `LK_LANES; port_lane <= LANES; port_lane = port_lane + `LK_LANES) begin
      flit_onehot[port_lane] = (port_lane == `LK_LANES) || s_lane_valid[port_lane-`LK_LANES];
      for (pop_index = port_lane; pop_index < LANES; pop_index = pop_index + `LK_LANES) begin
        flit_onehot[port_lane] = flit_onehot[port_lane] && !s_lane_valid[pop_index];
      end
    end
  end

  assign port_onehot = fmt_68b ? group_onehot : flit_onehot;
  assign queued_onehot = queue_empty ? ONEHOT_NONE : (ONEHOT_NONE << queued_head);
  assign head_enable = queue_empty && ready_reg && !rst;
  assign head_held = (open_reg && !queue_empty) ? queued_onehot : ONEHOT_NONE;
  assign port_take = s_valid && head_enable;
  assign head_count_onehot = port_take ? port_onehot : head_held;

  // Work out occupancy, room and pointers for every push and pop count
  // Both counts arrive late in the cycle as one-hots: the push count from the port's lane valids,
  // the pop count from the arbiter's issue decision. Every result is therefore worked out ahead
  // from the registers and only picked by the two one-hots, first the push, then the pop. A
  // flush clears the occupancy ahead of the pick, because the arbiter pops nothing in a cycle
  // that flushes.
  assign push_onehot = accept ? port_onehot : ONEHOT_NONE;

  genvar pushes;
  genvar pops;
  generate
    for (pushes = 0; pushes <= LANES; pushes = pushes + 1) begin : g_pushes
      localparam [COUNT_W-1:0] PUSHES = pushes;
      localparam [PTR_W-1:0] PUSH_STEP = pushes;
      wire [COUNT_W-1:0] pushed;

      assign pushed = count_reg + PUSHES;
      assign wr_ptr_pushed[pushes*PTR_W+:PTR_W] =
          (wr_ptr_reg + PUSH_STEP) & {PTR_W{push_onehot[pushes]}};

      for (pops = 0; pops <= LANES; pops = pops + 1) begin : g_grid
        localparam [COUNT_W-1:0] POPS = pops;
        localparam GRID = pushes * ONEHOT_W + pops;

        assign count_grid[GRID*COUNT_W+:COUNT_W] = pushed - POPS;
        assign room_grid[GRID] = pushed <= (READY_LIMIT + POPS);
      end
    end

    for (pops = 0; pops <= LANES; pops = pops + 1) begin : g_pops
      localparam [PTR_W-1:0] POP_STEP = pops;
      assign ptr_popped[pops*PTR_W+:PTR_W] =
          (rd_ptr_reg + POP_STEP) & {PTR_W{pop_onehot[pops] && !flush}};
    end
  endgenerate

  // Pick the results of the push count, then of the pop count
  always @* begin
    count_selected = {COUNT_W{1'b0}};
    room_selected = 1'b0;
    ptr_selected = {PTR_W{1'b0}};
    wr_ptr_selected = {PTR_W{1'b0}};
    for (pop_index = 0; pop_index <= LANES; pop_index = pop_index + 1) begin
      count_pushed = {COUNT_W{1'b0}};
      room_pushed  = 1'b0;
      for (push_index = 0; push_index <= LANES; push_index = push_index + 1) begin
        count_pushed = count_pushed | ({COUNT_W{push_onehot[push_index]}} &
            count_grid[(push_index*ONEHOT_W+pop_index)*COUNT_W+:COUNT_W]);
        room_pushed = room_pushed ||
            (push_onehot[push_index] && room_grid[push_index*ONEHOT_W+pop_index]);
      end
      count_selected = count_selected | ({COUNT_W{pop_onehot[pop_index] && !flush}} & count_pushed);
      room_selected = room_selected || (pop_onehot[pop_index] && room_pushed);
      ptr_selected = ptr_selected | ptr_popped[pop_index*PTR_W+:PTR_W];
    end
    for (push_index = 0; push_index <= LANES; push_index = push_index + 1) begin
      wr_ptr_selected = wr_ptr_selected | wr_ptr_pushed[push_index*PTR_W+:PTR_W];
    end
  end

  // Update pointers and occupancy
  always @* begin
    count_next  = count_selected;
    rd_ptr_next = ptr_selected;
    wr_ptr_next = flush ? {PTR_W{1'b0}} : wr_ptr_selected;
    ready_next  = stack_open && !pause && (flush || room_selected);
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg  <= {COUNT_W{1'b0}};
      rd_ptr_reg <= {PTR_W{1'b0}};
      wr_ptr_reg <= {PTR_W{1'b0}};
      ready_reg  <= 1'b0;
      open_reg   <= 1'b0;
    end else begin
      count_reg  <= count_next;
      rd_ptr_reg <= rd_ptr_next;
      wr_ptr_reg <= wr_ptr_next;
      ready_reg  <= ready_next;
      open_reg   <= send_open;
    end
  end

  // Drop ready in the same cycle as the stack leaves Active
  // The open flag is a flop in the state machine, so ready still comes from
  // registers only.
  assign s_ready = ready_reg && stack_open && !rst;
  assign empty   = queue_empty;
  assign wr_ptr  = wr_ptr_reg;
  assign rd_ptr  = rd_ptr_reg;

endmodule
