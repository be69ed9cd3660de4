// Larkspur-D2D adapter top level

module lk_adapter #(
    parameter MODULES = 1
) (
    clk,
    rst,
    tick_toggle,
    s_flit0_valid,
    s_flit0_ready,
    s_flit0_data,
    s_flit0_lane_valid,
    m_flit0_valid,
    m_flit0_data,
    m_flit0_lane_valid,
    flit0_state_req,
    flit0_state_sts,
    flit0_rx_active_req,
    flit0_rx_active_ack,
    flit0_pm_nak,
    flit0_fmt,
    flit0_mux,
    s_flit1_valid,
    s_flit1_ready,
    s_flit1_data,
    s_flit1_lane_valid,
    m_flit1_valid,
    m_flit1_data,
    m_flit1_lane_valid,
    flit1_state_req,
    flit1_state_sts,
    flit1_rx_active_req,
    flit1_rx_active_ack,
    flit1_pm_nak,
    flit1_fmt,
    flit1_mux,
    m_raw_valid,
    m_raw_ready,
    m_raw_data,
    s_raw_valid,
    s_raw_data,
    raw_state_req,
    raw_linkerror_req,
    raw_state_sts,
    raw_phy_retrain_req,
    raw_phy_ce,
    raw_phy_ue,
    raw_train_retry_ok,
    m_sb_valid,
    m_sb_ready,
    m_sb_data,
    s_sb_valid,
    s_sb_data,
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
    irq
);

  `include "lk_defs.vh"

  // Sizes of the build
  localparam DATA_W = MODULES * `LK_DATA_W;
  localparam LANES = MODULES * `LK_LANES;
  localparam KIND_W = LANES * `LK_KIND_W;
  localparam CHARGE_W = (MODULES == 1) ? 5 : 6;
  localparam HDR_W = LANES * `LK_HDR_W;
  localparam PART_W = MODULES * 512;
  localparam LOW_W = MODULES * 3;
  localparam FULL_W = MODULES * `LK_NOP_CREDIT_W;

  input wire clk;
  input wire rst;
  input wire tick_toggle;

  // Stack 0 flit port
  input wire s_flit0_valid;
  output wire s_flit0_ready;
  input wire [DATA_W-1:0] s_flit0_data;
  input wire [LANES-1:0] s_flit0_lane_valid;
  output wire m_flit0_valid;
  output wire [DATA_W-1:0] m_flit0_data;
  output wire [LANES-1:0] m_flit0_lane_valid;
  input wire [`LK_STATE_W-1:0] flit0_state_req;
  output wire [`LK_STATE_W-1:0] flit0_state_sts;
  output wire flit0_rx_active_req;
  input wire flit0_rx_active_ack;
  output wire flit0_pm_nak;
  output wire [`LK_FMT_W-1:0] flit0_fmt;
  output wire [`LK_MUX_W-1:0] flit0_mux;

  // Stack 1 flit port
  input wire s_flit1_valid;
  output wire s_flit1_ready;
  input wire [DATA_W-1:0] s_flit1_data;
  input wire [LANES-1:0] s_flit1_lane_valid;
  output wire m_flit1_valid;
  output wire [DATA_W-1:0] m_flit1_data;
  output wire [LANES-1:0] m_flit1_lane_valid;
  input wire [`LK_STATE_W-1:0] flit1_state_req;
  output wire [`LK_STATE_W-1:0] flit1_state_sts;
  output wire flit1_rx_active_req;
  input wire flit1_rx_active_ack;
  output wire flit1_pm_nak;
  output wire [`LK_FMT_W-1:0] flit1_fmt;
  output wire [`LK_MUX_W-1:0] flit1_mux;

  // Raw PHY port
  output wire m_raw_valid;
  input wire m_raw_ready;
  output wire [DATA_W-1:0] m_raw_data;
  input wire s_raw_valid;
  input wire [DATA_W-1:0] s_raw_data;
  output wire [`LK_STATE_W-1:0] raw_state_req;
  output wire raw_linkerror_req;
  input wire [`LK_STATE_W-1:0] raw_state_sts;
  input wire raw_phy_retrain_req;
  input wire raw_phy_ce;
  input wire raw_phy_ue;
  input wire raw_train_retry_ok;

  // Sideband
  output wire m_sb_valid;
  input wire m_sb_ready;
  output wire [`LK_SB_W-1:0] m_sb_data;
  input wire s_sb_valid;
  input wire [`LK_SB_W-1:0] s_sb_data;

  // APB4
  input wire s_apb_psel;
  input wire s_apb_penable;
  input wire s_apb_pwrite;
  input wire [`LK_APB_AW-1:0] s_apb_paddr;
  input wire [31:0] s_apb_pwdata;
  input wire [3:0] s_apb_pstrb;
  input wire [2:0] s_apb_pprot;
  output wire [31:0] s_apb_prdata;
  output wire s_apb_pready;
  output wire s_apb_pslverr;

  output wire irq;

  // Timebase tick and PHY status
  wire tick_sync;
  wire tick;
  wire [`LK_STATE_W-1:0] raw_state_sts_reg;
  wire raw_beat_active;

  lk_sync u_tick_sync (
      .clk(clk),
      .rst(rst),
      .d  (tick_toggle),
      .q  (tick_sync)
  );

  lk_linkin u_linkin (
      .clk            (clk),
      .rst            (rst),
      .tick_sync      (tick_sync),
      .raw_state_sts  (raw_state_sts),
      .tick           (tick),
      .raw_status     (raw_state_sts_reg),
      .raw_beat_active(raw_beat_active)
  );

  // Negotiated configuration
  wire [    `LK_FMT_W-1:0] cfg_fmt;
  wire                     cfg_retry;
  wire [    `LK_MUX_W-1:0] cfg_mux;
  wire [              1:0] cfg_stack_en;
  wire [              1:0] cfg_partner_limit;
  wire [              1:0] cfg_local_limit;
  wire                     cfg_retimer;
  wire [ `LK_CREDIT_W-1:0] cfg_credits;
  wire                     cfg_valid;

  // Link control
  wire                     raw_active;
  wire                     raw_reset_seen;
  wire                     tx_may_send;
  wire [              1:0] stack_tx_active;
  wire [              1:0] stack_tx_drain;
  wire [              1:0] stack_queue_empty;
  wire [              1:0] stack_rx_open;
  wire [              1:0] stack_rx_consume;
  wire [              1:0] stack_flush;
  wire                     cap_fail;
  wire                     par_done;
  wire                     par_timeout;
  wire                     par_tx_en;
  wire                     par_rx_en;

  // Register fields
  wire                     ctrl_dp;
  wire                     ctrl_streaming;
  wire                     ctrl_cap_hold;
  wire                     ctrl_link_en;
  wire                     ctrl_retrain;
  wire [             11:0] cap_en;
  wire                     par_en;
  wire [  `LK_PAR_N_W-1:0] par_n;
  wire [  `LK_TIMER_W-1:0] replay_threshold;

  // T1
  wire                     t1_valid;
  wire [       DATA_W-1:0] t1_data;
  wire [       KIND_W-1:0] t1_kind;
  wire [        LANES-1:0] t1_stack;
  wire [              1:0] t1_unit_stack;
  wire                     credit_ok;

  // T2
  wire                     t2_valid;
  wire [       DATA_W-1:0] t2_data;
  wire [       KIND_W-1:0] t2_kind;
  wire [        LANES-1:0] t2_stack;
  wire                     t2_unit;
  wire [    `LK_SEQ_W-1:0] t2_seq;
  wire                     t2_explicit;
  wire [       PART_W-1:0] t2_crc_part;
  wire [    `LK_WIN_W-1:0] win_used;
  wire                     replay_busy;
  wire                     replay_tail;
  wire                     trail_near;
  wire                     fill_ok;
  wire                     charge_valid;
  wire [     CHARGE_W-1:0] charge_chunks;
  wire [              1:0] stack_unacked;
  wire                     retry_retrain_req;
  wire                     ev_replay;
  wire                     ce_replay_timeout;
  wire                     ce_replay_roll;
  wire                     ue_ack_window;

  // T3 and T4
  wire                     hold;
  wire                     t3_valid;
  wire                     gb_need_fill;
  wire                     tx_ack_done;
  wire [    `LK_SEQ_W-1:0] tx_ack_done_num;
  wire                     tx_ack_done_nak;
  wire                     tx_nak_sampled;

  // R2
  wire                     r2_valid;
  wire [       DATA_W-1:0] r2_data;
  wire [        HDR_W-1:0] r2_hdr;
  wire [        LANES-1:0] r2_crc_ok;
  wire [              1:0] r2_part;
  wire [      MODULES-1:0] ce_crc;

  // R3
  wire                     r3_valid;
  wire [       DATA_W-1:0] r3_data;
  wire [        LANES-1:0] r3_lane_deliver;
  wire [        LANES-1:0] r3_lane_stack;
  wire [        LANES-1:0] r3_slot_present;
  wire [        LANES-1:0] r3_slot_valid;
  wire [       KIND_W-1:0] r3_slot_kind;
  wire [        LANES-1:0] r3_slot_stack;
  wire [    `LK_SEQ_W-1:0] ack_num;
  wire                     ack_nak;
  wire                     ack_req;
  wire                     rx_ack_valid;
  wire [    `LK_SEQ_W-1:0] rx_ack_num;
  wire                     rx_ack_nak;
  wire [      MODULES-1:0] rx_credit_valid;
  wire [        LOW_W-1:0] rx_credit_low;
  wire [      MODULES-1:0] rx_credit_full_valid;
  wire [       FULL_W-1:0] rx_credit_full;
  wire                     ce_seq_gap;
  wire                     ce_numkind;
  wire                     ue_closed_stack;
  wire                     ev_nak_sent;
  wire                     ue_slot_rule;

  // Sideband requests and decoded messages
  wire                     lm_tx_valid;
  wire [    `LK_OPC_W-1:0] lm_tx_opc;
  wire                     lm_tx_stack;
  wire [  `LK_STATE_W-1:0] lm_tx_state;
  wire                     lm_tx_ready;
  wire                     par_tx_valid;
  wire [    `LK_OPC_W-1:0] par_tx_opc;
  wire                     par_tx_ready;
  wire                     cap_tx_valid;
  wire [    `LK_OPC_W-1:0] cap_tx_opc;
  wire [    `LK_CAP_W-1:0] cap_tx_word;
  wire                     cap_tx_ready;
  wire                     stall_tx_valid;
  wire                     stall_tx_ready;
  wire                     rx_adv_cap;
  wire                     rx_fin_cap;
  wire [    `LK_CAP_W-1:0] rx_cap_word;
  wire                     rx_stall;
  wire                     rx_cap_restart;
  wire                     rx_lm_req;
  wire                     rx_lm_rsp;
  wire                     rx_lm_pmnak;
  wire                     rx_lm_stack;
  wire [  `LK_STATE_W-1:0] rx_lm_state;
  wire                     rx_par_req;
  wire                     rx_par_ack;
  wire                     rx_par_nak;
  wire                     ce_sb;
  wire                     ue_cap_timeout;
  wire                     ue_resolve;
  wire                     ue_hs_timeout;

  // Error logs
  wire [    `LK_ERR_W-1:0] ce_set;
  wire [    `LK_ERR_W-1:0] ue_set;
  wire [    `LK_ERR_W-1:0] mod_ce_set;

  // Parity between the gearboxes and lk_parity
  wire [  `LK_PAR_N_W-1:0] par_tx_n;
  wire [  `LK_PAR_N_W-1:0] par_rx_n;
  wire [  `LK_PAR_N_W-1:0] par_tx_req_n;
  wire [  `LK_PAR_N_W-1:0] rx_par_n;
  wire [`LK_PAR_TAG_W-1:0] par_tx_tag;
  wire [`LK_PAR_TAG_W-1:0] rx_par_tag;
  wire                     rx_par_beat_valid;
  wire [       DATA_W-1:0] rx_par_beat;
  wire                     rx_par_block;
  wire [  `LK_PHASE_W-1:0] rx_par_block_chunk;
  wire [      MODULES-1:0] ce_parity;

  // Parity negotiation and receive check
  lk_parity #(
      .MODULES(MODULES)
  ) u_parity (
      .clk               (clk),
      .rst               (rst),
      .tick              (tick),
      .raw_state_sts     (raw_state_sts_reg),
      .raw_active        (raw_active),
      .par_en            (par_en),
      .par_n             (par_n),
      .cfg_fmt           (cfg_fmt),
      .par_tx_valid      (par_tx_valid),
      .par_tx_ready      (par_tx_ready),
      .par_tx_opc        (par_tx_opc),
      .par_tx_req_n      (par_tx_req_n),
      .par_tx_tag        (par_tx_tag),
      .rx_par_req        (rx_par_req),
      .rx_par_ack        (rx_par_ack),
      .rx_par_nak        (rx_par_nak),
      .rx_par_n          (rx_par_n),
      .rx_par_tag        (rx_par_tag),
      .rx_cap_restart    (rx_cap_restart),
      .par_done          (par_done),
      .par_timeout       (par_timeout),
      .par_tx_en         (par_tx_en),
      .par_tx_n          (par_tx_n),
      .par_rx_en         (par_rx_en),
      .par_rx_n          (par_rx_n),
      .rx_par_beat_valid (rx_par_beat_valid),
      .rx_par_beat       (rx_par_beat),
      .rx_par_block      (rx_par_block),
      .rx_par_block_chunk(rx_par_block_chunk),
      .ce_parity         (ce_parity)
  );

  // Error events
  // The register block merges the per-module CRC and parity events into
  // their CE_LOG bits, so the top holds no logic of its own
  assign ce_set = {
    1'b0, raw_phy_ce, ce_sb, 1'b0, ce_replay_roll, ce_replay_timeout, ce_seq_gap, 1'b0
  };
  assign mod_ce_set = {{(4 - MODULES) {1'b0}}, ce_parity, {(4 - MODULES) {1'b0}}, ce_crc};

  assign ue_set = {
    1'b0,
    raw_phy_ue,
    ue_closed_stack,
    ue_slot_rule,
    ue_resolve,
    ue_hs_timeout,
    ue_cap_timeout,
    ue_ack_window
  };

  // Negotiated result on the flit ports
  assign flit0_fmt = cfg_fmt;
  assign flit1_fmt = cfg_fmt;
  assign flit0_mux = cfg_mux;
  assign flit1_mux = cfg_mux;

  // Transmit arbiter
  lk_txarb #(
      .MODULES(MODULES)
  ) u_txarb (
      .clk                 (clk),
      .rst                 (rst),
      .s_flit0_valid       (s_flit0_valid),
      .s_flit0_ready       (s_flit0_ready),
      .s_flit0_data        (s_flit0_data),
      .s_flit0_lane_valid  (s_flit0_lane_valid),
      .s_flit1_valid       (s_flit1_valid),
      .s_flit1_ready       (s_flit1_ready),
      .s_flit1_data        (s_flit1_data),
      .s_flit1_lane_valid  (s_flit1_lane_valid),
      .cfg_fmt             (cfg_fmt),
      .cfg_mux             (cfg_mux),
      .cfg_stack_en        (cfg_stack_en),
      .cfg_partner_limit   (cfg_partner_limit),
      .cfg_retimer         (cfg_retimer),
      .cfg_credits         (cfg_credits),
      .cfg_valid           (cfg_valid),
      .par_tx_en           (par_tx_en),
      .par_tx_n            (par_tx_n),
      .tx_may_send         (tx_may_send),
      .stack_tx_open       (stack_tx_active),
      .stack_tx_drain      (stack_tx_drain),
      .stack_flush         (stack_flush),
      .raw_active          (raw_active),
      .hold                (hold),
      .win_used            (win_used),
      .replay_busy         (replay_busy),
      .replay_tail         (replay_tail),
      .trail_near          (trail_near),
      .ack_req             (ack_req),
      .tx_ack_done         (tx_ack_done),
      .gb_need_fill        (gb_need_fill),
      .t2_valid            (t2_valid),
      .t3_valid            (t3_valid),
      .charge_valid        (charge_valid),
      .charge_chunks       (charge_chunks),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .t1_valid            (t1_valid),
      .t1_data             (t1_data),
      .t1_kind             (t1_kind),
      .t1_stack            (t1_stack),
      .t1_unit_stack       (t1_unit_stack),
      .credit_ok           (credit_ok),
      .fill_ok             (fill_ok),
      .stack_queue_empty   (stack_queue_empty)
  );

  // Transmit retry
  lk_txretry #(
      .MODULES(MODULES)
  ) u_txretry (
      .clk              (clk),
      .rst              (rst),
      .t1_valid         (t1_valid),
      .t1_data          (t1_data),
      .t1_kind          (t1_kind),
      .t1_stack         (t1_stack),
      .t1_unit_stack    (t1_unit_stack),
      .hold             (hold),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .raw_active       (raw_active),
      .tx_may_send      (tx_may_send),
      .raw_reset_seen   (raw_reset_seen),
      .credit_ok        (credit_ok),
      .fill_ok          (fill_ok),
      .trail_near       (trail_near),
      .rx_ack_valid     (rx_ack_valid),
      .rx_ack_num       (rx_ack_num),
      .rx_ack_nak       (rx_ack_nak),
      .replay_threshold (replay_threshold),
      .t2_valid         (t2_valid),
      .t2_data          (t2_data),
      .t2_kind          (t2_kind),
      .t2_stack         (t2_stack),
      .t2_unit          (t2_unit),
      .t2_seq           (t2_seq),
      .t2_explicit      (t2_explicit),
      .t2_crc_part      (t2_crc_part),
      .win_used         (win_used),
      .replay_busy      (replay_busy),
      .replay_tail      (replay_tail),
      .charge_valid     (charge_valid),
      .charge_chunks    (charge_chunks),
      .stack_unacked    (stack_unacked),
      .retrain_req      (retry_retrain_req),
      .ev_replay        (ev_replay),
      .ce_replay_timeout(ce_replay_timeout),
      .ce_replay_roll   (ce_replay_roll),
      .ue_ack_window    (ue_ack_window)
  );

  // Transmit formatter
  lk_txfmt #(
      .MODULES(MODULES)
  ) u_txfmt (
      .clk            (clk),
      .rst            (rst),
      .t2_valid       (t2_valid),
      .t2_data        (t2_data),
      .t2_kind        (t2_kind),
      .t2_stack       (t2_stack),
      .t2_unit        (t2_unit),
      .t2_seq         (t2_seq),
      .t2_explicit    (t2_explicit),
      .t2_crc_part    (t2_crc_part),
      .cfg_fmt        (cfg_fmt),
      .raw_active     (raw_active),
      .par_tx_en      (par_tx_en),
      .par_tx_n       (par_tx_n),
      .ack_num        (ack_num),
      .ack_nak        (ack_nak),
      .m_raw_valid    (m_raw_valid),
      .m_raw_ready    (m_raw_ready),
      .m_raw_data     (m_raw_data),
      .hold           (hold),
      .t3_valid       (t3_valid),
      .gb_need_fill   (gb_need_fill),
      .tx_ack_done    (tx_ack_done),
      .tx_ack_done_num(tx_ack_done_num),
      .tx_ack_done_nak(tx_ack_done_nak),
      .tx_nak_sampled (tx_nak_sampled)
  );

  // Receive deformatter
  lk_rxdefmt #(
      .MODULES(MODULES)
  ) u_rxdefmt (
      .clk               (clk),
      .rst               (rst),
      .s_raw_valid       (s_raw_valid),
      .s_raw_data        (s_raw_data),
      .cfg_fmt           (cfg_fmt),
      .raw_active        (raw_beat_active),
      .par_rx_en         (par_rx_en),
      .par_rx_n          (par_rx_n),
      .rx_par_beat_valid (rx_par_beat_valid),
      .rx_par_beat       (rx_par_beat),
      .rx_par_block      (rx_par_block),
      .rx_par_block_chunk(rx_par_block_chunk),
      .r2_valid          (r2_valid),
      .r2_data           (r2_data),
      .r2_hdr            (r2_hdr),
      .r2_crc_ok         (r2_crc_ok),
      .r2_part           (r2_part),
      .ce_crc            (ce_crc)
  );

  // Receive retry
  lk_rxretry #(
      .MODULES(MODULES)
  ) u_rxretry (
      .clk                 (clk),
      .rst                 (rst),
      .r2_valid            (r2_valid),
      .r2_data             (r2_data),
      .r2_hdr              (r2_hdr),
      .r2_crc_ok           (r2_crc_ok),
      .r2_part             (r2_part),
      .cfg_fmt             (cfg_fmt),
      .cfg_retry           (cfg_retry),
      .cfg_stack_en        (cfg_stack_en),
      .stack_rx_open       (stack_rx_open),
      .stack_rx_consume    (stack_rx_consume),
      .raw_reset_seen      (raw_reset_seen),
      .raw_active          (raw_active),
      .tx_ack_done         (tx_ack_done),
      .tx_ack_done_num     (tx_ack_done_num),
      .tx_ack_done_nak     (tx_ack_done_nak),
      .tx_nak_sampled      (tx_nak_sampled),
      .r3_valid            (r3_valid),
      .r3_data             (r3_data),
      .r3_lane_deliver     (r3_lane_deliver),
      .r3_lane_stack       (r3_lane_stack),
      .r3_slot_present     (r3_slot_present),
      .r3_slot_valid       (r3_slot_valid),
      .r3_slot_kind        (r3_slot_kind),
      .r3_slot_stack       (r3_slot_stack),
      .ack_num             (ack_num),
      .ack_nak             (ack_nak),
      .ack_req             (ack_req),
      .rx_ack_valid        (rx_ack_valid),
      .rx_ack_num          (rx_ack_num),
      .rx_ack_nak          (rx_ack_nak),
      .rx_credit_valid     (rx_credit_valid),
      .rx_credit_low       (rx_credit_low),
      .rx_credit_full_valid(rx_credit_full_valid),
      .rx_credit_full      (rx_credit_full),
      .ce_seq_gap          (ce_seq_gap),
      .ce_numkind          (ce_numkind),
      .ue_closed_stack     (ue_closed_stack),
      .ev_nak_sent         (ev_nak_sent)
  );

  // Receive demultiplexer
  lk_rxdemux #(
      .MODULES(MODULES)
  ) u_rxdemux (
      .clk               (clk),
      .rst               (rst),
      .r3_valid          (r3_valid),
      .r3_data           (r3_data),
      .r3_lane_deliver   (r3_lane_deliver),
      .r3_lane_stack     (r3_lane_stack),
      .r3_slot_present   (r3_slot_present),
      .r3_slot_valid     (r3_slot_valid),
      .r3_slot_kind      (r3_slot_kind),
      .r3_slot_stack     (r3_slot_stack),
      .raw_active        (raw_active),
      .cfg_mux           (cfg_mux),
      .cfg_local_limit   (cfg_local_limit),
      .cfg_stack_en      (cfg_stack_en),
      .m_flit0_valid     (m_flit0_valid),
      .m_flit0_data      (m_flit0_data),
      .m_flit0_lane_valid(m_flit0_lane_valid),
      .m_flit1_valid     (m_flit1_valid),
      .m_flit1_data      (m_flit1_data),
      .m_flit1_lane_valid(m_flit1_lane_valid),
      .ue_slot_rule      (ue_slot_rule)
  );

  // Sideband engine
  lk_sb u_sb (
      .clk           (clk),
      .rst           (rst),
      .m_sb_valid    (m_sb_valid),
      .m_sb_ready    (m_sb_ready),
      .m_sb_data     (m_sb_data),
      .s_sb_valid    (s_sb_valid),
      .s_sb_data     (s_sb_data),
      .lm_tx_valid   (lm_tx_valid),
      .lm_tx_ready   (lm_tx_ready),
      .lm_tx_opc     (lm_tx_opc),
      .lm_tx_stack   (lm_tx_stack),
      .lm_tx_state   (lm_tx_state),
      .par_tx_valid  (par_tx_valid),
      .par_tx_ready  (par_tx_ready),
      .par_tx_opc    (par_tx_opc),
      .par_tx_req_n  (par_tx_req_n),
      .par_tx_tag    (par_tx_tag),
      .cap_tx_valid  (cap_tx_valid),
      .cap_tx_ready  (cap_tx_ready),
      .cap_tx_opc    (cap_tx_opc),
      .cap_tx_word   (cap_tx_word),
      .stall_tx_valid(stall_tx_valid),
      .stall_tx_ready(stall_tx_ready),
      .rx_adv_cap    (rx_adv_cap),
      .rx_fin_cap    (rx_fin_cap),
      .rx_cap_word   (rx_cap_word),
      .rx_stall      (rx_stall),
      .rx_cap_restart(rx_cap_restart),
      .rx_lm_req     (rx_lm_req),
      .rx_lm_rsp     (rx_lm_rsp),
      .rx_lm_pmnak   (rx_lm_pmnak),
      .rx_lm_stack   (rx_lm_stack),
      .rx_lm_state   (rx_lm_state),
      .rx_par_req    (rx_par_req),
      .rx_par_ack    (rx_par_ack),
      .rx_par_nak    (rx_par_nak),
      .rx_par_n      (rx_par_n),
      .rx_par_tag    (rx_par_tag),
      .ce_sb         (ce_sb)
  );

  // Capability exchange
  lk_capx #(
      .MODULES(MODULES)
  ) u_capx (
      .clk               (clk),
      .rst               (rst),
      .tick              (tick),
      .raw_state_sts     (raw_state_sts_reg),
      .raw_train_retry_ok(raw_train_retry_ok),
      .cap_en            (cap_en),
      .ctrl_dp           (ctrl_dp),
      .ctrl_streaming    (ctrl_streaming),
      .ctrl_cap_hold     (ctrl_cap_hold),
      .rx_adv_cap        (rx_adv_cap),
      .rx_fin_cap        (rx_fin_cap),
      .rx_cap_word       (rx_cap_word),
      .rx_stall          (rx_stall),
      .rx_cap_restart    (rx_cap_restart),
      .cap_tx_valid      (cap_tx_valid),
      .cap_tx_ready      (cap_tx_ready),
      .cap_tx_opc        (cap_tx_opc),
      .cap_tx_word       (cap_tx_word),
      .stall_tx_valid    (stall_tx_valid),
      .stall_tx_ready    (stall_tx_ready),
      .cfg_fmt           (cfg_fmt),
      .cfg_retry         (cfg_retry),
      .cfg_mux           (cfg_mux),
      .cfg_stack_en      (cfg_stack_en),
      .cfg_partner_limit (cfg_partner_limit),
      .cfg_local_limit   (cfg_local_limit),
      .cfg_retimer       (cfg_retimer),
      .cfg_credits       (cfg_credits),
      .cfg_valid         (cfg_valid),
      .cap_fail          (cap_fail),
      .ue_cap_timeout    (ue_cap_timeout),
      .ue_resolve        (ue_resolve)
  );

  // State hierarchy
  lk_lsm u_lsm (
      .clk                (clk),
      .rst                (rst),
      .tick               (tick),
      .ctrl_link_en       (ctrl_link_en),
      .ctrl_retrain       (ctrl_retrain),
      .raw_state_sts      (raw_state_sts_reg),
      .raw_phy_retrain_req(raw_phy_retrain_req),
      .raw_phy_ue         (raw_phy_ue),
      .retrain_req        (retry_retrain_req),
      .ue_ack_window      (ue_ack_window),
      .cap_fail           (cap_fail),
      .par_timeout        (par_timeout),
      .par_done           (par_done),
      .cfg_valid          (cfg_valid),
      .cfg_stack_en       (cfg_stack_en),
      .stack_unacked      (stack_unacked),
      .stack_queue_empty  (stack_queue_empty),
      .flit0_state_req    (flit0_state_req),
      .flit1_state_req    (flit1_state_req),
      .flit0_rx_active_ack(flit0_rx_active_ack),
      .flit1_rx_active_ack(flit1_rx_active_ack),
      .rx_lm_req          (rx_lm_req),
      .rx_lm_rsp          (rx_lm_rsp),
      .rx_lm_pmnak        (rx_lm_pmnak),
      .rx_lm_stack        (rx_lm_stack),
      .rx_lm_state        (rx_lm_state),
      .lm_tx_ready        (lm_tx_ready),
      .raw_state_req      (raw_state_req),
      .raw_linkerror_req  (raw_linkerror_req),
      .raw_active         (raw_active),
      .raw_reset_seen     (raw_reset_seen),
      .tx_may_send        (tx_may_send),
      .stack_tx_open      (stack_tx_active),
      .stack_tx_drain     (stack_tx_drain),
      .stack_rx_open      (stack_rx_open),
      .stack_rx_consume   (stack_rx_consume),
      .stack_flush        (stack_flush),
      .flit0_state_sts    (flit0_state_sts),
      .flit1_state_sts    (flit1_state_sts),
      .flit0_rx_active_req(flit0_rx_active_req),
      .flit1_rx_active_req(flit1_rx_active_req),
      .flit0_pm_nak       (flit0_pm_nak),
      .flit1_pm_nak       (flit1_pm_nak),
      .lm_tx_valid        (lm_tx_valid),
      .lm_tx_opc          (lm_tx_opc),
      .lm_tx_stack        (lm_tx_stack),
      .lm_tx_state        (lm_tx_state),
      .ue_hs_timeout      (ue_hs_timeout)
  );

  // Registers
  lk_regs #(
      .MODULES(MODULES)
  ) u_regs (
      .clk              (clk),
      .rst              (rst),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pready     (s_apb_pready),
      .s_apb_pslverr    (s_apb_pslverr),
      .ce_set           (ce_set),
      .ue_set           (ue_set),
      .mod_ce_set       (mod_ce_set),
      .ce_numkind       (ce_numkind),
      .ev_replay        (ev_replay),
      .ev_nak_sent      (ev_nak_sent),
      .cfg_fmt          (cfg_fmt),
      .cfg_retry        (cfg_retry),
      .cfg_mux          (cfg_mux),
      .cfg_stack_en     (cfg_stack_en),
      .cfg_partner_limit(cfg_partner_limit),
      .cfg_retimer      (cfg_retimer),
      .cfg_credits      (cfg_credits),
      .cfg_valid        (cfg_valid),
      .raw_state_sts    (raw_state_sts_reg),
      .flit0_state_sts  (flit0_state_sts),
      .flit1_state_sts  (flit1_state_sts),
      .par_tx_en        (par_tx_en),
      .par_rx_en        (par_rx_en),
      .ctrl_dp          (ctrl_dp),
      .ctrl_streaming   (ctrl_streaming),
      .ctrl_cap_hold    (ctrl_cap_hold),
      .ctrl_link_en     (ctrl_link_en),
      .ctrl_retrain     (ctrl_retrain),
      .cap_en           (cap_en),
      .par_en           (par_en),
      .par_n            (par_n),
      .replay_threshold (replay_threshold),
      .irq              (irq)
  );

endmodule
