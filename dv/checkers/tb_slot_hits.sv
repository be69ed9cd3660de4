// Cover point hits for the tests

module tb_slot_hits (
    input  logic [31:0] nak_in_replay_in,
    input  logic [31:0] trail_restart_in,
    input  logic [31:0] trail_restart_credit_in,
    input  logic [31:0] episode_end_nak_in,
    output logic [31:0] nak_in_replay,
    output logic [31:0] trail_restart,
    output logic [31:0] trail_restart_credit,
    output logic [31:0] episode_end_nak
);
  assign nak_in_replay = nak_in_replay_in;
  assign trail_restart = trail_restart_in;
  assign trail_restart_credit = trail_restart_credit_in;
  assign episode_end_nak = episode_end_nak_in;
endmodule

// The gate-level run leaves the checkers out, and this file with them
bind tb_slot tb_slot_hits u_slot_hits (
    .nak_in_replay_in       (u_adapter.u_lk_adapter_chk.nak_in_replay_hits),
    .trail_restart_in       (u_adapter.u_txretry.u_lk_txretry_chk.trail_restart_hits),
    .trail_restart_credit_in(u_adapter.u_lk_adapter_chk.repeat_held_start_hits),
    .episode_end_nak_in     (u_adapter.u_lk_adapter_chk.episode_end_nak_hits),
    .nak_in_replay          (hits_nak_in_replay),
    .trail_restart          (hits_trail_restart),
    .trail_restart_credit   (hits_trail_restart_credit),
    .episode_end_nak        (hits_episode_end_nak)
);
