// Transmit gearbox control
module lk_txgb_ctl (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    par_tx_en,
    par_tx_n,
    unit_valid,
    unit_must,
    unit_carries_ack,
    ack_num,
    ack_nak,
    m_raw_valid,
    m_raw_ready,
    hold,
    gb_need_fill,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak,
    tx_nak_sampled,
    consume,
    drain,
    geo_load,
    geo_start,
    after_near,
    after_far,
    after_ahead,
    after_block,
    after_block_sel,
    res_block,
    obuf_load,
    obuf_pop
);
  `include "lk_defs.vh"

  localparam BEAT_CHUNKS = `LK_CHUNKS;
  localparam UNIT_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam RES_CHUNKS = 2 * BEAT_CHUNKS;
  localparam WIN_CHUNKS = BEAT_CHUNKS + RES_CHUNKS;
  localparam RES_W = 6;
  localparam BLOCK_W = 5;
  localparam GAP_W = 15;
  localparam OBUF_DEPTH = 2;
  localparam OBUF_CNT_W = 2;
  localparam [RES_W-1:0] RES_BEAT = BEAT_CHUNKS;
  localparam [RES_W-1:0] RES_68B_UNIT = UNIT_CHUNKS;
  localparam [RES_W-1:0] RES_256B_UNIT = BEAT_CHUNKS;
  localparam [BLOCK_W-1:0] BLOCK_N1 = 5'd4;
  localparam [BLOCK_W-1:0] BLOCK_N2 = 5'd8;
  localparam [BLOCK_W-1:0] BLOCK_N4 = 5'd16;
  localparam SHIFT_W = 4;
  localparam [SHIFT_W-1:0] SHIFT_68B_UNIT = RES_68B_UNIT[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_256B_UNIT = RES_256B_UNIT[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_N1 = BLOCK_N1[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_N2 = BLOCK_N2[SHIFT_W-1:0];
  localparam [SHIFT_W-1:0] SHIFT_N4 = BLOCK_N4[SHIFT_W-1:0];
  localparam [RES_CHUNKS-1:0] BLOCK_ONES_N1 = {{RES_CHUNKS - BLOCK_N1{1'b0}}, {BLOCK_N1{1'b1}}};
  localparam [RES_CHUNKS-1:0] BLOCK_ONES_N2 = {{RES_CHUNKS - BLOCK_N2{1'b0}}, {BLOCK_N2{1'b1}}};
  localparam [RES_CHUNKS-1:0] BLOCK_ONES_N4 = {{RES_CHUNKS - BLOCK_N4{1'b0}}, {BLOCK_N4{1'b1}}};
  localparam [GAP_W-1:0] GAP_N1 = 15'd4096;
  localparam [GAP_W-1:0] GAP_N2 = 15'd8192;
  localparam [GAP_W-1:0] GAP_N4 = 15'd16384;
  localparam [OBUF_CNT_W-1:0] OBUF_FULL = OBUF_DEPTH;

  input wire clk;
  input wire rst;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire unit_valid;
  input wire unit_must;
  input wire unit_carries_ack;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire hold;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;
  output wire tx_nak_sampled;
  output wire consume;
  output wire drain;
  output wire geo_load;
  output wire geo_start;
  output reg [BEAT_CHUNKS-1:0] after_near;
  output reg [RES_CHUNKS-1:0] after_far;
  output reg [UNIT_CHUNKS-1:0] after_ahead;
  output wire after_block;
  output reg [WIN_CHUNKS-1:0] after_block_sel;
  output wire res_block;
  output wire [OBUF_DEPTH-1:0] obuf_load;
  output wire obuf_pop;

  // Register the format and the parity setting
  // Both change only before the first unit of a stream, so the gearbox reads
  // them from flops and keeps the input delay off the geometry paths.
  reg fmt_68b;
  reg par_on;
  reg par_n1;
  reg par_n2;

  always @(posedge clk) begin
    fmt_68b <= (cfg_fmt == `LK_FMT_68B);
    par_on  <= par_tx_en && (cfg_fmt != `LK_FMT_RAW);
    par_n1  <= (par_tx_n == `LK_PAR_N1);
    par_n2  <= (par_tx_n == `LK_PAR_N2);
  end

  wire [RES_W-1:0] unit_chunks = fmt_68b ? RES_68B_UNIT : RES_256B_UNIT;
  wire [BLOCK_W-1:0] block_chunks = par_n1 ? BLOCK_N1 : (par_n2 ? BLOCK_N2 : BLOCK_N4);

  // Gearbox state
  reg [RES_W-1:0] res_chunks_reg;
  reg res_block_reg;
  reg res_must_reg;
  reg res_done_reg;
  reg [`LK_SEQ_W-1:0] res_done_num_reg;
  reg res_done_nak_reg;
  reg [GAP_W-1:0] par_left_reg;
  reg [GAP_W-1:0] par_after_reg;
  reg stream_start_reg;
  reg block_now_reg;
  reg [RES_W-1:0] block_start_reg;
  reg [SHIFT_W-1:0] shift_reg;

  reg [OBUF_CNT_W-1:0] obuf_count_reg;
  reg obuf_valid_reg;

  reg hold_reg;
  reg gb_need_fill_reg;
  reg tx_ack_done_reg;
  reg [`LK_SEQ_W-1:0] tx_ack_done_num_reg;
  reg tx_ack_done_nak_reg;

  // Hold is a flop, and it is dropped while the raw interface is down so that
  // the flush drains T2 as well.
  assign hold = hold_reg && raw_active;

  wire flush = rst || !raw_active;
  assign consume = raw_active && unit_valid && !hold;

  // Report the unit that takes the NAK
  // The receive side offers the NAK to this unit alone.
  assign tx_nak_sampled = raw_active && unit_valid && !hold && unit_carries_ack && ack_nak;
  assign drain = raw_active && (res_chunks_reg >= RES_BEAT) && (obuf_count_reg != OBUF_FULL);
  wire obuf_write = consume || drain;

  // Size the step
  wire [RES_W-1:0] block_added = block_now_reg ? {1'b0, block_chunks} : {RES_W{1'b0}};
  wire [RES_W-1:0] res_chunks_after = res_chunks_reg + unit_chunks + block_added - RES_BEAT;
  wire [RES_W-1:0] res_chunks_drained = res_chunks_reg - RES_BEAT;
  wire [GAP_W-1:0] unit_gap = {{GAP_W - RES_W{1'b0}}, unit_chunks};
  wire [GAP_W-1:0] par_left_after = par_after_reg;

  wire [RES_W-1:0] res_chunks_next = flush ? {RES_W{1'b0}} :
      (consume ? res_chunks_after : (drain ? res_chunks_drained : res_chunks_reg));

  // Reload the count from the parity input itself, which may still change
  // in the last cycle before the raw interface enters ACTIVE.
  wire [GAP_W-1:0] start_gap = (par_tx_n == `LK_PAR_N1) ? GAP_N1 :
      ((par_tx_n == `LK_PAR_N2) ? GAP_N2 : GAP_N4);
  wire [GAP_W-1:0] unit_gap_next = (cfg_fmt == `LK_FMT_68B) ? {{GAP_W - RES_W{1'b0}}, RES_68B_UNIT} :
      {{GAP_W - RES_W{1'b0}}, RES_256B_UNIT};

  // Mark a stream that has not placed a unit yet
  always @(posedge clk) begin
    if (flush) begin
      stream_start_reg <= 1'b1;
    end else if (consume) begin
      stream_start_reg <= 1'b0;
    end
  end

  // Decode the geometry of the next step
  // A drain keeps the residue modulo a beat, so only a consume changes it.
  // The decode works on the state after a consume, which comes from flops.
  // Until the first consume of a stream the plain geometry of a stream start
  // is loaded every cycle, because the capability exchange sets the format
  // after the raw interface enters ACTIVE. The slices load their select
  // flops from this decode.
  // A flush loads the start geometry one cycle late, from the stream start
  // flop, which keeps the reset input off the select flops of the slices.
  // That is safe because the unit stage is flushed too, so no unit can be
  // consumed in the cycle after a flush.
  wire geo_start_run = stream_start_reg && !consume;
  assign geo_start = geo_start_run;
  assign geo_load = stream_start_reg || consume;
  assign after_block = par_on && (par_left_after < unit_gap);

  // Count the data left after the next unit a cycle ahead
  // The count feeds the block decode of the next step, so it comes from a
  // flop that is loaded from the next values of its inputs. That keeps the
  // three-operand add off the path into the block selects.
  // The flush carries the reset input, so it is kept out of the adds and
  // selected last. A flush starts a stream with no block.
  wire [GAP_W-1:0] par_left_run = !par_on ? start_gap : (consume ? par_left_after : par_left_reg);
  wire block_now_run = (geo_start_run || consume) ? (!geo_start_run && after_block) : block_now_reg;
  wire [GAP_W-1:0] par_after_run = block_now_run ?
      (start_gap - unit_gap_next + par_left_run) : (par_left_run - unit_gap_next);

  always @(posedge clk) begin
    par_after_reg <= flush ? (start_gap - unit_gap_next) : par_after_run;
  end

  // Count down the data chunks to the next block
  always @(posedge clk) begin
    par_left_reg <= flush ? start_gap : par_left_run;
  end

  // Keep the shift of the next step in a flop
  // The shift is the residue modulo a beat after the next unit and the block
  // ahead of it. It is loaded from the next residue and block flag, and from
  // the format and parity inputs that load their own flops, so it equals the
  // low bits of res_chunks_after in every cycle that can consume. The
  // three-operand add then stays off the block selects.
  wire [SHIFT_W-1:0] res_shift_next = flush ? {SHIFT_W{1'b0}} :
      (consume ? shift_reg : res_chunks_reg[SHIFT_W-1:0]);
  wire block_now_next = geo_load ? (!geo_start && after_block) : block_now_reg;
  wire [SHIFT_W-1:0] unit_shift_next = (cfg_fmt == `LK_FMT_68B) ? SHIFT_68B_UNIT : SHIFT_256B_UNIT;
  wire [SHIFT_W-1:0] block_shift_next = (par_tx_n == `LK_PAR_N1) ? SHIFT_N1 :
      ((par_tx_n == `LK_PAR_N2) ? SHIFT_N2 : SHIFT_N4);

  always @(posedge clk) begin
    shift_reg <= res_shift_next + unit_shift_next +
        (block_now_next ? block_shift_next : {SHIFT_W{1'b0}});
  end

  wire [RES_W-1:0] after_cut = after_block ? {1'b0, par_left_after[BLOCK_W-1:0]} : unit_chunks;
  wire [RES_W-1:0] after_shift = {{RES_W - SHIFT_W{1'b0}}, shift_reg};
  wire [RES_W-1:0] after_far_shift = after_shift + {1'b0, block_chunks};
  wire [RES_W-1:0] after_block_start = after_shift + after_cut;
  integer geo_index;

  // Place the block by two shifts
  // The block starts par_left_after chunks into the unit, which starts at the
  // shift. Both amounts come from flops, so no add precedes the selects.
  wire [RES_CHUNKS-1:0] block_ones = par_n1 ? BLOCK_ONES_N1 :
      (par_n2 ? BLOCK_ONES_N2 : BLOCK_ONES_N4);
  wire [RES_CHUNKS-1:0] block_unit_mask = block_ones << par_left_after[BLOCK_W-1:0];
  wire [WIN_CHUNKS-1:0] block_win_mask = {{BEAT_CHUNKS{1'b0}}, block_unit_mask} << shift_reg;

  always @(*) begin
    for (geo_index = 0; geo_index < UNIT_CHUNKS; geo_index = geo_index + 1) begin
      after_ahead[geo_index] = (geo_index[RES_W-1:0] < after_cut);
    end
    for (geo_index = 0; geo_index < BEAT_CHUNKS; geo_index = geo_index + 1) begin
      after_near[geo_index] = (after_shift == geo_index[RES_W-1:0]);
    end
    for (geo_index = 0; geo_index < RES_CHUNKS; geo_index = geo_index + 1) begin
      after_far[geo_index] = (after_far_shift == geo_index[RES_W-1:0]);
    end
    after_block_sel = block_win_mask & {WIN_CHUNKS{after_block}};
  end

  always @(posedge clk) begin
    if (geo_load) begin
      block_now_reg   <= block_now_next;
      block_start_reg <= after_block_start;
    end
  end

  // Mark a block in the low residue beat
  // A block starts at most 15 + 16 chunks into the window, so it never
  // reaches the upper residue beat.
  wire block_in_low = block_now_reg && (block_start_reg >= RES_BEAT);

  // Keep what does not fit in the beat
  wire res_done_now = obuf_write && res_done_reg && (res_chunks_reg != {RES_W{1'b0}}) &&
      (res_chunks_reg <= RES_BEAT);
  wire unit_done_now = consume && (res_chunks_after == {RES_W{1'b0}}) && unit_carries_ack;
  wire drain_empties = (res_chunks_drained == {RES_W{1'b0}});

  always @(posedge clk) begin
    if (flush) begin
      res_chunks_reg <= {RES_W{1'b0}};
      res_block_reg  <= 1'b0;
      res_must_reg   <= 1'b0;
      res_done_reg   <= 1'b0;
    end else if (consume) begin
      res_chunks_reg <= res_chunks_after;
      res_block_reg  <= block_in_low;
      res_must_reg   <= unit_must;
      res_done_reg   <= unit_carries_ack;
    end else if (drain) begin
      res_chunks_reg <= res_chunks_drained;
      res_block_reg  <= 1'b0;
      res_must_reg   <= res_must_reg && !drain_empties;
      res_done_reg   <= res_done_reg && !drain_empties;
    end
  end

  assign res_block = res_block_reg;

  always @(posedge clk) begin
    if (consume) begin
      res_done_num_reg <= ack_num;
      res_done_nak_reg <= ack_nak;
    end
  end

  // Output buffer count
  // Writes need a free entry before the pop is known, so the PHY's ready
  // only reaches hold through its flop. Each entry has its own write enable
  // for the slices.
  wire pop = obuf_valid_reg && m_raw_ready;
  wire [OBUF_CNT_W-1:0] obuf_count_popped = obuf_count_reg - {{OBUF_CNT_W - 1{1'b0}}, pop};
  wire [OBUF_CNT_W-1:0] obuf_count_next = obuf_count_popped + {{OBUF_CNT_W - 1{1'b0}}, obuf_write};
  genvar entry;

  generate
    for (entry = 0; entry < OBUF_DEPTH; entry = entry + 1) begin : g_entry
      localparam [OBUF_CNT_W-1:0] INDEX = entry;
      assign obuf_load[entry] = obuf_write && (obuf_count_popped == INDEX);
    end
  endgenerate

  assign obuf_pop = pop;

  always @(posedge clk) begin
    if (flush) begin
      obuf_count_reg <= {OBUF_CNT_W{1'b0}};
      obuf_valid_reg <= 1'b0;
    end else begin
      obuf_count_reg <= obuf_count_next;
      obuf_valid_reg <= (obuf_count_next != {OBUF_CNT_W{1'b0}});
    end
  end

  // Keep valid low in the first reset cycle, before the register clears
  assign m_raw_valid = obuf_valid_reg && !rst;

  // Hold and fill requests
  // Both look at the state after this cycle, so neither sees m_raw_ready
  // except through its own flop. A residue of whole beats drains alone.
  wire res_must_next = consume ? unit_must : (drain ? (res_must_reg && !drain_empties) :
      res_must_reg);

  always @(posedge clk) begin
    if (flush) begin
      hold_reg <= 1'b0;
      gb_need_fill_reg <= 1'b0;
    end else begin
      hold_reg <= (obuf_count_next == OBUF_FULL) || (res_chunks_next >= RES_BEAT);
      gb_need_fill_reg <= res_must_next && (res_chunks_next[3:0] != 4'd0);
    end
  end

  assign gb_need_fill = gb_need_fill_reg;

  // Report acks that have left
  always @(posedge clk) begin
    if (flush) begin
      tx_ack_done_reg <= 1'b0;
    end else begin
      tx_ack_done_reg <= res_done_now || unit_done_now;
    end
  end

  always @(posedge clk) begin
    if (res_done_now) begin
      tx_ack_done_num_reg <= res_done_num_reg;
      tx_ack_done_nak_reg <= res_done_nak_reg;
    end else if (unit_done_now) begin
      tx_ack_done_num_reg <= ack_num;
      tx_ack_done_nak_reg <= ack_nak;
    end
  end

  assign tx_ack_done = tx_ack_done_reg;
  assign tx_ack_done_num = tx_ack_done_num_reg;
  assign tx_ack_done_nak = tx_ack_done_nak_reg;

endmodule
