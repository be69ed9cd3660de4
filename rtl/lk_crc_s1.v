// Flit CRC stage 1
module lk_crc_s1 (
    data,
    fmt,
    part
);
  `include "lk_defs.vh"

  // The receiver covers the reserved bytes of the latency-optimized format so
  // that an error in them is caught. The transmitter sends them as zero
  // whatever the protocol layer drove, so it leaves them out.
  parameter COVER_RESERVED = 1;

  localparam CHUNK_BITS = 8 * `LK_CHUNK_BYTES;
  localparam PART_W = 32;
  localparam CRC16_W = 16;

  input wire [`LK_DATA_W-1:0] data;
  input wire [`LK_FMT_W-1:0] fmt;
  output wire [`LK_CHUNKS*PART_W-1:0] part;

  // Build CRC-32 columns for one chunk
  // The column of chunk bit 8q+i holds the CRC bits that it flips. Columns
  // are the zero-input LFSR sequence walked back from the last covered bit,
  // so bytes outside [use_first, use_last] get none and are masked for free.
  function [CHUNK_BITS*PART_W-1:0] crc32_cols;
    input integer base;
    input integer use_first;
    input integer use_last;
    input integer range_last;
    integer pos;
    integer bit_index;
    reg [PART_W-1:0] column;
    begin
      crc32_cols = {CHUNK_BITS * PART_W{1'b0}};
      column = `LK_CRC32_POLY;
      for (pos = range_last; pos >= base; pos = pos - 1) begin
        for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
          if (pos <= base + `LK_CHUNK_BYTES - 1 && pos >= use_first && pos <= use_last) begin
            crc32_cols[((pos-base)*8+bit_index)*PART_W+:PART_W] = column;
          end
          column = column[0] ? ((column >> 1) ^ `LK_CRC32_POLY) : (column >> 1);
        end
      end
    end
  endfunction

  // Build CRC-16 columns for one chunk
  // Same scheme, most significant bit of each byte first.
  function [CHUNK_BITS*CRC16_W-1:0] crc16_cols;
    input integer base;
    input integer use_first;
    input integer use_last;
    input integer range_last;
    integer pos;
    integer bit_index;
    reg [CRC16_W-1:0] column;
    begin
      crc16_cols = {CHUNK_BITS * CRC16_W{1'b0}};
      column = `LK_CRC16_POLY;
      for (pos = range_last; pos >= base; pos = pos - 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (pos <= base + `LK_CHUNK_BYTES - 1 && pos >= use_first && pos <= use_last) begin
            crc16_cols[((pos-base)*8+bit_index)*CRC16_W+:CRC16_W] = column;
          end
          column = column[CRC16_W-1] ? ((column << 1) ^ `LK_CRC16_POLY) : (column << 1);
        end
      end
    end
  endfunction

  // Pick one CRC bit's row out of a column set
  function [CHUNK_BITS-1:0] crc32_row;
    input [CHUNK_BITS*PART_W-1:0] cols;
    input integer row_bit;
    integer in_bit;
    begin
      crc32_row = {CHUNK_BITS{1'b0}};
      for (in_bit = 0; in_bit < CHUNK_BITS; in_bit = in_bit + 1) begin
        crc32_row[in_bit] = cols[in_bit*PART_W+row_bit];
      end
    end
  endfunction

  function [CHUNK_BITS-1:0] crc16_row;
    input [CHUNK_BITS*CRC16_W-1:0] cols;
    input integer row_bit;
    integer in_bit;
    begin
      crc16_row = {CHUNK_BITS{1'b0}};
      for (in_bit = 0; in_bit < CHUNK_BITS; in_bit = in_bit + 1) begin
        crc16_row[in_bit] = cols[in_bit*CRC16_W+row_bit];
      end
    end
  endfunction

  // Covered ranges
  // Header bytes are masked as well, so the receiver may leave them in place.
  localparam STD_FIRST = 2;
  localparam STD_LAST = `LK_STD_CRC_BYTE - 1;
  localparam LAT0_LAST = `LK_LAT_CRC0_BYTE - 1;
  localparam LAT1_FIRST = `LK_BEAT_BYTES / 2;
  localparam LAT1_LAST = `LK_LAT_CRC1_BYTE - 1;
  localparam LAT1_PAYLOAD_LAST = `LK_LAT_SPARE_BYTE - 1;
  localparam FLIT68_FIRST = 2;
  localparam FLIT68_LAST = `LK_68B_FLIT_BYTES - 3;
  localparam CHUNKS_PER_LANE = `LK_LANE_BYTES / `LK_CHUNK_BYTES;

  genvar chunk;
  genvar out_bit;
  generate
    for (chunk = 0; chunk < `LK_CHUNKS; chunk = chunk + 1) begin : g_chunk
      localparam BASE = chunk * `LK_CHUNK_BYTES;
      localparam SECOND_HALF = (chunk >= `LK_CHUNKS / 2);
      localparam [CHUNK_BITS*PART_W-1:0] STD_COLS = crc32_cols(BASE, STD_FIRST, STD_LAST, STD_LAST);
      localparam LAT_FIRST = SECOND_HALF ? LAT1_FIRST : STD_FIRST;
      localparam LAT_LAST = SECOND_HALF ? LAT1_LAST : LAT0_LAST;
      localparam LAT_USE_LAST = !SECOND_HALF ? LAT0_LAST : COVER_RESERVED ? LAT1_LAST : LAT1_PAYLOAD_LAST;
      localparam [CHUNK_BITS*PART_W-1:0] LAT_COLS = crc32_cols(
          BASE, LAT_FIRST, LAT_USE_LAST, LAT_LAST
      );
      localparam [CHUNK_BITS*PART_W-1:0] SPARE_COLS = crc32_cols(
          BASE, LAT_FIRST, LAT_LAST, LAT_LAST
      );
      localparam [CHUNK_BITS*CRC16_W-1:0] FLIT68_COLS = crc16_cols(
          FLIT68_FIRST + (chunk % CHUNKS_PER_LANE) * `LK_CHUNK_BYTES,
          FLIT68_FIRST,
          FLIT68_LAST,
          FLIT68_LAST
      );

      wire [CHUNK_BITS-1:0] chunk_data;
      wire [PART_W-1:0] std_part;
      wire [PART_W-1:0] lat_part;
      wire [PART_W-1:0] spare_part;
      wire [CRC16_W-1:0] flit68_part;
      reg [PART_W-1:0] part_sel;

      assign chunk_data = data[chunk*CHUNK_BITS+:CHUNK_BITS];

      // Reduce each CRC bit over its row
      for (out_bit = 0; out_bit < PART_W; out_bit = out_bit + 1) begin : g_crc32
        localparam [CHUNK_BITS-1:0] ROW = crc32_row(STD_COLS, out_bit);
        assign std_part[out_bit] = ^(chunk_data & ROW);
      end

      // Share trees where the formats agree
      if (LAT_COLS == STD_COLS) begin : g_lat_shared
        assign lat_part = std_part;
      end else begin : g_lat_own
        for (out_bit = 0; out_bit < PART_W; out_bit = out_bit + 1) begin : g_lat_crc32
          localparam [CHUNK_BITS-1:0] ROW = crc32_row(LAT_COLS, out_bit);
          assign lat_part[out_bit] = ^(chunk_data & ROW);
        end
      end

      if (SPARE_COLS == LAT_COLS) begin : g_spare_lat
        assign spare_part = lat_part;
      end else if (SPARE_COLS == STD_COLS) begin : g_spare_std
        assign spare_part = std_part;
      end else begin : g_spare_own
        for (out_bit = 0; out_bit < PART_W; out_bit = out_bit + 1) begin : g_spare_crc32
          localparam [CHUNK_BITS-1:0] ROW = crc32_row(SPARE_COLS, out_bit);
          assign spare_part[out_bit] = ^(chunk_data & ROW);
        end
      end

      for (out_bit = 0; out_bit < CRC16_W; out_bit = out_bit + 1) begin : g_crc16
        localparam [CHUNK_BITS-1:0] ROW = crc16_row(FLIT68_COLS, out_bit);
        assign flit68_part[out_bit] = ^(chunk_data & ROW);
      end

      // Select by format
      always @(*) begin
        case (fmt)
          `LK_FMT_STD: part_sel = std_part;
          `LK_FMT_LAT: part_sel = lat_part;
          `LK_FMT_LATSPARE: part_sel = spare_part;
          `LK_FMT_68B: part_sel = {{PART_W - CRC16_W{1'b0}}, flit68_part};
          default: part_sel = {PART_W{1'b0}};
        endcase
      end

      assign part[chunk*PART_W+:PART_W] = part_sel;
    end
  endgenerate

endmodule
