// APB4 register block

module lk_regs #(
    parameter MODULES = 1
) (
    clk,
    rst,
    s_apb_psel,
    s_apb_penable,
    s_apb_pwrite,
    s_apb_paddr,
    s_apb_pwdata,
    s_apb_pstrb,
    s_apb_pprot,
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    ce_set,
    ue_set,
    mod_ce_set,
    ce_numkind,
    ev_replay,
    ev_nak_sent,
    cfg_fmt,
    cfg_retry,
    cfg_mux,
    cfg_stack_en,
    cfg_partner_limit,
    cfg_retimer,
    cfg_credits,
    cfg_valid,
    raw_state_sts,
    flit0_state_sts,
    flit1_state_sts,
    par_tx_en,
    par_rx_en,
    ctrl_dp,
    ctrl_streaming,
    ctrl_cap_hold,
    ctrl_link_en,
    ctrl_retrain,
    cap_en,
    par_en,
    par_n,
    replay_threshold,
    irq
);

  `include "lk_defs.vh"

  input wire clk;
  input wire rst;

  // APB4 slave
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [`LK_APB_AW-1:0] s_apb_paddr;
  // verilator lint_off UNUSEDSIGNAL
  // Bits 31:12 hold no writable field, and protection attributes carry no meaning here.
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  // verilator lint_on UNUSEDSIGNAL
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  // Hardware events
  input wire [`LK_ERR_W-1:0] ce_set;
  input wire [`LK_ERR_W-1:0] ue_set;
  input wire [`LK_ERR_W-1:0] mod_ce_set;
  input wire ce_numkind;
  input wire ev_replay;
  input wire ev_nak_sent;

  // Negotiated result
  input wire [`LK_FMT_W-1:0] cfg_fmt;
  input wire cfg_retry;
  input wire [`LK_MUX_W-1:0] cfg_mux;
  input wire [1:0] cfg_stack_en;
  input wire [1:0] cfg_partner_limit;
  input wire cfg_retimer;
  input wire [`LK_CREDIT_W-1:0] cfg_credits;
  input wire cfg_valid;

  // Layer states
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire [`LK_STATE_W-1:0] flit0_state_sts;
  input wire [`LK_STATE_W-1:0] flit1_state_sts;
  input wire par_tx_en;
  input wire par_rx_en;

  // Register fields
  output wire ctrl_dp;
  output wire ctrl_streaming;
  output wire ctrl_cap_hold;
  output wire ctrl_link_en;
  output wire ctrl_retrain;
  output wire [11:0] cap_en;
  output wire par_en;
  output wire [`LK_PAR_N_W-1:0] par_n;
  output wire [`LK_TIMER_W-1:0] replay_threshold;
  output wire irq;

  // Offsets
  localparam [`LK_APB_AW-1:0] ADDR_ID = 12'h000;
  localparam [`LK_APB_AW-1:0] ADDR_CTRL = 12'h004;
  localparam [`LK_APB_AW-1:0] ADDR_CAP_EN = 12'h008;
  localparam [`LK_APB_AW-1:0] ADDR_PARITY = 12'h00C;
  localparam [`LK_APB_AW-1:0] ADDR_REPLAY = 12'h010;
  localparam [`LK_APB_AW-1:0] ADDR_CE_LOG = 12'h020;
  localparam [`LK_APB_AW-1:0] ADDR_CE_IRQ_EN = 12'h024;
  localparam [`LK_APB_AW-1:0] ADDR_UE_LOG = 12'h028;
  localparam [`LK_APB_AW-1:0] ADDR_UE_IRQ_EN = 12'h02C;
  localparam [`LK_APB_AW-1:0] ADDR_REPLAY_CNT = 12'h030;
  localparam [`LK_APB_AW-1:0] ADDR_NAK_CNT = 12'h034;
  localparam [`LK_APB_AW-1:0] ADDR_RESULT = 12'h040;
  localparam [`LK_APB_AW-1:0] ADDR_STATE = 12'h044;
  localparam [`LK_APB_AW-1:0] ADDR_MODULES = 12'h048;
  localparam [`LK_APB_AW-1:0] ADDR_MOD_LOG = 12'h04C;

  // MODULES and MOD_LOG are mapped only in the two-module build
  localparam [0:0] MOD_MAPPED = (MODULES > 1);
  localparam [0:0] MODULES_BIT = (MODULES > 1);

  // Reset values
  localparam [31:0] ID_VALUE = 32'h4C4B_0100;
  localparam [11:0] CAP_EN_RESET = 12'h3FE;
  localparam [`LK_TIMER_W-1:0] REPLAY_RESET = 9'h100;
  localparam [31:0] CTRL_RESET = 32'h0000_0008;
  localparam [`LK_ERR_W-1:0] MOD_LOG_BITS = (1 << `LK_ME_CRC0) | (1 << `LK_ME_CRC1) |
      (1 << `LK_ME_PARITY0) | (1 << `LK_ME_PARITY1);

  // CTRL bits
  localparam CTRL_DP = 0;
  localparam CTRL_STREAMING = 1;
  localparam CTRL_CAP_HOLD = 2;
  localparam CTRL_LINK_EN = 3;
  localparam CTRL_RETRAIN = 4;

  localparam CNT_W = 32;
  localparam CNT_BYTE_W = 8;
  localparam CNT_BYTES = CNT_W / CNT_BYTE_W;

  // Every writable field sits in bits 11:0
  localparam WRITE_W = 12;
  localparam CTRL_W = 5;
  localparam CAP_EN_W = 12;
  localparam PARITY_W = 3;

  reg                    ctrl_dp_reg;
  reg                    ctrl_streaming_reg;
  reg                    ctrl_cap_hold_reg;
  reg                    ctrl_link_en_reg;
  reg                    ctrl_retrain_reg;
  reg  [           11:0] cap_en_reg;
  reg                    par_en_reg;
  reg  [`LK_PAR_N_W-1:0] par_n_reg;
  reg  [`LK_TIMER_W-1:0] replay_threshold_reg;
  reg  [  `LK_ERR_W-1:0] ce_log_reg;
  reg  [  `LK_ERR_W-1:0] ce_irq_en_reg;
  reg  [  `LK_ERR_W-1:0] ue_log_reg;
  reg  [  `LK_ERR_W-1:0] ue_irq_en_reg;
  reg  [      CNT_W-1:0] replay_cnt_reg;
  reg  [      CNT_W-1:0] nak_cnt_reg;
  reg  [  CNT_BYTES-1:0] replay_full_reg;
  reg  [  CNT_BYTES-1:0] nak_full_reg;
  reg                    irq_reg;

  // Decode the access phase
  wire                   access;
  wire                   wr;
  wire [    WRITE_W-1:0] wr_mask;
  reg                    mapped;
  reg  [           31:0] read_value;

  assign access  = s_apb_psel && s_apb_penable;
  assign wr      = access && s_apb_pwrite;
  assign wr_mask = {{(WRITE_W - 8) {s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};

  wire wr_ctrl = wr && (s_apb_paddr == ADDR_CTRL);
  wire wr_cap_en = wr && (s_apb_paddr == ADDR_CAP_EN);
  wire wr_parity = wr && (s_apb_paddr == ADDR_PARITY);
  wire wr_replay = wr && (s_apb_paddr == ADDR_REPLAY);
  wire wr_ce_log = wr && (s_apb_paddr == ADDR_CE_LOG);
  wire wr_ce_irq_en = wr && (s_apb_paddr == ADDR_CE_IRQ_EN);
  wire wr_ue_log = wr && (s_apb_paddr == ADDR_UE_LOG);
  wire wr_ue_irq_en = wr && (s_apb_paddr == ADDR_UE_IRQ_EN);
  wire wr_replay_cnt = wr && (s_apb_paddr == ADDR_REPLAY_CNT);
  wire wr_nak_cnt = wr && (s_apb_paddr == ADDR_NAK_CNT);

  // Merge write data under the byte strobes
  wire [WRITE_W-1:0] wr_data = s_apb_pwdata[WRITE_W-1:0];
  wire [CTRL_W-1:0] ctrl_value = {
    1'b0, ctrl_link_en_reg, ctrl_cap_hold_reg, ctrl_streaming_reg, ctrl_dp_reg
  };
  wire [CTRL_W-1:0] ctrl_merged = (ctrl_value & ~wr_mask[CTRL_W-1:0]) |
        (wr_data[CTRL_W-1:0] & wr_mask[CTRL_W-1:0]);
  wire [CAP_EN_W-1:0] cap_en_merged = (cap_en_reg & ~wr_mask[CAP_EN_W-1:0]) |
        (wr_data[CAP_EN_W-1:0] & wr_mask[CAP_EN_W-1:0]);
  wire [PARITY_W-1:0] parity_merged = ({par_n_reg, par_en_reg} & ~wr_mask[PARITY_W-1:0]) |
        (wr_data[PARITY_W-1:0] & wr_mask[PARITY_W-1:0]);
  wire [`LK_TIMER_W-1:0] replay_merged = (replay_threshold_reg & ~wr_mask[`LK_TIMER_W-1:0]) |
        (wr_data[`LK_TIMER_W-1:0] & wr_mask[`LK_TIMER_W-1:0]);
  wire [`LK_ERR_W-1:0] ce_irq_en_merged = (ce_irq_en_reg & ~wr_mask[`LK_ERR_W-1:0]) |
        (wr_data[`LK_ERR_W-1:0] & wr_mask[`LK_ERR_W-1:0]);
  wire [`LK_ERR_W-1:0] ue_irq_en_merged = (ue_irq_en_reg & ~wr_mask[`LK_ERR_W-1:0]) |
        (wr_data[`LK_ERR_W-1:0] & wr_mask[`LK_ERR_W-1:0]);
  wire [`LK_ERR_W-1:0] clear_bits = wr_data[`LK_ERR_W-1:0] & wr_mask[`LK_ERR_W-1:0];

  // Write control and configuration fields
  always @(posedge clk) begin
    if (rst) begin
      ctrl_dp_reg          <= 1'b0;
      ctrl_streaming_reg   <= 1'b0;
      ctrl_cap_hold_reg    <= 1'b0;
      ctrl_link_en_reg     <= 1'b1;
      ctrl_retrain_reg     <= 1'b0;
      cap_en_reg           <= CAP_EN_RESET;
      par_en_reg           <= 1'b0;
      par_n_reg            <= `LK_PAR_N1;
      replay_threshold_reg <= REPLAY_RESET;
      ce_irq_en_reg        <= {`LK_ERR_W{1'b0}};
      ue_irq_en_reg        <= {`LK_ERR_W{1'b0}};
    end else begin
      ctrl_retrain_reg <= wr_ctrl && ctrl_merged[CTRL_RETRAIN];

      if (wr_ctrl) begin
        ctrl_dp_reg        <= ctrl_merged[CTRL_DP];
        ctrl_streaming_reg <= ctrl_merged[CTRL_STREAMING];
        ctrl_cap_hold_reg  <= ctrl_merged[CTRL_CAP_HOLD];
        ctrl_link_en_reg   <= ctrl_merged[CTRL_LINK_EN];
      end

      if (wr_cap_en) begin
        cap_en_reg <= cap_en_merged;
      end

      if (wr_parity) begin
        par_en_reg <= parity_merged[0];
        par_n_reg  <= parity_merged[2:1];
      end

      if (wr_replay) begin
        replay_threshold_reg <= replay_merged;
      end

      if (wr_ce_irq_en) begin
        ce_irq_en_reg <= ce_irq_en_merged;
      end

      if (wr_ue_irq_en) begin
        ue_irq_en_reg <= ue_irq_en_merged;
      end
    end
  end

  // Merge the per-module CRC and parity events
  // A numbered unit whose module 0 header holds an ack counts as a CRC failure of module 0.
  wire [`LK_ERR_W-1:0] module_events = mod_ce_set | ({{(`LK_ERR_W - 1) {1'b0}}, ce_numkind} << `LK_ME_CRC0);
  wire module_crc = |(module_events & ((1 << `LK_ME_CRC0) | (1 << `LK_ME_CRC1)));
  wire module_parity = |(module_events & ((1 << `LK_ME_PARITY0) | (1 << `LK_ME_PARITY1)));
  wire [`LK_ERR_W-1:0] ce_events = ce_set | ({{(`LK_ERR_W - 1) {1'b0}}, module_crc} << `LK_CE_CRC) |
      ({{(`LK_ERR_W - 1) {1'b0}}, module_parity} << `LK_CE_PARITY);

  // Log errors, a hardware set winning over a software clear
  always @(posedge clk) begin
    if (rst) begin
      ce_log_reg <= {`LK_ERR_W{1'b0}};
      ue_log_reg <= {`LK_ERR_W{1'b0}};
    end else begin
      ce_log_reg <= (ce_log_reg & ~({`LK_ERR_W{wr_ce_log}} & clear_bits)) | ce_events;
      ue_log_reg <= (ue_log_reg & ~({`LK_ERR_W{wr_ue_log}} & clear_bits)) | ue_set;
    end
  end

  // Log errors per module, a hardware set winning over a software clear
  wire [`LK_ERR_W-1:0] mod_log_value;

  generate
    if (MOD_MAPPED) begin : g_mod_log
      reg [`LK_ERR_W-1:0] mod_log_reg;
      wire wr_mod_log = wr && (s_apb_paddr == ADDR_MOD_LOG);

      always @(posedge clk) begin
        if (rst) begin
          mod_log_reg <= {`LK_ERR_W{1'b0}};
        end else begin
          mod_log_reg <= (mod_log_reg & ~({`LK_ERR_W{wr_mod_log}} & clear_bits)) |
              (module_events & MOD_LOG_BITS);
        end
      end

      assign mod_log_value = mod_log_reg;
    end else begin : g_no_mod_log
      assign mod_log_value = {`LK_ERR_W{1'b0}};
    end
  endgenerate

  // Increment the counters byte by byte
  // Each byte keeps a flag that it is all ones, so the carry into a byte and the saturation test
  // read flops. Synthesis otherwise folds the 32-bit test and carry into one chain of gates that
  // missed the clock.
  function [CNT_W-1:0] count_up;
    input [CNT_W-1:0] value;
    input [CNT_BYTES-1:0] full;
    integer index;
    reg carry;
    reg [CNT_W-1:0] result;
    begin
      carry = 1'b1;
      for (index = 0; index < CNT_BYTES; index = index + 1) begin
        result[index*CNT_BYTE_W+:CNT_BYTE_W] =
            value[index*CNT_BYTE_W+:CNT_BYTE_W] + {{(CNT_BYTE_W - 1) {1'b0}}, carry};
        carry = carry && full[index];
      end
      count_up = result;
    end
  endfunction

  function [CNT_BYTES-1:0] bytes_full;
    input [CNT_W-1:0] value;
    integer index;
    reg [CNT_BYTES-1:0] result;
    begin
      for (index = 0; index < CNT_BYTES; index = index + 1) begin
        result[index] = &value[index*CNT_BYTE_W+:CNT_BYTE_W];
      end
      bytes_full = result;
    end
  endfunction

  // Count events, a write and an increment in one cycle leaving 1
  wire [CNT_W-1:0] replay_cnt_up;
  wire [CNT_W-1:0] nak_cnt_up;
  wire replay_cnt_step;
  wire nak_cnt_step;
  wire [CNT_W-1:0] replay_cnt_next;
  wire [CNT_W-1:0] nak_cnt_next;

  assign replay_cnt_up = count_up(replay_cnt_reg, replay_full_reg);
  assign nak_cnt_up = count_up(nak_cnt_reg, nak_full_reg);
  assign replay_cnt_step = ev_replay && !(&replay_full_reg);
  assign nak_cnt_step = ev_nak_sent && !(&nak_full_reg);
  assign replay_cnt_next = wr_replay_cnt ? {{(CNT_W - 1) {1'b0}}, ev_replay} :
      replay_cnt_step ? replay_cnt_up : replay_cnt_reg;
  assign nak_cnt_next = wr_nak_cnt ? {{(CNT_W - 1) {1'b0}}, ev_nak_sent} :
      nak_cnt_step ? nak_cnt_up : nak_cnt_reg;

  always @(posedge clk) begin
    if (rst) begin
      replay_cnt_reg  <= {CNT_W{1'b0}};
      nak_cnt_reg     <= {CNT_W{1'b0}};
      replay_full_reg <= {CNT_BYTES{1'b0}};
      nak_full_reg    <= {CNT_BYTES{1'b0}};
    end else begin
      replay_cnt_reg  <= replay_cnt_next;
      nak_cnt_reg     <= nak_cnt_next;
      replay_full_reg <= bytes_full(replay_cnt_next);
      nak_full_reg    <= bytes_full(nak_cnt_next);
    end
  end

  // Register the interrupt
  always @(posedge clk) begin
    if (rst) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= (|(ce_log_reg & ce_irq_en_reg)) || (|(ue_log_reg & ue_irq_en_reg));
    end
  end

  // Select the read data
  always @(*) begin
    mapped     = 1'b1;
    read_value = 32'd0;
    case (s_apb_paddr)
      ADDR_ID:         read_value = ID_VALUE;
      ADDR_CTRL:       read_value = {27'd0, ctrl_value};
      ADDR_CAP_EN:     read_value = {20'd0, cap_en_reg};
      ADDR_PARITY:     read_value = {29'd0, par_n_reg, par_en_reg};
      ADDR_REPLAY:     read_value = {23'd0, replay_threshold_reg};
      ADDR_CE_LOG:     read_value = {24'd0, ce_log_reg};
      ADDR_CE_IRQ_EN:  read_value = {24'd0, ce_irq_en_reg};
      ADDR_UE_LOG:     read_value = {24'd0, ue_log_reg};
      ADDR_UE_IRQ_EN:  read_value = {24'd0, ue_irq_en_reg};
      ADDR_REPLAY_CNT: read_value = replay_cnt_reg;
      ADDR_NAK_CNT:    read_value = nak_cnt_reg;
      ADDR_RESULT: begin
        read_value = {
          cfg_valid,
          11'd0,
          cfg_credits,
          cfg_retimer,
          cfg_partner_limit,
          cfg_stack_en,
          cfg_mux,
          cfg_retry,
          cfg_fmt
        };
      end
      ADDR_STATE: begin
        read_value = {18'd0, par_rx_en, par_tx_en, flit1_state_sts, flit0_state_sts, raw_state_sts};
      end
      ADDR_MODULES: begin
        mapped     = MOD_MAPPED;
        read_value = {31'd0, MODULES_BIT};
      end
      ADDR_MOD_LOG: begin
        mapped     = MOD_MAPPED;
        read_value = {24'd0, mod_log_value};
      end
      default:         mapped = 1'b0;
    endcase
  end

  // Select the read data of the reset state
  reg [31:0] reset_value;

  always @(*) begin
    case (s_apb_paddr)
      ADDR_ID:      reset_value = ID_VALUE;
      ADDR_CTRL:    reset_value = CTRL_RESET;
      ADDR_CAP_EN:  reset_value = {20'd0, CAP_EN_RESET};
      ADDR_REPLAY:  reset_value = {23'd0, REPLAY_RESET};
      ADDR_MODULES: reset_value = {31'd0, MODULES_BIT};
      default:      reset_value = 32'd0;
    endcase
  end

  // Capture the read data in the setup phase
  // The address decode and read mux then sit between flops, so the APB
  // inputs only reach a register in the setup cycle. PADDR is stable from
  // setup to access, and a read returns the register values of the setup
  // cycle. An access held in reset returns the reset values, because the
  // registers may still hold their old values in the last reset cycle.
  reg [31:0] prdata_reg;
  reg        slverr_reg;

  always @(posedge clk) begin
    if (rst) begin
      prdata_reg <= reset_value;
      slverr_reg <= !mapped;
    end else if (s_apb_psel && !s_apb_penable) begin
      prdata_reg <= read_value;
      slverr_reg <= !mapped;
    end
  end

  // Hold every access in reset and complete it without wait states otherwise
  assign s_apb_pready     = !rst;
  assign s_apb_prdata     = (access && !s_apb_pwrite) ? prdata_reg : 32'd0;
  assign s_apb_pslverr    = access && slverr_reg;

  assign ctrl_dp          = ctrl_dp_reg;
  assign ctrl_streaming   = ctrl_streaming_reg;
  assign ctrl_cap_hold    = ctrl_cap_hold_reg;
  assign ctrl_link_en     = ctrl_link_en_reg;
  assign ctrl_retrain     = ctrl_retrain_reg;
  assign cap_en           = cap_en_reg;
  assign par_en           = par_en_reg;
  assign par_n            = par_n_reg;
  assign replay_threshold = replay_threshold_reg;
  assign irq              = irq_reg;

endmodule
