// Flit CRC stage 2
module lk_crc_s2 (
    part,
    fmt,
    crc
);
  `include "lk_defs.vh"

  localparam PART_W = 32;
  localparam CRC32_W = 32;
  localparam CRC16_W = 16;
  localparam CRC_OUT_W = 128;
  localparam CHUNKS_PER_LANE = `LK_LANE_BYTES / `LK_CHUNK_BYTES;
  localparam HALF_CHUNKS = `LK_CHUNKS / 2;

  input wire [`LK_CHUNKS*PART_W-1:0] part;
  input wire [`LK_FMT_W-1:0] fmt;
  output reg [CRC_OUT_W-1:0] crc;

  // Advance a CRC-32 state over zero bytes
  function [CRC32_W-1:0] crc32_zero_advance;
    input [CRC32_W-1:0] state;
    input integer bytes;
    integer step;
    begin
      crc32_zero_advance = state;
      for (step = 0; step < 8 * bytes; step = step + 1) begin
        crc32_zero_advance = crc32_zero_advance[0] ?
            ((crc32_zero_advance >> 1) ^ `LK_CRC32_POLY) : (crc32_zero_advance >> 1);
      end
    end
  endfunction

  // Advance a CRC-16 state over zero bytes
  function [CRC16_W-1:0] crc16_zero_advance;
    input [CRC16_W-1:0] state;
    input integer bytes;
    integer step;
    begin
      crc16_zero_advance = state;
      for (step = 0; step < 8 * bytes; step = step + 1) begin
        crc16_zero_advance = crc16_zero_advance[CRC16_W-1] ?
            ((crc16_zero_advance << 1) ^ `LK_CRC16_POLY) : (crc16_zero_advance << 1);
      end
    end
  endfunction

  // Init and final XOR constants
  // The initial value shifted over the whole covered range, plus the final
  // XOR. CRC-16 has no final XOR.
  localparam STD_BYTES = `LK_STD_CRC_BYTE;
  localparam LAT_BYTES = `LK_LAT_CRC0_BYTE;
  localparam FLIT68_BYTES = `LK_68B_FLIT_BYTES - 2;
  localparam [CRC32_W-1:0] CRC32_ONES = {CRC32_W{1'b1}};
  localparam [CRC16_W-1:0] CRC16_INIT = `LK_CRC16_INIT;
  localparam [CRC32_W-1:0] STD_CONST = crc32_zero_advance(CRC32_ONES, STD_BYTES) ^ CRC32_ONES;
  localparam [CRC32_W-1:0] LAT_CONST = crc32_zero_advance(CRC32_ONES, LAT_BYTES) ^ CRC32_ONES;
  localparam [CRC16_W-1:0] FLIT68_CONST = crc16_zero_advance(CRC16_INIT, FLIT68_BYTES);

  // Fold chunk partials
  reg [CRC32_W-1:0] sum_all;
  reg [CRC32_W-1:0] sum_first;
  reg [CRC32_W-1:0] sum_second;
  reg [CRC16_W*`LK_LANES-1:0] sum_lane;
  integer chunk;

  always @(*) begin
    sum_first  = {CRC32_W{1'b0}};
    sum_second = {CRC32_W{1'b0}};
    sum_lane   = {CRC16_W * `LK_LANES{1'b0}};
    for (chunk = 0; chunk < `LK_CHUNKS; chunk = chunk + 1) begin
      if (chunk < HALF_CHUNKS) begin
        sum_first = sum_first ^ part[chunk*PART_W+:CRC32_W];
      end else begin
        sum_second = sum_second ^ part[chunk*PART_W+:CRC32_W];
      end
      sum_lane[(chunk/CHUNKS_PER_LANE)*CRC16_W+:CRC16_W] =
          sum_lane[(chunk/CHUNKS_PER_LANE)*CRC16_W+:CRC16_W] ^ part[chunk*PART_W+:CRC16_W];
    end
    sum_all = sum_first ^ sum_second;
  end

  // Add constants per format
  always @(*) begin
    crc = {CRC_OUT_W{1'b0}};
    case (fmt)
      `LK_FMT_STD: crc[CRC32_W-1:0] = sum_all ^ STD_CONST;
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        crc[CRC32_W-1:0] = sum_first ^ LAT_CONST;
        crc[2*CRC32_W-1:CRC32_W] = sum_second ^ LAT_CONST;
      end
      `LK_FMT_68B: begin
        crc[CRC16_W*`LK_LANES-1:0] = sum_lane ^ {`LK_LANES{FLIT68_CONST}};
      end
      default: crc = {CRC_OUT_W{1'b0}};
    endcase
  end

endmodule
