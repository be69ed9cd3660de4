// Ack source tests

// A two-module 68B unit whose module 1 group has flits 1 and 3 failed and flit 0 rewritten, with a
// good CRC, to numkind 1 and an ack number outside B's window. The ack comes from flit 3 of module
// 0, so B must neither read flit 0's number as an ack nor log an ack window error.
class m2_test_ack_flit0 extends test_traffic;
  bit [7:0]   bad_ack = 8'h80;
  int         target_beat = 20;
  tb_beat_rec recs[int];

  function new(tb_env env, string name);
    super.new(env, name);
    want_fmt = `LK_FMT_68B;
    stacks = 2'b01;
    dirs = 2'b01;
    count = 200;
    load = 100;
  endfunction

  // Byte of module m at a stream position counted from Active entry
  function bit [7:0] get_byte(int m, longint pos);
    return recs[int'(pos / 256)].data[m*SLOT_BITS+int'(pos % 256)*8+:8];
  endfunction

  function void put_byte(int m, longint pos, bit [7:0] value);
    tb_beat_rec rec;
    rec = recs[int'(pos / 256)];
    rec.data[m*SLOT_BITS+int'(pos % 256)*8+:8] = value;
    if (!rec.corrupted) env.chan[0].corrupted++;
    rec.corrupted = 1'b1;
  endfunction

  // Read one 68B flit of module m that starts at a stream position
  function beat_t read_flit(int m, longint start);
    beat_t flit;
    flit = '0;
    for (int i = 0; i < 68; i++) flit[i*8+:8] = get_byte(m, start + i);
    return flit;
  endfunction

  function bit flit_crc_ok(beat_t flit);
    bit [15:0] crc;
    crc = 16'(tb_crc16(flit, 0, 66));
    return flit[66*8+:8] == crc[15:8] && flit[67*8+:8] == crc[7:0];
  endfunction

  // Rewrite the unit that starts at a stream position; 0 when it is no 68B group pair
  function bit rewrite_unit(longint start);
    beat_t     flit;
    hdr_t      hdr;
    bit [15:0] crc;
    for (int m = 0; m < MODULES; m++)
      for (int f = 0; f < 4; f++)
        if (!flit_crc_ok(read_flit(m, start + 68 * f))) return 1'b0;

    // Turn flit 0 of module 1 into an ack header with a good CRC
    flit = read_flit(1, start);
    hdr = flit[15:0];
    tb_log::note(name, $sformatf("module 1 flit 0 header %h, numkind %0d number %0d", hdr, hdr.numkind, hdr.num));
    hdr.numkind = `LK_NUMKIND_ACK;
    hdr.num = bad_ack;
    hdr.nak = 1'b0;
    flit[15:0] = hdr;
    crc = 16'(tb_crc16(flit, 0, 66));
    put_byte(1, start, flit[7:0]);
    put_byte(1, start + 1, flit[15:8]);
    put_byte(1, start + 66, crc[15:8]);
    put_byte(1, start + 67, crc[7:0]);

    // Fail the CRCs of flits 1 and 3 of module 1
    put_byte(1, start + 68 + 30, get_byte(1, start + 68 + 30) ^ 8'h01);
    put_byte(1, start + 3 * 68 + 30, get_byte(1, start + 3 * 68 + 30) ^ 8'h01);
    env.chan[0].corrupted_slots[1]++;
    tb_log::note(name, $sformatf("unit at stream byte %0d: module 1 flit 0 rewritten to ack %0d, flits 1 and 3 failed",
                                 start, bad_ack));
    return 1'b1;
  endfunction

  virtual task body();
    int        n;
    int        beat;
    longint    start;
    bit        done;
    bit        linkerror;
    bit [31:0] data;
    if (!m2_two_modules(name)) return;
    start_reset();
    bring_up();
    expect_negotiated(want_fmt, -1);
    for (int s = 0; s < 2; s++)
      for (int k = 0; k < 2; k++) begin
        if (dirs[s] && stacks[k]) env.start_traffic(s, k, count, load);
        else env.proto[s][k].enabled = 1'b1;
      end

    // Keep the beats of A to B, and rewrite the first unit that starts at or after the target beat
    // once its last beat is taken and its first beat is not yet delivered
    start = 272 * ((256 * target_beat + 271) / 272);
    done = 1'b0;
    n = 0;
    while (!done && n < 20000) begin
      env.cycles(1);
      n++;
      if (!m2_taken_now(env.chan[0])) continue;
      beat = env.chan[0].beats_since_active - 1;
      recs[beat] = env.chan[0].line[$];
      if (beat != int'((start + 271) / 256)) continue;
      for (int b = int'(start / 256); b <= beat; b++) begin
        if (!recs.exists(b) || recs[b].due <= tb_log::cyc) begin
          tb_log::error(name, $sformatf("beat %0d of the unit at stream byte %0d is no longer in the channel", b, start));
          return;
        end
      end
      if (!rewrite_unit(start)) begin
        tb_log::error(name, $sformatf("no 68B group with good CRCs starts at stream byte %0d on both modules", start));
        return;
      end
      done = 1'b1;
    end
    if (!done) begin
      tb_log::error(name, $sformatf("A sent fewer than %0d beats, so the case was not reached", target_beat + 2));
      return;
    end

    // Wait for the replay, and stop at LinkError
    linkerror = 1'b0;
    n = 0;
    while (!env.all_delivered() && n < drain_limit && !linkerror) begin
      env.cycles(1);
      n++;
      if (env.phy.state == PHY_LINKERROR) linkerror = 1'b1;
    end
    env.cycles(200);
    expect_true(!linkerror && env.phy.state != PHY_LINKERROR, "the link entered LinkError");
    expect_true(env.all_delivered(), $sformatf("traffic not delivered within %0d cycles", drain_limit));
    log_bit_expect(1, REG_UE_LOG, `LK_UE_ACK_WINDOW, 1'b0, "ack window log at B");
    log_bit_expect(1, REG_CE_LOG, `LK_CE_CRC, 1'b1, "CRC log at B");
    env.apb[1].read(REG_UE_LOG, data);
    expect_true(data == 0, $sformatf("B UE_LOG reads %h", data));
    env.apb[1].read(REG_NAK_CNT, data);
    expect_true(data == 1, $sformatf("B sent %0d NAKs for one failed unit", data));
    expect_true(env.mon[0].replayed_units > 0, "A replayed nothing");
  endtask
endclass

function automatic tb_test make_ack_test(tb_env env, string name);
  case (name)
    "m2_ack_flit0_68b": begin
      m2_test_ack_flit0 q;
      q = new(env, name);
      set_caps(env, 12'h130);
      return q;
    end
    default: return null;
  endcase
endfunction
