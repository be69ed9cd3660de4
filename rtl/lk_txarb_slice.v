// Transmit arbiter data slice

module lk_txarb_slice #(
    parameter MODULES = 1
) (
    clk,
    hold,
    payload_gate,
    head_onehot0,
    head_onehot1,
    select_table,
    head_data0,
    head_data1,
    t1_data
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam COUNTS = LANES + 1;
  localparam SLICE_W = `LK_LANE_W / `LK_TXARB_SLICES;
  localparam SELECT_W = LANES * (LANES + 1) / 2;
  localparam ENTRY_W = 2 * SELECT_W;
  localparam TABLE_W = COUNTS * COUNTS * ENTRY_W;
  localparam DATA_W = LANES * SLICE_W;

  input wire clk;
  input wire hold;
  input wire payload_gate;
  input wire [COUNTS-1:0] head_onehot0;
  input wire [COUNTS-1:0] head_onehot1;
  input wire [TABLE_W-1:0] select_table;
  input wire [DATA_W-1:0] head_data0;
  input wire [DATA_W-1:0] head_data1;
  output wire [DATA_W-1:0] t1_data;

  reg [DATA_W-1:0] t1_data_reg;
  reg [SELECT_W-1:0] select0;
  reg [SELECT_W-1:0] select1;
  integer index0;

  wire [DATA_W-1:0] word_data;

  // Take this slice's own copy of the head counts
  // Every slice picks its selects from its own copy, so a select drives only the bits of one
  // slice. Synthesis keeps the copies and the picks behind them apart, where it would otherwise
  // merge the picks of all slices into selects of 512 loads each on the latest path of T1.
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot0;
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot1;

  assign onehot0 = head_onehot0;
  assign onehot1 = head_onehot1;

  // Pick the selects of the head counts
  // The gate zeroes the selects of a word that carries no payload.
  generate
    if (MODULES == 1) begin : g_pick
      integer index1;

      always @* begin
        select0 = {SELECT_W{1'b0}};
        select1 = {SELECT_W{1'b0}};
        for (index0 = 0; index0 < COUNTS; index0 = index0 + 1) begin
          for (index1 = 0; index1 < COUNTS; index1 = index1 + 1) begin
            select0 = select0 | ({SELECT_W{payload_gate && onehot0[index0] && onehot1[index1]}} &
                select_table[(index0*COUNTS+index1)*ENTRY_W+:SELECT_W]);
            select1 = select1 | ({SELECT_W{payload_gate && onehot0[index0] && onehot1[index1]}} &
                select_table[(index0*COUNTS+index1)*ENTRY_W+SELECT_W+:SELECT_W]);
          end
        end
      end
    end else begin : g_pair_pick
      // Decode the pair of head counts before the pick
      // With two modules a head count bit would drive the selects of nine placements of 72 bits
      // each, several hundred loads on the latest path of T1. Each pair of counts therefore
      // gets its own kept signal, which drives the selects of one placement only.
      (* dont_touch = "true" *)
      wire [COUNTS*COUNTS-1:0] pair;

      genvar pair0;
      genvar pair1;
      for (pair0 = 0; pair0 < COUNTS; pair0 = pair0 + 1) begin : g_pair0
        for (pair1 = 0; pair1 < COUNTS; pair1 = pair1 + 1) begin : g_pair1
          assign pair[pair0*COUNTS+pair1] = payload_gate && onehot0[pair0] && onehot1[pair1];
        end
      end

      always @* begin
        select0 = {SELECT_W{1'b0}};
        select1 = {SELECT_W{1'b0}};
        for (index0 = 0; index0 < COUNTS * COUNTS; index0 = index0 + 1) begin
          select0 = select0 | ({SELECT_W{pair[index0]}} & select_table[index0*ENTRY_W+:SELECT_W]);
          select1 = select1 | ({SELECT_W{pair[index0]}} &
              select_table[index0*ENTRY_W+SELECT_W+:SELECT_W]);
        end
      end
    end
  endgenerate

  // Steer head lanes into word positions
  genvar word_lane;
  genvar source;
  generate
    for (word_lane = 0; word_lane < LANES; word_lane = word_lane + 1) begin : g_word
      localparam BASE = word_lane * (word_lane + 1) / 2;
      wire [SLICE_W-1:0] source_data[0:word_lane];

      for (source = 0; source <= word_lane; source = source + 1) begin : g_source
        wire [SLICE_W-1:0] previous;

        if (source == 0) begin : g_first
          assign previous = {SLICE_W{1'b0}};
        end else begin : g_next
          assign previous = source_data[source-1];
        end
        assign source_data[source] = previous |
            ({SLICE_W{select0[BASE+source]}} & head_data0[source*SLICE_W+:SLICE_W]) |
            ({SLICE_W{select1[BASE+source]}} & head_data1[source*SLICE_W+:SLICE_W]);
      end

      assign word_data[word_lane*SLICE_W+:SLICE_W] = source_data[word_lane];
    end
  endgenerate

  // Load the T1 data whenever T1 is not held
  always @(posedge clk) begin
    if (!hold) begin
      t1_data_reg <= word_data;
    end
  end

  assign t1_data = t1_data_reg;

endmodule
