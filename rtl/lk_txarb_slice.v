// Transmit arbiter data slice

module lk_txarb_slice #(
    parameter MODULES = 1
) (
    clk,
    hold,
    payload_gate,
    fmt_68b,
    s_valid0,
    s_valid1,
    lane_valid0,
    lane_valid1,
    head_enable0,
    head_enable1,
    head_held0,
    head_held1,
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
  localparam PAIRS = COUNTS * COUNTS;
  localparam [LANES-1:0] FLIT_FIRST = {MODULES{{{(`LK_LANES - 1) {1'b0}}, 1'b1}}};

  input wire clk;
  input wire hold;
  input wire payload_gate;
  input wire fmt_68b;
  input wire s_valid0;
  input wire s_valid1;
  input wire [LANES-1:0] lane_valid0;
  input wire [LANES-1:0] lane_valid1;
  input wire head_enable0;
  input wire head_enable1;
  input wire [COUNTS-1:0] head_held0;
  input wire [COUNTS-1:0] head_held1;
  input wire [TABLE_W-1:0] select_table;
  input wire [DATA_W-1:0] head_data0;
  input wire [DATA_W-1:0] head_data1;
  output wire [DATA_W-1:0] t1_data;

  reg  [  DATA_W-1:0] t1_data_reg;
  reg  [SELECT_W-1:0] select0;
  reg  [SELECT_W-1:0] select1;

  wire [  DATA_W-1:0] word_data;

  // Decode the lane count of a port beat
  // This is the head count one-hot of the lane queue for a beat that goes straight through an
  // empty queue: the highest valid lane in 68B format, else the highest flit.
  function [COUNTS-1:0] port_onehot;
    input fmt_68b_beat;
    input [LANES-1:0] lane_valid;
    reg [COUNTS-1:0] group_onehot;
    reg [COUNTS-1:0] flit_onehot;
    integer count;
    integer lane;
    begin
      group_onehot = {COUNTS{1'b0}};
      flit_onehot = {COUNTS{1'b0}};
      group_onehot[0] = !(|lane_valid);
      if (MODULES == 1) begin
        for (count = 1; count <= LANES; count = count + 1) begin
          group_onehot[count] = lane_valid[count-1];
          for (lane = count; lane < LANES; lane = lane + 1) begin
            group_onehot[count] = group_onehot[count] && !lane_valid[lane];
          end
        end
        for (count = `LK_LANES; count <= LANES; count = count + `LK_LANES) begin
          flit_onehot[count] = (count == `LK_LANES) || lane_valid[count-`LK_LANES];
          for (lane = count; lane < LANES; lane = lane + `LK_LANES) begin
            flit_onehot[count] = flit_onehot[count] && !lane_valid[lane];
          end
        end
      end else begin
        for (count = 1; count <= LANES; count = count + 1) begin
          group_onehot[count] = lane_valid[count-1] && !(|(lane_valid >> count));
        end
        for (count = `LK_LANES; count <= LANES; count = count + `LK_LANES) begin
          flit_onehot[count] = ((count == `LK_LANES) || lane_valid[count-`LK_LANES]) &&
              !(|((lane_valid & FLIT_FIRST) >> count));
        end
      end
      port_onehot = fmt_68b_beat ? group_onehot : flit_onehot;
    end
  endfunction

  // Build this slice's own copy of the head counts
  // The lane queues give the registered part of their head one-hot and the enable of the port
  // beat, and each slice merges the port's valid and lane valids itself, so those inputs drive
  // a few gates per slice and not every select of the arbiter. The copies are kept so that
  // synthesis does not merge them back into one decode of several hundred loads.
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot0;
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot1;

  assign onehot0 = (s_valid0 && head_enable0) ? port_onehot(fmt_68b, lane_valid0) : head_held0;
  assign onehot1 = (s_valid1 && head_enable1) ? port_onehot(fmt_68b, lane_valid1) : head_held1;

  // Pick the selects of the head counts
  // The gate zeroes the selects of a word that carries no payload.
  generate
    if (MODULES == 1) begin : g_pick
      integer index0;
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

      // Pick each select bit with one OR over the pairs
      genvar select_bit;
      genvar entry;
      for (select_bit = 0; select_bit < SELECT_W; select_bit = select_bit + 1) begin : g_select
        wire [PAIRS-1:0] column0;
        wire [PAIRS-1:0] column1;

        for (entry = 0; entry < PAIRS; entry = entry + 1) begin : g_entry
          assign column0[entry] = select_table[entry*ENTRY_W+select_bit];
          assign column1[entry] = select_table[entry*ENTRY_W+SELECT_W+select_bit];
        end

        always @* begin
          select0[select_bit] = |(pair & column0);
          select1[select_bit] = |(pair & column1);
        end
      end
    end
  endgenerate

  // Steer head lanes into word positions
  // With two modules each bit of a word lane is one OR over the sources that can reach it, so
  // synthesis can build it as a tree. The one-module build keeps the chain that its timing was
  // closed with, because the tree measured slower there.
  genvar word_lane;
  genvar source;
  genvar bit_index;
  generate
    for (word_lane = 0; word_lane < LANES; word_lane = word_lane + 1) begin : g_word
      localparam BASE = word_lane * (word_lane + 1) / 2;
      localparam SOURCES = 2 * (word_lane + 1);

      if (MODULES == 1) begin : g_chain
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
      end else begin : g_tree
        wire [SLICE_W-1:0] source_data[0:SOURCES-1];

        for (source = 0; source <= word_lane; source = source + 1) begin : g_source
          assign source_data[2*source] = {SLICE_W{select0[BASE+source]}} &
              head_data0[source*SLICE_W+:SLICE_W];
          assign source_data[2*source+1] = {SLICE_W{select1[BASE+source]}} &
              head_data1[source*SLICE_W+:SLICE_W];
        end

        for (bit_index = 0; bit_index < SLICE_W; bit_index = bit_index + 1) begin : g_bit
          wire [SOURCES-1:0] column;

          for (source = 0; source < SOURCES; source = source + 1) begin : g_column
            assign column[source] = source_data[source][bit_index];
          end

          assign word_data[word_lane*SLICE_W+bit_index] = |column;
        end
      end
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
