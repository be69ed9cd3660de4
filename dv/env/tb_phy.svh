// Raw interface model for both ends of the link

typedef enum int {
  PHY_RESET,
  PHY_TRAIN,
  PHY_ACTIVE,
  PHY_RETRAIN,
  PHY_RETRAIN_EXIT,
  PHY_L1,
  PHY_L2,
  PHY_LINKRESET,
  PHY_DISABLED,
  PHY_LINKERROR
} phy_state_e;

class tb_phy;
  virtual tb_side_if vif[2];
  phy_state_e        state;
  phy_state_e        prev_state;
  int                timer;

  // Knobs
  int                train_cycles = 60;
  int                retrain_cycles = 30;
  int                linkreset_cycles = 40;
  int                linkerror_lag;      // cycles the PHY takes to report LINKERROR after the request
  bit                link_go;
  bit [1:0]          retry_ok = 2'b11;

  // Requests latched per state, and power requests as held this cycle
  bit [1:0]          exit_req;
  bit [1:0]          l1_req;
  bit [1:0]          l2_req;
  bit                force_retrain;
  bit                force_reset;
  bit [1:0]          hold_reset;      // side sees RESET although the link state is further on
  int                active_lag[2];   // cycles a side keeps its old status after the link enters ACTIVE
  bit [1:0]          phy_retrain_hold;
  bit [1:0]          ce_pulse;
  bit [1:0]          ue_pulse;
  int                error_held;         // drives in a row with a LinkError request

  // Events of this cycle, read by the other components after drive
  bit                ev_enter_active;
  bit                ev_leave_active;
  bit                ev_enter_reset;
  bit                ev_enter_retrain;
  bit [1:0]          ev_side_active;  // side shows ACTIVE at this edge and did not at the last one
  int                active_entries;
  int                retrains;
  int                resets;

  // Skewed ACTIVE entry
  int                active_age;
  bit [3:0]          entry_sts;
  bit [1:0]          shown_active;

  // Link properties that parity agreement relies on
  int                shown_retrain[2];  // drives in a row that the side has shown RETRAIN
  bit [1:0]          exit_asked;        // side requested ACTIVE after it saw the link's RETRAIN
  int                rt_entries[2];     // RETRAIN periods each side has shown since both left RESET
  int                rt_exits[2];
  int                exits_checked;
  int                property_errors;

  function new(virtual tb_side_if a, virtual tb_side_if b);
    vif[0] = a;
    vif[1] = b;
    state = PHY_RESET;
    prev_state = PHY_RESET;
  endfunction

  function bit [3:0] sts_code();
    case (state)
      PHY_ACTIVE:                    return `LK_ST_ACTIVE;
      PHY_RETRAIN, PHY_RETRAIN_EXIT: return `LK_ST_RETRAIN;
      PHY_L1:                        return `LK_ST_L1;
      PHY_L2:                        return `LK_ST_L2;
      PHY_LINKRESET:                 return `LK_ST_LINKRESET;
      PHY_DISABLED:                  return `LK_ST_DISABLED;
      PHY_LINKERROR:                 return `LK_ST_LINKERROR;
      default:                       return `LK_ST_RESET;
    endcase
  endfunction

  function bit is_active();
    return state == PHY_ACTIVE;
  endfunction

  // The link is ACTIVE but this side still shows the status it had before
  function bit lagging(int s);
    return state == PHY_ACTIVE && active_age < active_lag[s];
  endfunction

  function void goto(phy_state_e next);
    tb_log::info("phy", $sformatf("raw %s -> %s", state.name(), next.name()));
    state = next;
    timer = 0;
    exit_req = '0;
    l1_req = '0;
    l2_req = '0;
  endfunction

  // Ask the PHY of one side to request a retrain
  function void phy_retrain(int side);
    phy_retrain_hold[side] = 1'b1;
  endfunction

  task automatic drive();
    bit [1:0] req_retrain;
    bit [1:0] req_active;
    bit [1:0] req_linkreset;
    bit [1:0] req_disabled;
    bit [1:0] req_error;
    bit [1:0] in_reset;
    bit [3:0] old_sts;
    bit       error_due;

    prev_state = state;
    old_sts = sts_code();
    for (int s = 0; s < 2; s++) begin
      in_reset[s] = vif[s].rst;
      req_retrain[s] = !in_reset[s] && (vif[s].raw_state_req == `LK_ST_RETRAIN);
      req_active[s] = !in_reset[s] && (vif[s].raw_state_req == `LK_ST_ACTIVE);
      req_linkreset[s] = !in_reset[s] && (vif[s].raw_state_req == `LK_ST_LINKRESET);
      req_disabled[s] = !in_reset[s] && (vif[s].raw_state_req == `LK_ST_DISABLED);
      req_error[s] = !in_reset[s] && (vif[s].raw_linkerror_req === 1'b1);
      // Take a power request only while it is held. An adapter drops it to NOP when a wake makes
      // it unwanted, and a latched copy would take the link down later with a stack Active.
      l1_req[s] = !in_reset[s] && vif[s].raw_state_req == `LK_ST_L1;
      l2_req[s] = !in_reset[s] && vif[s].raw_state_req == `LK_ST_L2;
    end
    timer++;
    error_held = (|req_error) ? error_held + 1 : 0;
    error_due = error_held > linkerror_lag;

    if (error_held == 1 && state != PHY_LINKERROR && !(|in_reset))
      tb_log::info("phy", $sformatf("LinkError requested by %s%s (raw %s)", req_error[0] ? "A" : "",
                                    req_error[1] ? "B" : "", state.name()));

    // Reset of either adapter takes the link down
    if (((|in_reset) || force_reset) && state != PHY_RESET) begin
      goto(PHY_RESET);
      force_reset = 1'b0;
    end else begin
      force_reset = 1'b0;
      case (state)
        PHY_RESET: begin
          if (link_go && ((&req_active) || (|hold_reset && |req_active))) goto(PHY_TRAIN);
        end
        PHY_TRAIN: begin
          if (error_due) goto(PHY_LINKERROR);
          else if (timer >= train_cycles) goto(PHY_ACTIVE);
        end
        PHY_ACTIVE: begin
          if (error_due) goto(PHY_LINKERROR);
          else if (|req_disabled) goto(PHY_DISABLED);
          else if (|req_linkreset) goto(PHY_LINKRESET);
          else if ((|req_retrain) || force_retrain) goto(PHY_RETRAIN);
          else if (&l1_req) goto(PHY_L1);
          else if (&l2_req) goto(PHY_L2);
        end
        PHY_RETRAIN: begin
          // A request seen in the first cycles is still the one from before the retrain
          if (timer > 4) exit_req |= req_active;
          if (error_due) goto(PHY_LINKERROR);
          else if ((&exit_req) && timer >= retrain_cycles) goto(PHY_RETRAIN_EXIT);
        end
        PHY_RETRAIN_EXIT: begin
          if (error_due) goto(PHY_LINKERROR);
          else if (timer >= 4) goto(PHY_ACTIVE);
        end
        PHY_L1: begin
          if (error_due) goto(PHY_LINKERROR);
          else if (|req_active) goto(PHY_RETRAIN);
        end
        PHY_L2: begin
          if (error_due) goto(PHY_LINKERROR);
          else if (|req_active) goto(PHY_RESET);
        end
        PHY_LINKRESET: begin
          if (timer >= linkreset_cycles) goto(PHY_RESET);
        end
        PHY_DISABLED: begin
          if (|req_active && timer > 16) goto(PHY_RESET);
        end
        PHY_LINKERROR: begin
          if (!(|req_error) && timer > 16) goto(PHY_RESET);
        end
        default: goto(PHY_RESET);
      endcase
    end

    // Events
    ev_enter_active = (state == PHY_ACTIVE) && (prev_state != PHY_ACTIVE);
    ev_leave_active = (state != PHY_ACTIVE) && (prev_state == PHY_ACTIVE);
    ev_enter_reset = (state == PHY_RESET) && (prev_state != PHY_RESET);
    ev_enter_retrain = (state == PHY_RETRAIN) && (prev_state != PHY_RETRAIN);
    if (ev_enter_active) begin
      active_entries++;
      active_age = 0;
      entry_sts = old_sts;
    end else if (state == PHY_ACTIVE) active_age++;
    if (ev_enter_retrain) retrains++;
    if (ev_enter_reset) resets++;
    if (state != PHY_ACTIVE) force_retrain = 1'b0;

    // Outputs
    for (int s = 0; s < 2; s++) begin
      if (state != PHY_ACTIVE) phy_retrain_hold[s] = 1'b0;
      if (hold_reset[s]) vif[s].raw_state_sts = `LK_ST_RESET;
      else if (lagging(s)) vif[s].raw_state_sts = entry_sts;
      else vif[s].raw_state_sts = sts_code();
      ev_side_active[s] = (vif[s].raw_state_sts == `LK_ST_ACTIVE) && !shown_active[s];
      shown_active[s] = (vif[s].raw_state_sts == `LK_ST_ACTIVE);
      if (ev_side_active[s] && active_age > 0)
        tb_log::info("phy", $sformatf("%s shows ACTIVE %0d cycles after the link", side_name(s), active_age));
      vif[s].raw_phy_retrain_req = phy_retrain_hold[s];
      vif[s].raw_phy_ce = ce_pulse[s];
      vif[s].raw_phy_ue = ue_pulse[s];
      vif[s].raw_train_retry_ok = retry_ok[s];
    end
    ce_pulse = '0;
    ue_pulse = '0;
    check_properties(req_active, in_reset);
  endtask

  // Check the exit and pairing properties on the statuses just driven. A request counts for the
  // exit only from the second drive after the side first showed RETRAIN, because the adapter
  // registers the status and then its request, so an earlier one was decided before the retrain.
  function void check_properties(bit [1:0] req_active, bit [1:0] in_reset);
    bit [1:0] shows_retrain;
    bit [1:0] shows_reset;
    for (int s = 0; s < 2; s++) begin
      if (shown_retrain[s] >= 2 && req_active[s] && !in_reset[s]) exit_asked[s] = 1'b1;
      shows_retrain[s] = (vif[s].raw_state_sts == `LK_ST_RETRAIN);
      shows_reset[s] = (vif[s].raw_state_sts == `LK_ST_RESET);
    end

    // Leave RETRAIN for ACTIVE only after both requests
    if (ev_enter_retrain) exit_asked = '0;
    if (state == PHY_ACTIVE && prev_state inside {PHY_RETRAIN, PHY_RETRAIN_EXIT}) exits_checked++;
    if (state == PHY_ACTIVE && prev_state inside {PHY_RETRAIN, PHY_RETRAIN_EXIT} && !(&exit_asked))
      property_error($sformatf("left RETRAIN for ACTIVE without an ACTIVE request from %s%s in the retrain",
                               exit_asked[0] ? "" : "A", exit_asked[1] ? "" : "B"));

    // Pair the RETRAIN periods of the two sides
    for (int s = 0; s < 2; s++) begin
      if (shows_retrain[s] && shown_retrain[s] == 0) begin
        if (rt_exits[1 - s] < rt_entries[s])
          property_error($sformatf("%s enters RETRAIN period %0d while %s is still in period %0d", side_name(s),
                                   rt_entries[s] + 1, side_name(1 - s), rt_exits[1 - s] + 1));
        rt_entries[s]++;
      end
      if (!shows_retrain[s] && shown_retrain[s] > 0) rt_exits[s]++;
      shown_retrain[s] = shows_retrain[s] ? shown_retrain[s] + 1 : 0;
    end
    if (|shows_reset) begin
      rt_entries = '{0, 0};
      rt_exits = '{0, 0};
    end
  endfunction

  function void property_error(string what);
    property_errors++;
    tb_log::error("phy link", what);
  endfunction
endclass
