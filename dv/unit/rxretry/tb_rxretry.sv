// Receive retry stage testbench

module tb_rxretry;
  // Set the precision here, because the bench waits 0.5 ns after an edge. Under a simulator's
  // default precision of 1 ns that delay rounds to zero, and the reads that follow it then see
  // the values from before the edge.
  timeunit 1ns; timeprecision 1ps;

  `include "lk_defs.vh"

`ifdef TB_MODULES
  localparam int MODULES = `TB_MODULES;
`else
  localparam int MODULES = 1;
`endif

  // The random partner and its reference model drive one module; the
  // two-module rules have directed cases of their own
  localparam int Lanes = `LK_LANES;
  localparam int LaneW = `LK_LANE_W;
  localparam int DataW = `LK_DATA_W;
  localparam int AllLanes = Lanes * MODULES;
  localparam int AllDataW = DataW * MODULES;
  localparam int DrainLimit = 40000;
  localparam int CycleLimit = 400000;
  localparam int Window = `LK_WIN_UNITS;

  // Partner replay sequencer phases
  localparam int RpIdle = 0;
  localparam int RpLead = 1;
  localparam int RpUnit = 2;

  // Reference actions for a flit whose tail is still to come
  localparam int ActDrop = 0;
  localparam int ActDeliver = 1;
  localparam int ActConsume = 2;

  localparam logic [1:0] TypeNop = `LK_TYPE_NOP;
  localparam logic [1:0] TypePayload = `LK_TYPE_PAYLOAD;
  localparam logic NumSeq = `LK_NUMKIND_SEQ;
  localparam logic NumAck = `LK_NUMKIND_ACK;

  // A unit kept by the partner until it is acknowledged
  typedef struct {
    int unsigned id;
    logic [7:0] seq;
    bit sep;
    logic [3:0] lane_payload;
    logic [3:0] lane_stack;
  } unit_t;

  // A flit or group on its way to the receiver
  typedef struct {
    logic [63:0] hdr;
    logic [DataW-1:0] data;
    bit payload;
    bit explicit_num;
    int due;
  } slot_t;

  // An ack header sent by the local transmitter
  typedef struct {
    logic [7:0] num;
    bit nak;
    int due;
  } ack_hdr_t;

  // One delivery the flit port must see
  typedef struct {
    int unsigned id;
    logic [3:0]  lanes;
  } item_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Unit inputs
  logic r2_valid = 1'b0;
  logic [AllDataW-1:0] r2_data = '0;
  logic [16*AllLanes-1:0] r2_hdr = '0;
  logic [AllLanes-1:0] r2_crc_ok = '1;
  logic [1:0] r2_part = 2'b11;
  logic [2:0] cfg_fmt = `LK_FMT_STD;
  logic cfg_retry = 1'b1;
  logic [1:0] cfg_stack_en = 2'b11;
  logic [1:0] stack_rx_open = 2'b11;
  logic [1:0] stack_rx_consume = 2'b00;
  logic raw_reset_seen = 1'b0;
  logic raw_active = 1'b0;
  logic tx_ack_done = 1'b0;
  logic [7:0] tx_ack_done_num = 8'd0;
  logic tx_ack_done_nak = 1'b0;
  logic tx_nak_sampled = 1'b0;

  // Unit outputs
  logic r3_valid;
  logic [AllDataW-1:0] r3_data;
  logic [AllLanes-1:0] r3_lane_deliver;
  logic [AllLanes-1:0] r3_lane_stack;
  logic [AllLanes-1:0] r3_slot_present;
  logic [AllLanes-1:0] r3_slot_valid;
  logic [2*AllLanes-1:0] r3_slot_kind;
  logic [AllLanes-1:0] r3_slot_stack;
  logic [7:0] ack_num;
  logic ack_nak;
  logic ack_req;
  logic rx_ack_valid;
  logic [7:0] rx_ack_num;
  logic rx_ack_nak;
  logic [MODULES-1:0] rx_credit_valid;
  logic [3*MODULES-1:0] rx_credit_low;
  logic [MODULES-1:0] rx_credit_full_valid;
  logic [16*MODULES-1:0] rx_credit_full;
  logic ce_seq_gap;
  logic ue_closed_stack;
  logic ev_nak_sent;

  lk_rxretry #(
      .MODULES(MODULES)
  ) u_dut (
      .clk                 (clk),
      .rst                 (rst),
      .r2_valid            (r2_valid),
      .r2_data             (r2_data),
      .r2_hdr              (r2_hdr),
      .r2_crc_ok           (r2_crc_ok),
      .r2_part             (r2_part),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (cfg_retry),
      .cfg_stack_en        (cfg_stack_en),
      .stack_rx_open       (stack_rx_open),
      .stack_rx_consume    (stack_rx_consume),
      .raw_reset_seen      (raw_reset_seen),
      .raw_active          (raw_active),
      .tx_ack_done         (tx_ack_done),
      .tx_ack_done_num     (tx_ack_done_num),
      .tx_ack_done_nak     (tx_ack_done_nak),
      .tx_nak_sampled      (tx_nak_sampled),
      .r3_valid            (r3_valid),
      .r3_data             (r3_data),
      .r3_lane_deliver     (r3_lane_deliver),
      .r3_lane_stack       (r3_lane_stack),
      .r3_slot_present     (r3_slot_present),
      .r3_slot_valid       (r3_slot_valid),
      .r3_slot_kind        (r3_slot_kind),
      .r3_slot_stack       (r3_slot_stack),
      .ack_num             (ack_num),
      .ack_nak             (ack_nak),
      .ack_req             (ack_req),
      .rx_ack_valid        (rx_ack_valid),
      .rx_ack_num          (rx_ack_num),
      .rx_ack_nak          (rx_ack_nak),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .ce_seq_gap          (ce_seq_gap),
      .ue_closed_stack     (ue_closed_stack),
      .ev_nak_sent         (ev_nak_sent)
  );

  // Flit ports behind the stage
  logic [1:0] cfg_mux = `LK_MUX_SINGLE;
  logic [1:0] cfg_local_limit = 2'b00;
  logic m_flit0_valid;
  logic [AllDataW-1:0] m_flit0_data;
  logic [AllLanes-1:0] m_flit0_lane_valid;
  logic m_flit1_valid;
  logic [AllDataW-1:0] m_flit1_data;
  logic [AllLanes-1:0] m_flit1_lane_valid;
  logic ue_slot_rule;

  lk_rxdemux #(
      .MODULES(MODULES)
  ) u_demux (
      .clk               (clk),
      .rst               (rst),
      .raw_active        (raw_active),
      .cfg_mux           (cfg_mux),
      .cfg_local_limit   (cfg_local_limit),
      .cfg_stack_en      (cfg_stack_en),
      .r3_valid          (r3_valid),
      .r3_data           (r3_data),
      .r3_lane_deliver   (r3_lane_deliver),
      .r3_lane_stack     (r3_lane_stack),
      .r3_slot_present   (r3_slot_present),
      .r3_slot_valid     (r3_slot_valid),
      .r3_slot_kind      (r3_slot_kind),
      .r3_slot_stack     (r3_slot_stack),
      .m_flit0_valid     (m_flit0_valid),
      .m_flit0_data      (m_flit0_data),
      .m_flit0_lane_valid(m_flit0_lane_valid),
      .m_flit1_valid     (m_flit1_valid),
      .m_flit1_data      (m_flit1_data),
      .m_flit1_lane_valid(m_flit1_lane_valid),
      .ue_slot_rule      (ue_slot_rule)
  );

  // Phase knobs
  int p_send;  // percent: a new unit in a cycle
  int p_nop;  // percent: a NOP when no unit is sent
  int pm_crc;  // per mille: each CRC checked fails
  int pm_reserved;  // per mille: a header carries a reserved type
  int pm_drop;  // per mille: a slot whose loss the receiver can see vanishes
  int p_split;  // percent: a latency-optimized flit leaves its tail open
  int p_realign;  // percent: an open tail arrives alone
  int p_hdr;  // percent: the local transmitter sends an ack header
  int p_rev_loss;  // percent: an ack header is lost on the way back
  int p_all_nop;  // percent: a 68B group without payload
  int pt_retrain;  // per 10000 cycles: a retrain
  int pt_close;  // per 10000 cycles: a stack receiver closes for a while
  int p_retrain_half;  // percent: retrain right after a released first half
  int fwd_latency;
  int rev_latency;
  int done_latency;
  int replay_threshold;
  bit new_traffic;
  bit errors_on;
  logic [1:0] stack_mix;  // stacks that get new units
  logic [1:0] consume_set;  // stacks consumed for the whole phase

  // Run state
  int cycle = 0;
  int errors = 0;
  int retrain_left = 0;
  bit inject_req = 1'b0;
  int inject_distance = 0;
  bit ctl_link_up = 1'b0;
  bit ctl_raw_reset = 1'b0;
  bit ctl_rst = 1'b1;
  bit retrain_first = 1'b0;
  int close_left[2];
  int unsigned next_id = 1;
  string phase_name;

  // Directed latency-optimized units for the first-half rule
  typedef struct {
    logic [1:0]  part;
    logic [15:0] hdr;
    logic [1:0]  ok;
    int unsigned id;
    int unsigned tail_id;
  } dir_unit_t;
  dir_unit_t dir_q[$];
  bit directed = 1'b0;
  int dir_taken = 0;
  bit dir_hdr_req = 1'b0;
  bit dir_take_req = 1'b0;
  bit dir_hdr_takes = 1'b1;
  logic [7:0] dir_hdr_num;
  bit dir_hdr_nak;
  logic [7:0] dir_e;
  logic [7:0] dir_last;
  int dir_rows[string];

  // Partner transmitter
  unit_t tx_q[$];
  logic [7:0] tx_seq_next;
  bit tx_explicit;
  bit tx_nop_since;
  int rp_state;
  int rp_ptr;
  bit rp_first;
  bit rp_sep_sent;
  int tx_timer;
  int tx_count;
  logic [7:0] partner_ack;
  bit partner_nak;
  logic [15:0] partner_credit;

  // Channels and the local transmitter's ack headers
  slot_t fwd_q[$];
  ack_hdr_t done_q[$];
  ack_hdr_t rev_q[$];

  // Latency-optimized framing at the deformatter
  bit enc_open;
  slot_t enc_pending;

  // Flit port expectations per stack
  item_t expect_q[2][$];

  // Reference receiver state
  logic [7:0] rf_expected;
  logic [7:0] rf_last;
  logic [7:0] rf_marker;
  logic [7:0] rf_done;
  bit rf_episode;
  bit rf_marker_valid;
  bit rf_nak;
  bit rf_sampled;
  bit rf_started_q;
  logic [7:0] rf_nak_num;
  bit rf_force;
  bit rf_open;
  int rf_open_act;
  bit rf_open_stack;
  bit rf_started;
  bit rf_dup;

  // Reference outputs for the next check
  bit ex_valid;
  logic [DataW-1:0] ex_data;
  logic [3:0] ex_deliver;
  logic [3:0] ex_lane_stack;
  logic [3:0] ex_slot_present;
  logic [3:0] ex_slot_valid;
  logic [7:0] ex_slot_kind;
  logic [3:0] ex_slot_stack;
  bit ex_ack_valid;
  logic [7:0] ex_ack_num;
  bit ex_ack_nak;
  bit ex_credit_valid;
  logic [2:0] ex_credit_low;
  bit ex_full_valid;
  logic [15:0] ex_full;
  bit ex_gap;
  bit ex_refuse;
  bit ex_nak_sent;

  // Scenario counters
  int n_delivered;
  int n_episodes;
  int n_naks_sent;
  int n_naks_sampled;
  int n_shared_naks;
  int n_renewed_naks;
  int n_dups;
  int n_gaps;
  int n_refused;
  int n_consumed;
  int n_releases;
  int n_episode_releases;
  int n_tail_fail_after_release;
  int n_combined;
  int n_lone_tails;
  int n_retrains;
  int n_retrain_marker;
  int n_all_nop;
  int n_mixed_groups;
  int n_nak_in_replay;
  int n_timer_replays;
  int n_partner_acks;
  int n_credit_full;
  int n_raw_beats;
  int n_reserved;
  int n_drops;
  int n_crc_errors;

  function automatic int urand(int range);
    return int'($urandom_range(range - 1, 0));
  endfunction

  function automatic bit chance(int percent);
    return urand(100) < percent;
  endfunction

  function automatic bit chance_pm(int per_mille);
    return urand(1000) < per_mille;
  endfunction

  function automatic bit fmt_is_68b();
    return cfg_fmt == `LK_FMT_68B;
  endfunction

  function automatic bit fmt_is_lat();
    return (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);
  endfunction

  function automatic logic [15:0] make_hdr(logic [1:0] typ, logic stack, logic numkind,
                                           logic [7:0] num, logic nak, logic [2:0] credit);
    return {credit, nak, num, numkind, stack, typ};
  endfunction

  // Fill one lane of a unit from its id, so a replay carries the same bytes
  function automatic logic [LaneW-1:0] lane_pattern(int unsigned id, int lane, logic stack);
    logic [LaneW-1:0] v;
    logic [31:0] x;
    x = (id * 32'h9E3779B1) ^ (32'(lane) << 24) ^ (32'(stack) << 30) ^ 32'h5bd1e995;
    for (int w = 0; w < LaneW / 32; w++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      v[w*32+:32] = x;
    end
    v[63:32] = id;
    v[71:64] = 8'(lane);
    v[79:72] = {7'd0, stack};
    return v;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d [%s]: %s", cycle, phase_name, msg);
    if (errors > 20) begin
      $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end
  endtask

  // Partner transmitter

  task automatic partner_reset();
    tx_q.delete();
    tx_seq_next = 8'd0;
    tx_explicit = 1'b1;
    tx_nop_since = 1'b0;
    rp_state = RpIdle;
    rp_ptr = 0;
    rp_first = 1'b0;
    rp_sep_sent = 1'b0;
    tx_timer = 0;
    tx_count = 0;
  endtask

  task automatic partner_headers();
    if (chance(30)) partner_ack = partner_ack + 8'd1;
    partner_nak = chance(10);
    if (chance(40)) partner_credit = partner_credit + 16'(urand(3) + 1);
  endtask

  task automatic fwd_push(slot_t s, bit droppable);
    if (errors_on && droppable && chance_pm(pm_drop)) begin
      n_drops++;
      return;
    end
    s.due = cycle + fwd_latency;
    fwd_q.push_back(s);
  endtask

  // Build a group. The credit count may grow from flit to flit, and lane 1 may
  // carry an older plain ack than lane 3, as a partner sampling per flit would.
  function automatic slot_t make_group(logic [3:0] pay, logic [3:0] stacks, logic [7:0] seq,
                                       int unsigned id);
    slot_t s;
    logic [15:0] count;
    bit older;
    s.data = '0;
    s.hdr = '0;
    s.payload = pay != 4'b0000;
    s.explicit_num = 1'b1;
    count = partner_credit - 16'd3;
    older = chance(50);
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [1:0] typ;
      logic stack;
      typ   = pay[lane] ? TypePayload : TypeNop;
      stack = pay[lane] && stacks[lane];
      if (chance(50) || lane == Lanes - 1) count = partner_credit - 16'(Lanes - 1 - lane);
      if (lane == 1 && older) begin
        s.hdr[lane*16+:16] = make_hdr(typ, stack, NumAck, partner_ack - 8'd1, 1'b0, count[2:0]);
      end else if (lane % 2 == 1) begin
        s.hdr[lane*16+:16] = make_hdr(typ, stack, NumAck, partner_ack, partner_nak, count[2:0]);
      end else begin
        s.hdr[lane*16+:16] = make_hdr(typ, stack, NumSeq, seq, 1'b0, count[2:0]);
      end
      if (pay[lane]) s.data[lane*LaneW+:LaneW] = lane_pattern(id, lane, stack);
      else s.data[lane*LaneW+:16] = count;
    end
    return s;
  endfunction

  function automatic slot_t make_nop();
    slot_t s;
    s.data = '0;
    s.hdr = '0;
    s.payload = 1'b0;
    s.explicit_num = 1'b0;
    if (fmt_is_68b()) begin
      s = make_group(4'b0000, 4'b0000, tx_seq_next, 0);
      s.explicit_num = 1'b0;
    end else begin
      s.hdr[15:0] = make_hdr(TypeNop, 1'b0, NumAck, partner_ack, partner_nak, partner_credit[2:0]);
      s.data[15:0] = s.hdr[15:0];
      s.data[31:16] = partner_credit;
    end
    return s;
  endfunction

  task automatic send_nop();
    partner_headers();
    fwd_push(make_nop(), 1'b1);
  endtask

  task automatic send_unit(unit_t u);
    slot_t s;
    bit expl;
    partner_headers();
    s.data = '0;
    s.hdr = '0;
    s.payload = 1'b1;
    if (fmt_is_68b()) begin
      expl = 1'b1;
      s = make_group(u.lane_payload, u.lane_stack, u.seq, u.id);
    end else begin
      expl = tx_explicit;
      tx_explicit = !tx_explicit;
      s.hdr[15:0] = make_hdr(
          TypePayload,
          u.lane_stack[0],
          expl ? NumSeq : NumAck,
          expl ? u.seq : partner_ack,
          expl ? 1'b0 : partner_nak,
          partner_credit[2:0]
      );
      for (int lane = 0; lane < Lanes; lane++) begin
        s.data[lane*LaneW+:LaneW] = lane_pattern(u.id, lane, u.lane_stack[0]);
      end
      s.data[15:0] = s.hdr[15:0];
    end
    s.explicit_num = expl;
    // Losing an implicitly numbered flit shows up as a gap at the next explicit one
    fwd_push(s, fmt_is_68b() || !expl);
  endtask

  task automatic replay_start();
    rp_state = RpLead;
    rp_ptr = 0;
    rp_first = 1'b1;
    rp_sep_sent = 1'b0;
    tx_explicit = 1'b1;
    tx_timer = 0;
  endtask

  task automatic retrain_request();
    if (retrain_left == 0) begin
      retrain_left  = 6 + urand(20);
      retrain_first = 1'b1;
      n_retrains++;
    end
  endtask

  task automatic replay_request();
    if (tx_count == 3) begin
      retrain_request();
    end else begin
      tx_count++;
      replay_start();
    end
  endtask

  // Take an ack or NAK header from the local transmitter
  task automatic partner_take_ack(ack_hdr_t h);
    int freed;
    freed = int'(8'(h.num - tx_seq_next + 8'(tx_q.size()) + 8'd1));
    if (tx_q.size() == 0) freed = (h.num == tx_seq_next - 8'd1) ? 0 : 999;
    if (freed > tx_q.size()) begin
      fail($sformatf(
           "ack %0d outside the partner window (next %0d, %0d unacked)",
           h.num,
           tx_seq_next,
           tx_q.size()
           ));
      return;
    end
    if (freed > 0) begin
      repeat (freed) void'(tx_q.pop_front());
      tx_timer = 0;
      tx_count = 0;
      if (rp_state == RpUnit || rp_state == RpLead) begin
        rp_ptr = rp_ptr - freed;
        if (rp_ptr < 0) begin
          rp_ptr = 0;
          tx_explicit = 1'b1;
        end
      end
    end
    if (h.nak) begin
      // A repeat of a NAK whose replay will still send that unit explicitly changes nothing
      if ((rp_state == RpLead || rp_state == RpUnit) && rp_ptr == 0 && tx_explicit) return;
      if (tx_q.size() > 0) begin
        if (rp_state != RpIdle) n_nak_in_replay++;
        replay_request();
      end else begin
        tx_explicit = 1'b1;
      end
    end
  endtask

  function automatic unit_t new_unit();
    unit_t u;
    u.id = next_id++;
    u.seq = tx_seq_next;
    u.sep = tx_nop_since;
    u.lane_payload = 4'b1111;
    u.lane_stack = '0;
    if (fmt_is_68b()) begin
      do u.lane_payload = 4'(urand(16)); while (u.lane_payload == 4'b0000);
      for (int lane = 0; lane < Lanes; lane++) begin
        u.lane_stack[lane] = stack_mix == 2'b11 ? 1'(urand(2)) : stack_mix[1];
      end
      if (u.lane_payload[0] && u.lane_payload[2] && u.lane_stack[0] != u.lane_stack[2])
        n_mixed_groups++;
    end else begin
      u.lane_stack = {4{stack_mix == 2'b11 ? 1'(urand(2)) : stack_mix[1]}};
    end
    return u;
  endfunction

  // Queue what the flit port must see of a new unit
  task automatic expect_unit(unit_t u);
    item_t it;
    it.id = u.id;
    if (fmt_is_68b()) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (u.lane_payload[lane] && !consume_set[u.lane_stack[lane]]) begin
          it.lanes = 4'(1 << lane);
          expect_q[u.lane_stack[lane]].push_back(it);
        end
      end
    end else if (!consume_set[u.lane_stack[0]]) begin
      if (fmt_is_lat()) begin
        it.lanes = 4'b0011;
        expect_q[u.lane_stack[0]].push_back(it);
        it.lanes = 4'b1100;
        expect_q[u.lane_stack[0]].push_back(it);
      end else begin
        it.lanes = 4'b1111;
        expect_q[u.lane_stack[0]].push_back(it);
      end
    end
  endtask

  // Send at most one slot
  task automatic partner_cycle();
    if (!cfg_retry || !raw_active || retrain_left > 0) return;
    if (tx_q.size() > 0) begin
      tx_timer++;
      if (tx_timer >= replay_threshold) begin
        tx_timer = 0;
        n_timer_replays++;
        replay_request();
        if (retrain_left > 0) return;
      end
    end
    case (rp_state)
      RpLead: begin
        send_nop();
        rp_state = RpUnit;
      end
      RpUnit: begin
        if (rp_ptr >= tx_q.size()) begin
          send_nop();
          rp_state = RpIdle;
        end else if (tx_q[rp_ptr].sep && !rp_first && !rp_sep_sent) begin
          send_nop();
          rp_sep_sent = 1'b1;
        end else begin
          send_unit(tx_q[rp_ptr]);
          rp_ptr++;
          rp_first = 1'b0;
          rp_sep_sent = 1'b0;
        end
      end
      default: begin
        if (new_traffic && tx_q.size() < Window && chance(p_send)) begin
          unit_t u;
          if (fmt_is_68b() && chance(p_all_nop)) begin
            n_all_nop++;
            send_nop();
            tx_nop_since = 1'b1;
          end else begin
            u = new_unit();
            tx_nop_since = 1'b0;
            tx_q.push_back(u);
            tx_seq_next = tx_seq_next + 8'd1;
            expect_unit(u);
            send_unit(u);
          end
        end else if (chance(p_nop)) begin
          if (fmt_is_68b()) n_all_nop++;
          send_nop();
          tx_nop_since = 1'b1;
        end
      end
    endcase
  endtask

  // Deformatter framing and error injection

  function automatic logic [63:0] corrupt_types(logic [63:0] hdr, int lanes);
    for (int lane = 0; lane < lanes; lane++) begin
      if (errors_on && chance_pm(pm_reserved)) begin
        hdr[lane*16+:2] = 2'b10 | 2'(urand(2));
        n_reserved++;
      end
    end
    return hdr;
  endfunction

  function automatic bit crc_draw();
    if (errors_on && chance_pm(pm_crc)) begin
      n_crc_errors++;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic drive_idle();
    r2_valid = 1'b0;
    r2_data = {64{$urandom}};
    r2_hdr = {$urandom, $urandom};
    r2_crc_ok = 4'(urand(16));
    r2_part = 2'(urand(4));
  endtask

  // Build this cycle's R2 unit from the slots that have arrived
  // Send a payload unit numbered at a distance from the expected one, outside
  // the partner's stream
  task automatic encode_inject();
    slot_t s;
    logic [7:0] num;
    int unsigned id;
    num = rf_expected + 8'(inject_distance);
    id  = next_id++;
    if (fmt_is_68b()) begin
      s = make_group(4'b0001, 4'b0000, num, id);
    end else begin
      s.hdr = '0;
      s.hdr[15:0] = make_hdr(TypePayload, 1'b0, NumSeq, num, 1'b0, partner_credit[2:0]);
      for (int lane = 0; lane < Lanes; lane++) begin
        s.data[lane*LaneW+:LaneW] = lane_pattern(id, lane, 1'b0);
      end
      s.data[15:0] = s.hdr[15:0];
    end
    r2_valid = 1'b1;
    r2_part = 2'b11;
    r2_crc_ok = 4'b1111;
    r2_hdr = s.hdr;
    r2_data = s.data;
    inject_req = 1'b0;
  endtask

  // Drive one directed unit: lanes 0 and 1 carry the head's flit, lanes 2
  // and 3 the tail's
  task automatic encode_directed();
    dir_unit_t u;
    u = dir_q.pop_front();
    r2_valid  = 1'b1;
    r2_part   = u.part;
    r2_hdr    = {$urandom, 16'(urand(65536)), u.hdr};
    r2_crc_ok = {2'b11, u.ok};
    for (int lane = 0; lane < Lanes; lane++) begin
      r2_data[lane*LaneW+:LaneW] = lane_pattern((lane < 2) ? u.id : u.tail_id, lane, 1'b0);
    end
    r2_data[15:0] = u.hdr;
    dir_taken++;
  endtask

  task automatic encode_cycle(bit allow);
    bit have;
    slot_t s;
    drive_idle();
    if (directed) begin
      if (allow && dir_q.size() > 0) encode_directed();
      return;
    end
    if (inject_req) begin
      encode_inject();
      return;
    end
    if (!allow) return;
    have = fwd_q.size() > 0 && fwd_q[0].due <= cycle;
    if (!cfg_retry) begin
      if (new_traffic && chance(p_send)) begin
        item_t it;
        logic  stack;
        stack = (cfg_stack_en == 2'b10);
        it.id = next_id++;
        it.lanes = 4'b1111;
        for (int lane = 0; lane < Lanes; lane++) begin
          r2_data[lane*LaneW+:LaneW] = lane_pattern(it.id, lane, stack);
        end
        expect_q[stack].push_back(it);
        r2_valid  = 1'b1;
        r2_crc_ok = 4'b1111;
        r2_part   = 2'b11;
        n_raw_beats++;
      end
      return;
    end
    if (fmt_is_lat()) begin
      if (enc_open) begin
        if (!have && enc_pending.payload && chance(50)) begin
          s = make_nop();
          s.due = cycle;
          fwd_q.push_front(s);
          have = 1'b1;
        end
        if (chance(p_realign) || (!have && enc_pending.payload)) begin
          r2_valid = 1'b1;
          r2_part = 2'b10;
          r2_data[DataW-1:DataW/2] = enc_pending.data[DataW-1:DataW/2];
          r2_crc_ok = {2'b11, crc_draw(), 1'b1};
          enc_open = 1'b0;
          n_lone_tails++;
        end else if (have) begin
          s = fwd_q.pop_front();
          r2_valid = 1'b1;
          r2_part = 2'b11;
          r2_data = {enc_pending.data[DataW-1:DataW/2], s.data[DataW/2-1:0]};
          r2_hdr = corrupt_types(s.hdr, 1);
          r2_crc_ok = {2'b11, crc_draw(), crc_draw()};
          enc_pending = s;
          n_combined++;
        end
      end else if (have) begin
        s = fwd_q.pop_front();
        r2_valid = 1'b1;
        r2_hdr = corrupt_types(s.hdr, 1);
        r2_data = s.data;
        if (chance(p_split)) begin
          r2_part = 2'b01;
          r2_crc_ok = {2'b11, 1'b1, crc_draw()};
          r2_data[DataW-1:DataW/2] = {(DataW / 2) {1'b1}};
          enc_open = 1'b1;
          enc_pending = s;
        end else begin
          r2_part   = 2'b11;
          r2_crc_ok = {2'b11, crc_draw(), crc_draw()};
        end
      end
    end else if (have) begin
      s = fwd_q.pop_front();
      r2_valid = 1'b1;
      r2_part = 2'b11;
      r2_data = s.data;
      if (fmt_is_68b()) begin
        r2_hdr = corrupt_types(s.hdr, Lanes);
        r2_crc_ok = {crc_draw(), crc_draw(), crc_draw(), crc_draw()};
      end else begin
        r2_hdr = corrupt_types(s.hdr, 1);
        r2_hdr[63:16] = {$urandom, 16'(urand(65536))};
        r2_crc_ok = {3'b111, crc_draw()};
      end
    end
  endtask

  // Reference receiver

  task automatic ref_clear();
    rf_expected = 8'd0;
    rf_last = 8'd255;
    rf_marker = 8'd0;
    rf_done = 8'd255;
    rf_episode = 1'b0;
    rf_marker_valid = 1'b0;
    rf_nak = 1'b0;
    rf_sampled = 1'b0;
    rf_started_q = 1'b0;
    rf_force = 1'b0;
    rf_open = 1'b0;
    rf_open_act = ActDrop;
    rf_open_stack = 1'b0;
  endtask

  function automatic bit type_legal(logic [15:0] h);
    return h[1:0] == TypeNop || h[1:0] == TypePayload;
  endfunction

  task automatic rf_error();
    if (!rf_episode) begin
      rf_episode = 1'b1;
      rf_started = 1'b1;
    end
  endtask

  task automatic rf_partner(logic [15:0] h);
    ex_credit_valid = 1'b1;
    ex_credit_low   = h[15:13];
    if (h[3] == NumAck) begin
      ex_ack_valid = 1'b1;
      ex_ack_num   = h[11:4];
      ex_ack_nak   = h[12];
    end
  endtask

  // Number a good payload header and decide its fate
  task automatic rf_number(input logic [15:0] h, input bit group, input logic [3:0] pay,
                           input logic [3:0] stacks, output int act, output logic [7:0] n);
    bit expl;
    bit refuse;
    bit deliver;
    logic [7:0] d;
    act  = ActDrop;
    expl = group || h[3] == NumSeq;
    n    = expl ? h[11:4] : rf_last + 8'd1;
    if (!expl && rf_episode) return;
    rf_last = n;
    d = n - rf_expected;
    if (d >= 8'd128) begin
      rf_dup = 1'b1;
      n_dups++;
      return;
    end
    if (d != 8'd0) begin
      if (!rf_episode) begin
        ex_gap = 1'b1;
        n_gaps++;
        rf_error();
      end
      return;
    end
    refuse  = 1'b0;
    deliver = 1'b0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (pay[lane]) begin
        if (stack_rx_open[stacks[lane]]) deliver = 1'b1;
        else if (!stack_rx_consume[stacks[lane]]) refuse = 1'b1;
      end
    end
    if (refuse) begin
      ex_refuse = 1'b1;
      n_refused++;
      return;
    end
    act = deliver ? ActDeliver : ActConsume;
  endtask

  task automatic rf_accept(int act);
    if (act == ActConsume) n_consumed++;
    rf_expected = rf_expected + 8'd1;
    rf_marker_valid = 1'b0;
    rf_episode = 1'b0;
  endtask

  // Head of a 256B flit: header, first half
  task automatic rf_head(input logic [15:0] h, input bit ok, output int act);
    logic [7:0] n;
    bit payload;
    act = ActDrop;
    payload = h[1:0] == TypePayload;
    if (!ok || !type_legal(h)) begin
      rf_error();
      return;
    end
    ex_slot_valid[0]  = 1'b1;
    ex_slot_kind[1:0] = payload ? `LK_KIND_PAYLOAD : `LK_KIND_ACKNOP;
    ex_slot_stack[0]  = payload && h[2];
    rf_partner(h);
    if (!payload) begin
      ex_full_valid = 1'b1;
      ex_full = r2_data[31:16];
      n_credit_full++;
      return;
    end
    rf_number(h, 1'b0, 4'b0001, {4{h[2]}}, act, n);
    if (act == ActDeliver && fmt_is_lat() && !(rf_marker_valid && rf_marker == n)) begin
      ex_deliver[1:0] = 2'b11;
      ex_lane_stack[1:0] = {2{h[2]}};
      rf_marker_valid = 1'b1;
      rf_marker = n;
      n_releases++;
      if (rf_episode) n_episode_releases++;
    end
    // The expected number in the first half ends an episode; its second half
    // is judged on its own
    if (act != ActDrop) rf_episode = 1'b0;
  endtask

  // Tail of a 256B flit: second half, or the whole STD flit
  task automatic rf_tail(int act, bit ok, logic stack);
    if (!ok) begin
      if (act == ActDeliver && rf_marker_valid) n_tail_fail_after_release++;
      rf_error();
      return;
    end
    if (act == ActDrop) return;
    if (act == ActDeliver) begin
      if (fmt_is_lat()) begin
        ex_deliver[3:2] = 2'b11;
        ex_lane_stack[3:2] = {2{stack}};
      end else begin
        ex_deliver = 4'b1111;
        ex_lane_stack = {4{stack}};
      end
    end
    rf_accept(act);
  endtask

  task automatic rf_group();
    bit all_good;
    logic [3:0] pay;
    logic [3:0] stacks;
    int act;
    logic [7:0] n;
    all_good = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [15:0] h;
      h = r2_hdr[lane*16+:16];
      pay[lane] = h[1:0] == TypePayload;
      stacks[lane] = h[2];
      if (r2_crc_ok[lane] && type_legal(h)) begin
        ex_slot_valid[lane] = 1'b1;
        ex_slot_kind[lane*2+:2] = pay[lane] ? `LK_KIND_PAYLOAD : `LK_KIND_ACKNOP;
        ex_slot_stack[lane] = pay[lane] && h[2];
      end else begin
        all_good = 1'b0;
      end
    end
    ex_lane_stack = stacks;

    // The ack comes from flit 3, or from flit 1 when flit 3 fails
    if (r2_crc_ok[3] && type_legal(r2_hdr[63:48])) rf_partner(r2_hdr[63:48]);
    else if (r2_crc_ok[1] && type_legal(r2_hdr[31:16])) rf_partner(r2_hdr[31:16]);
    if (!all_good) begin
      rf_error();
      return;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!pay[lane]) begin
        ex_full_valid = 1'b1;
        ex_full = r2_data[lane*LaneW+:16];
      end
    end
    if (ex_full_valid) n_credit_full++;
    if (pay == 4'b0000) return;
    rf_number(r2_hdr[15:0], 1'b1, pay, stacks, act, n);
    if (act == ActDrop) return;
    for (int lane = 0; lane < Lanes; lane++) begin
      ex_deliver[lane] = pay[lane] && stack_rx_open[stacks[lane]];
    end
    rf_accept(act);
  endtask

  // Work out what the unit must do one cycle from now
  task automatic ref_step();
    bit nak_clear;
    bit nak_renew;
    bit unit;
    logic [7:0] expected_was;
    ex_deliver = 4'b0000;
    ex_lane_stack = 4'b0000;
    ex_slot_valid = 4'b0000;
    ex_slot_kind = 8'd0;
    ex_slot_stack = 4'b0000;
    ex_ack_valid = 1'b0;
    ex_ack_num = 8'd0;
    ex_ack_nak = 1'b0;
    ex_credit_valid = 1'b0;
    ex_credit_low = 3'd0;
    ex_full_valid = 1'b0;
    ex_full = 16'd0;
    ex_gap = 1'b0;
    ex_refuse = 1'b0;
    rf_started = 1'b0;
    rf_dup = 1'b0;

    // A NAK header counts only if it names the current ack, or no episode is open
    nak_clear = tx_ack_done && tx_ack_done_nak && rf_nak &&
        (!rf_episode || tx_ack_done_num == rf_expected - 8'd1);
    unit = r2_valid && !raw_reset_seen;
    expected_was = rf_expected;
    ex_valid = unit;
    ex_data = r2_data;

    // Every unit with a header is a slot position; a lone second half is not
    if (!cfg_retry) ex_slot_present = 4'b0001;
    else if (fmt_is_68b()) ex_slot_present = 4'b1111;
    else if (fmt_is_lat()) ex_slot_present = {3'b000, r2_part[0]};
    else ex_slot_present = 4'b0001;

    if (unit && !cfg_retry) begin
      ex_deliver = 4'b1111;
      ex_lane_stack = {4{(cfg_stack_en == 2'b10)}};
      ex_slot_valid = 4'b0001;
      ex_slot_kind[1:0] = `LK_KIND_PAYLOAD;
      ex_slot_stack[0] = (cfg_stack_en == 2'b10);
    end else if (unit && fmt_is_68b()) begin
      rf_group();
    end else if (unit && fmt_is_lat()) begin
      bit was_open;
      int act;
      was_open = rf_open;
      ex_lane_stack = {4{r2_hdr[2]}};
      if (rf_open && r2_part[1]) begin
        rf_tail(rf_open_act, r2_crc_ok[1], rf_open_stack);
        ex_lane_stack[3:2] = {2{rf_open_stack}};
        rf_open = 1'b0;
      end
      if (r2_part[0]) begin
        rf_head(r2_hdr[15:0], r2_crc_ok[0], act);
        if (r2_part[1] && !was_open) begin
          rf_tail(act, r2_crc_ok[1], r2_hdr[2]);
        end else begin
          rf_open = 1'b1;
          rf_open_act = act;
          rf_open_stack = r2_hdr[2];
        end
      end
    end else if (unit) begin
      int act;
      ex_lane_stack = {4{r2_hdr[2]}};
      rf_head(r2_hdr[15:0], r2_crc_ok[0], act);
      if (r2_crc_ok[0] && type_legal(r2_hdr[15:0])) rf_tail(act, 1'b1, r2_hdr[2]);
    end

    if (rf_started) n_episodes++;

    // A unit takes the NAK once. A retrain offers it again, and so does an
    // episode that started after the ack moved past the NAK taken, one cycle
    // after the start.
    nak_renew = rf_started_q && rf_sampled && (expected_was - 8'd1 != rf_nak_num);
    if (nak_renew) n_renewed_naks++;
    if (rf_started_q && rf_sampled && !nak_renew) n_shared_naks++;
    if (tx_nak_sampled) rf_nak_num = expected_was - 8'd1;
    rf_nak = rf_started || (rf_nak && !nak_clear);
    rf_sampled = raw_active && !nak_clear && !nak_renew && (rf_sampled || tx_nak_sampled);
    rf_started_q = rf_started;
    ex_nak_sent = tx_ack_done && tx_ack_done_nak;
    if (ex_nak_sent) n_naks_sent++;
    rf_force = rf_dup || (rf_force && !tx_ack_done);
    if (tx_ack_done) rf_done = tx_ack_done_num;
    if (!raw_active || !fmt_is_lat()) rf_open = 1'b0;
    if (raw_reset_seen) ref_clear();
  endtask

  // Checks of the outputs and the flit port order

  task automatic check_outputs();
    logic [7:0] exp_ack;
    exp_ack = rf_expected - 8'd1;
    if (r3_valid !== ex_valid) fail($sformatf("r3_valid %0b, expected %0b", r3_valid, ex_valid));
    if (r3_lane_deliver !== (ex_valid ? ex_deliver : 4'b0000))
      fail($sformatf("lanes delivered %b, expected %b", r3_lane_deliver, ex_deliver));
    if (((r3_lane_stack ^ ex_lane_stack) & ex_deliver) != 4'b0000)
      fail($sformatf("lane stacks %b, expected %b", r3_lane_stack, ex_lane_stack));
    for (int lane = 0; lane < Lanes; lane++) begin
      if (ex_deliver[lane] && r3_data[lane*LaneW+:LaneW] !== ex_data[lane*LaneW+:LaneW])
        fail($sformatf("lane %0d data differs from R2", lane));
    end
    if (r3_slot_present !== (ex_valid ? ex_slot_present : 4'b0000))
      fail($sformatf("slot positions %b, expected %b", r3_slot_present, ex_slot_present));
    if (r3_slot_valid !== (ex_valid ? ex_slot_valid : 4'b0000))
      fail($sformatf("slot valids %b, expected %b", r3_slot_valid, ex_slot_valid));
    for (int lane = 0; lane < Lanes; lane++) begin
      if (ex_slot_valid[lane] && (r3_slot_kind[lane*2+:2] !== ex_slot_kind[lane*2+:2] ||
                                  r3_slot_stack[lane] !== ex_slot_stack[lane]))
        fail($sformatf(
             "slot %0d kind %0d stack %0b, expected %0d %0b",
             lane,
             r3_slot_kind[lane*2+:2],
             r3_slot_stack[lane],
             ex_slot_kind[lane*2+:2],
             ex_slot_stack[lane]
             ));
    end
    if (ack_num !== exp_ack) fail($sformatf("ack_num %0d, expected %0d", ack_num, exp_ack));
    if (ack_nak !== (rf_nak && !rf_sampled))
      fail($sformatf("ack_nak %0b, expected %0b", ack_nak, rf_nak && !rf_sampled));
    if (ack_req !== ((exp_ack != rf_done) || rf_nak || rf_force))
      fail($sformatf(
           "ack_req %0b, expected ack %0d done %0d nak %0b dup %0b",
           ack_req,
           exp_ack,
           rf_done,
           rf_nak,
           rf_force
           ));
    if (rx_ack_valid !== ex_ack_valid)
      fail($sformatf("rx_ack_valid %0b, expected %0b", rx_ack_valid, ex_ack_valid));
    else if (ex_ack_valid && (rx_ack_num !== ex_ack_num || rx_ack_nak !== ex_ack_nak))
      fail($sformatf(
           "partner ack %0d/%0b, expected %0d/%0b", rx_ack_num, rx_ack_nak, ex_ack_num, ex_ack_nak
           ));
    if (ex_ack_valid) n_partner_acks++;
    if (rx_credit_valid !== ex_credit_valid)
      fail($sformatf("rx_credit_valid %0b, expected %0b", rx_credit_valid, ex_credit_valid));
    else if (ex_credit_valid && rx_credit_low !== ex_credit_low)
      fail($sformatf("credit low %0d, expected %0d", rx_credit_low, ex_credit_low));
    if (rx_credit_full_valid !== ex_full_valid)
      fail($sformatf("rx_credit_full_valid %0b, expected %0b", rx_credit_full_valid, ex_full_valid
           ));
    else if (ex_full_valid && rx_credit_full !== ex_full)
      fail($sformatf("credit full %0h, expected %0h", rx_credit_full, ex_full));
    if (ce_seq_gap !== ex_gap) fail($sformatf("ce_seq_gap %0b, expected %0b", ce_seq_gap, ex_gap));
    if (ue_closed_stack !== ex_refuse)
      fail($sformatf("ue_closed_stack %0b, expected %0b", ue_closed_stack, ex_refuse));
    if (ev_nak_sent !== ex_nak_sent)
      fail($sformatf("ev_nak_sent %0b, expected %0b", ev_nak_sent, ex_nak_sent));
  endtask

  // Compare one delivered item with the next one its stack owes
  task automatic take_item(logic stack, int unsigned id, logic [3:0] lanes);
    item_t it;
    if (expect_q[stack].size() == 0) begin
      fail($sformatf("stack %0d got unit %0d lanes %b with nothing outstanding", stack, id, lanes));
      return;
    end
    it = expect_q[stack].pop_front();
    if (it.id != id || it.lanes != lanes)
      fail($sformatf(
           "stack %0d got unit %0d lanes %b, expected unit %0d lanes %b",
           stack,
           id,
           lanes,
           it.id,
           it.lanes
           ));
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneW-1:0] want;
      logic [LaneW-1:0] got;
      if (lanes[lane]) begin
        want = lane_pattern(id, lane, stack);
        got  = r3_data[lane*LaneW+:LaneW];
        // The 256B image starts with the header, which a replay may change
        if (lane == 0 && !fmt_is_68b() && cfg_retry) begin
          want[15:0] = 16'd0;
          got[15:0]  = 16'd0;
        end
        if (got !== want)
          fail($sformatf("stack %0d unit %0d lane %0d data corrupt", stack, id, lane));
      end
    end
    n_delivered++;
  endtask

  function automatic int unsigned lane_id(int lane);
    return r3_data[lane*LaneW+32+:32];
  endfunction

  task automatic scoreboard();
    logic [3:0] d;
    if (!r3_valid) return;
    d = r3_lane_deliver;
    if (d == 4'b0000) return;
    if (fmt_is_68b() && cfg_retry) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        if (d[lane]) take_item(r3_lane_stack[lane], lane_id(lane), 4'(1 << lane));
      end
    end else if (fmt_is_lat() && cfg_retry) begin
      bit head_first;
      head_first = d[1:0] == 2'b11 && d[3:2] == 2'b11 && lane_id(0) == lane_id(2);
      if (head_first) take_item(r3_lane_stack[0], lane_id(0), 4'b0011);
      if (d[3:2] == 2'b11) take_item(r3_lane_stack[2], lane_id(2), 4'b1100);
      if (d[1:0] == 2'b11 && !head_first) take_item(r3_lane_stack[0], lane_id(0), 4'b0011);
      if (r3_lane_stack[0] != r3_lane_stack[1] || r3_lane_stack[2] != r3_lane_stack[3])
        fail("a half spans two stacks");
    end else begin
      if (d != 4'b1111) fail($sformatf("flit delivered on lanes %b", d));
      if (r3_lane_stack != 4'b0000 && r3_lane_stack != 4'b1111) fail("a flit spans two stacks");
      take_item(r3_lane_stack[0], lane_id(0), 4'b1111);
    end
  endtask

  // Local transmitter ack headers, link events and the cycle loop

  task automatic ack_cycle();
    ack_hdr_t h;
    tx_ack_done = 1'b0;
    tx_ack_done_num = 8'(urand(256));
    tx_ack_done_nak = 1'(urand(2));
    tx_nak_sampled = 1'b0;
    if (!raw_active) return;
    if (directed) begin
      tx_ack_done = dir_hdr_req;
      tx_ack_done_num = dir_hdr_num;
      tx_ack_done_nak = dir_hdr_nak;
      tx_nak_sampled = ((dir_hdr_req && dir_hdr_takes) || dir_take_req) && ack_nak;
      dir_hdr_req = 1'b0;
      dir_hdr_takes = 1'b1;
      dir_take_req = 1'b0;
      return;
    end
    if (done_q.size() > 0 && done_q[0].due <= cycle) begin
      h = done_q.pop_front();
      tx_ack_done = 1'b1;
      tx_ack_done_num = h.num;
      tx_ack_done_nak = h.nak;
      if (!(errors_on && chance(p_rev_loss))) begin
        h.due = cycle + rev_latency;
        rev_q.push_back(h);
      end
    end
    if (chance(p_hdr) || (ack_req && chance(60))) begin
      h.num = ack_num;
      h.nak = ack_nak;
      h.due = cycle + done_latency;
      done_q.push_back(h);
      tx_nak_sampled = ack_nak;
      if (ack_nak) n_naks_sampled++;
    end
    while (rev_q.size() > 0 && rev_q[0].due <= cycle) begin
      partner_take_ack(rev_q.pop_front());
    end
  endtask

  task automatic link_cycle();
    bit was_active;
    bit down;
    was_active = raw_active;
    raw_reset_seen = ctl_raw_reset;
    if (errors_on && pt_retrain > 0 && retrain_left == 0 && urand(10000) < pt_retrain)
      retrain_request();
    down = retrain_left > 0;
    if (down) retrain_left--;
    raw_active = ctl_link_up && !ctl_raw_reset && !down;
    // Replay every unacknowledged unit once the link is back
    if (!was_active && raw_active) begin
      tx_explicit = 1'b1;
      tx_timer = 0;
      tx_count = 0;
      rp_state = RpIdle;
      if (tx_q.size() > 0) replay_start();
    end
    for (int stack = 0; stack < 2; stack++) begin
      if (close_left[stack] > 0) begin
        close_left[stack]--;
      end else if (errors_on && !consume_set[stack] && urand(10000) < pt_close) begin
        close_left[stack] = 50 + urand(300);
      end
      stack_rx_open[stack] = close_left[stack] == 0 && !consume_set[stack];
      stack_rx_consume[stack] = consume_set[stack];
    end
    if (was_active && !raw_active) begin
      rp_state = RpIdle;
      if (rf_marker_valid) n_retrain_marker++;
    end
  endtask

  // Clear the models while the unit is in reset
  task automatic reset_models();
    rst = 1'b1;
    r2_valid = 1'b0;
    tx_ack_done = 1'b0;
    tx_nak_sampled = 1'b0;
    raw_active = 1'b0;
    raw_reset_seen = 1'b0;
    ref_clear();
    partner_reset();
    fwd_q.delete();
    done_q.delete();
    rev_q.delete();
    expect_q[0].delete();
    expect_q[1].delete();
    enc_open = 1'b0;
    retrain_left = 0;
    retrain_first = 1'b0;
    close_left[0] = 0;
    close_left[1] = 0;
    ex_valid = 1'b0;
    ex_deliver = '0;
    ex_slot_valid = '0;
    ex_ack_valid = 1'b0;
    ex_credit_valid = 1'b0;
    ex_full_valid = 1'b0;
    ex_gap = 1'b0;
    ex_refuse = 1'b0;
    ex_nak_sent = 1'b0;
  endtask

  // Run the models once per cycle; the sequence below only sets controls
  always @(negedge clk) begin
    bit allow;
    cycle++;
    if (cycle > CycleLimit) begin
      $display("ERROR cycle %0d [%s]: cycle watchdog", cycle, phase_name);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
    if (ctl_rst) begin
      reset_models();
    end else if (MODULES > 1) begin
      rst = 1'b0;
      m2_cycle();
    end else begin
      rst = 1'b0;
      check_outputs();
      scoreboard();
      link_cycle();
      ack_cycle();
      if (!directed) partner_cycle();
      // The deformatter hands over at most one unit in the first cycle down
      allow = raw_active || (retrain_first && chance(50));
      if (!raw_active) retrain_first = 1'b0;
      encode_cycle(allow);
      // Everything in flight is lost while the link is down
      if (!raw_active) begin
        fwd_q.delete();
        done_q.delete();
        rev_q.delete();
        enc_open = 1'b0;
      end
      // Retrain right after a first half left, to test the marker across it
      if (fmt_is_lat() && errors_on && raw_active && r2_valid && r2_part == 2'b01 && chance(
              p_retrain_half
          ))
        retrain_request();
      ref_step();
    end
  end

  // Phases

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_defaults();
    p_send = 45;
    p_nop = 20;
    pm_crc = 0;
    pm_reserved = 0;
    pm_drop = 0;
    p_split = 0;
    p_realign = 0;
    p_hdr = 20;
    p_rev_loss = 0;
    p_all_nop = 0;
    pt_retrain = 0;
    pt_close = 0;
    p_retrain_half = 0;
    fwd_latency = 4;
    rev_latency = 12;
    done_latency = 3;
    replay_threshold = 160;
    stack_mix = 2'b11;
    consume_set = 2'b00;
    errors_on = 1'b0;
    new_traffic = 1'b0;
  endtask

  // Take the raw interface through RESET and bring it up in a format
  task automatic link_reset(logic [2:0] fmt, logic retry, logic [1:0] stacks);
    // The unit in R2 as the raw interface enters RESET must be dropped
    inject_distance = 0;
    inject_req = raw_active;
    ctl_link_up = 1'b0;
    ctl_raw_reset = 1'b1;
    wait_cycles(3);
    cfg_fmt = fmt;
    cfg_retry = retry;
    cfg_stack_en = stacks;
    partner_reset();
    enc_open = 1'b0;
    wait_cycles(1);
    ctl_raw_reset = 1'b0;
    wait_cycles(2);
    ctl_link_up = 1'b1;
    wait_cycles(1);
  endtask

  // Anything still unacknowledged, in flight or owed to a flit port
  function automatic bit busy();
    return tx_q.size() > 0 || fwd_q.size() > 0 || rp_state != RpIdle || retrain_left > 0 ||
        expect_q[0].size() > 0 || expect_q[1].size() > 0 || (enc_open && enc_pending.payload);
  endfunction

  task automatic drain();
    int waited;
    new_traffic = 1'b0;
    errors_on = 1'b0;
    waited = 0;
    while (busy()) begin
      wait_cycles(1);
      waited++;
      if (waited > DrainLimit) begin
        $display("ERROR cycle %0d [%s]: watchdog, %0d unacked, %0d/%0d deliveries owed", cycle,
                 phase_name, tx_q.size(), expect_q[0].size(), expect_q[1].size());
        $display("TEST FAILED (watchdog)");
        $finish;
      end
    end
    wait_cycles(10);
  endtask

  task automatic run_phase(string name, int cycles);
    int start_delivered;
    int start_episodes;
    phase_name = name;
    start_delivered = n_delivered;
    start_episodes = n_episodes;
    $display("[%0d] phase %s: %0d cycles of traffic", cycle, name, cycles);
    new_traffic = 1'b1;
    errors_on   = 1'b1;
    wait_cycles(cycles);
    drain();
    $display("[%0d] phase %s done: %0d deliveries, %0d episodes, %0d errors so far", cycle, name,
             n_delivered - start_delivered, n_episodes - start_episodes, errors);
  endtask

  // Probe the duplicate and gap boundaries with numbers a partner with a
  // 64-unit window never sends. Each probe starts outside an episode, and the
  // outputs are compared with the reference in every cycle.
  task automatic inject_boundaries();
    int distance[4] = '{128, 255, 127, 1};
    $display("[%0d] sequence boundaries: distances 128, 255, 127 and 1", cycle);
    foreach (distance[k]) begin
      int dups;
      int gaps;
      int episodes;
      new_traffic = 1'b1;
      while (rf_episode) wait_cycles(1);
      drain();
      dups = n_dups;
      gaps = n_gaps;
      episodes = n_episodes;
      inject_distance = distance[k];
      inject_req = 1'b1;
      wait_cycles(2);
      if (distance[k] >= 128 && (n_dups != dups + 1 || n_episodes != episodes))
        fail($sformatf("distance %0d was not taken as a duplicate", distance[k]));
      if (distance[k] < 128 && (n_gaps != gaps + 1 || n_episodes != episodes + 1))
        fail($sformatf("distance %0d did not start an episode as a gap", distance[k]));
      wait_cycles(60);
    end
  endtask

  // First-half rule, one directed case per row of its table

  // Send one directed unit and wait until the stage has taken it
  task automatic dir_send(logic [1:0] part, logic [15:0] hdr, logic [1:0] ok, int unsigned id,
                          int unsigned tail_id);
    dir_unit_t u;
    int taken;
    u.part = part;
    u.hdr = hdr;
    u.ok = ok;
    u.id = id;
    u.tail_id = tail_id;
    taken = dir_taken;
    dir_q.push_back(u);
    wait (dir_taken == taken + 1);
    @(posedge clk);
    #0.5;
  endtask

  function automatic logic [15:0] dir_hdr(bit expl, logic [7:0] n);
    return make_hdr(TypePayload, 1'b0, expl ? NumSeq : NumAck, expl ? n : 8'd0, 1'b0, 3'd0);
  endfunction

  function automatic logic [15:0] dir_nop();
    return make_hdr(TypeNop, 1'b0, NumAck, 8'd0, 1'b0, 3'd0);
  endfunction

  task automatic dir_item(int unsigned id, logic [3:0] lanes);
    item_t it;
    it.id = id;
    it.lanes = lanes;
    expect_q[0].push_back(it);
  endtask

  // Compare the stage with one row of the table right after a unit
  task automatic dir_check(string row, logic [3:0] lanes, bit marker, logic [7:0] marker_num,
                           bit episode, bit nak, bit gap);
    string where;
    where = $sformatf("first-half rule %s", row);
    if (r3_lane_deliver !== lanes)
      fail($sformatf("%s: lanes %b delivered, expected %b", where, r3_lane_deliver, lanes));
    if (u_dut.marker_valid_reg !== marker || (marker && u_dut.marker_num_reg !== marker_num))
      fail($sformatf(
           "%s: marker %0b/%0d, expected %0b/%0d",
           where,
           u_dut.marker_valid_reg,
           u_dut.marker_num_reg,
           marker,
           marker_num
           ));
    if (ack_num !== dir_e - 8'd1)
      fail($sformatf("%s: expected number %0d, want %0d", where, ack_num + 8'd1, dir_e));
    if (u_dut.episode_reg !== episode)
      fail($sformatf("%s: episode %0b, expected %0b", where, u_dut.episode_reg, episode));
    if (ack_nak !== nak) fail($sformatf("%s: NAK owed %0b, expected %0b", where, ack_nak, nak));
    if (ce_seq_gap !== gap)
      fail($sformatf("%s: gap log %0b, expected %0b", where, ce_seq_gap, gap));
    dir_rows[row] = dir_rows.exists(row) ? dir_rows[row] + 1 : 1;
  endtask

  task automatic dir_check_ack(string row, bit owed);
    if (ack_req !== owed)
      fail($sformatf("first-half rule %s: ack owed %0b, expected %0b", row, ack_req, owed));
  endtask

  // Let a header with the current ack and NAK leave, so that nothing is owed
  task automatic dir_settle();
    wait_cycles(2);
    dir_hdr_num = ack_num;
    dir_hdr_nak = ack_nak;
    dir_hdr_req = 1'b1;
    wait_cycles(4);
    if (ack_req !== 1'b0 || ack_nak !== 1'b0)
      fail("first-half rule: still owes an ack after a header");
  endtask

  // Let a unit take the offered NAK without sending it yet
  task automatic dir_take();
    dir_take_req = 1'b1;
    wait_cycles(2);
    if (ack_nak !== 1'b0) fail("first-half rule: the NAK is still offered after a unit took it");
  endtask

  // Send the unit that took the NAK, numbered num, and check what is still owed
  task automatic dir_send_taken(logic [7:0] num, bit owed);
    dir_hdr_num = num;
    dir_hdr_nak = 1'b1;
    dir_hdr_takes = 1'b0;
    dir_hdr_req = 1'b1;
    wait_cycles(3);
    if (ack_req !== owed)
      fail($sformatf("first-half rule: ack owed %0b after the NAK left, expected %0b", ack_req, owed));
  endtask

  // End an open episode with a clean whole flit at the expected number
  task automatic dir_close(string row);
    int unsigned id;
    id = next_id++;
    dir_item(id, 4'b0011);
    dir_item(id, 4'b1100);
    dir_send(2'b11, dir_hdr(1'b1, dir_e), 2'b11, id, id);
    dir_e = dir_e + 8'd1;
    dir_check(row, 4'b1111, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();
  endtask

  task automatic first_half_rule();
    int unsigned a;
    int unsigned b;
    int unsigned c;
    int unsigned x;
    $display("[%0d] first-half rule: directed rows", cycle);
    link_reset(`LK_FMT_LAT, 1'b1, 2'b01);
    set_defaults();
    stack_mix = 2'b01;
    drain();
    directed = 1'b1;
    dir_e = rf_expected;

    // Row 4, explicit, and table B with a good second half
    a = next_id++;
    dir_item(a, 4'b0011);
    dir_item(a, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, a, a);
    dir_check("4 explicit", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, a, a);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_check_ack("B ok", 1'b1);
    dir_settle();

    // Row 4, implicit, then a failing second half brings a NAK at once
    b = next_id++;
    dir_item(b, 4'b0011);
    dir_send(2'b01, dir_hdr(1'b0, dir_e), 2'b01, b, b);
    dir_check("4 implicit", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b0, dir_e), 2'b01, b, b);
    dir_check("B fail", 4'b0000, 1'b1, dir_e, 1'b1, 1'b1, 1'b0);
    dir_settle();

    // Row 7: the replayed first half is out already and ends the episode
    dir_item(b, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, b, b);
    dir_check("7", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, b, b);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // Row 1 opens an episode; row 5 ends it while its NAK is still pending,
    // and the failing second half is served by that NAK
    x = next_id++;
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b00, x, x);
    dir_check("1 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, x, x);
    dir_check("1 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    c = next_id++;
    dir_item(c, 4'b0011);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("5 NAK pending", 4'b0011, 1'b1, dir_e, 1'b0, 1'b1, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("B fail", 4'b0000, 1'b1, dir_e, 1'b1, 1'b1, 1'b0);
    dir_settle();

    // Row 7 with the second half failing again: a second NAK at once
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("7", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("B fail", 4'b0000, 1'b1, dir_e, 1'b1, 1'b1, 1'b0);
    dir_settle();
    dir_item(c, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("7", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, c, c);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // Row 1 opens an episode and a unit takes its NAK. Row 5 ends the episode,
    // and the failing second half opens another at the same ack point, which
    // shares the NAK taken, so no second NAK is offered.
    x = next_id++;
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b00, x, x);
    dir_check("1 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_take();
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, x, x);
    dir_check("1 NAK taken", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    c = next_id++;
    dir_item(c, 4'b0011);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("5 NAK taken", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("B fail, NAK shared", 4'b0000, 1'b1, dir_e, 1'b1, 1'b0, 1'b0);
    wait_cycles(2);
    dir_check("B fail, NAK shared", 4'b0000, 1'b1, dir_e, 1'b1, 1'b0, 1'b0);
    dir_send_taken(dir_e - 8'd1, 1'b0);
    dir_item(c, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("7", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, c, c);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // A unit takes the NAK of an episode that a whole flit then ends. The next
    // episode starts at the moved ack point and is offered a NAK of its own a
    // cycle after its start. The NAK taken first does not clear it.
    x = next_id++;
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b00, x, x);
    dir_check("1 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_take();
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, x, x);
    dir_check("1 NAK taken", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    c = next_id++;
    dir_item(c, 4'b0011);
    dir_item(c, 4'b1100);
    dir_send(2'b11, dir_hdr(1'b1, dir_e), 2'b11, c, c);
    dir_e = dir_e + 8'd1;
    dir_check("5 whole, NAK taken", 4'b1111, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b00, x, x);
    dir_check("1 after a NAK taken", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    @(posedge clk);
    #0.5;
    dir_check("1 NAK offered again", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, x, x);
    dir_check("1 NAK offered again", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_send_taken(dir_e - 8'd2, 1'b1);
    if (ack_nak !== 1'b1) fail("first-half rule: an older NAK cleared the NAK of a later episode");
    dir_settle();
    dir_close("5 whole");

    // Rows 9, 3, 8, 1 and 2 inside an episode change nothing but the ack
    x = next_id++;
    dir_send(2'b01, dir_hdr(1'b1, dir_e + 8'd5), 2'b01, x, x);
    dir_check("9 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b1);
    dir_send(2'b10, dir_hdr(1'b1, dir_e + 8'd5), 2'b01, x, x);
    dir_check("9 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_settle();
    dir_send(2'b01, dir_hdr(1'b0, dir_e), 2'b01, x, x);
    dir_check("3", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b0, dir_e), 2'b01, x, x);
    dir_check("3", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b11, dir_hdr(1'b1, dir_e + 8'd3), 2'b11, x, x);
    dir_check("9 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b01, dir_hdr(1'b1, dir_e - 8'd1), 2'b01, x, x);
    dir_check("8 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_check_ack("8 open", 1'b1);
    dir_send(2'b10, dir_hdr(1'b1, dir_e - 8'd1), 2'b01, x, x);
    dir_check("8 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_settle();
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b00, x, x);
    dir_check("1 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, x, x);
    dir_check("1 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b11, make_hdr(2'b10, 1'b0, NumSeq, dir_e, 1'b0, 3'd0), 2'b11, x, x);
    dir_check("1 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b01, dir_nop(), 2'b01, x, x);
    dir_check("2 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);
    dir_send(2'b10, dir_nop(), 2'b01, x, x);
    dir_check("2 open", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b0, 1'b0);

    // Row 5 with its NAK sent, then a good second half
    c = next_id++;
    dir_item(c, 4'b0011);
    dir_item(c, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("5 NAK sent", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, c, c);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // Rows 2, 8 and 1 with the episode closed: a failing second half after a
    // NOP or a duplicate, and a failing or reserved first half, each bring a NAK
    dir_send(2'b01, dir_nop(), 2'b01, x, x);
    dir_check("2 closed", 4'b0000, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_nop(), 2'b01, x, x);
    dir_check("2 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_settle();
    dir_close("5 whole");
    dir_send(2'b01, dir_hdr(1'b1, dir_e - 8'd2), 2'b01, x, x);
    dir_check("8 closed", 4'b0000, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_check_ack("8 closed", 1'b1);
    dir_send(2'b10, dir_hdr(1'b1, dir_e - 8'd2), 2'b01, x, x);
    dir_check("8 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_settle();
    dir_close("5 whole");
    dir_send(2'b11, make_hdr(2'b11, 1'b0, NumSeq, dir_e, 1'b0, 3'd0), 2'b11, x, x);
    dir_check("1 closed", 4'b0000, 1'b0, 8'd0, 1'b1, 1'b1, 1'b0);
    dir_settle();

    // Whole flit inside an episode: released, second half fails, new NAK,
    // and the replay delivers only the second half
    c = next_id++;
    dir_item(c, 4'b0011);
    dir_send(2'b11, dir_hdr(1'b1, dir_e), 2'b01, c, c);
    dir_check("5 whole", 4'b0011, 1'b1, dir_e, 1'b1, 1'b1, 1'b0);
    dir_settle();
    dir_item(c, 4'b1100);
    dir_send(2'b11, dir_hdr(1'b1, dir_e), 2'b11, c, c);
    dir_e = dir_e + 8'd1;
    dir_check("7 whole", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // Row 6: a first half out, its second half lost in a retrain, the
    // explicit replay drops the first half and delivers the second
    a = next_id++;
    dir_item(a, 4'b0011);
    dir_item(a, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, a, a);
    dir_check("4 explicit", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    retrain_request();
    wait (!raw_active);
    wait (raw_active);
    wait_cycles(2);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, a, a);
    dir_check("6 explicit", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b1, dir_e), 2'b11, a, a);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    // Row 6 with an implicit number: the replay after the retrain starts at
    // an older unit, so the released flit follows with an implicit number
    a = next_id++;
    dir_item(a, 4'b0011);
    dir_item(a, 4'b1100);
    dir_send(2'b01, dir_hdr(1'b1, dir_e), 2'b01, a, a);
    dir_check("4 explicit", 4'b0011, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    retrain_request();
    wait (!raw_active);
    wait (raw_active);
    wait_cycles(2);
    dir_send(2'b11, dir_hdr(1'b1, dir_e - 8'd1), 2'b11, x, x);
    dir_check("8 closed", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b01, dir_hdr(1'b0, dir_e), 2'b01, a, a);
    dir_check("6 implicit", 4'b0000, 1'b1, dir_e, 1'b0, 1'b0, 1'b0);
    dir_send(2'b10, dir_hdr(1'b0, dir_e), 2'b11, a, a);
    dir_e = dir_e + 8'd1;
    dir_check("B ok", 4'b1100, 1'b0, 8'd0, 1'b0, 1'b0, 1'b0);
    dir_settle();

    wait_cycles(4);
    directed = 1'b0;
    if (expect_q[0].size() != 0) fail("first-half rule: a directed delivery never came");
    expect_q[0].delete();
    foreach (dir_rows[row])
      $display("  first-half rule row %-14s checked %0d times", row, dir_rows[row]);
    begin
      string rows[] = '{
          "1 closed",
          "1 open",
          "2 closed",
          "2 open",
          "3",
          "4 explicit",
          "4 implicit",
          "5 NAK pending",
          "5 NAK sent",
          "5 whole",
          "6 explicit",
          "6 implicit",
          "7",
          "7 whole",
          "8 closed",
          "8 open",
          "9 closed",
          "9 open",
          "B ok",
          "B fail",
          "1 NAK taken",
          "5 NAK taken",
          "B fail, NAK shared",
          "5 whole, NAK taken",
          "1 after a NAK taken",
          "1 NAK offered again"
      };
      foreach (rows[k])
      if (!dir_rows.exists(rows[k])) fail($sformatf("first-half rule row %s not run", rows[k]));
    end
  endtask

  // Two-module rules, directed cases written from the two-module build

  typedef struct {
    logic [1:0] part;
    logic [16*AllLanes-1:0] hdr;
    logic [AllLanes-1:0] ok;
    logic [AllDataW-1:0] data;
  } m2_unit_t;

  // What the stage and the flit ports must show after one unit
  typedef struct {
    logic [AllLanes-1:0] lanes;
    logic [AllLanes-1:0] stacks;
    logic [AllLanes-1:0] slot_present;
    logic [AllLanes-1:0] slot_valid;
    bit episode;
    bit nak;
    bit gap;
    bit refuse;
    bit marker;
    bit ack_valid;
    logic [7:0] ack_num;
    bit ack_nak;
    logic [MODULES-1:0] credit_valid;
    logic [3*MODULES-1:0] credit_low;
    logic [MODULES-1:0] full_valid;
    logic [16*MODULES-1:0] full;
    bit check_req;
    bit req;
    bit ue;
  } m2_expect_t;

  m2_unit_t m2_q[$];
  int m2_taken = 0;
  bit m2_hdr_req = 1'b0;
  logic [7:0] m2_hdr_num;
  bit m2_hdr_nak;
  logic [7:0] m2_e;
  int m2_cases[string];

  // Drive the next directed unit, or idle with random values
  task automatic m2_cycle();
    m2_unit_t u;
    raw_reset_seen = ctl_raw_reset;
    raw_active = ctl_link_up && !ctl_raw_reset && retrain_left == 0;
    if (retrain_left > 0) retrain_left--;
    tx_ack_done = raw_active && m2_hdr_req;
    tx_ack_done_num = m2_hdr_req ? m2_hdr_num : 8'(urand(256));
    tx_ack_done_nak = m2_hdr_req ? m2_hdr_nak : 1'(urand(2));
    tx_nak_sampled = raw_active && m2_hdr_req && m2_hdr_nak;
    m2_hdr_req = 1'b0;
    r2_valid = 1'b0;
    r2_data = {(AllDataW / 32) {$urandom}};
    r2_hdr = {(AllLanes / 2) {$urandom}};
    r2_crc_ok = AllLanes'($urandom);
    r2_part = 2'(urand(4));
    if (raw_active && m2_q.size() > 0) begin
      u = m2_q.pop_front();
      r2_valid = 1'b1;
      r2_part = u.part;
      r2_hdr = u.hdr;
      r2_crc_ok = u.ok;
      r2_data = u.data;
      m2_taken++;
    end
  endtask

  // An empty unit: every CRC good, random bytes in the header positions that
  // the format does not use
  function automatic m2_unit_t m2_blank();
    m2_unit_t u;
    u.part = 2'b11;
    u.hdr  = {(AllLanes / 2) {$urandom}};
    u.ok   = '1;
    u.data = '0;
    return u;
  endfunction

  // Put a 256B flit on module m; a NOP body carries the full credit count
  function automatic m2_unit_t m2_flit(m2_unit_t u, int m, logic [15:0] h, int unsigned id,
                                       logic [15:0] full);
    for (int lane = 0; lane < Lanes; lane++) begin
      u.data[(m*Lanes+lane)*LaneW+:LaneW] = (h[1:0] == TypePayload) ?
          lane_pattern(id, m * Lanes + lane, h[2]) : '0;
    end
    if (h[1:0] != TypePayload) u.data[m*DataW+16+:16] = full;
    u.data[m*DataW+:16]   = h;
    u.hdr[m*Lanes*16+:16] = h;
    return u;
  endfunction

  // Put a 68B group on module m, number in flits 0 and 2, ack in 1 and 3
  function automatic m2_unit_t m2_group(m2_unit_t u, int m, logic [3:0] pay, logic [3:0] stacks,
                                        logic [7:0] num, logic [7:0] ack, logic [2:0] credit,
                                        int unsigned id, logic [15:0] full);
    for (int flit = 0; flit < Lanes; flit++) begin
      int lane;
      logic [1:0] typ;
      logic stack;
      lane = m * Lanes + flit;
      typ = pay[flit] ? TypePayload : TypeNop;
      stack = pay[flit] && stacks[flit];
      u.hdr[lane*16+:16] = (flit % 2 == 0) ? make_hdr(typ, stack, NumSeq, num, 1'b0, credit) :
          make_hdr(typ, stack, NumAck, ack, 1'b0, credit);
      u.data[lane*LaneW+:LaneW] = pay[flit] ? lane_pattern(id, lane, stack) : LaneW'(full);
    end
    return u;
  endfunction

  function automatic logic [15:0] m2_pay(logic stack, logic numkind, logic [7:0] num,
                                         logic [2:0] credit);
    return make_hdr(TypePayload, stack, numkind, num, 1'b0, credit);
  endfunction

  function automatic logic [15:0] m2_nop(logic numkind, logic [7:0] num, logic [2:0] credit);
    return make_hdr(TypeNop, 1'b0, numkind, num, 1'b0, credit);
  endfunction

  // Expect nothing but the current state
  function automatic m2_expect_t m2_quiet();
    m2_expect_t ex;
    ex.lanes = '0;
    ex.stacks = '0;
    ex.slot_present = '0;
    ex.slot_valid = '0;
    ex.episode = 1'b0;
    ex.nak = 1'b0;
    ex.gap = 1'b0;
    ex.refuse = 1'b0;
    ex.marker = 1'b0;
    ex.ack_valid = 1'b0;
    ex.ack_num = 8'd0;
    ex.ack_nak = 1'b0;
    ex.credit_valid = '0;
    ex.credit_low = '0;
    ex.full_valid = '0;
    ex.full = '0;
    ex.check_req = 1'b0;
    ex.req = 1'b0;
    ex.ue = 1'b0;
    return ex;
  endfunction

  // Compare the stage one cycle after the unit, and the flit ports one later
  task automatic m2_step(string name, m2_unit_t u, m2_expect_t ex);
    int taken;
    logic [AllLanes-1:0] lanes0;
    logic [AllLanes-1:0] lanes1;
    string where;
    where = $sformatf("two-module %s", name);
    taken = m2_taken;
    m2_q.push_back(u);
    wait (m2_taken == taken + 1);
    @(posedge clk);
    #0.5;
    if (r3_valid !== 1'b1) fail($sformatf("%s: no R3 unit", where));
    if (r3_lane_deliver !== ex.lanes)
      fail($sformatf("%s: lanes %b delivered, expected %b", where, r3_lane_deliver, ex.lanes));
    if (((r3_lane_stack ^ ex.stacks) & ex.lanes) != '0)
      fail($sformatf("%s: lane stacks %b, expected %b", where, r3_lane_stack, ex.stacks));
    if (r3_slot_present !== ex.slot_present || r3_slot_valid !== ex.slot_valid)
      fail($sformatf(
           "%s: slots %b valid %b, expected %b valid %b",
           where,
           r3_slot_present,
           r3_slot_valid,
           ex.slot_present,
           ex.slot_valid
           ));
    if (ack_num !== m2_e - 8'd1)
      fail($sformatf("%s: expected number %0d, want %0d", where, ack_num + 8'd1, m2_e));
    if (u_dut.episode_reg !== ex.episode)
      fail($sformatf("%s: episode %0b, expected %0b", where, u_dut.episode_reg, ex.episode));
    if (ack_nak !== ex.nak)
      fail($sformatf("%s: NAK owed %0b, expected %0b", where, ack_nak, ex.nak));
    if (ce_seq_gap !== ex.gap)
      fail($sformatf("%s: gap log %0b, expected %0b", where, ce_seq_gap, ex.gap));
    if (ue_closed_stack !== ex.refuse)
      fail($sformatf("%s: closed stack log %0b, expected %0b", where, ue_closed_stack, ex.refuse));
    if (u_dut.marker_valid_reg !== ex.marker || (ex.marker && u_dut.marker_num_reg !== m2_e))
      fail($sformatf(
           "%s: marker %0b/%0d, expected %0b/%0d",
           where,
           u_dut.marker_valid_reg,
           u_dut.marker_num_reg,
           ex.marker,
           m2_e
           ));
    if (rx_ack_valid !== ex.ack_valid ||
        (ex.ack_valid && (rx_ack_num !== ex.ack_num || rx_ack_nak !== ex.ack_nak)))
      fail($sformatf(
           "%s: partner ack %0b %0d/%0b, expected %0b %0d/%0b",
           where,
           rx_ack_valid,
           rx_ack_num,
           rx_ack_nak,
           ex.ack_valid,
           ex.ack_num,
           ex.ack_nak
           ));
    for (int m = 0; m < MODULES; m++) begin
      if (rx_credit_valid[m] !== ex.credit_valid[m] ||
          (ex.credit_valid[m] && rx_credit_low[m*3+:3] !== ex.credit_low[m*3+:3]))
        fail($sformatf(
             "%s: module %0d credit %0b/%0d, expected %0b/%0d",
             where,
             m,
             rx_credit_valid[m],
             rx_credit_low[m*3+:3],
             ex.credit_valid[m],
             ex.credit_low[m*3+:3]
             ));
      if (rx_credit_full_valid[m] !== ex.full_valid[m] ||
          (ex.full_valid[m] && rx_credit_full[m*16+:16] !== ex.full[m*16+:16]))
        fail($sformatf(
             "%s: module %0d full count %0b/%0h, expected %0b/%0h",
             where,
             m,
             rx_credit_full_valid[m],
             rx_credit_full[m*16+:16],
             ex.full_valid[m],
             ex.full[m*16+:16]
             ));
    end
    if (ex.check_req && ack_req !== ex.req)
      fail($sformatf("%s: ack owed %0b, expected %0b", where, ack_req, ex.req));

    // Flit ports: each lane on its own stack, in the lane it arrived in
    lanes0 = ex.lanes & ~ex.stacks;
    lanes1 = ex.lanes & ex.stacks;
    @(posedge clk);
    #0.5;
    if (m_flit0_lane_valid !== lanes0 || m_flit1_lane_valid !== lanes1)
      fail($sformatf(
           "%s: flit port lanes %b and %b, expected %b and %b",
           where,
           m_flit0_lane_valid,
           m_flit1_lane_valid,
           lanes0,
           lanes1
           ));
    for (int lane = 0; lane < AllLanes; lane++) begin
      if (lanes0[lane] && m_flit0_data[lane*LaneW+:LaneW] !== u.data[lane*LaneW+:LaneW])
        fail($sformatf("%s: stack 0 lane %0d data differs", where, lane));
      if (lanes1[lane] && m_flit1_data[lane*LaneW+:LaneW] !== u.data[lane*LaneW+:LaneW])
        fail($sformatf("%s: stack 1 lane %0d data differs", where, lane));
    end
    if (ue_slot_rule !== ex.ue)
      fail($sformatf("%s: slot rule error %0b, expected %0b", where, ue_slot_rule, ex.ue));
    m2_cases[name] = m2_cases.exists(name) ? m2_cases[name] + 1 : 1;
  endtask

  // Let a header with the current ack and NAK leave, so that nothing is owed
  task automatic m2_settle(bit nak_sent);
    bit sent;
    m2_hdr_num = ack_num;
    m2_hdr_nak = ack_nak;
    m2_hdr_req = 1'b1;
    @(posedge clk);
    #0.5;
    sent = ev_nak_sent;
    if (sent !== nak_sent)
      fail($sformatf("two-module: NAK sent %0b, expected %0b", sent, nak_sent));
    wait_cycles(2);
    if (ack_req !== 1'b0 || ack_nak !== 1'b0) fail("two-module: still owes an ack after a header");
  endtask

  // Take the raw interface through RESET into a format
  task automatic m2_link(logic [2:0] fmt, logic retry = 1'b1, logic [1:0] stacks = 2'b11);
    ctl_link_up   = 1'b0;
    ctl_raw_reset = 1'b1;
    wait_cycles(3);
    cfg_fmt = fmt;
    cfg_retry = retry;
    cfg_stack_en = stacks;
    wait_cycles(1);
    ctl_raw_reset = 1'b0;
    wait_cycles(2);
    ctl_link_up = 1'b1;
    wait_cycles(2);
    m2_e = 8'd0;
  endtask

  // Expectation for a 256B unit with a header on every module
  function automatic m2_expect_t m2_flits(logic [MODULES-1:0] good);
    m2_expect_t ex;
    ex = m2_quiet();
    for (int m = 0; m < MODULES; m++) begin
      ex.slot_present[m*Lanes] = 1'b1;
      ex.slot_valid[m*Lanes]   = good[m];
    end
    return ex;
  endfunction

  // A 256B unit heard on its good modules: each gives its credit, and the
  // ack is expected when ack_valid is set
  function automatic m2_expect_t m2_heard(logic [MODULES-1:0] good, bit ack_valid, logic [7:0] ack,
                                          logic [3*MODULES-1:0] credit_low);
    m2_expect_t ex;
    ex = m2_flits(good);
    ex.ack_valid = ack_valid;
    ex.ack_num = ack;
    ex.credit_valid = good;
    ex.credit_low = credit_low;
    return ex;
  endfunction

  // A 256B unit good on both modules, delivered on the given lanes
  function automatic m2_expect_t m2_good(logic [AllLanes-1:0] lanes, logic [AllLanes-1:0] stacks,
                                         logic [7:0] ack, logic [3*MODULES-1:0] credit_low);
    m2_expect_t ex;
    ex = m2_heard(2'b11, 1'b1, ack, credit_low);
    ex.lanes = lanes;
    ex.stacks = stacks;
    return ex;
  endfunction

  // Released first halves, with the marker left for their tails
  function automatic m2_expect_t m2_halves(logic [AllLanes-1:0] lanes, logic [AllLanes-1:0] stacks,
                                           logic [7:0] ack, logic [3*MODULES-1:0] credit_low);
    m2_expect_t ex;
    ex = m2_good(lanes, stacks, ack, credit_low);
    ex.marker = 1'b1;
    return ex;
  endfunction

  // A 256B unit failed on the modules not in good, opening an episode
  function automatic m2_expect_t m2_failed(logic [MODULES-1:0] good, bit ack_valid, logic [7:0] ack,
                                           logic [3*MODULES-1:0] credit_low);
    m2_expect_t ex;
    ex = m2_heard(good, ack_valid, ack, credit_low);
    ex.episode = 1'b1;
    ex.nak = 1'b1;
    return ex;
  endfunction

  // Second halves held back by a failure, opening an episode
  function automatic m2_expect_t m2_lost_tails(bit marker);
    m2_expect_t ex;
    ex = m2_tail(8'h00, 8'h00);
    ex.marker = marker;
    ex.episode = 1'b1;
    ex.nak = 1'b1;
    return ex;
  endfunction

  // Add the full credit counts of the NOP slots
  function automatic m2_expect_t m2_full(m2_expect_t ex, logic [MODULES-1:0] valid,
                                         logic [16*MODULES-1:0] full);
    ex.full_valid = valid;
    ex.full = full;
    return ex;
  endfunction

  // Add a check of the owed ack
  function automatic m2_expect_t m2_owes(m2_expect_t ex, bit req);
    ex.check_req = 1'b1;
    ex.req = req;
    return ex;
  endfunction

  // A unit of two 68B groups with every flit good
  function automatic m2_expect_t m2_groups(logic [AllLanes-1:0] lanes, logic [AllLanes-1:0] stacks,
                                           logic [7:0] ack, logic [3*MODULES-1:0] credit_low);
    m2_expect_t ex;
    ex = m2_quiet();
    ex.slot_present = 8'hFF;
    ex.slot_valid = 8'hFF;
    ex.lanes = lanes;
    ex.stacks = stacks;
    ex.ack_valid = 1'b1;
    ex.ack_num = ack;
    ex.credit_valid = 2'b11;
    ex.credit_low = credit_low;
    return ex;
  endfunction

  // Step a unit that is accepted, so the expected number moves on first
  task automatic m2_next(string name, m2_unit_t u, m2_expect_t ex);
    m2_e = m2_e + 8'd1;
    m2_step(name, u, ex);
  endtask

  // Two payload flits, module 0 with the number and module 1 with an ack
  function automatic m2_unit_t m2_pair(logic [7:0] num, logic stack0, logic stack1, logic [7:0] ack,
                                       logic [2:0] credit0, logic [2:0] credit1, int unsigned id);
    m2_unit_t u;
    u = m2_blank();
    u = m2_flit(u, 0, m2_pay(stack0, NumSeq, num, credit0), id, 16'd0);
    u = m2_flit(u, 1, m2_pay(stack1, NumAck, ack, credit1), id, 16'd0);
    return u;
  endfunction

  // A good pair at the expected number, accepted with both slots delivered
  task automatic m2_accept_pair(string name, logic stack0, logic stack1, bit ue);
    m2_unit_t   u;
    m2_expect_t ex;
    u = m2_pair(m2_e, stack0, stack1, 8'd9, 3'd1, 3'd2, next_id++);
    ex = m2_good(8'hFF, {{4{stack1}}, {4{stack0}}}, 8'd9, {3'd2, 3'd1});
    ex.ue = ue;
    m2_next(name, u, ex);
  endtask

  // Send the NAK owed, then take the replayed pair and settle
  task automatic m2_replay();
    m2_settle(1'b1);
    m2_accept_pair("std replay", 1'b0, 1'b1, 1'b0);
    m2_settle(1'b0);
  endtask

  task automatic m2_std_cases();
    m2_unit_t u;
    m2_expect_t ex;
    int unsigned id;
    phase_name = "two-module std";
    $display("[%0d] two-module rules: standard 256B", cycle);
    m2_link(`LK_FMT_STD);
    stack_rx_open = 2'b11;
    stack_rx_consume = 2'b00;

    // Both slots delivered on their own lanes; the ack comes from module 1
    u = m2_pair(m2_e, 1'b0, 1'b1, 8'd40, 3'd2, 3'd5, next_id++);
    ex = m2_good(8'hFF, 8'hF0, 8'd40, {3'd5, 3'd2});
    m2_next("std accept", u, m2_owes(ex, 1'b1));
    m2_settle(1'b0);

    // A NOP on module 1 returns its full count and is not delivered
    id = next_id++;
    u  = m2_blank();
    u  = m2_flit(u, 0, m2_pay(1'b1, NumSeq, m2_e, 3'd1), id, 16'd0);
    u  = m2_flit(u, 1, m2_nop(NumAck, 8'd41, 3'd6), id, 16'h1234);
    ex = m2_good(8'h0F, 8'h0F, 8'd41, {3'd6, 3'd1});
    m2_next("std NOP on module 1", u, m2_full(ex, 2'b10, {16'h1234, 16'h0000}));

    // A NOP on module 0 of a numbered unit carries the number; module 1's
    // flit leaves alone on lanes 4 to 7
    id = next_id++;
    u  = m2_blank();
    u  = m2_flit(u, 0, m2_nop(NumSeq, m2_e, 3'd3), id, 16'h0102);
    u  = m2_flit(u, 1, m2_pay(1'b0, NumAck, 8'd42, 3'd4), id, 16'd0);
    ex = m2_good(8'hF0, 8'h00, 8'd42, {3'd4, 3'd3});
    m2_next("std NOP on module 0", u, m2_full(ex, 2'b01, {16'h0000, 16'h0102}));
    m2_settle(1'b0);

    // A CRC failure on module 0 only fails the unit; module 1 still gives the ack
    u = m2_pair(m2_e, 1'b0, 1'b1, 8'd43, 3'd1, 3'd2, next_id++);
    u.ok[0] = 1'b0;
    m2_step("std CRC module 0", u, m2_failed(2'b10, 1'b1, 8'd43, {3'd2, 3'd0}));
    m2_replay();

    // A CRC failure on module 1 only: module 0 holds the number, so no ack
    u = m2_pair(m2_e, 1'b1, 1'b0, 8'd44, 3'd3, 3'd4, next_id++);
    u.ok[4] = 1'b0;
    m2_step("std CRC module 1", u, m2_failed(2'b01, 1'b0, 8'd0, {3'd0, 3'd3}));
    m2_settle(1'b1);

    // A gap inside the episode is not logged and keeps it open
    u = m2_pair(m2_e + 8'd1, 1'b1, 1'b0, 8'd44, 3'd3, 3'd4, next_id++);
    ex = m2_heard(2'b11, 1'b1, 8'd44, {3'd4, 3'd3});
    ex.episode = 1'b1;
    m2_step("std gap in episode", u, ex);
    m2_accept_pair("std replay", 1'b1, 1'b0, 1'b0);
    m2_settle(1'b0);

    // Both modules fail: no ack, no credit
    u = m2_pair(m2_e, 1'b0, 1'b0, 8'd45, 3'd3, 3'd4, next_id++);
    u.ok[0] = 1'b0;
    u.ok[4] = 1'b0;
    m2_step("std CRC both modules", u, m2_failed(2'b00, 1'b0, 8'd0, '0));
    m2_settle(1'b1);

    // A second failure inside the episode owes no second NAK
    u = m2_pair(m2_e, 1'b0, 1'b0, 8'd45, 3'd3, 3'd4, next_id++);
    u.ok[4] = 1'b0;
    ex = m2_heard(2'b01, 1'b0, 8'd0, {3'd0, 3'd3});
    ex.episode = 1'b1;
    m2_step("std CRC in episode", u, ex);
    m2_accept_pair("std replay", 1'b0, 1'b1, 1'b0);
    m2_settle(1'b0);

    // A reserved type on module 1 fails the unit as a CRC failure does
    u = m2_pair(m2_e, 1'b0, 1'b1, 8'd46, 3'd1, 3'd2, next_id++);
    u.hdr[65:64] = 2'b11;
    m2_step("std reserved type module 1", u, m2_failed(2'b01, 1'b0, 8'd0, {3'd0, 3'd1}));
    m2_replay();

    // A duplicate is dropped without a log and owes an ack
    u  = m2_pair(m2_e - 8'd1, 1'b0, 1'b1, 8'd47, 3'd1, 3'd2, next_id++);
    ex = m2_owes(m2_heard(2'b11, 1'b1, 8'd47, {3'd2, 3'd1}), 1'b1);
    m2_step("std duplicate", u, ex);
    m2_settle(1'b0);
    u = m2_pair(m2_e + 8'd128, 1'b0, 1'b1, 8'd47, 3'd1, 3'd2, next_id++);
    m2_step("std duplicate", u, ex);
    m2_settle(1'b0);

    // A gap is logged and opens an episode
    u = m2_pair(m2_e + 8'd3, 1'b0, 1'b1, 8'd48, 3'd1, 3'd2, next_id++);
    ex = m2_failed(2'b11, 1'b1, 8'd48, {3'd2, 3'd1});
    ex.gap = 1'b1;
    m2_step("std gap", u, ex);
    m2_replay();

    // A numbered unit whose module 0 header holds an ack counts as failed,
    // payload or NOP on module 0 alike; module 1 still gives the ack
    u  = m2_blank();
    id = next_id++;
    u  = m2_flit(u, 0, m2_pay(1'b0, NumAck, 8'd49, 3'd1), id, 16'd0);
    u  = m2_flit(u, 1, m2_pay(1'b1, NumAck, 8'd50, 3'd2), id, 16'd0);
    ex = m2_failed(2'b11, 1'b1, 8'd50, {3'd2, 3'd1});
    m2_step("std number header with ack", u, ex);
    m2_replay();
    u = m2_blank();
    u = m2_flit(u, 0, m2_nop(NumAck, 8'd51, 3'd1), id, 16'h0055);
    u = m2_flit(u, 1, m2_pay(1'b1, NumAck, 8'd52, 3'd2), id, 16'd0);
    ex.ack_num = 8'd52;
    m2_step("std number header with ack", u, m2_full(ex, 2'b01, {16'h0000, 16'h0055}));
    m2_replay();

    // A NOP unit is dropped after its ack, read from module 1 first, then 0
    u  = m2_blank();
    u  = m2_flit(u, 0, m2_nop(NumAck, 8'd53, 3'd5), 0, 16'h0A0A);
    u  = m2_flit(u, 1, m2_nop(NumAck, 8'd54, 3'd6), 0, 16'h0B0B);
    ex = m2_heard(2'b11, 1'b1, 8'd54, {3'd6, 3'd5});
    ex = m2_full(ex, 2'b11, {16'h0B0B, 16'h0A0A});
    m2_step("std NOP unit", u, m2_owes(ex, 1'b0));
    u.ok[4] = 1'b0;
    ex = m2_failed(2'b01, 1'b1, 8'd53, {3'd0, 3'd5});
    m2_step("std NOP unit, module 1 failed", u, m2_full(ex, 2'b01, {16'h0000, 16'h0A0A}));
    m2_replay();

    // A payload for a closed receiver refuses the whole unit, whichever module
    // holds it; a consumed stack's flit is dropped and the rest delivered
    stack_rx_open = 2'b01;
    u = m2_pair(m2_e, 1'b0, 1'b1, 8'd55, 3'd1, 3'd2, next_id++);
    ex = m2_owes(m2_heard(2'b11, 1'b1, 8'd55, {3'd2, 3'd1}), 1'b0);
    ex.refuse = 1'b1;
    m2_step("std closed stack refuses the unit", u, ex);
    u = m2_pair(m2_e, 1'b1, 1'b0, 8'd55, 3'd1, 3'd2, next_id++);
    m2_step("std closed stack refuses the unit", u, ex);
    u = m2_blank();
    u = m2_flit(u, 0, m2_nop(NumSeq, m2_e, 3'd1), 0, 16'h0000);
    u = m2_flit(u, 1, m2_pay(1'b1, NumAck, 8'd55, 3'd2), next_id++, 16'd0);
    m2_step("std closed stack refuses the unit", u, m2_full(ex, 2'b01, 32'd0));
    stack_rx_consume = 2'b10;
    u = m2_pair(m2_e, 1'b0, 1'b1, 8'd56, 3'd1, 3'd2, next_id++);
    m2_next("std consumed stack", u, m2_good(8'h0F, 8'hF0, 8'd56, {3'd2, 3'd1}));
    u = m2_pair(m2_e, 1'b1, 1'b1, 8'd56, 3'd1, 3'd2, next_id++);
    m2_next("std consumed stack", u, m2_good(8'h00, 8'hF0, 8'd56, {3'd2, 3'd1}));
    m2_settle(1'b0);
    stack_rx_open = 2'b11;
    stack_rx_consume = 2'b00;

    // Static alternation over the slot order: module 0, module 1, next unit
    cfg_mux = `LK_MUX_STATIC;
    m2_accept_pair("std rule", 1'b0, 1'b1, 1'b0);
    m2_accept_pair("std rule inside a unit", 1'b0, 1'b0, 1'b1);
    m2_accept_pair("std rule", 1'b1, 1'b0, 1'b0);
    m2_accept_pair("std rule across units", 1'b0, 1'b1, 1'b1);
    u  = m2_blank();
    u  = m2_flit(u, 0, m2_nop(NumSeq, m2_e, 3'd1), 0, 16'h0000);
    u  = m2_flit(u, 1, m2_pay(1'b1, NumAck, 8'd57, 3'd2), next_id++, 16'd0);
    ex = m2_good(8'hF0, 8'hF0, 8'd57, {3'd2, 3'd1});
    m2_next("std rule, NOP slot separates", u, m2_full(ex, 2'b01, 32'd0));
    u = m2_pair(m2_e, 1'b1, 1'b1, 8'd58, 3'd1, 3'd2, next_id++);
    u.ok[0] = 1'b0;
    m2_step("std rule, failed slot separates", u, m2_failed(2'b10, 1'b1, 8'd58, {3'd2, 3'd0}));
    m2_settle(1'b1);
    m2_accept_pair("std replay", 1'b0, 1'b1, 1'b0);
    cfg_mux = `LK_MUX_DYNAMIC;
    cfg_local_limit = 2'b10;
    m2_accept_pair("std rule, 50% limit", 1'b0, 1'b0, 1'b0);
    m2_accept_pair("std rule, 50% limit", 1'b1, 1'b1, 1'b1);
    cfg_mux = `LK_MUX_SINGLE;
    cfg_local_limit = 2'b00;
    m2_settle(1'b0);
  endtask

  // Cut a latency-optimized unit: part 01 is the head, 10 the tail alone
  function automatic m2_unit_t m2_part(m2_unit_t u, logic [1:0] part);
    u.part = part;
    if (part == 2'b10) u.hdr = {(AllLanes / 2) {$urandom}};
    return u;
  endfunction

  // The tail of one unit and the head of the next in one beat
  function automatic m2_unit_t m2_join(m2_unit_t tail, m2_unit_t head);
    m2_unit_t u;
    u = head;
    u.part = 2'b11;
    for (int m = 0; m < MODULES; m++) begin
      u.data[m*DataW+DataW/2+:DataW/2] = tail.data[m*DataW+DataW/2+:DataW/2];
    end
    return u;
  endfunction

  function automatic m2_expect_t m2_tail(logic [AllLanes-1:0] lanes, logic [AllLanes-1:0] stacks);
    m2_expect_t ex;
    ex = m2_quiet();
    ex.lanes = lanes;
    ex.stacks = stacks;
    return ex;
  endfunction

  task automatic m2_lat_cases();
    m2_unit_t   a;
    m2_unit_t   b;
    m2_expect_t ex;
    phase_name = "two-module lat";
    $display("[%0d] two-module rules: latency-optimized halves", cycle);
    m2_link(`LK_FMT_LAT);
    stack_rx_open = 2'b11;
    stack_rx_consume = 2'b00;

    // Both first halves leave together, then both second halves
    a = m2_pair(m2_e, 1'b0, 1'b1, 8'd60, 3'd1, 3'd2, next_id++);
    ex = m2_halves(8'h33, 8'hF0, 8'd60, {3'd2, 3'd1});
    m2_step("lat first halves together", m2_part(a, 2'b01), ex);
    m2_next("lat second halves together", m2_part(a, 2'b10), m2_tail(8'hCC, 8'hF0));

    // A NOP slot: only module 0's halves leave
    b  = m2_blank();
    b  = m2_flit(b, 0, m2_pay(1'b1, NumSeq, m2_e, 3'd1), next_id++, 16'd0);
    b  = m2_flit(b, 1, m2_nop(NumAck, 8'd61, 3'd2), 0, 16'h0707);
    ex = m2_good(8'h0F, 8'h0F, 8'd61, {3'd2, 3'd1});
    m2_next("lat whole unit with a NOP slot", b, m2_full(ex, 2'b10, {16'h0707, 16'h0000}));
    m2_settle(1'b0);

    // Split, the NOP slot's second half stays out as well
    b  = m2_blank();
    b  = m2_flit(b, 0, m2_nop(NumSeq, m2_e, 3'd1), 0, 16'h0808);
    b  = m2_flit(b, 1, m2_pay(1'b0, NumAck, 8'd61, 3'd2), next_id++, 16'd0);
    ex = m2_halves(8'h30, 8'h00, 8'd61, {3'd2, 3'd1});
    ex = m2_full(ex, 2'b01, {16'h0000, 16'h0808});
    m2_step("lat split unit with a NOP slot", m2_part(b, 2'b01), ex);
    m2_next("lat split unit with a NOP slot", m2_part(b, 2'b10), m2_tail(8'hC0, 8'h00));
    m2_settle(1'b0);

    // A whole unit whose second half fails on module 1 releases only the
    // first halves and opens an episode
    a = m2_pair(m2_e, 1'b1, 1'b1, 8'd62, 3'd1, 3'd2, next_id++);
    b = a;
    b.ok[5] = 1'b0;
    ex = m2_halves(8'h33, 8'hFF, 8'd62, {3'd2, 3'd1});
    ex.episode = 1'b1;
    ex.nak = 1'b1;
    m2_step("lat whole unit, second half fails on module 1", b, ex);
    m2_settle(1'b1);
    ex = m2_good(8'hCC, 8'hFF, 8'd62, {3'd2, 3'd1});
    m2_next("lat whole replay delivers second halves", a, ex);
    m2_settle(1'b0);

    // A first half failing on module 1 holds back both first halves
    a = m2_pair(m2_e, 1'b0, 1'b1, 8'd62, 3'd1, 3'd2, next_id++);
    b = m2_part(a, 2'b01);
    b.ok[4] = 1'b0;
    m2_step("lat first half fails on module 1", b, m2_failed(2'b01, 1'b0, 8'd0, {3'd0, 3'd1}));
    m2_step("lat second halves dropped", m2_part(a, 2'b10), m2_lost_tails(1'b0));
    m2_settle(1'b1);

    // The replay releases both first halves and ends the episode; then a
    // second half fails on module 1 only, so neither second half leaves
    ex = m2_halves(8'h33, 8'hF0, 8'd62, {3'd2, 3'd1});
    m2_step("lat first halves together", m2_part(a, 2'b01), ex);
    b = m2_part(a, 2'b10);
    b.ok[5] = 1'b0;
    m2_step("lat second half fails on module 1", b, m2_lost_tails(1'b1));
    m2_settle(1'b1);

    // The replayed first halves are suppressed together and end the episode,
    // and both second halves follow
    ex = m2_halves(8'h00, 8'h00, 8'd62, {3'd2, 3'd1});
    m2_step("lat first halves suppressed", m2_part(a, 2'b01), ex);
    m2_next("lat second halves together", m2_part(a, 2'b10), m2_tail(8'hCC, 8'hF0));
    m2_settle(1'b0);

    // The same with module 0's second half failing, and the replay whole
    a  = m2_pair(m2_e, 1'b1, 1'b0, 8'd63, 3'd1, 3'd2, next_id++);
    ex = m2_halves(8'h33, 8'h0F, 8'd63, {3'd2, 3'd1});
    m2_step("lat first halves together", m2_part(a, 2'b01), ex);
    b = m2_part(a, 2'b10);
    b.ok[1] = 1'b0;
    m2_step("lat second half fails on module 0", b, m2_lost_tails(1'b1));
    m2_settle(1'b1);
    ex = m2_good(8'hCC, 8'h0F, 8'd63, {3'd2, 3'd1});
    m2_next("lat whole replay delivers second halves", a, ex);
    m2_settle(1'b0);

    // A tail and the next head in one beat, with the stacks swapped
    a  = m2_pair(m2_e, 1'b0, 1'b1, 8'd64, 3'd1, 3'd2, next_id++);
    b  = m2_pair(m2_e + 8'd1, 1'b1, 1'b0, 8'd65, 3'd3, 3'd4, next_id++);
    ex = m2_halves(8'h33, 8'hF0, 8'd64, {3'd2, 3'd1});
    m2_step("lat first halves together", m2_part(a, 2'b01), ex);
    ex = m2_halves(8'hFF, 8'hC3, 8'd65, {3'd4, 3'd3});
    m2_next("lat tail and head in one beat", m2_join(a, m2_part(b, 2'b01)), ex);
    m2_next("lat second halves together", m2_part(b, 2'b10), m2_tail(8'hCC, 8'h0F));
    m2_settle(1'b0);

    // A retrain loses the second halves; the replay suppresses both first halves
    a  = m2_pair(m2_e, 1'b0, 1'b1, 8'd66, 3'd1, 3'd2, next_id++);
    ex = m2_halves(8'h33, 8'hF0, 8'd66, {3'd2, 3'd1});
    m2_step("lat first halves together", m2_part(a, 2'b01), ex);
    retrain_left = 8;
    wait (!raw_active);
    wait (raw_active);
    wait_cycles(2);
    ex = m2_owes(m2_halves(8'h00, 8'hF0, 8'd66, {3'd2, 3'd1}), 1'b0);
    m2_step("lat first halves suppressed after a retrain", m2_part(a, 2'b01), ex);
    m2_next("lat second halves together", m2_part(a, 2'b10), m2_tail(8'hCC, 8'hF0));
    m2_settle(1'b0);

    // A closed receiver on module 1 refuses both first halves
    stack_rx_open = 2'b01;
    a = m2_pair(m2_e, 1'b0, 1'b1, 8'd67, 3'd1, 3'd2, next_id++);
    ex = m2_heard(2'b11, 1'b1, 8'd67, {3'd2, 3'd1});
    ex.refuse = 1'b1;
    m2_step("lat closed stack refuses the unit", m2_part(a, 2'b01), ex);
    m2_step("lat second halves dropped", m2_part(a, 2'b10), m2_tail(8'h00, 8'h00));
    stack_rx_open = 2'b11;
  endtask

  task automatic m2_68b_cases();
    m2_unit_t u;
    m2_unit_t v;
    m2_expect_t ex;
    int unsigned id;
    phase_name = "two-module 68b";
    $display("[%0d] two-module rules: 68B groups", cycle);
    m2_link(`LK_FMT_68B);
    stack_rx_open = 2'b11;
    stack_rx_consume = 2'b00;

    // Both groups carry the number; lanes keep their positions
    id = next_id++;
    u = m2_blank();
    u = m2_group(u, 0, 4'b1111, 4'b0101, m2_e, 8'd70, 3'd2, id, 16'd0);
    u = m2_group(u, 1, 4'b1111, 4'b1010, m2_e, 8'd71, 3'd3, id, 16'd0);
    m2_next("68b accept", u, m2_groups(8'hFF, 8'hA5, 8'd71, {3'd3, 3'd2}));

    // The number is module 0's; a group with NOP lanes returns its full count
    id = next_id++;
    u  = m2_blank();
    u  = m2_group(u, 0, 4'b0011, 4'b0000, m2_e, 8'd72, 3'd4, id, 16'h0C0C);
    u  = m2_group(u, 1, 4'b0110, 4'b0110, m2_e + 8'd5, 8'd72, 3'd5, id, 16'h0D0D);
    ex = m2_groups(8'h63, 8'h60, 8'd72, {3'd5, 3'd4});
    m2_next("68b number of module 0", u, m2_full(ex, 2'b11, {16'h0D0D, 16'h0C0C}));
    m2_settle(1'b0);

    // The ack comes from flit 3 of module 1, flit 3 of module 0, flit 1 of
    // module 1, flit 1 of module 0; each module's credit from its own group
    u = m2_blank();
    u = m2_group(u, 0, 4'b0000, 4'b0000, m2_e, 8'd0, 3'd0, 0, 16'h1111);
    u = m2_group(u, 1, 4'b0000, 4'b0000, m2_e, 8'd0, 3'd0, 0, 16'h2222);
    u.hdr[1*16+:16] = m2_nop(NumAck, 8'd81, 3'd1);
    u.hdr[3*16+:16] = m2_nop(NumAck, 8'd83, 3'd3);
    u.hdr[5*16+:16] = m2_nop(NumAck, 8'd85, 3'd5);
    u.hdr[7*16+:16] = m2_nop(NumAck, 8'd87, 3'd7);
    ex = m2_groups(8'h00, 8'h00, 8'd87, {3'd7, 3'd3});
    ex = m2_full(ex, 2'b11, {16'h2222, 16'h1111});
    m2_step("68b ack order, all good", u, ex);
    u.ok[7] = 1'b0;
    ex.slot_valid = 8'h7F;
    ex.episode = 1'b1;
    ex.nak = 1'b1;
    ex.ack_num = 8'd83;
    ex.credit_low = {3'd5, 3'd3};
    ex.full_valid = 2'b01;
    m2_step("68b ack order, flit 3 of module 1 failed", u, ex);
    m2_settle(1'b1);
    u.ok[3] = 1'b0;
    ex.slot_valid = 8'h77;
    ex.nak = 1'b0;
    ex.ack_num = 8'd85;
    ex.credit_low = {3'd5, 3'd1};
    ex.full_valid = 2'b00;
    m2_step("68b ack order, flits 3 failed", u, ex);
    u.ok[5] = 1'b0;
    ex.slot_valid = 8'h57;
    ex.ack_num = 8'd81;
    ex.credit_valid = 2'b01;
    m2_step("68b ack order, only flit 1 of module 0", u, ex);
    u.ok[1] = 1'b0;
    ex.slot_valid = 8'h55;
    ex.ack_valid = 1'b0;
    ex.credit_valid = 2'b00;
    m2_step("68b ack order, no ack", u, ex);
    u.ok = '1;
    u.hdr[7*16+:16] = m2_nop(NumSeq, 8'd87, 3'd7);
    ex.slot_valid = 8'hFF;
    ex.ack_valid = 1'b1;
    ex.ack_num = 8'd83;
    ex.credit_valid = 2'b11;
    ex.credit_low = {3'd7, 3'd3};
    ex.full_valid = 2'b11;
    m2_step("68b ack order, flit 3 of module 1 without an ack", u, ex);

    // One bad flit on module 1 fails the unit; module 0's full count stands
    id = next_id++;
    u = m2_blank();
    u = m2_group(u, 0, 4'b0011, 4'b0000, m2_e, 8'd90, 3'd1, id, 16'h0E0E);
    u = m2_group(u, 1, 4'b1111, 4'b0000, m2_e, 8'd91, 3'd2, id, 16'd0);
    v = u;
    v.ok[6] = 1'b0;
    ex = m2_groups(8'h00, 8'h00, 8'd91, {3'd2, 3'd1});
    ex = m2_full(ex, 2'b01, {16'h0000, 16'h0E0E});
    ex.slot_valid = 8'hBF;
    ex.episode = 1'b1;
    m2_step("68b CRC module 1 flit 2", v, ex);
    ex = m2_groups(8'hF3, 8'h00, 8'd91, {3'd2, 3'd1});
    m2_next("68b replay", u, m2_full(ex, 2'b01, {16'h0000, 16'h0E0E}));
    m2_settle(1'b0);

    // A closed receiver on one lane of module 1 refuses the whole unit; a
    // consumed one drops only its lanes
    stack_rx_open = 2'b01;
    id = next_id++;
    u = m2_blank();
    u = m2_group(u, 0, 4'b1111, 4'b0000, m2_e, 8'd92, 3'd1, id, 16'd0);
    u = m2_group(u, 1, 4'b1111, 4'b0010, m2_e, 8'd92, 3'd2, id, 16'd0);
    ex = m2_groups(8'h00, 8'h00, 8'd92, {3'd2, 3'd1});
    ex.refuse = 1'b1;
    m2_step("68b closed stack refuses the unit", u, ex);
    stack_rx_consume = 2'b10;
    m2_next("68b consumed stack", u, m2_groups(8'hDF, 8'h20, 8'd92, {3'd2, 3'd1}));
    stack_rx_open = 2'b11;
    stack_rx_consume = 2'b00;
    m2_settle(1'b0);

    // Static alternation runs across the module boundary and across units
    cfg_mux = `LK_MUX_STATIC;
    m2_68b_rule("68b rule", 8'b0101_0101, 8'hFF, 1'b0);
    m2_68b_rule("68b rule", 8'b0101_0101, 8'hFF, 1'b0);
    m2_68b_rule("68b rule at the module boundary", 8'b1010_0101, 8'hFF, 1'b1);
    m2_68b_rule("68b rule across units", 8'b0101_0101, 8'hFF, 1'b1);
    m2_68b_rule("68b rule, NOP lanes separate", 8'b0101_0101, 8'hF7, 1'b0);
    m2_68b_rule("68b rule, NOP lanes separate", 8'b0101_0101, 8'h7F, 1'b0);
    m2_68b_rule("68b rule, NOP lanes separate", 8'b0101_0101, 8'hFF, 1'b0);
    cfg_mux = `LK_MUX_SINGLE;
    m2_settle(1'b0);

    // A gap is judged on module 0's number, whatever module 1's group says
    id = next_id++;
    u = m2_blank();
    u = m2_group(u, 0, 4'b1111, 4'b0000, m2_e + 8'd2, 8'd94, 3'd1, id, 16'd0);
    u = m2_group(u, 1, 4'b1111, 4'b0000, m2_e, 8'd94, 3'd2, id, 16'd0);
    ex = m2_groups(8'h00, 8'h00, 8'd94, {3'd2, 3'd1});
    ex.episode = 1'b1;
    ex.nak = 1'b1;
    ex.gap = 1'b1;
    m2_step("68b gap on module 0's number", u, ex);
    m2_settle(1'b1);
    u = m2_group(u, 0, 4'b1111, 4'b0000, m2_e, 8'd94, 3'd1, id, 16'd0);
    m2_next("68b replay", u, m2_groups(8'hFF, 8'h00, 8'd94, {3'd2, 3'd1}));
    m2_settle(1'b0);
  endtask

  // Raw format: a beat of both modules goes to the one stack, unnumbered
  task automatic m2_raw_cases();
    m2_unit_t   u;
    m2_expect_t ex;
    phase_name = "two-module raw";
    $display("[%0d] two-module rules: raw format", cycle);
    m2_link(`LK_FMT_RAW, 1'b0, 2'b10);
    u = m2_blank();
    for (int lane = 0; lane < AllLanes; lane++) begin
      u.data[lane*LaneW+:LaneW] = lane_pattern(next_id, lane, 1'b1);
    end
    next_id++;
    ex = m2_flits(2'b11);
    ex.lanes = 8'hFF;
    ex.stacks = 8'hFF;
    m2_step("raw beat", u, ex);
  endtask

  // One good unit of two groups with the given lane stacks and payload lanes
  task automatic m2_68b_rule(string name, logic [7:0] stacks, logic [7:0] pay, bit ue);
    m2_unit_t u;
    m2_expect_t ex;
    int unsigned id;
    id = next_id++;
    u = m2_blank();
    u = m2_group(u, 0, pay[3:0], stacks[3:0], m2_e, 8'd93, 3'd1, id, 16'd0);
    u = m2_group(u, 1, pay[7:4], stacks[7:4], m2_e, 8'd93, 3'd2, id, 16'd0);
    ex = m2_groups(pay, stacks & pay, 8'd93, {3'd2, 3'd1});
    ex = m2_full(ex, {pay[7:4] != 4'hF, pay[3:0] != 4'hF}, '0);
    ex.ue = ue;
    m2_next(name, u, ex);
  endtask

  task automatic two_module_rules();
    string rows[];
    m2_std_cases();
    m2_lat_cases();
    m2_68b_cases();
    m2_raw_cases();
    foreach (m2_cases[row])
      $display("  two-module case %-50s checked %0d times", row, m2_cases[row]);
    rows = '{
        "std accept",
        "std NOP on module 1",
        "std NOP on module 0",
        "std CRC module 0",
        "std CRC module 1",
        "std CRC both modules",
        "std reserved type module 1",
        "std duplicate",
        "std gap",
        "std number header with ack",
        "std NOP unit, module 1 failed",
        "std closed stack refuses the unit",
        "std consumed stack",
        "std rule inside a unit",
        "std rule across units",
        "lat first halves together",
        "lat second half fails on module 1",
        "lat first halves suppressed",
        "lat first halves suppressed after a retrain",
        "lat tail and head in one beat",
        "lat split unit with a NOP slot",
        "lat whole unit, second half fails on module 1",
        "lat closed stack refuses the unit",
        "68b ack order, no ack",
        "68b CRC module 1 flit 2",
        "68b closed stack refuses the unit",
        "68b rule at the module boundary",
        "68b rule across units",
        "68b gap on module 0's number",
        "raw beat"
    };
    foreach (rows[k])
      if (!m2_cases.exists(rows[k])) fail($sformatf("two-module case %s not run", rows[k]));
  endtask

  task automatic require(string what, int count);
    string padded;
    padded = what;
    while (padded.len() < 40) padded = {padded, " "};
    if (count == 0) fail($sformatf("scenario never happened: %s", what));
    else $display("  %s %0d", padded, count);
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("tb_rxretry: receive retry stage, %0d module(s)", MODULES);
    phase_name = "reset";
    set_defaults();
    partner_ack = 8'd0;
    partner_nak = 1'b0;
    partner_credit = 16'd0;
    reset_models();

    // Reset, then check the outputs from the first cycle after it
    ctl_rst = 1'b1;
    wait_cycles(4);
    ctl_rst = 1'b0;

    // Two modules: directed cases only
    if (MODULES > 1) begin
      two_module_rules();
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED (%0d errors)", errors);
      $finish;
    end

    link_reset(`LK_FMT_STD, 1'b1, 2'b11);

    // Standard 256B format
    set_defaults();
    run_phase("std clean", 3000);
    inject_boundaries();

    set_defaults();
    pm_crc = 15;
    pm_drop = 10;
    pm_reserved = 2;
    p_rev_loss = 15;
    replay_threshold = 90;
    run_phase("std errors and duplicates", 8000);

    set_defaults();
    pm_crc = 40;
    p_send = 70;
    p_rev_loss = 5;
    rev_latency = 30;
    run_phase("std NAK during replay", 8000);

    set_defaults();
    pm_crc = 5;
    pt_retrain = 20;
    p_rev_loss = 10;
    run_phase("std retrain", 8000);

    set_defaults();
    pt_close = 15;
    pm_crc   = 3;
    run_phase("std closed stacks", 8000);

    link_reset(`LK_FMT_STD, 1'b1, 2'b11);
    set_defaults();
    consume_set = 2'b10;
    pm_crc = 5;
    run_phase("std stack 1 consumed", 4000);

    // Latency-optimized halves
    link_reset(`LK_FMT_LAT, 1'b1, 2'b11);
    set_defaults();
    p_split   = 30;
    p_realign = 25;
    run_phase("lat clean halves", 4000);

    set_defaults();
    p_split = 40;
    p_realign = 20;
    pm_crc = 20;
    pm_drop = 5;
    pm_reserved = 2;
    p_rev_loss = 10;
    p_retrain_half = 3;
    pt_retrain = 5;
    replay_threshold = 120;
    run_phase("lat errors, halves and retrains", 12000);

    set_defaults();
    p_split = 40;
    p_realign = 20;
    pt_close = 15;
    pm_crc = 5;
    run_phase("lat closed stacks", 6000);

    first_half_rule();

    link_reset(`LK_FMT_LATSPARE, 1'b1, 2'b11);
    set_defaults();
    p_split = 50;
    p_realign = 10;
    pm_crc = 10;
    consume_set = 2'b01;
    run_phase("latspare stack 0 consumed", 4000);

    // 68B groups
    link_reset(`LK_FMT_68B, 1'b1, 2'b11);
    set_defaults();
    p_all_nop = 15;
    run_phase("68b clean", 3000);

    set_defaults();
    p_all_nop = 15;
    pm_crc = 10;
    pm_drop = 10;
    pm_reserved = 2;
    p_rev_loss = 10;
    pt_retrain = 5;
    replay_threshold = 100;
    run_phase("68b errors", 10000);

    set_defaults();
    p_all_nop = 10;
    pt_close = 15;
    pm_crc = 3;
    run_phase("68b closed stacks", 6000);

    link_reset(`LK_FMT_68B, 1'b1, 2'b11);
    set_defaults();
    p_all_nop = 10;
    consume_set = 2'b10;
    pm_crc = 5;
    run_phase("68b stack 1 consumed", 4000);

    // Raw format: single stack, no numbering, closed receivers ignored
    link_reset(`LK_FMT_RAW, 1'b0, 2'b10);
    set_defaults();
    stack_mix = 2'b10;
    pt_close  = 30;
    run_phase("raw stack 1", 2000);

    link_reset(`LK_FMT_RAW, 1'b0, 2'b01);
    set_defaults();
    stack_mix = 2'b01;
    run_phase("raw stack 0", 1000);

    // Reset in mid-traffic; the outputs are checked against cleared models
    link_reset(`LK_FMT_STD, 1'b1, 2'b11);
    set_defaults();
    phase_name = "reset in traffic";
    $display("[%0d] phase %s", cycle, phase_name);
    new_traffic = 1'b1;
    errors_on = 1'b1;
    pm_crc = 10;
    wait_cycles(500);
    ctl_link_up = 1'b0;
    ctl_rst = 1'b1;
    wait_cycles(3);
    ctl_rst = 1'b0;
    new_traffic = 1'b0;
    errors_on = 1'b0;
    link_reset(`LK_FMT_STD, 1'b1, 2'b11);
    set_defaults();
    pm_crc = 10;
    run_phase("std after reset", 3000);

    $display("Scenarios:");
    require("flits, halves and lanes delivered", n_delivered);
    require("error episodes", n_episodes);
    require("NAKs reported sent", n_naks_sent);
    require("NAKs taken by a unit", n_naks_sampled);
    require("episodes sharing a NAK already taken", n_shared_naks);
    require("NAKs offered again for a later episode", n_renewed_naks);
    require("CRC failures injected", n_crc_errors);
    require("reserved types injected", n_reserved);
    require("slots dropped", n_drops);
    require("duplicates", n_dups);
    require("sequence gaps", n_gaps);
    require("units refused for a closed stack", n_refused);
    require("units consumed", n_consumed);
    require("first halves released", n_releases);
    require("first halves released in an episode", n_episode_releases);
    require("second halves failed after release", n_tail_fail_after_release);
    require("tail and next head in one unit", n_combined);
    require("tails alone", n_lone_tails);
    require("retrains", n_retrains);
    require("retrains with a released first half", n_retrain_marker);
    require("NAKs during a replay", n_nak_in_replay);
    require("timer replays", n_timer_replays);
    require("68B groups without payload", n_all_nop);
    require("68B groups with two stacks", n_mixed_groups);
    require("partner acks passed on", n_partner_acks);
    require("full credit counts passed on", n_credit_full);
    require("raw beats", n_raw_beats);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
