// Receive beat alignment

module lk_rxalign #(
    parameter MODULES = 1
) (
    clk,
    rst,
    s_raw_valid,
    s_raw_data,
    raw_active,
    par_rx_en,
    par_rx_n,
    rx_par_beat_valid,
    rx_par_beat,
    rx_par_block,
    rx_par_block_chunk,
    beat_valid,
    beat_clear,
    beat_data,
    next_skip,
    next_skip_chunk,
    next_skip_chunks
);

  `include "lk_defs.vh"

  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam FILL_W = 5;
  localparam [FILL_W-1:0] BEAT_CHUNKS = `LK_CHUNKS;

  // Parity blocks follow every 4096 x N data chunks and last 4 x N chunks
  localparam PAR_COUNT_W = 15;
  localparam [PAR_COUNT_W-1:0] PAR_PERIOD_N1 = 15'd4096;
  localparam [PAR_COUNT_W-1:0] PAR_PERIOD_N2 = 15'd8192;
  localparam [PAR_COUNT_W-1:0] PAR_PERIOD_N4 = 15'd16384;
  localparam [FILL_W-1:0] PAR_CHUNKS_N1 = 5'd4;
  localparam [FILL_W-1:0] PAR_CHUNKS_N2 = 5'd8;
  localparam [FILL_W-1:0] PAR_CHUNKS_N4 = 5'd16;
  localparam [PAR_COUNT_W-1:0] PAR_BEAT_CHUNKS = `LK_CHUNKS;

  input wire clk;
  input wire rst;
  input wire s_raw_valid;
  input wire [DATA_W-1:0] s_raw_data;
  input wire raw_active;
  input wire par_rx_en;
  input wire [`LK_PAR_N_W-1:0] par_rx_n;
  output wire rx_par_beat_valid;
  output wire [DATA_W-1:0] rx_par_beat;
  output wire rx_par_block;
  output wire [`LK_PHASE_W-1:0] rx_par_block_chunk;
  output wire beat_valid;
  output wire beat_clear;
  output wire [DATA_W-1:0] beat_data;
  output wire next_skip;
  output wire [`LK_PHASE_W-1:0] next_skip_chunk;
  output wire [FILL_W-1:0] next_skip_chunks;

  reg r0_valid_reg;
  reg r0_active_reg;
  reg [DATA_W-1:0] r0_data_reg;
  reg r0_par_valid_reg;
  reg r0_block_reg;
  reg [`LK_PHASE_W-1:0] r0_block_chunk_reg;

  reg [PAR_COUNT_W-1:0] par_count_reg;
  reg [PAR_COUNT_W-1:0] par_count_next;
  reg [PAR_COUNT_W-1:0] par_period;
  reg [FILL_W-1:0] par_chunks;

  wire beat_take;
  wire next_block;
  wire [`LK_PHASE_W-1:0] next_block_chunk;
  wire [FILL_W-1:0] block_end;

  assign beat_take = s_raw_valid && raw_active;

  // Look up the block period and length of N
  always @* begin
    case (par_rx_n)
      `LK_PAR_N1: begin
        par_period = PAR_PERIOD_N1;
        par_chunks = PAR_CHUNKS_N1;
      end
      `LK_PAR_N2: begin
        par_period = PAR_PERIOD_N2;
        par_chunks = PAR_CHUNKS_N2;
      end
      default: begin
        par_period = PAR_PERIOD_N4;
        par_chunks = PAR_CHUNKS_N4;
      end
    endcase
  end

  // Find the parity block of the next beat
  // The count holds the data chunks since the last block, a multiple of 4N,
  // so a block is due in the next beat when fewer than 16 chunks remain. It
  // starts where the remainder ends, and blocks never span two beats.
  assign next_block = par_rx_en && (par_count_reg + PAR_BEAT_CHUNKS > par_period);
  assign next_block_chunk = -par_count_reg[`LK_PHASE_W-1:0];
  assign block_end = {1'b0, next_block_chunk} + par_chunks;

  // Count data chunks from Active entry
  always @* begin
    if (!beat_take) begin
      par_count_next = par_count_reg;
    end else if (next_block) begin
      par_count_next = {{(PAR_COUNT_W - FILL_W) {1'b0}}, BEAT_CHUNKS - block_end};
    end else begin
      par_count_next = par_count_reg + PAR_BEAT_CHUNKS;
    end
  end

  always @(posedge clk) begin
    if (rst || !raw_active || !par_rx_en) begin
      par_count_reg <= {PAR_COUNT_W{1'b0}};
    end else begin
      par_count_reg <= par_count_next;
    end
  end

  // Register the raw beat and its block position (R0)
  // The gearbox clears by the status of the cycle before, from a flop, so the
  // status input never reaches its wide selects. A beat taken in the last
  // ACTIVE cycle still enters the gearbox, and its unit is dropped at R1.
  always @(posedge clk) begin
    if (rst) begin
      r0_valid_reg <= 1'b0;
      r0_active_reg <= 1'b0;
      r0_par_valid_reg <= 1'b0;
      r0_block_reg <= 1'b0;
      r0_block_chunk_reg <= {`LK_PHASE_W{1'b0}};
    end else begin
      r0_valid_reg <= beat_take;
      r0_active_reg <= raw_active;
      r0_par_valid_reg <= beat_take && par_rx_en;
      r0_block_reg <= beat_take && next_block;
      r0_block_chunk_reg <= next_block_chunk;
    end
  end

  always @(posedge clk) begin
    if (s_raw_valid) begin
      r0_data_reg <= s_raw_data;
    end
  end

  // Hand the beat to the parity check as received
  assign rx_par_beat_valid = r0_par_valid_reg;
  assign rx_par_beat = r0_data_reg;
  assign rx_par_block = r0_block_reg;
  assign rx_par_block_chunk = r0_block_chunk_reg;

  // Hand the beat and the next block to the gearbox
  assign beat_valid = r0_valid_reg;
  assign beat_clear = !r0_active_reg;
  assign beat_data = r0_data_reg;
  assign next_skip = next_block;
  assign next_skip_chunk = next_block_chunk;
  assign next_skip_chunks = par_chunks;

endmodule
