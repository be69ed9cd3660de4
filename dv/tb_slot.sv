// One adapter position with partner select

module tb_slot (
    input logic clk,
    tb_side_if  env,
    tb_side_if  pt
);
  localparam int MODULES = tb_pkg::MODULES;
  localparam int DATA_W = 2048 * MODULES;
  localparam int LANES = 4 * MODULES;

  logic                use_partner;
  logic                dut_rst;
  logic [1:0]          dut_s_flit_ready;
  logic [1:0][DATA_W-1:0] dut_m_flit_data;
  logic [1:0][LANES-1:0] dut_m_flit_lane_valid;
  logic [1:0]          dut_m_flit_valid;
  logic [1:0][3:0]     dut_flit_state_sts;
  logic [1:0]          dut_flit_rx_active_req;
  logic [1:0]          dut_flit_pm_nak;
  logic [1:0][2:0]     dut_flit_fmt;
  logic [1:0][1:0]     dut_flit_mux;
  logic                dut_m_raw_valid;
  logic [DATA_W-1:0]     dut_m_raw_data;
  logic [3:0]          dut_raw_state_req;
  logic                dut_raw_linkerror_req;
  logic                dut_m_sb_valid;
  logic [63:0]         dut_m_sb_data;
  logic [31:0]         dut_prdata;
  logic                dut_pready;
  logic                dut_pslverr;
  logic                dut_irq;
  logic [31:0]         hits_nak_in_replay;
  logic [31:0]         hits_trail_restart;
  logic [31:0]         hits_trail_restart_credit;
  logic [31:0]         hits_episode_end_nak;

  // Hold the adapter in reset while the partner stands in
  assign use_partner = env.use_partner;
  assign dut_rst = env.rst | use_partner;

  // A synthesized netlist has no parameters and keeps the size it was built
  // at, so a gate-level run leaves the override out. Its bound checker
  // compares the netlist's size with the testbench's.
