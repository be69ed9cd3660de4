// Adapter port bundle

interface tb_side_if (
    input logic clk
);
  localparam int MODULES = tb_pkg::MODULES;
  localparam int DATA_W = 2048 * MODULES;
  localparam int LANES = 4 * MODULES;

  logic                  rst;
  logic                  use_partner;
  logic                  tick_toggle;

  // Flit port transmit
  logic [1:0]            s_flit_valid;
  logic [1:0]            s_flit_ready;
  logic [1:0][DATA_W-1:0] s_flit_data;
  logic [1:0][LANES-1:0] s_flit_lane_valid;

  // Flit port receive
  logic [1:0]            m_flit_valid;
  logic [1:0][DATA_W-1:0] m_flit_data;
  logic [1:0][LANES-1:0] m_flit_lane_valid;

  // Flit port state
  logic [1:0][3:0]       flit_state_req;
  logic [1:0][3:0]       flit_state_sts;
  logic [1:0]            flit_rx_active_req;
  logic [1:0]            flit_rx_active_ack;
  logic [1:0]            flit_pm_nak;
  logic [1:0][2:0]       flit_fmt;
  logic [1:0][1:0]       flit_mux;

  // Raw interface
  logic                  m_raw_valid;
  logic                  m_raw_ready;
  logic [DATA_W-1:0]     m_raw_data;
  logic                  s_raw_valid;
  logic [DATA_W-1:0]     s_raw_data;
  logic [3:0]            raw_state_req;
  logic                  raw_linkerror_req;
  logic [3:0]            raw_state_sts;
  logic                  raw_phy_retrain_req;
  logic                  raw_phy_ce;
  logic                  raw_phy_ue;
  logic                  raw_train_retry_ok;

  // Sideband
  logic                  m_sb_valid;
  logic                  m_sb_ready;
  logic [63:0]           m_sb_data;
  logic                  s_sb_valid;
  logic [63:0]           s_sb_data;

  // APB and interrupt
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [11:0]           paddr;
  logic [31:0]           pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic [31:0]           prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // Hits of the cover points that tests must reach, from the bound checkers
  logic [31:0]           hits_nak_in_replay;
  logic [31:0]           hits_trail_restart;
  logic [31:0]           hits_trail_restart_credit;
  logic [31:0]           hits_episode_end_nak;
endinterface
