// Receive path unit testbench

module tb_rx;

  `include "lk_defs.vh"

  import "DPI-C" function int unsigned tb_crc32(
    input bit [2175:0] data,
    input int offset,
    input int len
  );
  import "DPI-C" function int unsigned tb_crc16(
    input bit [2175:0] data,
    input int offset,
    input int len
  );

`ifdef TB_MODULES
  localparam int MODULES = `TB_MODULES;
`else
  localparam int MODULES = 1;
`endif
  localparam int DATA_W = 2048 * MODULES;
  localparam int LANES = 4 * MODULES;
  localparam int BEAT_BYTES = 256;
  localparam int GROUP_BYTES = 272;
  localparam int CHUNK_BYTES = 16;
  localparam int R2_LATENCY = 3;
  localparam int PORT_LATENCY = R2_LATENCY + 2;
  localparam int PORT_LIMIT_FIRST_HALF = 5;
  localparam int PORT_LIMIT_FULL = 7;
  localparam int PORT_STAGES = 2;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ERROR_PRINT_LIMIT = 20;

  localparam int END_DRAIN = 0;
  localparam int END_DROP = 1;
  localparam int END_RESET = 2;

  // Slot codes for hand-written demultiplexer streams
  localparam int S_NONE = 0;
  localparam int S_P0 = 1;
  localparam int S_P1 = 2;
  localparam int S_NOP = 3;
  localparam int S_BAD = 4;

  typedef logic [2175:0] unit_image_t;
  typedef logic [2:0] fmt_t;
  typedef logic [1:0] mux_t;

  typedef struct {
    int cycle;
    fmt_t fmt;
    int phase;
    logic [DATA_W-1:0] data;
    logic [16*LANES-1:0] hdr;
    logic [LANES-1:0] crc_ok;
    logic [1:0] part;
    logic [LANES-1:0] lanes;
    bit split;
    int lat_count;
    int lat_beat[4];
    int lat_cycle[4];
    int lat_limit[4];
    bit lat_measured[4];
  } defmt_exp_t;

  typedef struct {
    int cycle;
    int n_index;
    int group_offset;
    logic block;
    logic [3:0] chunk;
    logic [DATA_W-1:0] beat;
  } par_exp_t;

  typedef struct {
    int cycle;
    logic [3:0] lanes0;
    logic [3:0] lanes1;
    logic [2047:0] data;
    logic ue;
  } demux_exp_t;

  // Clock, reset, bookkeeping
  logic clk = 1'b0;
  logic rst = 1'b1;
  int   cycle = 0;
  int   errors = 0;
  int   seed = 1;

  always #5 clk = !clk;

  // Deformatter
  logic raw_valid = 1'b0;
  logic [DATA_W-1:0] raw_data = '0;
  logic raw_active = 1'b0;
  logic [2:0] defmt_fmt = `LK_FMT_STD;
  logic par_rx_en = 1'b0;
  logic [1:0] par_rx_n = `LK_PAR_N1;
  logic rx_par_beat_valid;
  logic [DATA_W-1:0] rx_par_beat;
  logic rx_par_block;
  logic [3:0] rx_par_block_chunk;
  logic r2_valid;
  logic [DATA_W-1:0] r2_data;
  logic [16*LANES-1:0] r2_hdr;
  logic [LANES-1:0] r2_crc_ok;
  logic [1:0] r2_part;
  logic [MODULES-1:0] ce_crc;

  lk_rxdefmt #(
      .MODULES(MODULES)
  ) u_defmt (
      .clk               (clk),
      .rst               (rst),
      .s_raw_valid       (raw_valid),
      .s_raw_data        (raw_data),
      .cfg_fmt           (defmt_fmt),
      .raw_active        (raw_active),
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

  // Gearbox on its own, with a block of any size and place announced per beat
  logic gb_clear = 1'b1;
  logic [2:0] gb_fmt = `LK_FMT_STD;
  logic gb_valid = 1'b0;
  logic [2047:0] gb_data = '0;
  logic gb_skip = 1'b0;
  logic [3:0] gb_skip_chunk = '0;
  logic [4:0] gb_skip_chunks = '0;
  logic gb_unit_valid;
  logic [1:0] gb_unit_part;
  logic [2175:0] gb_unit_data;

  lk_rxgearbox u_gearbox (
      .clk             (clk),
      .rst             (rst),
      .clear           (gb_clear),
      .cfg_fmt         (gb_fmt),
      .in_valid        (gb_valid),
      .in_data         (gb_data),
      .next_skip       (gb_skip),
      .next_skip_chunk (gb_skip_chunk),
      .next_skip_chunks(gb_skip_chunks),
      .unit_valid      (gb_unit_valid),
      .unit_part       (gb_unit_part),
      .unit_data       (gb_unit_data)
  );

  // Demultiplexer
  logic dm_raw_active = 1'b0;
  logic [2:0] dm_fmt = `LK_FMT_STD;
  logic [1:0] dm_mux = `LK_MUX_SINGLE;
  logic [1:0] dm_limit = 2'b00;
  logic [1:0] dm_stack_en = 2'b11;
  logic r3_valid = 1'b0;
  logic [2047:0] r3_data = '0;
  logic [3:0] r3_lane_deliver = '0;
  logic [3:0] r3_lane_stack = '0;
  logic [3:0] r3_slot_present = '0;
  logic [3:0] r3_slot_valid = '0;
  logic [7:0] r3_slot_kind = '0;
  logic [3:0] r3_slot_stack = '0;
  logic m_flit0_valid;
  logic [2047:0] m_flit0_data;
  logic [3:0] m_flit0_lane_valid;
  logic m_flit1_valid;
  logic [2047:0] m_flit1_data;
  logic [3:0] m_flit1_lane_valid;
  logic ue_slot_rule;

  lk_rxdemux u_demux (
      .clk               (clk),
      .rst               (rst),
      .raw_active        (dm_raw_active),
      .cfg_mux           (dm_mux),
      .cfg_local_limit   (dm_limit),
      .cfg_stack_en      (dm_stack_en),
      .r3_valid          (r3_valid),
      .r3_data           (r3_data),
      .r3_lane_deliver   (r3_lane_deliver),
      .r3_lane_stack     (r3_lane_stack),
      .r3_slot_present   (r3_slot_present),
      .r3_slot_valid     (r3_slot_valid),
      .r3_slot_kind      (r3_slot_kind),
      .r3_slot_stack     (r3_slot_stack),
      .m_flit0_valid     (m_flit0_valid),
      .m_flit0_data      (m_flit0_data),
      .m_flit0_lane_valid(m_flit0_lane_valid),
      .m_flit1_valid     (m_flit1_valid),
      .m_flit1_data      (m_flit1_data),
      .m_flit1_lane_valid(m_flit1_lane_valid),
      .ue_slot_rule      (ue_slot_rule)
  );

  // Scoreboards and statistics
  defmt_exp_t defmt_q[$];
  par_exp_t par_q[$];
  demux_exp_t demux_q[$];
  int units_checked[8];
  int crc_fail_seen[8];
  int crc_fail_alone[MODULES];
  int crc_fail_all = 0;
  bit legal_types = 1'b0;
  int crc_only_alone[MODULES];
  int crc_only_all = 0;
  int phase_units[16];
  int phase_gaps[16];
  int phase_stops[16];
  int bits_flipped = 0;
  int lat_first_checked = 0;
  int max_latency = 0;
  int gb_units = 0;
  int gb_whole = 0;
  int gb_first_alone = 0;
  int gb_second_alone = 0;
  int gb_split = 0;
  int lat_checked[2];
  int lat_skipped = 0;
  int lat_max[2];
  int par_segment_blocks = 0;
  int par_blocks[3][16];
  int par_group_offsets[3][17];
  int par_gap_phases[16];
  int par_lat_first_alone = 0;
  int par_lat_second_alone = 0;
  int par_lat_split = 0;
  int par_units[8][3];
  int dm_beats = 0;
  int dm_violations = 0;
  int dm_directed = 0;
  logic dm_last_payload = 1'b0;
  logic dm_last_stack = 1'b0;

  // Count a failure and report the first few
  function automatic void fail(string msg);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  task automatic finish_test();
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED");
      $fatal(1, "receive unit test failed");
    end
  endtask

  function automatic logic [127:0] random_chunk();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [2047:0] random_beat();
    logic [2047:0] beat;
    for (int i = 0; i < 16; i++) beat[128*i+:128] = random_chunk();
    return beat;
  endfunction

  // Random data on every module's lanes
  function automatic logic [DATA_W-1:0] random_raw();
    logic [DATA_W-1:0] raw;
    for (int m = 0; m < MODULES; m++) raw[2048*m+:2048] = random_beat();
    return raw;
  endfunction

  // Pick the modules that an error hits: one alone or every module
  function automatic bit [MODULES-1:0] pick_modules();
    if (MODULES == 1) return '1;
    case ($urandom_range(
        2
    ))
      0: return MODULES'(1);
      1: return MODULES'(2);
      default: return '1;
    endcase
  endfunction

  function automatic string fmt_name(fmt_t fmt);
    case (fmt)
      `LK_FMT_RAW: return "RAW";
      `LK_FMT_STD: return "STD";
      `LK_FMT_LAT: return "LAT";
      `LK_FMT_LATSPARE: return "LATSPARE";
      `LK_FMT_68B: return "68B";
      default: return "?";
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Stream model
  // ---------------------------------------------------------------------------

  // Build one unit with its CRCs from the references
  function automatic unit_image_t make_unit(fmt_t fmt);
    unit_image_t img;
    int crc;
    for (int i = 0; i < GROUP_BYTES; i++) img[8*i+:8] = 8'($urandom);
    // Give every header a legal type when asked, so only the CRCs can fail
    if (legal_types) begin
      if (fmt == `LK_FMT_68B) begin
        for (int f = 0; f < 4; f++) img[8*68*f+:2] = 2'($urandom_range(1));
      end else begin
        img[1:0] = 2'($urandom_range(1));
      end
    end
    case (fmt)
      `LK_FMT_68B: begin
        for (int f = 0; f < 4; f++) begin
          crc = tb_crc16(img, 68 * f, 66);
          img[8*(68*f+66)+:8] = crc[15:8];
          img[8*(68*f+67)+:8] = crc[7:0];
        end
      end
      `LK_FMT_STD: begin
        img[2175:2048] = '0;
        img[8*`LK_STD_CRC_BYTE+:32] = tb_crc32(img, 0, 252);
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        img[2175:2048] = '0;
        if (fmt == `LK_FMT_LAT) img[8*`LK_LAT_SPARE_BYTE+:16] = '0;
        img[8*`LK_LAT_CRC0_BYTE+:32] = tb_crc32(img, 0, 124);
        img[8*`LK_LAT_CRC1_BYTE+:32] = tb_crc32(img, 128, 124);
      end
      default: img[2175:2048] = '0;
    endcase
    return img;
  endfunction

  // Map a byte of a unit to the CRC that covers it
  function automatic int crc_domain(fmt_t fmt, int byte_index);
    case (fmt)
      `LK_FMT_68B: return byte_index / 68;
      `LK_FMT_LAT, `LK_FMT_LATSPARE: return (byte_index < 128) ? 0 : 1;
      default: return 0;
    endcase
  endfunction

  // Phase of the unit still waiting for bytes
  function automatic int pending_phase(const ref int starts[$], input int next_unit);
    if (next_unit >= starts.size()) return 0;
    return (starts[next_unit] % BEAT_BYTES) / CHUNK_BYTES;
  endfunction

  // Expected R2 report of one module, computed from its bytes as received
  // The module's data, headers and CRC results go in its own slices of the report.
  function automatic void expect_module(fmt_t fmt, unit_image_t img, int m, ref defmt_exp_t e);
    logic [2047:0] data;
    logic [63:0] hdr;
    logic [3:0] crc_ok;
    logic [15:0] rx16;
    hdr = '0;
    crc_ok = 4'hF;
    case (fmt)
      `LK_FMT_68B: begin
        for (int f = 0; f < 4; f++) begin
          data[512*f+:512] = img[8*(68*f+2)+:512];
          hdr[16*f+:16] = img[8*(68*f)+:16];
          rx16 = {img[8*(68*f+66)+:8], img[8*(68*f+67)+:8]};
          crc_ok[f] = ((tb_crc16(img, 68 * f, 66) & 32'hFFFF) == {16'd0, rx16}) &&
              type_legal(img[8*(68*f)+:2]);
        end
      end
      `LK_FMT_STD: begin
        data = img[2047:0];
        hdr[15:0] = img[15:0];
        crc_ok[0] = (tb_crc32(img, 0, 252) == img[8*252+:32]) && type_legal(img[1:0]);
      end
      `LK_FMT_LAT, `LK_FMT_LATSPARE: begin
        data = img[2047:0];
        hdr[15:0] = img[15:0];
        crc_ok[0] = (tb_crc32(img, 0, 124) == img[8*124+:32]) && type_legal(img[1:0]);
        crc_ok[1] = tb_crc32(img, 128, 124) == img[8*252+:32];
      end
      default: begin
        data = img[2047:0];
      end
    endcase
    e.data[2048*m+:2048] = data;
    e.hdr[64*m+:64] = hdr;
    e.crc_ok[4*m+:4] = crc_ok;
  endfunction

  function automatic defmt_exp_t expect_empty(fmt_t fmt);
    defmt_exp_t e;
    e.cycle = 0;
    e.fmt = fmt;
    e.phase = 0;
    e.part = 2'b11;
    e.data = '0;
    e.hdr = '0;
    e.crc_ok = '1;
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle step and output checks
  // ---------------------------------------------------------------------------

  task automatic check_defmt();
    defmt_exp_t e;
    logic [MODULES-1:0] bad;
    if (defmt_q.size() > 0 && defmt_q[0].cycle < cycle) begin
      fail($sformatf("R2 report due in cycle %0d never came", defmt_q[0].cycle));
      void'(defmt_q.pop_front());
    end
    if (defmt_q.size() > 0 && defmt_q[0].cycle == cycle) begin
      e = defmt_q.pop_front();
      if (!r2_valid) begin
        fail($sformatf("%s unit missing at R2", fmt_name(e.fmt)));
        return;
      end
      if (r2_part !== e.part) fail($sformatf("r2_part %b, expected %b", r2_part, e.part));
      for (int lane = 0; lane < LANES; lane++) begin
        if (e.lanes[lane] && r2_data[512*lane+:512] !== e.data[512*lane+:512]) begin
          fail($sformatf("%s r2_data lane %0d mismatch (part %b)", fmt_name(e.fmt), lane, e.part));
        end
      end
      if (e.fmt != `LK_FMT_RAW && r2_hdr !== e.hdr) begin
        fail($sformatf("r2_hdr %h, expected %h", r2_hdr, e.hdr));
      end
      if (r2_crc_ok !== e.crc_ok) begin
        fail($sformatf("%s r2_crc_ok %b, expected %b", fmt_name(e.fmt), r2_crc_ok, e.crc_ok));
      end
      // Each module logs its own failures
      for (int m = 0; m < MODULES; m++) begin
        bad[m] = e.crc_ok[4*m+:4] != 4'hF;
        if (ce_crc[m] !== bad[m]) begin
          fail($sformatf("ce_crc[%0d] %b with crc_ok %b", m, ce_crc[m], e.crc_ok));
        end
      end
      units_checked[e.fmt]++;
      if (bad != 0) crc_fail_seen[e.fmt]++;
      if (MODULES > 1 && bad == '1) crc_fail_all++;
      for (int m = 0; m < MODULES; m++) if (bad == MODULES'(1 << m)) crc_fail_alone[m]++;
      if (legal_types && MODULES > 1 && bad == '1) crc_only_all++;
      for (int m = 0; m < MODULES; m++) begin
        if (legal_types && bad == MODULES'(1 << m)) crc_only_alone[m]++;
      end
      if (e.fmt == `LK_FMT_68B) phase_units[e.phase]++;
      if (e.fmt == `LK_FMT_LAT || e.fmt == `LK_FMT_LATSPARE) lat_first_checked++;
      if (par_rx_en && (e.fmt == `LK_FMT_LAT || e.fmt == `LK_FMT_LATSPARE)) begin
        if (e.part == 2'b01) par_lat_first_alone++;
        if (e.part == 2'b10) par_lat_second_alone++;
        if (e.split) par_lat_split++;
      end
      if (par_rx_en) par_units[e.fmt][n_index(par_rx_n)]++;
      check_latency(e);
    end else if (r2_valid !== 1'b0 || ce_crc !== '0) begin
      fail($sformatf("unexpected R2 report (valid %b, ce_crc %b)", r2_valid, ce_crc));
    end
  endtask

  // Check each flit of a report against the receive latency limits, from the
  // beat holding its last byte to the flit port, R3 and R4 after R2. A flit
  // with an idle cycle inside its unit is left out, because the transmitter
  // never idles inside a payload unit.
  function automatic void check_latency(defmt_exp_t e);
    int latency;
    int kind;
    for (int k = 0; k < e.lat_count; k++) begin
      if (!e.lat_measured[k]) begin
        lat_skipped++;
        continue;
      end
      latency = cycle + PORT_STAGES - e.lat_cycle[k];
      kind = (e.lat_limit[k] == PORT_LIMIT_FIRST_HALF) ? 0 : 1;
      lat_checked[kind]++;
      if (latency > lat_max[kind]) lat_max[kind] = latency;
      if (latency > e.lat_limit[k]) begin
        fail($sformatf(
             "%s receive latency %0d cycles, limit %0d", fmt_name(e.fmt), latency, e.lat_limit[k]));
      end
    end
  endfunction

  // Check the beat, block flag and block chunk handed to the parity check
  task automatic check_par();
    par_exp_t e;
    if (par_q.size() > 0 && par_q[0].cycle < cycle) begin
      fail($sformatf("parity beat due in cycle %0d never came", par_q[0].cycle));
      void'(par_q.pop_front());
    end
    if (par_q.size() > 0 && par_q[0].cycle == cycle) begin
      e = par_q.pop_front();
      if (rx_par_beat_valid !== 1'b1) begin
        fail("rx_par_beat_valid low for a beat with parity expected");
        return;
      end
      if (rx_par_beat !== e.beat) fail("rx_par_beat differs from the received beat");
      if (rx_par_block !== e.block) begin
        fail($sformatf("rx_par_block %b, expected %b", rx_par_block, e.block));
      end else if (e.block) begin
        if (rx_par_block_chunk !== e.chunk) begin
          fail($sformatf("rx_par_block_chunk %0d, expected %0d", rx_par_block_chunk, e.chunk));
        end else begin
          par_segment_blocks++;
          par_blocks[e.n_index][e.chunk]++;
          if (e.group_offset >= 0) par_group_offsets[e.n_index][e.group_offset]++;
        end
      end
    end else if (rx_par_beat_valid !== 1'b0 || rx_par_block !== 1'b0) begin
      fail($sformatf("unexpected parity beat (valid %b, block %b)", rx_par_beat_valid, rx_par_block
           ));
    end
  endtask

  task automatic check_demux();
    demux_exp_t e;
    e.cycle = cycle;
    e.lanes0 = '0;
    e.lanes1 = '0;
    e.data = '0;
    e.ue = 1'b0;
    if (demux_q.size() > 0 && demux_q[0].cycle < cycle) begin
      fail("demux expectation skipped");
      void'(demux_q.pop_front());
    end
    if (demux_q.size() > 0 && demux_q[0].cycle == cycle) e = demux_q.pop_front();
    if (m_flit0_lane_valid !== e.lanes0 || m_flit0_valid !== (e.lanes0 != 0)) begin
      fail($sformatf(
           "stack 0 lanes %b valid %b, expected %b", m_flit0_lane_valid, m_flit0_valid, e.lanes0));
    end
    if (m_flit1_lane_valid !== e.lanes1 || m_flit1_valid !== (e.lanes1 != 0)) begin
      fail($sformatf(
           "stack 1 lanes %b valid %b, expected %b", m_flit1_lane_valid, m_flit1_valid, e.lanes1));
    end
    if (e.lanes0 != 0 && m_flit0_data !== e.data) fail("stack 0 data mismatch");
    if (e.lanes1 != 0 && m_flit1_data !== e.data) fail("stack 1 data mismatch");
    if (ue_slot_rule !== e.ue) fail($sformatf("ue_slot_rule %b, expected %b", ue_slot_rule, e.ue));
    if (ue_slot_rule === 1'b1) dm_violations++;
  endtask

  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      fail("cycle watchdog expired");
      finish_test();
    end
    check_defmt();
    check_par();
    check_demux();
  endtask

  // Drop reports that a link-down or reset in this cycle cancels
  function automatic void prune_defmt();
    while (defmt_q.size() > 0 && defmt_q[defmt_q.size()-1].cycle > cycle) begin
      void'(defmt_q.pop_back());
    end
    while (par_q.size() > 0 && par_q[par_q.size()-1].cycle > cycle) void'(par_q.pop_back());
  endfunction

  // Decode the N code, with code 3 acting as N = 4
  function automatic int n_value(logic [1:0] code);
    case (code)
      `LK_PAR_N1: return 1;
      `LK_PAR_N2: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic int n_index(logic [1:0] code);
    case (code)
      `LK_PAR_N1: return 0;
      `LK_PAR_N2: return 1;
      default: return 2;
    endcase
  endfunction

  // Place a data byte in the stream, behind the parity blocks before it
  function automatic int wire_offset(int data_offset, int n);
    if (n == 0) return data_offset;
    return data_offset + 64 * n * (data_offset / (65536 * n));
  endfunction

  // A header of reserved type is flagged as a failed CRC
  function automatic bit type_legal(logic [1:0] typ);
    return (typ == `LK_TYPE_PAYLOAD) || (typ == `LK_TYPE_NOP);
  endfunction

  function automatic bit lat_half_ok(unit_image_t img, int half);
    return tb_crc32(img, 128 * half, 124) == img[8*(128*half+124)+:32];
  endfunction

  // ---------------------------------------------------------------------------
  // Deformatter streams
  // ---------------------------------------------------------------------------

  // Stream units with idles and bit errors; a flip_byte of 0 or more puts
  // exactly one error in that byte of every unit (of a random flit in 68B).
  // A par_code of 0 or more inserts parity blocks with that N code.
  // Every module carries a stream of its own units, parity blocks and padding,
  // in lockstep with the others, and an error hits one module or every module.
  task automatic defmt_segment(fmt_t fmt, int unit_count, int idle_pct, int err_pct, int end_mode,
                               int flip_byte = -1, int par_code = -1);
    logic [7:0] stream[MODULES][$];
    logic [7:0] wire_bytes[MODULES][$];
    unit_image_t imgs[MODULES][$];
    defmt_exp_t exps[$];
    defmt_exp_t reports[$];
    int report_beat[$];
    int starts[$];
    int ends[$];
    int block_chunk[$];
    int block_group[$];
    int beat_cycle[$];
    int first_beat[$];
    int second_beat[$];
    unit_image_t img;
    unit_image_t module_img[MODULES];
    bit [MODULES-1:0] victims;
    defmt_exp_t e;
    bit lat;
    int unit_len;
    int beats;
    int stop_beat;
    int next_unit;
    int next_report;
    int flips;
    int position;
    int flipped[$];
    int domains;
    int reset_cycles;
    int n;
    int block_bytes;
    int period;
    int data_count;
    int blocks;
    int first;
    int second;
    int source;
    int pad_start;
    logic [255:0] parity[MODULES];
    logic [7:0] value;
    logic [DATA_W-1:0] beat;
    par_exp_t pe;

    lat = (fmt == `LK_FMT_LAT) || (fmt == `LK_FMT_LATSPARE);
    unit_len = (fmt == `LK_FMT_68B) ? GROUP_BYTES : BEAT_BYTES;
    n = (par_code < 0) ? 0 : n_value(2'(par_code));
    block_bytes = 64 * n;
    period = 65536 * n;

    // Build the units and their data streams
    for (int u = 0; u < unit_count; u++) begin
      for (int m = 0; m < MODULES; m++) module_img[m] = make_unit(fmt);
      victims = '0;
      if (fmt != `LK_FMT_RAW && flip_byte >= 0) begin
        victims = pick_modules();
      end else if (fmt != `LK_FMT_RAW && $urandom_range(99) < err_pct) begin
        victims = pick_modules();
      end
      e = expect_empty(fmt);
      for (int m = 0; m < MODULES; m++) begin
        domains = 0;
        flipped.delete();
        if (victims[m] && flip_byte >= 0) begin
          position = 8 * flip_byte + $urandom_range(7);
          if (fmt == `LK_FMT_68B) position += 8 * `LK_68B_FLIT_BYTES * $urandom_range(3);
          flipped.push_back(position);
        end else if (victims[m]) begin
          flips = 1 + $urandom_range(2);
          while (flipped.size() < flips) begin
            position = $urandom_range(8 * unit_len - 1);
            if (!(position inside {flipped})) flipped.push_back(position);
          end
        end
        foreach (flipped[k]) begin
          module_img[m][flipped[k]] = !module_img[m][flipped[k]];
          domains |= 1 << crc_domain(fmt, flipped[k] / 8);
          bits_flipped++;
        end
        expect_module(fmt, module_img[m], m, e);
        // Errors of up to three bits must always be caught by both CRCs
        if ((domains & {28'd0, e.crc_ok[4*m+:4]}) != 0) begin
          fail($sformatf(
               "reference CRC missed an injected error on module %0d (domains %b ok %b)",
               m,
               domains,
               e.crc_ok[4*m+:4]
               ));
        end
        if (m == 0) starts.push_back(stream[m].size());
        for (int i = 0; i < unit_len; i++) stream[m].push_back(module_img[m][8*i+:8]);
        if (m == 0) ends.push_back(stream[m].size() - 1);
        imgs[m].push_back(module_img[m]);
      end
      e.phase = (wire_offset(starts[u], n) % BEAT_BYTES) / CHUNK_BYTES;
      e.lanes = '1;
      e.split = 1'b0;
      e.lat_count = 0;
      exps.push_back(e);
    end

    // Insert a parity block after every period of data bytes, from each
    // module's own data bytes of the period, and pad the last beat with
    // random data
    data_count = 0;
    blocks = 0;
    foreach (parity[m]) parity[m] = '0;
    pad_start = stream[0].size();
    for (int d = 0; d < stream[0].size() || (wire_bytes[0].size() % BEAT_BYTES) != 0; d++) begin
      for (int m = 0; m < MODULES; m++) begin
        if (d >= stream[m].size()) stream[m].push_back(8'($urandom));
        value = stream[m][d];
        wire_bytes[m].push_back(value);
        if (n != 0)
          parity[m][data_count%block_bytes] = parity[m][data_count%block_bytes] ^ (^value);
      end
      if (n != 0) begin
        data_count++;
        if (data_count == period) begin
          blocks++;
          while (block_chunk.size() <= wire_bytes[0].size() / BEAT_BYTES) begin
            block_chunk.push_back(-1);
            block_group.push_back(-1);
          end
          block_chunk[wire_bytes[0].size()/BEAT_BYTES] =
              (wire_bytes[0].size() % BEAT_BYTES) / CHUNK_BYTES;
          if (fmt == `LK_FMT_68B) begin
            block_group[wire_bytes[0].size()/BEAT_BYTES] = ((blocks * period) / CHUNK_BYTES) % 17;
          end
          for (int m = 0; m < MODULES; m++) begin
            for (int k = 0; k < block_bytes; k++) wire_bytes[m].push_back({7'd0, parity[m][k]});
            parity[m] = '0;
          end
          data_count = 0;
        end
      end
    end
    beats = wire_bytes[0].size() / BEAT_BYTES;
    while (block_chunk.size() < beats) begin
      block_chunk.push_back(-1);
      block_group.push_back(-1);
    end

    // Expect one R2 report per unit, or per beat that ends a
    // latency-optimized half, with the beats that the latency runs from
    if (!lat) begin
      for (int u = 0; u < unit_count; u++) begin
        e = exps[u];
        if (fmt == `LK_FMT_68B) begin
          e.lat_count = 4;
          for (int f = 0; f < 4; f++) begin
            e.lat_beat[f]  = wire_offset(starts[u] + 68 * f + 67, n) / BEAT_BYTES;
            e.lat_limit[f] = PORT_LIMIT_FULL;
          end
        end else begin
          e.lat_count = 1;
          e.lat_beat[0] = wire_offset(ends[u], n) / BEAT_BYTES;
          e.lat_limit[0] = PORT_LIMIT_FULL;
        end
        reports.push_back(e);
        report_beat.push_back(wire_offset(ends[u], n) / BEAT_BYTES);
      end
    end else begin
      for (int u = 0; u < unit_count; u++) begin
        first_beat.push_back(wire_offset(starts[u] + 127, n) / BEAT_BYTES);
        second_beat.push_back(wire_offset(ends[u], n) / BEAT_BYTES);
      end
      // Random data that pads the last beat is framed like a flit, so a
      // first half of it is reported too
      if (stream[0].size() - pad_start >= 128) begin
        for (int m = 0; m < MODULES; m++) begin
          img = '0;
          for (int i = 0; i < 128; i++) img[8*i+:8] = stream[m][pad_start+i];
          imgs[m].push_back(img);
        end
        first_beat.push_back(wire_offset(pad_start + 127, n) / BEAT_BYTES);
      end
      first  = 0;
      second = 0;
      for (int b = 0; b < beats; b++) begin
        e = exps[0];
        e.part = 2'b00;
        e.lat_count = 0;
        e.crc_ok = '1;
        e.hdr = '0;
        if (first < first_beat.size() && first_beat[first] == b) begin
          e.part[0] = 1'b1;
          for (int m = 0; m < MODULES; m++) begin
            e.data[2048*m+:1024] = imgs[m][first][1023:0];
            e.hdr[64*m+:16] = imgs[m][first][15:0];
            e.crc_ok[4*m] = lat_half_ok(imgs[m][first], 0) && type_legal(imgs[m][first][1:0]);
          end
          e.lat_beat[e.lat_count]  = b;
          e.lat_limit[e.lat_count] = PORT_LIMIT_FIRST_HALF;
          e.lat_count++;
        end
        if (second < unit_count && second_beat[second] == b) begin
          e.part[1] = 1'b1;
          for (int m = 0; m < MODULES; m++) begin
            e.data[2048*m+1024+:1024] = imgs[m][second][2047:1024];
            e.crc_ok[4*m+1] = lat_half_ok(imgs[m][second], 1);
            // A second half alone sits behind its own first half
            if (!e.part[0]) begin
              e.data[2048*m+:1024] = imgs[m][second][1023:0];
              e.hdr[64*m+:16] = imgs[m][second][15:0];
            end
          end
          e.lat_beat[e.lat_count]  = b;
          e.lat_limit[e.lat_count] = PORT_LIMIT_FULL;
          e.lat_count++;
        end
        e.lanes = e.part[1] ? '1 : {MODULES{4'b0011}};
        e.split = (e.part == 2'b11) && (first != second);
        if (e.part[0]) first++;
        if (e.part[1]) second++;
        if (e.part != 2'b00) begin
          reports.push_back(e);
          report_beat.push_back(b);
        end
      end
    end

    stop_beat = (end_mode == END_DRAIN) ? beats : 1 + $urandom_range(beats - 1);

    // Change the parity settings only while the link is down
    if (par_rx_en != (n != 0) || (n != 0 && par_rx_n != 2'(par_code))) begin
      raw_active = 1'b0;
      step();
    end
    par_rx_en = (n != 0);
    if (n != 0) par_rx_n = 2'(par_code);
    par_segment_blocks = 0;

    defmt_fmt = fmt;
    raw_active = 1'b1;
    next_unit = 0;
    next_report = 0;
    for (int b = 0; b < stop_beat; b++) begin
      if (b > 0 && $urandom_range(99) < idle_pct) begin
        if (fmt == `LK_FMT_68B && n == 0) begin
          phase_gaps[pending_phase(starts, next_unit)]++;
        end
        if (fmt == `LK_FMT_68B && n != 0 && next_unit < unit_count) begin
          par_gap_phases[exps[next_unit].phase]++;
        end
        raw_valid = 1'b0;
        repeat (1 + $urandom_range(2)) step();
      end
      for (int m = 0; m < MODULES; m++) begin
        for (int i = 0; i < BEAT_BYTES; i++) beat[2048*m+8*i+:8] = wire_bytes[m][BEAT_BYTES*b+i];
      end
      beat_cycle.push_back(cycle);
      raw_valid = 1'b1;
      raw_data  = beat;
      if (n != 0) begin
        pe.cycle = cycle + 1;
        pe.n_index = n_index(2'(par_code));
        pe.block = (block_chunk[b] >= 0);
        pe.chunk = 4'(block_chunk[b]);
        pe.group_offset = block_group[b];
        pe.beat = beat;
        par_q.push_back(pe);
      end
      while (next_report < reports.size() && report_beat[next_report] == b) begin
        e = reports[next_report];
        e.cycle = cycle + R2_LATENCY;
        for (int k = 0; k < e.lat_count; k++) begin
          source = e.lat_beat[k];
          e.lat_cycle[k] = beat_cycle[source];
          e.lat_measured[k] = (cycle - beat_cycle[source]) == (b - source);
        end
        defmt_q.push_back(e);
        next_report++;
      end
      while (next_unit < unit_count && wire_offset(
          ends[next_unit], n
      ) < BEAT_BYTES * (b + 1)) begin
        next_unit++;
      end
      step();
    end
    raw_valid = 1'b0;
    raw_data  = random_raw();

    case (end_mode)
      END_DRAIN: begin
        repeat (R2_LATENCY + 1) step();
        raw_active = 1'b0;
        repeat (2) step();
        // A parity case must meet the blocks it was built to cross
        if (n != 0 && blocks > 0 && par_segment_blocks != blocks) begin
          fail($sformatf("parity case saw %0d of %0d blocks", par_segment_blocks, blocks));
        end
      end
      END_DROP: begin
        repeat ($urandom_range(3)) step();
        if (fmt == `LK_FMT_68B && n == 0) begin
          phase_stops[pending_phase(starts, next_unit)]++;
        end
        raw_active = 1'b0;
        prune_defmt();
        repeat (1 + $urandom_range(3)) step();
      end
      default: begin
        // Reset alone, with the link left up and garbage offered during reset
        repeat ($urandom_range(3)) step();
        if (fmt == `LK_FMT_68B && n == 0) begin
          phase_stops[pending_phase(starts, next_unit)]++;
        end
        rst = 1'b1;
        prune_defmt();
        reset_cycles = 1 + $urandom_range(2);
        repeat (reset_cycles) begin
          raw_valid = 1'b1;
          raw_data  = random_raw();
          step();
        end
        rst = 1'b0;
        raw_valid = 1'b0;
      end
    endcase
    if (n != 0 && end_mode == END_DRAIN && blocks == 0) begin
      fail("parity case built with no block");
    end
  endtask

  // Units needed to cross a number of parity blocks
  function automatic int units_for_blocks(fmt_t fmt, int code, int blocks);
    int unit_len;
    unit_len = (fmt == `LK_FMT_68B) ? GROUP_BYTES : BEAT_BYTES;
    return (blocks * 65536 * n_value(2'(code))) / unit_len + 2 + $urandom_range(20);
  endfunction

  task automatic defmt_parity_tests();
    fmt_t fmts [4];
    int   codes[3];
    fmts  = '{`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE, `LK_FMT_68B};
    codes = '{0, 1, 2};
    foreach (codes[c]) begin
      foreach (fmts[i]) begin
        $display("[%0d] parity N=%0d %s: blocks at every phase, idles and bit errors", cycle,
                 n_value(2'(codes[c])), fmt_name(fmts[i]));
        // A 68B block steps one chunk back in the group per block, so
        // seventeen blocks reach every offset. 256B phases repeat sooner.
        defmt_segment(fmts[i], units_for_blocks(fmts[i], codes[c], (fmts[i] == `LK_FMT_68B) ? 17 : 5
                      ), 20, 2, END_DRAIN, -1, codes[c]);
      end
      $display("[%0d] parity N=%0d: link drop and reset, then counts restart", cycle, n_value(
               2'(codes[c])));
      defmt_segment(`LK_FMT_68B, units_for_blocks(`LK_FMT_68B, codes[c], 2), 20, 5, END_DROP, -1,
                    codes[c]);
      defmt_segment(`LK_FMT_LAT, units_for_blocks(`LK_FMT_LAT, codes[c], 2), 20, 5, END_RESET, -1,
                    codes[c]);
      defmt_segment(`LK_FMT_STD, units_for_blocks(`LK_FMT_STD, codes[c], 1), 0, 5, END_DRAIN, -1,
                    codes[c]);
    end
    $display("[%0d] parity code 3 acts as N=4", cycle);
    defmt_segment(`LK_FMT_68B, units_for_blocks(`LK_FMT_68B, 3, 2), 20, 5, END_DRAIN, -1, 3);
    defmt_segment(`LK_FMT_LAT, units_for_blocks(`LK_FMT_LAT, 3, 2), 20, 5, END_DRAIN, -1, 3);
    $display("[%0d] parity off again", cycle);
    defmt_segment(`LK_FMT_68B, 40, 20, 5, END_DRAIN);
  endtask

  task automatic defmt_tests();
    fmt_t fmts[5];
    int boundary_256[] = '{0, 1, 2, 15, 16, 123, 124, 127, 128, 249, 250, 251, 252, 255};
    int boundary_68b[] = '{0, 1, 2, 65, 66, 67};
    fmts = '{`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE, `LK_FMT_RAW, `LK_FMT_68B};
    foreach (fmts[i]) begin
      $display("[%0d] deformatter %s: clean stream, back to back", cycle, fmt_name(fmts[i]));
      defmt_segment(fmts[i], 40, 0, 0, END_DRAIN);
      $display("[%0d] deformatter %s: idles and bit errors", cycle, fmt_name(fmts[i]));
      defmt_segment(fmts[i], 120, 25, 20, END_DRAIN);
      $display("[%0d] deformatter %s: link drops and resets mid-stream", cycle, fmt_name(fmts[i]));
      for (int k = 0; k < 6; k++) begin
        defmt_segment(fmts[i], 10 + $urandom_range(30), 20, 10, END_DROP);
        defmt_segment(fmts[i], 10 + $urandom_range(30), 20, 10, END_RESET);
        // First beat in the first cycle after reset
        defmt_segment(fmts[i], 5 + $urandom_range(10), 0, 10, END_DRAIN);
      end
    end
    $display("[%0d] deformatter: one bit error at every CRC boundary byte", cycle);
    foreach (boundary_256[i]) begin
      defmt_segment(`LK_FMT_STD, 2, 0, 0, END_DRAIN, boundary_256[i]);
      defmt_segment(`LK_FMT_LAT, 2, 0, 0, END_DRAIN, boundary_256[i]);
      defmt_segment(`LK_FMT_LATSPARE, 2, 0, 0, END_DRAIN, boundary_256[i]);
    end
    foreach (boundary_68b[i]) defmt_segment(`LK_FMT_68B, 3, 0, 0, END_DRAIN, boundary_68b[i]);
    if (MODULES > 1) begin
      // Headers of legal types fail only by their CRCs, on the modules hit
      legal_types = 1'b1;
      foreach (fmts[i]) begin
        if (fmts[i] == `LK_FMT_RAW) continue;
        $display("[%0d] deformatter %s: legal types, bit errors on one module or both", cycle,
                 fmt_name(fmts[i]));
        defmt_segment(fmts[i], 80, 20, 40, END_DRAIN);
        defmt_segment(fmts[i], 20, 20, 40, END_DROP);
        defmt_segment(fmts[i], units_for_blocks(fmts[i], 0, 1), 0, 10, END_DRAIN, -1, 0);
        foreach (boundary_256[k]) begin
          if (fmts[i] != `LK_FMT_68B) defmt_segment(fmts[i], 2, 0, 0, END_DRAIN, boundary_256[k]);
        end
        foreach (boundary_68b[k]) begin
          if (fmts[i] == `LK_FMT_68B) defmt_segment(fmts[i], 3, 0, 0, END_DRAIN, boundary_68b[k]);
        end
      end
      legal_types = 1'b0;
    end
    $display("[%0d] deformatter 68B: long runs across every phase", cycle);
    for (int k = 0; k < 6; k++) defmt_segment(`LK_FMT_68B, 180, 30, 8, END_DRAIN);
    for (int k = 0; k < 40; k++) begin
      defmt_segment(`LK_FMT_68B, 5 + $urandom_range(40), 30, 8,
                    (k % 2 != 0) ? END_DROP : END_RESET);
    end
    defmt_segment(`LK_FMT_68B, 20, 30, 8, END_DRAIN);
  endtask

  // ---------------------------------------------------------------------------
  // Gearbox with short beats
  // ---------------------------------------------------------------------------

  task automatic gearbox_run(fmt_t fmt, int beats);
    logic [127:0] chunks[$];
    int total;
    int unit_chunks;
    int n;
    bit lat;
    bit exp_valid;
    logic [1:0] exp_part;
    int first_index;
    int second_index;
    int unit_index;
    int pick;
    int skip_start;
    int skip_length;

    lat = (fmt == `LK_FMT_LAT) || (fmt == `LK_FMT_LATSPARE);
    unit_chunks = (fmt == `LK_FMT_68B) ? 17 : 16;
    total = 0;

    // Set the format a cycle before the first beat
    gb_fmt = fmt;
    gb_valid = 1'b0;
    gb_clear = 1'b1;
    step();
    gb_clear = 1'b0;
    for (int b = 0; b < beats; b++) begin
      gb_clear = ($urandom_range(99) < 2);
      gb_valid = ($urandom_range(99) < 85);
      gb_data = random_beat();

      // Take the data chunks around the block announced for this beat
      skip_start = gb_skip ? int'(gb_skip_chunk) : 16;
      skip_length = gb_skip ? int'(gb_skip_chunks) : 0;
      n = 16 - skip_length;
      #2;

      exp_valid = 1'b0;
      exp_part = 2'b00;
      first_index = -1;
      second_index = -1;
      unit_index = -1;
      if (gb_valid && !gb_clear) begin
        for (int i = 0; i < 16; i++) begin
          if (i < skip_start || i >= skip_start + skip_length)
            chunks.push_back(gb_data[128*i+:128]);
        end
        for (int c = total; c < total + n; c++) begin
          if (lat && (c % 8) == 7) begin
            if (((c / 8) % 2) == 0) first_index = c - 7;
            else second_index = c - 7;
          end
          if (!lat && (c % unit_chunks) == unit_chunks - 1) unit_index = c - unit_chunks + 1;
        end
        total += n;
        if (lat) begin
          exp_part  = {second_index >= 0, first_index >= 0};
          exp_valid = (exp_part != 2'b00);
        end else if (unit_index >= 0) begin
          exp_part  = 2'b11;
          exp_valid = 1'b1;
        end
      end

      if (gb_unit_valid !== exp_valid) begin
        fail($sformatf(
             "gearbox %s unit_valid %b, expected %b (block at %0d, %0d chunks)",
             fmt_name(
                 fmt
             ),
             gb_unit_valid,
             exp_valid,
             skip_start,
             skip_length
             ));
      end else if (exp_valid) begin
        if (gb_unit_part !== exp_part) begin
          fail($sformatf("gearbox part %b, expected %b", gb_unit_part, exp_part));
        end
        gb_units++;
        if (lat) begin
          if (first_index >= 0) begin
            for (int j = 0; j < 8; j++) begin
              if (gb_unit_data[128*j+:128] !== chunks[first_index+j])
                fail("gearbox first half data");
            end
          end
          if (second_index >= 0) begin
            for (int j = 0; j < 8; j++) begin
              if (gb_unit_data[128*(8+j)+:128] !== chunks[second_index+j]) begin
                fail("gearbox second half data");
              end
            end
          end
          if (exp_part == 2'b01) gb_first_alone++;
          if (exp_part == 2'b10) gb_second_alone++;
          if (exp_part == 2'b11 && first_index > second_index) gb_split++;
          if (exp_part == 2'b11 && first_index < second_index) gb_whole++;
        end else begin
          for (int j = 0; j < unit_chunks; j++) begin
            if (gb_unit_data[128*j+:128] !== chunks[unit_index+j]) begin
              fail($sformatf("gearbox %s chunk %0d of unit at %0d", fmt_name(fmt), j, unit_index));
            end
          end
        end
      end

      if (gb_clear) begin
        chunks.delete();
        total = 0;
      end

      // Announce the block of the next beat once this one is taken: none, one
      // placed as parity places it, or any run of chunks
      if (gb_valid) begin
        pick = $urandom_range(3);
        gb_skip = (pick != 0);
        case (pick)
          1: begin
            gb_skip_chunks = 5'(4 << $urandom_range(2));
            gb_skip_chunk =
                4'(int'(gb_skip_chunks) * $urandom_range(16 / int'(gb_skip_chunks) - 1));
          end
          default: begin
            gb_skip_chunk  = 4'($urandom_range(15));
            gb_skip_chunks = 5'(1 + $urandom_range(15 - int'(gb_skip_chunk)));
          end
        endcase
        if (pick >= 2 && $urandom_range(3) == 0) begin
          gb_skip_chunk = 4'(16 - int'(gb_skip_chunks));
        end
      end
      step();
    end
    gb_valid = 1'b0;
    gb_clear = 1'b1;
    step();
  endtask

  // ---------------------------------------------------------------------------
  // Demultiplexer
  // ---------------------------------------------------------------------------

  function automatic bit stack_limited(logic stack);
    case (dm_mux)
      `LK_MUX_STATIC: return 1'b1;
      `LK_MUX_DYNAMIC: return dm_limit[stack];
      default: return 1'b0;
    endcase
  endfunction

  // Drive one R3 cycle; expected ue is given for hand-written streams, else modelled
  task automatic r3_drive(logic valid, int codes[4], logic [3:0] deliver, logic [3:0] lane_stack,
                          int exp_ue);
    demux_exp_t e;
    logic [3:0] positions;
    logic model_ue;
    logic payload;
    logic stack;

    r3_valid = valid;
    r3_data = random_beat();
    r3_lane_deliver = deliver;
    r3_lane_stack = lane_stack;
    for (int i = 0; i < 4; i++) begin
      r3_slot_valid[i] = (codes[i] == S_P0) || (codes[i] == S_P1) || (codes[i] == S_NOP);
      r3_slot_stack[i] = (codes[i] == S_P1);
      case (codes[i])
        S_P0, S_P1: r3_slot_kind[2*i+:2] = `LK_KIND_PAYLOAD;
        S_NOP: r3_slot_kind[2*i+:2] = ($urandom_range(1) != 0) ? `LK_KIND_ACKNOP : `LK_KIND_FILL;
        default: r3_slot_kind[2*i+:2] = 2'($urandom);
      endcase
      if (codes[i] == S_NONE || codes[i] == S_BAD) r3_slot_stack[i] = 1'($urandom);
    end

    // Mark slot positions; a 256B unit without a header code (a lone second
    // half) holds no slot
    r3_slot_present = (dm_fmt == `LK_FMT_68B) ? 4'b1111 : {3'b000, codes[0] != S_NONE};

    // Model the partner rule over the slot positions of this unit
    model_ue = 1'b0;
    positions = valid ? r3_slot_present : 4'b0000;
    for (int i = 0; i < 4; i++) begin
      if (positions[i]) begin
        payload = (codes[i] == S_P0) || (codes[i] == S_P1);
        stack   = (codes[i] == S_P1);
        if (payload && dm_last_payload && dm_last_stack == stack && stack_limited(stack)) begin
          model_ue = 1'b1;
        end
        dm_last_payload = payload;
        dm_last_stack   = stack;
      end
    end
    if (!dm_raw_active || rst) dm_last_payload = 1'b0;
    if (exp_ue >= 0 && model_ue != exp_ue[0]) begin
      fail($sformatf("testbench slot model disagrees with the hand-written stream"));
    end

    e.cycle = cycle + 1;
    e.lanes0 = (valid && !rst) ? (deliver & ~lane_stack & {4{dm_stack_en[0]}}) : 4'b0000;
    e.lanes1 = (valid && !rst) ? (deliver & lane_stack & {4{dm_stack_en[1]}}) : 4'b0000;
    e.data = r3_data;
    e.ue = model_ue && !rst;
    demux_q.push_back(e);
    dm_beats++;
    step();
    r3_valid = 1'b0;
  endtask

  // One hand-written slot beat: codes per lane, deliver what is payload
  task automatic slot_beat(int c0, int c1, int c2, int c3, int exp_ue);
    int codes[4];
    logic [3:0] deliver;
    logic [3:0] lane_stack;
    codes = '{c0, c1, c2, c3};
    deliver = '0;
    lane_stack = '0;
    if (dm_fmt == `LK_FMT_68B) begin
      for (int i = 0; i < 4; i++) begin
        deliver[i] = (codes[i] == S_P0) || (codes[i] == S_P1);
        lane_stack[i] = (codes[i] == S_P1);
      end
    end else begin
      deliver = ((c0 == S_P0) || (c0 == S_P1)) ? 4'b1111 : 4'b0000;
      lane_stack = (c0 == S_P1) ? 4'b1111 : 4'b0000;
    end
    r3_drive(1'b1, codes, deliver, lane_stack, exp_ue);
    dm_directed++;
  endtask

  task automatic idle_beat();
    int codes[4];
    codes = '{S_NONE, S_NONE, S_NONE, S_NONE};
    r3_drive(1'b0, codes, 4'b0000, 4'b0000, 0);
  endtask

  task automatic demux_config(fmt_t fmt, mux_t mux, logic [1:0] limit, logic [1:0] stack_en);
    dm_fmt = fmt;
    dm_mux = mux;
    dm_limit = limit;
    dm_stack_en = stack_en;
    dm_raw_active = 1'b0;
    idle_beat();
    dm_raw_active = 1'b1;
  endtask

  task automatic demux_directed();
    $display("[%0d] demux: static two-stack, 256B flits", cycle);
    demux_config(`LK_FMT_STD, `LK_MUX_STATIC, 2'b00, 2'b11);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_NOP, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 1);
    idle_beat();
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 1);
    slot_beat(S_BAD, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 1);
    dm_raw_active = 1'b0;
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    dm_raw_active = 1'b1;
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_NONE, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 1);

    $display("[%0d] demux: static two-stack, 68B groups", cycle);
    demux_config(`LK_FMT_68B, `LK_MUX_STATIC, 2'b00, 2'b11);
    slot_beat(S_P0, S_P1, S_P0, S_P1, 0);
    slot_beat(S_P0, S_NOP, S_P0, S_P1, 0);
    slot_beat(S_P1, S_NOP, S_NOP, S_NOP, 1);
    slot_beat(S_P0, S_P0, S_NOP, S_NOP, 1);
    slot_beat(S_P1, S_BAD, S_P1, S_P0, 0);
    slot_beat(S_BAD, S_P0, S_NOP, S_P1, 0);
    slot_beat(S_NOP, S_P1, S_P1, S_P1, 1);

    $display("[%0d] demux: dynamic, stack 0 at 50%%", cycle);
    demux_config(`LK_FMT_STD, `LK_MUX_DYNAMIC, 2'b01, 2'b11);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 1);

    $display("[%0d] demux: dynamic, stack 1 at 50%%, 68B", cycle);
    demux_config(`LK_FMT_68B, `LK_MUX_DYNAMIC, 2'b10, 2'b11);
    slot_beat(S_P0, S_P0, S_P0, S_P1, 0);
    slot_beat(S_P0, S_P1, S_NOP, S_P1, 0);
    slot_beat(S_P1, S_P0, S_P0, S_P0, 1);

    $display("[%0d] demux: dynamic at 100%% and single stack", cycle);
    demux_config(`LK_FMT_STD, `LK_MUX_DYNAMIC, 2'b00, 2'b11);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P0, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    demux_config(`LK_FMT_68B, `LK_MUX_SINGLE, 2'b11, 2'b01);
    slot_beat(S_P0, S_P0, S_P0, S_P0, 0);
    slot_beat(S_P0, S_P0, S_NOP, S_P0, 0);

    $display("[%0d] demux: stack enables and lane steering", cycle);
    demux_config(`LK_FMT_68B, `LK_MUX_DYNAMIC, 2'b00, 2'b01);
    slot_beat(S_P0, S_P1, S_P1, S_P0, 0);
    demux_config(`LK_FMT_68B, `LK_MUX_DYNAMIC, 2'b00, 2'b10);
    slot_beat(S_P0, S_P1, S_NOP, S_P0, 0);
    demux_config(`LK_FMT_RAW, `LK_MUX_SINGLE, 2'b00, 2'b10);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
    slot_beat(S_P1, S_NONE, S_NONE, S_NONE, 0);
  endtask

  task automatic demux_random(int beats);
    int codes[4];
    logic [3:0] deliver;
    logic [3:0] lane_stack;
    logic [3:0] halves[4];
    int pick;
    halves = '{4'b0000, 4'b0011, 4'b1100, 4'b1111};
    for (int b = 0; b < beats; b++) begin
      if ((b % 200) == 0) begin
        pick = $urandom_range(3);
        case (pick)
          0: dm_fmt = `LK_FMT_68B;
          1: dm_fmt = `LK_FMT_STD;
          2: dm_fmt = `LK_FMT_LAT;
          default: dm_fmt = `LK_FMT_RAW;
        endcase
        dm_mux = 2'($urandom_range(2));
        dm_limit = 2'($urandom);
        dm_stack_en = ($urandom_range(3) == 0) ? 2'($urandom) : 2'b11;
      end
      dm_raw_active = ($urandom_range(99) < 97);
      rst = ($urandom_range(999) < 3);
      for (int i = 0; i < 4; i++) begin
        pick = $urandom_range(9);
        case (pick)
          0: codes[i] = S_BAD;
          1, 2: codes[i] = S_NOP;
          3, 4, 5: codes[i] = S_P0;
          default: codes[i] = S_P1;
        endcase
      end
      if (dm_fmt == `LK_FMT_68B) begin
        deliver = 4'($urandom);
        lane_stack = 4'($urandom);
      end else begin
        deliver = halves[$urandom_range(3)];
        lane_stack = {{2{1'($urandom)}}, {2{1'($urandom)}}};
      end
      r3_drive(($urandom_range(99) < 80), codes, deliver, lane_stack, -1);
      rst = 1'b0;
    end
    dm_raw_active = 1'b0;
    idle_beat();
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    unit_image_t check;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
    end
    void'($urandom(seed));

    // Check the references against their published check values
    check = '0;
    for (int i = 0; i < 9; i++) check[8*i+:8] = 8'h31 + 8'(i);
    if (tb_crc32(check, 0, 9) != 32'hCBF43926) fail("zlib crc32 check value");
    if (tb_crc16(check, 0, 9) != 32'h29B1) fail("CRC-16 check value");

    rst = 1'b1;
    repeat (3) step();
    rst = 1'b0;

    $display("[%0d] gearbox: beats with a run of chunks skipped", cycle);
    gearbox_run(`LK_FMT_STD, 3000);
    gearbox_run(`LK_FMT_LAT, 3000);
    gearbox_run(`LK_FMT_LATSPARE, 1000);
    gearbox_run(`LK_FMT_68B, 3000);
    gearbox_run(`LK_FMT_RAW, 500);

    defmt_tests();
    defmt_parity_tests();

    demux_directed();
    $display("[%0d] demux: random slot streams", cycle);
    demux_random(6000);

    repeat (6) step();

    // Coverage of what the tests claim
    foreach (phase_units[p]) begin
      if (phase_units[p] == 0) fail($sformatf("no 68B group checked at phase %0d", p));
      if (phase_gaps[p] == 0) fail($sformatf("no idle cycle at 68B phase %0d", p));
    end
    begin
      int stop_phases;
      stop_phases = 0;
      foreach (phase_stops[p]) if (phase_stops[p] != 0) stop_phases++;
      if (stop_phases < 8) fail($sformatf("link drops hit only %0d 68B phases", stop_phases));
    end
    if (gb_first_alone == 0 || gb_second_alone == 0 || gb_split == 0 || gb_whole == 0) begin
      fail("gearbox did not see every latency-optimized half pattern");
    end
    for (int f = 0; f <= 4; f++) begin
      if (units_checked[f] == 0) fail($sformatf("no %s units", fmt_name(3'(f))));
      if (f != 0 && crc_fail_seen[f] == 0) begin
        fail($sformatf("no CRC failure seen in %s", fmt_name(3'(f))));
      end
    end
    if (dm_violations == 0) fail("no slot rule violation reported");
    if (MODULES > 1) begin
      foreach (crc_fail_alone[m]) begin
        if (crc_fail_alone[m] == 0) fail($sformatf("no CRC failure on module %0d alone", m));
      end
      if (crc_fail_all == 0) fail("no CRC failure on every module of a unit");
      foreach (crc_only_alone[m]) begin
        if (crc_only_alone[m] == 0)
          fail($sformatf("no legal-type unit failing on module %0d alone", m));
      end
      if (crc_only_all == 0) fail("no legal-type unit failing on every module");
      $display("CRC failures by module: module 0 alone %0d, module 1 alone %0d, both %0d",
               crc_fail_alone[0], crc_fail_alone[MODULES-1], crc_fail_all);
      $display("  with legal types only: module 0 alone %0d, module 1 alone %0d, both %0d",
               crc_only_alone[0], crc_only_alone[MODULES-1], crc_only_all);
    end

    // Parity coverage: every block phase of every N, every block offset in a
    // 68B group, idles at every 68B phase, and split latency-optimized flits
    for (int k = 0; k < 3; k++) begin
      for (int chunk = 0; chunk < 16; chunk += 4 << k) begin
        if (par_blocks[k][chunk] == 0) begin
          fail($sformatf("no parity block for N=%0d at chunk %0d", 1 << k, chunk));
        end
      end
      foreach (par_group_offsets[k][offset]) begin
        if (par_group_offsets[k][offset] == 0) begin
          fail($sformatf("no parity block for N=%0d at 68B group chunk %0d", 1 << k, offset));
        end
      end
      for (int f = 1; f <= 4; f++) begin
        if (par_units[f][k] == 0)
          fail($sformatf("no %s units with N=%0d", fmt_name(3'(f)), 1 << k));
      end
    end
    foreach (par_gap_phases[p]) begin
      if (par_gap_phases[p] == 0) fail($sformatf("no idle cycle at 68B phase %0d with parity", p));
    end
    if (par_lat_first_alone == 0 || par_lat_second_alone == 0 || par_lat_split == 0) begin
      fail("parity cases did not split latency-optimized halves across beats");
    end
    if (lat_checked[0] == 0 || lat_checked[1] == 0) fail("receive latency not measured");

    $display("units checked at R2: STD %0d, LAT %0d, LATSPARE %0d, 68B %0d, RAW %0d",
             units_checked[`LK_FMT_STD], units_checked[`LK_FMT_LAT],
             units_checked[`LK_FMT_LATSPARE], units_checked[`LK_FMT_68B],
             units_checked[`LK_FMT_RAW]);
    $display("CRC failures flagged: STD %0d, LAT %0d, LATSPARE %0d, 68B %0d (%0d bits flipped)",
             crc_fail_seen[`LK_FMT_STD], crc_fail_seen[`LK_FMT_LAT],
             crc_fail_seen[`LK_FMT_LATSPARE], crc_fail_seen[`LK_FMT_68B], bits_flipped);
    $display("raw beat to R2: %0d cycles for every unit; raw to flit port with R3 and R4: %0d",
             R2_LATENCY, PORT_LATENCY);
    if (PORT_LATENCY > PORT_LIMIT_FIRST_HALF) fail("first-half latency above the limit");
    $display("receive latency from the beat with the last byte: first halves %0d checked, max %0d;",
             lat_checked[0], lat_max[0]);
    $display("  full flits %0d checked, max %0d; %0d left out for an idle inside their unit",
             lat_checked[1], lat_max[1], lat_skipped);
    for (int k = 0; k < 3; k++) begin
      string counts;
      counts = "";
      for (int chunk = 0; chunk < 16; chunk++)
      counts = {counts, $sformatf(" %0d", par_blocks[k][chunk])};
      $display("parity N=%0d blocks per chunk 0..15:%s", 1 << k, counts);
      counts = "";
      foreach (par_group_offsets[k][offset]) begin
        counts = {counts, $sformatf(" %0d", par_group_offsets[k][offset])};
      end
      $display("parity N=%0d blocks per 68B group chunk 0..16:%s", 1 << k, counts);
    end
    $display("parity latency-optimized reports: first alone %0d, second alone %0d, split %0d",
             par_lat_first_alone, par_lat_second_alone, par_lat_split);
    begin
      string counts;
      counts = "";
      foreach (phase_units[p]) counts = {counts, $sformatf(" %0d", phase_units[p])};
      $display("68B groups checked per phase 0..15:%s", counts);
    end
    $display("gearbox reports %0d: whole %0d, first alone %0d, second alone %0d, split %0d",
             gb_units, gb_whole, gb_first_alone, gb_second_alone, gb_split);
    $display("demux beats %0d (%0d hand-written), slot rule reports %0d", dm_beats, dm_directed,
             dm_violations);

    finish_test();
  end

endmodule
