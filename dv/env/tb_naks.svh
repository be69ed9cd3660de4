// NAKs per error episode

class tb_episode;
  int       start_edge;
  int       end_edge = -1;
  bit [7:0] ack_point;
  int       naks;
  int       nak_edge = -1;
  bit [7:0] nak_num;
endclass

// One decision of the receiver: a whole unit, or the first or the second halves of a unit in the
// latency-optimized formats
typedef enum int {
  RX_UNIT,
  RX_FIRST,
  RX_SECOND
} rx_part_e;

class tb_rx_event;
  rx_part_e part;
  int       edge_done;
  bit       crc_ok = 1'b1;
  bit       payload;
  bit       explicit_num;
  bit [7:0] num;
  bit [1:0] stacks;
endclass

// Receive retry of one adapter, rebuilt from the beats at its raw receive port, and the NAK units
// that the adapter sends. Every NAK unit is given to the oldest episode that has none, and a NAK
// with no such episode fails the run.
class tb_nak_check;
  string             name;
  int                side;
  virtual tb_side_if vif;
  tb_monitor         src;          // monitor of the stream into this side
  bit                enabled;

  // Stream into the receiver
  bit                was_active;
  bit                was_reset;
  longint            data_count;
  int                par_left;
  bit [7:0]          ub[MODULES][272];
  int                ub_len;
  tb_rx_event        pending[$];

  // Receiver state
  bit [7:0]          expected;
  bit                episode;
  bit                marker_valid;
  bit [7:0]          marker;
  bit                have_prev;
  bit [7:0]          prev_num;
  bit                half_kept;    // the first halves of the open unit were released or marked

  // Episodes and NAK units
  tb_episode         episodes[$];
  int                next_episode; // oldest episode that can still take a NAK
  int                nak_edges[$];
  bit [7:0]          nak_nums[$];
  int                extra_naks;
  int                reset_edge;
  int                exit_edges[$];

  function new(string name, int side, virtual tb_side_if vif);
    this.name = name;
    this.side = side;
    this.vif = vif;
  endfunction

  function void clear_receiver();
    expected = 8'h00;
    episode = 1'b0;
    marker_valid = 1'b0;
    have_prev = 1'b0;
    half_kept = 1'b0;
    pending.delete();
    ub_len = 0;
    next_episode = episodes.size();
  endfunction

  // Reset of the adapter clears NAK_CNT too
  function void clear_all();
    episodes.delete();
    nak_edges.delete();
    nak_nums.delete();
    exit_edges.delete();
    extra_naks = 0;
    reset_edge = tb_log::cyc;
    clear_receiver();
  endfunction

  // One cycle: units whose beats are two cycles old are decided, then the beat of this edge is cut
  // into units. Units completed in the last two Active cycles are dropped at the exit, as the
  // adapter drops them.
  function void step();
    bit active;
    if (vif.rst === 1'b1) begin
      if (!was_reset) clear_all();
      was_reset = 1'b1;
      was_active = 1'b0;
      return;
    end
    was_reset = 1'b0;
    if (vif.raw_state_sts == `LK_ST_RESET) clear_receiver();
    active = (vif.raw_state_sts == `LK_ST_ACTIVE);
    if (!active) begin
      if (was_active) begin
        pending.delete();
        ub_len = 0;
        half_kept = 1'b0;
        exit_edges.push_back(tb_log::cyc);
      end
      was_active = 1'b0;
      return;
    end
    if (!was_active) begin
      data_count = 0;
      par_left = 0;
      ub_len = 0;
      have_prev = 1'b0;
      half_kept = 1'b0;
    end
    was_active = 1'b1;
    while (pending.size() != 0 && pending[0].edge_done <= tb_log::cyc - 2) apply(pending.pop_front());
    if (vif.s_raw_valid === 1'b1) take_beat(vif.s_raw_data);
  endfunction

  function void take_beat(wide_t beat);
    tb_link_cfg cfg;
    int         unit_len;
    bit         halves;
    cfg = src.cfg;
    if (!cfg.valid || cfg.fail || !cfg.retry || cfg.fmt == `LK_FMT_RAW) return;
    unit_len = (cfg.fmt == `LK_FMT_68B) ? 272 : 256;
    halves = cfg.fmt inside {`LK_FMT_LAT, `LK_FMT_LATSPARE};
    for (int i = 0; i < 256; i++) begin
      if (par_left > 0) begin
        par_left--;
        continue;
      end
      for (int m = 0; m < MODULES; m++) ub[m][ub_len] = beat[m*SLOT_BITS+i*8+:8];
      ub_len++;
      if (src.parity_on) begin
        data_count++;
        if (data_count % (65536 * src.parity_n) == 0) par_left = 64 * src.parity_n;
      end
      if (halves && ub_len == 128) pending.push_back(decode(RX_FIRST, cfg.fmt));
      if (ub_len == unit_len) begin
        pending.push_back(decode(halves ? RX_SECOND : RX_UNIT, cfg.fmt));
        ub_len = 0;
      end
    end
  endfunction

  // CRCs, types and number of the unit in ub, every module at once
  function tb_rx_event decode(rx_part_e part, bit [2:0] fmt);
    tb_rx_event ev;
    ev = new();
    ev.part = part;
    ev.edge_done = tb_log::cyc;
    for (int m = 0; m < MODULES; m++) begin
      beat_t flit;
      hdr_t  hdr;
      flit = '0;
      if (fmt == `LK_FMT_68B) begin
        for (int f = 0; f < 4; f++) begin
          for (int i = 0; i < 68; i++) flit[i*8+:8] = ub[m][f*68+i];
          hdr = flit[15:0];
          if (tb_crc16(flit, 0, 66) != crc16_field(flit, 66)) ev.crc_ok = 1'b0;
          if (!(hdr.typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD})) ev.crc_ok = 1'b0;
          if (hdr.typ == `LK_TYPE_PAYLOAD) begin
            ev.payload = 1'b1;
            ev.stacks[hdr.stack_id] = 1'b1;
          end
          if (m == 0 && f == 0) ev.num = hdr.num;
        end
        ev.explicit_num = 1'b1;
        continue;
      end
      for (int i = 0; i < 256; i++) flit[i*8+:8] = ub[m][i];
      hdr = flit[15:0];
      case (part)
        RX_UNIT:  if (tb_crc32(flit, 0, 252) != crc32_field(flit, 252)) ev.crc_ok = 1'b0;
        RX_FIRST: if (tb_crc32(flit, 0, 124) != crc32_field(flit, 124)) ev.crc_ok = 1'b0;
        default:  if (tb_crc32(flit, 128, 124) != crc32_field(flit, 252)) ev.crc_ok = 1'b0;
      endcase
      if (part == RX_SECOND) continue;
      if (!(hdr.typ inside {`LK_TYPE_NOP, `LK_TYPE_PAYLOAD})) ev.crc_ok = 1'b0;
      if (hdr.typ == `LK_TYPE_PAYLOAD) begin
        ev.payload = 1'b1;
        ev.stacks[hdr.stack_id] = 1'b1;
      end
      if (m == 0) begin
        ev.num = hdr.num;
        ev.explicit_num = (hdr.numkind == `LK_NUMKIND_SEQ);
      end
    end

    // A numbered two-module unit without its number on module 0 counts as a CRC failure
    if (MODULES > 1 && fmt != `LK_FMT_68B && part != RX_SECOND && ev.payload && !ev.explicit_num) ev.crc_ok = 1'b0;
    return ev;
  endfunction

  // A payload flit for a stack whose receiver is closed is refused, unless the stack is down
  function bit refused(bit [1:0] stacks);
    for (int k = 0; k < 2; k++)
      if (stacks[k] && vif.flit_rx_active_ack[k] !== 1'b1 &&
          !(vif.flit_state_sts[k] inside {`LK_ST_LINKRESET, `LK_ST_DISABLED}))
        return 1'b1;
    return 1'b0;
  endfunction

  function void apply(tb_rx_event ev);
    bit [7:0] n;
    bit [7:0] d;

    // Second halves deliver what their first halves kept, or open an episode
    if (ev.part == RX_SECOND) begin
      if (!ev.crc_ok) begin
        if (!episode) start_episode(ev.edge_done);
      end else if (half_kept) begin
        expected++;
        marker_valid = 1'b0;
      end
      half_kept = 1'b0;
      return;
    end
    half_kept = 1'b0;
    if (!ev.crc_ok) begin
      if (!episode) start_episode(ev.edge_done);
      return;
    end
    if (!ev.payload) return;

    // Implicit numbers follow the last good payload flit and are discarded inside an episode
    if (ev.explicit_num) n = ev.num;
    else if (episode || !have_prev) return;
    else n = prev_num + 1;
    d = n - expected;
    if (d == 0) begin
      if (refused(ev.stacks)) return;
      if (episode) end_episode(ev.edge_done);
      prev_num = n;
      have_prev = 1'b1;
      if (ev.part == RX_UNIT) expected++;
      else if (!marker_valid || marker == n) begin
        half_kept = 1'b1;
        marker_valid = 1'b1;
        marker = n;
      end
      return;
    end
    if (d >= 128) begin
      prev_num = n;
      have_prev = 1'b1;
      return;
    end
    if (!episode) start_episode(ev.edge_done);
  endfunction

  function void start_episode(int edge_seen);
    tb_episode ep;
    ep = new();
    ep.start_edge = edge_seen;
    ep.ack_point = expected - 1;
    episodes.push_back(ep);
    episode = 1'b1;
    if (enabled) tb_log::info(name, $sformatf("error episode %0d opens at edge %0d, ack point %0d", episodes.size(),
                                            edge_seen, ep.ack_point));
  endfunction

  function void end_episode(int edge_seen);
    episode = 1'b0;
    if (episodes.size() != 0) episodes[$].end_edge = edge_seen;
  endfunction

  // A unit with a NAK left this side
  function void nak_sent(bit [7:0] num);
    tb_episode ep;
    nak_edges.push_back(tb_log::cyc);
    nak_nums.push_back(num);
    if (!enabled) return;
    if (next_episode < episodes.size()) begin
      ep = episodes[next_episode];
      next_episode++;
      ep.naks = 1;
      ep.nak_edge = tb_log::cyc;
      ep.nak_num = num;
      tb_log::info(name, $sformatf("NAK %0d at edge %0d for the episode that opened at edge %0d", num, tb_log::cyc,
                                   ep.start_edge));
      return;
    end
    extra_naks++;
    if (episodes.size() == 0) begin
      tb_log::error(name, $sformatf("%s sent NAK %0d at edge %0d, and its receiver has had no error episode",
                                    side_name(side), num, tb_log::cyc));
      return;
    end
    ep = episodes[$];
    ep.naks++;
    tb_log::error(name, $sformatf("%s sent NAK %0d at edge %0d, NAK %0d of the episode that opened at edge %0d with ack point %0d (its first NAK %0d left at edge %0d)",
                                  side_name(side), num, tb_log::cyc, ep.naks, ep.start_edge, ep.ack_point, ep.nak_num,
                                  ep.nak_edge));
  endfunction

  function int naks_since(int from_edge);
    int n;
    n = 0;
    foreach (nak_edges[i]) if (nak_edges[i] > from_edge) n++;
    return n;
  endfunction

  // NAK_CNT against the NAK units on the wire. A unit counts as sent once it is in the raw transmit
  // buffer, and an Active exit discards that buffer, so after an exit the count may exceed the
  // wire by one NAK per exit.
  function void compare_count(bit [31:0] value, int from_edge);
    int on_wire;
    int exits;
    on_wire = naks_since(from_edge);
    exits = 0;
    foreach (exit_edges[i]) if (exit_edges[i] > from_edge) exits++;
    tb_log::note(name, $sformatf("%s NAK_CNT %0d, %0d NAK units on the wire since edge %0d, %0d Active exits", side_name(side),
                                 value, on_wire, from_edge, exits));
    if (exits == 0 && value != on_wire)
      tb_log::error(name, $sformatf("%s NAK_CNT reads %0d, %0d NAK units were sent", side_name(side), value, on_wire));
    if (exits != 0 && (value < on_wire || value > on_wire + exits))
      tb_log::error(name, $sformatf("%s NAK_CNT reads %0d, %0d NAK units were sent with %0d Active exits", side_name(side),
                                    value, on_wire, exits));
  endfunction

  function void report();
    int without;
    if (!enabled) return;
    without = 0;
    foreach (episodes[i]) if (episodes[i].naks == 0) without++;
    tb_log::note("summary", $sformatf("%s: %0d error episodes, %0d NAK units, %0d episodes without a NAK, %0d NAKs past one per episode",
                                      name, episodes.size(), nak_edges.size(), without, extra_naks));
  endfunction
endclass
