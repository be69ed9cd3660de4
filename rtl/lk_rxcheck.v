// Receive unit check

module lk_rxcheck (
    clk,
    rst,
    cfg_fmt,
    raw_active,
    beat_valid,
    unit_valid,
    unit_part,
    unit_data,
    r2_valid,
    r2_data,
    r2_hdr,
    r2_crc_ok,
    r2_part,
    ce_crc
);

  `include "lk_defs.vh"

  localparam HDR4_W = `LK_LANES * `LK_HDR_W;
  localparam CRC_PART_W = 512;
  localparam CRC_W = 128;
  localparam CRC_RX_W = 64;
  localparam CRC32_W = 32;
  localparam CRC16_W = 16;
  localparam SEGMENTS = CRC_RX_W / CRC16_W;
  localparam UNIT_W = `LK_68B_GROUP_CHUNKS * `LK_CHUNK_BYTES * 8;
  localparam STD_CRC_LSB = `LK_STD_CRC_BYTE * 8;
  localparam LAT_CRC0_LSB = `LK_LAT_CRC0_BYTE * 8;
  localparam LAT_CRC1_LSB = `LK_LAT_CRC1_BYTE * 8;
  localparam FLIT68_W = `LK_68B_FLIT_BYTES * 8;
  localparam FLIT68_PAYLOAD_LSB = 16;
  localparam FLIT68_CRC_LSB = FLIT68_PAYLOAD_LSB + `LK_LANE_W;
  localparam TYPE_W = 2;
  localparam CHUNK_W = 8 * `LK_CHUNK_BYTES;

  input wire clk;
  input wire rst;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire beat_valid;
  input wire unit_valid;
  input wire [1:0] unit_part;
  input wire [UNIT_W-1:0] unit_data;
  output wire r2_valid;
  output wire [`LK_DATA_W-1:0] r2_data;
  output wire [HDR4_W-1:0] r2_hdr;
  output wire [`LK_LANES-1:0] r2_crc_ok;
  output wire [1:0] r2_part;
  output wire ce_crc;

  reg [`LK_FMT_W-1:0] fmt_reg;

  reg r1_valid_reg;
  reg [1:0] r1_part_reg;
  reg [`LK_DATA_W-1:0] r1_data_reg;
  reg [HDR4_W-1:0] r1_hdr_reg;
  reg [CRC_RX_W-1:0] r1_crc_rx_reg;
  reg [CRC_PART_W-1:0] r1_crc_part_reg;

  reg r2_valid_reg;
  reg [1:0] r2_part_reg;
  reg [`LK_DATA_W-1:0] r2_data_reg;
  reg [HDR4_W-1:0] r2_hdr_reg;
  reg [`LK_LANES-1:0] r2_crc_ok_reg;
  reg ce_crc_reg;

  reg [CRC_RX_W-1:0] unit_crc_rx;
  reg [`LK_LANES-1:0] crc_ok;

  wire fmt_68b;
  wire fmt_lat;
  wire [`LK_DATA_W-1:0] group_payload;
  wire [HDR4_W-1:0] group_hdr;
  wire [CRC_RX_W-1:0] group_crc;
  wire [`LK_DATA_W-1:0] unit_payload;
  wire [HDR4_W-1:0] unit_hdr;
  wire [CRC_PART_W-1:0] crc_part;
  wire [SEGMENTS-1:0] segment_ok;
  wire [`LK_LANES-1:0] type_ok;
  wire crc_fail;

  // Every format checks only the low four CRC-16 segments, so the upper
  // half of both 128-bit CRC buses is left unconnected.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CRC_W-1:0] payload_crc;
  wire [CRC_W-1:0] hdr_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRC_RX_W-1:0] calc_crc;

  // Keep a format flop of its own
  // A format input would reach the first CRC stage too late, so the CRC
  // selects start from this flop. The format only changes while the link is
  // down.
  always @(posedge clk) begin
    if (rst) begin
      fmt_reg <= `LK_FMT_RAW;
    end else begin
      fmt_reg <= cfg_fmt;
    end
  end

  assign fmt_68b = fmt_reg == `LK_FMT_68B;
  assign fmt_lat = (fmt_reg == `LK_FMT_LAT) || (fmt_reg == `LK_FMT_LATSPARE);

  // Unpack the four 68B flits of a group
  genvar flit;
  generate
    for (flit = 0; flit < `LK_LANES; flit = flit + 1) begin : g_flit
      wire [FLIT68_W-1:0] flit_bytes;

      assign flit_bytes = unit_data[flit*FLIT68_W+:FLIT68_W];
      assign group_hdr[flit*`LK_HDR_W+:`LK_HDR_W] = flit_bytes[`LK_HDR_W-1:0];
      assign group_payload[flit*`LK_LANE_W+:`LK_LANE_W] =
          flit_bytes[FLIT68_PAYLOAD_LSB+:`LK_LANE_W];
      assign group_crc[flit*CRC16_W+:CRC16_W] = {
        flit_bytes[FLIT68_CRC_LSB+:8], flit_bytes[FLIT68_CRC_LSB+8+:8]
      };
    end
  endgenerate

  // Select the payload chunk by chunk
  // The payload select feeds the CRC trees as well as R1, so every chunk
  // takes its select from a flop of its own and not from one decode that
  // needs buffers for 2048 loads. Each flop loads a kept copy of the
  // format, which keeps synthesis from joining the flops.
  genvar chunk;
  generate
    for (chunk = 0; chunk < `LK_CHUNKS; chunk = chunk + 1) begin : g_chunk
      (* dont_touch = "true" *)
      wire [`LK_FMT_W-1:0] chunk_fmt;
      reg chunk_68b_reg;

      assign chunk_fmt = cfg_fmt;

      always @(posedge clk) begin
        chunk_68b_reg <= !rst && (chunk_fmt == `LK_FMT_68B);
      end

      assign unit_payload[chunk*CHUNK_W+:CHUNK_W] = chunk_68b_reg ?
          group_payload[chunk*CHUNK_W+:CHUNK_W] : unit_data[chunk*CHUNK_W+:CHUNK_W];
    end
  endgenerate

  assign unit_hdr = fmt_68b ? group_hdr : {{(HDR4_W - `LK_HDR_W) {1'b0}}, unit_data[`LK_HDR_W-1:0]};

  // Collect the received CRC fields
  always @* begin
    if (fmt_68b) begin
      unit_crc_rx = group_crc;
    end else if (fmt_lat) begin
      unit_crc_rx = {
        {(CRC_RX_W - 2 * CRC32_W) {1'b0}},
        unit_data[LAT_CRC1_LSB+:CRC32_W],
        unit_data[LAT_CRC0_LSB+:CRC32_W]
      };
    end else begin
      unit_crc_rx = {{(CRC_RX_W - CRC32_W) {1'b0}}, unit_data[STD_CRC_LSB+:CRC32_W]};
    end
  end

  // Start the CRC on the payload
  lk_crc_s1 u_crc_s1 (
      .data(unit_payload),
      .fmt (fmt_reg),
      .part(crc_part)
  );

  always @(posedge clk) begin
    if (rst) begin
      r1_valid_reg <= 1'b0;
    end else begin
      r1_valid_reg <= unit_valid && raw_active;
    end
  end

  // Load on every beat rather than on a unit, so the wide enable starts
  // from a flop and not from raw_active through the gearbox.
  always @(posedge clk) begin
    if (beat_valid) begin
      r1_part_reg <= unit_part;
      r1_data_reg <= unit_payload;
      r1_hdr_reg <= unit_hdr;
      r1_crc_rx_reg <= unit_crc_rx;
      r1_crc_part_reg <= crc_part;
    end
  end

  // Finish the CRC and fold in the headers (R2)
  lk_crc_s2 u_crc_s2 (
      .part(r1_crc_part_reg),
      .fmt (fmt_reg),
      .crc (payload_crc)
  );

  lk_crc_hdr u_crc_hdr (
      .hdr    (r1_hdr_reg),
      .fmt    (fmt_reg),
      .contrib(hdr_crc)
  );

  assign calc_crc = payload_crc[CRC_RX_W-1:0] ^ hdr_crc[CRC_RX_W-1:0];

  // Compare per CRC-16 segment
  genvar segment;
  generate
    for (segment = 0; segment < SEGMENTS; segment = segment + 1) begin : g_segment
      assign segment_ok[segment] = calc_crc[segment*CRC16_W+:CRC16_W] ==
          r1_crc_rx_reg[segment*CRC16_W+:CRC16_W];
    end
  endgenerate

  // Check the header types, which come from a flop
  genvar lane;
  generate
    for (lane = 0; lane < `LK_LANES; lane = lane + 1) begin : g_type
      wire [TYPE_W-1:0] hdr_type;

      assign hdr_type = r1_hdr_reg[lane*`LK_HDR_W+:TYPE_W];
      assign type_ok[lane] = (hdr_type == `LK_TYPE_PAYLOAD) || (hdr_type == `LK_TYPE_NOP);
    end
  endgenerate

  // Flag each checked CRC, leaving parts not carried as good
  // A header of reserved type is flagged as a failed CRC, so the log and the
  // retry stage treat both alike.
  always @* begin
    case (fmt_reg)
      `LK_FMT_STD: begin
        crc_ok = {3'b111, type_ok[0] && (&segment_ok[1:0])};
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        crc_ok = {
          2'b11,
          !r1_part_reg[1] || (&segment_ok[3:2]),
          !r1_part_reg[0] || (type_ok[0] && (&segment_ok[1:0]))
        };
      end
      `LK_FMT_68B: begin
        crc_ok = type_ok & segment_ok;
      end
      default: begin
        crc_ok = {`LK_LANES{1'b1}};
      end
    endcase
  end

  assign crc_fail = !(&crc_ok);

  // Drop units in flight when the link leaves Active, since the partner
  // replays every unit that was not acknowledged.
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      r2_valid_reg <= 1'b0;
      ce_crc_reg   <= 1'b0;
    end else begin
      r2_valid_reg <= r1_valid_reg;
      ce_crc_reg   <= r1_valid_reg && crc_fail;
    end
  end

  always @(posedge clk) begin
    if (r1_valid_reg) begin
      r2_part_reg <= r1_part_reg;
      r2_data_reg <= r1_data_reg;
      r2_hdr_reg <= r1_hdr_reg;
      r2_crc_ok_reg <= crc_ok;
    end
  end

  assign r2_valid = r2_valid_reg;
  assign r2_part = r2_part_reg;
  assign r2_data = r2_data_reg;
  assign r2_hdr = r2_hdr_reg;
  assign r2_crc_ok = r2_crc_ok_reg;
  assign ce_crc = ce_crc_reg;

endmodule
