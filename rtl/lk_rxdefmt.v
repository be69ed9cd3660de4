// Receive deformatter

module lk_rxdefmt #(
    parameter MODULES = 1
) (
    clk,
    rst,
    s_raw_valid,
    s_raw_data,
    cfg_fmt,
    raw_active,
    par_rx_en,
    par_rx_n,
    rx_par_beat_valid,
    rx_par_beat,
    rx_par_block,
    rx_par_block_chunk,
    r2_valid,
    r2_data,
    r2_hdr,
    r2_crc_ok,
    r2_part,
    ce_crc
);

  `include "lk_defs.vh"

  localparam HDR4_W = `LK_LANES * `LK_HDR_W;
  localparam FILL_W = 5;
  localparam UNIT_W = `LK_68B_GROUP_CHUNKS * `LK_CHUNK_BYTES * 8;
  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam LANES = `LK_LANES * MODULES;

  input wire clk;
  input wire rst;
  input wire s_raw_valid;
  input wire [DATA_W-1:0] s_raw_data;
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire raw_active;
  input wire par_rx_en;
  input wire [`LK_PAR_N_W-1:0] par_rx_n;
  output wire rx_par_beat_valid;
  output wire [DATA_W-1:0] rx_par_beat;
  output wire rx_par_block;
  output wire [`LK_PHASE_W-1:0] rx_par_block_chunk;
  output wire r2_valid;
  output wire [DATA_W-1:0] r2_data;
  output wire [HDR4_W*MODULES-1:0] r2_hdr;
  output wire [LANES-1:0] r2_crc_ok;
  output wire [1:0] r2_part;
  output wire [MODULES-1:0] ce_crc;

  wire beat_valid;
  wire beat_clear;
  wire [DATA_W-1:0] beat_data;
  wire next_skip;
  wire [`LK_PHASE_W-1:0] next_skip_chunk;
  wire [FILL_W-1:0] next_skip_chunks;

  // The modules run in lockstep, so module 0's valid and halves stand for all
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MODULES-1:0] module_valid;
  wire [2*MODULES-1:0] module_part;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the raw beat and find the parity blocks (R0)
  lk_rxalign #(
      .MODULES(MODULES)
  ) u_align (
      .clk               (clk),
      .rst               (rst),
      .s_raw_valid       (s_raw_valid),
      .s_raw_data        (s_raw_data),
      .raw_active        (raw_active),
      .par_rx_en         (par_rx_en),
      .par_rx_n          (par_rx_n),
      .rx_par_beat_valid (rx_par_beat_valid),
      .rx_par_beat       (rx_par_beat),
      .rx_par_block      (rx_par_block),
      .rx_par_block_chunk(rx_par_block_chunk),
      .beat_valid        (beat_valid),
      .beat_clear        (beat_clear),
      .beat_data         (beat_data),
      .next_skip         (next_skip),
      .next_skip_chunk   (next_skip_chunk),
      .next_skip_chunks  (next_skip_chunks)
  );

  // Align and check each module's stream under the one block position
  genvar module_index;
  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      wire unit_valid;
      wire [1:0] unit_part;
      wire [UNIT_W-1:0] unit_data;

      // Align units in the gearbox, stripping parity (R1)
      lk_rxgearbox u_gearbox (
          .clk             (clk),
          .rst             (rst),
          .clear           (beat_clear),
          .cfg_fmt         (cfg_fmt),
          .in_valid        (beat_valid),
          .in_data         (beat_data[module_index*`LK_DATA_W+:`LK_DATA_W]),
          .next_skip       (next_skip),
          .next_skip_chunk (next_skip_chunk),
          .next_skip_chunks(next_skip_chunks),
          .unit_valid      (unit_valid),
          .unit_part       (unit_part),
          .unit_data       (unit_data)
      );

      // Unpack, check the CRCs and drop units in flight on link down (R1, R2)
      lk_rxcheck u_check (
          .clk       (clk),
          .rst       (rst),
          .cfg_fmt   (cfg_fmt),
          .raw_active(raw_active),
          .beat_valid(beat_valid),
          .unit_valid(unit_valid),
          .unit_part (unit_part),
          .unit_data (unit_data),
          .r2_valid  (module_valid[module_index]),
          .r2_data   (r2_data[module_index*`LK_DATA_W+:`LK_DATA_W]),
          .r2_hdr    (r2_hdr[module_index*HDR4_W+:HDR4_W]),
          .r2_crc_ok (r2_crc_ok[module_index*`LK_LANES+:`LK_LANES]),
          .r2_part   (module_part[2*module_index+:2]),
          .ce_crc    (ce_crc[module_index])
      );
    end
  endgenerate

  assign r2_valid = module_valid[0];
  assign r2_part  = module_part[1:0];

endmodule
