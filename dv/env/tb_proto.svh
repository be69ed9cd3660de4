// Protocol layer model and per-stack scoreboard

// Byte masks of protocol-owned bytes per format
function automatic beat_t owned_mask(bit [2:0] fmt);
  beat_t mask;
  mask = '0;
  case (fmt)
    `LK_FMT_RAW: mask = '1;
    `LK_FMT_STD: for (int i = 2; i < 252; i++) mask[i*8+:8] = 8'hFF;
    `LK_FMT_LAT: begin
      for (int i = 2; i < 124; i++) mask[i*8+:8] = 8'hFF;
      for (int i = 128; i < 250; i++) mask[i*8+:8] = 8'hFF;
    end
    `LK_FMT_LATSPARE: begin
      for (int i = 2; i < 124; i++) mask[i*8+:8] = 8'hFF;
      for (int i = 128; i < 252; i++) mask[i*8+:8] = 8'hFF;
    end
    default: mask = '1;
  endcase
  return mask;
endfunction

function automatic beat_t half_mask(int half);
  beat_t mask;
  mask = '0;
  if (half == 0) mask[1023:0] = '1;
  else mask[2047:1024] = '1;
  return mask;
endfunction

// Tag position: byte offset of the 6-byte tag inside a flit or lane
function automatic int tag_offset(bit [2:0] fmt);
  return (fmt == `LK_FMT_RAW || fmt == `LK_FMT_68B) ? 0 : 2;
endfunction

function automatic int tag_index(beat_t image, int offset);
  return image[(offset+1)*8+:32];
endfunction

class tb_item;
  int    idx;
  beat_t data;
  int    accept_edge;
endclass

