// Transmit retry checker

module lk_txretry_chk #(
    parameter MODULES = 1
) (
    input logic        clk,
    input logic        rst,
    input logic        raw_reset_seen,
    input logic        retry_on,
    input logic        fmt_68b,
    input logic        ram_ce,
    input logic        ram_we,
    input logic [ 5:0] ram_addr,
    input logic        take_unit,
    input logic [ 7:0] next_seq,
    input logic [ 7:0] una,
    input logic [ 7:0] acked,
    input logic [ 6:0] win_used,
    input logic        progress,
    input logic [ 7:0] rx_ack_num,
    input logic        emit_unit,
    input logic [ 5:0] rp_ptr,
    input logic        t2_load,
    input logic        t2_valid,
    input logic        t2_unit,
    input logic [ 7:0] t2_seq,
    input logic        t2_explicit,
    input logic        raw_active,
    input logic        replay_start,
    input logic        resume,
    input logic [ 7:0] una_next,
    input logic        emit_trail,
    input logic        trail_near,
    input logic        do_skip,
    input logic [ 7:0] rp_seq,
    input logic        t1_valid,
    input logic        unit_phase,
    input logic        load_t2,
    input logic        emit_nop,
    input logic        charge_valid,
    input logic [ 5:0] charge_chunks,
    input logic [ 3:0] first_ram_ce,
    input logic [ 3:0] first_ram_we,
    input logic [23:0] first_ram_addr,
    input logic [75:0] first_copies,
    input logic [ 3:0] last_ram_ce,
    input logic [ 3:0] last_ram_we,
    input logic [23:0] last_ram_addr,
    input logic [75:0] last_copies
);

  localparam int WINDOW = 64;
  localparam int FLIT_CHUNKS = 16;
  localparam int GROUP_CHUNKS = 17;

  // Shadow the replay entries of unacknowledged units
  logic [WINDOW-1:0] owned_reg;
  logic [7:0] assign_reg;
  logic [7:0] last_sent_reg;
  logic last_sent_valid_reg;
  logic live_reg;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      owned_reg  <= '0;
      assign_reg <= 8'd0;
    end else begin
      for (int step = 0; step < WINDOW; step++) begin
        if (progress && (8'(step) < 8'(rx_ack_num - acked))) begin
          owned_reg[6'(acked+8'd1+8'(step))] <= 1'b0;
        end
      end
      if (take_unit) begin
        owned_reg[next_seq[5:0]] <= 1'b1;
        assign_reg <= assign_reg + 8'd1;
      end
    end
  end

  // Start checking once a reset has been seen
  always_ff @(posedge clk) begin
    live_reg <= !rst;
  end

  // Follow the payload numbers that leave T2
  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen || !raw_active) begin
      last_sent_valid_reg <= 1'b0;
    end else if (t2_load && t2_valid && t2_unit) begin
      last_sent_valid_reg <= 1'b1;
      last_sent_reg <= t2_seq;
    end
  end

  // Window and ownership
  a_window :
  assert property (@(posedge clk) disable iff (rst) win_used <= 7'(WINDOW))
  else $error("lk_txretry: more than 64 units unacknowledged");

  a_window_count :
  assert property (@(posedge clk) disable iff (rst || !live_reg) win_used == 7'(next_seq - una))
  else $error("lk_txretry: window count does not match the sequence numbers");

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (rst) ram_ce && ram_we |-> !owned_reg[ram_addr])
  else $error("lk_txretry: RAM write to the entry of an unacknowledged unit");

  a_in_order :
  assert property (@(posedge clk) disable iff (rst || !live_reg) take_unit |-> next_seq == assign_reg)
  else $error("lk_txretry: sequence number assigned out of order");

  // A replayed unit reads the entry presented in the cycle before
  a_replay_read :
  assert property (@(posedge clk) disable iff (rst) emit_unit |-> $past(
      ram_ce && !ram_we
  ) && ($past(
      ram_addr
  ) == rp_ptr) && owned_reg[rp_ptr])
  else $error("lk_txretry: replayed unit without its RAM read");

  // T1 is empty in the unit phase of a replay, where the RAM data goes to T2
  a_t1_outside_unit :
  assert property (@(posedge clk) disable iff (rst) t1_valid |-> !unit_phase)
  else $error("lk_txretry: T1 word in the unit phase of a replay");

  // A flit that carries an ack has the previous payload flit's number plus one
  a_implicit_next :
  assert property (@(posedge clk) disable iff (rst)
      t2_load && t2_valid && t2_unit && !t2_explicit && retry_on |->
      last_sent_valid_reg && (t2_seq == last_sent_reg + 8'd1))
  else $error("lk_txretry: implicit number is not the previous one plus one");

  a_68b_explicit :
  assert property (@(posedge clk) disable iff (rst) t2_valid && t2_unit && fmt_68b && retry_on |->
      t2_explicit)
  else $error("lk_txretry: 68B group without an explicit number");

  // Every numbered unit of two modules carries its own number
  if (MODULES > 1) begin : g_two_modules
    a_unit_explicit :
    assert property (@(posedge clk) disable iff (rst) t2_valid && t2_unit && retry_on |->
        t2_explicit)
    else $error("lk_txretry: unit of two modules without an explicit number");
  end

  // Every word is charged its 16-byte chunks over all modules
  a_charge :
  assert property (@(posedge clk) disable iff (rst) charge_valid |->
      int'(charge_chunks) == (fmt_68b ? GROUP_CHUNKS : FLIT_CHUNKS) * MODULES)
  else $error("lk_txretry: charge of %0d chunks", charge_chunks);

  // A sequencer load of T2 carries a NOP or a unit
  // The load leaves out the pointer, which only picks between the two.
  a_sequencer_word :
  assert property (@(posedge clk) disable iff (rst) load_t2 && !t1_valid |-> emit_unit || emit_nop)
  else $error("lk_txretry: T2 loaded by the sequencer without a word");

  // Every new unit is written at its own entry, with room in the window
  a_ram_write :
  assert property (@(posedge clk) disable iff (rst)
      take_unit |-> ram_ce && ram_we && (ram_addr == next_seq[5:0]) && (win_used < 7'(WINDOW)))
  else $error("lk_txretry: new unit not written at its own entry");

  // A replay runs from the oldest unacknowledged unit to the newest, one unit after the other
  // The sequencer jumps ahead only past units acknowledged meanwhile.
  logic [7:0] replay_next_reg;
  logic replay_want_acked;
  logic [7:0] replay_want;

  assign replay_want_acked = 8'(replay_next_reg - una) > 8'(next_seq - una);
  assign replay_want = replay_want_acked ? una : replay_next_reg;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on) begin
      replay_next_reg <= 8'd0;
    end else if (replay_start || resume) begin
      replay_next_reg <= una_next;
    end else if (emit_unit) begin
      replay_next_reg <= rp_seq + 8'd1;
    end else if (do_skip) begin
      replay_next_reg <= una;
    end
  end

  a_replay_order :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !retry_on)
      emit_unit |-> (rp_seq == replay_want) && (8'(rp_seq - una) < 8'(next_seq - una)))
  else $error("lk_txretry: replayed unit out of order or already acknowledged");

  a_replay_end :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !retry_on)
      emit_trail |-> (replay_next_reg == next_seq))
  else $error("lk_txretry: replay ended before the newest unit");

  a_replay_skip :
  assert property (@(posedge clk) disable iff (rst || raw_reset_seen || !retry_on)
      do_skip |-> replay_want_acked)
  else $error("lk_txretry: replay skipped an unacknowledged unit");

  // Follow the trailing NOP of a replay. It is sent again in 68B with parity while the stream end
  // is within two groups of a block, so a second one before the next unit is a repeat. The repeat
  // runs from a trailing NOP sent near a block to the one sent clear of it.
  logic trail_reg;
  logic repeat_reg;
  logic repeating_reg;

  always_ff @(posedge clk) begin
    if (rst || raw_reset_seen || !retry_on || emit_unit || replay_start || resume || take_unit) begin
      trail_reg     <= 1'b0;
      repeat_reg    <= 1'b0;
      repeating_reg <= 1'b0;
    end else if (emit_trail) begin
      trail_reg     <= 1'b1;
      repeat_reg    <= trail_reg;
      repeating_reg <= trail_near;
    end
  end

  c_trail_repeat :
  cover property (@(posedge clk) disable iff (rst) fmt_68b && emit_trail && trail_reg);
  c_trail_repeat_ack :
  cover property (@(posedge clk) disable iff (rst) fmt_68b && repeat_reg && progress);
  c_trail_repeat_replay_start :
  cover property (@(posedge clk) disable iff (rst) fmt_68b && repeating_reg && replay_start);

  // Count the replay starts during a repeat for the tests that must reach them
  logic [31:0] trail_restart_hits;

  always_ff @(posedge clk) begin
    if (rst) begin
      trail_restart_hits <= '0;
    end else if (fmt_68b && repeating_reg && replay_start) begin
      trail_restart_hits <= trail_restart_hits + 32'd1;
    end
  end

  // The RAM ports of the first and the last slice must present the same
  // enables and address as port 0 of the first, and their register copies the
  // numbers of the control.
  for (genvar port = 0; port < 4; port++) begin : g_port
    a_port_alike :
    assert property (@(posedge clk) disable iff (rst || !live_reg)
      (first_ram_ce[port] == ram_ce) && (first_ram_we[port] == ram_we) &&
      (first_ram_addr[port*6+:6] == ram_addr) && (last_ram_ce[port] == ram_ce) &&
      (last_ram_we[port] == ram_we) && (last_ram_addr[port*6+:6] == ram_addr))
    else $error("lk_txretry: RAM port %0d of a slice differs from port 0", port);

    a_copies_alike :
    assert property (@(posedge clk) disable iff (rst || !live_reg)
      (first_copies[port*19+:19] == {retry_on, next_seq[5:0], una[5:0], rp_ptr}) &&
      (last_copies[port*19+:19] == {retry_on, next_seq[5:0], una[5:0], rp_ptr}))
    else $error("lk_txretry: register copies of RAM port %0d of a slice differ", port);
  end

  c_window_full :
  cover property (@(posedge clk) disable iff (rst) win_used == 7'(WINDOW));
  c_replay_unit :
  cover property (@(posedge clk) disable iff (rst) emit_unit);

endmodule

bind lk_txretry lk_txretry_chk #(
    .MODULES(MODULES)
) u_lk_txretry_chk (
    .clk(clk),
    .rst(rst),
    .raw_reset_seen(raw_reset_seen),
    .retry_on(u_ctl.retry_on),
    .fmt_68b(u_ctl.fmt_68b),
    .ram_ce(g_module[0].u_slice.g_port[0].ram_ce),
    .ram_we(g_module[0].u_slice.g_port[0].ram_we),
    .ram_addr(g_module[0].u_slice.g_port[0].ram_addr),
    .take_unit(u_ctl.take_unit),
    .next_seq(u_ctl.next_seq_reg),
    .una(u_ctl.una_reg),
    .acked(u_ctl.acked_reg),
    .win_used(u_ctl.win_used_reg),
    .progress(u_ctl.progress),
    .rx_ack_num(rx_ack_num),
    .emit_unit(u_ctl.emit_unit),
    .rp_ptr(u_ctl.rp_ptr_reg[5:0]),
    .t2_load(u_ctl.charge_valid_reg),
    .t2_valid(u_ctl.t2_valid_reg),
    .t2_unit(u_ctl.t2_unit_reg),
    .t2_seq(u_ctl.t2_seq_reg),
    .t2_explicit(u_ctl.t2_explicit_reg),
    .raw_active(raw_active),
    .replay_start(u_ctl.replay_start),
    .resume(u_ctl.resume),
    .una_next(u_ctl.una_next),
    .emit_trail(u_ctl.emit_trail),
    .trail_near(trail_near),
    .do_skip(u_ctl.do_skip),
    .rp_seq(u_ctl.rp_ptr_reg),
    .t1_valid(t1_valid),
    .unit_phase(u_ctl.phase_reg == 2'd3),
    .load_t2(u_ctl.load_t2),
    .emit_nop(u_ctl.emit_nop),
    .charge_valid(u_ctl.charge_valid_reg),
    .charge_chunks(6'(u_ctl.charge_chunks_reg)),
    .first_ram_ce({
      g_module[0].u_slice.g_port[3].ram_ce,
      g_module[0].u_slice.g_port[2].ram_ce,
      g_module[0].u_slice.g_port[1].ram_ce,
      g_module[0].u_slice.g_port[0].ram_ce
    }),
    .first_ram_we({
      g_module[0].u_slice.g_port[3].ram_we,
      g_module[0].u_slice.g_port[2].ram_we,
      g_module[0].u_slice.g_port[1].ram_we,
      g_module[0].u_slice.g_port[0].ram_we
    }),
    .first_ram_addr({
      g_module[0].u_slice.g_port[3].ram_addr,
      g_module[0].u_slice.g_port[2].ram_addr,
      g_module[0].u_slice.g_port[1].ram_addr,
      g_module[0].u_slice.g_port[0].ram_addr
    }),
    .first_copies({
      g_module[0].u_slice.g_port[3].retry_on_reg,
      g_module[0].u_slice.g_port[3].next_seq_reg,
      g_module[0].u_slice.g_port[3].una_reg,
      g_module[0].u_slice.g_port[3].rp_ptr_reg,
      g_module[0].u_slice.g_port[2].retry_on_reg,
      g_module[0].u_slice.g_port[2].next_seq_reg,
      g_module[0].u_slice.g_port[2].una_reg,
      g_module[0].u_slice.g_port[2].rp_ptr_reg,
      g_module[0].u_slice.g_port[1].retry_on_reg,
      g_module[0].u_slice.g_port[1].next_seq_reg,
      g_module[0].u_slice.g_port[1].una_reg,
      g_module[0].u_slice.g_port[1].rp_ptr_reg,
      g_module[0].u_slice.g_port[0].retry_on_reg,
      g_module[0].u_slice.g_port[0].next_seq_reg,
      g_module[0].u_slice.g_port[0].una_reg,
      g_module[0].u_slice.g_port[0].rp_ptr_reg
    }),
    .last_ram_ce({
      g_module[MODULES-1].u_slice.g_port[3].ram_ce,
      g_module[MODULES-1].u_slice.g_port[2].ram_ce,
      g_module[MODULES-1].u_slice.g_port[1].ram_ce,
      g_module[MODULES-1].u_slice.g_port[0].ram_ce
    }),
    .last_ram_we({
      g_module[MODULES-1].u_slice.g_port[3].ram_we,
      g_module[MODULES-1].u_slice.g_port[2].ram_we,
      g_module[MODULES-1].u_slice.g_port[1].ram_we,
      g_module[MODULES-1].u_slice.g_port[0].ram_we
    }),
    .last_ram_addr({
      g_module[MODULES-1].u_slice.g_port[3].ram_addr,
      g_module[MODULES-1].u_slice.g_port[2].ram_addr,
      g_module[MODULES-1].u_slice.g_port[1].ram_addr,
      g_module[MODULES-1].u_slice.g_port[0].ram_addr
    }),
    .last_copies({
      g_module[MODULES-1].u_slice.g_port[3].retry_on_reg,
      g_module[MODULES-1].u_slice.g_port[3].next_seq_reg,
      g_module[MODULES-1].u_slice.g_port[3].una_reg,
      g_module[MODULES-1].u_slice.g_port[3].rp_ptr_reg,
      g_module[MODULES-1].u_slice.g_port[2].retry_on_reg,
      g_module[MODULES-1].u_slice.g_port[2].next_seq_reg,
      g_module[MODULES-1].u_slice.g_port[2].una_reg,
      g_module[MODULES-1].u_slice.g_port[2].rp_ptr_reg,
      g_module[MODULES-1].u_slice.g_port[1].retry_on_reg,
      g_module[MODULES-1].u_slice.g_port[1].next_seq_reg,
      g_module[MODULES-1].u_slice.g_port[1].una_reg,
      g_module[MODULES-1].u_slice.g_port[1].rp_ptr_reg,
      g_module[MODULES-1].u_slice.g_port[0].retry_on_reg,
      g_module[MODULES-1].u_slice.g_port[0].next_seq_reg,
      g_module[MODULES-1].u_slice.g_port[0].una_reg,
      g_module[MODULES-1].u_slice.g_port[0].rp_ptr_reg
    })
);

