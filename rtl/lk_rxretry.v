// Receive retry stage

module lk_rxretry #(
    parameter MODULES = 1
) (
    clk,
    rst,
    r2_valid,
    r2_data,
    r2_hdr,
    r2_crc_ok,
    r2_part,
    cfg_fmt,
    cfg_retry,
    cfg_stack_en,
    stack_rx_open,
    stack_rx_consume,
    raw_reset_seen,
    raw_active,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak,
    tx_nak_sampled,
    r3_valid,
    r3_data,
    r3_lane_deliver,
    r3_lane_stack,
    r3_slot_present,
    r3_slot_valid,
    r3_slot_kind,
    r3_slot_stack,
    ack_num,
    ack_nak,
    ack_req,
    rx_ack_valid,
    rx_ack_num,
    rx_ack_nak,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    ce_seq_gap,
    ce_numkind,
    ue_closed_stack,
    ev_nak_sent
);

  `include "lk_defs.vh"

  localparam STACKS = 2;
  localparam LANES = MODULES * `LK_LANES;
  localparam DATA_W = MODULES * `LK_DATA_W;
  localparam HDR_VEC_W = LANES * `LK_HDR_W;
  localparam KIND_VEC_W = LANES * `LK_KIND_W;
  localparam PART_W = 2;
  localparam CREDIT_LOW_W = 3;
  localparam CREDIT_LOW_VEC_W = MODULES * CREDIT_LOW_W;
  localparam CREDIT_FULL_VEC_W = MODULES * `LK_NOP_CREDIT_W;
  localparam TAIL_LANE = 1;
  localparam ACK_LANE = 3;
  localparam ACK_SPARE_LANE = 1;
  localparam LANE_HDR0_LSB = 0;
  localparam NOP_CREDIT_LANE_LSB = 0;

  // What the tail of an open latency-optimized flit does when it arrives
  localparam ACT_W = 2;
  localparam [ACT_W-1:0] ACT_DROP = 2'd0;
  localparam [ACT_W-1:0] ACT_DELIVER = 2'd1;
  localparam [ACT_W-1:0] ACT_CONSUME = 2'd2;

  localparam [PART_W-1:0] PART_WHOLE = 2'b11;
  localparam [LANES-1:0] LANES_NONE = {LANES{1'b0}};
  localparam [LANES-1:0] LANES_ALL = {LANES{1'b1}};
  localparam [`LK_SEQ_W-1:0] SEQ_ZERO = {`LK_SEQ_W{1'b0}};
  localparam [`LK_SEQ_W-1:0] SEQ_ONE = {{(`LK_SEQ_W - 1) {1'b0}}, 1'b1};
  localparam [`LK_SEQ_W-1:0] SEQ_LAST = {`LK_SEQ_W{1'b1}};
  localparam SEQ_MSB = `LK_SEQ_W - 1;

  input wire clk;
  input wire rst;
  input wire r2_valid;
  input wire [DATA_W-1:0] r2_data;
  // Lanes 1 and 2 of a group repeat the number and ack that lanes 0 and 3 carry
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [HDR_VEC_W-1:0] r2_hdr;
  input wire [LANES-1:0] r2_crc_ok;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PART_W-1:0] r2_part;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire cfg_retry;
  input wire [STACKS-1:0] cfg_stack_en;
  input wire [STACKS-1:0] stack_rx_open;
  input wire [STACKS-1:0] stack_rx_consume;
  input wire raw_reset_seen;
  input wire raw_active;
  input wire tx_ack_done;
  input wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  input wire tx_ack_done_nak;
  input wire tx_nak_sampled;
  output wire r3_valid;
  output wire [DATA_W-1:0] r3_data;
  output wire [LANES-1:0] r3_lane_deliver;
  output wire [LANES-1:0] r3_lane_stack;
  output wire [LANES-1:0] r3_slot_present;
  output wire [LANES-1:0] r3_slot_valid;
  output wire [KIND_VEC_W-1:0] r3_slot_kind;
  output wire [LANES-1:0] r3_slot_stack;
  output wire [`LK_SEQ_W-1:0] ack_num;
  output wire ack_nak;
  output wire ack_req;
  output wire rx_ack_valid;
  output wire [`LK_SEQ_W-1:0] rx_ack_num;
  output wire rx_ack_nak;
  output wire [MODULES-1:0] rx_credit_valid;
  output wire [CREDIT_LOW_VEC_W-1:0] rx_credit_low;
  output wire [MODULES-1:0] rx_credit_full_valid;
  output wire [CREDIT_FULL_VEC_W-1:0] rx_credit_full;
  output wire ce_seq_gap;
  output wire ce_numkind;
  output wire ue_closed_stack;
  output wire ev_nak_sent;

  // Configuration copies
  reg retry_reg;
  reg fmt_68b_reg;
  reg fmt_lat_reg;
  reg raw_stack_reg;

  // Sequence state, kept across a retrain
  reg [`LK_SEQ_W-1:0] expected_reg;
  reg [`LK_SEQ_W-1:0] expected_inc_reg;
  reg [`LK_SEQ_W-1:0] ack_num_reg;
  reg [`LK_SEQ_W-1:0] last_inc_reg;
  reg episode_reg;
  reg marker_valid_reg;
  reg [`LK_SEQ_W-1:0] marker_num_reg;

  // Ack state
  reg [`LK_SEQ_W-1:0] last_done_reg;
  reg ack_dirty_reg;
  reg nak_pending_reg;
  reg nak_sampled_reg;
  reg [`LK_SEQ_W-1:0] nak_num_reg;
  reg nak_started_reg;
  reg nak_send_reg;
  reg ack_force_reg;

  // Open latency-optimized flit, as framed by the deformatter
  reg half_open_reg;
  reg [ACT_W-1:0] open_act_reg;
  reg [MODULES-1:0] open_stack_reg;

  // R3 outputs
  reg r3_valid_reg;
  reg [DATA_W-1:0] r3_data_reg;
  reg [LANES-1:0] r3_lane_deliver_reg;
  reg [LANES-1:0] r3_lane_stack_reg;
  reg [LANES-1:0] r3_slot_present_reg;
  reg [LANES-1:0] r3_slot_valid_reg;
  reg [KIND_VEC_W-1:0] r3_slot_kind_reg;
  reg [LANES-1:0] r3_slot_stack_reg;
  reg rx_ack_valid_reg;
  reg [`LK_SEQ_W-1:0] rx_ack_num_reg;
  reg rx_ack_nak_reg;
  reg [MODULES-1:0] rx_credit_valid_reg;
  reg [CREDIT_LOW_VEC_W-1:0] rx_credit_low_reg;
  reg [MODULES-1:0] rx_credit_full_valid_reg;
  reg [CREDIT_FULL_VEC_W-1:0] rx_credit_full_reg;
  reg ce_seq_gap_reg;
  reg ce_numkind_reg;
  reg ue_closed_stack_reg;
  reg ev_nak_sent_reg;

  reg [LANES-1:0] lane_deliver;
  reg [LANES-1:0] lane_stack_out;
  reg [LANES-1:0] slot_present;
  reg [LANES-1:0] slot_valid;
  reg [KIND_VEC_W-1:0] slot_kind;
  reg [LANES-1:0] slot_stack;
  reg half_open_next;
  integer lane_index;
  integer module_loop;

  wire unit_valid;
  wire retry_unit;
  wire raw_unit;
  wire fmt_68b;
  wire fmt_lat;
  wire raw_stack;

  wire [LANES-1:0] lane_payload;
  wire [LANES-1:0] lane_good;
  wire [LANES-1:0] lane_stack;
  wire [LANES-1:0] lane_open;
  wire [LANES-1:0] lane_refuse;
  wire [LANES*`LK_NOP_CREDIT_W-1:0] lane_credit_full;
  // Type and stack of the number header come from the lane decode
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LK_HDR_W-1:0] head_hdr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Module slots
  wire [MODULES-1:0] module_good;
  wire [MODULES-1:0] module_payload;
  wire [MODULES-1:0] module_stack;
  wire [MODULES-1:0] module_open;
  wire [MODULES-1:0] module_refuse;
  wire [MODULES-1:0] module_tail_ok;
  wire [MODULES-1:0] open_deliver;
  // Only the one-module build reads its ack from the credit header
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MODULES*`LK_HDR_W-1:0] module_credit_hdr;
  wire [MODULES-1:0] module_credit_good;
  /* verilator lint_on UNUSEDSIGNAL */
  wire head_numkind_bad;

  // Type and stack of the ack header come from the lane decode
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`LK_HDR_W-1:0] ack_hdr;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ack_good;

  wire open_tail;
  wire open_commit;
  wire open_fail;
  wire mid_episode;
  wire [`LK_SEQ_W-1:0] mid_expected;
  wire mid_marker;

  wire head;
  wire head_good;
  wire head_payload;
  wire head_explicit;
  wire [`LK_SEQ_W-1:0] head_number;
  wire [`LK_SEQ_W-1:0] head_distance;
  wire head_known;
  wire head_match;
  wire head_dup;
  wire head_gap;
  wire head_fail;
  wire head_open;
  wire head_refuse;
  wire [ACT_W-1:0] head_act;
  wire head_suppress;
  wire head_release;
  wire head_end;
  wire head_episode;

  wire whole;
  wire whole_tail_good;
  wire whole_commit;
  wire whole_fail;
  wire open_deliver_now;
  wire whole_deliver_now;
  wire [MODULES-1:0] tail_deliver;

  wire episode_start;
  wire advance;
  wire episode_next;
  wire marker_valid_next;
  wire nak_clear;
  wire nak_pending_next;
  wire nak_renew;
  wire nak_sampled_next;
  wire [`LK_SEQ_W-1:0] done_ack;
  wire ack_dirty_next;
  wire partner_ack_valid;
  wire [MODULES-1:0] credit_valid;
  wire [MODULES-1:0] credit_full_valid;

  // Decode the configuration into flops, since it fans out to most of the
  // stage. It changes only while the raw interface is down.
  always @(posedge clk) begin
    if (rst) begin
      retry_reg <= 1'b0;
      fmt_68b_reg <= 1'b0;
      fmt_lat_reg <= 1'b0;
      raw_stack_reg <= 1'b0;
    end else begin
      retry_reg <= cfg_retry;
      fmt_68b_reg <= cfg_fmt == `LK_FMT_68B;
      fmt_lat_reg <= (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);
      // Raw format carries one negotiated stack, stack 0 when it is enabled
      raw_stack_reg <= cfg_stack_en[1] && !cfg_stack_en[0];
    end
  end

  assign fmt_68b = fmt_68b_reg;
  assign fmt_lat = fmt_lat_reg;
  assign raw_stack = raw_stack_reg;

  assign unit_valid = r2_valid && !raw_reset_seen;
  assign retry_unit = unit_valid && retry_reg;
  assign raw_unit = unit_valid && !retry_reg;

  // Decode every lane's header; lane 0 of a module is also its 256B header
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [`LK_HDR_STACK:0] hdr;
      wire legal;

      assign hdr = r2_hdr[lane*`LK_HDR_W+:`LK_HDR_STACK+1];
      assign lane_payload[lane] = hdr[`LK_HDR_TYPE] == `LK_TYPE_PAYLOAD;
      assign legal = lane_payload[lane] || (hdr[`LK_HDR_TYPE] == `LK_TYPE_NOP);
      assign lane_good[lane] = r2_crc_ok[lane] && legal;
      assign lane_stack[lane] = hdr[`LK_HDR_STACK];
      assign lane_open[lane] = stack_rx_open[lane_stack[lane]];
      assign lane_refuse[lane] = lane_payload[lane] && !stack_rx_open[lane_stack[lane]] &&
          !stack_rx_consume[lane_stack[lane]];
      assign lane_credit_full[lane*`LK_NOP_CREDIT_W+:`LK_NOP_CREDIT_W] =
          r2_data[lane*`LK_LANE_W+NOP_CREDIT_LANE_LSB+:`LK_NOP_CREDIT_W];
    end
  endgenerate

  // Judge each module's slot and pass on its credits as a one-module link does
  genvar module_index;
  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      localparam HEAD = module_index * `LK_LANES;
      localparam CREDIT_LOW_LSB = module_index * CREDIT_LOW_W;
      localparam CREDIT_FULL_LSB = module_index * `LK_NOP_CREDIT_W;

      wire [`LK_LANES-1:0] payload;
      wire [`LK_LANES-1:0] good;
      wire [`LK_HDR_W-1:0] slot_hdr;
      wire [`LK_HDR_W-1:0] credit_hdr;
      wire credit_good;
      reg [`LK_NOP_CREDIT_W-1:0] group_credit_full;
      integer group_lane;

      assign payload = lane_payload[HEAD+:`LK_LANES];
      assign good = lane_good[HEAD+:`LK_LANES];
      assign slot_hdr = r2_hdr[HEAD*`LK_HDR_W+:`LK_HDR_W];

      assign module_good[module_index] = fmt_68b ? (&good) : good[0];
      assign module_payload[module_index] = fmt_68b ? (|payload) : payload[0];
      assign module_stack[module_index] = lane_stack[HEAD];
      assign module_open[module_index] = fmt_68b ? (|(payload & lane_open[HEAD+:`LK_LANES])) :
          (payload[0] && lane_open[HEAD]);
      assign module_refuse[module_index] = fmt_68b ? (|lane_refuse[HEAD+:`LK_LANES]) :
          lane_refuse[HEAD];
      assign module_tail_ok[module_index] = r2_crc_ok[HEAD+TAIL_LANE];

      // Take a group's ack from flit 3, or from flit 1 when flit 3 fails, whatever
      // the other flits' CRCs. Both carry the ack, so a NAK survives one bad flit.
      assign credit_hdr = !fmt_68b ? slot_hdr : good[ACK_LANE] ?
          r2_hdr[(HEAD+ACK_LANE)*`LK_HDR_W+:`LK_HDR_W] :
          r2_hdr[(HEAD+ACK_SPARE_LANE)*`LK_HDR_W+:`LK_HDR_W];
      assign credit_good = fmt_68b ? (good[ACK_LANE] || good[ACK_SPARE_LANE]) : good[0];
      assign module_credit_hdr[module_index*`LK_HDR_W+:`LK_HDR_W] = credit_hdr;
      assign module_credit_good[module_index] = credit_good;

      assign credit_valid[module_index] = head && credit_good;
      assign credit_full_valid[module_index] = head && module_good[module_index] &&
          (fmt_68b ? !(&payload) : !payload[0]);

      // Pick the last NOP lane of a group for the full credit count
      always @* begin
        group_credit_full = lane_credit_full[HEAD*`LK_NOP_CREDIT_W+:`LK_NOP_CREDIT_W];
        for (group_lane = 0; group_lane < `LK_LANES; group_lane = group_lane + 1) begin
          if (!payload[group_lane]) begin
            group_credit_full =
                lane_credit_full[(HEAD+group_lane)*`LK_NOP_CREDIT_W+:`LK_NOP_CREDIT_W];
          end
        end
      end

      // Hold the partner's credit counts of this module
      always @(posedge clk) begin
        if (credit_valid[module_index]) begin
          rx_credit_low_reg[CREDIT_LOW_LSB+:CREDIT_LOW_W] <= credit_hdr[`LK_HDR_CREDIT];
        end
        if (credit_full_valid[module_index]) begin
          rx_credit_full_reg[CREDIT_FULL_LSB+:`LK_NOP_CREDIT_W] <= fmt_68b ? group_credit_full :
              r2_data[module_index*`LK_DATA_W+`LK_NOP_CREDIT_LSB+:`LK_NOP_CREDIT_W];
        end
      end
    end
  endgenerate

  assign head_hdr = r2_hdr[LANE_HDR0_LSB+:`LK_HDR_W];

  // Read the partner's ack. One module reads it as before; two modules take the
  // first good header with an ack in the order of the two-module build.
  generate
    if (MODULES == 1) begin : g_ack_one
      assign ack_hdr  = module_credit_hdr;
      assign ack_good = module_credit_good[0];
    end else begin : g_ack_link
      reg [`LK_HDR_W-1:0] link_ack_hdr;
      reg link_ack_found;
      wire [LANES-1:0] lane_ack;

      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_ack_lane
        assign lane_ack[lane] = lane_good[lane] &&
            (r2_hdr[lane*`LK_HDR_W+`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK);
      end

      // Walk the choices from the last to the first, so the first one wins
      always @* begin
        link_ack_hdr   = head_hdr;
        link_ack_found = 1'b0;
        for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
          if (fmt_68b && lane_ack[module_loop*`LK_LANES+ACK_SPARE_LANE]) begin
            link_ack_hdr   = r2_hdr[(module_loop*`LK_LANES+ACK_SPARE_LANE)*`LK_HDR_W+:`LK_HDR_W];
            link_ack_found = 1'b1;
          end
        end
        for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
          if (fmt_68b && lane_ack[module_loop*`LK_LANES+ACK_LANE]) begin
            link_ack_hdr   = r2_hdr[(module_loop*`LK_LANES+ACK_LANE)*`LK_HDR_W+:`LK_HDR_W];
            link_ack_found = 1'b1;
          end else if (!fmt_68b && lane_ack[module_loop*`LK_LANES]) begin
            link_ack_hdr   = r2_hdr[module_loop*`LK_LANES*`LK_HDR_W+:`LK_HDR_W];
            link_ack_found = 1'b1;
          end
        end
      end

      assign ack_hdr  = link_ack_hdr;
      assign ack_good = link_ack_found;
    end
  endgenerate

  // Finish the open flit first when its tail leads the unit
  assign open_tail = retry_unit && fmt_lat && half_open_reg && r2_part[1];
  assign open_commit = open_tail && (&module_tail_ok) && (open_act_reg != ACT_DROP);
  assign open_fail = open_tail && !(&module_tail_ok);
  assign mid_episode = !open_commit && (episode_reg || open_fail);
  assign mid_expected = open_commit ? expected_inc_reg : expected_reg;
  assign mid_marker = !open_commit && marker_valid_reg;

  // Classify the header that starts in this unit. With two modules the number
  // is always explicit, so a numbered unit whose number header holds an ack
  // counts as failed.
  assign head = retry_unit && (fmt_68b || r2_part[0]);
  assign head_numkind_bad = (MODULES > 1) && !fmt_68b && head_payload &&
      (head_hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK);
  assign head_good = (&module_good) && !head_numkind_bad;
  assign head_payload = |module_payload;
  assign head_explicit = fmt_68b || (MODULES > 1) || (head_hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_SEQ);
  assign head_number = head_explicit ? head_hdr[`LK_HDR_NUM] : last_inc_reg;
  assign head_distance = head_number - mid_expected;

  assign head_fail = head && !head_good;
  assign head_known = head && head_good && head_payload && (head_explicit || !mid_episode);
  assign head_match = head_known && (head_distance == SEQ_ZERO);
  assign head_dup = head_known && head_distance[SEQ_MSB];
  assign head_gap = head_known && !head_match && !head_dup;

  // Judge the receivers of the unit's stacks
  assign head_open = |module_open;
  assign head_refuse = head_match && (|module_refuse);
  assign head_act = (!head_match || head_refuse) ? ACT_DROP :
      (head_open ? ACT_DELIVER : ACT_CONSUME);

  // Release a latency-optimized first half unless the marker shows it left already
  assign head_suppress = mid_marker && (marker_num_reg == head_number);
  assign head_release = fmt_lat && (head_act == ACT_DELIVER) && !head_suppress;

  // End an episode at the expected explicit number in the first half, so a
  // failing second half starts a new episode with its own NAK
  assign head_end = head_match && (head_act != ACT_DROP);
  assign head_episode = (mid_episode && !head_end) || head_fail || head_gap;

  // Finish a flit or group that arrived whole
  assign whole = fmt_68b || !fmt_lat || ((r2_part == PART_WHOLE) && !half_open_reg);
  assign whole_tail_good = !fmt_lat || (&module_tail_ok);
  assign whole_commit = head && whole && whole_tail_good && (head_act != ACT_DROP);
  assign whole_fail = head && whole && !whole_tail_good;
  assign open_deliver_now = open_commit && (open_act_reg == ACT_DELIVER);
  assign whole_deliver_now = whole_commit && (head_act == ACT_DELIVER);
  assign tail_deliver = ({MODULES{open_deliver_now}} & open_deliver) |
      ({MODULES{whole_deliver_now}} & module_open);

  // Track the episode and the expected number
  assign episode_start = (open_fail && !episode_reg) || ((head_fail || head_gap) && !mid_episode) ||
      (whole_fail && !head_episode);
  assign advance = open_commit || whole_commit;
  assign episode_next = !whole_commit && (head_episode || whole_fail);
  assign marker_valid_next = !whole_commit && (head_release || mid_marker);

  // Answer a NAK only with a header that names the current ack, since an older
  // NAK that left after its episode ended does not cover a newer episode.
  assign nak_clear = tx_ack_done && tx_ack_done_nak && nak_pending_reg &&
      (!episode_reg || (tx_ack_done_num == ack_num_reg));
  assign nak_pending_next = episode_start || (nak_pending_reg && !nak_clear);

  // Offer the pending NAK to one unit only
  // A unit that took the NAK is lost when the raw interface leaves ACTIVE. An
  // episode that starts after the ack has moved past the NAK that a unit took
  // needs a unit of its own. That is judged one cycle after the start, from
  // flops, to keep the receive decode off these flops, so such a NAK is
  // offered a cycle later.
  assign nak_renew = nak_started_reg && nak_sampled_reg && (ack_num_reg != nak_num_reg);
  assign nak_sampled_next = raw_active && !nak_clear && !nak_renew &&
      (nak_sampled_reg || tx_nak_sampled);
  assign done_ack = tx_ack_done ? tx_ack_done_num : last_done_reg;
  assign ack_dirty_next = advance ? (expected_reg != done_ack) : (ack_num_reg != done_ack);

  // Pass on the partner's ack
  assign partner_ack_valid = head && ack_good && (ack_hdr[`LK_HDR_NUMKIND] == `LK_NUMKIND_ACK);

  // Remember which modules deliver the second half of an open flit
  generate
    if (MODULES == 1) begin : g_open_one
      assign open_deliver = 1'b1;
    end else begin : g_open_link
      reg [MODULES-1:0] open_deliver_reg;

      always @(posedge clk) begin
        if (rst || raw_reset_seen) begin
          open_deliver_reg <= {MODULES{1'b0}};
        end else if (head && !whole) begin
          open_deliver_reg <= module_open;
        end
      end

      assign open_deliver = open_deliver_reg;
    end
  endgenerate

  // Select delivered lanes and their stacks, each module's slot on its own lanes
  always @* begin
    lane_deliver = LANES_NONE;
    for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
      lane_stack_out[module_loop*`LK_LANES+:`LK_LANES] = {`LK_LANES{module_stack[module_loop]}};
    end
    if (raw_unit) begin
      lane_deliver   = LANES_ALL;
      lane_stack_out = {LANES{raw_stack}};
    end else if (fmt_68b) begin
      lane_deliver   = whole_commit ? (lane_payload & lane_open) : LANES_NONE;
      lane_stack_out = lane_stack;
    end else if (fmt_lat) begin
      for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
        lane_deliver[module_loop*`LK_LANES+:`LK_LANES] = {
          {2{tail_deliver[module_loop]}}, {2{head_release && module_open[module_loop]}}
        };
        if (open_tail) begin
          lane_stack_out[module_loop*`LK_LANES+2+:2] = {2{open_stack_reg[module_loop]}};
        end
      end
    end else begin
      for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
        lane_deliver[module_loop*`LK_LANES+:`LK_LANES] = {`LK_LANES{tail_deliver[module_loop]}};
      end
    end
  end

  // Report slots for the partner checks, a bad slot as present but invalid.
  // A tail that arrives alone has no header and is no slot.
  always @* begin
    slot_present = LANES_NONE;
    slot_valid = LANES_NONE;
    slot_kind = {KIND_VEC_W{1'b0}};
    slot_stack = LANES_NONE;
    if (raw_unit) begin
      for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
        slot_present[module_loop*`LK_LANES] = 1'b1;
        slot_valid[module_loop*`LK_LANES] = 1'b1;
        slot_kind[module_loop*`LK_LANES*`LK_KIND_W+:`LK_KIND_W] = `LK_KIND_PAYLOAD;
        slot_stack[module_loop*`LK_LANES] = raw_stack;
      end
    end else if (fmt_68b) begin
      slot_present = {LANES{head}};
      for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
        slot_valid[lane_index] = head && lane_good[lane_index];
        if (slot_valid[lane_index]) begin
          slot_kind[lane_index*`LK_KIND_W+:`LK_KIND_W] =
              lane_payload[lane_index] ? `LK_KIND_PAYLOAD : `LK_KIND_ACKNOP;
          slot_stack[lane_index] = lane_payload[lane_index] && lane_stack[lane_index];
        end
      end
    end else begin
      for (module_loop = 0; module_loop < MODULES; module_loop = module_loop + 1) begin
        lane_index = module_loop * `LK_LANES;
        slot_present[lane_index] = head;
        if (head && lane_good[lane_index]) begin
          slot_valid[lane_index] = 1'b1;
          slot_kind[lane_index*`LK_KIND_W+:`LK_KIND_W] =
              lane_payload[lane_index] ? `LK_KIND_PAYLOAD : `LK_KIND_ACKNOP;
          slot_stack[lane_index] = lane_payload[lane_index] && lane_stack[lane_index];
        end
      end
    end
  end

  // Follow the deformatter's half framing, which restarts with the link
  always @* begin
    half_open_next = half_open_reg;
    if (!raw_active || !fmt_lat) begin
      half_open_next = 1'b0;
    end else if (retry_unit) begin
      half_open_next = r2_part[0] && (half_open_reg || !r2_part[1]);
    end
  end

  // Update the sequence state
  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      expected_reg <= SEQ_ZERO;
      expected_inc_reg <= SEQ_ONE;
      ack_num_reg <= SEQ_LAST;
      last_inc_reg <= SEQ_ZERO;
      episode_reg <= 1'b0;
      marker_valid_reg <= 1'b0;
      marker_num_reg <= SEQ_ZERO;
    end else begin
      if (advance) begin
        expected_reg <= expected_inc_reg;
        expected_inc_reg <= expected_inc_reg + SEQ_ONE;
        ack_num_reg <= expected_reg;
      end
      if (head_known) begin
        last_inc_reg <= head_number + SEQ_ONE;
      end
      episode_reg <= episode_next;
      marker_valid_reg <= marker_valid_next;
      if (head_release) begin
        marker_num_reg <= head_number;
      end
    end
  end

  // Update the ack state; a new reason to ack wins over a header that left
  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      last_done_reg   <= SEQ_LAST;
      ack_dirty_reg   <= 1'b0;
      nak_pending_reg <= 1'b0;
      nak_sampled_reg <= 1'b0;
      nak_started_reg <= 1'b0;
      nak_send_reg    <= 1'b0;
      ack_force_reg   <= 1'b0;
    end else begin
      last_done_reg   <= done_ack;
      ack_dirty_reg   <= ack_dirty_next;
      nak_pending_reg <= nak_pending_next;
      nak_sampled_reg <= nak_sampled_next;
      nak_started_reg <= episode_start;
      nak_send_reg    <= nak_pending_next && !nak_sampled_next;
      ack_force_reg   <= head_dup || (ack_force_reg && !tx_ack_done);
    end
  end

  // Remember the ack number that the NAK went out with
  always @(posedge clk) begin
    if (tx_nak_sampled) begin
      nak_num_reg <= ack_num_reg;
    end
  end

  // Remember the open flit until its tail arrives
  always @(posedge clk) begin
    if (rst || raw_reset_seen) begin
      half_open_reg  <= 1'b0;
      open_act_reg   <= ACT_DROP;
      open_stack_reg <= {MODULES{1'b0}};
    end else begin
      half_open_reg <= half_open_next;
      if (head && !whole) begin
        open_act_reg   <= head_act;
        open_stack_reg <= module_stack;
      end
    end
  end

  // Register the R3 outputs
  always @(posedge clk) begin
    if (rst) begin
      r3_valid_reg <= 1'b0;
      r3_lane_deliver_reg <= LANES_NONE;
      r3_lane_stack_reg <= LANES_NONE;
      r3_slot_present_reg <= LANES_NONE;
      r3_slot_valid_reg <= LANES_NONE;
      r3_slot_kind_reg <= {KIND_VEC_W{1'b0}};
      r3_slot_stack_reg <= LANES_NONE;
      rx_ack_valid_reg <= 1'b0;
      rx_credit_valid_reg <= {MODULES{1'b0}};
      rx_credit_full_valid_reg <= {MODULES{1'b0}};
      ce_seq_gap_reg <= 1'b0;
      ce_numkind_reg <= 1'b0;
      ue_closed_stack_reg <= 1'b0;
      ev_nak_sent_reg <= 1'b0;
    end else begin
      r3_valid_reg <= unit_valid;
      r3_lane_deliver_reg <= lane_deliver;
      r3_lane_stack_reg <= lane_stack_out;
      r3_slot_present_reg <= slot_present;
      r3_slot_valid_reg <= slot_valid;
      r3_slot_kind_reg <= slot_kind;
      r3_slot_stack_reg <= slot_stack;
      rx_ack_valid_reg <= partner_ack_valid;
      rx_credit_valid_reg <= credit_valid;
      rx_credit_full_valid_reg <= credit_full_valid;
      ce_seq_gap_reg <= head_gap && !mid_episode;
      ce_numkind_reg <= head && head_numkind_bad;
      ue_closed_stack_reg <= head_refuse;
      ev_nak_sent_reg <= tx_ack_done && tx_ack_done_nak;
    end
  end

  // Hold the unit's data
  always @(posedge clk) begin
    if (unit_valid) begin
      r3_data_reg <= r2_data;
    end
  end

  // Hold the partner's ack
  always @(posedge clk) begin
    if (partner_ack_valid) begin
      rx_ack_num_reg <= ack_hdr[`LK_HDR_NUM];
      rx_ack_nak_reg <= ack_hdr[`LK_HDR_NAK];
    end
  end

  assign r3_valid = r3_valid_reg;
  assign r3_data = r3_data_reg;
  assign r3_lane_deliver = r3_lane_deliver_reg;
  assign r3_lane_stack = r3_lane_stack_reg;
  assign r3_slot_present = r3_slot_present_reg;
  assign r3_slot_valid = r3_slot_valid_reg;
  assign r3_slot_kind = r3_slot_kind_reg;
  assign r3_slot_stack = r3_slot_stack_reg;
  assign ack_num = ack_num_reg;
  assign ack_nak = nak_send_reg;
  assign ack_req = ack_dirty_reg || nak_pending_reg || ack_force_reg;
  assign rx_ack_valid = rx_ack_valid_reg;
  assign rx_ack_num = rx_ack_num_reg;
  assign rx_ack_nak = rx_ack_nak_reg;
  assign rx_credit_valid = rx_credit_valid_reg;
  assign rx_credit_low = rx_credit_low_reg;
  assign rx_credit_full_valid = rx_credit_full_valid_reg;
  assign rx_credit_full = rx_credit_full_reg;
  assign ce_seq_gap = ce_seq_gap_reg;
  assign ce_numkind = ce_numkind_reg;
  assign ue_closed_stack = ue_closed_stack_reg;
  assign ev_nak_sent = ev_nak_sent_reg;

endmodule
