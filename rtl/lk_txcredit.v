// Retimer credit counter

module lk_txcredit (
    clk,
    rst,
    cfg_valid,
    cfg_retimer,
    cfg_credits,
    fmt_68b,
    word_to_t2,
    t1_valid_next,
    charge_valid,
    charge_chunks,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    refund_valid,
    refund_chunks,
    credit_ok
);

  `include "lk_defs.vh"

  localparam UNIT_W = `LK_CREDIT_UNIT_W;
  localparam SUM_W = UNIT_W + 3;
  localparam FULL_W = `LK_NOP_CREDIT_W;
  localparam LOW_W = 3;
  localparam CHARGE_W = 5;
  localparam REFUND_W = 9;
  localparam CHUNK_SHIFT_W = 4;
  localparam AHEAD_W = 2;
  localparam [SUM_W-1:0] FLIT_COST = `LK_CHUNKS;
  localparam [SUM_W-1:0] GROUP_COST = `LK_68B_GROUP_CHUNKS;
  localparam [SUM_W-1:0] RESERVE = `LK_68B_GROUP_CHUNKS;
  localparam [UNIT_W-1:0] UNIT_MAX = {UNIT_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_retimer;
  input wire [`LK_CREDIT_W-1:0] cfg_credits;
  input wire fmt_68b;
  input wire word_to_t2;
  input wire t1_valid_next;
  input wire charge_valid;
  input wire [CHARGE_W-1:0] charge_chunks;
  input wire rx_credit_valid;
  input wire [LOW_W-1:0] rx_credit_low;
  input wire rx_credit_full_valid;
  input wire [FULL_W-1:0] rx_credit_full;
  input wire refund_valid;
  input wire [REFUND_W-1:0] refund_chunks;
  output wire credit_ok;

  reg config_seen_reg;
  reg [FULL_W-1:0] returned_reg;
  reg [FULL_W-1:0] returned_next;
  reg [FULL_W-1:0] return_delta;
  reg [UNIT_W-1:0] return_units_reg;
  reg [REFUND_W-1:0] refund_units_reg;
  reg [UNIT_W-1:0] units_reg;
  reg [UNIT_W-1:0] units_next;
  reg credit_ok_reg;
  reg credit_ok_next;

  wire config_load;
  wire [LOW_W-1:0] low_delta;
  wire [FULL_W-1:0] full_delta;
  wire return_clamp;
  wire [`LK_CREDIT_W-1:0] return_credits;
  wire [CHARGE_W-1:0] charge;
  wire [SUM_W-1:0] sum;
  wire sum_negative;
  wire sum_over;
  wire [SUM_W-1:0] cost;
  wire [SUM_W-1:0] need_one;
  wire [SUM_W-1:0] need_two;
  wire [SUM_W-1:0] need_three;
  wire [AHEAD_W-1:0] words_ahead;
  wire [UNIT_W-1:0] initial_units;

  assign config_load = cfg_valid && !config_seen_reg;
  assign initial_units = {cfg_credits, {CHUNK_SHIFT_W{1'b0}}};

  // Extend returned credit counts
  assign low_delta = rx_credit_low - returned_reg[LOW_W-1:0];
  assign full_delta = rx_credit_full - returned_reg;

  always @* begin
    return_delta  = {FULL_W{1'b0}};
    returned_next = returned_reg;
    if (rx_credit_full_valid) begin
      return_delta  = full_delta;
      returned_next = rx_credit_full;
    end else if (rx_credit_valid) begin
      return_delta  = {{(FULL_W - LOW_W) {1'b0}}, low_delta};
      returned_next = returned_reg + {{(FULL_W - LOW_W) {1'b0}}, low_delta};
    end
  end

  // Clamp the step to the largest advertised count
  // A partner never owes more than that, so a larger step can only come from a bad count.
  assign return_clamp   = |return_delta[FULL_W-1:`LK_CREDIT_W];
  assign return_credits = return_clamp ? {`LK_CREDIT_W{1'b1}} : return_delta[`LK_CREDIT_W-1:0];

  always @(posedge clk) begin
    if (rst || !cfg_valid) begin
      returned_reg     <= {FULL_W{1'b0}};
      return_units_reg <= {UNIT_W{1'b0}};
      refund_units_reg <= {REFUND_W{1'b0}};
    end else begin
      returned_reg     <= returned_next;
      return_units_reg <= {return_credits, {CHUNK_SHIFT_W{1'b0}}};
      refund_units_reg <= refund_valid ? refund_chunks : {REFUND_W{1'b0}};
    end
  end

  // Add returns and refunds, subtract the charge
  assign charge = charge_valid ? charge_chunks : {CHARGE_W{1'b0}};
  assign sum = {3'b000, units_reg} + {3'b000, return_units_reg} +
      {{(SUM_W - REFUND_W) {1'b0}}, refund_units_reg} - {{(SUM_W - CHARGE_W) {1'b0}}, charge};
  assign sum_negative = sum[SUM_W-1];
  assign sum_over = |sum[SUM_W-2:UNIT_W];

  always @* begin
    if (config_load) begin
      units_next = initial_units;
    end else if (!cfg_valid || sum_negative) begin
      units_next = {UNIT_W{1'b0}};
    end else if (sum_over) begin
      units_next = UNIT_MAX;
    end else begin
      units_next = sum[UNIT_W-1:0];
    end
  end

  // Check room for one more word behind those already committed
  assign cost = fmt_68b ? GROUP_COST : FLIT_COST;
  assign need_one = RESERVE + cost;
  assign need_two = need_one + cost;
  assign need_three = need_two + cost;
  assign words_ahead = {1'b0, word_to_t2} + {1'b0, t1_valid_next};

  always @* begin
    if (!cfg_retimer) begin
      credit_ok_next = 1'b1;
    end else if (!cfg_valid || config_load || sum_negative) begin
      credit_ok_next = 1'b0;
    end else begin
      case (words_ahead)
        2'd0: credit_ok_next = (sum >= need_one);
        2'd1: credit_ok_next = (sum >= need_two);
        default: credit_ok_next = (sum >= need_three);
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      config_seen_reg <= 1'b0;
      units_reg       <= {UNIT_W{1'b0}};
      credit_ok_reg   <= 1'b0;
    end else begin
      config_seen_reg <= cfg_valid;
      units_reg       <= units_next;
      credit_ok_reg   <= credit_ok_next;
    end
  end

  assign credit_ok = credit_ok_reg;

endmodule
