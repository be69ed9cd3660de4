// RAM wrapper with free read data

// The retry proofs check the RAM's addresses and enables, never its data, so this stands in for
// lk_ram_1p and leaves the wide array out of the model.
module lk_ram_1p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 2048,
    parameter ADDR_W = 6
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  (* anyseq *) logic [WIDTH-1:0] rdata_free;

  assign rdata = rdata_free;

endmodule
