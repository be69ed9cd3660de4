// Transmit formatter unit testbench

module tb_lk_txfmt;
  `include "lk_defs.vh"

  import "DPI-C" function int unsigned tb_crc32(
    input bit [`LK_DATA_W-1:0] vec,
    input int offset,
    input int len
  );
  import "DPI-C" function int unsigned tb_crc16(
    input bit [`LK_DATA_W-1:0] vec,
    input int offset,
    input int len
  );

  localparam int MODULES = `ifdef TB_MODULES `TB_MODULES `else 1 `endif;
  localparam int DataW = MODULES * `LK_DATA_W;
  localparam int Lanes = MODULES * `LK_LANES;
  localparam int BeatBytes = `LK_BEAT_BYTES;
  localparam int Watchdog = 800000;
  // Non-hold cycles a must-complete tail may wait for the unit behind it
  localparam int EagerTailWait = 1;
  localparam int LateTailWait = 4;
  // Last-byte latency from T1 of a lone 68B group whose fill waits for T1 to T3 to empty
  localparam int LateLastLatency = 7;

  typedef struct {
    logic [DataW-1:0] data;
    logic [Lanes*2-1:0] kind;
    logic [Lanes-1:0] stack;
    logic [7:0] seq;
    logic expl;
    logic unit;
    int t1_cycle;
    bit measure;
    // The eager fill rule chose the slot behind this word
    bit eager;
  } word_t;

  typedef struct {
    int stream_end;
    logic [7:0] num;
    logic nak;
  } ack_unit_t;

  typedef struct {
    int stream_end;
    int waited;
    int limit;
  } must_unit_t;

  typedef struct {
    int first_beat;
    int last_beat;
    int t1_cycle;
    int first_latency;
    bit is_68b;
    // Beat that the gearbox writes when it places the unit
    int step_beat;
    // A parity block lies in front of the unit or inside it
    bit block;
  } latency_t;

  // Clock and reset
  logic clk = 1'b0;
  logic rst = 1'b1;
  always #1 clk = ~clk;

  // Stimulus controls
  logic [`LK_FMT_W-1:0] cfg_fmt = `LK_FMT_STD;
  logic raw_active = 1'b0;
  logic par_en = 1'b0;
  logic [1:0] par_n = 2'd0;
  logic m_raw_ready = 1'b1;
  logic [7:0] ack_num = 8'd0;
  logic ack_nak = 1'b0;

  // NAK bit of the unit placed in this cycle
  bit cur_nak;
  bit exp_nak_sampled;
  int p_payload = 0;
  int p_acknop = 0;
  // Percent of cycles in which the ack number and NAK bit move
  int p_ack_change = 20;
  int p_ready = 100;
  bit eager_fill = 1'b0;
  bit measure_latency = 1'b0;

  // Upstream T1 and T2 stages
  logic t1_valid;
  word_t t1_word;
  logic t2_valid;
  word_t t2_word;
  logic [7:0] next_seq = 8'd0;
  // Stream phase in chunks behind the last issued word, and data bytes to the
  // next parity block
  int tb_phase = 0;
  int arb_left = 0;

  // DUT ports
  logic [MODULES*512-1:0] t2_crc_part;
  logic m_raw_valid;
  logic [DataW-1:0] m_raw_data;
  logic hold;
  logic t3_valid;
  logic gb_need_fill;
  logic tx_ack_done;
  logic [7:0] tx_ack_done_num;
  logic tx_ack_done_nak;
  logic tx_nak_sampled;

  // Scoreboard state
  word_t t3_q[$];
  // Expected stream bytes, the modules' bytes of one stream position side by
  // side
  byte unsigned exp_q[$];
  // Set for the bytes of a parity block
  bit exp_par_q[$];
  ack_unit_t ack_q[$];
  must_unit_t must_q[$];
  latency_t lat_q[$];
  int stream_bytes = 0;
  int written_beats = 0;
  int sent_beats = 0;
  bit head_seen = 1'b0;
  bit expect_done = 1'b0;
  logic [7:0] expect_done_num;
  logic expect_done_nak;
  int cycle = 0;
  int errors = 0;

  // Statistics
  int stat_beats = 0;
  int stat_units = 0;
  int stat_groups = 0;
  int stat_payload_flits = 0;
  int stat_dones = 0;
  int stat_fills = 0;
  int stat_bringups = 0;
  int stat_acknop_groups = 0;
  int stat_nak_headers = 0;
  int stat_nak_sampled = 0;
  int stat_churn_units = 0;
  // Two-module 256B units: module 0 NOP in a numbered unit, module 1 NOP in
  // one, and units of NOPs
  int stat_m0_nop_units = 0;
  int stat_m1_nop_units = 0;
  int stat_nop_units = 0;
  int stat_nak_nop_units = 0;
  bit seen_group_phase[`LK_CHUNKS];
  int stat_flushes = 0;
  int stat_holds = 0;
  int stat_latency = 0;
  int max_first_latency[`LK_FMT_68B+1];
  int max_last_latency[`LK_FMT_68B+1];
  int max_last_latency_late = 0;

  // Parity model
  // Data bytes since the raw interface entered ACTIVE or since the last
  // block, and the XOR of each byte's bits by block offset modulo 64N.
  int par_data = 0;
  bit par_acc[MODULES*256];
  // Bytes of the current unit pushed so far, for the cut position
  int unit_pushed = 0;
  bit unit_block = 1'b0;
  int unit_start = 0;
  bit unit_started = 1'b0;

  // Parity statistics of the current test and of the run
  int blocks_made = 0;
  int blocks_checked = 0;
  int stat_blocks = 0;
  bit seen_block_phase[4];
  bit seen_block_cut[`LK_68B_GROUP_CHUNKS];
  int block_latency_samples = 0;
  int flush_in_residue = 0;
  // Largest residue seen, for the coverage of two-beat drains
  int max_residue = 0;
  int max_block_first = 0;
  int max_block_last = 0;

  // Form each module's stage-1 CRC partials as the retry stage does
  for (genvar module_index = 0; module_index < MODULES; module_index++) begin : g_crc
    lk_crc_s1 #(
        .COVER_RESERVED(0)
    ) u_crc_s1 (
        .data(t2_word.data[module_index*`LK_DATA_W+:`LK_DATA_W]),
        .fmt (cfg_fmt),
        .part(t2_crc_part[module_index*512+:512])
    );
  end

  lk_txfmt #(
      .MODULES(MODULES)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .t2_valid       (t2_valid),
      .t2_data        (t2_word.data),
      .t2_kind        (t2_word.kind),
      .t2_stack       (t2_word.stack),
      .t2_unit        (t2_word.unit),
      .t2_seq         (t2_word.seq),
      .t2_explicit    (t2_word.expl),
      .t2_crc_part    (t2_crc_part),
      .cfg_fmt        (cfg_fmt),
      .raw_active     (raw_active),
      .par_tx_en      (par_en),
      .par_tx_n       (par_n),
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

  // Report an error
  task automatic fail(input string msg);
    errors++;
    if (errors <= 30) $display("ERROR @%0d fmt=%0d: %s", cycle, cfg_fmt, msg);
  endtask

  function automatic bit is_68b();
    return cfg_fmt == `LK_FMT_68B;
  endfunction

  function automatic int word_chunks();
    return is_68b() ? `LK_68B_GROUP_CHUNKS : `LK_CHUNKS;
  endfunction

  // Parity N and the data bytes between blocks
  function automatic int par_size();
    return (par_n == 2'd0) ? 1 : ((par_n == 2'd1) ? 2 : 4);
  endfunction

  // Raw format has no stream framing, so it carries no parity
  function automatic bit par_live();
    return par_en && cfg_fmt != `LK_FMT_RAW;
  endfunction

  function automatic int par_gap();
    return 256 * 256 * par_size();
  endfunction

  // Append one stream position, one byte per module, to the expected stream
  function automatic void push_stream(input byte unsigned values[MODULES], input bit parity);
    for (int m = 0; m < MODULES; m++) exp_q.push_back(values[m]);
    exp_par_q.push_back(parity);
    stream_bytes++;
  endfunction

  // Append one data position, with the parity blocks in front of it when due
  // The block goes in front of the first data byte after the gap, so a unit
  // that ends on the gap leaves the block to the unit behind it. Each module
  // gets a block of its own bytes at the same position.
  task automatic push_data(input byte unsigned values[MODULES]);
    int size;
    byte unsigned block[MODULES];
    size = 64 * par_size();
    if (par_live() && par_data == par_gap()) begin
      blocks_made++;
      unit_block = 1'b1;
      seen_block_phase[(stream_bytes%256)/64] = 1'b1;
      if (is_68b()) seen_block_cut[unit_pushed/16] = 1'b1;
      if (stream_bytes % size != 0 || (stream_bytes % 256) + size > 256)
        fail($sformatf("model block at stream byte %0d is not aligned", stream_bytes));
      for (int k = 0; k < size; k++) begin
        for (int m = 0; m < MODULES; m++) begin
          block[m] = {7'd0, par_acc[m*256+k]};
          par_acc[m*256+k] = 1'b0;
        end
        push_stream(block, 1'b1);
      end
      par_data = 0;
    end
    if (!unit_started) begin
      unit_start   = stream_bytes;
      unit_started = 1'b1;
    end
    push_stream(values, 1'b0);
    if (par_live()) begin
      for (int m = 0; m < MODULES; m++) par_acc[m*256+par_data%size] ^= ^values[m];
    end
    par_data++;
    unit_pushed++;
  endtask

  function automatic logic [1:0] lane_kind(input word_t word, input int lane);
    return word.kind[lane*2+:2];
  endfunction

  // Kind of a module's 256B slot
  function automatic logic [1:0] slot_kind(input word_t word, input int m);
    return word.kind[m*8+:2];
  endfunction

  // Random value of one beat on every module
  function automatic logic [DataW-1:0] random_beat();
    logic [DataW-1:0] value;
    for (int i = 0; i < DataW / 32; i++) value[i*32+:32] = $urandom();
    return value;
  endfunction

  // Build words the way the arbiter and the retry stage hand them over
  // Fill the slots of a two-module unit
  // A 256B unit gets payload on either module or both, and a NOP slot is a
  // fill or an ack NOP. A 68B unit gets payload on any lanes of both groups.
  // The retry stage marks every numbered unit explicit.
  function automatic word_t make_unit_slots(input word_t slots);
    word_t word;
    int pattern;
    logic [1:0] nop_kind;
    word = slots;
    word.expl = 1'b1;
    if (cfg_fmt == `LK_FMT_RAW) begin
      word.kind  = {Lanes{`LK_KIND_PAYLOAD}};
      word.stack = '0;
    end else if (is_68b()) begin
      pattern = 0;
      while (pattern == 0) pattern = $urandom_range((1 << Lanes) - 1, 0);
      for (int lane = 0; lane < Lanes; lane++) begin
        if (pattern[lane]) begin
          word.kind[lane*2+:2] = `LK_KIND_PAYLOAD;
          word.stack[lane] = 1'($urandom_range(1, 0));
        end else begin
          word.kind[lane*2+:2] = `LK_KIND_FILL;
          word.data[lane*`LK_LANE_W+:`LK_LANE_W] = '0;
        end
      end
    end else begin
      pattern = $urandom_range(3, 0);
      if (pattern == 0) pattern = 3;
      for (int m = 0; m < MODULES; m++) begin
        if (pattern[m]) begin
          word.kind[m*8+:8] = {4{`LK_KIND_PAYLOAD}};
          word.stack[m*4+:4] = {4{1'($urandom_range(1, 0))}};
        end else begin
          nop_kind = $urandom_range(1, 0) ? `LK_KIND_ACKNOP : `LK_KIND_FILL;
          word.kind[m*8+:8] = {4{nop_kind}};
          word.stack[m*4+:4] = '0;
          word.data[m*`LK_DATA_W+:`LK_DATA_W] = '0;
        end
      end
    end
    return word;
  endfunction

  function automatic word_t make_payload();
    word_t word;
    int lanes;
    word.data = random_beat();
    word.stack = '0;
    word.kind = '0;
    word.seq = next_seq;
    word.expl = 1'($urandom_range(1, 0));
    word.unit = 1'b1;
    word.t1_cycle = cycle + 1;
    word.measure = measure_latency;
    if (MODULES > 1) begin
      word = make_unit_slots(word);
    end else if (is_68b()) begin
      lanes = $urandom_range(4, 1);
      for (int lane = 0; lane < `LK_LANES; lane++) begin
        if (lane < lanes) begin
          word.kind[lane*2+:2] = `LK_KIND_PAYLOAD;
          word.stack[lane] = 1'($urandom_range(1, 0));
        end else begin
          word.kind[lane*2+:2] = `LK_KIND_FILL;
          word.data[lane*`LK_LANE_W+:`LK_LANE_W] = '0;
        end
      end
    end else begin
      word.kind  = {4{`LK_KIND_PAYLOAD}};
      word.stack = {4{1'($urandom_range(1, 0))}};
    end
    next_seq = next_seq + 8'd1;
    return word;
  endfunction

  function automatic word_t make_nop(input logic [1:0] kind);
    word_t word;
    word.data = '0;
    word.stack = '0;
    word.kind = {Lanes{kind}};
    word.seq = next_seq;
    word.expl = 1'b0;
    word.unit = 1'b0;
    word.t1_cycle = cycle + 1;
    word.measure = 1'b0;
    return word;
  endfunction

  function automatic bit word_must(input word_t word);
    if (is_68b()) return word.kind != {Lanes{`LK_KIND_FILL}};
    for (int m = 0; m < MODULES; m++) begin
      if (slot_kind(word, m) != `LK_KIND_FILL) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The unit carries an ack header
  // With two modules every 256B unit carries one on module 1.
  function automatic bit word_acks(input word_t word);
    if (cfg_fmt == `LK_FMT_RAW) return 1'b0;
    if (is_68b() || MODULES > 1) return 1'b1;
    return !(lane_kind(word, 0) == `LK_KIND_PAYLOAD && word.expl);
  endfunction

  // Header of one 256B flit or one 68B flit of a group
  // Lane counts over the whole unit, so lane 4m starts module m's slot. With
  // two modules module 0's flit of a numbered unit carries the number and
  // module 1's the ack, whatever their kinds, and both flits of a unit of NOPs
  // carry the ack.
  function automatic logic [15:0] make_header(input word_t word, input int lane);
    logic [15:0] hdr;
    bit payload;
    bit ack;
    payload = lane_kind(word, lane) == `LK_KIND_PAYLOAD;
    if (is_68b()) ack = (lane % 2 == 1);
    else if (MODULES > 1) ack = (lane / `LK_LANES != 0) || !word.unit;
    else ack = !(payload && word.expl);
    hdr = '0;
    hdr[1:0] = payload ? 2'd1 : 2'd0;
    hdr[2] = payload ? word.stack[lane] : 1'b0;
    hdr[3] = ack;
    hdr[11:4] = ack ? ack_num : word.seq;
    hdr[12] = ack ? cur_nak : 1'b0;
    return hdr;
  endfunction

  // Expected bytes of one module's slot of a unit
  task automatic build_unit(input word_t word, input int m, output byte unsigned unit_bytes[$]);
    bit [`LK_DATA_W-1:0] image;
    logic [15:0] hdr;
    logic [31:0] crc;
    logic [15:0] crc16;
    unit_bytes = {};
    if (cfg_fmt == `LK_FMT_RAW) begin
      for (int i = 0; i < BeatBytes; i++) unit_bytes.push_back(word.data[m*`LK_DATA_W+i*8+:8]);
      return;
    end
    if (is_68b()) begin
      for (int lane = m * `LK_LANES; lane < (m + 1) * `LK_LANES; lane++) begin
        image = '0;
        hdr = make_header(word, lane);
        image[15:0] = hdr;
        image[16+:`LK_LANE_W] = word.data[lane*`LK_LANE_W+:`LK_LANE_W];
        crc16 = 16'(tb_crc16(image, 0, 66));
        image[66*8+:8] = crc16[15:8];
        image[67*8+:8] = crc16[7:0];
        for (int i = 0; i < `LK_68B_FLIT_BYTES; i++) unit_bytes.push_back(image[i*8+:8]);
      end
      return;
    end
    image = '0;
    hdr = make_header(word, m * `LK_LANES);
    image[15:0] = hdr;
    if (cfg_fmt == `LK_FMT_STD) begin
      for (int i = 2; i < 252; i++) image[i*8+:8] = word.data[m*`LK_DATA_W+i*8+:8];
      crc = tb_crc32(image, 0, 252);
      image[252*8+:32] = crc;
    end else begin
      for (int i = 2; i < 124; i++) image[i*8+:8] = word.data[m*`LK_DATA_W+i*8+:8];
      for (int i = 128; i < 252; i++) begin
        if (i < 250 || cfg_fmt == `LK_FMT_LATSPARE) image[i*8+:8] = word.data[m*`LK_DATA_W+i*8+:8];
      end
      crc = tb_crc32(image, 0, 124);
      image[124*8+:32] = crc;
      crc = tb_crc32(image, 128, 124);
      image[252*8+:32] = crc;
    end
    for (int i = 0; i < BeatBytes; i++) unit_bytes.push_back(image[i*8+:8]);
  endtask

  // Forget everything in flight after a flush or reset
  task automatic clear_stream();
    t3_q.delete();
    exp_q.delete();
    exp_par_q.delete();
    par_data = 0;
    foreach (par_acc[k]) par_acc[k] = 1'b0;
    ack_q.delete();
    must_q.delete();
    lat_q.delete();
    stream_bytes = 0;
    written_beats = 0;
    sent_beats = 0;
    head_seen = 1'b0;
  endtask

  // Follow the stream phase at issue, parity blocks included
  // The eager fill rule needs the phase behind the word in T1. Each word
  // that reaches or crosses the next block boundary takes the block along.
  function automatic void advance_phase();
    int size;
    size = word_chunks() * `LK_CHUNK_BYTES;
    if (par_live() && arb_left < size) begin
      tb_phase = (tb_phase + 4 * par_size()) % `LK_CHUNKS;
      arb_left = par_gap() - (size - arb_left);
    end else if (par_live()) begin
      arb_left = arb_left - size;
    end
    tb_phase = (tb_phase + word_chunks()) % `LK_CHUNKS;
  endfunction

  // Arbiter and retry stage model
  always @(posedge clk) begin
    bit issue;
    bit fill_due;
    word_t word;
    word_t moved;
    cycle <= cycle + 1;
    if (p_ack_change >= 100) begin
      ack_num <= ack_num + 8'($urandom_range(255, 1));
      ack_nak <= 1'($urandom_range(1, 0));
    end else if ($urandom_range(99, 0) < p_ack_change) begin
      ack_num <= 8'($urandom());
      ack_nak <= ($urandom_range(3, 0) == 0);
    end
    m_raw_ready <= ($urandom_range(99, 0) < p_ready);
    if (rst) begin
      t1_valid <= 1'b0;
      t2_valid <= 1'b0;
      tb_phase = 0;
      arb_left = par_gap();
    end else if (!hold) begin
      moved = t1_word;
      moved.eager = eager_fill;
      t2_valid <= t1_valid;
      t2_word  <= moved;
      issue = 1'b0;
      if (raw_active) begin
        fill_due = gb_need_fill && !t1_valid && !t2_valid && !t3_valid;
        if (eager_fill && t1_valid && word_must(t1_word) && tb_phase != 0) fill_due = 1'b1;
        if ($urandom_range(99, 0) < p_payload) begin
          word  = make_payload();
          issue = 1'b1;
        end else if (cfg_fmt != `LK_FMT_RAW && $urandom_range(99, 0) < p_acknop) begin
          word  = make_nop(`LK_KIND_ACKNOP);
          issue = 1'b1;
        end else if (cfg_fmt != `LK_FMT_RAW && fill_due) begin
          word  = make_nop(`LK_KIND_FILL);
          issue = 1'b1;
          stat_fills++;
        end
      end
      t1_valid <= issue;
      if (issue) begin
        t1_word <= word;
        advance_phase();
      end
      if (!raw_active) begin
        tb_phase = 0;
        arb_left = par_gap();
      end
    end else begin
      stat_holds++;
    end
  end

  // Scoreboard
  always @(posedge clk) begin
    byte unsigned unit_bytes[$];
    byte unsigned module_bytes[MODULES][`LK_68B_GROUP_BYTES];
    byte unsigned position[MODULES];
    int unit_len;
    word_t word;
    latency_t rec;
    int due;
    int par_bytes;
    bit beat_ok;
    int unit_end;
    int step_beat;
    if (rst) begin
      clear_stream();
      expect_done = 1'b0;
    end else begin
      // Check the done pulse promised last cycle
      if (tx_ack_done !== expect_done) begin
        fail($sformatf("tx_ack_done %0b, expected %0b", tx_ack_done, expect_done));
      end else if (expect_done && (tx_ack_done_num !== expect_done_num ||
                                   tx_ack_done_nak !== expect_done_nak)) begin
        fail($sformatf(
             "tx_ack_done carries %h/%0b, expected %h/%0b",
             tx_ack_done_num,
             tx_ack_done_nak,
             expect_done_num,
             expect_done_nak
             ));
      end
      if (tx_ack_done) stat_dones++;
      expect_done = 1'b0;

      // Raw port
      if (m_raw_valid && !head_seen) begin
        head_seen = 1'b1;
        for (int i = 0; i < lat_q.size(); i++) begin
          if (lat_q[i].first_beat == sent_beats) lat_q[i].first_latency = cycle - lat_q[i].t1_cycle;
          if (lat_q[i].last_beat == sent_beats) begin
            rec = lat_q[i];
            lat_q.delete(i);
            i--;
            stat_latency++;
            // The first byte leaves in the beat of the step, or one beat
            // later when a block fills the rest of that beat.
            if (rec.first_latency != 3 + rec.first_beat - rec.step_beat)
              fail($sformatf(
                   "first byte %0d cycles after T1, expected %0d",
                   rec.first_latency,
                   3 + rec.first_beat - rec.step_beat
                   ));
            if (rec.block) begin
              block_latency_samples++;
              if (rec.first_latency > max_block_first) max_block_first = rec.first_latency;
              if (cycle - rec.t1_cycle > max_block_last) max_block_last = cycle - rec.t1_cycle;
            end
            // Without the eager rule a tail waits for the gearbox request,
            // which only a 68B stream or a parity phase leaves.
            if ((rec.is_68b || par_live()) && !eager_fill) begin
              if (cycle - rec.t1_cycle > max_last_latency_late)
                max_last_latency_late = cycle - rec.t1_cycle;
              if (cycle - rec.t1_cycle > LateLastLatency + (rec.block ? 1 : 0))
                fail($sformatf("last byte %0d cycles after T1", cycle - rec.t1_cycle));
            end else begin
              if (rec.first_latency > max_first_latency[cfg_fmt])
                max_first_latency[cfg_fmt] = rec.first_latency;
              if (cycle - rec.t1_cycle > max_last_latency[cfg_fmt])
                max_last_latency[cfg_fmt] = cycle - rec.t1_cycle;
              // A 68B group that holds a block may take a third beat, which
              // the arbiter keeps payload groups away from.
              if (cycle - rec.t1_cycle > 4 + ((rec.is_68b && rec.block) ? 1 : 0))
                fail($sformatf("last byte %0d cycles after T1, limit 4", cycle - rec.t1_cycle));
            end
          end
        end
      end
      if (m_raw_valid && m_raw_ready) begin
        par_bytes = 0;
        if (exp_par_q.size() < BeatBytes) begin
          fail($sformatf("beat sent with only %0d expected bytes", exp_par_q.size()));
          exp_q.delete();
          exp_par_q.delete();
        end else begin
          beat_ok = 1'b1;
          for (int i = 0; i < BeatBytes; i++) begin
            if (exp_par_q[i]) par_bytes++;
            for (int m = 0; m < MODULES; m++) begin
              if (beat_ok && m_raw_data[m*`LK_DATA_W+i*8+:8] !== exp_q[i*MODULES+m]) begin
                fail($sformatf(
                     "beat %0d module %0d byte %0d is %h, expected %s byte %h",
                     sent_beats,
                     m,
                     i,
                     m_raw_data[m*`LK_DATA_W+i*8+:8],
                     exp_par_q[i] ? "parity" : "data",
                     exp_q[i*MODULES+m]
                     ));
                beat_ok = 1'b0;
              end
            end
          end
          if (par_bytes != 0 && beat_ok) begin
            blocks_checked++;
            stat_blocks++;
          end
          for (int i = 0; i < BeatBytes; i++) begin
            for (int m = 0; m < MODULES; m++) void'(exp_q.pop_front());
            void'(exp_par_q.pop_front());
          end
        end
        sent_beats++;
        head_seen = 1'b0;
        stat_beats++;
      end

      // Must-complete tails wait only for the unit behind them
      if (!hold && raw_active) begin
        foreach (must_q[i]) begin
          if (must_q[i].stream_end <= stream_bytes) begin
            must_q[i].waited++;
            if (must_q[i].waited == must_q[i].limit + 1)
              fail($sformatf("must-complete unit waited %0d cycles in the gearbox", must_q[i].waited
                   ));
          end
        end
      end

      // Units placed by the gearbox
      cur_nak = ack_nak;
      exp_nak_sampled = 1'b0;
      if (raw_active && t3_valid && !hold) begin
        if (t3_q.size() == 0) begin
          fail("T3 holds a word the testbench never sent");
        end else begin
          word = t3_q.pop_front();
          for (int m = 0; m < MODULES; m++) begin
            build_unit(word, m, unit_bytes);
            foreach (unit_bytes[i]) module_bytes[m][i] = unit_bytes[i];
            unit_len = unit_bytes.size();
          end
          unit_pushed  = 0;
          unit_started = 1'b0;
          unit_block   = 1'b0;
          step_beat    = stream_bytes / BeatBytes;
          if (is_68b()) begin
            seen_group_phase[(stream_bytes%BeatBytes)/`LK_CHUNK_BYTES] = 1'b1;
            if (lane_kind(word, 0) == `LK_KIND_ACKNOP) stat_acknop_groups++;
          end
          if (p_ack_change >= 100) stat_churn_units++;
          for (int i = 0; i < unit_len; i++) begin
            for (int m = 0; m < MODULES; m++) position[m] = module_bytes[m][i];
            push_data(position);
          end
          if (MODULES > 1 && cfg_fmt != `LK_FMT_RAW && !is_68b()) begin
            if (word.unit && slot_kind(word, 0) != `LK_KIND_PAYLOAD) stat_m0_nop_units++;
            if (word.unit && slot_kind(word, 1) != `LK_KIND_PAYLOAD) stat_m1_nop_units++;
            if (!word.unit) begin
              stat_nop_units++;
              if (cur_nak) stat_nak_nop_units++;
            end
          end
          unit_end = stream_bytes;
          stat_units++;
          if (is_68b()) stat_groups++;
          for (int lane = 0; lane < Lanes; lane++) begin
            if (lane_kind(word, lane) == `LK_KIND_PAYLOAD && (is_68b() || lane % `LK_LANES == 0))
              stat_payload_flits++;
          end
          if (word_acks(word)) begin
            ack_q.push_back('{unit_end, ack_num, cur_nak});
            if (cur_nak) begin
              stat_nak_headers++;
              exp_nak_sampled = 1'b1;
            end
          end
          if (cfg_fmt != `LK_FMT_RAW && word_must(word)) begin
            must_q.push_back('{unit_end, 0, word.eager ? EagerTailWait : LateTailWait});
          end
          if (word.measure && word.unit) begin
            rec.first_beat = unit_start / BeatBytes;
            rec.last_beat = (unit_end - 1) / BeatBytes;
            rec.t1_cycle = word.t1_cycle;
            rec.first_latency = -1;
            rec.is_68b = is_68b();
            rec.step_beat = step_beat;
            rec.block = unit_block;
            lat_q.push_back(rec);
          end
        end
      end

      // Only the unit that carries the NAK reports taking it
      if (tx_nak_sampled !== exp_nak_sampled)
        fail($sformatf("tx_nak_sampled %0b, expected %0b", tx_nak_sampled, exp_nak_sampled));
      if (tx_nak_sampled) stat_nak_sampled++;

      if (int'(dut.u_gearbox.u_ctl.res_chunks_reg) > max_residue)
        max_residue = int'(dut.u_gearbox.u_ctl.res_chunks_reg);

      // Beats written into the output buffer
      if (dut.u_gearbox.u_ctl.obuf_write) begin
        written_beats++;
        due = 0;
        while (ack_q.size() > 0 && ack_q[0].stream_end <= written_beats * BeatBytes) begin
          due++;
          expect_done = 1'b1;
          expect_done_num = ack_q[0].num;
          expect_done_nak = ack_q[0].nak;
          void'(ack_q.pop_front());
        end
        if (due > 1) fail("two ack units finished in one beat");
        while (must_q.size() > 0 && must_q[0].stream_end <= written_beats * BeatBytes)
        void'(must_q.pop_front());
      end

      // Words entering T3
      if (raw_active && t2_valid && !hold) t3_q.push_back(t2_word);

      // Flush
      if (!raw_active) begin
        if (t3_q.size() != 0 || stream_bytes != 0) stat_flushes++;
        clear_stream();
        expect_done = 1'b0;
      end
    end
  end

  // Outputs stay quiet in reset and the cycle after it
  logic rst_q = 1'b0;
  always @(posedge clk) begin
    rst_q <= rst;
    if (rst_q && (m_raw_valid || tx_ack_done || hold || gb_need_fill || t3_valid))
      fail("output active during or just after reset");
  end

  // Cycle watchdog
  always @(posedge clk) begin
    if (cycle > Watchdog) begin
      $display("TEST FAILED (watchdog at cycle %0d)", cycle);
      $finish;
    end
  end

  // Run a phase of traffic
  task automatic run(input int cycles, input int payload, input int acknop, input int ready,
                     input bit eager);
    p_payload  <= payload;
    p_acknop   <= acknop;
    p_ready    <= ready;
    eager_fill <= eager;
    repeat (cycles) @(posedge clk);
  endtask

  // Stop traffic and let the pipeline empty
  task automatic settle();
    p_payload <= 0;
    p_acknop  <= 0;
    p_ready   <= 100;
    repeat (20) @(posedge clk);
  endtask

  // Drop the raw interface for a while
  task automatic flush(input int low_cycles);
    raw_active <= 1'b0;
    repeat (low_cycles) @(posedge clk);
    @(negedge clk);
    raw_active <= 1'b1;
    @(posedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    rst <= 1'b1;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
    @(posedge clk);
  endtask

  // Bring the raw interface up in raw format and apply the format later
  // This is the order of a link bring-up, where the capability exchange
  // runs while the raw interface is active. The first unit may follow the
  // format within a cycle or two.
  task automatic bring_up(input logic [`LK_FMT_W-1:0] fmt);
    cfg_fmt <= `LK_FMT_RAW;
    repeat (2) @(posedge clk);
    raw_active <= 1'b1;
    repeat ($urandom_range(8, 1)) @(posedge clk);
    cfg_fmt <= fmt;
    repeat ($urandom_range(2, 0)) @(posedge clk);
    stat_bringups++;
  endtask

  // Take the link down, then bring it up again and send at once
  // The format drops to raw while the raw interface is down, as a raw
  // RESET does, and the ack number moves every cycle.
  task automatic bringup_phase(input logic [`LK_FMT_W-1:0] fmt);
    p_ack_change <= 100;
    for (int i = 0; i < 8; i++) begin
      settle();
      raw_active <= 1'b0;
      repeat ($urandom_range(8, 5)) @(posedge clk);
      @(negedge clk);
      bring_up(fmt);
      run($urandom_range(150, 30), $urandom_range(100, 20), $urandom_range(40, 0), $urandom_range(
          100, 40), i[0]);
    end
    settle();
    p_ack_change <= 20;
  endtask

  // Latency on an idle link with the PHY always ready
  task automatic latency_phase(input bit eager);
    p_ready <= 100;
    p_acknop <= 0;
    eager_fill <= eager;
    for (int i = 0; i < 12; i++) begin
      measure_latency <= 1'b1;
      p_payload <= 100;
      @(posedge clk);
      measure_latency <= 1'b0;
      p_payload <= 0;
      repeat (10 + $urandom_range(5, 0)) @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  // Full load with the PHY always ready keeps the raw port busy
  task automatic throughput_phase(input int cycles);
    int beats;
    int groups;
    beats  = stat_beats;
    groups = stat_groups;
    run(cycles, 100, 0, 100, 1'b0);
    @(negedge clk);
    beats  = stat_beats - beats;
    groups = stat_groups - groups;
    if (beats < cycles - 6)
      fail($sformatf("only %0d beats in %0d cycles at full load", beats, cycles));
    if (is_68b() && !par_en && groups * 17 < (beats - 4) * 16)
      fail($sformatf("only %0d groups in %0d beats at full load", groups, beats));
    $display("  %0d beats in %0d cycles, %0d 68B groups", beats, cycles, groups);
  endtask

  // Bring up a parity test with a fresh stream
  // The parity inputs change in the last cycle before ACTIVE, the latest
  // that the interface allows.
  task automatic parity_start(input logic [`LK_FMT_W-1:0] fmt, input logic [1:0] code);
    cfg_fmt <= fmt;
    raw_active <= 1'b0;
    reset_dut(3);
    repeat (2) @(posedge clk);
    par_en <= 1'b1;
    par_n  <= code;
    @(posedge clk);
    raw_active <= 1'b1;
    @(posedge clk);
    blocks_made = 0;
    blocks_checked = 0;
    foreach (seen_block_phase[i]) seen_block_phase[i] = 1'b0;
    foreach (seen_block_cut[i]) seen_block_cut[i] = 1'b0;
  endtask

  // Run full load until the next block is only a few units away
  // The model counts data bytes at T4, so the pipeline is drained before
  // each look at the count.
  task automatic approach_block(input int units_before);
    int gap_left;
    forever begin
      gap_left = par_gap() - par_data;
      if (gap_left <= units_before * word_chunks() * `LK_CHUNK_BYTES) break;
      run(
          (gap_left / BeatBytes) - units_before - 8 > 8 ? (gap_left / BeatBytes) - units_before - 8 :
          1,
          100, 0, 100, 1'b0);
      settle();
    end
  endtask

  // Measure single units on an idle link across a block
  task automatic parity_latency(input bit eager);
    int blocks_before;
    blocks_before = blocks_made;
    approach_block(3);
    latency_phase(eager);
    settle();
    if (blocks_made == blocks_before) fail("latency run crossed no parity block");
  endtask

  // Flush with a block in the gearbox or the output buffer
  // The residue holds a block for only a cycle or two, so the flush falls
  // where the gearbox shows one at a falling edge, or else at a random cycle
  // after the block, with the PHY stopped so that the block is still in the
  // output buffer. Either way the stream after the flush must start clean,
  // without the block or its late parity patch.
  task automatic parity_flush();
    int blocks_before;
    bit caught;
    approach_block(1);
    blocks_before = blocks_made;
    p_payload <= 100;
    p_ready   <= $urandom_range(60, 10);
    caught = 1'b0;
    for (int i = 0; i < 200 && !caught; i++) begin
      @(negedge clk);
      caught = dut.u_gearbox.u_ctl.res_block_reg;
      if (blocks_made != blocks_before && !caught && $urandom_range(3, 0) == 0) break;
    end
    if (caught) flush_in_residue++;
    else p_ready <= 0;
    flush($urandom_range(8, 5));
    settle();
  endtask

  // Check what a parity test saw
  task automatic parity_finish(input string name, input bit want_cuts);
    int phases;
    int cuts;
    phases = 0;
    cuts   = 0;
    foreach (seen_block_phase[i]) phases += seen_block_phase[i];
    foreach (seen_block_cut[i]) cuts += seen_block_cut[i];
    $display("  %s: %0d blocks made, %0d checked on the raw port, %0d block phases, %0d cuts",
             name, blocks_made, blocks_checked, phases, cuts);
    if (blocks_checked == 0) fail($sformatf("%s: no parity block reached the raw port", name));
    if (phases < 4 / par_size()) fail($sformatf("%s: only %0d block phases", name, phases));
    if (want_cuts && cuts < `LK_68B_GROUP_CHUNKS)
      fail($sformatf("%s: only %0d of 17 cut positions in a group", name, cuts));
  endtask

  // One format at one N
  // Full load long enough for every block phase (and in 68B every cut
  // position of a group), then backpressure, idle gaps, latency across a
  // block and flushes around one.
  task automatic parity_test(input logic [`LK_FMT_W-1:0] fmt, input logic [1:0] code);
    string name;
    int blocks;
    int cycles;
    name = $sformatf("format %0d parity code %0d", fmt, code);
    $display("%s: full load", name);
    parity_start(fmt, code);
    blocks = (fmt == `LK_FMT_68B) ? `LK_68B_GROUP_CHUNKS + 1 : 4 / par_size() + 1;
    cycles = blocks * (par_gap() / BeatBytes) * 9 / 8;
    throughput_phase(cycles);
    settle();
    parity_finish(name, fmt == `LK_FMT_68B);

    $display("%s: backpressure and idle gaps", name);
    blocks_checked = 0;
    for (int i = 0; i < 6; i++) begin
      approach_block(2);
      run(60, $urandom_range(100, 5), $urandom_range(30, 0), $urandom_range(100, 20), i[0]);
      run(40, 10, 10, $urandom_range(100, 30), i[1]);
      run(40, 60, 5, 50, 1'b0);
      settle();
    end
    if (blocks_checked < 6)
      fail($sformatf("%s: %0d blocks under backpressure, expected 6", name, blocks_checked));

    if (fmt != `LK_FMT_68B) begin
      $display("%s: latency across a block", name);
      parity_latency(1'b1);
      parity_latency(1'b0);
    end else begin
      $display("%s: single groups across a block", name);
      parity_latency(1'b1);
    end

    $display("%s: flushes around a block", name);
    for (int i = 0; i < 4; i++) parity_flush();
    settle();
    par_en <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    logic [`LK_FMT_W-1:0] fmts[5];
    fmts = '{`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE, `LK_FMT_68B, `LK_FMT_RAW};
    foreach (max_first_latency[i]) begin
      max_first_latency[i] = 0;
      max_last_latency[i]  = 0;
    end

    foreach (fmts[f]) begin
      raw_active <= 1'b0;
      reset_dut(4);
      bring_up(fmts[f]);
      $display("format %0d: latency", fmts[f]);
      latency_phase(1'b1);
      latency_phase(1'b0);
      settle();

      $display("format %0d: full load, PHY always ready", fmts[f]);
      throughput_phase(1700);
      $display("format %0d: full load, PHY ready 15 of 16", fmts[f]);
      run(1500, 100, 0, 94, 1'b0);
      $display("format %0d: random load and backpressure", fmts[f]);
      for (int i = 0; i < 8; i++) begin
        run(600, $urandom_range(100, 5), $urandom_range(30, 0), $urandom_range(100, 20), i[0]);
      end
      $display("format %0d: ack number and NAK bit moving every cycle", fmts[f]);
      p_ack_change <= 100;
      for (int i = 0; i < 4; i++) begin
        run(500, $urandom_range(100, 5), $urandom_range(60, 10), $urandom_range(100, 20), i[0]);
      end
      p_ack_change <= 20;
      $display("format %0d: link bring-ups with traffic at once", fmts[f]);
      bringup_phase(fmts[f]);
      $display("format %0d: sparse traffic", fmts[f]);
      run(1500, 10, 10, 80, 1'b0);
      run(1500, 10, 10, 80, 1'b1);

      $display("format %0d: flushes in mid-traffic", fmts[f]);
      for (int i = 0; i < 10; i++) begin
        run($urandom_range(200, 20), $urandom_range(100, 30), 10, $urandom_range(100, 30), i[0]);
        flush($urandom_range(8, 5));
      end

      $display("format %0d: resets in mid-traffic", fmts[f]);
      for (int i = 0; i < 4; i++) begin
        run($urandom_range(200, 20), 80, 10, 70, 1'b0);
        reset_dut($urandom_range(3, 1));
        repeat ($urandom_range(3, 0)) @(posedge clk);
      end
      settle();
      $display("format %0d: done at cycle %0d, %0d errors so far", fmts[f], cycle, errors);
    end

    $display("parity");
    foreach (fmts[f]) begin
      if (fmts[f] == `LK_FMT_RAW) continue;
      for (int code = 0; code < 3; code++) parity_test(fmts[f], 2'(code));
    end
    // Code 3 acts as N = 4
    parity_test(`LK_FMT_STD, 2'd3);
    // Raw format carries no parity
    $display("raw format with parity enabled");
    parity_start(`LK_FMT_RAW, 2'd0);
    run(2000, 100, 0, 100, 1'b0);
    settle();
    if (blocks_checked != 0) fail("raw format sent a parity block");
    par_en <= 1'b0;
    $display(
        "parity: %0d blocks checked, %0d latency samples across a block, first byte %0d, last byte %0d",
        stat_blocks, block_latency_samples, max_block_first, max_block_last);
    if (block_latency_samples == 0) fail("no latency sample across a parity block");
    $display("parity: %0d flushes with a block in the residue, largest residue %0d chunks",
             flush_in_residue, max_residue);
    if (max_residue <= `LK_CHUNKS) fail("no residue of more than one beat was drained");
    if (flush_in_residue == 0) fail("no flush found a block in the residue");

    $display("beats %0d, units %0d, 68B groups %0d, payload flits %0d, acks done %0d", stat_beats,
             stat_units, stat_groups, stat_payload_flits, stat_dones);
    $display("bring-ups %0d, ack NOP groups %0d, NAK headers %0d (%0d reported taken), units under ack churn %0d",
             stat_bringups, stat_acknop_groups, stat_nak_headers, stat_nak_sampled, stat_churn_units);
    foreach (seen_group_phase[i]) begin
      if (!seen_group_phase[i]) fail($sformatf("no 68B group placed at phase %0d", i * 16));
    end
    if (stat_acknop_groups == 0) fail("no ack-carrying NOP group was sent");
    if (MODULES > 1) begin
      $display("two modules: %0d numbered units with a NOP on module 0, %0d on module 1, %0d units of NOPs, %0d of them with a NAK",
               stat_m0_nop_units, stat_m1_nop_units, stat_nop_units, stat_nak_nop_units);
      if (stat_m0_nop_units == 0) fail("no numbered 256B unit had a NOP on module 0");
      if (stat_m1_nop_units == 0) fail("no numbered 256B unit had a NOP on module 1");
      if (stat_nop_units == 0) fail("no 256B unit of NOPs was sent");
      if (stat_nak_nop_units == 0) fail("no 256B unit of NOPs carried a NAK");
    end
    if (stat_nak_headers == 0) fail("no header carried a NAK");
    if (stat_churn_units == 0) fail("no unit was placed while the ack number moved every cycle");
    $display("fills %0d, hold cycles %0d, flushes %0d, latency samples %0d", stat_fills,
             stat_holds, stat_flushes, stat_latency);
    foreach (fmts[f]) begin
      $display("format %0d: latency from T1, first byte %0d, last byte %0d (fill right behind)",
               fmts[f], max_first_latency[fmts[f]], max_last_latency[fmts[f]]);
    end
    $display("68B last byte from T1 with the fill only after T1..T3 empty: %0d",
             max_last_latency_late);
    if (errors == 0 && stat_latency > 0 && stat_dones > 0 && stat_beats > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

endmodule
