// Retimer credit proof

module lk_txcredit_prop (
    input logic clk,
    input logic rst,
    input logic cfg_valid,
    input logic cfg_retimer,
    input logic [8:0] cfg_credits,
    input logic raw_active,
    input logic fmt_68b,
    input logic hold,
    input logic replay_busy,
    input logic want_issue,
    input logic want_fill,
    input logic want_replay,
    input logic word_aligned,
    input logic [2:0] free_credits,
    input logic report_low,
    input logic report_full
);

  localparam CHUNK_SHIFT = 4;

  logic credit_ok;
  logic fill_ok;
  logic word_to_t2;
  logic t1_valid_next;
  logic charge_valid;
  logic [4:0] charge_chunks;
  logic rx_credit_valid;
  logic [2:0] rx_credit_low;
  logic rx_credit_full_valid;
  logic [15:0] rx_credit_full;

  lk_txcredit u_dut (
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

  // Start in reset
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (rst);
  end

  // Keep the configuration of the last cycle
  logic cfg_valid_q;
  logic raw_active_q;
  logic cfg_retimer_q;
  logic [8:0] cfg_credits_q;
  logic fmt_q;

  always_ff @(posedge clk) begin
    cfg_valid_q   <= cfg_valid && !rst;
    raw_active_q  <= raw_active && !rst;
    cfg_retimer_q <= cfg_retimer;
    cfg_credits_q <= cfg_credits;
    fmt_q         <= fmt_68b;
  end

  // Hold the configuration while it is valid, and clear it while not
  always_comb begin
    if (!cfg_valid) begin
      assume (!cfg_retimer);
      assume (cfg_credits == 9'd0);
    end
    if (started && cfg_valid && cfg_valid_q) begin
      assume (cfg_retimer == cfg_retimer_q);
      assume (cfg_credits == cfg_credits_q);
      assume (fmt_68b == fmt_q);
    end
  end

  // Model the word pipeline in front of the counter
  // A word enters T1 only with credit_ok, or as a FILL word with fill_ok, which may use the
  // reserve. A replay word goes straight to T2, only with credit_ok. A word is charged in the
  // cycle after it enters T2. No word issues in the cycle that the configuration arrives in,
  // because the registered grants of that cycle were computed before cfg_retimer rose. Nothing
  // issues while the raw interface is down, and the words on the way are then lost uncharged.
  logic live;
  logic t1_q;
  logic charge_q;
  logic issue_credited;
  logic issue_fill;
  logic emit_replay;
  logic load_t2;
  logic [4:0] cost;

  assign live = started && !rst && cfg_valid && cfg_valid_q && raw_active;
  assign cost = fmt_68b ? 5'd17 : 5'd16;
  assign issue_credited = live && !hold && !replay_busy && want_issue && credit_ok;
  assign issue_fill = live && !hold && !replay_busy && want_fill && !issue_credited && fill_ok;
  assign emit_replay = live && !hold && !t1_q && replay_busy && want_replay && credit_ok;
  assign load_t2 = (!hold && t1_q) || emit_replay;
  assign word_to_t2 = live && !hold && (t1_q || (replay_busy && credit_ok));
  assign t1_valid_next = live && (hold ? t1_q : (issue_credited || issue_fill));
  assign charge_valid = charge_q;
  assign charge_chunks = cost;

  // Model the partner
  // The debt is every charged chunk not yet returned in a report. Of it, the partner may free
  // any part, a credit of 16 chunks at a time, and reports its cumulative count of freed credits in full or modulo 8. While the raw interface
  // is down the partner empties its buffer and restarts its count at zero.
  logic [15:0] debt_q;
  logic [15:0] unreported_q;
  logic [15:0] freed_q;
  logic [15:0] debt_next;
  logic [15:0] initial_units;
  logic [15:0] unreported_units;
  logic report;

  assign initial_units = {3'd0, cfg_credits, 4'd0};
  assign unreported_units = unreported_q << CHUNK_SHIFT;
  assign report = report_low || report_full;
  assign rx_credit_valid = live && report_low;
  assign rx_credit_low = freed_q[2:0];
  assign rx_credit_full_valid = live && report_full;
  assign rx_credit_full = freed_q;
  assign debt_next = debt_q + (charge_valid ? {11'd0, cost} : 16'd0) -
      ((live && report) ? unreported_units : 16'd0);

  always_comb begin
    if (started && !rst) begin
      assume ((unreported_units + {9'd0, free_credits, 4'd0}) <= debt_q);
      if (report_low && !report_full) assume (unreported_q <= 16'd7);
      if (!cfg_retimer) assume (free_credits == 3'd0);
    end
  end

  // Follow the report that the counter has registered but not yet taken
  logic [15:0] in_flight_q;

  always_ff @(posedge clk) begin
    if (rst || !cfg_valid || !raw_active) in_flight_q <= 16'd0;
    else in_flight_q <= (live && report) ? unreported_q : 16'd0;
  end

  always_ff @(posedge clk) begin
    if (rst || !cfg_valid || !raw_active) begin
      t1_q         <= 1'b0;
      charge_q     <= 1'b0;
      debt_q       <= 16'd0;
      unreported_q <= 16'd0;
      freed_q      <= 16'd0;
    end else begin
      t1_q         <= t1_valid_next;
      charge_q     <= load_t2;
      debt_q       <= debt_next;
      unreported_q <= ((live && report) ? 16'd0 : unreported_q) + {13'd0, free_credits};
      freed_q      <= freed_q + {13'd0, free_credits};
    end
  end

  // Note a cycle with nothing owed and no word on the way
  logic quiet_q;
  logic quiet;

  assign quiet = cfg_valid && cfg_valid_q && raw_active && !t1_q && !t1_valid_next && !charge_q &&
      !replay_busy && (debt_q == 16'd0) && (in_flight_q == 16'd0);

  always_ff @(posedge clk) quiet_q <= !rst && quiet;

  // Note a cycle whose count is settled
  // With no word on the way and no report in flight, the counter holds exactly the chunks that
  // the partner has not taken, so the next grants follow from the debt alone. This shows that no
  // credit is lost and that only one FILL word is kept back.
  logic settled;
  logic settled_q;
  logic settled_aligned_q;
  logic [4:0] settled_cost_q;
  logic [15:0] settled_avail_q;

  assign settled = live && cfg_retimer && !t1_q && !t1_valid_next && !charge_q && !word_to_t2 &&
      (in_flight_q == 16'd0);

  always_ff @(posedge clk) begin
    settled_q         <= !rst && settled;
    settled_aligned_q <= word_aligned;
    settled_cost_q    <= cost;
    settled_avail_q   <= initial_units - debt_q;
  end

  // Check the count
  logic loaded;
  logic [15:0] reserve;
  logic [15:0] need_one;

  // Keep one FILL word of the format in reserve
  assign loaded   = cfg_valid && cfg_valid_q && cfg_retimer;
  assign reserve  = {11'd0, cost};
  assign need_one = reserve + {11'd0, cost};

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      if (loaded) begin
        assert (debt_q <= initial_units);
        assert (!u_dut.sum[15]);
        assert (!u_dut.sum_over);
        assert (!u_dut.full_valid_reg || u_dut.full_ok);
        assert ({3'd0, u_dut.units_reg} <= initial_units);
        if (quiet_q && (initial_units >= need_one)) assert (credit_ok);
      end
      if (cfg_valid && cfg_valid_q && !cfg_retimer) assert (credit_ok);
      if (settled_q) begin
        assert (fill_ok == (settled_avail_q >= {11'd0, settled_cost_q}));
        assert (credit_ok == (settled_avail_q >= (settled_aligned_q ? {11'd0, settled_cost_q} :
                                                  {10'd0, settled_cost_q, 1'b0})));
      end
    end
  end

  // Note a grant that leaves out the reserve
  // The arbiter says whether the next word ends on a beat boundary. Whatever it says, each word
  // must still be paid for.
  logic aligned_grant_q;

  always_ff @(posedge clk) begin
    aligned_grant_q <= word_aligned && !word_to_t2 && !charge_valid && !t1_valid_next;
  end

  // Strengthen the induction
  // The counter and the partner's debt add up to the advertised credits. Words on the way are
  // paid for. While fill_ok is high one more word fits, and while credit_ok is high one more
  // word and the reserve fit.
  logic [15:0] pending;
  logic [15:0] avail;

  assign pending = (charge_q ? {11'd0, cost} : 16'd0) + (t1_q ? {11'd0, cost} : 16'd0);
  assign avail   = initial_units - debt_q - pending;

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      assert (u_dut.config_seen_reg == cfg_valid_q);
      assert (u_dut.returned_reg == (freed_q - unreported_q - in_flight_q));
      if (u_dut.full_valid_reg) assert (u_dut.full_reg == (freed_q - unreported_q));
      if (u_dut.low_valid_reg) assert (u_dut.low_reg == (freed_q[2:0] - unreported_q[2:0]));
      assert (in_flight_q <= 16'd511);
      if (in_flight_q != 16'd0) assert (u_dut.full_valid_reg || u_dut.low_valid_reg);
      if (!u_dut.full_valid_reg) assert (in_flight_q <= 16'd7);
      if (!cfg_valid_q) begin
        assert (!t1_q && !charge_q);
        assert ((debt_q == 16'd0) && (unreported_q == 16'd0) && (freed_q == 16'd0));
        assert (in_flight_q == 16'd0);
        assert (u_dut.return_units_reg == 13'd0);
      end
      if (!raw_active_q) begin
        assert (!t1_q && !charge_q);
        assert ((debt_q == 16'd0) && (unreported_q == 16'd0) && (freed_q == 16'd0));
        assert (in_flight_q == 16'd0);
        assert (!u_dut.full_valid_reg && !u_dut.low_valid_reg && (u_dut.returned_reg == 16'd0));
        assert (u_dut.return_units_reg == 13'd0);
        if (cfg_valid_q && cfg_retimer) assert (!credit_ok && !fill_ok);
      end
      if (cfg_valid && cfg_valid_q && !cfg_retimer) begin
        assert ((freed_q == 16'd0) && (unreported_q == 16'd0) && (in_flight_q == 16'd0));
      end
      if (loaded) begin
        assert (({3'd0, u_dut.units_reg} + {3'd0, u_dut.return_units_reg} +
                 (in_flight_q << CHUNK_SHIFT) + debt_q) == initial_units);
        assert (unreported_q <= {7'd0, cfg_credits});
        assert (unreported_units <= debt_q);
        assert ((pending + debt_q) <= initial_units);
        if (fill_ok) assert (avail >= {11'd0, cost});
        if (credit_ok) assert (avail >= ((aligned_grant_q ? 16'd0 : reserve) + {11'd0, cost}));
      end
    end
  end

  // Reach the interesting cases
  always_ff @(posedge clk) begin
    if (started && !rst && loaded) begin
      cover (!credit_ok && (debt_q != 16'd0) && (cfg_credits == 9'd8));
      cover (issue_fill && fmt_68b);
      cover (emit_replay && (avail < (reserve + {11'd0, cost} + {11'd0, cost})));
      cover (report_low && !report_full && (unreported_q == 16'd7));
      cover (report_full && charge_valid);
      cover (quiet_q && credit_ok && (freed_q == 16'd3));
      cover (raw_active && !raw_active_q && (debt_q == 16'd0) && (cfg_credits == 9'd8));
      cover (issue_credited && (freed_q == 16'd2) && $past(!raw_active, 6));
    end
  end

endmodule
