// Credit counter with a free credit_ok

// The arbiter proof stands this in for lk_txcredit, so its slot and window rules are shown to
// hold whatever the credit counter decides.
module lk_txcredit #(
    parameter int MODULES = 1
) (
    input  logic                  clk,
    input  logic                  rst,
    input  logic                  cfg_valid,
    input  logic                  cfg_retimer,
    input  logic [           8:0] cfg_credits,
    input  logic                  raw_active,
    input  logic                  fmt_68b,
    input  logic                  word_to_t2,
    input  logic                  t1_valid_next,
    input  logic                  word_aligned,
    input  logic                  charge_valid,
    input  logic [ 4+MODULES-1:0] charge_chunks,
    input  logic [   MODULES-1:0] rx_credit_valid,
    input  logic [ 3*MODULES-1:0] rx_credit_low,
    input  logic [   MODULES-1:0] rx_credit_full_valid,
    input  logic [16*MODULES-1:0] rx_credit_full,
    output logic                  credit_ok,
    output logic                  fill_ok
);

  (* anyseq *)logic credit_free;
  (* anyseq *)logic fill_free;

  // Register the free grants, as the counter does
  // Each grant is then one value per cycle for every reader in the arbiter.
  always_ff @(posedge clk) begin
    credit_ok <= credit_free;
    fill_ok   <= fill_free;
  end

endmodule
