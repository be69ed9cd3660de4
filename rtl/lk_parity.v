// Parity negotiation and receive check

module lk_parity #(
    parameter MODULES = 1
) (
    clk,
    rst,
    tick,
    raw_state_sts,
    raw_active,
    par_en,
    par_n,
    cfg_fmt,
    par_tx_valid,
    par_tx_ready,
    par_tx_opc,
    par_tx_req_n,
    par_tx_tag,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    rx_par_n,
    rx_par_tag,
    rx_cap_restart,
    par_done,
    par_timeout,
    par_tx_en,
    par_tx_n,
    par_rx_en,
    par_rx_n,
    rx_par_beat_valid,
    rx_par_beat,
    rx_par_block,
    rx_par_block_chunk,
    ce_parity
);

  `include "lk_defs.vh"

  // One accumulator bit per beat byte covers the largest block (N=4)
  localparam BYTE_W = 8;
  localparam DATA_W = `LK_DATA_W * MODULES;
  localparam ACC_W = `LK_BEAT_BYTES;
  localparam HALF_W = ACC_W / 2;
  localparam QUARTER_W = ACC_W / 4;
  localparam CHUNK_IDX_W = `LK_PHASE_W + 1;
  localparam [CHUNK_IDX_W-1:0] BLOCK_CHUNKS_N1 = 5'd4;
  localparam [CHUNK_IDX_W-1:0] BLOCK_CHUNKS_N2 = 5'd8;
  localparam [CHUNK_IDX_W-1:0] BLOCK_CHUNKS_N4 = 5'd16;

  // Request resend period, a power of two
  localparam [`LK_TICK_CNT_W-1:0] RESEND_TICKS = 14'd2048;
  localparam [`LK_TICK_CNT_W-1:0] RESEND_MASK = RESEND_TICKS - 1'b1;

  input wire clk;
  input wire rst;
  input wire tick;

  // Raw interface
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire raw_active;

  // Register fields
  input wire par_en;
  input wire [`LK_PAR_N_W-1:0] par_n;

  // Negotiated format
  input wire [`LK_FMT_W-1:0] cfg_fmt;

  // Sideband requests
  output wire par_tx_valid;
  input wire par_tx_ready;
  output wire [`LK_OPC_W-1:0] par_tx_opc;
  output wire [`LK_PAR_N_W-1:0] par_tx_req_n;
  output wire [`LK_PAR_TAG_W-1:0] par_tx_tag;

  // Decoded sideband messages
  input wire rx_par_req;
  input wire rx_par_ack;
  input wire rx_par_nak;
  input wire [`LK_PAR_N_W-1:0] rx_par_n;
  input wire [`LK_PAR_TAG_W-1:0] rx_par_tag;
  input wire rx_cap_restart;

  // Negotiated state
  output wire par_done;
  output wire par_timeout;
  output wire par_tx_en;
  output wire [`LK_PAR_N_W-1:0] par_tx_n;
  output wire par_rx_en;
  output wire [`LK_PAR_N_W-1:0] par_rx_n;

  // Received beats
  input wire rx_par_beat_valid;
  input wire [DATA_W-1:0] rx_par_beat;
  input wire rx_par_block;
  input wire [`LK_PHASE_W-1:0] rx_par_block_chunk;
  output wire [MODULES-1:0] ce_parity;

  // Fold byte parities onto the 64N accumulator positions
  function [ACC_W-1:0] fold;
    input [ACC_W-1:0] value;
    input [`LK_PAR_N_W-1:0] code;
    reg [HALF_W-1:0] half;
    reg [QUARTER_W-1:0] quarter;
    begin
      half    = value[HALF_W-1:0] ^ value[ACC_W-1:HALF_W];
      quarter = half[QUARTER_W-1:0] ^ half[HALF_W-1:QUARTER_W];
      case (code)
        `LK_PAR_N1: fold = {{(ACC_W - QUARTER_W) {1'b0}}, quarter};
        `LK_PAR_N2: fold = {{(ACC_W - HALF_W) {1'b0}}, half};
        default:    fold = value;
      endcase
    end
  endfunction

  // Repeat the 64N accumulator positions over a whole beat
  function [ACC_W-1:0] spread;
    input [ACC_W-1:0] value;
    input [`LK_PAR_N_W-1:0] code;
    begin
      case (code)
        `LK_PAR_N1: spread = {4{value[QUARTER_W-1:0]}};
        `LK_PAR_N2: spread = {2{value[HALF_W-1:0]}};
        default:    spread = value;
      endcase
    end
  endfunction

  // Raw interface decode
  wire raw_is_active = raw_state_sts == `LK_ST_ACTIVE;
  wire raw_is_retrain = raw_state_sts == `LK_ST_RETRAIN;
  wire raw_is_reset = raw_state_sts == `LK_ST_RESET;

  reg was_retrain_reg;

  // Negotiated states clear on Retrain entry and outside Active and Retrain
  wire retrain_entry = raw_is_retrain && !was_retrain_reg;
  wire state_clear = retrain_entry || (!raw_is_active && !raw_is_retrain);

  // Own request
  reg req_issued_reg;
  reg req_on_reg;
  reg req_wait_reg;
  reg req_sent_reg;
  reg req_send_reg;
  reg req_failed_reg;
  reg [`LK_PAR_N_W-1:0] tx_n_reg;
  reg [`LK_PAR_TAG_W-1:0] tag_reg;
  reg [`LK_TICK_CNT_W-1:0] timer_reg;
  reg timeout_reg;

  // Answer owed to the partner, and a request held until Retrain
  reg answer_pend_reg;
  reg answer_ack_reg;
  reg [`LK_PAR_TAG_W-1:0] answer_tag_reg;
  reg held_reg;
  reg [`LK_PAR_N_W-1:0] held_n_reg;
  reg [`LK_PAR_TAG_W-1:0] held_tag_reg;

  // Negotiated state
  reg tx_en_reg;
  reg rx_en_reg;
  reg [`LK_PAR_N_W-1:0] rx_n_reg;

  // Message offered to the sideband
  reg out_valid_reg;
  reg [`LK_OPC_W-1:0] out_opc_reg;
  reg [`LK_PAR_N_W-1:0] out_n_reg;
  reg [`LK_PAR_TAG_W-1:0] out_tag_reg;

  wire out_free = !out_valid_reg || par_tx_ready;
  wire out_is_req = out_opc_reg == `LK_OPC_PAR_REQ;
  // A copy left over from an earlier retrain carries an older number and does not count
  wire req_taken = out_valid_reg && par_tx_ready && out_is_req && (out_tag_reg == tag_reg);
  wire answer_waiting = answer_pend_reg || (out_valid_reg && !out_is_req && !par_tx_ready);

  // Own request timing
  // Every retrain sends one request, which asks for no parity when the enable is clear, so
  // the partner's latest answer is always one to this retrain's request. An answer counts
  // only once a copy of the request went to the sideband, and only with the request's own
  // number, so an answer to an earlier retrain's request that waited in the sideband is
  // dropped. After a timeout par_done stays low, so the retrain cannot exit before LinkError.
  // Raw format has no stream framing, so it neither requests nor accepts parity
  wire par_usable = par_en && (cfg_fmt != `LK_FMT_RAW);

  wire req_due = raw_is_retrain && !req_issued_reg;
  wire answer_in = raw_is_retrain && req_wait_reg && req_sent_reg && (rx_par_ack || rx_par_nak) &&
      (rx_par_tag == tag_reg);
  wire timer_last = timer_reg == `LK_TIMEOUT_TICKS - 1'b1;
  wire timeout = req_wait_reg && !answer_in && tick && timer_last;
  wire resend = req_wait_reg && !answer_in && tick && !timer_last &&
      ((timer_reg & RESEND_MASK) == RESEND_MASK);

  // Partner request, answered only in Retrain and held until then
  // The enable sampled in the first Retrain cycle answers every copy of a request alike.
  wire req_arrives = rx_par_req && raw_is_retrain && !answer_waiting;
  wire req_hold = rx_par_req && !raw_is_retrain && !raw_is_reset && !answer_waiting;
  wire held_release = held_reg && raw_is_retrain;

  // A partner reset voids a held request, and the partner will request again
  wire held_drop = raw_is_reset || rx_cap_restart;
  wire answer_decide = held_release || req_arrives;
  wire usable_sampled = req_issued_reg ? req_on_reg : par_usable;
  wire [`LK_PAR_N_W-1:0] answer_n = req_arrives ? rx_par_n : held_n_reg;
  wire [`LK_PAR_TAG_W-1:0] answer_tag = req_arrives ? rx_par_tag : held_tag_reg;
  wire answer_ack = usable_sampled && (answer_n != `LK_PAR_OFF);

  wire load_answer = out_free && answer_pend_reg;
  wire load_req = out_free && !answer_pend_reg && req_send_reg && raw_is_retrain && !timeout;

  // Track the own request through one retrain
  always @(posedge clk) begin
    if (rst) begin
      was_retrain_reg <= 1'b0;
      req_issued_reg  <= 1'b0;
      req_on_reg      <= 1'b0;
      req_wait_reg    <= 1'b0;
      req_sent_reg    <= 1'b0;
      req_send_reg    <= 1'b0;
      req_failed_reg  <= 1'b0;
      tx_n_reg        <= `LK_PAR_N1;
      tag_reg         <= {`LK_PAR_TAG_W{1'b1}};
      timeout_reg     <= 1'b0;
    end else begin
      was_retrain_reg <= raw_is_retrain;
      timeout_reg     <= timeout;

      if (!raw_is_retrain) begin
        req_issued_reg <= 1'b0;
        req_wait_reg   <= 1'b0;
        req_sent_reg   <= 1'b0;
        req_send_reg   <= 1'b0;
        req_failed_reg <= 1'b0;
      end else if (req_due) begin
        req_issued_reg <= 1'b1;
        req_on_reg     <= par_usable;
        req_wait_reg   <= 1'b1;
        req_sent_reg   <= 1'b0;
        req_send_reg   <= 1'b1;
        // Send code 3 as the N=4 code it stands for
        tx_n_reg       <= (par_n > `LK_PAR_N4) ? `LK_PAR_N4 : par_n;
        // Number the new request, the first after reset as 0
        tag_reg        <= tag_reg + 1'b1;
      end else begin
        if (req_taken) begin
          req_sent_reg <= 1'b1;
        end

        if (resend) begin
          req_send_reg <= 1'b1;
        end else if (load_req || answer_in || timeout) begin
          req_send_reg <= 1'b0;
        end

        if (answer_in || timeout) begin
          req_wait_reg <= 1'b0;
        end

        if (timeout) begin
          req_failed_reg <= 1'b1;
        end
      end
    end
  end

  // Count ticks from the request
  always @(posedge clk) begin
    if (rst || req_due || !req_wait_reg) begin
      timer_reg <= {`LK_TICK_CNT_W{1'b0}};
    end else if (tick) begin
      timer_reg <= timer_reg + 1'b1;
    end
  end

  // Decide the answer to the partner
  always @(posedge clk) begin
    if (rst) begin
      answer_pend_reg <= 1'b0;
      answer_ack_reg  <= 1'b0;
      answer_tag_reg  <= {`LK_PAR_TAG_W{1'b0}};
      held_reg        <= 1'b0;
      held_n_reg      <= `LK_PAR_N1;
      held_tag_reg    <= {`LK_PAR_TAG_W{1'b0}};
    end else begin
      if (answer_decide) begin
        answer_pend_reg <= 1'b1;
        answer_ack_reg  <= answer_ack;
        answer_tag_reg  <= answer_tag;
      end else if (load_answer) begin
        answer_pend_reg <= 1'b0;
      end

      if (req_hold) begin
        held_reg     <= 1'b1;
        held_n_reg   <= rx_par_n;
        held_tag_reg <= rx_par_tag;
      end else if (held_release || held_drop) begin
        held_reg <= 1'b0;
      end
    end
  end

  // Update the negotiated state
  // The receive state follows the latest answer, and an answer decided on Retrain entry wins
  // over the clear of that cycle.
  always @(posedge clk) begin
    if (rst) begin
      tx_en_reg <= 1'b0;
      rx_en_reg <= 1'b0;
      rx_n_reg  <= `LK_PAR_N1;
    end else begin
      if (answer_in && rx_par_ack && req_on_reg) begin
        tx_en_reg <= 1'b1;
      end else if (state_clear) begin
        tx_en_reg <= 1'b0;
      end

      if (answer_decide) begin
        rx_en_reg <= answer_ack;
      end else if (state_clear) begin
        rx_en_reg <= 1'b0;
      end

      if (answer_decide && answer_ack) begin
        rx_n_reg <= answer_n;
      end
    end
  end

  // Offer answers ahead of the own request
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_opc_reg   <= `LK_OPC_PAR_REQ;
      out_n_reg     <= `LK_PAR_N1;
      out_tag_reg   <= {`LK_PAR_TAG_W{1'b0}};
    end else begin
      if (load_answer) begin
        out_valid_reg <= 1'b1;
        out_opc_reg   <= answer_ack_reg ? `LK_OPC_PAR_ACK : `LK_OPC_PAR_NAK;
        out_n_reg     <= `LK_PAR_N1;
        out_tag_reg   <= answer_tag_reg;
      end else if (load_req) begin
        out_valid_reg <= 1'b1;
        out_opc_reg   <= `LK_OPC_PAR_REQ;
        out_n_reg     <= req_on_reg ? tx_n_reg : `LK_PAR_OFF;
        out_tag_reg   <= tag_reg;
      end else if (par_tx_ready) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // Receive check, stage 1: mark the chunks before, in and after the block
  reg  [CHUNK_IDX_W-1:0] block_chunks;
  wire [CHUNK_IDX_W-1:0] block_first = {1'b0, rx_par_block_chunk};
  wire [CHUNK_IDX_W-1:0] block_end = block_first + block_chunks;

  always @(*) begin
    case (rx_n_reg)
      `LK_PAR_N1: block_chunks = BLOCK_CHUNKS_N1;
      `LK_PAR_N2: block_chunks = BLOCK_CHUNKS_N2;
      default:    block_chunks = BLOCK_CHUNKS_N4;
    endcase
  end

  wire [`LK_CHUNKS-1:0] chunk_before;
  wire [`LK_CHUNKS-1:0] chunk_in_block;
  wire [`LK_CHUNKS-1:0] chunk_after;

  genvar c;
  generate
    for (c = 0; c < `LK_CHUNKS; c = c + 1) begin : g_chunk
      localparam [CHUNK_IDX_W-1:0] CHUNK = c;
      assign chunk_before[c] = !rx_par_block || (CHUNK < block_first);
      assign chunk_after[c] = rx_par_block && (CHUNK >= block_end);
      assign chunk_in_block[c] = rx_par_block && !(CHUNK < block_first) && (CHUNK < block_end);
    end
  endgenerate

  reg beat_valid_reg;
  reg beat_block_reg;
  reg [`LK_CHUNKS-1:0] beat_before_reg;
  reg [`LK_CHUNKS-1:0] beat_in_block_reg;
  reg [`LK_CHUNKS-1:0] beat_after_reg;

  always @(posedge clk) begin
    if (rst) begin
      beat_valid_reg    <= 1'b0;
      beat_block_reg    <= 1'b0;
      beat_before_reg   <= {`LK_CHUNKS{1'b0}};
      beat_in_block_reg <= {`LK_CHUNKS{1'b0}};
      beat_after_reg    <= {`LK_CHUNKS{1'b0}};
    end else begin
      beat_valid_reg    <= rx_par_beat_valid;
      beat_block_reg    <= rx_par_beat_valid && rx_par_block;
      beat_before_reg   <= chunk_before;
      beat_in_block_reg <= rx_par_beat_valid ? chunk_in_block : {`LK_CHUNKS{1'b0}};
      beat_after_reg    <= chunk_after;
    end
  end

  // Check each module's blocks against its own bytes
  // The modules share the block position, so only the byte sums, the
  // accumulator and the log are kept per module.
  genvar module_index;
  generate
    for (module_index = 0; module_index < MODULES; module_index = module_index + 1) begin : g_module
      wire [`LK_DATA_W-1:0] module_beat = rx_par_beat[module_index*`LK_DATA_W+:`LK_DATA_W];

      // Reduce every byte
      wire [ACC_W-1:0] byte_sum;
      wire [ACC_W-1:0] byte_low;
      wire [ACC_W-1:0] byte_high;

      genvar b;
      for (b = 0; b < ACC_W; b = b + 1) begin : g_byte
        assign byte_sum[b]  = ^module_beat[b*BYTE_W+:BYTE_W];
        assign byte_low[b]  = module_beat[b*BYTE_W];
        assign byte_high[b] = |module_beat[b*BYTE_W+1+:BYTE_W-1];
      end

      reg [ACC_W-1:0] beat_sum_reg;
      reg [ACC_W-1:0] beat_low_reg;
      reg [ACC_W-1:0] beat_high_reg;

      always @(posedge clk) begin
        if (rx_par_beat_valid) begin
          beat_sum_reg  <= byte_sum;
          beat_low_reg  <= byte_low;
          beat_high_reg <= byte_high;
        end
      end

      // Stage 2: split the beat around the block
      wire [ACC_W-1:0] sum_before;
      wire [ACC_W-1:0] sum_after;
      wire [ACC_W-1:0] in_block;

      for (c = 0; c < `LK_CHUNKS; c = c + 1) begin : g_split
        assign sum_before[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES] =
            beat_sum_reg[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES] & {`LK_CHUNK_BYTES{beat_before_reg[c]}};
        assign sum_after[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES] =
            beat_sum_reg[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES] & {`LK_CHUNK_BYTES{beat_after_reg[c]}};
        assign in_block[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES] = {`LK_CHUNK_BYTES{beat_in_block_reg[c]}};
      end

      // Accumulate data bytes and compare parity bytes
      reg [ACC_W-1:0] acc_reg;

      wire [ACC_W-1:0] acc_before = acc_reg ^ fold(sum_before, rx_n_reg);
      wire [ACC_W-1:0] expected = spread(acc_before, rx_n_reg);
      wire [ACC_W-1:0] bad_byte = in_block & ((beat_low_reg ^ expected) | beat_high_reg);
      wire [`LK_CHUNKS-1:0] bad_chunk;

      for (c = 0; c < `LK_CHUNKS; c = c + 1) begin : g_bad
        assign bad_chunk[c] = |bad_byte[c*`LK_CHUNK_BYTES+:`LK_CHUNK_BYTES];
      end

      // The accumulator restarts with every Active, so it clears whenever the raw
      // interface is elsewhere. A block already in stage 2 is still compared.
      always @(posedge clk) begin
        if (rst || !raw_active) begin
          acc_reg <= {ACC_W{1'b0}};
        end else if (beat_valid_reg) begin
          acc_reg <= beat_block_reg ? fold(sum_after, rx_n_reg) : acc_before;
        end
      end

      // Stage 3: log a mismatch
      reg [`LK_CHUNKS-1:0] bad_chunk_reg;
      reg                  ce_parity_reg;

      always @(posedge clk) begin
        if (rst) begin
          bad_chunk_reg <= {`LK_CHUNKS{1'b0}};
          ce_parity_reg <= 1'b0;
        end else begin
          bad_chunk_reg <= bad_chunk;
          ce_parity_reg <= |bad_chunk_reg;
        end
      end

      assign ce_parity[module_index] = ce_parity_reg;
    end
  endgenerate

  // Outputs
  assign par_tx_valid = out_valid_reg;
  assign par_tx_opc   = out_opc_reg;
  assign par_tx_req_n = out_n_reg;
  assign par_tx_tag   = out_tag_reg;
  assign par_done     = !req_wait_reg && !req_failed_reg;
  assign par_timeout  = timeout_reg;
  assign par_tx_en    = tx_en_reg;
  assign par_tx_n     = tx_n_reg;
  assign par_rx_en    = rx_en_reg;
  assign par_rx_n     = rx_n_reg;

endmodule
