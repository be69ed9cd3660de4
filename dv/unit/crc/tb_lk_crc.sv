// Flit CRC unit testbench

module tb_lk_crc;
  `include "lk_defs.vh"

  import "DPI-C" function int unsigned tb_crc32(
    input bit [`LK_DATA_W-1:0] data,
    input int offset,
    input int len
  );
  import "DPI-C" function int unsigned tb_crc16(
    input bit [`LK_DATA_W-1:0] data,
    input int offset,
    input int len
  );

  localparam int RandomVectors = 6000;
  localparam int ReportEvery = 1000;

  logic [`LK_DATA_W-1:0] data;
  logic [`LK_FMT_W-1:0] fmt;
  logic [63:0] hdr;
  logic [511:0] part;
  logic [127:0] crc_payload;
  logic [127:0] crc_header;
  logic [127:0] crc_final;

  int errors = 0;
  int checks = 0;

  logic [511:0] part_rx;
  logic [127:0] crc_payload_rx;

  lk_crc_s1 #(
      .COVER_RESERVED(0)
  ) u_s1 (
      .data(data),
      .fmt (fmt),
      .part(part)
  );

  lk_crc_s1 u_s1_rx (
      .data(data),
      .fmt (fmt),
      .part(part_rx)
  );

  lk_crc_s2 u_s2_rx (
      .part(part_rx),
      .fmt (fmt),
      .crc (crc_payload_rx)
  );

  lk_crc_s2 u_s2 (
      .part(part),
      .fmt (fmt),
      .crc (crc_payload)
  );

  lk_crc_hdr u_hdr (
      .hdr    (hdr),
      .fmt    (fmt),
      .contrib(crc_header)
  );

  assign crc_final = crc_payload ^ crc_header;

  // Set a byte of a flit image
  function automatic void put_byte(ref bit [`LK_DATA_W-1:0] image, input int pos,
                                   input logic [7:0] value);
    image[pos*8+:8] = value;
  endfunction

  // Compare one result field
  task automatic expect_field(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s fmt=%0d got %h want %h", what, fmt, got, want);
    end
  endtask

  // Build the expected CRCs for the current inputs
  task automatic check_vector();
    bit [`LK_DATA_W-1:0] image;
    logic [127:0] want;
    int lane;
    int pos;
    want  = '0;
    image = '0;
    case (fmt)
      `LK_FMT_STD: begin
        put_byte(image, 0, hdr[7:0]);
        put_byte(image, 1, hdr[15:8]);
        for (pos = 2; pos < `LK_STD_CRC_BYTE; pos++) put_byte(image, pos, data[pos*8+:8]);
        want[31:0] = tb_crc32(image, 0, `LK_STD_CRC_BYTE);
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        put_byte(image, 0, hdr[7:0]);
        put_byte(image, 1, hdr[15:8]);
        for (pos = 2; pos < `LK_LAT_CRC0_BYTE; pos++) put_byte(image, pos, data[pos*8+:8]);
        for (pos = 128; pos < `LK_LAT_CRC1_BYTE; pos++) begin
          if (fmt == `LK_FMT_LATSPARE || pos < `LK_LAT_SPARE_BYTE)
            put_byte(image, pos, data[pos*8+:8]);
        end
        want[31:0]  = tb_crc32(image, 0, `LK_LAT_CRC0_BYTE);
        want[63:32] = tb_crc32(image, 128, `LK_LAT_CRC1_BYTE - 128);

        // Check the receive view, which covers the reserved bytes as sent
        for (pos = `LK_LAT_SPARE_BYTE; pos < `LK_LAT_CRC1_BYTE; pos++)
          put_byte(image, pos, data[pos*8+:8]);
        expect_field("receive CRC1", {96'b0, crc_payload_rx[63:32] ^ crc_header[63:32]},
                     {96'b0, tb_crc32(image, 128, `LK_LAT_CRC1_BYTE - 128)});
      end
      `LK_FMT_68B: begin
        for (lane = 0; lane < `LK_LANES; lane++) begin
          image = '0;
          put_byte(image, 0, hdr[lane*16+:8]);
          put_byte(image, 1, hdr[lane*16+8+:8]);
          for (pos = 0; pos < `LK_LANE_BYTES; pos++)
          put_byte(image, 2 + pos, data[(lane*`LK_LANE_BYTES+pos)*8+:8]);
          want[lane*16+:16] = 16'(tb_crc16(image, 0, `LK_68B_FLIT_BYTES - 2));
        end
      end
      default: want = '0;
    endcase
    if (fmt == `LK_FMT_RAW) begin
      checks++;
      if (part !== '0) begin
        errors++;
        $display("ERROR: raw format drives partials %h", part);
      end
    end
    expect_field("final crc", crc_final, want);
  endtask

  // Drive one vector
  task automatic apply(input logic [`LK_FMT_W-1:0] vec_fmt, input logic [`LK_DATA_W-1:0] vec_data,
                       input logic [63:0] vec_hdr);
    fmt  = vec_fmt;
    data = vec_data;
    hdr  = vec_hdr;
    #1;
    check_vector();
  endtask

  // Pick a random format with a flit structure
  function automatic logic [`LK_FMT_W-1:0] random_fmt();
    case ($urandom_range(
        4, 0
    ))
      0: return `LK_FMT_STD;
      1: return `LK_FMT_LAT;
      2: return `LK_FMT_LATSPARE;
      3: return `LK_FMT_68B;
      default: return `LK_FMT_RAW;
    endcase
  endfunction

  function automatic logic [`LK_DATA_W-1:0] random_data();
    logic [`LK_DATA_W-1:0] value;
    for (int word = 0; word < `LK_DATA_W / 32; word++) value[word*32+:32] = $urandom();
    return value;
  endfunction

  initial begin
    bit [`LK_DATA_W-1:0] text;
    logic [`LK_FMT_W-1:0] fmts[4];
    int vec;
    int bit_pos;

    // Check the references on their published check values
    text = '0;
    for (int i = 0; i < 9; i++) text[i*8+:8] = 8'h31 + 8'(i);
    checks++;
    if (tb_crc32(text, 0, 9) != 32'hCBF43926) begin
      errors++;
      $display("ERROR: zlib crc32 check value %h", tb_crc32(text, 0, 9));
    end
    checks++;
    if (tb_crc16(text, 0, 9) != 32'h29B1) begin
      errors++;
      $display("ERROR: CRC-16 check value %h", tb_crc16(text, 0, 9));
    end
    $display("reference check values done");

    // Run directed corner vectors
    fmts[0] = `LK_FMT_STD;
    fmts[1] = `LK_FMT_LAT;
    fmts[2] = `LK_FMT_LATSPARE;
    fmts[3] = `LK_FMT_68B;
    foreach (fmts[f]) begin
      apply(fmts[f], '0, '0);
      apply(fmts[f], '1, '1);
      apply(fmts[f], '0, 64'h0123_4567_89AB_CDEF);
      for (bit_pos = 0; bit_pos < `LK_DATA_W; bit_pos += 7) begin
        apply(fmts[f], `LK_DATA_W'(1) << bit_pos, '0);
      end
      for (bit_pos = 0; bit_pos < 64; bit_pos++) begin
        apply(fmts[f], '0, 64'(1) << bit_pos);
      end
    end
    $display("directed vectors done: %0d checks, %0d errors", checks, errors);

    // Run random vectors
    for (vec = 1; vec <= RandomVectors; vec++) begin
      apply(random_fmt(), random_data(), {$urandom(), $urandom()});
      if (vec % ReportEvery == 0)
        $display("random vectors: %0d of %0d, %0d errors", vec, RandomVectors, errors);
    end

    if (errors == 0 && checks > RandomVectors) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED (%0d errors in %0d checks)", errors, checks);
    $finish;
  end

endmodule
