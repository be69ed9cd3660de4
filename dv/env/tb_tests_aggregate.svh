// Tests of the module count

localparam bit [11:0] REG_MODULES = 12'h048;
localparam bit [11:0] REG_MOD_LOG = 12'h04C;

// A partner that advertises the other module count fails the resolution
class test_modules_mismatch extends tb_test;
  bit adapter_dp;

  function new(tb_env env, string name, bit adapter_dp);
    super.new(env, name);
    this.adapter_dp = adapter_dp;
  endfunction

  virtual task body();
    int n;
    env.set_partner(1, 1'b1);
    env.partner[1].modules = 3 - MODULES;
    env.scfg[0].dp = adapter_dp;
    env.scfg[1].dp = !adapter_dp;
    tb_log::note(name, $sformatf("adapter with %0d modules as %s, partner advertises %0d", MODULES,
                                 adapter_dp ? "DP" : "UP", env.partner[1].modules));
    start_reset();
    env.configure();

    // Wait for the adapter's own LinkError request
    n = 0;
    while (env.vif[0].raw_linkerror_req !== 1'b1 && n < 60000) begin
      env.cycles(1);
      n++;
    end
    expect_true(env.vif[0].raw_linkerror_req === 1'b1, "the adapter never requested LinkError");
    expect_true(env.sbmon.adv_seen == 2'b11, $sformatf("advertisements seen %b, both sides must advertise",
                                                       env.sbmon.adv_seen));
    expect_true(env.sbmon.pred.valid && env.sbmon.pred.fail, "the model did not predict a failed resolution");
    if (adapter_dp) expect_true(!env.sbmon.fin_seen, "the DP sent FIN_CAP after a failed resolution");
    env.cycles(20);
    expect_true(env.phy.state == PHY_LINKERROR, "the raw interface is not in LinkError");
    log_bit_expect(0, REG_UE_LOG, `LK_UE_RESOLVE, 1'b1, "resolution failure log");
    for (int k = 0; k < 2; k++)
      expect_true(env.vif[0].flit_state_sts[k] != `LK_ST_ACTIVE, $sformatf("stack %0d Active after the failure", k));
    tb_log::note(name, $sformatf("LinkError requested %0d cycles after the exchange started", n));
  endtask
endclass

// MODULES and MOD_LOG registers, mapped only with two modules
class test_modules_regs extends tb_test;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  task automatic access(int s, bit write, bit [11:0] addr, bit [31:0] wdata, bit expect_err, output bit [31:0] rdata);
    tb_apb_op op;
    op = env.apb[s].post(write, addr, wdata, 4'hF);
    env.apb[s].wait_op(op);
    rdata = op.rdata;
    if (op.slverr != expect_err)
      tb_log::error(name, $sformatf("%s %03h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, op.slverr,
                                    expect_err));
  endtask

  virtual task body();
    bit [31:0] data;
    bit        reserved;
    reserved = (MODULES == 1);
    start_reset();
    for (int s = 0; s < 2; s++) begin
      tb_log::note(name, $sformatf("%s: MODULES and MOD_LOG with %0d modules", side_name(s), MODULES));
      access(s, 1'b0, REG_MODULES, 0, reserved, data);
      expect_true(data == 32'(MODULES - 1), $sformatf("MODULES reads %h, expected %0d", data, MODULES - 1));
      access(s, 1'b0, REG_MOD_LOG, 0, reserved, data);
      expect_true(data == 0, $sformatf("MOD_LOG reads %h after reset", data));

      // Writes do not change a read-only or reserved offset
      access(s, 1'b1, REG_MODULES, 32'hFFFF_FFFF, reserved, data);
      access(s, 1'b0, REG_MODULES, 0, reserved, data);
      expect_true(data == 32'(MODULES - 1), $sformatf("MODULES reads %h after a write", data));
      access(s, 1'b1, REG_MOD_LOG, 32'hFFFF_FFFF, reserved, data);
      access(s, 1'b0, REG_MOD_LOG, 0, reserved, data);
      expect_true(data == 0, $sformatf("MOD_LOG reads %h after writing ones to a clear log", data));
    end
  endtask
endclass

// One corrupted unit with the error on module 0, module 1 or both
class test_module_crc extends test_traffic;
  bit [1:0] modules;

  function new(tb_env env, string name, bit [1:0] modules);
    super.new(env, name);
    this.modules = modules;
    count = 400;
    load = 60;
    want_fmt = `LK_FMT_STD;
    expect_replay = 1'b1;
    dirs = 2'b01;
  endfunction

  virtual task body();
    bit [31:0] data;
    env.proto[0][0].flits_256 = MODULES;
    env.chan[0].add_hit(HIT_NEXT_PAYLOAD, 0, -1, 0, 7, modules);
    super.body();
    expect_true(env.chan[0].corrupted == 1, $sformatf("%0d beats corrupted, the test needs one", env.chan[0].corrupted));
    for (int m = 0; m < MODULES; m++)
      expect_true((env.chan[0].corrupted_slots[m] != 0) == modules[m],
                  $sformatf("module %0d corrupted %0d times", m, env.chan[0].corrupted_slots[m]));
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC failure log");
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 1, $sformatf("B sent %0d NAKs for one failed unit", data));
    if (MODULES > 1) begin
      env.apb[1].read(REG_MOD_LOG, data);
      tb_log::note(name, $sformatf("B's MOD_LOG reads %h after errors on modules %b", data, modules));
      expect_true(data[1:0] == modules && data[5:4] == 2'b00,
                  $sformatf("MOD_LOG reads %h, expected CRC bits %b", data, modules));
      env.apb[1].write(REG_MOD_LOG, 32'h0000_0033);
      env.apb[1].read(REG_MOD_LOG, data);
      expect_true(data == 0, $sformatf("MOD_LOG reads %h after its bits were cleared", data));
    end
  endtask
endclass

// Latency of every flit with a stack that can use only part of a unit
class test_parity_latency_partial extends test_parity_latency;
  bit [11:0] mux_bits;

  function new(tb_env env, string name, bit [11:0] mux_bits);
    super.new(env, name);
    this.mux_bits = mux_bits;
  endfunction

  // Both stacks are negotiated, and stack 0 is measured alone so no flit meets contention
  virtual task body();
    bit [11:0] caps[4];
    bit [1:0]  codes[3];
    caps = '{12'h122, 12'h124, 12'h128, 12'h130};
    codes = '{`LK_PAR_N1, `LK_PAR_N2, `LK_PAR_N4};
    env.max_cycles = 3000000;
    min_blocks = 2;

    // Let every configuration print its figures
    tb_log::max_errors = 200;
    start_reset();
    foreach (caps[f])
      foreach (codes[c]) begin
        run_config(caps[f] | mux_bits, codes[c]);
        if (!env.proto[0][0].partial || !env.proto[1][0].partial)
          tb_log::error(name, $sformatf("%s: stack 0 can use whole units, so the rule is not exercised", env.cfg.show()));
        for (int d = 0; d < 2; d++) begin
          env.mon[d].parity_blocks = 0;
          env.mon[d].blocks_in_units = 0;
          env.mon[d].near_block_groups = 0;
        end
        if (tb_log::errors >= tb_log::max_errors) break;
      end
    tb_log::note("measure", $sformatf("%s: transmit latency max %0d cycles (limit 5), first byte max %0d, receive latency max %0d cycles (limit 7), latency-optimized first half max %0d cycles (limit 5), %0d flits in %0d configurations",
                                      name, all_tx, all_first, all_rx, all_half, all_flits, configs));
    expect_true(configs == 12, $sformatf("%0d of 12 configurations ran", configs));
  endtask
endclass

// Traffic that must leave no uncorrectable error, so the receivers saw no slot rule broken
class test_traffic_clean extends test_traffic;
  function new(tb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task check_targets();
    bit [31:0] data;
    super.check_targets();
    for (int s = 0; s < 2; s++) begin
      if (env.use_partner[s]) continue;
      env.apb[s].read(REG_UE_LOG, data);
      if (data != 0) tb_log::error(name, $sformatf("%s: UE_LOG reads %h after error-free slot rules", side_name(s), data));
    end
  endtask
endclass

// Caps of a format and a mode named as mix_<format>_<mode>
function automatic bit mix_caps(string name, output bit [11:0] cap, output int fmt, output int mux);
  string rest;
  string fmt_part;
  string mode;
  int    cut;
  if (name.len() < 5 || name.substr(0, 3) != "mix_") return 1'b0;
  rest = name.substr(4, name.len() - 1);
  cut = -1;
  for (int i = 0; i < rest.len(); i++) if (rest[i] == "_") cut = i;
  if (cut <= 0) return 1'b0;
  fmt_part = rest.substr(0, cut - 1);
  mode = rest.substr(cut + 1, rest.len() - 1);
  case (fmt_part)
    "std":      begin cap = 12'h022; fmt = `LK_FMT_STD; end
    "lat":      begin cap = 12'h024; fmt = `LK_FMT_LAT; end
    "latspare": begin cap = 12'h028; fmt = `LK_FMT_LATSPARE; end
    "68b":      begin cap = 12'h030; fmt = `LK_FMT_68B; end
    default: return 1'b0;
  endcase
  case (mode)
    "single":  begin cap |= 12'h100; mux = `LK_MUX_SINGLE; end
    "static":  begin cap |= 12'h340; mux = `LK_MUX_STATIC; end
    "dynamic": begin cap |= 12'h380; mux = `LK_MUX_DYNAMIC; end
    "limit50": begin cap |= 12'hF80; mux = `LK_MUX_DYNAMIC; end
    default: return 1'b0;
  endcase
  return 1'b1;
endfunction

// Traffic in the formats and modes that the module count changes
function automatic test_traffic aggregate_traffic(tb_env env, string name);
  test_traffic_clean t;
  bit [11:0] cap;
  int        fmt;
  int        mux;
  t = new(env, name);
  t.stacks = 2'b11;
  t.count = 800;
  t.load = 70;

  // Random traffic in every format and mode, with errors and backpressure both ways
  if (mix_caps(name, cap, fmt, mux)) begin
    set_caps(env, cap);
    t.want_fmt = fmt;
    t.want_mux = mux;
    for (int d = 0; d < 2; d++) begin
      env.chan[d].ready_mode = READY_RANDOM;
      env.chan[d].ready_pct = 75 + 10 * d;
      env.chan[d].err_ppm = 1500;
    end
    return t;
  end
  case (name)
    "fmt_lat_static_random": begin
      set_caps(env, 12'h364);
      t.want_fmt = `LK_FMT_LAT;
      t.want_mux = `LK_MUX_STATIC;
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[0].err_ppm = 2000;
    end
    "fmt_latspare_limit50_random": begin
      set_caps(env, 12'h7A8);
      t.want_fmt = `LK_FMT_LATSPARE;
      t.want_mux = `LK_MUX_DYNAMIC;
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[1].err_ppm = 2000;
    end
    "fmt_68b_static_random": begin
      set_caps(env, 12'h370);
      t.want_fmt = `LK_FMT_68B;
      t.want_mux = `LK_MUX_STATIC;
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[0].err_ppm = 2000;
    end
    "fmt_68b_limit50_random": begin
      set_caps(env, 12'h3B0);
      env.scfg[1].cap_en = 12'hBB0;
      t.want_fmt = `LK_FMT_68B;
      t.want_mux = `LK_MUX_DYNAMIC;
      env.chan[0].err_ppm = 2000;
      t.load = 100;
    end
    "perf_68b_static": begin
      set_caps(env, 12'h370);
      t.want_fmt = `LK_FMT_68B;
      t.want_mux = `LK_MUX_STATIC;
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 20000;
      t.load = 100;
      t.perf_window = 5000;
      t.lanes_68b = 2 * MODULES;
      t.lanes_target = 3.70 * MODULES;
    end
    "perf_68b_limit50": begin
      set_caps(env, 12'hFB0);
      t.want_fmt = `LK_FMT_68B;
      t.want_mux = `LK_MUX_DYNAMIC;
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 20000;
      t.load = 100;
      t.perf_window = 5000;
      t.lanes_68b = 2 * MODULES;
      t.lanes_target = 3.70 * MODULES;
    end
    "goodput_std_dynamic_2000": begin
      set_caps(env, 12'h3A2);
      t.want_fmt = `LK_FMT_STD;
      t.want_mux = `LK_MUX_DYNAMIC;
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      env.chan[0].err_ppm = 500 * MODULES;
      env.chan[1].err_ppm = 500 * MODULES;
      t.count = 20000;
      t.load = 100;
      t.perf_window = 30000;
      t.drain_limit = 100000;
      t.goodput_target = 90.0;
    end
    default: return null;
  endcase
  return t;
endfunction

function automatic tb_test make_aggregate_test(tb_env env, string name);
  case (name)
    "cap_modules_mismatch_dp", "cap_modules_mismatch_up": begin
      test_modules_mismatch q;
      q = new(env, name, name == "cap_modules_mismatch_dp");
      return q;
    end
    "regs_modules": begin
      test_modules_regs q;
      q = new(env, name);
      return q;
    end
    "crc_module0", "crc_module1", "crc_both_modules": begin
      test_module_crc q;
      q = new(env, name, (name == "crc_module0") ? 2'b01 : (name == "crc_module1") ? 2'b10 : 2'b11);
      return q;
    end
    "latency_parity_static", "latency_parity_limit50": begin
      test_parity_latency_partial q;
      // Static mode, or dynamic with both receivers limiting stack 0 to 50%
      q = new(env, name, (name == "latency_parity_static") ? 12'h240 : 12'h680);
      for (int d = 0; d < 2; d++) env.mon[d].ready_rule = 1'b1;
      return q;
    end
    default: begin
      test_traffic t;
      t = aggregate_traffic(env, name);
      return t;
    end
  endcase
endfunction
