// APB register block checker

module lk_regs_chk #(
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
    s_apb_prdata,
    s_apb_pready,
    s_apb_pslverr,
    ce_set,
    ue_set,
    ev_replay,
    ev_nak_sent,
    ctrl_retrain,
    irq,
    ce_log_reg,
    ce_irq_en_reg,
    ue_log_reg,
    ue_irq_en_reg,
    replay_cnt_reg,
    nak_cnt_reg,
    replay_full_reg,
    nak_full_reg,
    mod_ce_set,
    ce_numkind,
    mod_log_value
);
  `include "lk_defs.vh"

  input logic clk;
  input logic rst;
  input logic s_apb_psel;
  input logic s_apb_penable;
  input logic s_apb_pwrite;
  input logic [`LK_APB_AW-1:0] s_apb_paddr;
  input logic [31:0] s_apb_pwdata;
  input logic [3:0] s_apb_pstrb;
  input logic [31:0] s_apb_prdata;
  input logic s_apb_pready;
  input logic s_apb_pslverr;
  input logic [`LK_ERR_W-1:0] ce_set;
  input logic [`LK_ERR_W-1:0] ue_set;
  input logic ev_replay;
  input logic ev_nak_sent;
  input logic ctrl_retrain;
  input logic irq;
  input logic [`LK_ERR_W-1:0] ce_log_reg;
  input logic [`LK_ERR_W-1:0] ce_irq_en_reg;
  input logic [`LK_ERR_W-1:0] ue_log_reg;
  input logic [`LK_ERR_W-1:0] ue_irq_en_reg;
  input logic [31:0] replay_cnt_reg;
  input logic [31:0] nak_cnt_reg;
  input logic [3:0] replay_full_reg;
  input logic [3:0] nak_full_reg;
  input logic [`LK_ERR_W-1:0] mod_ce_set;
  input logic ce_numkind;
  input logic [`LK_ERR_W-1:0] mod_log_value;

  localparam logic MOD_MAPPED = (MODULES > 1);
  localparam logic [`LK_ERR_W-1:0] MOD_LOG_BITS = (1 << `LK_ME_CRC0) | (1 << `LK_ME_CRC1) |
      (1 << `LK_ME_PARITY0) | (1 << `LK_ME_PARITY1);
  localparam logic [`LK_ERR_W-1:0] MOD_CRC_BITS = (1 << `LK_ME_CRC0) | (1 << `LK_ME_CRC1);
  localparam logic [`LK_ERR_W-1:0] MOD_PARITY_BITS = (1 << `LK_ME_PARITY0) | (1 << `LK_ME_PARITY1);

  // Module events, with a numbered unit's ack header counted on module 0
  logic [`LK_ERR_W-1:0] module_set;
  assign module_set = (mod_ce_set | (`LK_ERR_W'(ce_numkind) << `LK_ME_CRC0)) & MOD_LOG_BITS;

  logic setup;
  logic access;
  logic wr_ce_log;
  logic wr_ue_log;
  logic wr_replay_cnt;
  logic wr_nak_cnt;
  logic wr_mod_log;
  logic rd_modules;
  logic rd_mod_log;

  assign setup = s_apb_psel && !s_apb_penable;
  assign access = s_apb_psel && s_apb_penable;
  assign wr_ce_log = access && s_apb_pwrite && (s_apb_paddr == 12'h020);
  assign wr_ue_log = access && s_apb_pwrite && (s_apb_paddr == 12'h028);
  assign wr_replay_cnt = access && s_apb_pwrite && (s_apb_paddr == 12'h030);
  assign wr_nak_cnt = access && s_apb_pwrite && (s_apb_paddr == 12'h034);
  assign wr_mod_log = access && s_apb_pwrite && (s_apb_paddr == 12'h04C);
  assign rd_modules = access && !s_apb_pwrite && (s_apb_paddr == 12'h048);
  assign rd_mod_log = access && !s_apb_pwrite && (s_apb_paddr == 12'h04C);

  // Disable every property by the sampled reset, which is the value the unit's flops took at
  // the edge. With the current value, an attempt that starts on the edge releasing a reset
  // driven from a flop is checked, though the unit spent that cycle in reset.
  let rst_sampled = $sampled(
      rst
  );

  // APB4 transfer shape
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (rst_sampled) setup |=> access);

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (rst_sampled) setup |=> ($stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  )));

  a_read_strobes :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (s_apb_psel && !s_apb_pwrite) |-> (s_apb_pstrb == 4'd0));

  // Wait states only in reset, and responses only in the access phase
  a_pready :
  assert property (@(posedge clk) s_apb_pready == !rst);

  a_wait_holds :
  assert property (@(posedge clk) (access && !s_apb_pready) |=> (access && $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  )));

  a_pslverr_access :
  assert property (@(posedge clk) disable iff (rst_sampled) s_apb_pslverr |-> access);

  a_prdata_idle :
  assert property (@(posedge clk) disable iff (rst_sampled)
      !(access && !s_apb_pwrite) |-> (s_apb_prdata == 32'd0));

  // Error logs: a hardware set always lands, a bit falls only on a write of one
  a_ce_set_lands :
  assert property (@(posedge clk) disable iff (rst_sampled) (ce_set != 0) |=> ((ce_log_reg & $past(
      ce_set
  )) == $past(
      ce_set
  )));

  // A module's CRC or parity event also sets its CE_LOG bit
  a_module_crc_lands :
  assert property (@(posedge clk) disable iff (rst_sampled)
      ((module_set & MOD_CRC_BITS) != 0) |=> ce_log_reg[`LK_CE_CRC]);

  a_module_parity_lands :
  assert property (@(posedge clk) disable iff (rst_sampled)
      ((module_set & MOD_PARITY_BITS) != 0) |=> ce_log_reg[`LK_CE_PARITY]);

  a_ue_set_lands :
  assert property (@(posedge clk) disable iff (rst_sampled) (ue_set != 0) |=> ((ue_log_reg & $past(
      ue_set
  )) == $past(
      ue_set
  )));

  a_ce_clear_by_write :
  assert property (@(posedge clk) disable iff (rst_sampled) !wr_ce_log |=> ((ce_log_reg & $past(
      ce_log_reg
  )) == $past(
      ce_log_reg
  )));

  a_ue_clear_by_write :
  assert property (@(posedge clk) disable iff (rst_sampled) !wr_ue_log |=> ((ue_log_reg & $past(
      ue_log_reg
  )) == $past(
      ue_log_reg
  )));

  // Counters step by one, saturate and fall only on a write
  a_replay_cnt_step :
  assert property (@(posedge clk) disable iff (rst_sampled) !wr_replay_cnt |=> (replay_cnt_reg == $past(
      replay_cnt_reg
  ) + {31'd0, $past(
      ev_replay
  ) && ($past(
      replay_cnt_reg
  ) != 32'hFFFF_FFFF)}));

  a_nak_cnt_step :
  assert property (@(posedge clk) disable iff (rst_sampled) !wr_nak_cnt |=> (nak_cnt_reg == $past(
      nak_cnt_reg
  ) + {31'd0, $past(
      ev_nak_sent
  ) && ($past(
      nak_cnt_reg
  ) != 32'hFFFF_FFFF)}));

  a_replay_cnt_write :
  assert property (@(posedge clk) disable iff (rst_sampled)
      wr_replay_cnt |=> (replay_cnt_reg == {31'd0, $past(
      ev_replay
  )}));

  a_nak_cnt_write :
  assert property (@(posedge clk) disable iff (rst_sampled) wr_nak_cnt |=> (nak_cnt_reg == {31'd0, $past(
      ev_nak_sent
  )}));

  // Interrupt follows the enabled log bits one cycle later
  a_irq :
  assert property (@(posedge clk) disable iff (rst_sampled) ##1 (irq == ($past(
      |(ce_log_reg & ce_irq_en_reg)
  ) || $past(
      |(ue_log_reg & ue_irq_en_reg)
  ))));

  a_retrain_pulse :
  assert property (@(posedge clk) disable iff (rst_sampled) ctrl_retrain |=> !ctrl_retrain);

  // Quiet outputs in reset and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) rst |=> (!irq && !ctrl_retrain));

  c_slverr :
  cover property (@(posedge clk) disable iff (rst_sampled) s_apb_pslverr);

  c_set_and_clear :
  cover property (@(posedge clk) disable iff (rst_sampled) wr_ce_log && (ce_set != 0));

  c_write_and_count :
  cover property (@(posedge clk) disable iff (rst_sampled) wr_replay_cnt && ev_replay);

  c_irq :
  cover property (@(posedge clk) disable iff (rst_sampled) irq);

  // Byte flags of the counters
  function automatic logic [3:0] bytes_full(logic [31:0] value);
    for (int index = 0; index < 4; index++) bytes_full[index] = &value[index*8+:8];
  endfunction

  a_replay_full_flags :
  assert property (@(posedge clk) disable iff (rst_sampled) replay_full_reg == bytes_full(
      replay_cnt_reg
  ));
  a_nak_full_flags :
  assert property (@(posedge clk) disable iff (rst_sampled) nak_full_reg == bytes_full(
      nak_cnt_reg
  ));

  // MODULES and MOD_LOG: mapped in the two-module build, reserved in the one-module build
  a_modules_read :
  assert property (@(posedge clk) disable iff (rst_sampled)
      rd_modules |-> (s_apb_pslverr == !MOD_MAPPED) && (s_apb_prdata == {31'd0, MOD_MAPPED}));

  a_mod_log_err :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (access && (s_apb_paddr == 12'h04C)) |-> (s_apb_pslverr == !MOD_MAPPED));

  a_mod_log_read_zero :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (rd_mod_log && !MOD_MAPPED) |-> (s_apb_prdata == 32'd0));

  a_mod_log_bits :
  assert property (@(posedge clk) disable iff (rst_sampled)
      (mod_log_value & ~(MOD_MAPPED ? MOD_LOG_BITS : '0)) == '0);

  // Module log: a hardware set always lands, a bit falls only on a write of one
  a_mod_set_lands :
  assert property (@(posedge clk) disable iff (rst_sampled)
      ((module_set) != 0) |=>
      (!MOD_MAPPED || ((mod_log_value & $past(
      module_set
  )) == $past(
      module_set
  ))));

  a_mod_clear_by_write :
  assert property (@(posedge clk) disable iff (rst_sampled) !wr_mod_log |=> ((mod_log_value & $past(
      mod_log_value
  )) == $past(
      mod_log_value
  )));

  // Cover the set-and-clear race only where MOD_LOG exists, so the one-module
  // build has no cover point that can never be hit
  generate
    if (MODULES > 1) begin : g_mod_cover
      c_mod_set_and_clear :
      cover property (@(posedge clk) disable iff (rst_sampled)
          wr_mod_log && ((module_set) != 0));
    end
  endgenerate

endmodule

bind lk_regs lk_regs_chk #(
    .MODULES(MODULES)
) u_lk_regs_chk (
    .clk(clk),
    .rst(rst),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_paddr(s_apb_paddr),
    .s_apb_pwdata(s_apb_pwdata),
    .s_apb_pstrb(s_apb_pstrb),
    .s_apb_prdata(s_apb_prdata),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .ce_set(ce_set),
    .ue_set(ue_set),
    .ev_replay(ev_replay),
    .ev_nak_sent(ev_nak_sent),
    .ctrl_retrain(ctrl_retrain),
    .irq(irq),
    .ce_log_reg(ce_log_reg),
    .ce_irq_en_reg(ce_irq_en_reg),
    .ue_log_reg(ue_log_reg),
    .ue_irq_en_reg(ue_irq_en_reg),
    .replay_cnt_reg(replay_cnt_reg),
    .nak_cnt_reg(nak_cnt_reg),
    .replay_full_reg(replay_full_reg),
    .nak_full_reg(nak_full_reg),
    .mod_ce_set(mod_ce_set),
    .ce_numkind(ce_numkind),
    .mod_log_value(mod_log_value)
);
