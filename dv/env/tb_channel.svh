// Mainband channel, one direction

typedef class tb_monitor;

typedef enum int {
  READY_ALWAYS,
  READY_15_OF_16,
  READY_RANDOM,
  READY_NEVER
} ready_mode_e;

typedef enum int {
  HIT_BEAT,          // beat number since the last Active entry
  HIT_NEXT_PAYLOAD,  // next beat whose byte 0 header says payload (256B formats, phase 0)
  HIT_NEXT_NAK,      // next beat with a header of any module that carries a NAK
  HIT_PAYLOAD_SEQ,   // next payload beat whose header carries explicit number n
  HIT_NEXT_ANY,      // next beat taken
  HIT_NOP_AFTER,     // first NOP beat after value payload beats since Active entry
  HIT_NEXT_ACK,      // next beat whose header carries numkind ACK
  HIT_STREAM         // next beat with a target the stream monitor locates (value picks it, byte_pos its argument)
} hit_kind_e;

class tb_hit;
  hit_kind_e kind;
  int        value;
  int        byte_pos;  // -1 picks a random byte
  int        bit_lo = 0;
  int        bit_hi = 7;
  bit [1:0]  modules = 2'b01;  // module slots that get the error, at the same byte of each
endclass

class tb_beat_rec;
  wide_t data;
  int    due;
  bit    corrupted;
endclass

