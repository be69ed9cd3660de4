// Flit header CRC contribution
module lk_crc_hdr (
    hdr,
    fmt,
    contrib
);
  `include "lk_defs.vh"

  localparam CRC32_W = 32;
  localparam CRC16_W = 16;
  localparam CRC_OUT_W = 128;
  localparam HDR_BYTES = `LK_HDR_W / 8;

  input wire [`LK_HDR_W*`LK_LANES-1:0] hdr;
  input wire [`LK_FMT_W-1:0] fmt;
  output reg [CRC_OUT_W-1:0] contrib;

  // Build CRC-32 rows for header bytes 0 and 1
  // Row o, bit 8q+i is set when header bit 8q+i flips CRC bit o, with the
  // header leading a covered range that ends at range_last.
  function [CRC32_W*`LK_HDR_W-1:0] crc32_rows;
    input integer range_last;
    integer pos;
    integer bit_index;
    integer row_bit;
    reg [CRC32_W-1:0] column;
    begin
      crc32_rows = {CRC32_W * `LK_HDR_W{1'b0}};
      column = `LK_CRC32_POLY;
      for (pos = range_last; pos >= 0; pos = pos - 1) begin
        for (bit_index = 7; bit_index >= 0; bit_index = bit_index - 1) begin
          if (pos < HDR_BYTES) begin
            for (row_bit = 0; row_bit < CRC32_W; row_bit = row_bit + 1) begin
              crc32_rows[row_bit*`LK_HDR_W+pos*8+bit_index] = column[row_bit];
            end
          end
          column = column[0] ? ((column >> 1) ^ `LK_CRC32_POLY) : (column >> 1);
        end
      end
    end
  endfunction

  // Build CRC-16 rows for header bytes 0 and 1
  function [CRC16_W*`LK_HDR_W-1:0] crc16_rows;
    input integer range_last;
    integer pos;
    integer bit_index;
    integer row_bit;
    reg [CRC16_W-1:0] column;
    begin
      crc16_rows = {CRC16_W * `LK_HDR_W{1'b0}};
      column = `LK_CRC16_POLY;
      for (pos = range_last; pos >= 0; pos = pos - 1) begin
        for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin
          if (pos < HDR_BYTES) begin
            for (row_bit = 0; row_bit < CRC16_W; row_bit = row_bit + 1) begin
              crc16_rows[row_bit*`LK_HDR_W+pos*8+bit_index] = column[row_bit];
            end
          end
          column = column[CRC16_W-1] ? ((column << 1) ^ `LK_CRC16_POLY) : (column << 1);
        end
      end
    end
  endfunction

  localparam [CRC32_W*`LK_HDR_W-1:0] STD_ROWS = crc32_rows(`LK_STD_CRC_BYTE - 1);
  localparam [CRC32_W*`LK_HDR_W-1:0] LAT_ROWS = crc32_rows(`LK_LAT_CRC0_BYTE - 1);
  localparam [CRC16_W*`LK_HDR_W-1:0] FLIT68_ROWS = crc16_rows(`LK_68B_FLIT_BYTES - 3);

  // Reduce each CRC bit over its row
  wire [CRC32_W-1:0] std_contrib;
  wire [CRC32_W-1:0] lat_contrib;
  wire [CRC16_W*`LK_LANES-1:0] flit68_contrib;

  genvar out_bit;
  genvar lane;
  generate
    for (out_bit = 0; out_bit < CRC32_W; out_bit = out_bit + 1) begin : g_crc32
      assign std_contrib[out_bit] = ^(hdr[`LK_HDR_W-1:0] & STD_ROWS[out_bit*`LK_HDR_W+:`LK_HDR_W]);
      assign lat_contrib[out_bit] = ^(hdr[`LK_HDR_W-1:0] & LAT_ROWS[out_bit*`LK_HDR_W+:`LK_HDR_W]);
    end

    for (lane = 0; lane < `LK_LANES; lane = lane + 1) begin : g_lane
      for (out_bit = 0; out_bit < CRC16_W; out_bit = out_bit + 1) begin : g_crc16
        assign flit68_contrib[lane*CRC16_W+out_bit] =
            ^(hdr[lane*`LK_HDR_W+:`LK_HDR_W] & FLIT68_ROWS[out_bit*`LK_HDR_W+:`LK_HDR_W]);
      end
    end
  endgenerate

  // Select by format
  always @(*) begin
    contrib = {CRC_OUT_W{1'b0}};
    case (fmt)
      `LK_FMT_STD: contrib[CRC32_W-1:0] = std_contrib;
      `LK_FMT_LAT, `LK_FMT_LATSPARE: contrib[CRC32_W-1:0] = lat_contrib;
      `LK_FMT_68B: contrib[CRC16_W*`LK_LANES-1:0] = flit68_contrib;
      default: contrib = {CRC_OUT_W{1'b0}};
    endcase
  end

endmodule
