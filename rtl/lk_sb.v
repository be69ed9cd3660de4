// Sideband message engine

module lk_sb (
    clk,
    rst,
    m_sb_valid,
    m_sb_ready,
    m_sb_data,
    s_sb_valid,
    s_sb_data,
    lm_tx_valid,
    lm_tx_ready,
    lm_tx_opc,
    lm_tx_stack,
    lm_tx_state,
    par_tx_valid,
    par_tx_ready,
    par_tx_opc,
    par_tx_req_n,
    par_tx_tag,
    cap_tx_valid,
    cap_tx_ready,
    cap_tx_opc,
    cap_tx_word,
    stall_tx_valid,
    stall_tx_ready,
    rx_adv_cap,
    rx_fin_cap,
    rx_cap_word,
    rx_stall,
    rx_cap_restart,
    rx_lm_req,
    rx_lm_rsp,
    rx_lm_pmnak,
    rx_lm_stack,
    rx_lm_state,
    rx_par_req,
    rx_par_ack,
    rx_par_nak,
    rx_par_n,
    rx_par_tag,
    ce_sb
);

  `include "lk_defs.vh"

  input wire clk;
  input wire rst;

  // Sideband transmit and receive
  output wire m_sb_valid;
  input wire m_sb_ready;
  output wire [`LK_SB_W-1:0] m_sb_data;
  input wire s_sb_valid;
  input wire [`LK_SB_W-1:0] s_sb_data;

  // Link management requests
  input wire lm_tx_valid;
  output wire lm_tx_ready;
  input wire [`LK_OPC_W-1:0] lm_tx_opc;
  input wire lm_tx_stack;
  input wire [`LK_STATE_W-1:0] lm_tx_state;

  // Parity feature requests
  input wire par_tx_valid;
  output wire par_tx_ready;
  input wire [`LK_OPC_W-1:0] par_tx_opc;
  input wire [`LK_PAR_N_W-1:0] par_tx_req_n;
  input wire [`LK_PAR_TAG_W-1:0] par_tx_tag;

  // Capability requests
  input wire cap_tx_valid;
  output wire cap_tx_ready;
  input wire [`LK_OPC_W-1:0] cap_tx_opc;
  input wire [`LK_CAP_W-1:0] cap_tx_word;

  // Stall requests
  input wire stall_tx_valid;
  output wire stall_tx_ready;

  // Decoded messages
  output wire rx_adv_cap;
  output wire rx_fin_cap;
  output wire [`LK_CAP_W-1:0] rx_cap_word;
  output wire rx_stall;
  output wire rx_cap_restart;
  output wire rx_lm_req;
  output wire rx_lm_rsp;
  output wire rx_lm_pmnak;
  output wire rx_lm_stack;
  output wire [`LK_STATE_W-1:0] rx_lm_state;
  output wire rx_par_req;
  output wire rx_par_ack;
  output wire rx_par_nak;
  output wire [`LK_PAR_N_W-1:0] rx_par_n;
  output wire [`LK_PAR_TAG_W-1:0] rx_par_tag;
  output wire ce_sb;

  localparam BODY_W = `LK_SB_W - 1;
  localparam PAYLOAD_LSB = `LK_SB_STACK + 1;
  localparam PAR_FIELDS_W = `LK_PAR_TAG_LSB + `LK_PAR_TAG_W;

  // Build a message with even parity
  function [`LK_SB_W-1:0] sb_message;
    input [`LK_OPC_W-1:0] opc;
    input stack;
    input [`LK_SB_PAYLOAD_W-1:0] payload;
    reg [BODY_W-1:0] body;
    begin
      body       = {payload, stack, opc};
      sb_message = {^body, body};
    end
  endfunction

  // Class buffers
  reg                      lm_buf_valid_reg;
  reg  [    `LK_OPC_W-1:0] lm_buf_opc_reg;
  reg                      lm_buf_stack_reg;
  reg  [  `LK_STATE_W-1:0] lm_buf_state_reg;
  reg                      par_buf_valid_reg;
  reg  [    `LK_OPC_W-1:0] par_buf_opc_reg;
  reg  [  `LK_PAR_N_W-1:0] par_buf_n_reg;
  reg  [`LK_PAR_TAG_W-1:0] par_buf_tag_reg;
  reg                      stall_buf_valid_reg;
  reg                      cap_buf_valid_reg;
  reg  [    `LK_OPC_W-1:0] cap_buf_opc_reg;
  reg  [    `LK_CAP_W-1:0] cap_buf_word_reg;

  // Output register
  reg                      out_valid_reg;
  reg  [     `LK_SB_W-1:0] out_data_reg;

  // Link management and parity share the top tier and take turns
  reg                      par_first_reg;

  wire                     lm_take;
  wire                     par_take;
  wire                     stall_take;
  wire                     cap_take;
  wire                     out_free;
  wire                     load_lm;
  wire                     load_par;
  wire                     load_stall;
  wire                     load_cap;
  wire                     load_any;
  reg  [     `LK_SB_W-1:0] load_data;

  assign lm_tx_ready = !lm_buf_valid_reg;
  assign par_tx_ready = !par_buf_valid_reg;
  assign stall_tx_ready = !stall_buf_valid_reg;
  assign cap_tx_ready = !cap_buf_valid_reg;

  assign lm_take = lm_tx_valid && lm_tx_ready;
  assign par_take = par_tx_valid && par_tx_ready;
  assign stall_take = stall_tx_valid && stall_tx_ready;
  assign cap_take = cap_tx_valid && cap_tx_ready;

  // Count a message offered at a class input as waiting
  // A buffer is empty for a cycle after its message moves to the output, while the next one
  // of its class still waits at the input. A lower class must not go out in that cycle.
  wire lm_wait = lm_buf_valid_reg || lm_tx_valid;
  wire par_wait = par_buf_valid_reg || par_tx_valid;
  wire stall_wait = stall_buf_valid_reg || stall_tx_valid;

  // Pick the next message by class priority
  assign out_free = !out_valid_reg || m_sb_ready;
  assign load_lm = out_free && lm_buf_valid_reg && !(par_wait && par_first_reg);
  assign load_par = out_free && par_buf_valid_reg && !(lm_wait && !par_first_reg);
  assign load_stall = out_free && stall_buf_valid_reg && !lm_wait && !par_wait;
  assign load_cap = out_free && cap_buf_valid_reg && !lm_wait && !par_wait && !stall_wait;
  assign load_any = load_lm || load_par || load_stall || load_cap;

  // Encode the picked message
  always @(*) begin
    if (load_lm) begin
      load_data = sb_message(
        lm_buf_opc_reg,
        lm_buf_stack_reg,
        {
          {(`LK_SB_PAYLOAD_W - `LK_STATE_W) {1'b0}}, lm_buf_state_reg
        }
      );
    end else if (load_par) begin
      load_data = sb_message(
        par_buf_opc_reg,
        1'b0,
        {
          {(`LK_SB_PAYLOAD_W - PAR_FIELDS_W) {1'b0}}, par_buf_tag_reg, par_buf_n_reg
        }
      );
    end else if (load_stall) begin
      load_data = sb_message(`LK_OPC_ADV_STALL, 1'b0, {`LK_SB_PAYLOAD_W{1'b0}});
    end else begin
      load_data = sb_message(cap_buf_opc_reg, 1'b0,
                             {{(`LK_SB_PAYLOAD_W - `LK_CAP_W) {1'b0}}, cap_buf_word_reg});
    end
  end

  // Fill and drain the class buffers
  always @(posedge clk) begin
    if (rst) begin
      lm_buf_valid_reg    <= 1'b0;
      lm_buf_opc_reg      <= {`LK_OPC_W{1'b0}};
      lm_buf_stack_reg    <= 1'b0;
      lm_buf_state_reg    <= {`LK_STATE_W{1'b0}};
      par_buf_valid_reg   <= 1'b0;
      par_buf_opc_reg     <= {`LK_OPC_W{1'b0}};
      par_buf_n_reg       <= {`LK_PAR_N_W{1'b0}};
      par_buf_tag_reg     <= {`LK_PAR_TAG_W{1'b0}};
      stall_buf_valid_reg <= 1'b0;
      cap_buf_valid_reg   <= 1'b0;
      cap_buf_opc_reg     <= {`LK_OPC_W{1'b0}};
      cap_buf_word_reg    <= {`LK_CAP_W{1'b0}};
    end else begin
      if (lm_take) begin
        lm_buf_valid_reg <= 1'b1;
        lm_buf_opc_reg   <= lm_tx_opc;
        lm_buf_stack_reg <= lm_tx_stack;
        lm_buf_state_reg <= lm_tx_state;
      end else if (load_lm) begin
        lm_buf_valid_reg <= 1'b0;
      end

      if (par_take) begin
        par_buf_valid_reg <= 1'b1;
        par_buf_opc_reg   <= par_tx_opc;
        par_buf_n_reg     <= par_tx_req_n;
        par_buf_tag_reg   <= par_tx_tag;
      end else if (load_par) begin
        par_buf_valid_reg <= 1'b0;
      end

      if (stall_take) begin
        stall_buf_valid_reg <= 1'b1;
      end else if (load_stall) begin
        stall_buf_valid_reg <= 1'b0;
      end

      if (cap_take) begin
        cap_buf_valid_reg <= 1'b1;
        cap_buf_opc_reg   <= cap_tx_opc;
        cap_buf_word_reg  <= cap_tx_word;
      end else if (load_cap) begin
        cap_buf_valid_reg <= 1'b0;
      end
    end
  end

  // Hold the message until the serializer takes it
  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_data_reg  <= {`LK_SB_W{1'b0}};
      par_first_reg <= 1'b0;
    end else begin
      if (load_any) begin
        out_valid_reg <= 1'b1;
        out_data_reg  <= load_data;
      end else if (m_sb_ready) begin
        out_valid_reg <= 1'b0;
      end

      if (load_lm) begin
        par_first_reg <= 1'b1;
      end else if (load_par) begin
        par_first_reg <= 1'b0;
      end
    end
  end

  // Keep valid low in the first reset cycle, before the register clears
  assign m_sb_valid = out_valid_reg && !rst;
  assign m_sb_data  = out_data_reg;

  // Register the incoming message
  reg                in_valid_reg;
  reg [`LK_SB_W-1:0] in_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      in_valid_reg <= 1'b0;
      in_data_reg  <= {`LK_SB_W{1'b0}};
    end else begin
      in_valid_reg <= s_sb_valid;
      if (s_sb_valid) begin
        in_data_reg <= s_sb_data;
      end
    end
  end

  // Check parity and opcode
  wire [`LK_OPC_W-1:0] in_opc;
  wire                 in_parity_ok;
  reg                  in_opc_known;
  wire                 in_good;

  assign in_opc       = in_data_reg[`LK_SB_OPC];
  assign in_parity_ok = !(^in_data_reg);

  always @(*) begin
    case (in_opc)
      `LK_OPC_ADV_CAP, `LK_OPC_FIN_CAP, `LK_OPC_ADV_STALL, `LK_OPC_FIN_STALL, `LK_OPC_CAP_RESTART,
            `LK_OPC_LM_REQ, `LK_OPC_LM_RSP, `LK_OPC_LM_PMNAK,
            `LK_OPC_PAR_REQ, `LK_OPC_PAR_ACK, `LK_OPC_PAR_NAK:
      in_opc_known = 1'b1;
      default: in_opc_known = 1'b0;
    endcase
  end

  assign in_good = in_valid_reg && in_parity_ok && in_opc_known;

  // Decode into one-cycle pulses
  reg                     rx_adv_cap_reg;
  reg                     rx_fin_cap_reg;
  reg [    `LK_CAP_W-1:0] rx_cap_word_reg;
  reg                     rx_stall_reg;
  reg                     rx_cap_restart_reg;
  reg                     rx_lm_req_reg;
  reg                     rx_lm_rsp_reg;
  reg                     rx_lm_pmnak_reg;
  reg                     rx_lm_stack_reg;
  reg [  `LK_STATE_W-1:0] rx_lm_state_reg;
  reg                     rx_par_req_reg;
  reg                     rx_par_ack_reg;
  reg                     rx_par_nak_reg;
  reg [  `LK_PAR_N_W-1:0] rx_par_n_reg;
  reg [`LK_PAR_TAG_W-1:0] rx_par_tag_reg;
  reg                     ce_sb_reg;

  always @(posedge clk) begin
    if (rst) begin
      rx_adv_cap_reg     <= 1'b0;
      rx_fin_cap_reg     <= 1'b0;
      rx_cap_word_reg    <= {`LK_CAP_W{1'b0}};
      rx_stall_reg       <= 1'b0;
      rx_cap_restart_reg <= 1'b0;
      rx_lm_req_reg      <= 1'b0;
      rx_lm_rsp_reg      <= 1'b0;
      rx_lm_pmnak_reg    <= 1'b0;
      rx_lm_stack_reg    <= 1'b0;
      rx_lm_state_reg    <= {`LK_STATE_W{1'b0}};
      rx_par_req_reg     <= 1'b0;
      rx_par_ack_reg     <= 1'b0;
      rx_par_nak_reg     <= 1'b0;
      rx_par_n_reg       <= {`LK_PAR_N_W{1'b0}};
      rx_par_tag_reg     <= {`LK_PAR_TAG_W{1'b0}};
      ce_sb_reg          <= 1'b0;
    end else begin
      rx_adv_cap_reg <= in_good && (in_opc == `LK_OPC_ADV_CAP);
      rx_fin_cap_reg <= in_good && (in_opc == `LK_OPC_FIN_CAP);
      rx_stall_reg <= in_good && ((in_opc == `LK_OPC_ADV_STALL) || (in_opc == `LK_OPC_FIN_STALL));
      rx_cap_restart_reg <= in_good && (in_opc == `LK_OPC_CAP_RESTART);
      rx_lm_req_reg <= in_good && (in_opc == `LK_OPC_LM_REQ);
      rx_lm_rsp_reg <= in_good && (in_opc == `LK_OPC_LM_RSP);
      rx_lm_pmnak_reg <= in_good && (in_opc == `LK_OPC_LM_PMNAK);
      rx_par_req_reg <= in_good && (in_opc == `LK_OPC_PAR_REQ);
      rx_par_ack_reg <= in_good && (in_opc == `LK_OPC_PAR_ACK);
      rx_par_nak_reg <= in_good && (in_opc == `LK_OPC_PAR_NAK);
      ce_sb_reg <= in_valid_reg && !(in_parity_ok && in_opc_known);

      if (in_good) begin
        rx_cap_word_reg <= in_data_reg[PAYLOAD_LSB+:`LK_CAP_W];
        rx_lm_stack_reg <= in_data_reg[`LK_SB_STACK];
        rx_lm_state_reg <= in_data_reg[PAYLOAD_LSB+:`LK_STATE_W];
        rx_par_n_reg    <= in_data_reg[PAYLOAD_LSB+:`LK_PAR_N_W];
        rx_par_tag_reg  <= in_data_reg[PAYLOAD_LSB+`LK_PAR_TAG_LSB+:`LK_PAR_TAG_W];
      end
    end
  end

  assign rx_adv_cap     = rx_adv_cap_reg;
  assign rx_fin_cap     = rx_fin_cap_reg;
  assign rx_cap_word    = rx_cap_word_reg;
  assign rx_stall       = rx_stall_reg;
  assign rx_cap_restart = rx_cap_restart_reg;
  assign rx_lm_req      = rx_lm_req_reg;
  assign rx_lm_rsp      = rx_lm_rsp_reg;
  assign rx_lm_pmnak    = rx_lm_pmnak_reg;
  assign rx_lm_stack    = rx_lm_stack_reg;
  assign rx_lm_state    = rx_lm_state_reg;
  assign rx_par_req     = rx_par_req_reg;
  assign rx_par_ack     = rx_par_ack_reg;
  assign rx_par_nak     = rx_par_nak_reg;
  assign rx_par_n       = rx_par_n_reg;
  assign rx_par_tag     = rx_par_tag_reg;
  assign ce_sb          = ce_sb_reg;

endmodule