class tb_channel;
  string             name;
  virtual tb_side_if src;
  virtual tb_side_if dst;
  tb_phy             phy;
  tb_monitor         mon;        // needed by HIT_STREAM only
  int                src_side;
  int                dst_side;

  // Knobs
  int                latency = 24;
  ready_mode_e       ready_mode = READY_ALWAYS;
  int                ready_pct = 80;
  int                err_ppm;
  tb_hit             hits[$];
  wide_t             inject_beat[int];     // beat driven at an edge in place of the line

  // State
  tb_beat_rec        line[$];
  int                beats_since_active;
  int                payload_beats;
  int                taken;
  int                delivered;
  int                corrupted;
  int                corrupted_slots[MODULES];
  int                lost;
  int                ready_cycles;
  int                held_cycles;
  int                pattern;
  bit                ready_now;

  // Beat taken at the coming edge, for the stream monitor
  wide_t             obs_beat;
  int                obs_edge;
  bit                obs_valid;

  function new(string name, int src_side, virtual tb_side_if src, virtual tb_side_if dst, tb_phy phy);
    this.name = name;
    this.src_side = src_side;
    this.dst_side = 1 - src_side;
    this.src = src;
    this.dst = dst;
    this.phy = phy;
  endfunction

  function void add_hit(hit_kind_e kind, int value = 0, int byte_pos = -1, int bit_lo = 0, int bit_hi = 7,
                        bit [1:0] modules = 2'b01);
    tb_hit hit;
    hit = new();
    hit.modules = modules;
    hit.kind = kind;
    hit.value = value;
    hit.byte_pos = byte_pos;
    hit.bit_lo = bit_lo;
    hit.bit_hi = bit_hi;
    hits.push_back(hit);
  endfunction

  function void flush();
    if (line.size() != 0) tb_log::info(name, $sformatf("%0d beats in flight lost", line.size()));
    lost += line.size();
    line.delete();
  endfunction

  // Drive ready and the delivered beat for the coming edge
  task automatic drive();
    if (phy.ev_leave_active || phy.ev_enter_reset) flush();
    if (phy.ev_enter_active) begin
      beats_since_active = 0;
      payload_beats = 0;
    end
    pattern++;
    if (!phy.is_active() || phy.lagging(src_side)) ready_now = 1'b0;
    else begin
      case (ready_mode)
        READY_ALWAYS:   ready_now = 1'b1;
        READY_15_OF_16: ready_now = (pattern % 16) != 15;
        READY_RANDOM:   ready_now = ($urandom_range(99) < ready_pct);
        default:        ready_now = 1'b0;
      endcase
    end
    if (ready_now) ready_cycles++;
    src.m_raw_ready = ready_now;
    if (inject_beat.exists(tb_log::cyc)) begin
      dst.s_raw_valid = 1'b1;
      dst.s_raw_data = inject_beat[tb_log::cyc];
      inject_beat.delete(tb_log::cyc);
    end else if (line.size() != 0 && line[0].due <= tb_log::cyc && phy.lagging(dst_side)) begin
      // Hold the beats for a side that does not show ACTIVE yet, and release them in order from
      // its first ACTIVE cycle
      dst.s_raw_valid = 1'b0;
      dst.s_raw_data = '0;
      held_cycles++;
    end else if (line.size() != 0 && line[0].due <= tb_log::cyc) begin
      tb_beat_rec rec;
      rec = line.pop_front();
      dst.s_raw_valid = 1'b1;
      dst.s_raw_data = rec.data;
      delivered++;
    end else begin
      dst.s_raw_valid = 1'b0;
      dst.s_raw_data = '0;
    end
  endtask

  function bit hit_matches(tb_hit hit, wide_t beat);
    hdr_t hdr;
    hdr = beat[15:0];
    case (hit.kind)
      HIT_BEAT:         return beats_since_active == hit.value;
      HIT_NEXT_PAYLOAD: return hdr.typ == `LK_TYPE_PAYLOAD;
      HIT_NEXT_NAK: begin
        for (int m = 0; m < MODULES; m++) begin
          hdr = beat[m*SLOT_BITS+:16];
          if (hdr.numkind == `LK_NUMKIND_ACK && hdr.nak) return 1'b1;
        end
        return 1'b0;
      end
      HIT_PAYLOAD_SEQ:  return hdr.typ == `LK_TYPE_PAYLOAD && hdr.numkind == `LK_NUMKIND_SEQ &&
                               hdr.num == hit.value[7:0];
      HIT_NOP_AFTER:    return hdr.typ == `LK_TYPE_NOP && payload_beats >= hit.value;
      HIT_NEXT_ACK:     return hdr.numkind == `LK_NUMKIND_ACK;
      default:          return 1'b1;
    endcase
  endfunction

  // Take the beat of the coming edge
  task automatic sample();
    tb_beat_rec rec;
    obs_valid = 1'b0;
    if (!(src.m_raw_valid === 1'b1 && ready_now)) return;
    rec = new();
    rec.data = src.m_raw_data;
    rec.due = tb_log::cyc + latency;
    obs_beat = rec.data;
    obs_edge = tb_log::cyc;
    if (rec.data[1:0] == `LK_TYPE_PAYLOAD) payload_beats++;
    obs_valid = 1'b1;
    taken++;

    // Chosen hits first, then the random rate
    for (int i = 0; i < hits.size(); i++) begin
      int pos;
      pos = -1;
      if (hits[i].kind == HIT_STREAM) begin
        if (mon != null) pos = mon.locate(rec.data, hits[i].value, hits[i].byte_pos);
      end else if (hit_matches(hits[i], rec.data))
        pos = (hits[i].byte_pos < 0) ? $urandom_range(255) : hits[i].byte_pos;
      if (pos >= 0) begin
        int bit_index;
        for (int m = 0; m < MODULES; m++) begin
          if (!hits[i].modules[m]) continue;
          bit_index = m * SLOT_BITS + pos * 8 + $urandom_range(hits[i].bit_hi, hits[i].bit_lo);
          rec.data[bit_index] ^= 1'b1;
          rec.corrupted = 1'b1;
          corrupted_slots[m]++;
          tb_log::info(name, $sformatf("corrupt beat %0d module %0d byte %0d bit %0d (%s %0d)", beats_since_active, m,
                                       pos, bit_index % 8, hits[i].kind.name(), hits[i].value));
        end
        hits.delete(i);
        break;
      end
    end
    if (!rec.corrupted && err_ppm > 0 && $urandom_range(999999) < err_ppm) begin
      int bit_index;
      bit_index = $urandom_range(DATA_W - 1);
      rec.data[bit_index] ^= 1'b1;
      rec.corrupted = 1'b1;
      corrupted_slots[bit_index / SLOT_BITS]++;
    end
    if (rec.corrupted) corrupted++;
    beats_since_active++;
    line.push_back(rec);
  endtask
endclass
