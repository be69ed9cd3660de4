// Transmit gearbox
module lk_txgearbox (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    par_tx_en,
    par_tx_n,
    t2_valid,
    unit_valid,
    unit_image,
    unit_late,
    unit_late_par,
    unit_must,
    unit_carries_ack,
    ack_num,
    ack_nak,
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    hold,
    gb_need_fill,
    tx_ack_done,
    tx_ack_done_num,
    tx_ack_done_nak,
    refund_valid,
    refund_chunks
);
  `include "lk_defs.vh"

  localparam BEAT_W = `LK_DATA_W;
  localparam CHUNK_W = 8 * `LK_CHUNK_BYTES;
  localparam BEAT_CHUNKS = `LK_CHUNKS;
  localparam UNIT_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam UNIT_W = UNIT_CHUNKS * CHUNK_W;
  localparam UNIT_BYTES = UNIT_CHUNKS * `LK_CHUNK_BYTES;
  localparam RES_CHUNKS = 2 * BEAT_CHUNKS;
  localparam RES_DATA_W = RES_CHUNKS * CHUNK_W;
  localparam WIN_CHUNKS = BEAT_CHUNKS + RES_CHUNKS;
  localparam WIN_W = WIN_CHUNKS * CHUNK_W;
  localparam SEL_W = WIN_CHUNKS * UNIT_CHUNKS;
  localparam LATE_BYTES = `LK_CHUNK_BYTES;
  localparam LATE_W = 8 * LATE_BYTES;
  localparam PAR_W = `LK_BEAT_BYTES;
  localparam RES_W = 6;
  localparam BLOCK_W = 5;
  localparam GAP_W = 15;
  localparam OBUF_DEPTH = 2;
  localparam OBUF_CNT_W = 2;
  localparam REFUND_W = 9;
  localparam [RES_W-1:0] RES_BEAT = BEAT_CHUNKS;
  localparam [RES_W-1:0] RES_NONE = {RES_W{1'b1}};
  localparam [RES_W-1:0] RES_68B_UNIT = UNIT_CHUNKS;
  localparam [RES_W-1:0] RES_256B_UNIT = BEAT_CHUNKS;
  localparam [BLOCK_W-1:0] BLOCK_N1 = 5'd4;
  localparam [BLOCK_W-1:0] BLOCK_N2 = 5'd8;
  localparam [BLOCK_W-1:0] BLOCK_N4 = 5'd16;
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
  input wire t2_valid;
  input wire unit_valid;
  input wire [UNIT_W-1:0] unit_image;
  input wire [LATE_W-1:0] unit_late;
  input wire [LATE_BYTES-1:0] unit_late_par;
  input wire unit_must;
  input wire unit_carries_ack;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [BEAT_W-1:0] m_raw_data;
  output wire hold;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;
  output wire refund_valid;
  output wire [REFUND_W-1:0] refund_chunks;

  // Chunk of unit byte i of the header and CRC bytes that the formatter patches late
  function integer late_chunk_68b;
    input integer index;
    begin
      late_chunk_68b = 4 * ((index + 2) / 4);
    end
  endfunction

  function integer late_chunk_256b;
    input integer index;
    input integer crc_chunk;
    begin
      late_chunk_256b = (index < 2) ? 0 : crc_chunk;
    end
  endfunction

  localparam STD_CRC_CHUNK = `LK_STD_CRC_BYTE / `LK_CHUNK_BYTES;
  localparam LAT_CRC_CHUNK = `LK_LAT_CRC0_BYTE / `LK_CHUNK_BYTES;

  // Register the format and the parity setting
  // Both change only before the first unit of a stream, so the gearbox reads
  // them from flops and keeps the input delay off the geometry paths.
  reg fmt_std;
  reg fmt_lat;
  reg fmt_68b;
  reg par_on;
  reg par_n1;
  reg par_n2;

  always @(posedge clk) begin
    fmt_std <= (cfg_fmt == `LK_FMT_STD);
    fmt_lat <= (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);
    fmt_68b <= (cfg_fmt == `LK_FMT_68B);
    par_on  <= par_tx_en && (cfg_fmt != `LK_FMT_RAW);
    par_n1  <= (par_tx_n == `LK_PAR_N1);
    par_n2  <= (par_tx_n == `LK_PAR_N2);
  end

  wire [RES_W-1:0] unit_chunks = fmt_68b ? RES_68B_UNIT : RES_256B_UNIT;
  wire [BLOCK_W-1:0] block_chunks = par_n1 ? BLOCK_N1 : (par_n2 ? BLOCK_N2 : BLOCK_N4);

  // Gearbox state
  reg [RES_DATA_W-1:0] res_reg;
  reg [RES_W-1:0] res_chunks_reg;
  reg [BLOCK_W-1:0] res_par_low_reg;
  reg res_must_reg;
  reg res_done_reg;
  reg [`LK_SEQ_W-1:0] res_done_num_reg;
  reg res_done_nak_reg;
  reg [GAP_W-1:0] par_left_reg;
  reg [PAR_W-1:0] acc_reg;

  // Step geometry, decoded a cycle ahead from the next state
  reg [BEAT_CHUNKS-1:0] shift_hot_reg;
  reg [UNIT_CHUNKS-1:0] ahead_reg;
  reg block_now_reg;
  reg [RES_W-1:0] block_start_reg;
  reg [WIN_CHUNKS-1:0] block_sel_reg;
  wire [SEL_W-1:0] unit_sel;

  reg [BEAT_W-1:0] obuf_data_reg[0:OBUF_DEPTH-1];
  reg [BLOCK_W-1:0] obuf_par_reg[0:OBUF_DEPTH-1];
  reg [OBUF_CNT_W-1:0] obuf_count_reg;
  reg obuf_valid_reg;

  reg hold_reg;
  reg gb_need_fill_reg;
  reg tx_ack_done_reg;
  reg [`LK_SEQ_W-1:0] tx_ack_done_num_reg;
  reg tx_ack_done_nak_reg;
  reg refund_valid_reg;
  reg [REFUND_W-1:0] refund_chunks_reg;

  // Hold is a flop, and it is dropped while the raw interface is down so that
  // the flush drains T2 as well.
  assign hold = hold_reg && raw_active;

  wire flush = rst || !raw_active;
  wire consume = raw_active && unit_valid && !hold;
  wire drain = raw_active && (res_chunks_reg >= RES_BEAT) && (obuf_count_reg != OBUF_FULL);
  wire obuf_write = consume || drain;

  // Size the step
  wire [RES_W-1:0] block_added = block_now_reg ? {1'b0, block_chunks} : {RES_W{1'b0}};
  wire [RES_W-1:0] res_chunks_after = res_chunks_reg + unit_chunks + block_added - RES_BEAT;
  wire [RES_W-1:0] res_chunks_drained = res_chunks_reg - RES_BEAT;
  wire [GAP_W-1:0] unit_gap = {{GAP_W - RES_W{1'b0}}, unit_chunks};
  reg [GAP_W-1:0] par_after_reg;
  wire [GAP_W-1:0] par_left_after = par_after_reg;

  wire [RES_W-1:0] res_chunks_next = flush ? {RES_W{1'b0}} :
      (consume ? res_chunks_after : (drain ? res_chunks_drained : res_chunks_reg));
  // Reload the count from the parity input itself, which may still change
  // in the last cycle before the raw interface enters ACTIVE.
  wire [GAP_W-1:0] start_gap = (par_tx_n == `LK_PAR_N1) ? GAP_N1 :
      ((par_tx_n == `LK_PAR_N2) ? GAP_N2 : GAP_N4);
  wire [GAP_W-1:0] par_left_next = (flush || !par_on) ? start_gap :
      (consume ? par_left_after : par_left_reg);

  wire [GAP_W-1:0] unit_gap_next = (cfg_fmt == `LK_FMT_68B) ? {{GAP_W - RES_W{1'b0}}, RES_68B_UNIT} :
      {{GAP_W - RES_W{1'b0}}, RES_256B_UNIT};

  // Mark a stream that has not placed a unit yet
  reg stream_start_reg;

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
  // after the raw interface enters ACTIVE. The selects of the placement muxes
  // are flops, one per window chunk and source, so that no select fans out
  // over the whole beat.
  wire geo_start = flush || (stream_start_reg && !consume);
  wire geo_load = geo_start || consume;
  wire after_block = par_on && (par_left_after < unit_gap);

  // Count the data left after the next unit a cycle ahead
  // The count feeds the block decode of the next step, so it comes from a
  // flop that is loaded from the next values of its inputs. That keeps the
  // three-operand add off the path into the block selects.
  // The flush carries the reset input, so it is kept out of the add and
  // selected last. A flush starts a stream with no block.
  wire [GAP_W-1:0] par_left_run = !par_on ? start_gap : (consume ? par_left_after : par_left_reg);
  wire geo_start_run = stream_start_reg && !consume;
  wire block_now_run = (geo_start_run || consume) ? (!geo_start_run && after_block) : block_now_reg;
  wire [GAP_W-1:0] par_after_run = block_now_run ?
      (start_gap - unit_gap_next + par_left_run) : (par_left_run - unit_gap_next);
  wire [GAP_W-1:0] par_after_next = flush ? (start_gap - unit_gap_next) : par_after_run;

  always @(posedge clk) begin
    par_after_reg <= par_after_next;
  end

  wire [RES_W-1:0] after_cut = after_block ? {1'b0, par_left_after[BLOCK_W-1:0]} : unit_chunks;
  wire [RES_W-1:0] after_shift = {2'b00, res_chunks_after[3:0]};
  wire [RES_W-1:0] after_far_shift = after_shift + {1'b0, block_chunks};
  wire [RES_W-1:0] after_block_start = after_shift + after_cut;
  wire [RES_W-1:0] after_block_end = after_block_start + {1'b0, block_chunks};
  reg [UNIT_CHUNKS-1:0] after_ahead;
  reg [UNIT_CHUNKS-1:0] start_ahead;
  reg [RES_CHUNKS-1:0] after_near;
  reg [RES_CHUNKS-1:0] after_far;
  reg [RES_CHUNKS-1:0] start_far;
  reg [WIN_CHUNKS-1:0] after_block_sel;
  integer geo_index;

  always @(*) begin
    for (geo_index = 0; geo_index < UNIT_CHUNKS; geo_index = geo_index + 1) begin
      after_ahead[geo_index] = (geo_index[RES_W-1:0] < after_cut);
      start_ahead[geo_index] = (geo_index[RES_W-1:0] < unit_chunks);
    end
    for (geo_index = 0; geo_index < RES_CHUNKS; geo_index = geo_index + 1) begin
      after_near[geo_index] = (after_shift == geo_index[RES_W-1:0]);
      after_far[geo_index]  = (after_far_shift == geo_index[RES_W-1:0]);
      start_far[geo_index]  = ({1'b0, block_chunks} == geo_index[RES_W-1:0]);
    end
    for (geo_index = 0; geo_index < WIN_CHUNKS; geo_index = geo_index + 1) begin
      after_block_sel[geo_index] = after_block &&
          (geo_index[RES_W-1:0] >= after_block_start) && (geo_index[RES_W-1:0] < after_block_end);
    end
  end

  always @(posedge clk) begin
    if (geo_load) begin
      shift_hot_reg <= geo_start ? {{BEAT_CHUNKS - 1{1'b0}}, 1'b1} : after_near[BEAT_CHUNKS-1:0];
      ahead_reg <= geo_start ? start_ahead : after_ahead;
      block_now_reg <= !geo_start && after_block;
      block_start_reg <= after_block_start;
      block_sel_reg <= geo_start ? {WIN_CHUNKS{1'b0}} : after_block_sel;
    end
  end

  // Keep one select flop for every source chunk that can reach a window chunk
  genvar win_chunk;
  genvar src_chunk;
  generate
    for (win_chunk = 0; win_chunk < WIN_CHUNKS; win_chunk = win_chunk + 1) begin : g_win
      for (src_chunk = 0; src_chunk < UNIT_CHUNKS; src_chunk = src_chunk + 1) begin : g_src
        if (win_chunk >= src_chunk && win_chunk - src_chunk < RES_CHUNKS) begin : g_reach
          reg sel_reg;
          always @(posedge clk) begin
            if (geo_load) begin
              sel_reg <= geo_start ? (start_ahead[src_chunk] ? (win_chunk == src_chunk) :
                  start_far[win_chunk-src_chunk]) : (after_ahead[src_chunk] ?
                  after_near[win_chunk-src_chunk] : after_far[win_chunk-src_chunk]);
            end
          end
          assign unit_sel[win_chunk*UNIT_CHUNKS+src_chunk] = sel_reg;
        end else begin : g_out
          assign unit_sel[win_chunk*UNIT_CHUNKS+src_chunk] = 1'b0;
        end
      end
    end
  endgenerate

  // Take the byte parity of the unit
  reg [UNIT_BYTES-1:0] image_par;
  integer par_byte;

  always @(*) begin
    for (par_byte = 0; par_byte < UNIT_BYTES; par_byte = par_byte + 1) begin
      image_par[par_byte] = ^unit_image[par_byte*8+:8];
    end
  end


  // Find where each late byte lands
  // late_hit is its window chunk, late_slot its beat chunk before any block
  // shift, which is the same modulo 64N.
  reg [WIN_CHUNKS*LATE_BYTES-1:0] late_hit;
  reg [LATE_BYTES-1:0] late_ahead;
  reg [BEAT_CHUNKS*LATE_BYTES-1:0] late_slot;
  integer hit_chunk;
  integer hit_byte;
  integer chunk_68b;
  integer chunk_std;
  integer chunk_lat;

  always @(*) begin
    for (hit_byte = 0; hit_byte < LATE_BYTES; hit_byte = hit_byte + 1) begin
      chunk_68b = late_chunk_68b(hit_byte);
      chunk_std = late_chunk_256b(hit_byte, STD_CRC_CHUNK);
      chunk_lat = late_chunk_256b(hit_byte, LAT_CRC_CHUNK);
      late_ahead[hit_byte] = block_now_reg && ((fmt_68b && ahead_reg[chunk_68b]) ||
          (fmt_std && ahead_reg[chunk_std]) || (fmt_lat && ahead_reg[chunk_lat]));
      for (hit_chunk = 0; hit_chunk < WIN_CHUNKS; hit_chunk = hit_chunk + 1) begin
        late_hit[hit_chunk*LATE_BYTES+hit_byte] =
            (fmt_68b && unit_sel[hit_chunk*UNIT_CHUNKS+chunk_68b]) ||
            (fmt_std && unit_sel[hit_chunk*UNIT_CHUNKS+chunk_std]) ||
            (fmt_lat && unit_sel[hit_chunk*UNIT_CHUNKS+chunk_lat]);
      end
      for (hit_chunk = 0; hit_chunk < BEAT_CHUNKS; hit_chunk = hit_chunk + 1) begin
        late_slot[hit_chunk*LATE_BYTES+hit_byte] =
            (fmt_68b && shift_hot_reg[(hit_chunk-chunk_68b+RES_CHUNKS)%BEAT_CHUNKS]) ||
            (fmt_std && shift_hot_reg[(hit_chunk-chunk_std+RES_CHUNKS)%BEAT_CHUNKS]) ||
            (fmt_lat && shift_hot_reg[(hit_chunk-chunk_lat+RES_CHUNKS)%BEAT_CHUNKS]);
      end
    end
  end

  // Fold the unit parity onto the beat
  // Data ahead of the block closes the current block, data behind it opens
  // the next one. Chunk 16 of a group is never ahead of a block.
  reg [PAR_W-1:0] ahead_fold;
  reg [PAR_W-1:0] behind_fold;
  reg [PAR_W-1:0] ahead_rot;
  reg [PAR_W-1:0] behind_rot;
  integer fold_chunk;
  integer rot_chunk;
  integer rot_shift;

  always @(*) begin
    for (fold_chunk = 0; fold_chunk < BEAT_CHUNKS; fold_chunk = fold_chunk + 1) begin
      ahead_fold[fold_chunk*LATE_BYTES+:LATE_BYTES] =
          image_par[fold_chunk*LATE_BYTES+:LATE_BYTES] &
          {LATE_BYTES{block_now_reg && ahead_reg[fold_chunk]}};
      behind_fold[fold_chunk*LATE_BYTES+:LATE_BYTES] =
          image_par[fold_chunk*LATE_BYTES+:LATE_BYTES] &
          {LATE_BYTES{!(block_now_reg && ahead_reg[fold_chunk])}};
    end
    behind_fold[LATE_BYTES-1:0] = behind_fold[LATE_BYTES-1:0] ^
        image_par[BEAT_CHUNKS*LATE_BYTES+:LATE_BYTES];
    ahead_rot = {PAR_W{1'b0}};
    behind_rot = {PAR_W{1'b0}};
    for (rot_chunk = 0; rot_chunk < BEAT_CHUNKS; rot_chunk = rot_chunk + 1) begin
      for (rot_shift = 0; rot_shift < BEAT_CHUNKS; rot_shift = rot_shift + 1) begin
        ahead_rot[rot_chunk*LATE_BYTES+:LATE_BYTES] =
            ahead_rot[rot_chunk*LATE_BYTES+:LATE_BYTES] |
            (ahead_fold[((rot_chunk-rot_shift+BEAT_CHUNKS)%BEAT_CHUNKS)*LATE_BYTES+:LATE_BYTES] &
             {LATE_BYTES{shift_hot_reg[rot_shift]}});
        behind_rot[rot_chunk*LATE_BYTES+:LATE_BYTES] =
            behind_rot[rot_chunk*LATE_BYTES+:LATE_BYTES] |
            (behind_fold[((rot_chunk-rot_shift+BEAT_CHUNKS)%BEAT_CHUNKS)*LATE_BYTES+:LATE_BYTES] &
             {LATE_BYTES{shift_hot_reg[rot_shift]}});
      end
    end
  end

  // Build the parity bits of the block
  // Parity bit q serves every beat byte at q modulo 64N, so the block reads
  // it at its own byte positions wherever it lands. The late bytes ahead of
  // the block join at the window, late_close marks where.
  reg [PAR_W-1:0] closing;
  reg [PAR_W-1:0] parity_early;
  reg [PAR_W-1:0] late_close;
  reg [PAR_W-1:0] late_open;
  integer class_pos;
  integer class_chunk;
  integer class_byte;

  always @(*) begin
    closing = acc_reg ^ ahead_rot;
    for (class_pos = 0; class_pos < PAR_W; class_pos = class_pos + 1) begin
      class_chunk = class_pos / LATE_BYTES;
      class_byte  = class_pos % LATE_BYTES;
      if (par_n1) begin
        parity_early[class_pos] = closing[class_pos%64] ^ closing[class_pos%64+64] ^
            closing[class_pos%64+128] ^ closing[class_pos%64+192];
        late_close[class_pos] = late_slot[(class_chunk%4)*LATE_BYTES+class_byte] ||
            late_slot[(class_chunk%4+4)*LATE_BYTES+class_byte] ||
            late_slot[(class_chunk%4+8)*LATE_BYTES+class_byte] ||
            late_slot[(class_chunk%4+12)*LATE_BYTES+class_byte];
      end else if (par_n2) begin
        parity_early[class_pos] = closing[class_pos%128] ^ closing[class_pos%128+128];
        late_close[class_pos] = late_slot[(class_chunk%8)*LATE_BYTES+class_byte] ||
            late_slot[(class_chunk%8+8)*LATE_BYTES+class_byte];
      end else begin
        parity_early[class_pos] = closing[class_pos];
        late_close[class_pos]   = late_slot[class_chunk*LATE_BYTES+class_byte];
      end
      late_close[class_pos] = late_close[class_pos] && late_ahead[class_byte];
      late_open[class_pos] = unit_late_par[class_byte] && !late_ahead[class_byte] &&
          late_slot[class_chunk*LATE_BYTES+class_byte];
    end
  end

  // Accumulate the parity of the data placed behind the block
  always @(posedge clk) begin
    if (flush || !par_on) begin
      acc_reg <= {PAR_W{1'b0}};
    end else if (consume) begin
      acc_reg <= (block_now_reg ? {PAR_W{1'b0}} : acc_reg) ^ behind_rot ^ late_open;
    end
  end

  // Place the unit and the block in the window
  // The image and the early parity come from flops through the select flops.
  // The late header and CRC bytes, and the parity they close, are added to
  // the beat by the last gate before the flops, with one candidate per byte.
  reg [WIN_W-1:0] win_static;
  reg [BEAT_W-1:0] beat_late;
  reg [CHUNK_W-1:0] block_chunk;
  integer place_chunk;
  integer place_src;
  integer place_byte;

  always @(*) begin
    win_static = {WIN_W{1'b0}};
    beat_late  = {BEAT_W{1'b0}};
    for (place_chunk = 0; place_chunk < WIN_CHUNKS; place_chunk = place_chunk + 1) begin
      block_chunk = {CHUNK_W{1'b0}};
      for (place_byte = 0; place_byte < LATE_BYTES; place_byte = place_byte + 1) begin
        block_chunk[place_byte*8] = parity_early[(place_chunk%BEAT_CHUNKS)*LATE_BYTES+place_byte];
      end
      win_static[place_chunk*CHUNK_W+:CHUNK_W] =
          block_chunk & {CHUNK_W{block_sel_reg[place_chunk]}};
      for (place_src = 0; place_src < UNIT_CHUNKS; place_src = place_src + 1) begin
        win_static[place_chunk*CHUNK_W+:CHUNK_W] = win_static[place_chunk*CHUNK_W+:CHUNK_W] |
            (unit_image[place_src*CHUNK_W+:CHUNK_W] &
             {CHUNK_W{unit_sel[place_chunk*UNIT_CHUNKS+place_src]}});
      end
    end
    for (place_chunk = 0; place_chunk < BEAT_CHUNKS; place_chunk = place_chunk + 1) begin
      for (place_byte = 0; place_byte < LATE_BYTES; place_byte = place_byte + 1) begin
        beat_late[place_chunk*CHUNK_W+place_byte*8+:8] =
            unit_late[place_byte*8+:8] &
            {8{consume && late_hit[place_chunk*LATE_BYTES+place_byte]}};
        beat_late[place_chunk*CHUNK_W+place_byte*8] =
            beat_late[place_chunk*CHUNK_W+place_byte*8] ^ (unit_late_par[place_byte] && consume &&
            block_sel_reg[place_chunk] && late_close[place_chunk*LATE_BYTES+place_byte]);
      end
    end
  end

  // Keep the late bytes that land in the residue
  // They are applied when the residue beat is read, so the residue flops
  // do not wait for ack_num. A position counts residue chunks, and a drain
  // moves it down by one beat.
  reg [LATE_W-1:0] res_late_reg;
  reg [LATE_BYTES*RES_W-1:0] res_late_pos_reg;
  reg [PAR_W-1:0] res_par_patch_reg;
  reg [LATE_BYTES*RES_W-1:0] late_pos_next;
  reg [LATE_BYTES*RES_W-1:0] late_pos_drained;
  reg [PAR_W-1:0] par_patch_next;
  reg [BEAT_W-1:0] res_patch;
  reg late_pos_hit;
  integer keep_byte;
  integer keep_chunk;

  always @(*) begin
    for (keep_byte = 0; keep_byte < LATE_BYTES; keep_byte = keep_byte + 1) begin
      late_pos_next[keep_byte*RES_W+:RES_W] = RES_NONE;
      for (keep_chunk = 0; keep_chunk < RES_CHUNKS; keep_chunk = keep_chunk + 1) begin
        if (late_hit[(keep_chunk+BEAT_CHUNKS)*LATE_BYTES+keep_byte]) begin
          late_pos_next[keep_byte*RES_W+:RES_W] = keep_chunk[RES_W-1:0];
        end
      end
      late_pos_drained[keep_byte*RES_W+:RES_W] =
          (res_late_pos_reg[keep_byte*RES_W+:RES_W] >= RES_BEAT &&
           res_late_pos_reg[keep_byte*RES_W+:RES_W] != RES_NONE) ?
          (res_late_pos_reg[keep_byte*RES_W+:RES_W] - RES_BEAT) : RES_NONE;
    end
    for (keep_chunk = 0; keep_chunk < BEAT_CHUNKS; keep_chunk = keep_chunk + 1) begin
      for (keep_byte = 0; keep_byte < LATE_BYTES; keep_byte = keep_byte + 1) begin
        par_patch_next[keep_chunk*LATE_BYTES+keep_byte] = unit_late_par[keep_byte] &&
            late_close[keep_chunk*LATE_BYTES+keep_byte] &&
            block_sel_reg[keep_chunk+BEAT_CHUNKS];
        late_pos_hit = (res_late_pos_reg[keep_byte*RES_W+:RES_W] == keep_chunk[RES_W-1:0]);
        res_patch[keep_chunk*CHUNK_W+keep_byte*8+:8] =
            res_late_reg[keep_byte*8+:8] & {8{late_pos_hit}};
        res_patch[keep_chunk*CHUNK_W+keep_byte*8] = res_patch[keep_chunk*CHUNK_W+keep_byte*8] ^
            (res_par_patch_reg[keep_chunk*LATE_BYTES+keep_byte] &&
             (res_par_low_reg != {BLOCK_W{1'b0}}));
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      res_late_pos_reg <= {LATE_BYTES{RES_NONE}};
    end else if (consume) begin
      res_late_pos_reg <= late_pos_next;
    end else if (drain) begin
      res_late_pos_reg <= late_pos_drained;
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      res_late_reg <= unit_late;
      res_par_patch_reg <= par_patch_next;
    end
  end

  wire [BEAT_W-1:0] res_low = res_reg[BEAT_W-1:0] ^ res_patch;
  wire [BEAT_W-1:0] beat_early = consume ? (res_low | win_static[BEAT_W-1:0]) : res_low;
  wire [BEAT_W-1:0] beat_data = beat_early ^ beat_late;
  wire [RES_DATA_W-1:0] res_data_next = consume ? win_static[WIN_W-1:BEAT_W] :
      {{BEAT_W{1'b0}}, res_reg[RES_DATA_W-1:BEAT_W]};

  // Count the parity chunks that go out or stay
  // A block starts at most 15 + 16 chunks into the window, so it never
  // reaches the upper residue beat.
  wire block_in_beat = block_now_reg && (block_start_reg < RES_BEAT);
  wire block_in_low = block_now_reg && (block_start_reg >= RES_BEAT);
  wire [BLOCK_W-1:0] beat_par = consume ?
      (res_par_low_reg | (block_in_beat ? block_chunks : {BLOCK_W{1'b0}})) : res_par_low_reg;

  // Keep what does not fit in the beat
  wire res_done_now = obuf_write && res_done_reg && (res_chunks_reg != {RES_W{1'b0}}) &&
      (res_chunks_reg <= RES_BEAT);
  wire unit_done_now = consume && (res_chunks_after == {RES_W{1'b0}}) && unit_carries_ack;
  wire drain_empties = (res_chunks_drained == {RES_W{1'b0}});

  always @(posedge clk) begin
    if (flush) begin
      res_reg <= {RES_DATA_W{1'b0}};
      res_chunks_reg <= {RES_W{1'b0}};
      res_par_low_reg <= {BLOCK_W{1'b0}};
      res_must_reg <= 1'b0;
      res_done_reg <= 1'b0;
    end else if (consume) begin
      res_reg <= res_data_next;
      res_chunks_reg <= res_chunks_after;
      res_par_low_reg <= block_in_low ? block_chunks : {BLOCK_W{1'b0}};
      res_must_reg <= unit_must;
      res_done_reg <= unit_carries_ack;
    end else if (drain) begin
      res_reg <= res_data_next;
      res_chunks_reg <= res_chunks_drained;
      res_par_low_reg <= {BLOCK_W{1'b0}};
      res_must_reg <= res_must_reg && !drain_empties;
      res_done_reg <= res_done_reg && !drain_empties;
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      res_done_num_reg <= ack_num;
      res_done_nak_reg <= ack_nak;
    end
  end

  // Count down the data chunks to the next block
  always @(posedge clk) begin
    par_left_reg <= par_left_next;
  end

  // Output buffer
  // A shift register keeps the raw port on flop outputs. Writes need a free
  // entry before the pop is known, so the PHY's ready only reaches hold
  // through its flop.
  wire pop = obuf_valid_reg && m_raw_ready;
  wire [OBUF_CNT_W-1:0] obuf_count_popped = obuf_count_reg - {{OBUF_CNT_W - 1{1'b0}}, pop};
  wire [OBUF_CNT_W-1:0] obuf_count_next = obuf_count_popped + {{OBUF_CNT_W - 1{1'b0}}, obuf_write};
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < OBUF_DEPTH; entry = entry + 1) begin
      if (obuf_write && (obuf_count_popped == entry[OBUF_CNT_W-1:0])) begin
        obuf_data_reg[entry] <= beat_data;
        obuf_par_reg[entry]  <= beat_par;
      end else if (pop && entry < OBUF_DEPTH - 1) begin
        obuf_data_reg[entry] <= obuf_data_reg[entry+1];
        obuf_par_reg[entry]  <= obuf_par_reg[entry+1];
      end
    end
  end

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
  assign m_raw_data  = obuf_data_reg[0];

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

  // Refund what a flush drops
  // Every word taken from T2 was charged, so a word taken while the raw
  // interface is down counts as flushed too. Beats the PHY takes in the flush
  // cycle have left. Parity chunks were never charged.
  wire [REFUND_W-1:0] word_chunks = {{REFUND_W - RES_W{1'b0}}, unit_chunks};
  wire [BLOCK_W-1:0] obuf_par_head = (obuf_count_reg != {OBUF_CNT_W{1'b0}}) && !pop ?
      obuf_par_reg[0] : {BLOCK_W{1'b0}};
  wire [BLOCK_W-1:0] obuf_par_tail = (obuf_count_reg == OBUF_FULL) ?
      obuf_par_reg[1] : {BLOCK_W{1'b0}};
  wire [REFUND_W-1:0] flush_chunks =
      (t2_valid ? word_chunks : {REFUND_W{1'b0}}) +
      (unit_valid ? word_chunks : {REFUND_W{1'b0}}) +
      {{REFUND_W - RES_W{1'b0}}, res_chunks_reg} +
      {{REFUND_W - OBUF_CNT_W - 4{1'b0}}, obuf_count_popped, 4'b0000} -
      {{REFUND_W - BLOCK_W{1'b0}}, res_par_low_reg} -
      {{REFUND_W - BLOCK_W{1'b0}}, obuf_par_head} -
      {{REFUND_W - BLOCK_W{1'b0}}, obuf_par_tail};

  always @(posedge clk) begin
    if (rst) begin
      refund_valid_reg  <= 1'b0;
      refund_chunks_reg <= {REFUND_W{1'b0}};
    end else begin
      refund_valid_reg  <= !raw_active && (flush_chunks != {REFUND_W{1'b0}});
      refund_chunks_reg <= raw_active ? {REFUND_W{1'b0}} : flush_chunks;
    end
  end

  assign refund_valid  = refund_valid_reg;
  assign refund_chunks = refund_chunks_reg;

endmodule
