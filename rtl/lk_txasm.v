// Transmit format assembly
module lk_txasm #(
    parameter MODULES = 1,
    parameter MODULE_INDEX = 0
) (
    clk,
    rst,
    t2_valid,
    t2_data,
    t2_kind,
    t2_stack,
    t2_unit,
    t2_seq,
    t2_explicit,
    t2_crc_part,
    cfg_fmt,
    raw_active,
    ack_num,
    ack_nak,
    hold,
    unit_valid,
    unit_image,
    unit_image_par,
    unit_late,
    unit_late_par,
    unit_must,
    unit_carries_ack
);
  `include "lk_defs.vh"

  localparam BEAT_W = `LK_DATA_W;
  localparam UNIT_BYTES = `LK_68B_GROUP_BYTES;
  localparam UNIT_W = 8 * UNIT_BYTES;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam HDR4_W = `LK_LANES * `LK_HDR_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam CRC_W = 128;
  localparam CRC32_W = 32;
  localparam CRC16_W = 16;
  localparam FLIT68_W = 8 * `LK_68B_FLIT_BYTES;
  localparam LATE_BYTES = `LK_CHUNK_BYTES;
  localparam HDR_NUM_LSB = 4;
  localparam LATE_W = 8 * LATE_BYTES;

  input wire clk;
  input wire rst;
  input wire t2_valid;
  input wire [BEAT_W-1:0] t2_data;
  input wire [KIND_BITS-1:0] t2_kind;
  input wire [`LK_LANES-1:0] t2_stack;
  input wire t2_unit;
  input wire [`LK_SEQ_W-1:0] t2_seq;
  input wire t2_explicit;
  input wire [PART_W-1:0] t2_crc_part;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire [`LK_SEQ_W-1:0] ack_num;
  input wire ack_nak;
  input wire hold;
  output wire unit_valid;
  output wire [UNIT_W-1:0] unit_image;
  output wire [UNIT_BYTES-1:0] unit_image_par;
  output wire [LATE_W-1:0] unit_late;
  output wire [LATE_BYTES-1:0] unit_late_par;
  output wire unit_must;
  output wire unit_carries_ack;

  // Byte masks of the 256B payload fields
  function [BEAT_W-1:0] byte_range;
    input integer first;
    input integer last;
    integer pos;
    begin
      byte_range = {BEAT_W{1'b0}};
      for (pos = first; pos <= last; pos = pos + 1) begin
        byte_range[pos*8+:8] = 8'hFF;
      end
    end
  endfunction

  localparam HDR_BYTES = `LK_HDR_W / 8;
  localparam HALF_BYTES = `LK_BEAT_BYTES / 2;
  localparam STD_LAST = `LK_STD_CRC_BYTE - 1;
  localparam LAT0_LAST = `LK_LAT_CRC0_BYTE - 1;
  localparam LAT1_PAYLOAD_LAST = `LK_LAT_SPARE_BYTE - 1;
  localparam LAT1_LAST = `LK_LAT_CRC1_BYTE - 1;
  localparam [BEAT_W-1:0] STD_PAYLOAD = byte_range(HDR_BYTES, STD_LAST);
  localparam [BEAT_W-1:0] LAT_FIRST_HALF = byte_range(HDR_BYTES, LAT0_LAST);
  localparam [BEAT_W-1:0] LAT_SECOND_HALF = byte_range(HALF_BYTES, LAT1_PAYLOAD_LAST);
  localparam [BEAT_W-1:0] SPARE_SECOND_HALF = byte_range(HALF_BYTES, LAT1_LAST);
  localparam [BEAT_W-1:0] LAT_PAYLOAD = LAT_FIRST_HALF | LAT_SECOND_HALF;
  localparam [BEAT_W-1:0] SPARE_PAYLOAD = LAT_FIRST_HALF | SPARE_SECOND_HALF;

  // Format decode
  wire fmt_raw = (cfg_fmt == `LK_FMT_RAW);
  wire fmt_68b = (cfg_fmt == `LK_FMT_68B);

  // Pipeline state
  reg t3_valid_reg;
  reg [UNIT_W-1:0] t3_image_reg;
  reg [UNIT_BYTES-1:0] t3_image_par_reg;
  reg [HDR4_W-1:0] t3_hdr_reg;
  reg [`LK_LANES-1:0] t3_hdr_ack_reg;
  reg t3_must_reg;
  reg t3_carries_ack_reg;

  // Finish the payload CRC
  wire [CRC_W-1:0] payload_crc;

  lk_crc_s2 u_crc_s2 (
      .part(t2_crc_part),
      .fmt (cfg_fmt),
      .crc (payload_crc)
  );

  // Choose the numbered 256B header
  // With one module a payload flit carries its number when it is explicit.
  // With two, module 0's flit of a numbered unit carries the number and
  // module 1's the ack, whatever their kinds.
  function seq_header;
    input payload;
    input numbered;
    input explicit;
    begin
      if (MODULES == 1) begin
        seq_header = payload && explicit;
      end else begin
        seq_header = (MODULE_INDEX == 0) && numbered;
      end
    end
  endfunction

  reg [UNIT_W-1:0] image_next;
  reg [HDR4_W-1:0] hdr_next;
  reg [`LK_LANES-1:0] hdr_ack_next;
  reg must_next;
  reg carries_ack_next;
  reg [`LK_HDR_W-1:0] lane_hdr;
  reg lane_payload;
  integer place_lane;
  integer field_lane;

  // Place payload and CRC bytes
  always @(*) begin
    image_next = {UNIT_W{1'b0}};
    case (cfg_fmt)
      `LK_FMT_STD: begin
        image_next[BEAT_W-1:0] = t2_data & STD_PAYLOAD;
        image_next[`LK_STD_CRC_BYTE*8+:CRC32_W] = payload_crc[CRC32_W-1:0];
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        image_next[BEAT_W-1:0] = t2_data & ((cfg_fmt == `LK_FMT_LAT) ? LAT_PAYLOAD : SPARE_PAYLOAD);
        image_next[`LK_LAT_CRC0_BYTE*8+:CRC32_W] = payload_crc[CRC32_W-1:0];
        image_next[`LK_LAT_CRC1_BYTE*8+:CRC32_W] = payload_crc[2*CRC32_W-1:CRC32_W];
      end
      `LK_FMT_68B: begin
        for (place_lane = 0; place_lane < `LK_LANES; place_lane = place_lane + 1) begin
          image_next[place_lane*FLIT68_W+`LK_HDR_W+:`LK_LANE_W] = t2_data[place_lane*`LK_LANE_W+:`LK_LANE_W];
          image_next[place_lane*FLIT68_W+`LK_HDR_W+`LK_LANE_W+:8] = payload_crc[place_lane*CRC16_W+8+:8];
          image_next[place_lane*FLIT68_W+`LK_HDR_W+`LK_LANE_W+8+:8] = payload_crc[place_lane*CRC16_W+:8];
        end
      end
      default: image_next[BEAT_W-1:0] = t2_data;
    endcase
  end

  // Build the header fields known at T3
  // The ack number and NAK bit stay open until T4. Retry units and
  // ack-carrying NOPs must be completed, fill NOPs need not.
  always @(*) begin
    hdr_next = {HDR4_W{1'b0}};
    hdr_ack_next = {`LK_LANES{1'b0}};
    must_next = t2_unit;
    carries_ack_next = 1'b0;
    for (field_lane = 0; field_lane < `LK_LANES; field_lane = field_lane + 1) begin
      lane_payload = (t2_kind[field_lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_PAYLOAD);
      lane_hdr = {`LK_HDR_W{1'b0}};
      lane_hdr[`LK_HDR_TYPE] = lane_payload ? `LK_TYPE_PAYLOAD : `LK_TYPE_NOP;
      lane_hdr[`LK_HDR_STACK] = lane_payload && t2_stack[field_lane];
      if (fmt_68b) begin
        lane_hdr[`LK_HDR_NUMKIND] = field_lane[0] ? `LK_NUMKIND_ACK : `LK_NUMKIND_SEQ;
        lane_hdr[`LK_HDR_NUM] = field_lane[0] ? {`LK_SEQ_W{1'b0}} : t2_seq;
        hdr_ack_next[field_lane] = field_lane[0];
        hdr_next[field_lane*`LK_HDR_W+:`LK_HDR_W] = lane_hdr;
        if (t2_kind[field_lane*`LK_KIND_W+:`LK_KIND_W] == `LK_KIND_ACKNOP) begin
          must_next = 1'b1;
        end
      end else if (field_lane == 0 && !fmt_raw) begin
        if (seq_header(lane_payload, t2_unit, t2_explicit)) begin
          lane_hdr[`LK_HDR_NUMKIND] = `LK_NUMKIND_SEQ;
          lane_hdr[`LK_HDR_NUM] = t2_seq;
        end else begin
          lane_hdr[`LK_HDR_NUMKIND] = `LK_NUMKIND_ACK;
          hdr_ack_next[0] = 1'b1;
        end
        hdr_next[`LK_HDR_W-1:0] = lane_hdr;
        if (t2_kind[`LK_KIND_W-1:0] == `LK_KIND_ACKNOP) begin
          must_next = 1'b1;
        end
      end
    end
    carries_ack_next = |hdr_ack_next;
  end

  // Load T3
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      t3_valid_reg <= 1'b0;
    end else if (!hold) begin
      t3_valid_reg <= t2_valid;
    end
  end

  always @(posedge clk) begin
    if (t2_valid && !hold) begin
      t3_image_reg <= image_next;
      t3_hdr_reg <= hdr_next;
      t3_hdr_ack_reg <= hdr_ack_next;
      t3_must_reg <= must_next;
      t3_carries_ack_reg <= carries_ack_next;
    end
  end

  // Take the byte parity of the image with it
  // The gearbox folds the parity of the placed unit into its parity block
  // behind a select and a rotation, and the image flops already drive the
  // wide placement selects, so the parity comes from flops of its own.
  integer image_byte;

  always @(posedge clk) begin
    if (t2_valid && !hold) begin
      for (image_byte = 0; image_byte < UNIT_BYTES; image_byte = image_byte + 1) begin
        t3_image_par_reg[image_byte] <= ^image_next[image_byte*8+:8];
      end
    end
  end

  // Register the format for T4
  // The format changes only before the first unit of a stream reaches T1,
  // and a flop keeps its input delay off the header CRC paths.
  reg [`LK_FMT_W-1:0] t4_fmt_reg;

  always @(posedge clk) begin
    t4_fmt_reg <= cfg_fmt;
  end

  // Fill in the ack fields at T4
  // The header CRC is linear, so the registered fields, the ack number and
  // the NAK bit go through separate trees and meet in the last XOR. The NAK
  // bit comes straight from a flop of the receive side, so its tree is short.
  reg [HDR4_W-1:0] hdr_num;
  reg [HDR4_W-1:0] hdr_nak;
  integer ack_lane;
  wire [CRC_W-1:0] crc_fixed;
  wire [CRC_W-1:0] crc_num;
  wire [CRC_W-1:0] crc_nak;

  always @(*) begin
    hdr_num = {HDR4_W{1'b0}};
    hdr_nak = {HDR4_W{1'b0}};
    for (ack_lane = 0; ack_lane < `LK_LANES; ack_lane = ack_lane + 1) begin
      if (t3_hdr_ack_reg[ack_lane]) begin
        hdr_num[ack_lane*`LK_HDR_W+HDR_NUM_LSB+:`LK_SEQ_W] = ack_num;
        hdr_nak[ack_lane*`LK_HDR_W+`LK_HDR_NAK] = ack_nak;
      end
    end
  end

  lk_crc_hdr u_crc_fixed (
      .hdr    (t3_hdr_reg),
      .fmt    (t4_fmt_reg),
      .contrib(crc_fixed)
  );

  lk_crc_hdr u_crc_num (
      .hdr    (hdr_num),
      .fmt    (t4_fmt_reg),
      .contrib(crc_num)
  );

  lk_crc_hdr u_crc_nak (
      .hdr    (hdr_nak),
      .fmt    (t4_fmt_reg),
      .contrib(crc_nak)
  );

  // Collect the header bytes and the header CRC bytes
  // Byte i of the list lands at unit byte i modulo 16. A 68B flit has its
  // header at 68l and its CRC at 68l + 66, big-endian. A 256B flit has its
  // header at 0 and the CRC that covers it at 252 or 124, little-endian.
  function [LATE_W-1:0] late_bytes;
    input [`LK_FMT_W-1:0] fmt;
    input [HDR4_W-1:0] hdr;
    input [CRC_W-1:0] crc;
    integer lane;
    begin
      late_bytes = {LATE_W{1'b0}};
      case (fmt)
        `LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
          late_bytes[`LK_HDR_W-1:0] = hdr[`LK_HDR_W-1:0];
          late_bytes[LATE_W-CRC32_W+:CRC32_W] = crc[CRC32_W-1:0];
        end
        `LK_FMT_68B: begin
          for (lane = 0; lane < `LK_LANES; lane = lane + 1) begin
            late_bytes[lane*CRC32_W+:`LK_HDR_W] = hdr[lane*`LK_HDR_W+:`LK_HDR_W];
            late_bytes[lane*CRC32_W+`LK_HDR_W+:8] = crc[lane*CRC16_W+8+:8];
            late_bytes[lane*CRC32_W+`LK_HDR_W+8+:8] = crc[lane*CRC16_W+:8];
          end
        end
        default: late_bytes = {LATE_W{1'b0}};
      endcase
    end
  endfunction

  wire [LATE_W-1:0] late_fixed = late_bytes(t4_fmt_reg, t3_hdr_reg, crc_fixed);
  wire [LATE_W-1:0] late_num = late_bytes(t4_fmt_reg, hdr_num, crc_num);
  wire [LATE_W-1:0] late_nak = late_bytes(t4_fmt_reg, hdr_nak, crc_nak);
  assign unit_late = late_fixed ^ late_num ^ late_nak;

  // Find which ack number bits flip the parity of each late byte
  // Each CRC unit here sees one constant bit of the number in every lane, so
  // synthesis folds it to a table. The parity then takes one short XOR of
  // ack_num instead of a byte-wide XOR behind the CRC tree.
  wire [LATE_BYTES*`LK_SEQ_W-1:0] num_rows;
  genvar num_bit;
  genvar row_byte;

  generate
    for (num_bit = 0; num_bit < `LK_SEQ_W; num_bit = num_bit + 1) begin : g_num_row
      wire [`LK_HDR_W-1:0] row_lane = {{`LK_HDR_W - 1{1'b0}}, 1'b1} << (HDR_NUM_LSB + num_bit);
      wire [HDR4_W-1:0] row_hdr = {`LK_LANES{row_lane}};
      wire [CRC_W-1:0] row_crc;
      wire [LATE_W-1:0] row_late;

      lk_crc_hdr u_crc_row (
          .hdr    (row_hdr),
          .fmt    (t4_fmt_reg),
          .contrib(row_crc)
      );

      assign row_late = late_bytes(t4_fmt_reg, row_hdr, row_crc);

      for (row_byte = 0; row_byte < LATE_BYTES; row_byte = row_byte + 1) begin : g_byte
        assign num_rows[row_byte*`LK_SEQ_W+num_bit] = ^row_late[row_byte*8+:8];
      end
    end
  endgenerate

  // Take the byte parity of the late bytes from the same parts
  reg [LATE_BYTES-1:0] late_par;
  reg late_lane_ack;
  integer par_byte;

  always @(*) begin
    for (par_byte = 0; par_byte < LATE_BYTES; par_byte = par_byte + 1) begin
      late_lane_ack = (t4_fmt_reg == `LK_FMT_68B) ? t3_hdr_ack_reg[par_byte/4] : t3_hdr_ack_reg[0];
      late_par[par_byte] = ^late_fixed[par_byte*8+:8] ^
          (late_lane_ack && ^(ack_num & num_rows[par_byte*`LK_SEQ_W+:`LK_SEQ_W])) ^
          ^late_nak[par_byte*8+:8];
    end
  end

  // Hand the unit to the gearbox
  assign unit_valid = t3_valid_reg;
  assign unit_image = t3_image_reg;
  assign unit_image_par = t3_image_par_reg;
  assign unit_late_par = late_par;
  assign unit_must = t3_must_reg;
  assign unit_carries_ack = t3_carries_ack_reg;

endmodule
