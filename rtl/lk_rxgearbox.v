// Receive gearbox

module lk_rxgearbox (
    clk,
    rst,
    clear,
    cfg_fmt,
    in_valid,
    in_data,
    next_skip,
    next_skip_chunk,
    next_skip_chunks,
    unit_valid,
    unit_part,
    unit_data
);

  `include "lk_defs.vh"

  localparam CHUNK_W = `LK_CHUNK_BYTES * 8;
  localparam CHUNK_INDEX_W = 4;
  localparam FILL_W = 5;
  localparam SUM_W = 6;
  localparam UNIT_W = `LK_68B_GROUP_CHUNKS * CHUNK_W;
  localparam HALF_CHUNKS = `LK_CHUNKS / 2;
  localparam [SUM_W-1:0] FLIT_CHUNKS = `LK_CHUNKS;
  localparam [SUM_W-1:0] GROUP_CHUNKS = `LK_68B_GROUP_CHUNKS;
  localparam [SUM_W-1:0] FIRST_HALF_END = HALF_CHUNKS;
  localparam [SUM_W-1:0] NEXT_HALF_END = `LK_CHUNKS + HALF_CHUNKS;
  localparam [FILL_W-1:0] HALF_FILL = HALF_CHUNKS;
  localparam [FILL_W-1:0] BEAT_CHUNKS = `LK_CHUNKS;
  localparam SELECT_W = `LK_CHUNKS * `LK_CHUNKS;
  localparam [SELECT_W-1:0] SOURCE_RESET = straight_select(`LK_CHUNKS);

  input wire clk;
  input wire rst;
  input wire clear;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire in_valid;
  input wire [`LK_DATA_W-1:0] in_data;
  input wire next_skip;
  input wire [CHUNK_INDEX_W-1:0] next_skip_chunk;
  input wire [FILL_W-1:0] next_skip_chunks;
  output wire unit_valid;
  output wire [1:0] unit_part;
  output wire [UNIT_W-1:0] unit_data;

  reg [FILL_W-1:0] fill_reg;
  reg [FILL_W-1:0] fill_next;
  reg [SUM_W-1:0] sum_reg;
  reg [SELECT_W-1:0] source_reg;
  reg [`LK_CHUNKS-1:0] from_residue_reg;
  reg flit_full_reg;
  reg group_full_reg;
  reg [`LK_DATA_W-1:0] residue_reg;
  reg [`LK_FMT_W-1:0] fmt_reg;
  reg unit_full_reg;
  reg group_fmt_reg;

  wire fmt_lat;
  wire count_68b;
  wire count_full;
  wire [CHUNK_INDEX_W-1:0] fill_taken;
  wire accept;
  wire [FILL_W-1:0] chunks_next;
  wire [SUM_W-1:0] fill_sum;
  wire [FILL_W-1:0] unit_chunks;
  wire [FILL_W-1:0] fill_left;
  wire unit_done;
  wire first_half;
  wire next_first_half;
  wire [CHUNK_W-1:0] rotated[0:`LK_CHUNKS-1];
  wire [`LK_DATA_W-1:0] merged;
  wire [`LK_DATA_W-1:0] residue_next;
  wire [SELECT_W-1:0] source_next;
  wire [`LK_CHUNKS-1:0] from_residue_next;
  wire [SUM_W-1:0] sum_next;
  wire next_68b;
  wire next_lat;

  // Build the selects of an empty gearbox, each chunk from its own place
  function [SELECT_W-1:0] straight_select;
    input integer count;
    integer place;
    begin
      straight_select = {SELECT_W{1'b0}};
      for (place = 0; place < count; place = place + 1) begin
        straight_select[place*count+place] = 1'b1;
      end
    end
  endfunction

  // Find the source chunk of a place for a fill level
  // The source steps over the parity block of the next beat.
  function [`LK_CHUNKS-1:0] rotation;
    input [CHUNK_INDEX_W-1:0] place;
    input [CHUNK_INDEX_W-1:0] fill;
    input skip;
    input [CHUNK_INDEX_W-1:0] skip_chunk;
    input [CHUNK_INDEX_W-1:0] skip_chunks;
    reg [CHUNK_INDEX_W-1:0] offset;
    reg [CHUNK_INDEX_W-1:0] source;
    begin
      offset   = place - fill;
      source   = (skip && (offset >= skip_chunk)) ? offset + skip_chunks : offset;
      rotation = {{(`LK_CHUNKS - 1) {1'b0}}, 1'b1} << source;
    end
  endfunction

  // Pick one chunk of the beat by a one-hot select
  function [CHUNK_W-1:0] pick_chunk;
    input [`LK_DATA_W-1:0] beat;
    input [`LK_CHUNKS-1:0] select;
    integer source;
    begin
      pick_chunk = {CHUNK_W{1'b0}};
      for (source = 0; source < `LK_CHUNKS; source = source + 1) begin
        pick_chunk = pick_chunk | (beat[source*CHUNK_W+:CHUNK_W] & {CHUNK_W{select[source]}});
      end
    end
  endfunction

  // Register the format
  // The wide selects below come from flops loaded with the format of the
  // next cycle, so the gearbox keeps its own format flop beside them.
  always @(posedge clk) begin
    if (rst) begin
      fmt_reg <= `LK_FMT_RAW;
    end else begin
      fmt_reg <= cfg_fmt;
    end
  end

  assign fmt_lat  = (fmt_reg == `LK_FMT_LAT) || (fmt_reg == `LK_FMT_LATSPARE);
  assign next_68b = !rst && (cfg_fmt == `LK_FMT_68B);
  assign next_lat = !rst && ((cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE));

  // Decode the format again for the counts
  // The wide selects of the data load their decode with buffers, so the fill
  // level takes a copy of its own, which keeps those buffers off the path
  // into the rotation selects.
  (* dont_touch = "true" *)
  wire [`LK_FMT_W-1:0] count_fmt;

  assign count_fmt = fmt_reg;
  assign count_68b = count_fmt == `LK_FMT_68B;

  // Count data chunks of the next beat, less any parity block in it
  assign chunks_next = next_skip ? BEAT_CHUNKS - next_skip_chunks : BEAT_CHUNKS;

  // Count chunks held and arriving
  // The fill level and the data chunks of the beat are summed a cycle ahead
  // into a flop, and the unit ends come from the flops of the two unit sizes.
  assign accept = in_valid && !clear;
  assign fill_sum = sum_reg;
  assign unit_chunks = count_68b ? GROUP_CHUNKS[FILL_W-1:0] : FLIT_CHUNKS[FILL_W-1:0];
  assign fill_left = fill_sum[FILL_W-1:0] - unit_chunks;
  assign count_full = count_68b ? group_full_reg : flit_full_reg;
  assign unit_done = accept && count_full;
  assign fill_taken = count_full ? fill_left[CHUNK_INDEX_W-1:0] : fill_sum[CHUNK_INDEX_W-1:0];

  // Find latency-optimized halves completing in this beat
  assign first_half = accept && fmt_lat && (fill_reg < HALF_FILL) && (fill_sum >= FIRST_HALF_END);
  assign next_first_half = accept && fmt_lat && (fill_sum >= NEXT_HALF_END);

  // Predict the unit ends of the next beat for the wide selects
  // The format can change with the first beat of a link, so the selects
  // take the format of the next cycle from the input.
  assign sum_next = {1'b0, fill_next} + {1'b0, chunks_next};

  always @(posedge clk) begin
    unit_full_reg <= next_68b ? (sum_next >= GROUP_CHUNKS) : (rst || (sum_next >= FLIT_CHUNKS));
    group_fmt_reg <= next_68b;
  end

  // Rotate the beat behind the residue and merge
  // The wide selects come from flops set a cycle ahead and leave out the
  // beat valid and the clear, so raw_active, which arrives late, never
  // reaches them. Data merged in a cycle without a beat is not loaded.
  genvar chunk;
  generate
    for (chunk = 0; chunk < `LK_CHUNKS; chunk = chunk + 1) begin : g_chunk
      localparam [CHUNK_INDEX_W-1:0] INDEX = chunk;
      localparam integer NEXT_INDEX = (chunk + 1) % `LK_CHUNKS;
      localparam [FILL_W-1:0] POSITION = chunk;
      wire [`LK_CHUNKS-1:0] source_hold;
      wire [`LK_CHUNKS-1:0] source_taken;
      wire [`LK_CHUNKS-1:0] source_clear;

      // Decode the rotation for the next beat at each fill level it can meet
      // The beat valid and the clear pick one last, since both come late.
      assign source_hold = rotation(
          INDEX,
          fill_reg[CHUNK_INDEX_W-1:0],
          next_skip,
          next_skip_chunk,
          next_skip_chunks[CHUNK_INDEX_W-1:0]
      );
      assign source_taken = rotation(
          INDEX, fill_taken, next_skip, next_skip_chunk, next_skip_chunks[CHUNK_INDEX_W-1:0]
      );
      assign source_clear = rotation(
          INDEX,
          {CHUNK_INDEX_W{1'b0}},
          next_skip,
          next_skip_chunk,
          next_skip_chunks[CHUNK_INDEX_W-1:0]
      );
      assign source_next[chunk*`LK_CHUNKS+:`LK_CHUNKS] = clear ? source_clear :
          (in_valid ? source_taken : source_hold);

      // Merge the residue held in front of the next beat
      // A following first half takes lanes 0 and 1 from the new beat.
      assign from_residue_next[chunk] = (POSITION < fill_next) &&
          !(next_lat && (sum_next >= NEXT_HALF_END) && (chunk < HALF_CHUNKS));

      assign rotated[chunk] = pick_chunk(in_data, source_reg[chunk*`LK_CHUNKS+:`LK_CHUNKS]);
      assign merged[chunk*CHUNK_W+:CHUNK_W] = from_residue_reg[chunk] ?
          residue_reg[chunk*CHUNK_W+:CHUNK_W] : rotated[chunk];

      // Keep what follows a finished unit, realigned to chunk 0. A group is
      // one chunk longer than the rotation, so its remainder starts one on.
      assign residue_next[chunk*CHUNK_W+:CHUNK_W] = !unit_full_reg ?
          merged[chunk*CHUNK_W+:CHUNK_W] : group_fmt_reg ? rotated[NEXT_INDEX] : rotated[chunk];
    end
  endgenerate

  // Append the seventeenth chunk of a group, which wraps to rotated chunk 0
  assign unit_data  = {rotated[0], merged};
  assign unit_valid = unit_done || first_half;
  assign unit_part  = fmt_lat ? {unit_done, first_half || next_first_half} : 2'b11;

  // Advance the fill level
  always @* begin
    if (clear) begin
      fill_next = {FILL_W{1'b0}};
    end else if (!accept) begin
      fill_next = fill_reg;
    end else if (unit_done) begin
      fill_next = fill_left;
    end else begin
      fill_next = fill_sum[FILL_W-1:0];
    end
  end

  // Keep the rotation selects, the merge mask, the unit ends and the chunks
  // held and arriving with the next beat as flops beside the fill level, so
  // the wide muxes start from registers instead of a decoder. The next beat's
  // parity block is known a cycle ahead from the stream count, which moves
  // only with a beat.
  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= {FILL_W{1'b0}};
      sum_reg <= {1'b0, BEAT_CHUNKS};
      source_reg <= SOURCE_RESET;
      from_residue_reg <= {`LK_CHUNKS{1'b0}};
      flit_full_reg <= 1'b1;
      group_full_reg <= 1'b0;
    end else begin
      fill_reg <= fill_next;
      sum_reg <= sum_next;
      source_reg <= source_next;
      from_residue_reg <= from_residue_next;
      flit_full_reg <= sum_next >= FLIT_CHUNKS;
      group_full_reg <= sum_next >= GROUP_CHUNKS;
    end
  end

  // Load the residue on every beat, cleared or not, so the enable starts from
  // a flop. The fill level of zero after a clear hides what it holds.
  always @(posedge clk) begin
    if (in_valid) begin
      residue_reg <= residue_next;
    end
  end

endmodule
