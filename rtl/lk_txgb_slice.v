// Transmit gearbox slice
module lk_txgb_slice (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    par_tx_en,
    par_tx_n,
    slice_index,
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
    obuf_pop,
    unit_image,
    unit_image_par,
    unit_late,
    unit_late_par,
    raw_data
);
  `include "lk_defs.vh"

  localparam COLS = `LK_CHUNK_BYTES / `LK_GB_SLICES;
  localparam SLICE_CHUNK_W = 8 * COLS;
  localparam BEAT_CHUNKS = `LK_CHUNKS;
  localparam UNIT_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam RES_CHUNKS = 2 * BEAT_CHUNKS;
  localparam WIN_CHUNKS = BEAT_CHUNKS + RES_CHUNKS;
  localparam BEAT_W = BEAT_CHUNKS * SLICE_CHUNK_W;
  localparam UNIT_W = UNIT_CHUNKS * SLICE_CHUNK_W;
  localparam RES_DATA_W = RES_CHUNKS * SLICE_CHUNK_W;
  localparam WIN_W = WIN_CHUNKS * SLICE_CHUNK_W;
  localparam SEL_W = WIN_CHUNKS * UNIT_CHUNKS;
  localparam UNIT_COLS = UNIT_CHUNKS * COLS;
  localparam PAR_W = BEAT_CHUNKS * COLS;
  localparam LATE_W = 8 * COLS;
  localparam RES_W = 6;
  localparam BLOCK_W = 5;
  localparam OBUF_DEPTH = 2;
  localparam [RES_W-1:0] RES_NONE = {RES_W{1'b1}};
  localparam [RES_W-1:0] RES_BEAT = BEAT_CHUNKS;
  localparam [RES_W-1:0] RES_68B_UNIT = UNIT_CHUNKS;
  localparam [RES_W-1:0] RES_256B_UNIT = BEAT_CHUNKS;
  localparam [BLOCK_W-1:0] BLOCK_N1 = 5'd4;
  localparam [BLOCK_W-1:0] BLOCK_N2 = 5'd8;
  localparam [BLOCK_W-1:0] BLOCK_N4 = 5'd16;
  localparam STD_CRC_INDEX = `LK_STD_CRC_BYTE / `LK_CHUNK_BYTES;
  localparam LAT_CRC_INDEX = `LK_LAT_CRC0_BYTE / `LK_CHUNK_BYTES;
  localparam [RES_W-1:0] STD_CRC_CHUNK = STD_CRC_INDEX[RES_W-1:0];
  localparam [RES_W-1:0] LAT_CRC_CHUNK = LAT_CRC_INDEX[RES_W-1:0];
  localparam [RES_W-1:0] HDR_COLS = `LK_HDR_W / 8;
  localparam [RES_W-1:0] SLICE_COLS = COLS;

  input wire clk;
  input wire rst;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_tx_en;
  input wire [`LK_PAR_N_W-1:0] par_tx_n;
  input wire [`LK_GB_SLICE_W-1:0] slice_index;
  input wire consume;
  input wire drain;
  input wire geo_load;
  input wire geo_start;
  input wire [BEAT_CHUNKS-1:0] after_near;
  input wire [RES_CHUNKS-1:0] after_far;
  input wire [UNIT_CHUNKS-1:0] after_ahead;
  input wire after_block;
  input wire [WIN_CHUNKS-1:0] after_block_sel;
  input wire res_block;
  input wire [OBUF_DEPTH-1:0] obuf_load;
  input wire obuf_pop;
  input wire [UNIT_W-1:0] unit_image;
  input wire [UNIT_COLS-1:0] unit_image_par;
  input wire [LATE_W-1:0] unit_late;
  input wire [COLS-1:0] unit_late_par;
  output wire [BEAT_W-1:0] raw_data;

  // Register the format and the parity setting
  // The slice keeps its own copy of the control unit's flops, so that no
  // select of the beat waits for a port.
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

  wire flush = rst || !raw_active;
  wire [RES_W-1:0] unit_chunks = fmt_68b ? RES_68B_UNIT : RES_256B_UNIT;
  wire [BLOCK_W-1:0] block_chunks = par_n1 ? BLOCK_N1 : (par_n2 ? BLOCK_N2 : BLOCK_N4);

  // Decode the geometry of a stream start
  reg [UNIT_CHUNKS-1:0] start_ahead;
  reg [RES_CHUNKS-1:0] start_far;
  integer geo_index;

  always @(*) begin
    for (geo_index = 0; geo_index < UNIT_CHUNKS; geo_index = geo_index + 1) begin
      start_ahead[geo_index] = (geo_index[RES_W-1:0] < unit_chunks);
    end
    for (geo_index = 0; geo_index < RES_CHUNKS; geo_index = geo_index + 1) begin
      start_far[geo_index] = ({1'b0, block_chunks} == geo_index[RES_W-1:0]);
    end
  end

  // Load the step geometry in the same cycles as the control unit
  // The near shift of a step stays inside the beat, so it comes as a beat
  // chunk one-hot.
  reg [BEAT_CHUNKS-1:0] shift_hot_reg;
  reg block_now_reg;
  reg [UNIT_CHUNKS-1:0] block_ahead_reg;
  reg [WIN_CHUNKS-1:0] block_sel_reg;
  wire [RES_CHUNKS-1:0] near_hot = {{RES_CHUNKS - BEAT_CHUNKS{1'b0}}, after_near};
  wire [SEL_W-1:0] unit_sel;

  always @(posedge clk) begin
    if (geo_load) begin
      shift_hot_reg   <= geo_start ? {{BEAT_CHUNKS - 1{1'b0}}, 1'b1} : after_near;
      block_now_reg   <= !geo_start && after_block;
      block_ahead_reg <= (geo_start || !after_block) ? {UNIT_CHUNKS{1'b0}} : after_ahead;
      block_sel_reg   <= geo_start ? {WIN_CHUNKS{1'b0}} : after_block_sel;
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
                  near_hot[win_chunk-src_chunk] : after_far[win_chunk-src_chunk]);
            end
          end
          assign unit_sel[win_chunk*UNIT_CHUNKS+src_chunk] = sel_reg;
        end else begin : g_out
          assign unit_sel[win_chunk*UNIT_CHUNKS+src_chunk] = 1'b0;
        end
      end
    end
  endgenerate

  // Find the source chunk of each late byte of the slice
  // Late byte j of a unit lies in byte column j. In 68B it sits in chunk
  // 4 * ((j + 2) / 4), and in 256B in chunk 0 for the header and in the CRC
  // chunk otherwise.
  reg [COLS*UNIT_CHUNKS-1:0] late_src;
  reg [RES_W-1:0] late_column;
  reg [RES_W-1:0] chunk_68b;
  reg [RES_W-1:0] chunk_std;
  reg [RES_W-1:0] chunk_lat;
  integer src_col;
  integer src_index;

  always @(*) begin
    for (src_col = 0; src_col < COLS; src_col = src_col + 1) begin
      late_column = {{RES_W - `LK_GB_SLICE_W{1'b0}}, slice_index} * SLICE_COLS + src_col[RES_W-1:0];
      chunk_68b = (late_column + 6'd2) & ~6'd3;
      chunk_std = (late_column < HDR_COLS) ? {RES_W{1'b0}} : STD_CRC_CHUNK;
      chunk_lat = (late_column < HDR_COLS) ? {RES_W{1'b0}} : LAT_CRC_CHUNK;
      for (src_index = 0; src_index < UNIT_CHUNKS; src_index = src_index + 1) begin
        late_src[src_col*UNIT_CHUNKS+src_index] =
            (fmt_68b && (chunk_68b == src_index[RES_W-1:0])) ||
            (fmt_std && (chunk_std == src_index[RES_W-1:0])) ||
            (fmt_lat && (chunk_lat == src_index[RES_W-1:0]));
      end
    end
  end

  // Find where each late byte lands
  // late_hit is its window chunk, late_slot its beat chunk before any block
  // shift, which is the same modulo 64N.
  reg [WIN_CHUNKS*COLS-1:0] late_hit;
  reg [COLS-1:0] late_ahead;
  reg [BEAT_CHUNKS*COLS-1:0] late_slot;
  integer hit_chunk;
  integer hit_col;
  integer hit_src;

  always @(*) begin
    for (hit_col = 0; hit_col < COLS; hit_col = hit_col + 1) begin
      late_ahead[hit_col] =
          ((late_src[hit_col*UNIT_CHUNKS+:UNIT_CHUNKS] & block_ahead_reg) != {UNIT_CHUNKS{1'b0}});
      for (hit_chunk = 0; hit_chunk < WIN_CHUNKS; hit_chunk = hit_chunk + 1) begin
        late_hit[hit_chunk*COLS+hit_col] = ((late_src[hit_col*UNIT_CHUNKS+:UNIT_CHUNKS] &
            unit_sel[hit_chunk*UNIT_CHUNKS+:UNIT_CHUNKS]) != {UNIT_CHUNKS{1'b0}});
      end
      for (hit_chunk = 0; hit_chunk < BEAT_CHUNKS; hit_chunk = hit_chunk + 1) begin
        late_slot[hit_chunk*COLS+hit_col] = 1'b0;
        for (hit_src = 0; hit_src < UNIT_CHUNKS; hit_src = hit_src + 1) begin
          late_slot[hit_chunk*COLS+hit_col] = late_slot[hit_chunk*COLS+hit_col] ||
              (late_src[hit_col*UNIT_CHUNKS+hit_src] &&
               shift_hot_reg[(hit_chunk-hit_src+RES_CHUNKS)%BEAT_CHUNKS]);
        end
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
      ahead_fold[fold_chunk*COLS+:COLS] = unit_image_par[fold_chunk*COLS+:COLS] &
          {COLS{block_ahead_reg[fold_chunk]}};
      behind_fold[fold_chunk*COLS+:COLS] = unit_image_par[fold_chunk*COLS+:COLS] &
          {COLS{!block_ahead_reg[fold_chunk]}};
    end
    behind_fold[COLS-1:0] = behind_fold[COLS-1:0] ^ unit_image_par[BEAT_CHUNKS*COLS+:COLS];
    ahead_rot = {PAR_W{1'b0}};
    behind_rot = {PAR_W{1'b0}};
    for (rot_chunk = 0; rot_chunk < BEAT_CHUNKS; rot_chunk = rot_chunk + 1) begin
      for (rot_shift = 0; rot_shift < BEAT_CHUNKS; rot_shift = rot_shift + 1) begin
        ahead_rot[rot_chunk*COLS+:COLS] = ahead_rot[rot_chunk*COLS+:COLS] |
            (ahead_fold[((rot_chunk-rot_shift+BEAT_CHUNKS)%BEAT_CHUNKS)*COLS+:COLS] &
             {COLS{shift_hot_reg[rot_shift]}});
        behind_rot[rot_chunk*COLS+:COLS] = behind_rot[rot_chunk*COLS+:COLS] |
            (behind_fold[((rot_chunk-rot_shift+BEAT_CHUNKS)%BEAT_CHUNKS)*COLS+:COLS] &
             {COLS{shift_hot_reg[rot_shift]}});
      end
    end
  end

  // Build the parity bits of the block
  // Parity bit q serves every beat byte at q modulo 64N, which keeps it in
  // the byte column of q, so the block reads it at its own byte positions
  // wherever it lands. The late bytes ahead of the block join at the
  // window, late_close marks where.
  reg [PAR_W-1:0] acc_reg;
  reg [PAR_W-1:0] closing;
  reg [PAR_W-1:0] parity_early;
  reg [PAR_W-1:0] late_close;
  reg [PAR_W-1:0] late_open;
  integer class_chunk;

  always @(*) begin
    closing = acc_reg ^ ahead_rot;
    for (class_chunk = 0; class_chunk < BEAT_CHUNKS; class_chunk = class_chunk + 1) begin
      if (par_n1) begin
        parity_early[class_chunk*COLS+:COLS] = closing[(class_chunk%4)*COLS+:COLS] ^
            closing[(class_chunk%4+4)*COLS+:COLS] ^ closing[(class_chunk%4+8)*COLS+:COLS] ^
            closing[(class_chunk%4+12)*COLS+:COLS];
        late_close[class_chunk*COLS+:COLS] = late_slot[(class_chunk%4)*COLS+:COLS] |
            late_slot[(class_chunk%4+4)*COLS+:COLS] | late_slot[(class_chunk%4+8)*COLS+:COLS] |
            late_slot[(class_chunk%4+12)*COLS+:COLS];
      end else if (par_n2) begin
        parity_early[class_chunk*COLS+:COLS] = closing[(class_chunk%8)*COLS+:COLS] ^
            closing[(class_chunk%8+8)*COLS+:COLS];
        late_close[class_chunk*COLS+:COLS] = late_slot[(class_chunk%8)*COLS+:COLS] |
            late_slot[(class_chunk%8+8)*COLS+:COLS];
      end else begin
        parity_early[class_chunk*COLS+:COLS] = closing[class_chunk*COLS+:COLS];
        late_close[class_chunk*COLS+:COLS]   = late_slot[class_chunk*COLS+:COLS];
      end
      late_close[class_chunk*COLS+:COLS] = late_close[class_chunk*COLS+:COLS] & late_ahead;
      late_open[class_chunk*COLS+:COLS] = unit_late_par & ~late_ahead &
          late_slot[class_chunk*COLS+:COLS];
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
  reg [SLICE_CHUNK_W-1:0] block_chunk;
  integer place_chunk;
  integer place_src;
  integer place_col;

  always @(*) begin
    win_static = {WIN_W{1'b0}};
    beat_late  = {BEAT_W{1'b0}};
    for (place_chunk = 0; place_chunk < WIN_CHUNKS; place_chunk = place_chunk + 1) begin
      block_chunk = {SLICE_CHUNK_W{1'b0}};
      for (place_col = 0; place_col < COLS; place_col = place_col + 1) begin
        block_chunk[place_col*8] = parity_early[(place_chunk%BEAT_CHUNKS)*COLS+place_col];
      end
      win_static[place_chunk*SLICE_CHUNK_W+:SLICE_CHUNK_W] =
          block_chunk & {SLICE_CHUNK_W{block_sel_reg[place_chunk]}};
      for (place_src = 0; place_src < UNIT_CHUNKS; place_src = place_src + 1) begin
        win_static[place_chunk*SLICE_CHUNK_W+:SLICE_CHUNK_W] =
            win_static[place_chunk*SLICE_CHUNK_W+:SLICE_CHUNK_W] |
            (unit_image[place_src*SLICE_CHUNK_W+:SLICE_CHUNK_W] &
             {SLICE_CHUNK_W{unit_sel[place_chunk*UNIT_CHUNKS+place_src]}});
      end
    end
    for (place_chunk = 0; place_chunk < BEAT_CHUNKS; place_chunk = place_chunk + 1) begin
      for (place_col = 0; place_col < COLS; place_col = place_col + 1) begin
        beat_late[place_chunk*SLICE_CHUNK_W+place_col*8+:8] =
            unit_late[place_col*8+:8] & {8{consume && late_hit[place_chunk*COLS+place_col]}};
        beat_late[place_chunk*SLICE_CHUNK_W+place_col*8] =
            beat_late[place_chunk*SLICE_CHUNK_W+place_col*8] ^ (unit_late_par[place_col] &&
            consume && block_sel_reg[place_chunk] && late_close[place_chunk*COLS+place_col]);
      end
    end
  end

  // Keep the late bytes that land in the residue
  // They are applied when the residue beat is read, so the residue flops
  // do not wait for ack_num. A position counts residue chunks, and a drain
  // moves it down by one beat. The parity they close is applied only while
  // the control unit still shows the block in the low residue beat.
  reg [RES_DATA_W-1:0] res_reg;
  reg [LATE_W-1:0] res_late_reg;
  reg [COLS*RES_W-1:0] res_late_pos_reg;
  reg [PAR_W-1:0] res_par_patch_reg;
  reg [COLS*RES_W-1:0] late_pos_next;
  reg [COLS*RES_W-1:0] late_pos_drained;
  reg [PAR_W-1:0] par_patch_next;
  reg [BEAT_W-1:0] res_patch;
  reg late_pos_hit;
  integer keep_col;
  integer keep_chunk;

  always @(*) begin
    for (keep_col = 0; keep_col < COLS; keep_col = keep_col + 1) begin
      late_pos_next[keep_col*RES_W+:RES_W] = RES_NONE;
      for (keep_chunk = 0; keep_chunk < RES_CHUNKS; keep_chunk = keep_chunk + 1) begin
        if (late_hit[(keep_chunk+BEAT_CHUNKS)*COLS+keep_col]) begin
          late_pos_next[keep_col*RES_W+:RES_W] = keep_chunk[RES_W-1:0];
        end
      end
      late_pos_drained[keep_col*RES_W+:RES_W] =
          (res_late_pos_reg[keep_col*RES_W+:RES_W] >= RES_BEAT &&
           res_late_pos_reg[keep_col*RES_W+:RES_W] != RES_NONE) ?
          (res_late_pos_reg[keep_col*RES_W+:RES_W] - RES_BEAT) : RES_NONE;
    end
    for (keep_chunk = 0; keep_chunk < BEAT_CHUNKS; keep_chunk = keep_chunk + 1) begin
      for (keep_col = 0; keep_col < COLS; keep_col = keep_col + 1) begin
        par_patch_next[keep_chunk*COLS+keep_col] = unit_late_par[keep_col] &&
            late_close[keep_chunk*COLS+keep_col] && block_sel_reg[keep_chunk+BEAT_CHUNKS];
        late_pos_hit = (res_late_pos_reg[keep_col*RES_W+:RES_W] == keep_chunk[RES_W-1:0]);
        res_patch[keep_chunk*SLICE_CHUNK_W+keep_col*8+:8] =
            res_late_reg[keep_col*8+:8] & {8{late_pos_hit}};
        res_patch[keep_chunk*SLICE_CHUNK_W+keep_col*8] =
            res_patch[keep_chunk*SLICE_CHUNK_W+keep_col*8] ^
            (res_par_patch_reg[keep_chunk*COLS+keep_col] && res_block);
      end
    end
  end

  always @(posedge clk) begin
    if (flush) begin
      res_late_pos_reg <= {COLS{RES_NONE}};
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

  // Keep what does not fit in the beat
  always @(posedge clk) begin
    if (flush) begin
      res_reg <= {RES_DATA_W{1'b0}};
    end else if (consume || drain) begin
      res_reg <= res_data_next;
    end
  end

  // Output buffer
  // A shift register keeps the raw port on flop outputs. The control unit
  // picks the entry of each write.
  reg [BEAT_W-1:0] obuf_data_reg[0:OBUF_DEPTH-1];
  integer entry;

  always @(posedge clk) begin
    for (entry = 0; entry < OBUF_DEPTH; entry = entry + 1) begin
      if (obuf_load[entry]) begin
        obuf_data_reg[entry] <= beat_data;
      end else if (obuf_pop && entry < OBUF_DEPTH - 1) begin
        obuf_data_reg[entry] <= obuf_data_reg[entry+1];
      end
    end
  end

  assign raw_data = obuf_data_reg[0];

endmodule