class tb_scoreboard;
  string  name;
  bit [2:0] fmt;
  tb_item exp_q[$];
  int     offered;
  int     delivered;
  int     lost_allowed;
  bit     lenient;
  int     loss_edge_limit;  // items accepted at or after this edge must not be lost
  int     half_open;       // first half delivered, second pending
  tb_item open_item[MODULES];  // open flit of each module slot, with more than one module
  int     first_halves;    // first halves delivered ahead of their second half
  int     arrival[int];    // tag -> edge of the raw beat with the last byte at the receiver
  int     arrival_half[int];
  int     rx_lat_max;
  int     rx_lat_half_max;
  int     rx_lat_n;
  int     rx_lat_sum;
  bit     measure;

  function new(string name);
    this.name = name;
    loss_edge_limit = 32'h7fffffff;
  endfunction

  function void offer(tb_item item);
    exp_q.push_back(item);
    offered++;
  endfunction

  function string tag_of(beat_t image);
    return $sformatf("#%0d", tag_index(image, tag_offset(fmt)));
  endfunction

  // Find the expected item that matches, allowing loss only when lenient
  function tb_item match(beat_t image, beat_t mask, string what);
    tb_item head;
    if (exp_q.size() == 0) begin
      tb_log::error(name, $sformatf("%s %s delivered with nothing outstanding", what, tag_of(image)));
      return null;
    end
    head = exp_q[0];
    if (((head.data ^ image) & mask) == 0) return head;
    if (lenient) begin
      for (int i = 1; i < exp_q.size(); i++) begin
        if (((exp_q[i].data ^ image) & mask) == 0) begin
          tb_log::info(name, $sformatf("%0d items lost across reset before #%0d", i, exp_q[i].idx));
          if (exp_q[i-1].accept_edge >= loss_edge_limit)
            tb_log::error(name, $sformatf("item #%0d accepted at edge %0d after the link recovered was lost",
                                          exp_q[i-1].idx, exp_q[i-1].accept_edge));
          lost_allowed += i;
          for (int k = 0; k < i; k++) void'(exp_q.pop_front());
          half_open = 0;
          return exp_q[0];
        end
      end
    end
    // Report a gap once and continue from the delivered item
    for (int i = 1; i < exp_q.size(); i++) begin
      if (((exp_q[i].data ^ image) & mask) == 0) begin
        tb_log::error(name, $sformatf("%0d items lost: #%0d to #%0d never delivered, %s %s came next", i, head.idx,
                                      exp_q[i-1].idx, what, tag_of(image)));
        for (int k = 0; k < i; k++) void'(exp_q.pop_front());
        half_open = 0;
        return exp_q[0];
      end
    end
    tb_log::error(name, $sformatf("%s %s delivered, expected #%0d (%0d outstanding)", what,
                                  tag_of(image), head.idx, exp_q.size()));
    return null;
  endfunction

  function void note_latency(tb_item item, bit first_half);
    int lat;
    if (!measure) return;
    if (first_half) begin
      if (!arrival_half.exists(item.idx)) return;
      lat = tb_log::cyc - arrival_half[item.idx];
      if (lat > rx_lat_half_max) rx_lat_half_max = lat;
      arrival_half.delete(item.idx);
      return;
    end
    if (!arrival.exists(item.idx)) return;
    lat = tb_log::cyc - arrival[item.idx];
    if (lat > rx_lat_max) rx_lat_max = lat;
    rx_lat_n++;
    rx_lat_sum += lat;
    arrival.delete(item.idx);
  endfunction

  // One flit port beat of this stack, module slot by module slot
  function void deliver(wide_t data, lanes_t lanes);
    if (MODULES > 1 && lanes == 0) tb_log::error(name, "beat delivered with no lane valid");
    if (fmt == `LK_FMT_68B) begin
      deliver_lanes(data, lanes);
      return;
    end
    if (MODULES > 1 && (fmt == `LK_FMT_LAT || fmt == `LK_FMT_LATSPARE)) begin
      for (int m = 0; m < MODULES; m++) deliver_halves(slot_of(data, m), lanes[m*SLOT_LANES+:SLOT_LANES], m);
      return;
    end
    for (int m = 0; m < MODULES; m++) begin
      bit [3:0] slot_lanes;
      slot_lanes = lanes[m*SLOT_LANES+:SLOT_LANES];
      if (MODULES > 1 && slot_lanes == 4'b0000) continue;
      deliver_slot(slot_of(data, m), slot_lanes);
    end
  endfunction

  // 68B lanes in lane order; lane 4m+f is flit f of module m's group
  function void deliver_lanes(wide_t data, lanes_t lanes);
    tb_item item;
    for (int l = 0; l < LANES; l++) begin
      if (lanes[l]) begin
        beat_t lane_img;
        lane_img = '0;
        lane_img[511:0] = data[l*512+:512];
        item = match(lane_img, {1536'b0, {512{1'b1}}}, $sformatf("lane %0d", l));
        if (item != null) begin
          note_latency(item, 0);
          void'(exp_q.pop_front());
          delivered++;
        end
      end
    end
  endfunction

  // Latency-optimized halves of one module slot when there are several. Each slot keeps its own
  // open flit, and a first half takes the oldest item that no slot holds open.
  function void deliver_halves(beat_t data, bit [3:0] lanes, int m);
    beat_t mask;
    int    n_open;
    mask = owned_mask(fmt);
    if (lanes == 4'b0000) return;
    n_open = 0;
    for (int j = 0; j < MODULES; j++) if (open_item[j] != null) n_open++;
    if (lanes[3:2] == 2'b11) begin
      if (open_item[m] == null && lanes[1:0] == 2'b11) begin
        // Whole flit
        tb_item item;
        item = match_at(n_open, data, mask, $sformatf("flit in module slot %0d", m));
        if (item != null) begin
          note_latency(item, 1);
          note_latency(item, 0);
          retire(item, m);
        end
        return;
      end
      if (open_item[m] == null) begin
        tb_log::error(name, $sformatf("module slot %0d: lanes %b with no first half open", m, lanes));
        return;
      end
      if (((open_item[m].data ^ data) & mask & half_mask(1)) != 0)
        tb_log::error(name, $sformatf("module slot %0d: second half %s delivered, open flit is #%0d", m, tag_of(data),
                                      open_item[m].idx));
      else begin
        note_latency(open_item[m], 0);
        retire(open_item[m], m);
      end
      open_item[m] = null;
      half_open = 0;
      for (int j = 0; j < MODULES; j++) if (open_item[j] != null) half_open = 1;
      n_open = 0;
      for (int j = 0; j < MODULES; j++) if (open_item[j] != null) n_open++;
      if (lanes[1:0] == 2'b00) return;
      if (lanes[1:0] != 2'b11) begin
        tb_log::error(name, $sformatf("module slot %0d: bad lane valid %b", m, lanes));
        return;
      end
    end else if (lanes != 4'b0011) begin
      tb_log::error(name, $sformatf("module slot %0d: lane valid %b", m, lanes));
      return;
    end else if (open_item[m] != null) begin
      tb_log::error(name, $sformatf("module slot %0d: first half while #%0d is open", m, open_item[m].idx));
      return;
    end

    // First half
    begin
      tb_item item;
      item = match_at(n_open, data, mask & half_mask(0), $sformatf("first half in module slot %0d", m));
      if (item != null) begin
        note_latency(item, 1);
        open_item[m] = item;
        half_open = 1;
        first_halves++;
      end
    end
  endfunction

  // Expected item at a position behind the open flits, checked without loss
  function tb_item match_at(int pos, beat_t image, beat_t mask, string what);
    if (pos >= exp_q.size()) begin
      tb_log::error(name, $sformatf("%s %s delivered with nothing outstanding", what, tag_of(image)));
      return null;
    end
    if (((exp_q[pos].data ^ image) & mask) == 0) return exp_q[pos];
    tb_log::error(name, $sformatf("%s %s delivered, expected #%0d (%0d outstanding)", what, tag_of(image),
                                  exp_q[pos].idx, exp_q.size()));
    return null;
  endfunction

  // Complete an item, which must be the oldest outstanding one
  function void retire(tb_item item, int m);
    if (exp_q.size() == 0 || exp_q[0] != item)
      tb_log::error(name, $sformatf("module slot %0d: #%0d completed ahead of #%0d", m, item.idx,
                                    (exp_q.size() != 0) ? exp_q[0].idx : -1));
    foreach (exp_q[i])
      if (exp_q[i] == item) begin
        exp_q.delete(i);
        break;
      end
    delivered++;
  endfunction

  // One module slot in a 256B format, or the whole beat of a one-module build
  function void deliver_slot(beat_t data, bit [3:0] lanes);
    tb_item item;
    beat_t  mask;
    mask = owned_mask(fmt);
    if (fmt == `LK_FMT_68B) begin
      for (int l = 0; l < 4; l++) begin
        if (lanes[l]) begin
          beat_t lane_img;
          lane_img = '0;
          lane_img[511:0] = data[l*512+:512];
          item = match(lane_img, {1536'b0, {512{1'b1}}}, $sformatf("lane %0d", l));
          if (item != null) begin
            note_latency(item, 0);
            void'(exp_q.pop_front());
            delivered++;
          end
        end
      end
      return;
    end
    if (fmt == `LK_FMT_LAT || fmt == `LK_FMT_LATSPARE) begin
      // Second half of the open flit, then a new first half
      if (half_open) begin
        if (lanes[3:2] != 2'b11) begin
          tb_log::error(name, $sformatf("lanes %b while a first half is open", lanes));
          return;
        end
        item = match(data, mask & half_mask(1), "second half");
        if (item != null) begin
          note_latency(item, 0);
          void'(exp_q.pop_front());
          delivered++;
        end
        half_open = 0;
        if (lanes[1:0] == 2'b11) begin
          item = match(data, mask & half_mask(0), "first half");
          if (item != null) begin
            note_latency(item, 1);
            half_open = 1;
            first_halves++;
          end
        end else if (lanes[1:0] != 2'b00) tb_log::error(name, $sformatf("bad lane valid %b", lanes));
        return;
      end
      case (lanes)
        4'b1111: begin
          item = match(data, mask, "flit");
          if (item != null) begin
            note_latency(item, 1);
            note_latency(item, 0);
            void'(exp_q.pop_front());
            delivered++;
          end
        end
        4'b0011: begin
          item = match(data, mask & half_mask(0), "first half");
          if (item != null) begin
            note_latency(item, 1);
            half_open = 1;
            first_halves++;
          end
        end
        default: tb_log::error(name, $sformatf("lane valid %b with no first half open", lanes));
      endcase
      return;
    end
    if (lanes != 4'b1111) tb_log::error(name, $sformatf("lane valid %b in a 256B format", lanes));
    item = match(data, mask, "flit");
    if (item != null) begin
      note_latency(item, 0);
      void'(exp_q.pop_front());
      delivered++;
    end
  endfunction

  // Items still outstanding at the end of a test
  function void drop_outstanding(string why);
    if (exp_q.size() != 0) tb_log::info(name, $sformatf("%0d items dropped: %s", exp_q.size(), why));
    lost_allowed += exp_q.size();
    exp_q.delete();
    half_open = 0;
    foreach (open_item[m]) open_item[m] = null;
  endfunction
endclass

localparam int ACTIVE_LAG_LIMIT = 2;

class tb_proto;
  string             name;
  int                side;
  int                stack_id;
  virtual tb_side_if vif;
  tb_scoreboard      sb_tx;     // our offers, checked at the far side
  tb_scoreboard      sb_rx;     // far side's offers, checked here

  // Knobs
  bit                enabled;
  bit [3:0]          want_state = `LK_ST_ACTIVE;
  int                load_pct = 100;
  int                min_gap;
  int                since_taken = 1000000;
  int                to_send;
  int                ack_delay = 3;
  int                lanes_68b;  // 0 random, else 1 to LANES lanes per beat
  int                flits_256;  // 256B flits per beat with more than one module: 0 random, else 1 or 2
  bit                partial;    // the stack can use only part of a unit (static mode or a 50% partner limit)
  bit [2:0]          fmt = `LK_FMT_STD;
  bit                tx_lat_measure;

  // State
  int                next_idx;
  int                sent;
  bit                cur_valid;
  wide_t             cur_data;
  lanes_t            cur_lanes;
  tb_item            cur_items[$];
  int                ack_count;
  int                not_active_ready;
  int                active_lag;
  int                active_lag_max;
  int                active_breaks;
  int                queue_lat[$];     // accept edges of items in flight, for transmit latency
  int                queue_idx[$];
  bit                queue_first[$];   // the item was the first of its flit port beat
  int                tx_lat_max;
  int                tx_lat_n;
  int                tx_lat_sum;
  int                rx_beats;

  function new(string name, int side, int stack_id, virtual tb_side_if vif);
    this.name = name;
    this.side = side;
    this.stack_id = stack_id;
    this.vif = vif;
  endfunction

  function void put_tag(ref beat_t image, input int offset, input int idx);
    image[offset*8+:8] = 8'hC0 | (side << 1) | stack_id;
    image[(offset+1)*8+:32] = idx;
    image[(offset+5)*8+:8] = 8'h5A;
  endfunction

  // Most 68B lanes per beat. A stack that can use only part of a unit offers at most two
  // flits per module group, because more would leave one unit late.
  function int max_lanes();
    return partial ? 2 * MODULES : LANES;
  endfunction

  // Build the next beat: one flit image per module slot, packed from slot 0, or up to LANES 68B
  // lanes packed from lane 0. A stack that can use only part of a unit offers one flit.
  function void build_beat();
    int nlanes;
    int nflits;
    cur_items.delete();
    cur_data = '0;
    if (fmt == `LK_FMT_68B) begin
      nlanes = (lanes_68b == 0) ? $urandom_range(1, LANES) : lanes_68b;
      if (nlanes > max_lanes()) nlanes = max_lanes();
      if (nlanes > to_send - sent) nlanes = to_send - sent;
      cur_lanes = lanes_t'((lanes_t'(1) << nlanes) - 1);
      for (int l = 0; l < nlanes; l++) begin
        tb_item item;
        beat_t img;
        item = new();
        item.idx = next_idx++;
        img = random_beat();
        img[2047:512] = '0;
        put_tag(img, 0, item.idx);
        item.data = img;
        cur_data[l*512+:512] = img[511:0];
        cur_items.push_back(item);
      end
      return;
    end
    // Raw format fills every module slot; each slot is one item
    nflits = 1;
    if (fmt == `LK_FMT_RAW) nflits = MODULES;
    else if (MODULES > 1) begin
      nflits = (flits_256 == 0) ? $urandom_range(1, MODULES) : flits_256;
      if (partial) nflits = 1;
      if (nflits > to_send - sent) nflits = to_send - sent;
      if (nflits < 1) nflits = 1;
    end
    cur_lanes = '0;
    for (int m = 0; m < nflits; m++) begin
      tb_item item;
      beat_t img;
      item = new();
      item.idx = next_idx++;
      img = random_beat() & owned_mask(fmt);
      put_tag(img, tag_offset(fmt), item.idx);
      item.data = img;
      cur_data[m*SLOT_BITS+:SLOT_BITS] = img;
      cur_lanes[m*SLOT_LANES+:SLOT_LANES] = 4'b1111;
      cur_items.push_back(item);
    end
  endfunction

  task automatic drive();
    // State request and receiver open
    vif.flit_state_req[stack_id] = enabled ? want_state : `LK_REQ_NOP;
    if (vif.flit_rx_active_req[stack_id] === 1'b1) begin
      if (ack_count < ack_delay) ack_count++;
    end else ack_count = 0;
    vif.flit_rx_active_ack[stack_id] = (vif.flit_rx_active_req[stack_id] === 1'b1) && (ack_count >= ack_delay);

    // Offer the next beat
    // Keep at least min_gap cycles after the last beat taken, for measurements on an idle link
    if (since_taken < 1000000) since_taken++;
    if (!cur_valid && enabled && sent < to_send && since_taken >= min_gap && $urandom_range(99) < load_pct) begin
      build_beat();
      cur_valid = 1'b1;
    end
    vif.s_flit_valid[stack_id] = cur_valid;
    vif.s_flit_data[stack_id] = cur_valid ? cur_data : '0;
    vif.s_flit_lane_valid[stack_id] = cur_valid ? cur_lanes : '0;
  endtask

  task automatic sample();
    bit ready;
    ready = (vif.s_flit_ready[stack_id] === 1'b1);

    // Ready only while the stack is Active and out of reset
    if (ready && (vif.rst || vif.flit_state_sts[stack_id] != `LK_ST_ACTIVE)) begin
      not_active_ready++;
      if (not_active_ready <= 3)
        tb_log::error(name, $sformatf("ready high while status %s rst %0d",
                                      state_name(vif.flit_state_sts[stack_id]), vif.rst));
    end

    // A stack is Active only while the raw interface is Active. The adapter registers the raw
    // status and then its stack state, so the status may lag a raw change by two cycles.
    if (vif.flit_state_sts[stack_id] == `LK_ST_ACTIVE && vif.raw_state_sts != `LK_ST_ACTIVE && !vif.rst) begin
      active_lag++;
      if (active_lag > active_lag_max) active_lag_max = active_lag;
      if (active_lag == ACTIVE_LAG_LIMIT + 1) begin
        active_breaks++;
        tb_log::error(name, $sformatf("stack Active %0d cycles after the raw interface went to %s", active_lag,
                                      state_name(vif.raw_state_sts)));
      end
    end else active_lag = 0;

    if (cur_valid && ready) begin
      foreach (cur_items[i]) begin
        cur_items[i].accept_edge = tb_log::cyc;
        sb_tx.offer(cur_items[i]);
        queue_lat.push_back(tb_log::cyc);
        queue_idx.push_back(cur_items[i].idx);
        queue_first.push_back(i == 0);
      end
      sent += cur_items.size();
      cur_valid = 1'b0;
      since_taken = 0;
    end

    if (vif.m_flit_valid[stack_id] === 1'b1 && !vif.rst) begin
      rx_beats++;
      sb_rx.deliver(vif.m_flit_data[stack_id], vif.m_flit_lane_valid[stack_id]);
    end
  endtask

  // Transmit latency of a unit seen on the wire, matched in order
  function void wire_seen(int idx, int edge_last);
    int lat;
    while (queue_idx.size() != 0 && queue_idx[0] != idx) begin
      void'(queue_idx.pop_front());
      void'(queue_lat.pop_front());
      void'(queue_first.pop_front());
    end
    if (queue_idx.size() == 0) return;
    lat = edge_last - queue_lat[0];
    void'(queue_idx.pop_front());
    void'(queue_lat.pop_front());
    void'(queue_first.pop_front());
    if (!tx_lat_measure) return;
    if (lat > tx_lat_max) tx_lat_max = lat;
    tx_lat_n++;
    tx_lat_sum += lat;
  endfunction

  // Stop offering, as a protocol layer does when it takes its stack down
  function void withdraw();
    cur_valid = 1'b0;
    to_send = sent;
  endfunction

  // Reset of this adapter clears the flit in hand
  function void on_reset();
    cur_valid = 1'b0;
    ack_count = 0;
  endfunction
endclass