`ifdef TB_GATE
  lk_adapter u_adapter (
`else
  lk_adapter #(
      .MODULES(MODULES)
  ) u_adapter (
`endif
      .clk                  (clk),
      .rst                  (dut_rst),
      .tick_toggle          (env.tick_toggle),
      .s_flit0_valid        (env.s_flit_valid[0]),
      .s_flit0_ready        (dut_s_flit_ready[0]),
      .s_flit0_data         (env.s_flit_data[0]),
      .s_flit0_lane_valid   (env.s_flit_lane_valid[0]),
      .s_flit1_valid        (env.s_flit_valid[1]),
      .s_flit1_ready        (dut_s_flit_ready[1]),
      .s_flit1_data         (env.s_flit_data[1]),
      .s_flit1_lane_valid   (env.s_flit_lane_valid[1]),
      .m_flit0_valid        (dut_m_flit_valid[0]),
      .m_flit0_data         (dut_m_flit_data[0]),
      .m_flit0_lane_valid   (dut_m_flit_lane_valid[0]),
      .m_flit1_valid        (dut_m_flit_valid[1]),
      .m_flit1_data         (dut_m_flit_data[1]),
      .m_flit1_lane_valid   (dut_m_flit_lane_valid[1]),
      .flit0_state_req      (env.flit_state_req[0]),
      .flit0_state_sts      (dut_flit_state_sts[0]),
      .flit0_rx_active_req  (dut_flit_rx_active_req[0]),
      .flit0_rx_active_ack  (env.flit_rx_active_ack[0]),
      .flit0_pm_nak         (dut_flit_pm_nak[0]),
      .flit0_fmt            (dut_flit_fmt[0]),
      .flit0_mux            (dut_flit_mux[0]),
      .flit1_state_req      (env.flit_state_req[1]),
      .flit1_state_sts      (dut_flit_state_sts[1]),
      .flit1_rx_active_req  (dut_flit_rx_active_req[1]),
      .flit1_rx_active_ack  (env.flit_rx_active_ack[1]),
      .flit1_pm_nak         (dut_flit_pm_nak[1]),
      .flit1_fmt            (dut_flit_fmt[1]),
      .flit1_mux            (dut_flit_mux[1]),
      .m_raw_valid          (dut_m_raw_valid),
      .m_raw_ready          (env.m_raw_ready),
      .m_raw_data           (dut_m_raw_data),
      .s_raw_valid          (env.s_raw_valid),
      .s_raw_data           (env.s_raw_data),
      .raw_state_req        (dut_raw_state_req),
      .raw_linkerror_req    (dut_raw_linkerror_req),
      .raw_state_sts        (env.raw_state_sts),
      .raw_phy_retrain_req  (env.raw_phy_retrain_req),
      .raw_phy_ce           (env.raw_phy_ce),
      .raw_phy_ue           (env.raw_phy_ue),
      .raw_train_retry_ok   (env.raw_train_retry_ok),
      .m_sb_valid           (dut_m_sb_valid),
      .m_sb_ready           (env.m_sb_ready),
      .m_sb_data            (dut_m_sb_data),
      .s_sb_valid           (env.s_sb_valid),
      .s_sb_data            (env.s_sb_data),
      .s_apb_psel           (env.psel),
      .s_apb_penable        (env.penable),
      .s_apb_pwrite         (env.pwrite),
      .s_apb_paddr          (env.paddr),
      .s_apb_pwdata         (env.pwdata),
      .s_apb_pstrb          (env.pstrb),
      .s_apb_pprot          (env.pprot),
      .s_apb_prdata         (dut_prdata),
      .s_apb_pready         (dut_pready),
      .s_apb_pslverr        (dut_pslverr),
      .irq                  (dut_irq)
  );

  // Select adapter or partner outputs
  assign env.s_flit_ready       = use_partner ? pt.s_flit_ready : dut_s_flit_ready;
  assign env.m_flit_valid       = use_partner ? pt.m_flit_valid : dut_m_flit_valid;
  assign env.m_flit_data        = use_partner ? pt.m_flit_data : dut_m_flit_data;
  assign env.m_flit_lane_valid  = use_partner ? pt.m_flit_lane_valid : dut_m_flit_lane_valid;
  assign env.flit_state_sts     = use_partner ? pt.flit_state_sts : dut_flit_state_sts;
  assign env.flit_rx_active_req = use_partner ? pt.flit_rx_active_req : dut_flit_rx_active_req;
  assign env.flit_pm_nak        = use_partner ? pt.flit_pm_nak : dut_flit_pm_nak;
  assign env.flit_fmt           = use_partner ? pt.flit_fmt : dut_flit_fmt;
  assign env.flit_mux           = use_partner ? pt.flit_mux : dut_flit_mux;
  assign env.m_raw_valid        = use_partner ? pt.m_raw_valid : dut_m_raw_valid;
  assign env.m_raw_data         = use_partner ? pt.m_raw_data : dut_m_raw_data;
  assign env.raw_state_req      = use_partner ? pt.raw_state_req : dut_raw_state_req;
  assign env.raw_linkerror_req  = use_partner ? pt.raw_linkerror_req : dut_raw_linkerror_req;
  assign env.m_sb_valid         = use_partner ? pt.m_sb_valid : dut_m_sb_valid;
  assign env.m_sb_data          = use_partner ? pt.m_sb_data : dut_m_sb_data;
  assign env.prdata             = use_partner ? pt.prdata : dut_prdata;
  assign env.pready             = use_partner ? pt.pready : dut_pready;
  assign env.pslverr            = use_partner ? pt.pslverr : dut_pslverr;
  assign env.irq                = use_partner ? pt.irq : dut_irq;

  // Cover point hits, driven by dv/checkers/tb_slot_hits.sv where the checkers are bound
  assign env.hits_nak_in_replay = hits_nak_in_replay;
  assign env.hits_trail_restart = hits_trail_restart;
  assign env.hits_trail_restart_credit = hits_trail_restart_credit;
  assign env.hits_episode_end_nak = hits_episode_end_nak;
endmodule
