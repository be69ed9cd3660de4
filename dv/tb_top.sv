// Back-to-back adapter testbench

module tb_top;
  import tb_pkg::*;

  bit    clk;
  tb_env env;
  tb_test test;
  bit    running;
  bit    done;
  int    seed;
  string name;

  tb_side_if side_a (.clk(clk));
  tb_side_if side_b (.clk(clk));
  tb_side_if partner_a (.clk(clk));
  tb_side_if partner_b (.clk(clk));

  tb_slot u_slot_a (
      .clk (clk),
      .env (side_a),
      .pt  (partner_a)
  );

  tb_slot u_slot_b (
      .clk (clk),
      .env (side_b),
      .pt  (partner_b)
  );

  // Two-state clock, so time zero has no edge
  initial forever #5 clk = ~clk;

  // Finish with one result line
  task automatic finish_test(string why);
    if (done) return;
    done = 1'b1;
    running = 1'b0;
    if (env != null) env.final_checks();
    if (why == "" && tb_log::errors == 0)
      $display("[%0d] %s seed %0d: TEST PASSED", tb_log::cyc, name, seed);
    else
      $display("[%0d] %s seed %0d: TEST FAILED (%0d errors%s)", tb_log::cyc, name, seed, tb_log::errors,
               why == "" ? "" : {", ", why});
    $finish;
  endtask

  // Check values of both CRC references
  function automatic void check_crc_references();
    bit [2047:0] vec;
    string text;
    text = "123456789";
    vec = '0;
    for (int i = 0; i < 9; i++) vec[i*8+:8] = text[i];
    if (tb_crc32(vec, 0, 9) != 32'hCBF43926) tb_log::error("crc", $sformatf("CRC-32 check value %h", tb_crc32(vec, 0, 9)));
    if (tb_crc16(vec, 0, 9) != 32'h29B1) tb_log::error("crc", $sformatf("CRC-16 check value %h", tb_crc16(vec, 0, 9)));
  endfunction

  initial begin
    int partners;
    if (!$value$plusargs("test=%s", name)) name = "std_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("partners=%d", partners)) partners = 0;
    if ($test$plusargs("quiet")) tb_log::quiet = 1'b1;
    void'($urandom(seed));
    check_crc_references();
    env = new(side_a, side_b, partner_a, partner_b);
    env.test_name = name;
    env.set_partner(0, partners[0]);
    env.set_partner(1, partners[1]);
    env.init_signals();
    test = make_test(env, name);
    if (test == null) begin
      $display("unknown test %s", name);
      finish_test("unknown test");
    end else begin
      $display("[0] %s seed %0d: starting", name, seed);
      running = 1'b1;
      @(posedge clk);
      test.body();
      env.end_checks();
      finish_test("");
    end
  end

  // Scheduler and cycle watchdog
  always @(negedge clk) begin
    if (running) begin
      if (tb_log::cyc == 0) void'($urandom(seed + 1));
      env.step();
      if (tb_log::cyc >= env.max_cycles) finish_test($sformatf("watchdog at %0d cycles", env.max_cycles));
      else if (tb_log::errors >= tb_log::max_errors) finish_test("error limit");
    end
  end
endmodule
