// Receive deformatter

module lk_rxdefmt (
    clk,
    rst,
    s_raw_valid,
    s_raw_data,
    cfg_fmt,
    raw_active,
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
  localparam FILL_W = 5;
  localparam UNIT_W = `LK_68B_GROUP_CHUNKS * `LK_CHUNK_BYTES * 8;
  localparam [FILL_W-1:0] BEAT_CHUNKS = `LK_CHUNKS;
  localparam STD_CRC_LSB = `LK_STD_CRC_BYTE * 8;
  localparam LAT_CRC0_LSB = `LK_LAT_CRC0_BYTE * 8;
  localparam LAT_CRC1_LSB = `LK_LAT_CRC1_BYTE * 8;
  localparam FLIT68_W = `LK_68B_FLIT_BYTES * 8;
  localparam FLIT68_PAYLOAD_LSB = 16;
  localparam FLIT68_CRC_LSB = FLIT68_PAYLOAD_LSB + `LK_LANE_W;

  input wire clk;
  input wire rst;
  input wire s_raw_valid;
  input wire [`LK_DATA_W-1:0] s_raw_data;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  output wire r2_valid;
  output wire [`LK_DATA_W-1:0] r2_data;
  output wire [HDR4_W-1:0] r2_hdr;
  output wire [`LK_LANES-1:0] r2_crc_ok;
  output wire [1:0] r2_part;
  output wire ce_crc;

  reg [`LK_FMT_W-1:0] fmt_reg;
  reg r0_valid_reg;
  reg [`LK_DATA_W-1:0] r0_data_reg;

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
  wire unit_valid;
  wire [1:0] unit_part;
  wire [UNIT_W-1:0] unit_data;
  wire [`LK_DATA_W-1:0] group_payload;
  wire [HDR4_W-1:0] group_hdr;
  wire [CRC_RX_W-1:0] group_crc;
  wire [`LK_DATA_W-1:0] unit_payload;
  wire [HDR4_W-1:0] unit_hdr;
  wire [CRC_PART_W-1:0] crc_part;
  wire [SEGMENTS-1:0] segment_ok;
  wire crc_fail;

  // Every format checks only the low four CRC-16 segments, so the upper
  // half of both 128-bit CRC buses is left unconnected.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CRC_W-1:0] payload_crc;
  wire [CRC_W-1:0] hdr_crc;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CRC_RX_W-1:0] calc_crc;

  // Copy the format locally so the wide selects start from a flop. The
  // format only changes while the link is down.
  always @(posedge clk) begin
    if (rst) begin
      fmt_reg <= `LK_FMT_RAW;
    end else begin
      fmt_reg <= cfg_fmt;
    end
  end

  assign fmt_68b = fmt_reg == `LK_FMT_68B;
  assign fmt_lat = (fmt_reg == `LK_FMT_LAT) || (fmt_reg == `LK_FMT_LATSPARE);

  // Register the raw beat (R0)
  always @(posedge clk) begin
    if (rst) begin
      r0_valid_reg <= 1'b0;
    end else begin
      r0_valid_reg <= s_raw_valid && raw_active;
    end
  end

  always @(posedge clk) begin
    if (s_raw_valid) begin
      r0_data_reg <= s_raw_data;
    end
  end

  // Align units in the gearbox (R1)
  // Every beat is full here. Parity removal will hand over fewer data
  // chunks, packed from chunk 0, in the beats that carry parity.
  lk_rxgearbox u_gearbox (
      .clk       (clk),
      .rst       (rst),
      .clear     (!raw_active),
      .cfg_fmt   (fmt_reg),
      .in_valid  (r0_valid_reg),
      .in_data   (r0_data_reg),
      .in_chunks (BEAT_CHUNKS),
      .unit_valid(unit_valid),
      .unit_part (unit_part),
      .unit_data (unit_data)
  );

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

  assign unit_payload = fmt_68b ? group_payload : unit_data[`LK_DATA_W-1:0];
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
      r1_valid_reg <= unit_valid;
    end
  end

  always @(posedge clk) begin
    if (unit_valid) begin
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

  // Flag each checked CRC, leaving parts not carried as good
  always @* begin
    case (fmt_reg)
      `LK_FMT_STD: begin
        crc_ok = {3'b111, &segment_ok[1:0]};
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        crc_ok = {
          2'b11, !r1_part_reg[1] || (&segment_ok[3:2]), !r1_part_reg[0] || (&segment_ok[1:0])
        };
      end
      `LK_FMT_68B: begin
        crc_ok = segment_ok;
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
