// Transmit gearbox cover points

module lk_txgearbox_chk (
    clk,
    rst,
    raw_active,
    consume,
    fmt_68b,
    par_n1,
    par_n2,
    block_now_reg,
    block_chunks,
    ahead_reg,
    shift_hot_reg
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic raw_active;
  input logic consume;
  input logic fmt_68b;
  input logic par_n1;
  input logic par_n2;
  input logic block_now_reg;
  input logic [4:0] block_chunks;
  input logic [`LK_68B_GROUP_CHUNKS-1:0] ahead_reg;
  input logic [`LK_CHUNKS-1:0] shift_hot_reg;

  logic [3:0] shift;
  logic [3:0] phase;
  logic block_in_unit;
  logic block_before;
  logic split_seen_reg;
  logic split_then_down_reg;

  // Find the chunk where the placed unit starts
  // A block ahead of the unit moves the unit behind it. Only a 68B group can
  // hold a block, after the chunks that ahead_reg marks.
  always_comb begin
    shift = 4'd0;
    for (int chunk = 0; chunk < `LK_CHUNKS; chunk++) begin
      if (shift_hot_reg[chunk]) shift = 4'(chunk);
    end
  end

  assign block_in_unit = consume && block_now_reg && ahead_reg[0];
  assign block_before = consume && block_now_reg && !ahead_reg[0];
  assign phase = shift + (block_before ? block_chunks[3:0] : 4'd0);

  // Follow a group split by a block across a drop of the raw interface
  always_ff @(posedge clk) begin
    if (rst) begin
      split_seen_reg <= 1'b0;
      split_then_down_reg <= 1'b0;
    end else begin
      if (block_in_unit && fmt_68b) split_seen_reg <= 1'b1;
      if (split_seen_reg && !raw_active) split_then_down_reg <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst);

  // Blocks placed per N
  c_tx_block_n1 :
  cover property ((block_in_unit || block_before) && par_n1);
  c_tx_block_n2 :
  cover property ((block_in_unit || block_before) && par_n2);
  c_tx_block_n4 :
  cover property ((block_in_unit || block_before) && !par_n1 && !par_n2);

  // Phases of 256-byte flits
  c_phase_0 :
  cover property (consume && !fmt_68b && (phase == 4'd0));
  c_phase_64 :
  cover property (consume && !fmt_68b && (phase == 4'd4));
  c_phase_128 :
  cover property (consume && !fmt_68b && (phase == 4'd8));
  c_phase_192 :
  cover property (consume && !fmt_68b && (phase == 4'd12));

  // 68B groups around blocks
  c_block_in_group :
  cover property (fmt_68b && block_in_unit);
  c_block_in_group_after_retrain :
  cover property (fmt_68b && block_in_unit && split_then_down_reg);

endmodule

bind lk_txgearbox lk_txgearbox_chk u_lk_txgearbox_chk (
    .clk(clk),
    .rst(rst),
    .raw_active(raw_active),
    .consume(consume),
    .fmt_68b(fmt_68b),
    .par_n1(par_n1),
    .par_n2(par_n2),
    .block_now_reg(block_now_reg),
    .block_chunks(block_chunks),
    .ahead_reg(ahead_reg),
    .shift_hot_reg(shift_hot_reg)
);
