// Retimer credit counter

module lk_txcredit #(
    parameter MODULES = 1
) (
    clk,
    rst,
    cfg_valid,
    cfg_retimer,
    cfg_credits,
    raw_active,
    fmt_68b,
    word_to_t2,
    t1_valid_next,
    word_aligned,
    charge_valid,
    charge_chunks,
    rx_credit_valid,
    rx_credit_low,
    rx_credit_full_valid,
    rx_credit_full,
    credit_ok,
    fill_ok
);

  `include "lk_defs.vh"

  localparam UNIT_W = `LK_CREDIT_UNIT_W;
  localparam SUM_W = UNIT_W + 3;
  localparam FULL_W = `LK_NOP_CREDIT_W;
  localparam LOW_W = 3;
  localparam CHARGE_W = 4 + MODULES;
  localparam CHUNK_SHIFT_W = 4;
  localparam AHEAD_W = 2;
  localparam RETURN_W = `LK_CREDIT_W + MODULES - 1;
  localparam RETURN_UNITS_W = RETURN_W + CHUNK_SHIFT_W;
  localparam FLIT_COST_COUNT = `LK_CHUNKS * MODULES;
  localparam GROUP_COST_COUNT = `LK_68B_GROUP_CHUNKS * MODULES;
  localparam [SUM_W-1:0] FLIT_COST = FLIT_COST_COUNT[SUM_W-1:0];
  localparam [SUM_W-1:0] GROUP_COST = GROUP_COST_COUNT[SUM_W-1:0];
  localparam STEPS = 5;
  localparam [UNIT_W-1:0] UNIT_MAX = {UNIT_W{1'b1}};

  input wire clk;
  input wire rst;
  input wire cfg_valid;
  input wire cfg_retimer;
  input wire [`LK_CREDIT_W-1:0] cfg_credits;
  input wire raw_active;
  input wire fmt_68b;
  input wire word_to_t2;
  input wire t1_valid_next;
  input wire word_aligned;
  input wire charge_valid;
  input wire [CHARGE_W-1:0] charge_chunks;
  input wire [MODULES-1:0] rx_credit_valid;
  input wire [LOW_W*MODULES-1:0] rx_credit_low;
  input wire [MODULES-1:0] rx_credit_full_valid;
  input wire [FULL_W*MODULES-1:0] rx_credit_full;
  output wire credit_ok;
  output wire fill_ok;

  reg config_seen_reg;
  reg [MODULES-1:0] low_valid_reg;
  reg [LOW_W*MODULES-1:0] low_reg;
  reg [MODULES-1:0] full_valid_reg;
  reg [FULL_W*MODULES-1:0] full_reg;
  reg [FULL_W*MODULES-1:0] returned_reg;
  reg [FULL_W*MODULES-1:0] returned_next;
  reg [`LK_CREDIT_W*MODULES-1:0] module_delta;
  reg [RETURN_W-1:0] return_delta;
  reg [RETURN_UNITS_W-1:0] return_units_reg;
  reg [UNIT_W-1:0] units_reg;
  reg [UNIT_W-1:0] units_next;
  reg credit_ok_reg;
  reg credit_ok_next;
  reg fill_ok_reg;
  reg fill_ok_next;
  reg credit_without_t1;
  reg credit_with_t1;
  reg fill_without_t1;
  reg fill_with_t1;

  wire config_load;
  wire reload;
  wire [LOW_W*MODULES-1:0] low_delta;
  wire [FULL_W*MODULES-1:0] full_delta;
  wire [MODULES-1:0] full_ok;
  wire [SUM_W-1:0] cost;
  wire [SUM_W-1:0] base;
  wire [SUM_W-1:0] sum;
  wire sum_over;
  wire [AHEAD_W-1:0] words_ahead;
  wire [STEPS:1] base_pays;
  wire [UNIT_W-1:0] initial_units;

  assign config_load   = cfg_valid && !config_seen_reg;

  // Restart from the advertised credits while the raw interface is not Active
  // A retrain empties the retimer buffer and the partner restarts its count at zero, so the
  // count, the last report and the registered reports all start again at ACTIVE entry.
  assign reload        = config_load || !raw_active;
  assign initial_units = {cfg_credits, {CHUNK_SHIFT_W{1'b0}}};

  // Register the partner's credit reports
  // The reports come late from the receive side, and a cycle more only delays the return. Every
  // module's headers carry a running count of the credits returned on that module, so each
  // module keeps its own returned count.
  always @(posedge clk) begin
    if (rst || !cfg_valid || !raw_active) begin
      low_valid_reg  <= {MODULES{1'b0}};
      full_valid_reg <= {MODULES{1'b0}};
    end else begin
      low_valid_reg  <= rx_credit_valid;
      full_valid_reg <= rx_credit_full_valid;
    end
  end

  always @(posedge clk) begin
    low_reg  <= rx_credit_low;
    full_reg <= rx_credit_full;
  end

  // Extend returned credit counts
  // A full count that is behind the returned count, or ahead of it by more than the largest
  // advertised count, cannot come from a partner that counts what it frees, so it is ignored.
  // Taking it would add up to 511 credits that the retimer never freed.
  genvar module_index;
  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      localparam LOW_LSB = LOW_W * module_index;
      localparam FULL_LSB = FULL_W * module_index;
      localparam DELTA_LSB = `LK_CREDIT_W * module_index;

      assign low_delta[LOW_LSB+:LOW_W] = low_reg[LOW_LSB+:LOW_W] - returned_reg[FULL_LSB+:LOW_W];
      assign full_delta[FULL_LSB+:FULL_W] = full_reg[FULL_LSB+:FULL_W] -
          returned_reg[FULL_LSB+:FULL_W];
      assign full_ok[module_index] = !(|full_delta[FULL_LSB+`LK_CREDIT_W+:FULL_W-`LK_CREDIT_W]);

      always @* begin
        module_delta[DELTA_LSB+:`LK_CREDIT_W] = {`LK_CREDIT_W{1'b0}};
        returned_next[FULL_LSB+:FULL_W] = returned_reg[FULL_LSB+:FULL_W];
        if (full_valid_reg[module_index] && full_ok[module_index]) begin
          module_delta[DELTA_LSB+:`LK_CREDIT_W] = full_delta[FULL_LSB+:`LK_CREDIT_W];
          returned_next[FULL_LSB+:FULL_W] = full_reg[FULL_LSB+:FULL_W];
        end else if (low_valid_reg[module_index]) begin
          module_delta[DELTA_LSB+:`LK_CREDIT_W] = {
            {(`LK_CREDIT_W - LOW_W) {1'b0}}, low_delta[LOW_LSB+:LOW_W]
          };
          returned_next[FULL_LSB+:FULL_W] = returned_reg[FULL_LSB+:FULL_W] +
              {{(FULL_W - LOW_W) {1'b0}}, low_delta[LOW_LSB+:LOW_W]};
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || !cfg_valid || !raw_active) begin
      returned_reg <= {(FULL_W * MODULES) {1'b0}};
    end else begin
      returned_reg <= returned_next;
    end
  end

  // Add the modules' returns
  generate
    if (MODULES == 1) begin : g_one_return
      always @* return_delta = module_delta;
    end else begin : g_two_returns
      always @* begin
        return_delta = {1'b0, module_delta[0+:`LK_CREDIT_W]} +
            {1'b0, module_delta[`LK_CREDIT_W+:`LK_CREDIT_W]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst || !cfg_valid || !raw_active) begin
      return_units_reg <= {RETURN_UNITS_W{1'b0}};
    end else begin
      return_units_reg <= {return_delta, {CHUNK_SHIFT_W{1'b0}}};
    end
  end

  // Add returns, subtract the charge
  // The count cannot go negative, because every word issues only against credit_ok or fill_ok.
  assign cost = fmt_68b ? GROUP_COST : FLIT_COST;
  assign base = {3'b000, units_reg} + {{(SUM_W - RETURN_UNITS_W) {1'b0}}, return_units_reg};
  assign sum = charge_valid ? base - {{(SUM_W - CHARGE_W) {1'b0}}, charge_chunks} : base;
  assign sum_over = !sum[SUM_W-1] && (|sum[SUM_W-2:UNIT_W]);

  always @* begin
    if (!cfg_valid) begin
      units_next = {UNIT_W{1'b0}};
    end else if (reload) begin
      units_next = initial_units;
    end else if (sum_over) begin
      units_next = UNIT_MAX;
    end else begin
      units_next = sum[UNIT_W-1:0];
    end
  end

  // Compare the count with every number of words on the way
  // Step k holds when the count pays k words, the live charge included, so the late words_ahead
  // only picks a compare result. Every charge is one word of the negotiated format, so the live
  // charge is taken at the word cost here. The reserve pays for one FILL word of the negotiated
  // format, so credit_ok reads one step beyond fill_ok.
  genvar step;
  generate
    for (step = 1; step <= STEPS; step = step + 1) begin : g_step
      localparam [SUM_W-1:0] WORDS = step;
      assign base_pays[step] = base >= (cost * WORDS);
    end
  endgenerate

  // Pick the step for the words on the way
  // t1_valid_next follows the arbiter's issue decision, so it picks between two results last.
  // With nothing on the way, a word that will end on a beat boundary leaves no tail, so it needs
  // no reserve. Without this a retimer of three credits in 68B format could stop the link.
  assign words_ahead = {1'b0, word_to_t2} + {1'b0, charge_valid};

  always @* begin
    case (words_ahead)
      2'd0: begin
        credit_without_t1 = word_aligned ? base_pays[1] : base_pays[2];
        credit_with_t1    = base_pays[3];
        fill_without_t1   = base_pays[1];
        fill_with_t1      = base_pays[2];
      end
      2'd1: begin
        credit_without_t1 = base_pays[3];
        credit_with_t1    = base_pays[4];
        fill_without_t1   = base_pays[2];
        fill_with_t1      = base_pays[3];
      end
      default: begin
        credit_without_t1 = base_pays[4];
        credit_with_t1    = base_pays[5];
        fill_without_t1   = base_pays[3];
        fill_with_t1      = base_pays[4];
      end
    endcase
  end

  always @* begin
    if (!cfg_retimer) begin
      credit_ok_next = 1'b1;
      fill_ok_next   = 1'b1;
    end else if (!cfg_valid || reload) begin
      credit_ok_next = 1'b0;
      fill_ok_next   = 1'b0;
    end else begin
      credit_ok_next = t1_valid_next ? credit_with_t1 : credit_without_t1;
      fill_ok_next   = t1_valid_next ? fill_with_t1 : fill_without_t1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      config_seen_reg <= 1'b0;
      units_reg       <= {UNIT_W{1'b0}};
      credit_ok_reg   <= 1'b0;
      fill_ok_reg     <= 1'b0;
    end else begin
      config_seen_reg <= cfg_valid;
      units_reg       <= units_next;
      credit_ok_reg   <= credit_ok_next;
      fill_ok_reg     <= fill_ok_next;
    end
  end

  assign credit_ok = credit_ok_reg;
  assign fill_ok   = fill_ok_reg;

endmodule
