// Arbiter data slice without data

// The two-module arbiter proofs stand this in for lk_txarb_slice. No property looks at the T1
// data, and the slices of eight lanes take minutes to elaborate, so the stand-in drives zero.
`include "lk_defs.vh"

module lk_txarb_slice #(
    parameter int MODULES = 1
) (
    input  logic                                clk,
    input  logic                                hold,
    input  logic                                payload_gate,
    input  logic                                fmt_68b,
    input  logic                                s_valid0,
    input  logic                                s_valid1,
    input  logic [               4*MODULES-1:0] lane_valid0,
    input  logic [               4*MODULES-1:0] lane_valid1,
    input  logic                                head_enable0,
    input  logic                                head_enable1,
    input  logic [                 4*MODULES:0] head_held0,
    input  logic [                 4*MODULES:0] head_held1,
    input  logic [(4*MODULES+1)**2*(4*MODULES)*(4*MODULES+1)-1:0] select_table,
    input  logic [4*MODULES*512/`LK_TXARB_SLICES-1:0] head_data0,
    input  logic [4*MODULES*512/`LK_TXARB_SLICES-1:0] head_data1,
    output logic [4*MODULES*512/`LK_TXARB_SLICES-1:0] t1_data
);

  assign t1_data = '0;

endmodule
