// Test factory

function automatic tb_test make_test(tb_env env, string name);
  test_traffic t;
  test_errors e;
  test_cap_timeout c;
  case (name)
    "std_random": begin
      t = new(env, name);
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[0].ready_pct = 70;
      env.chan[1].ready_pct = 85;
      t.count = 800;
      t.load = 60;
      return t;
    end
    "std_ready15": begin
      t = new(env, name);
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 1500;
      t.load = 80;
      return t;
    end
    "std_perf_single": begin
      t = new(env, name);
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 5000;
      t.load = 100;
      t.perf_window = 4000;
      t.slot_target = 98.0;
      t.want_fmt = `LK_FMT_STD;
      t.drain_limit = 200000;
      return t;
    end
    "std_goodput_single": begin
      t = new(env, name);
      env.chan[0].ready_mode = READY_15_OF_16;
      env.chan[1].ready_mode = READY_15_OF_16;
      env.chan[0].err_ppm = 1000;
      env.chan[1].err_ppm = 1000;
      t.count = 40000;
      t.load = 100;
      t.perf_window = 30000;
      t.goodput_target = 90.0;
      t.drain_limit = 100000;
      t.want_fmt = `LK_FMT_STD;
      return t;
    end
    "std_errors": begin
      e = new(env, name, 0);
      e.count = 1200;
      e.load = 60;
      return e;
    end
    "nak_in_replay": begin
      e = new(env, name, 1);
      e.count = 600;
      e.load = 80;
      return e;
    end
    "lost_nak": begin
      e = new(env, name, 2);
      e.count = 600;
      e.load = 50;
      return e;
    end
    "retrain_outstanding": begin
      test_retrain r;
      r = new(env, name, 0);
      r.count = 1500;
      return r;
    end
    "retrain_phy_request": begin
      test_retrain r;
      r = new(env, name, 1);
      r.count = 800;
      return r;
    end
    "retrain_register": begin
      test_retrain r;
      r = new(env, name, 2);
      r.count = 800;
      return r;
    end
    "one_way": begin
      t = new(env, name);
      t.dirs = 2'b01;
      t.count = 2000;
      t.load = 100;
      t.expect_no_replay = 1'b1;
      t.want_fmt = `LK_FMT_STD;
      return t;
    end
    "window_stalled_acks": begin
      t = new(env, name);
      env.chan[1].ready_mode = READY_RANDOM;
      env.chan[1].ready_pct = 8;
      env.chan[1].latency = 60;
      t.count = 1500;
      t.load = 100;
      t.drain_limit = 120000;
      t.window_target = 64;
      return t;
    end
    "raw_format": begin
      t = new(env, name);
      env.scfg[0].cap_en = CAP_RAW_ONLY;
      env.scfg[1].cap_en = CAP_RAW_ONLY;
      env.chan[0].ready_mode = READY_RANDOM;
      env.chan[1].ready_mode = READY_15_OF_16;
      t.count = 800;
      t.load = 70;
      t.want_fmt = `LK_FMT_RAW;
      return t;
    end
    "latency_std": begin
      t = new(env, name);
      t.count = 60;
      t.load = 2;
      t.check_latency = 1'b1;
      t.want_fmt = `LK_FMT_STD;
      return t;
    end
    "latency_raw": begin
      t = new(env, name);
      env.scfg[0].cap_en = CAP_RAW_ONLY;
      env.scfg[1].cap_en = CAP_RAW_ONLY;
      t.count = 60;
      t.load = 2;
      t.check_latency = 1'b1;
      t.want_fmt = `LK_FMT_RAW;
      return t;
    end
    "phy_errors_active": begin
      test_phy_errors q;
      q = new(env, name);
      return q;
    end
    "regs": begin
      test_regs r;
      r = new(env, name);
      return r;
    end
    "reset_one_side": begin
      test_reset_one r;
      r = new(env, name);
      r.count = 600;
      return r;
    end
    "bringup_caps": begin
      test_caps k;
      k = new(env, name, "bringup_caps.txt", 0);
      return k;
    end
    "bringup_caps_mux": begin
      test_caps k;
      k = new(env, name, "bringup_caps_mux.txt", 0);
      return k;
    end
    "cap_stall_timeout": begin
      c = new(env, name);
      return c;
    end
    "partner_roles": begin
      test_partner p;
      p = new(env, name, 0);
      return p;
    end
    "partner_fin_mismatch": begin
      test_partner p;
      p = new(env, name, 1);
      return p;
    end
    "partner_sb_garbage": begin
      test_partner p;
      p = new(env, name, 2);
      return p;
    end
    "partner_ack_window": begin
      test_partner p;
      p = new(env, name, 3);
      return p;
    end
    "cap_hold": begin
      test_partner p;
      p = new(env, name, 4);
      return p;
    end
    "sb_corrupt_lm": begin
      test_sb_corrupt q;
      q = new(env, name);
      return q;
    end
    "static_random", "dynamic_random", "dynamic_limit50", "perf_std_dynamic", "goodput_std_dynamic",
    "window_stalled_acks_two_stack", "static_nak_one_idle", "dynamic_nak_limit50",
    "fmt_lat_random", "fmt_latspare_random", "fmt_68b_random", "lat_second_half_error", "perf_68b",
    "one_way_68b", "latency_lat", "latency_68b": begin
      test_traffic v;
      v = later_traffic(env, name);
      return v;
    end
    "l1_one_stack": begin
      test_stack_state q;
      q = new(env, name, 0);
      q.count = 1500;
      q.stacks = 2'b11;
      set_caps(env, 12'h3A2);
      return q;
    end
    "linkreset_after_retrain": begin
      test_stack_state q;
      q = new(env, name, 1);
      q.count = 800;
      set_caps(env, 12'h3A2);
      return q;
    end
    "retimer_credits", "retimer_credits_68b": begin
      test_retimer q;
      q = new(env, name);
      q.count = 600;
      q.want_fmt = `LK_FMT_STD;
      if (name == "retimer_credits_68b") begin
        set_caps(env, 12'h130);
        q.want_fmt = `LK_FMT_68B;
      end
      return q;
    end
    "case_capx_hold_release_late", "case_capx_hold_self_timeout", "case_capx_lost_stall_one",
    "case_capx_lost_stall_four", "case_capx_stall_cadence", "case_capx_stale_advertisement",
    "case_retry_dup_ack_in_episode", "case_retry_skip_explicit", "case_retry_nak_repeat_std",
    "case_retry_nak_repeat_68b": begin
      test_case q;
      string sc;
      sc = name.substr(5, name.len() - 1);
      if (sc.substr(0, 4) == "capx_") sc = sc.substr(5, sc.len() - 1);
      if (sc == "retry_nak_repeat_68b") set_caps(env, 12'h130);
      if (sc == "retry_nak_repeat_std" || sc == "retry_nak_repeat_68b") sc = "nak_repeat";
      q = new(env, name, sc);
      return q;
    end
    "selftest_replay_nop": begin
      test_selftest f;
      f = new(env, name, 1, "mon A>B");
      return f;
    end
    "selftest_window": begin
      test_selftest f;
      f = new(env, name, 2, "mon A>B");
      return f;
    end
    "selftest_loss": begin
      test_selftest f;
      f = new(env, name, 3, "sb A>B");
      return f;
    end
    "selftest_crc": begin
      test_selftest f;
      f = new(env, name, 4, "mon A>B");
      return f;
    end
    "selftest_alternation": begin
      test_selftest f;
      f = new(env, name, 5, "mon A>B");
      return f;
    end
    "selftest_nop_body": begin
      test_selftest f;
      f = new(env, name, 6, "mon A>B");
      return f;
    end
    "selftest_replay_skip": begin
      test_selftest f;
      f = new(env, name, 13, "mon A>B");
      return f;
    end
    "selftest_advertise": begin
      test_selftest f;
      f = new(env, name, 7, "sbmon A");
      return f;
    end
    default: begin
      // Makers of the other test files, one line each
      tb_test q;
      q = make_parity_test(env, name);
      if (q == null) q = make_link_test(env, name);
      if (q == null) q = make_rx_test(env, name);
      if (q == null) q = make_replay_test(env, name);
      if (q == null) q = make_aggregate_test(env, name);
      if (q == null) q = make_modules_test(env, name);
      if (q == null) q = make_ack_test(env, name);
      if (q == null) q = make_power_test(env, name);
      if (q == null) q = make_linkerror_test(env, name);
      if (q == null) q = make_nak_test(env, name);
      if (q == null) q = make_sideband_test(env, name);
      return q;
    end
  endcase
endfunction
