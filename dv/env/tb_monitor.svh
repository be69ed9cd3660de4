// Raw stream reference model, one direction

// Cycles of flit port history kept for the 68B ready rule, and the groups whose first beats are
// remembered. The window of a block reaches back to the group seven before the last one ahead of
// it, so a credit or PHY hold can stretch it over many cycles.
localparam int READY_HISTORY = 4096;
localparam int GROUP_HISTORY = 16;
localparam int READY_LEAD_GROUPS = 7;

// Cycles a stack must be Active before its ready counts as a full lane queue, because the ready
// and the status are registered separately
localparam int QUEUE_SETTLE = 4;

typedef class tb_nak_check;

// A unit completed on the wire, for tests that aim at the unit before another
class tb_unit_end;
  int       edge_last;      // beat of the last byte
  int       edge_first;     // beat of the first byte
  int       first_pos;      // byte of the first beat where the unit starts
  int       last_pos;       // byte of the last beat where it ends
  bit       payload;
  bit       explicit_num;
  bit       is_new;
  bit [7:0] num;
endclass

class tb_monitor;
  string        name;
  int           src_side;
  tb_monitor    rev;
  tb_proto      src_proto[2];
  tb_scoreboard dst_sb[2];

  // Configuration
  tb_link_cfg   cfg;
  bit [1:0]     rx_limit;        // receiver's advertised 50% limits
  bit           sender_retimer;
  int           latency = 24;
  bit           parity_on;
  int           parity_n = 1;
  bit           active;

  // Stream parse
  bit [7:0]     ub[272];
  bit [7:0]     ub1[272];        // module 1, in step with module 0
  int           ub_len;
  int           unit_len;
  int           half_edge;
  int           flit_edge[4];
  int           first_edge[4];     // beat of the first byte of the unit, or of each 68B flit
  bit           first_late_ok[4];  // a block filled the rest of the beat ahead of that first byte
  bit           after_block;
  int           unit_phase;
  longint       unit_left;       // data bytes before the next block at the unit's first byte
  longint       unit_start;      // data bytes before the unit's first byte
  longint       data_count;
  longint       block_data;      // data bytes between two blocks
  int           par_block_len;
  int           par_got;
  bit           par_pending;
  longint       par_offset;
  bit [255:0]   par_acc;
  bit [2047:0]  par_rx;
  bit [255:0]   par_acc1;
  bit [2047:0]  par_rx1;
  longint       offset;

  // Slots
  int           prev_slot;       // -1 NOP or none, else stack

  // Numbering, per raw reset epoch
  bit [7:0]     newest;
  bit [7:0]     ack_view;
  bit [7:0]     last_ack_num;
  bit           have_ack;
  int           sent_edge[int];
  wide_t        store_data[256];
  bit [15:0]    store_kinds[256];  // two bits per slot, slots in link order
  bit [7:0]     store_stacks[256];
  bit           store_sep[256];
  bit           have_prev;
  bit [7:0]     prev_num;
  bit           expect_ack_kind;
  bit           nop_since_payload;
  int           nops_since_payload;
  int           alt_pending;     // slots left for a replay to explain an early explicit number
  bit [7:0]     alt_pending_num;
  bit           in_replay;
  bit           entry_phase;     // replays after Active entry may carry units never sent before
  int           entry_edge;      // cycle of the last Active entry
  bit           entry_bound_valid;
  bit [7:0]     entry_bound;     // 68B: number of the first NOP group after Active entry
  bit           entry_unsure;    // the replay after Active entry passed a NOP that may be a credit fill
  bit           entry_after_retrain;  // the entry follows an earlier Active period of this raw epoch
  bit           active_seen;
  bit           fill_nop;        // the first NOP after the last payload unit began at a nonzero phase

  // Lane queue of each stack as its flit port shows it (256B formats). Tags are in port order.
  int           queue_taken[2];  // tag of the last flit taken by the port
  int           queue_seen[2];   // highest tag of a unit seen on the wire
  int           queue_out[2];    // every flit up to this tag has left the lane queue
  int           queue_out_lag[2];
  int           queue_reset[2];  // last tag taken before the raw interface entered RESET
  int           queue_settle[2];
  bit           queue_req_off[2];
  bit           queue_low[2];
  int           queue_low_out[2];
  int           queue_low_taken[2];
  int           entry_out[2];    // queue_out at Active entry
  int           ack_due[$];
  bit [7:0]     ack_num_q[$];

  // Replay starts and NAKs, for tests that time a NAK against a replay
  bit [7:0]     restart_num[$];    // first unit of each replay start
  int           restart_edge[$];
  longint       restart_at[$];     // data bytes up to the last byte of that unit
  bit           restart_cut[$];    // the replay before it had not reached the newest unit
  longint       restart_left[$];   // data bytes before a block at the trailing NOP group ahead of it, or -1
  bit [7:0]     nak_num[$];        // NAKs about this stream, and the edge at which each reaches the sender
  int           nak_due[$];

  // Replay ends in 68B, and the NOP groups that follow the last replayed unit
  longint       trail_left;        // data bytes before a block at the first NOP group
  longint       trail_at;          // data byte of that NOP group
  int           trail_nops;        // NOP groups after it within 544 data bytes of a block
  bit           trail_nak;
  bit           trail_ack;
  bit           trail_idle;
  bit           trail_held;        // empty cycle behind the last replayed unit within two groups of a block
  longint       replay_end_left[$];
  longint       replay_end_at[$];
  int           trail_repeats;     // replay ends whose NOP group was repeated near a block
  int           trail_repeats_nak;
  int           trail_naks;        // NAKs seen while the NOP groups behind a replay went out
  int           trail_repeats_ack;
  int           trail_repeats_idle;
  int           trail_repeats_held;

  // Counters
  int           beats;
  int           slots;
  int           payload_slots;
  int           new_units;
  int           replayed_units;
  int           nop_slots;
  int           payload_lanes;
  int           new_lanes;
  int           crc_bad;
  int           naks;
  int           nak_units;         // units with a NAK in any header, one per unit
  int           nak_unit_edge = -1;
  tb_nak_check  naks_out;        // NAK check of the side that sends this stream
  tb_unit_end   unit_ends[$];    // the last units completed, newest last
  tb_unit_end   unit_note;       // filled by the unit parsers
  int           max_outstanding;
  int           parity_blocks;
  int           blocks_in_units;   // blocks placed inside a 68B group
  int           near_block_groups; // 68B NOP or replayed groups that contain a block
  int           near_block_idles;  // empty cycles within two groups of a block
  int           idles_off_phase;   // empty raw cycles at a nonzero phase after a block
  int           first_lat_max;     // first byte after the flit port handshake, while measuring
  int           first_lat_over;
  int           split_flits;       // 256B payload flits that start at a nonzero phase
  int           phase_units[16];   // new payload units by start phase, while measuring
  int           rest_phases[16];   // empty raw cycles by the phase of the next unit
  int           idle_partial;
  bit           measure;
  bit           trace;
  int           m_beats;
  int           m_slots;
  int           m_payload_slots;
  int           m_new_slots;
  int           m_lanes;
  int           m_new_lanes;
  int           m_ready_cycles;

  // Sender's flit port ready around parity blocks in 68B
  bit           ready_rule;        // fail when no block could be checked
  bit           port_watch;        // the sender is an adapter, not the scripted partner
  bit [1:0]     port_ready[READY_HISTORY];
  bit [1:0]     port_active[READY_HISTORY];
  bit           raw_valid_prev;
  bit           raw_taken_prev;
  int           valid_since;       // first cycle in which the beat on m_raw_data was valid
  int           group_count;       // 68B groups begun since Active entry
  int           group_first[GROUP_HISTORY];  // A(k): first valid cycle of the beat with the first byte of group k
  int           ready_checked;     // blocks checked with a stack Active through the window
  int           ready_low_cycles;  // cycles with both readies low found in those windows
  int           ready_skip_active; // windows in which no stack was Active throughout
  int           ready_skip_early;  // blocks with fewer than eight groups ahead of them since Active entry
  int           ready_skip_history;

  function new(string name, int src_side);
    this.name = name;
    this.src_side = src_side;
    trace = $test$plusargs("trace_stream");
    cfg = new();
    for (int k = 0; k < 2; k++) begin
      queue_taken[k] = -1;
      queue_seen[k] = -1;
      queue_out[k] = -1;
      queue_out_lag[k] = -1;
    end
    link_reset();
  endfunction

  function void link_reset();
    newest = 8'hFF;
    ack_view = 8'hFF;
    last_ack_num = 8'hFF;
    have_ack = 1'b0;
    sent_edge.delete();
    ack_due.delete();
    ack_num_q.delete();
    have_prev = 1'b0;
    in_replay = 1'b0;
    active_seen = 1'b0;

    // Flits taken before the reset may stay queued, so the queue head is known again only once
    // all of them have left
    for (int k = 0; k < 2; k++) begin
      queue_reset[k] = queue_taken[k];
      queue_low[k] = 1'b0;
    end
  endfunction

  function void enter_active(bit par_on, int par_n);
    active = 1'b1;
    ub_len = 0;
    data_count = 0;
    offset = 0;
    par_pending = 1'b0;
    par_acc = '0;
    par_acc1 = '0;
    after_block = 1'b0;
    group_count = 0;
    parity_on = par_on;
    parity_n = par_n;
    par_block_len = 64 * par_n;
    block_data = 65536 * par_n;
    unit_len = (cfg.fmt == `LK_FMT_68B) ? 272 : 256;
    prev_slot = -1;
    have_prev = 1'b0;
    expect_ack_kind = 1'b0;
    nop_since_payload = 1'b0;
    nops_since_payload = 0;
    alt_pending = 0;
    in_replay = 1'b0;
    entry_phase = 1'b1;
    entry_edge = tb_log::cyc;
    entry_bound_valid = 1'b0;
    entry_unsure = 1'b0;
    trail_held = 1'b0;
    entry_after_retrain = active_seen;
    active_seen = 1'b1;
    for (int k = 0; k < 2; k++) entry_out[k] = queue_out[k];
    if (par_on) tb_log::note(name, $sformatf("parity insertion expected, N=%0d", par_n));
  endfunction

  function void leave_active();
    if (ub_len != 0) tb_log::info(name, $sformatf("%0d bytes of a partial unit dropped at Active exit", ub_len));

    // A payload flit that reached the wire in part was numbered, and so left its lane queue
    if (cfg.fmt inside {`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE} && ub_len >= 7 && ub[0][1:0] == `LK_TYPE_PAYLOAD) begin
      hdr_t hdr;
      int   idx;
      hdr = {ub[1], ub[0]};
      idx = tag_index(ub_vec(0, 7), 2);
      if (idx > queue_out[hdr.stack_id]) queue_out[hdr.stack_id] = idx;
    end
    if (MODULES > 1 && cfg.fmt inside {`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE} && ub_len >= 7 &&
        ub1[0][1:0] == `LK_TYPE_PAYLOAD) begin
      hdr_t hdr;
      int   idx;
      hdr = {ub1[1], ub1[0]};
      idx = tag_index(ub1_vec(0, 7), 2);
      if (idx > queue_out[hdr.stack_id]) queue_out[hdr.stack_id] = idx;
    end
    active = 1'b0;
    ub_len = 0;
  endfunction

  // Ack or NAK sent by our receiver about the reverse stream
  function void ack_in(bit [7:0] num, bit nak, int edge_seen);
    bit [7:0] d;
    d = num - last_ack_num;
    if (nak) begin
      naks++;
      // The ack headers of one unit arrive at one edge, and no edge ends two units
      if (edge_seen != nak_unit_edge) nak_units++;
      nak_unit_edge = edge_seen;
      nak_num.push_back(num);
      nak_due.push_back(edge_seen + ((rev != null) ? rev.latency : latency));
    end
    if (nak && rev != null && rev.trace) tb_log::note(rev.name, $sformatf("NAK %0d in a header", num));
    // Never ack a unit that had not arrived
    if (num != 8'hFF || have_ack) begin
      if (d >= 128) tb_log::error(name, $sformatf("ack %0d moves back from %0d", num, last_ack_num));
      else if (d != 0) begin
        if (!sent_edge.exists(num)) tb_log::error(name, $sformatf("ack %0d for a unit never sent", num));
        else if (sent_edge[num] + latency > edge_seen)
          tb_log::error(name, $sformatf("ack %0d at edge %0d before the unit could arrive", num, edge_seen));
      end
    end
    if (in_replay && nops_since_payload > 0) begin
      if (nak) trail_naks++;
      trail_nak |= nak;
      trail_ack |= (d != 0 && d < 128);
    end
    if (d < 128 || !have_ack) last_ack_num = num;
    have_ack = 1'b1;
    ack_due.push_back(edge_seen + ((rev != null) ? rev.latency : latency));
    ack_num_q.push_back(num);
  endfunction

  function void advance_acks();
    while (ack_due.size() != 0 && ack_due[0] <= tb_log::cyc) begin
      bit [7:0] num;
      void'(ack_due.pop_front());
      num = ack_num_q.pop_front();
      if (8'(num - ack_view) < 128) ack_view = num;
    end
  endfunction

  // Slot rules of the negotiated mode
  function void slot(int stack_or_nop);
    slots++;
    if (alt_pending > 0) begin
      alt_pending--;
      if (alt_pending == 0)
        tb_log::error(name, $sformatf("unit %0d carries an explicit number where an ack is due, and no replay followed",
                                      alt_pending_num));
    end
    if (measure) m_slots++;
    if (stack_or_nop < 0) begin
      nop_slots++;
      prev_slot = -1;
      return;
    end
    payload_slots++;
    if (measure) m_payload_slots++;
    if (!cfg.stack_en[stack_or_nop])
      tb_log::error(name, $sformatf("payload slot for stack %0d, not negotiated", stack_or_nop));
    case (cfg.mux)
      `LK_MUX_STATIC:
        if (prev_slot == stack_or_nop)
          tb_log::error(name, $sformatf("static mode: stack %0d in adjacent slots", stack_or_nop));
      `LK_MUX_DYNAMIC:
        if (prev_slot == stack_or_nop && rx_limit[stack_or_nop])
          tb_log::error(name, $sformatf("stack %0d limited to 50%% got adjacent slots", stack_or_nop));
      default: ;
    endcase
    prev_slot = stack_or_nop;
  endfunction

  // Numbering of one payload unit; returns 1 for a new unit
  function bit number_unit(bit explicit_num, bit [7:0] num_field, wide_t image, bit [15:0] kinds,
                           bit [7:0] stacks, output bit [7:0] n);
    bit is_new;
    bit replay_start;
    if (explicit_num) n = num_field;
    else begin
      if (!have_prev) begin
        tb_log::error(name, "implicit number with no earlier payload in this Active period");
        n = newest + 1;
      end else n = prev_num + 1;
      if (!expect_ack_kind) tb_log::error(name, $sformatf("unit %0d carries an ack where an explicit number is due", n));
    end
    is_new = (n == 8'(newest + 1));
    advance_acks();
    if (trace) tb_log::note(name, $sformatf("unit %0d %s%s nop_before %0d stacks %b tag %0d", n,
                                          explicit_num ? "explicit" : "implicit", is_new ? " new" : " replay",
                                          nop_since_payload, stacks, tag_index(image, (cfg.fmt == `LK_FMT_68B) ? 0 : 2)));
    replay_start = explicit_num && (!have_prev || expect_ack_kind || n != 8'(prev_num + 1));
    // A replay may skip units that were acknowledged while it ran
    if (replay_start && have_prev && in_replay && !is_new && 8'(n - prev_num) < 64 &&
        8'(ack_view - 8'(n - 1)) < 128)
      replay_start = 1'b0;
    if (in_replay && nops_since_payload > 0 && (is_new || replay_start)) note_replay_end(is_new);
    if (replay_start && !is_new) begin
      restart_num.push_back(n);
      restart_edge.push_back(tb_log::cyc);
      restart_at.push_back(data_count);
      restart_cut.push_back(in_replay && have_prev && prev_num != newest);
      restart_left.push_back((cfg.fmt == `LK_FMT_68B && in_replay && nops_since_payload > 0 && prev_num == newest) ?
                             trail_left : -1);
    end
    // A replay start restarts the alternation before the units already in the pipeline have left, so an
    // early explicit number is accepted when a replay follows within a few slots
    if (explicit_num && expect_ack_kind && is_new && !nop_since_payload && alt_pending == 0) begin
      alt_pending = 8;
      alt_pending_num = n;
    end
    if (!is_new) begin
      bit [7:0] back;
      back = newest - n;
      if (back >= 64) begin
        tb_log::error(name, $sformatf("unit number %0d outside the window (newest %0d)", n, newest));
        return 0;
      end
      if (replay_start && !nop_since_payload)
        tb_log::error(name, $sformatf("replay from %0d without a leading NOP slot", n));
      // Check that the replay passes over no unit that is still unacknowledged
      if (!(have_prev && in_replay && n == 8'(prev_num + 1)) && 8'(n - ack_view) > 1 && 8'(n - ack_view) < 128)
        tb_log::error(name, $sformatf("replayed unit %0d sent while unit %0d was never acknowledged", n,
                                      8'(ack_view + 1)));
      if (store_sep[n] && !nop_since_payload)
        tb_log::error(name, $sformatf("replayed unit %0d lost its separator NOP", n));
      if (((store_data[n] ^ image) != 0) || store_kinds[n] != kinds || store_stacks[n] != stacks)
        tb_log::error(name, $sformatf("replayed unit %0d differs from the original", n));
      in_replay = 1'b1;
      entry_unsure = 1'b0;
      alt_pending = 0;
      replayed_units++;
    end else begin
      bit [7:0] outstanding;
      int       member;
      bit       part_of_replay;
      bit       sep_unknown;
      advance_acks();
      if (have_prev && prev_num != newest && ack_view != newest)
        tb_log::error(name, $sformatf("new unit %0d while replay stopped at %0d", n, prev_num));

      // Units lost in flight at a retrain are first sent by the replay after Active entry, also by one
      // that a NAK restarted, and the trailing NOP of that replay comes before the first new unit
      member = entry_phase ? entry_member(n, image, kinds, stacks) : 0;
      sep_unknown = 1'b0;
      if (member >= 0) part_of_replay = member;
      else if (!in_replay) begin
        // A NOP ahead of it may be a replay's leading NOP or one that carried an ack
        part_of_replay = 1'b0;
        sep_unknown = nop_since_payload;
      end else if (!nop_since_payload) part_of_replay = (n == 8'(prev_num + 1));
      else if (prev_num != newest) part_of_replay = 1'b1;
      else if (rev != null && rev.sender_retimer && fill_nop) begin
        // Behind a NOP that may be a credit fill the unit may still belong to the replay
        part_of_replay = 1'b1;
        entry_unsure = 1'b1;
        sep_unknown = 1'b1;
      end else part_of_replay = 1'b0;
      if (member == 1) entry_unsure = 1'b0;
      if (member == 1 && !in_replay && !nop_since_payload)
        tb_log::error(name, $sformatf("replay after Active entry from %0d without a leading NOP slot", n));
      if (in_replay && !part_of_replay && !nop_since_payload && !entry_unsure)
        tb_log::error(name, $sformatf("no NOP slot between replay end and new unit %0d%s", n,
                                      entry_phase ? " after Active entry" : ""));
      if (trace && entry_phase)
        tb_log::note(name, $sformatf("unit %0d after Active entry: %s", n,
                                     (member == 1) ? "numbered before, in the replay" :
                                     (member == 0) ? "new traffic" :
                                     sep_unknown ? "unsure, behind a NOP" :
                                     part_of_replay ? "taken as part of the replay" : "taken as new"));

      // The entry phase ends at the first unit known to be new
      in_replay = part_of_replay;
      if (!part_of_replay) begin
        entry_phase = 1'b0;
        entry_unsure = 1'b0;
      end
      advance_acks();
      outstanding = n - ack_view;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > 64)
        tb_log::error(name, $sformatf("unit %0d sent with %0d units unacknowledged", n, outstanding));
      store_data[n] = image;
      store_kinds[n] = kinds;
      store_stacks[n] = stacks;
      // Set the separator for a unit issued behind NOP slots, the replay's trailing NOP included. A
      // unit first sent inside a replay has none.
      store_sep[n] = have_prev && nop_since_payload && !part_of_replay && !sep_unknown;
      sent_edge[n] = tb_log::cyc;
      newest = n;
      new_units++;
    end
    have_prev = 1'b1;
    prev_num = n;
    expect_ack_kind = explicit_num;
    nop_since_payload = 1'b0;
    nops_since_payload = 0;
    trail_held = 1'b0;
    return is_new;
  endfunction

  // Flit port edge at which the sender took the flit with this tag, or -1
  function int accept_edge(int stack_id, int idx);
    if (dst_sb[stack_id] == null) return -1;
    foreach (dst_sb[stack_id].exp_q[i])
      if (dst_sb[stack_id].exp_q[i].idx == idx) return dst_sb[stack_id].exp_q[i].accept_edge;
    return -1;
  endfunction

  // Place a unit never seen before against the replay after Active entry: 1 numbered before the
  // entry and sent by the replay, 0 new traffic, -1 unknown. In 68B the first NOP group after the
  // entry gives the boundary. Otherwise a unit that holds a flit the port took after the entry is
  // new, because only units taken before it can have been numbered, and a flit known to have left
  // its lane queue before the entry was numbered then.
  function int entry_member(bit [7:0] n, wide_t image, bit [15:0] kinds, bit [7:0] stacks);
    int idx;
    if (entry_bound_valid) return (8'(n - entry_bound) < 128) ? 0 : 1;
    if (cfg.fmt == `LK_FMT_68B) begin
      for (int f = 0; f < LANES; f++)
        if (kinds[f*2+:2] == `LK_KIND_PAYLOAD && accept_edge(stacks[f], image[f*512+8+:32]) > entry_edge) return 0;
      return -1;
    end
    if (MODULES > 1) begin
      int first;
      first = -1;
      for (int m = MODULES - 1; m >= 0; m--)
        if (kinds[m*2+:2] == `LK_KIND_PAYLOAD) first = m;
      for (int m = 0; m < MODULES; m++)
        if (kinds[m*2+:2] == `LK_KIND_PAYLOAD && accept_edge(stacks[m], tag_index(slot_of(image, m), 2)) > entry_edge)
          return 0;
      if (first < 0) return -1;
      idx = tag_index(slot_of(image, first), 2);
      if (entry_after_retrain && idx <= entry_out[stacks[first]]) return 1;
      return -1;
    end
    idx = tag_index(image, 2);
    if (accept_edge(stacks[0], idx) > entry_edge) return 0;
    if (entry_after_retrain && idx <= entry_out[stacks[0]]) return 1;
    return -1;
  endfunction

  // Lane queue of one stack in this cycle, from its flit port. While the stack is Active and its
  // protocol layer requests ACTIVE, a low ready means that the queue cannot take a beat, so it
  // holds the flits after the last one known to have left it. A high ready later in the same
  // Active stretch means that a flit has left the queue since, and the queue keeps its order, so
  // that is the next flit. Only LINKRESET and DISABLED discard queued flits, and they end the
  // stretch. A flit that left the queue before Active entry was numbered before it.
  function void note_queue(int k, bit ready, bit stack_active, bit req_active, bit taken, int idx);
    bit tracked;
    tracked = cfg.valid && !cfg.fail && cfg.retry && cfg.fmt inside {`LK_FMT_STD, `LK_FMT_LAT, `LK_FMT_LATSPARE};
    if (!stack_active || !tracked) begin
      queue_settle[k] = 0;
      queue_req_off[k] = 1'b0;
      queue_low[k] = 1'b0;
    end else begin
      if (!req_active) queue_req_off[k] = 1'b1;
      if (queue_settle[k] < QUEUE_SETTLE) queue_settle[k]++;
      else if (!queue_req_off[k] && !ready) begin
        queue_low[k] = 1'b1;
        queue_low_out[k] = queue_out_lag[k];
        queue_low_taken[k] = queue_taken[k];
      end else if (!queue_req_off[k] && queue_low[k]) begin
        queue_low[k] = 1'b0;
        if (queue_low_out[k] < queue_low_taken[k] && queue_low_out[k] >= queue_reset[k] &&
            queue_low_out[k] + 1 > queue_out[k]) begin
          queue_out[k] = queue_low_out[k] + 1;
          if (trace) tb_log::note(name, $sformatf("stack %0d flit #%0d has left its lane queue", k, queue_out[k]));
        end
      end
    end

    // Use what the wire showed a cycle earlier, to stay behind the queue
    queue_out_lag[k] = (queue_seen[k] > queue_out[k]) ? queue_seen[k] : queue_out[k];
    if (taken) queue_taken[k] = idx;
  endfunction

  // Record the first NOP group after a replayed unit, and count the ones behind it near a block
  function void note_trail_nop();
    if (nops_since_payload == 0) begin
      trail_left = unit_left;
      trail_at = unit_start;
      trail_nops = 0;
      trail_nak = 1'b0;
      trail_ack = 1'b0;
      trail_idle = 1'b0;
    end else if (parity_on && unit_left < 2 * `LK_68B_GROUP_BYTES) trail_nops++;
  endfunction

  // Close the NOP groups behind a replay at the next new unit or replay start
  function void note_replay_end(bit is_new);
    if (cfg.fmt != `LK_FMT_68B) return;
    if (is_new) begin
      replay_end_left.push_back(trail_left);
      replay_end_at.push_back(trail_at);
      if (trace)
        tb_log::note(name, $sformatf("replay ended %0d chunks before a block, %0d NOP groups repeated", trail_left / 16,
                                     trail_nops));
    end
    if (trail_nops == 0) return;
    trail_repeats++;
    if (trail_nak) trail_repeats_nak++;
    if (trail_ack) trail_repeats_ack++;
    if (trail_idle) trail_repeats_idle++;
    if (trail_held) trail_repeats_held++;
  endfunction

  // Transmit latency counts to the beat with the last byte of the flit (of each 68B flit), receive
  // latency from the beat with the last byte of the flit or 68B group
  function void note_wire(int stack_id, beat_t image, int offset, bit is_new, int edge_half, int edge_last,
                          int edge_rx, int part);
    int idx;
    idx = tag_index(image, offset);
    if (cfg.fmt != `LK_FMT_68B && idx > queue_seen[stack_id]) queue_seen[stack_id] = idx;
    if (is_new && measure) begin
      phase_units[unit_phase / 16]++;
      note_first_byte(stack_id, idx, part);
    end
    if (is_new && src_proto[stack_id] != null) src_proto[stack_id].wire_seen(idx, edge_last);
    if (dst_sb[stack_id] != null && dst_sb[stack_id].measure) begin
      dst_sb[stack_id].arrival[idx] = edge_rx + latency;
      if (edge_half >= 0) dst_sb[stack_id].arrival_half[idx] = edge_half + latency;
    end
  endfunction

  // First byte 4 cycles after the handshake, 5 when a block filled the rest of that beat. The rule
  // is about the first byte of a flit port beat, so later flits of the same beat are not checked.
  function void note_first_byte(int stack_id, int idx, int part);
    int lat;
    if (src_proto[stack_id] == null) return;
    foreach (src_proto[stack_id].queue_idx[i]) begin
      if (src_proto[stack_id].queue_idx[i] != idx) continue;
      if (!src_proto[stack_id].queue_first[i]) return;
      lat = first_edge[part] - src_proto[stack_id].queue_lat[i];
      if (lat > first_lat_max) first_lat_max = lat;
      if (lat > (first_late_ok[part] ? 5 : 4)) begin
        first_lat_over++;
        if (first_lat_over <= 3)
          tb_log::note(name, $sformatf("first byte of #%0d left %0d cycles after the handshake", idx, lat));
      end
      return;
    end
  endfunction

  // NAK carried by a unit of this stream
  function void nak_unit(bit [7:0] num);
    if (naks_out != null) naks_out.nak_sent(num);
  endfunction

  function void note_payload(bit explicit_num, bit is_new, bit [7:0] num);
    if (unit_note == null) return;
    unit_note.payload = 1'b1;
    unit_note.explicit_num = explicit_num;
    unit_note.is_new = is_new;
    unit_note.num = num;
  endfunction

  // Header checks common to every format
  function void check_header(hdr_t hdr, string where);
    if (hdr.typ != `LK_TYPE_NOP && hdr.typ != `LK_TYPE_PAYLOAD)
      tb_log::error(name, $sformatf("%s: reserved flit type %0d", where, hdr.typ));
    if (!sender_retimer && hdr.credit != 0)
      tb_log::error(name, $sformatf("%s: credit field %0d from an adapter", where, hdr.credit));
    if (hdr.typ == `LK_TYPE_NOP && hdr.stack_id != 0) tb_log::error(name, $sformatf("%s: NOP with stack 1", where));
    if (hdr.numkind == `LK_NUMKIND_SEQ && hdr.nak) tb_log::error(name, $sformatf("%s: NAK bit on an explicit number", where));
  endfunction

  function beat_t ub_vec(int from, int len);
    beat_t vec;
    vec = '0;
    for (int i = 0; i < len; i++) vec[i*8+:8] = ub[from+i];
    return vec;
  endfunction

  function beat_t ub1_vec(int from, int len);
    beat_t vec;
    vec = '0;
    for (int i = 0; i < len; i++) vec[i*8+:8] = ub1[from+i];
    return vec;
  endfunction

  function beat_t module_vec(int m, int from, int len);
    return (m == 0) ? ub_vec(from, len) : ub1_vec(from, len);
  endfunction

  // One 256-byte flit
  function void unit_256();
    beat_t  flit;
    hdr_t   hdr;
    bit     ok;
    bit [7:0] n;
    bit     is_new;
    beat_t  body;
    flit = ub_vec(0, 256);
    hdr = flit[15:0];
    if (cfg.fmt == `LK_FMT_STD) begin
      ok = (tb_crc32(flit, 0, 252) == crc32_field(flit, 252));
    end else begin
      ok = (tb_crc32(flit, 0, 124) == crc32_field(flit, 124)) &&
           (tb_crc32(flit, 128, 124) == crc32_field(flit, 252));
      if (cfg.fmt == `LK_FMT_LAT && flit[250*8+:16] != 0)
        tb_log::error(name, "reserved bytes 250-251 not zero");
    end
    if (!ok) begin
      crc_bad++;
      tb_log::error(name, $sformatf("CRC wrong on flit with header %h", hdr));
      return;
    end
    check_header(hdr, "flit");
    if (hdr.numkind == `LK_NUMKIND_ACK && rev != null) rev.ack_in(hdr.num, hdr.nak, tb_log::cyc);
    if (hdr.numkind == `LK_NUMKIND_ACK && hdr.nak) nak_unit(hdr.num);
    body = flit & owned_mask(cfg.fmt);
    if (hdr.typ == `LK_TYPE_NOP) begin
      if (hdr.numkind != `LK_NUMKIND_ACK) tb_log::error(name, "NOP without ack");
      if (sender_retimer) body[31:16] = '0;
      if (body != 0) tb_log::error(name, "NOP body not zero");
      if (nops_since_payload == 0) fill_nop = (unit_phase != 0);
      nop_since_payload = 1'b1;
      nops_since_payload++;
      if (trace) tb_log::note(name, $sformatf("NOP ack %0d nak %0d", hdr.num, hdr.nak));
      slot(-1);
      return;
    end
    is_new = number_unit(hdr.numkind == `LK_NUMKIND_SEQ, hdr.num, body, 8'h02, {3'b000, hdr.stack_id}, n);
    note_payload(hdr.numkind == `LK_NUMKIND_SEQ, is_new, n);
    slot(hdr.stack_id);
    if (is_new && measure) m_new_slots++;
    if (unit_phase != 0) split_flits++;
    note_wire(hdr.stack_id, body, 2, is_new, half_edge, tb_log::cyc, tb_log::cyc, 0);
  endfunction

  // One 68B group
  function void unit_68b();
    hdr_t     hdr[4];
    bit [7:0] kinds;
    bit [3:0] stacks;
    bit       ok;
    beat_t    lanes;
    int       npay;
    bit [7:0] n;
    bit       is_new;
    ok = 1'b1;
    kinds = '0;
    stacks = '0;
    lanes = '0;
    npay = 0;
    for (int f = 0; f < 4; f++) begin
      beat_t fl;
      fl = ub_vec(f * 68, 68);
      hdr[f] = fl[15:0];
      if (tb_crc16(fl, 0, 66) != crc16_field(fl, 66)) ok = 1'b0;
      lanes[f*512+:512] = fl[16+:512];
    end
    if (!ok) begin
      crc_bad++;
      tb_log::error(name, "CRC-16 wrong in a 68B group");
      return;
    end
    for (int f = 0; f < 4; f++) begin
      check_header(hdr[f], $sformatf("68B flit %0d", f));
      if (hdr[f].numkind != ((f % 2 == 0) ? `LK_NUMKIND_SEQ : `LK_NUMKIND_ACK))
        tb_log::error(name, $sformatf("68B flit %0d has the wrong number kind", f));
      if (hdr[f].typ == `LK_TYPE_PAYLOAD) begin
        kinds[f*2+:2] = `LK_KIND_PAYLOAD;
        stacks[f] = hdr[f].stack_id;
        npay++;
      end else begin
        bit [511:0] body;
        body = lanes[f*512+:512];
        if (sender_retimer) body[15:0] = '0;
        if (body != 0) tb_log::error(name, $sformatf("68B NOP flit %0d payload not zero", f));
      end
    end
    if (hdr[0].num != hdr[2].num) tb_log::error(name, "68B flits 0 and 2 carry different numbers");
    if (rev != null) begin
      rev.ack_in(hdr[1].num, hdr[1].nak, tb_log::cyc);
      rev.ack_in(hdr[3].num, hdr[3].nak, tb_log::cyc);
    end
    if (hdr[1].nak || hdr[3].nak) nak_unit(hdr[3].nak ? hdr[3].num : hdr[1].num);
    if (parity_on && unit_left < `LK_68B_GROUP_BYTES) near_block_groups++;
    if (npay == 0) begin
      // The first NOP group after Active entry carries the next unused number, so every unit below
      // it was numbered before the entry and belongs to the replay
      if (entry_phase && !entry_bound_valid) begin
        entry_bound_valid = 1'b1;
        entry_bound = hdr[0].num;
      end

      // After Active entry, numbers flushed before reaching the wire are already assigned
      if (hdr[0].num != 8'(newest + 1) && !(entry_phase && 8'(hdr[0].num - newest - 1) < 64))
        tb_log::error(name, $sformatf("NOP group numbered %0d, next unassigned is %0d", hdr[0].num, 8'(newest + 1)));
      for (int f = 0; f < 4; f++) slot(-1);
      if (in_replay) note_trail_nop();
      if (nops_since_payload == 0) fill_nop = (unit_phase != 0);
      nop_since_payload = 1'b1;
      nops_since_payload++;
      return;
    end
    // A group always carries its number, so alternation does not apply
    expect_ack_kind = 1'b0;
    is_new = number_unit(1'b1, hdr[0].num, lanes, kinds, stacks, n);
    note_payload(1'b1, is_new, n);

    // A new payload group never contains a parity block; replays may
    if (is_new && parity_on && unit_left < `LK_68B_GROUP_BYTES)
      tb_log::error(name, $sformatf("new payload group %0d placed %0d data bytes before a parity block (data byte %0d)",
                                    n, unit_left, data_count - `LK_68B_GROUP_BYTES));
    for (int f = 0; f < 4; f++) begin
      if (hdr[f].typ == `LK_TYPE_PAYLOAD) begin
        beat_t img;
        slot(hdr[f].stack_id);
        payload_lanes++;
        if (measure) m_lanes++;
        if (is_new) new_lanes++;
        if (is_new && measure) m_new_lanes++;
        img = '0;
        img[511:0] = lanes[f*512+:512];
        note_wire(hdr[f].stack_id, img, 0, is_new, -1, flit_edge[f], tb_log::cyc, f);
      end else slot(-1);
    end
    if (is_new && measure) m_new_slots += npay;
  endfunction

  // Units of two modules: module 0's slot, then module 1's
  function bit slot_crc_ok(beat_t flit);
    if (cfg.fmt == `LK_FMT_STD) return tb_crc32(flit, 0, 252) == crc32_field(flit, 252);
    return (tb_crc32(flit, 0, 124) == crc32_field(flit, 124)) && (tb_crc32(flit, 128, 124) == crc32_field(flit, 252));
  endfunction

  // Mark a NOP slot, as the one-module stream does for a NOP flit or group
  function void nop_seen();
    if (nops_since_payload == 0) fill_nop = (unit_phase != 0);
    nop_since_payload = 1'b1;
    nops_since_payload++;
  endfunction

  // One unit of two 256-byte flits
  function void unit_pair_256();
    beat_t     flit[2];
    hdr_t      hdr[2];
    beat_t     body[2];
    wide_t     image;
    bit [15:0] kinds;
    bit [7:0]  stacks;
    int        npay;
    bit [7:0]  n;
    bit        is_new;
    image = '0;
    kinds = '0;
    stacks = '0;
    npay = 0;
    for (int m = 0; m < 2; m++) begin
      flit[m] = module_vec(m, 0, 256);
      hdr[m] = flit[m][15:0];
      if (!slot_crc_ok(flit[m])) begin
        crc_bad++;
        tb_log::error(name, $sformatf("CRC wrong on module %0d flit with header %h", m, hdr[m]));
        return;
      end
      if (cfg.fmt == `LK_FMT_LAT && flit[m][250*8+:16] != 0)
        tb_log::error(name, $sformatf("module %0d: reserved bytes 250-251 not zero", m));
      check_header(hdr[m], $sformatf("module %0d flit", m));
      body[m] = flit[m] & owned_mask(cfg.fmt);
      if (hdr[m].typ == `LK_TYPE_PAYLOAD) begin
        kinds[m*2+:2] = `LK_KIND_PAYLOAD;
        stacks[m] = hdr[m].stack_id;
        image[m*SLOT_BITS+:SLOT_BITS] = body[m];
        npay++;
      end else begin
        beat_t nop_body;
        nop_body = body[m];
        if (sender_retimer) nop_body[31:16] = '0;
        if (nop_body != 0) tb_log::error(name, $sformatf("module %0d: NOP body not zero", m));
      end
    end

    // Module 0 carries the number of a numbered unit and module 1 the ack; a NOP unit acks in both
    if (npay != 0 && hdr[0].numkind != `LK_NUMKIND_SEQ)
      tb_log::error(name, "numbered unit without its explicit number on module 0");
    if (hdr[1].numkind != `LK_NUMKIND_ACK) tb_log::error(name, "module 1 flit without an ack");
    if (npay == 0 && hdr[0].numkind != `LK_NUMKIND_ACK) tb_log::error(name, "NOP unit without an ack on module 0");
    if (npay == 0 && {hdr[0].num, hdr[0].nak} != {hdr[1].num, hdr[1].nak})
      tb_log::error(name, $sformatf("NOP unit headers carry acks %0d/%0d and %0d/%0d", hdr[0].num, hdr[0].nak,
                                    hdr[1].num, hdr[1].nak));
    if (rev != null && hdr[1].numkind == `LK_NUMKIND_ACK) rev.ack_in(hdr[1].num, hdr[1].nak, tb_log::cyc);
    if ((hdr[1].numkind == `LK_NUMKIND_ACK && hdr[1].nak) || (npay == 0 && hdr[0].nak)) nak_unit(hdr[1].num);
    if (npay == 0) begin
      if (trace) tb_log::note(name, $sformatf("NOP unit ack %0d nak %0d", hdr[1].num, hdr[1].nak));
      nop_seen();
      slot(-1);
      slot(-1);
      return;
    end
    expect_ack_kind = 1'b0;
    is_new = number_unit(1'b1, hdr[0].num, image, kinds, stacks, n);
    note_payload(1'b1, is_new, n);
    for (int m = 0; m < 2; m++) begin
      if (hdr[m].typ != `LK_TYPE_PAYLOAD) begin
        slot(-1);
        continue;
      end
      slot(hdr[m].stack_id);
      if (is_new && measure) m_new_slots++;
      if (unit_phase != 0) split_flits++;
      note_wire(hdr[m].stack_id, body[m], 2, is_new, half_edge, tb_log::cyc, tb_log::cyc, 0);
    end
    expect_ack_kind = 1'b0;
  endfunction

  // One unit of two 68B groups
  function void unit_pair_68b();
    hdr_t      hdr[8];
    bit [15:0] kinds;
    bit [7:0]  stacks;
    bit        ok;
    wide_t     lanes;
    int        npay;
    bit [7:0]  n;
    bit        is_new;
    ok = 1'b1;
    kinds = '0;
    stacks = '0;
    lanes = '0;
    npay = 0;
    for (int f = 0; f < 8; f++) begin
      beat_t fl;
      fl = module_vec(f / 4, (f % 4) * 68, 68);
      hdr[f] = fl[15:0];
      if (tb_crc16(fl, 0, 66) != crc16_field(fl, 66)) ok = 1'b0;
      lanes[f*512+:512] = fl[16+:512];
    end
    if (!ok) begin
      crc_bad++;
      tb_log::error(name, "CRC-16 wrong in a 68B unit");
      return;
    end
    for (int f = 0; f < 8; f++) begin
      check_header(hdr[f], $sformatf("module %0d 68B flit %0d", f / 4, f % 4));
      if (hdr[f].numkind != ((f % 2 == 0) ? `LK_NUMKIND_SEQ : `LK_NUMKIND_ACK))
        tb_log::error(name, $sformatf("module %0d 68B flit %0d has the wrong number kind", f / 4, f % 4));
      if (hdr[f].typ == `LK_TYPE_PAYLOAD) begin
        kinds[f*2+:2] = `LK_KIND_PAYLOAD;
        stacks[f] = hdr[f].stack_id;
        npay++;
      end else begin
        bit [511:0] body;
        body = lanes[f*512+:512];
        if (sender_retimer) body[15:0] = '0;
        if (body != 0) tb_log::error(name, $sformatf("module %0d 68B NOP flit %0d payload not zero", f / 4, f % 4));
      end
    end
    if (hdr[0].num != hdr[2].num || hdr[4].num != hdr[6].num || hdr[0].num != hdr[4].num)
      tb_log::error(name, $sformatf("68B unit numbers differ: %0d %0d %0d %0d", hdr[0].num, hdr[2].num, hdr[4].num,
                                    hdr[6].num));
    // Every ack header of a unit carries the same ack or NAK
    for (int f = 3; f < 8; f += 2)
      if ({hdr[f].num, hdr[f].nak} != {hdr[1].num, hdr[1].nak})
        tb_log::error(name, $sformatf("68B unit: flit %0d of module %0d acks %0d/%0d, flit 1 of module 0 acks %0d/%0d",
                                      f % 4, f / 4, hdr[f].num, hdr[f].nak, hdr[1].num, hdr[1].nak));
    if (rev != null) rev.ack_in(hdr[7].num, hdr[7].nak, tb_log::cyc);
    if (hdr[1].nak || hdr[3].nak || hdr[5].nak || hdr[7].nak) nak_unit(hdr[7].num);
    if (parity_on && unit_left < `LK_68B_GROUP_BYTES) near_block_groups++;
    if (npay == 0) begin
      if (entry_phase && !entry_bound_valid) begin
        entry_bound_valid = 1'b1;
        entry_bound = hdr[0].num;
      end
      if (hdr[0].num != 8'(newest + 1) && !(entry_phase && 8'(hdr[0].num - newest - 1) < 64))
        tb_log::error(name, $sformatf("NOP unit numbered %0d, next unassigned is %0d", hdr[0].num, 8'(newest + 1)));
      for (int f = 0; f < 8; f++) slot(-1);
      if (in_replay) note_trail_nop();
      nop_seen();
      return;
    end
    expect_ack_kind = 1'b0;
    is_new = number_unit(1'b1, hdr[0].num, lanes, kinds, stacks, n);
    note_payload(1'b1, is_new, n);
    if (is_new && parity_on && unit_left < `LK_68B_GROUP_BYTES)
      tb_log::error(name, $sformatf("new payload unit %0d placed %0d data bytes before a parity block (data byte %0d)",
                                    n, unit_left, data_count - `LK_68B_GROUP_BYTES));
    for (int f = 0; f < 8; f++) begin
      if (hdr[f].typ == `LK_TYPE_PAYLOAD) begin
        beat_t img;
        slot(hdr[f].stack_id);
        payload_lanes++;
        if (measure) m_lanes++;
        if (is_new) new_lanes++;
        if (is_new && measure) m_new_lanes++;
        img = '0;
        img[511:0] = lanes[f*512+:512];
        note_wire(hdr[f].stack_id, img, 0, is_new, -1, flit_edge[f % 4], tb_log::cyc, f % 4);
      end else slot(-1);
    end
    if (is_new && measure) m_new_slots += npay;
  endfunction

  // Check a parity block against the accumulation. A block in the wrong place shows up here first,
  // so the report gives the stream position of the block.
  function void parity_block();
    parity_blocks++;
    for (int k = 0; k < par_block_len; k++) begin
      if (par_rx[k*8+:8] != {7'b0, par_acc[k]}) begin
        tb_log::error(name, $sformatf("parity block %0d at stream byte %0d (phase %0d, after %0d data bytes): byte %0d is %h, expected %0d",
                                      parity_blocks, par_offset, par_offset % 256, data_count, k, par_rx[k*8+:8],
                                      par_acc[k]));
        break;
      end
    end
    for (int k = 0; k < par_block_len && MODULES > 1; k++) begin
      if (par_rx1[k*8+:8] != {7'b0, par_acc1[k]}) begin
        tb_log::error(name, $sformatf("module 1 parity block %0d at stream byte %0d (phase %0d): byte %0d is %h, expected %0d",
                                      parity_blocks, par_offset, par_offset % 256, k, par_rx1[k*8+:8], par_acc1[k]));
        break;
      end
    end
    par_acc1 = '0;
    if (trace) tb_log::note(name, $sformatf("parity block %0d at stream byte %0d", parity_blocks, par_offset));
    par_acc = '0;
  endfunction

  // Phase of the next unit; a waiting tail puts it one unit after the start of the partial one
  function int stream_phase();
    return (ub_len > 0) ? (unit_phase + unit_len) % 256 : int'(offset % 256);
  endfunction

  // Data bytes left before the next parity block. A position where a block is owed counts as zero,
  // because a unit placed there carries the block in front of it.
  function longint left_before_block();
    if (!parity_on) return 64'h7FFF_FFFF;
    if (data_count > 0 && data_count % block_data == 0) return 0;
    return block_data - (data_count % block_data);
  endfunction

  // Byte of the coming beat that holds a chosen target, or -1; the beat is parsed without a state change
  //   0: parity byte arg (any when arg < 0)
  //   1: first half of a payload flit (256B formats)
  //   2: second half of a payload flit whose first half came in an earlier beat
  //   3: byte of a payload 68B group
  //   4: data byte next to a parity block
  //   5: second half of a payload flit
  //   6: first half of a NOP flit
  //   7: first half of a NOP flit that carries an ack (256B formats), or flit 3 of a 68B group
  //      whose four flits are NOPs; module 0's slot stands for the unit
  function int locate(beat_t beat, int what, int arg);
    longint count;
    bit     pending;
    int     got;
    int     len;
    int     ulen;
    bit     carried;
    bit     behind_block;
    bit [7:0] h0;
    bit [7:0] h1;
    bit [7:0] group_hdr[8];
    int     hits[$];
    if (!active || cfg.fmt == `LK_FMT_RAW || !cfg.valid) return -1;
    count = data_count;
    pending = par_pending;
    got = par_got;
    len = ub_len;
    carried = (ub_len >= 128);
    behind_block = after_block;
    ulen = (cfg.fmt == `LK_FMT_68B) ? 272 : 256;
    h0 = ub[0];
    h1 = ub[1];
    for (int f = 0; f < 8; f++) group_hdr[f] = ub[(f / 2) * 68 + f % 2];
    for (int i = 0; i < 256; i++) begin
      bit [7:0] b;
      hdr_t     hdr;
      b = beat[i*8+:8];
      if (pending) begin
        if (what == 0 && (arg < 0 || arg == got)) hits.push_back(i);
        if (what == 4 && got == 0 && i > 0) hits.push_back(i - 1);
        behind_block = 1'b1;
        got++;
        if (got == par_block_len) pending = 1'b0;
        continue;
      end
      if (what == 4 && behind_block) hits.push_back(i);
      behind_block = 1'b0;
      if (parity_on) begin
        count++;
        if (count % block_data == 0) begin
          pending = 1'b1;
          got = 0;
        end
      end
      if (len == 0) h0 = b;
      if (len == 1) h1 = b;
      if (ulen == 272 && len % 68 < 2) group_hdr[(len / 68) * 2 + len % 68] = b;
      hdr = {h1, h0};
      // Flit 0 of a 68B group stands for the group
      if (len >= 2 && hdr.typ == `LK_TYPE_PAYLOAD) begin
        if (what == 1 && ulen == 256 && len < 124) hits.push_back(i);
        if (what == 2 && ulen == 256 && carried && len >= 130 && len < 250) hits.push_back(i);
        if (what == 3 && ulen == 272 && len < 66) hits.push_back(i);
        if (what == 5 && ulen == 256 && len >= 130 && len < 250) hits.push_back(i);
      end
      if (len >= 2 && len < 124 && hdr.typ == `LK_TYPE_NOP && what == 6 && ulen == 256) hits.push_back(i);
      if (what == 7 && ulen == 256 && len >= 2 && len < 124 && hdr.typ == `LK_TYPE_NOP &&
          hdr.numkind == `LK_NUMKIND_ACK)
        hits.push_back(i);
      if (what == 7 && ulen == 272 && len >= 206 && len < 266 && group_hdr[0][1:0] == `LK_TYPE_NOP &&
          group_hdr[2][1:0] == `LK_TYPE_NOP && group_hdr[4][1:0] == `LK_TYPE_NOP &&
          group_hdr[6][1:0] == `LK_TYPE_NOP)
        hits.push_back(i);
      len++;
      if (len == ulen) begin
        len = 0;
        carried = 1'b0;
      end
    end
    if (hits.size() == 0) return -1;
    return hits[$urandom_range(hits.size() - 1)];
  endfunction

  // Raw beat taken at this edge
  function void on_beat(wide_t beat);
    beats++;
    if (measure) m_beats++;
    if (!active) begin
      tb_log::error(name, "beat taken outside Active");
      return;
    end
    if (!cfg.valid || cfg.fail) begin
      tb_log::error(name, "beat sent before the exchange finished");
      return;
    end
    if (cfg.fmt == `LK_FMT_RAW) begin
      for (int m = 0; m < MODULES; m++) begin
        slot(cfg.stack_en[0] ? 0 : 1);
        if (measure) m_new_slots++;
        note_wire(cfg.stack_en[0] ? 0 : 1, slot_of(beat, m), 0, 1'b1, -1, tb_log::cyc, tb_log::cyc, 0);
      end
      new_units++;
      return;
    end
    unit_len = (cfg.fmt == `LK_FMT_68B) ? 272 : 256;
    for (int i = 0; i < 256; i++) begin
      bit [7:0] b;
      bit [7:0] b1;
      b = beat[i*8+:8];
      b1 = (MODULES > 1) ? beat[(SLOT_BITS*(MODULES-1))+i*8+:8] : 8'h00;
      offset++;
      if (par_pending) begin
        if (par_got == 0) begin
          par_offset = offset - 1;
          if (ub_len != 0) blocks_in_units++;
          if (cfg.fmt == `LK_FMT_68B) check_ready_near_block();
        end
        after_block = 1'b1;
        par_rx[par_got*8+:8] = b;
        par_rx1[par_got*8+:8] = b1;
        par_got++;
        if (par_got == par_block_len) begin
          par_pending = 1'b0;
          parity_block();
        end
        continue;
      end
      if (ub_len == 0) begin
        unit_phase = (offset - 1) % 256;
        unit_left = left_before_block();
        unit_start = data_count;
        if (unit_len == 272) begin
          group_first[group_count % GROUP_HISTORY] = valid_since;
          group_count++;
        end
      end
      if (ub_len % ((unit_len == 272) ? 68 : 256) == 0) begin
        first_edge[ub_len / 68] = tb_log::cyc;
        first_late_ok[ub_len / 68] = after_block && (offset - 1) % 256 == 0;
      end
      after_block = 1'b0;
      if (parity_on) begin
        par_acc[data_count % par_block_len] ^= ^b;
        par_acc1[data_count % par_block_len] ^= ^b1;
      end
      data_count++;
      if (parity_on && (data_count % block_data) == 0) begin
        par_pending = 1'b1;
        par_got = 0;
        par_rx = '0;
        par_rx1 = '0;
      end
      ub[ub_len] = b;
      ub1[ub_len] = b1;
      ub_len++;
      if (ub_len == 128) half_edge = tb_log::cyc;
      if (unit_len == 272 && ub_len % 68 == 0) flit_edge[ub_len / 68 - 1] = tb_log::cyc;
      if (ub_len == unit_len) begin
        unit_note = new();
        unit_note.edge_last = tb_log::cyc;
        unit_note.edge_first = first_edge[0];
        unit_note.first_pos = unit_phase;
        unit_note.last_pos = i;
        if (MODULES > 1) begin
          if (unit_len == 272) unit_pair_68b();
          else unit_pair_256();
        end else if (unit_len == 272) unit_68b();
        else unit_256();
        unit_ends.push_back(unit_note);
        if (unit_ends.size() > 8) void'(unit_ends.pop_front());
        ub_len = 0;
      end
    end
  endfunction

  // Flit port state of the sending side in this cycle
  function void note_port(bit [1:0] ready, bit [1:0] stack_active);
    int i;
    i = tb_log::cyc % READY_HISTORY;
    port_ready[i] = ready;
    port_active[i] = stack_active;
  endfunction

  // Raw transmit port in this cycle. A beat is held while valid and not taken, so a new beat
  // becomes valid after a cycle without valid or after a taken beat.
  function void note_raw(bit valid, bit taken);
    if (valid && (!raw_valid_prev || raw_taken_prev)) valid_since = tb_log::cyc;
    raw_valid_prev = valid;
    raw_taken_prev = taken;
  endfunction

  // Called at the first byte of every block in 68B. G is the last group that ends at or before
  // the block. When groups G - 7 to G were sent in this Active period, both readies are low in at
  // least one cycle t with A(G - 7) + 2 <= t <= A(G), whichever group carries the block.
  function void check_ready_near_block();
    int       last;
    int       first_cycle;
    int       last_cycle;
    bit [1:0] all_active;
    int       lows;
    if (!port_watch || !parity_on) return;
    last = (ub_len == 0) ? group_count - 1 : group_count - 2;
    if (last < READY_LEAD_GROUPS) begin
      ready_skip_early++;
      return;
    end
    first_cycle = group_first[(last - READY_LEAD_GROUPS) % GROUP_HISTORY] + 2;
    last_cycle = group_first[last % GROUP_HISTORY];
    if (tb_log::cyc - first_cycle >= READY_HISTORY) begin
      ready_skip_history++;
      tb_log::error(name, $sformatf("parity block %0d: the ready window from cycle %0d is past the %0d cycles kept, so it cannot be checked",
                                    parity_blocks + 1, first_cycle, READY_HISTORY));
      return;
    end

    // Count the cycles with both readies low
    all_active = 2'b11;
    lows = 0;
    for (int c = first_cycle; c <= last_cycle; c++) begin
      all_active &= port_active[c % READY_HISTORY];
      if (port_ready[c % READY_HISTORY] == 2'b00) lows++;
    end
    if (all_active != 0) begin
      ready_checked++;
      ready_low_cycles += lows;
    end else ready_skip_active++;
    if (lows == 0)
      tb_log::error(name, $sformatf("a flit port ready high in every cycle from %0d to %0d, A(G - 7) + 2 to A(G) of parity block %0d with G = group %0d",
                                    first_cycle, last_cycle, parity_blocks + 1, last));
    if (trace) begin
      string text;
      text = "";
      for (int c = first_cycle; c <= last_cycle; c++)
        text = {text, $sformatf(" %0d:%b", c, port_ready[c % READY_HISTORY])};
      tb_log::note(name, $sformatf("readies from A(%0d) + 2 to A(%0d) before parity block %0d:%s", last - READY_LEAD_GROUPS,
                                   last, parity_blocks + 1, text));
    end
  endfunction

  // The wire stands behind the last unit of a replay in 68B, with the NOP group on it ending within
  // two groups of a block. The wire rests only at a beat boundary, so that group is usually partly
  // sent, and its end counts for the distance to the block.
  function bit behind_replay_near_block();
    longint end_at;
    hdr_t   hdr;
    if (cfg.fmt != `LK_FMT_68B || !parity_on || !in_replay || !have_prev || prev_num != newest) return 1'b0;
    if (nops_since_payload == 0 && ub_len == 0) return 1'b0;
    hdr = {ub[1], ub[0]};
    if (ub_len > 0 && hdr.typ != `LK_TYPE_NOP) return 1'b0;
    end_at = (ub_len > 0) ? data_count - ub_len + `LK_68B_GROUP_BYTES : data_count;
    return end_at % block_data == 0 || block_data - end_at % block_data < 2 * `LK_68B_GROUP_BYTES;
  endfunction

  // Raw cycle left empty by the transmitter
  function void on_idle();
    hdr_t hdr;
    if (!active || cfg.fmt == `LK_FMT_RAW) return;
    if (parity_blocks > 0 && stream_phase() != 0) idles_off_phase++;
    rest_phases[stream_phase() / 16]++;
    if (in_replay && nops_since_payload > 0 && ub_len == 0) trail_idle = 1'b1;
    if (behind_replay_near_block()) trail_held = 1'b1;

    // In 68B with parity the stream never rests within two groups of a block. A retimer receiver
    // is exempt because credit pacing may hold the stream there.
    if (cfg.fmt == `LK_FMT_68B && parity_on && ub_len == 0 && left_before_block() < 2 * `LK_68B_GROUP_BYTES) begin
      near_block_idles++;
      if (rev == null || !rev.sender_retimer)
        tb_log::error(name, $sformatf("raw cycle left empty %0d data bytes before a parity block in 68B",
                                      left_before_block()));
    end
    if (ub_len < 2) return;
    hdr = {ub[1], ub[0]};
    if (MODULES > 1 && ub1[0][1:0] == `LK_TYPE_PAYLOAD) hdr = {ub1[1], ub1[0]};
    if (hdr.typ == `LK_TYPE_PAYLOAD) begin
      idle_partial++;
      tb_log::error(name, $sformatf("raw cycle left empty with a payload unit %0d bytes sent", ub_len));
    end
  endfunction
endclass
