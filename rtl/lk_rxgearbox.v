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
  reg [FILL_W-1:0] chunks_reg;
  reg [SELECT_W-1:0] source_reg;
  reg [`LK_CHUNKS-1:0] held_reg;
  reg flit_full_reg;
  reg group_full_reg;
  reg next_first_reg;
  reg [`LK_DATA_W-1:0] residue_reg;

  wire fmt_68b;
  wire fmt_lat;
  wire accept;
  wire [FILL_W-1:0] chunks_next;
  wire [SUM_W-1:0] fill_sum;
  wire [SUM_W-1:0] unit_chunks;
  wire [FILL_W-1:0] fill_left;
  wire unit_done;
  wire first_half;
  wire next_first_half;
  wire [CHUNK_W-1:0] rotated[0:`LK_CHUNKS-1];
  wire [`LK_DATA_W-1:0] merged;
  wire [`LK_DATA_W-1:0] residue_next;
  wire [SELECT_W-1:0] source_next;
  wire [`LK_CHUNKS-1:0] held_next;
  wire [SUM_W-1:0] sum_next;
  wire unit_full;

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

  assign fmt_68b = cfg_fmt == `LK_FMT_68B;
  assign fmt_lat = (cfg_fmt == `LK_FMT_LAT) || (cfg_fmt == `LK_FMT_LATSPARE);

  // Count data chunks of the next beat, less any parity block in it
  assign chunks_next = next_skip ? BEAT_CHUNKS - next_skip_chunks : BEAT_CHUNKS;

  // Count chunks held and arriving
  assign accept = in_valid && !clear;
  assign fill_sum = {1'b0, fill_reg} + {1'b0, chunks_reg};
  assign unit_chunks = fmt_68b ? GROUP_CHUNKS : FLIT_CHUNKS;
  assign fill_left = fill_sum[FILL_W-1:0] - unit_chunks[FILL_W-1:0];
  assign unit_done = accept && (fill_sum >= unit_chunks);

  // Find latency-optimized halves completing in this beat
  assign first_half = accept && fmt_lat && (fill_reg < HALF_FILL) && (fill_sum >= FIRST_HALF_END);
  assign next_first_half = accept && fmt_lat && (fill_sum >= NEXT_HALF_END);

  // Predict the unit ends of the next beat for the wide selects
  // The format is applied after the flops, since it can change with the
  // first beat of a link.
  assign sum_next = {1'b0, fill_next} + {1'b0, chunks_next};
  assign unit_full = fmt_68b ? group_full_reg : flit_full_reg;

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
      wire [CHUNK_INDEX_W-1:0] offset;
      wire [CHUNK_INDEX_W-1:0] source;
      wire from_residue;

      // Decode the rotation for the next beat, stepping over its parity block
      assign offset = INDEX - fill_next[CHUNK_INDEX_W-1:0];
      assign source = (next_skip && (offset >= next_skip_chunk)) ?
          offset + next_skip_chunks[CHUNK_INDEX_W-1:0] : offset;
      assign source_next[chunk*`LK_CHUNKS+:`LK_CHUNKS] = {{(`LK_CHUNKS - 1) {1'b0}}, 1'b1} << source;
      assign held_next[chunk] = POSITION < fill_next;

      assign rotated[chunk] = pick_chunk(in_data, source_reg[chunk*`LK_CHUNKS+:`LK_CHUNKS]);

      // A following first half takes lanes 0 and 1 from the new beat
      assign from_residue = held_reg[chunk] && !(fmt_lat && next_first_reg && (chunk < HALF_CHUNKS));
      assign merged[chunk*CHUNK_W+:CHUNK_W] = from_residue ?
          residue_reg[chunk*CHUNK_W+:CHUNK_W] : rotated[chunk];

      // Keep what follows a finished unit, realigned to chunk 0. A group is
      // one chunk longer than the rotation, so its remainder starts one on.
      assign residue_next[chunk*CHUNK_W+:CHUNK_W] = !unit_full ? merged[chunk*CHUNK_W+:CHUNK_W] :
          fmt_68b ? rotated[NEXT_INDEX] : rotated[chunk];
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

  // Keep the rotation selects, the held mask, the unit ends and the chunk
  // count of the next beat as flops beside the fill level, so the wide muxes
  // start from registers instead of a decoder. The next beat's parity block
  // is known a cycle ahead from the stream count, which moves only with a beat.
  always @(posedge clk) begin
    if (rst) begin
      fill_reg <= {FILL_W{1'b0}};
      chunks_reg <= BEAT_CHUNKS;
      source_reg <= SOURCE_RESET;
      held_reg <= {`LK_CHUNKS{1'b0}};
      flit_full_reg <= 1'b1;
      group_full_reg <= 1'b0;
      next_first_reg <= 1'b0;
    end else begin
      fill_reg <= fill_next;
      chunks_reg <= chunks_next;
      source_reg <= source_next;
      held_reg <= held_next;
      flit_full_reg <= sum_next >= FLIT_CHUNKS;
      group_full_reg <= sum_next >= GROUP_CHUNKS;
      next_first_reg <= sum_next >= NEXT_HALF_END;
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
