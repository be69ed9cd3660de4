// Transmit formatter
module lk_txfmt (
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
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    hold,
    t3_valid,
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
  localparam UNIT_BYTES = `LK_68B_GROUP_BYTES;
  localparam UNIT_W = 8 * UNIT_BYTES;
  localparam WINDOW_W = 2 * BEAT_W;
  localparam KIND_BITS = `LK_LANES * `LK_KIND_W;
  localparam HDR4_W = `LK_LANES * `LK_HDR_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam CRC_W = 128;
  localparam CRC32_W = 32;
  localparam CRC16_W = 16;
  localparam FLIT68_W = 8 * `LK_68B_FLIT_BYTES;
  localparam RES_W = 5;
  localparam OBUF_DEPTH = 2;
  localparam OBUF_CNT_W = 2;
  localparam REFUND_W = 9;
  localparam [RES_W-1:0] RES_FULL = `LK_CHUNKS;
  localparam [OBUF_CNT_W-1:0] OBUF_FULL = OBUF_DEPTH;
  localparam [REFUND_W-1:0] BEAT_CHUNKS = `LK_CHUNKS;
  localparam [REFUND_W-1:0] GROUP_CHUNKS = `LK_68B_GROUP_CHUNKS;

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
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [BEAT_W-1:0] m_raw_data;
  output wire hold;
  output wire t3_valid;
  output wire gb_need_fill;
  output wire tx_ack_done;
  output wire [`LK_SEQ_W-1:0] tx_ack_done_num;
  output wire tx_ack_done_nak;
  output wire refund_valid;
  output wire [REFUND_W-1:0] refund_chunks;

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
  reg [HDR4_W-1:0] t3_hdr_reg;
  reg [`LK_LANES-1:0] t3_hdr_ack_reg;
  reg t3_must_reg;
  reg t3_carries_ack_reg;

  reg [BEAT_W-1:0] res_reg;
  reg [RES_W-1:0] res_chunks_reg;
  reg res_must_reg;
  reg res_done_reg;
  reg [`LK_SEQ_W-1:0] res_done_num_reg;
  reg res_done_nak_reg;

  reg [BEAT_W-1:0] obuf_data_reg[0:OBUF_DEPTH-1];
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

  // Finish the payload CRC
  wire [CRC_W-1:0] payload_crc;

  lk_crc_s2 u_crc_s2 (
      .part(t2_crc_part),
      .fmt (cfg_fmt),
      .crc (payload_crc)
  );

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
        if (lane_payload && t2_explicit) begin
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

  assign t3_valid = t3_valid_reg;

  // Send each NAK in one header only
  // The receive side keeps its NAK pending until a header carrying it has
  // left whole, which takes several cycles. Headers formed meanwhile carry
  // the plain ack, so the partner sees one NAK per error episode. A flush
  // clears the mark, so a NAK lost with the flushed beats is sent again.
  reg nak_formed_reg;
  reg [`LK_SEQ_W-1:0] nak_formed_num_reg;
  wire nak_field = ack_nak && !(nak_formed_reg && (nak_formed_num_reg == ack_num));


  // Fill in the ack fields at T4
  reg [HDR4_W-1:0] hdr_live;
  reg [`LK_HDR_W-1:0] live_lane_hdr;
  integer live_lane;
  integer patch_lane;
  wire [CRC_W-1:0] hdr_crc;
  reg [UNIT_W-1:0] hdr_patch;
  wire [UNIT_W-1:0] unit_live;

  always @(*) begin
    for (live_lane = 0; live_lane < `LK_LANES; live_lane = live_lane + 1) begin
      live_lane_hdr = t3_hdr_reg[live_lane*`LK_HDR_W+:`LK_HDR_W];
      if (t3_hdr_ack_reg[live_lane]) begin
        live_lane_hdr[`LK_HDR_NUM] = ack_num;
        live_lane_hdr[`LK_HDR_NAK] = nak_field;
      end
      hdr_live[live_lane*`LK_HDR_W+:`LK_HDR_W] = live_lane_hdr;
    end
  end

  lk_crc_hdr u_crc_hdr (
      .hdr    (hdr_live),
      .fmt    (cfg_fmt),
      .contrib(hdr_crc)
  );

  // Place header bytes and fold the header CRC into the CRC bytes
  always @(*) begin
    hdr_patch = {UNIT_W{1'b0}};
    case (cfg_fmt)
      `LK_FMT_STD: begin
        hdr_patch[`LK_HDR_W-1:0] = hdr_live[`LK_HDR_W-1:0];
        hdr_patch[`LK_STD_CRC_BYTE*8+:CRC32_W] = hdr_crc[CRC32_W-1:0];
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        hdr_patch[`LK_HDR_W-1:0] = hdr_live[`LK_HDR_W-1:0];
        hdr_patch[`LK_LAT_CRC0_BYTE*8+:CRC32_W] = hdr_crc[CRC32_W-1:0];
      end
      `LK_FMT_68B: begin
        for (patch_lane = 0; patch_lane < `LK_LANES; patch_lane = patch_lane + 1) begin
          hdr_patch[patch_lane*FLIT68_W+:`LK_HDR_W] = hdr_live[patch_lane*`LK_HDR_W+:`LK_HDR_W];
          hdr_patch[patch_lane*FLIT68_W+`LK_HDR_W+`LK_LANE_W+:8] = hdr_crc[patch_lane*CRC16_W+8+:8];
          hdr_patch[patch_lane*FLIT68_W+`LK_HDR_W+`LK_LANE_W+8+:8] = hdr_crc[patch_lane*CRC16_W+:8];
        end
      end
      default: hdr_patch = {UNIT_W{1'b0}};
    endcase
  end

  assign unit_live = t3_image_reg ^ hdr_patch;

  // Gearbox
  // The residue sits at the start of the next beat with zeros above it, and
  // the unit is shifted past it on the 16-byte grid, so the beat is a plain OR.
  wire consume = raw_active && t3_valid_reg && !hold;

  // Mark the NAK as formed
  always @(posedge clk) begin
    if (rst || !raw_active || !ack_nak) begin
      nak_formed_reg <= 1'b0;
    end else if (consume && t3_carries_ack_reg && nak_field) begin
      nak_formed_reg     <= 1'b1;
      nak_formed_num_reg <= ack_num;
    end
  end
  wire drain = raw_active && (res_chunks_reg == RES_FULL) && (obuf_count_reg != OBUF_FULL);
  wire obuf_write = consume || drain;
  wire [WINDOW_W-1:0] window;
  wire [BEAT_W-1:0] beat_data;
  wire [RES_W-1:0] res_chunks_after;
  wire unit_done_now;
  wire res_done_now;

  assign window = {{WINDOW_W - UNIT_W{1'b0}}, unit_live} << (res_chunks_reg[RES_W-2:0] * CHUNK_W);
  assign beat_data = consume ? (res_reg | window[BEAT_W-1:0]) : res_reg;
  assign res_chunks_after = res_chunks_reg + {{RES_W - 1{1'b0}}, fmt_68b};
  assign res_done_now = obuf_write && (res_chunks_reg != {RES_W{1'b0}}) && res_done_reg;
  assign unit_done_now = consume && (res_chunks_after == {RES_W{1'b0}}) && t3_carries_ack_reg;

  // Keep the tail of the unit just placed
  always @(posedge clk) begin
    if (rst || !raw_active) begin
      res_reg <= {BEAT_W{1'b0}};
      res_chunks_reg <= {RES_W{1'b0}};
      res_must_reg <= 1'b0;
      res_done_reg <= 1'b0;
    end else if (consume) begin
      res_reg <= window[WINDOW_W-1:BEAT_W];
      res_chunks_reg <= res_chunks_after;
      res_must_reg <= t3_must_reg;
      res_done_reg <= t3_carries_ack_reg;
    end else if (drain) begin
      res_reg <= {BEAT_W{1'b0}};
      res_chunks_reg <= {RES_W{1'b0}};
      res_must_reg <= 1'b0;
      res_done_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (consume) begin
      res_done_num_reg <= ack_num;
      res_done_nak_reg <= nak_field;
    end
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
      end else if (pop && entry < OBUF_DEPTH - 1) begin
        obuf_data_reg[entry] <= obuf_data_reg[entry+1];
      end
    end
  end

  always @(posedge clk) begin
    if (rst || !raw_active) begin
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
  // except through its own flop.
  wire [RES_W-1:0] res_chunks_next = consume ? res_chunks_after :
      (drain ? {RES_W{1'b0}} : res_chunks_reg);
  wire res_must_next = consume ? t3_must_reg : (!drain && res_must_reg);

  always @(posedge clk) begin
    if (rst || !raw_active) begin
      hold_reg <= 1'b0;
      gb_need_fill_reg <= 1'b0;
    end else begin
      hold_reg <= (obuf_count_next == OBUF_FULL) || (res_chunks_next == RES_FULL);
      gb_need_fill_reg <= res_must_next && (res_chunks_next != {RES_W{1'b0}}) &&
          (res_chunks_next != RES_FULL);
    end
  end

  assign gb_need_fill = gb_need_fill_reg;

  // Report acks that have left
  always @(posedge clk) begin
    if (rst || !raw_active) begin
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
      tx_ack_done_nak_reg <= nak_field;
    end
  end

  assign tx_ack_done = tx_ack_done_reg;
  assign tx_ack_done_num = tx_ack_done_num_reg;
  assign tx_ack_done_nak = tx_ack_done_nak_reg;

  // Refund what a flush drops
  // Every word taken from T2 was charged, so a word taken while the raw
  // interface is down counts as flushed too. Beats the PHY takes in the flush
  // cycle have left.
  wire [REFUND_W-1:0] word_chunks = fmt_68b ? GROUP_CHUNKS : BEAT_CHUNKS;
  wire [REFUND_W-1:0] flush_chunks =
      (t2_valid ? word_chunks : {REFUND_W{1'b0}}) +
      (t3_valid_reg ? word_chunks : {REFUND_W{1'b0}}) +
      {{REFUND_W - RES_W{1'b0}}, res_chunks_reg} +
      {{REFUND_W - OBUF_CNT_W - 4{1'b0}}, obuf_count_popped, 4'b0000};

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
