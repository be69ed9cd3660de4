// Transmit arbiter placement table

module lk_txarb_place #(
    parameter MODULES = 1
) (
    mode_onehot,
    first_none,
    first_stack0,
    first_stack1,
    head_onehot0,
    head_onehot1,
    select_table,
    take0,
    take1,
    pop0,
    pop1,
    chain_payload,
    chain_stack,
    chain_grant,
    payload_ready
);

  `include "lk_defs.vh"

  localparam LANES = `LK_LANES * MODULES;
  localparam LANE_COUNT_W = $clog2(LANES + 1);
  localparam LANE_SEL_W = $clog2(LANES);
  localparam [LANE_COUNT_W-1:0] FLIT_LANES = `LK_LANES;
  localparam COUNTS = LANES + 1;
  localparam KINDS = 4;

  // Modes of the placement: bit 0 68B format, bits 1 and 2 stacks allowed, bits 3 and 4 stacks
  // limited to 50% of the slots
  localparam MODE_W = 5;
  localparam MODES = 1 << MODE_W;

  // First slot of a unit
  localparam FIRST_W = 2;
  localparam [FIRST_W-1:0] FIRST_NONE = 0;
  localparam [FIRST_W-1:0] FIRST_STACK0 = 1;
  localparam [FIRST_W-1:0] FIRST_STACK1 = 2;

  // Selects of one placement
  // Word lane w can only take source lanes 0 to w of a queue, so the selects of a placement are
  // kept as a triangle: lane w, source s is bit w * (w + 1) / 2 + s.
  localparam SELECT_W = LANES * (LANES + 1) / 2;
  localparam ENTRY_W = 2 * SELECT_W;
  localparam TABLE_W = COUNTS * COUNTS * ENTRY_W;

  // Fields of a placement
  localparam PLACE_TAKE0 = 0;
  localparam PLACE_TAKE1 = PLACE_TAKE0 + LANES;
  localparam PLACE_POP0 = PLACE_TAKE1 + LANES;
  localparam PLACE_POP1 = PLACE_POP0 + COUNTS;
  localparam PLACE_PAYLOAD = PLACE_POP1 + COUNTS;
  localparam PLACE_STACK = PLACE_PAYLOAD + 1;
  localparam PLACE_GRANT = PLACE_STACK + 1;
  localparam PLACE_READY = PLACE_GRANT + 1;
  localparam PLACE_SELECT = PLACE_READY + 1;
  localparam PLACE_W = PLACE_SELECT + ENTRY_W;

  input wire [MODES-1:0] mode_onehot;
  input wire [KINDS-1:0] first_none;
  input wire [KINDS-1:0] first_stack0;
  input wire [KINDS-1:0] first_stack1;
  input wire [COUNTS-1:0] head_onehot0;
  input wire [COUNTS-1:0] head_onehot1;
  output wire [TABLE_W-1:0] select_table;
  output wire [LANES-1:0] take0;
  output wire [LANES-1:0] take1;
  output wire [COUNTS-1:0] pop0;
  output wire [COUNTS-1:0] pop1;
  output wire chain_payload;
  output wire chain_stack;
  output wire chain_grant;
  output wire payload_ready;

  reg [PLACE_W-1:0] placed;

  wire [COUNTS*COUNTS*PLACE_W-1:0] place_table;
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot0;
  (* dont_touch = "true" *)
  wire [COUNTS-1:0] onehot1;

  // Place lanes slot by slot
  // The first slot of the unit is decided outside, from the slot state, and given as first.
  // After it the placement depends only on the mode and the head counts. The round robin is not
  // needed there, because when the first slot stays empty, the rules block at most one stack, and
  // a stack that has lanes left takes the next slot alone. A 256-byte flit is one slot, so the
  // other lanes of a module follow its first lane, and the module's slot takes the next flit of
  // its stack.
  function [PLACE_W-1:0] place_word;
    input [LANE_COUNT_W-1:0] lanes0;
    input [LANE_COUNT_W-1:0] lanes1;
    input [FIRST_W-1:0] first;
    input fmt_68b_word;
    input allow0_word;
    input allow1_word;
    input restrict0_word;
    input restrict1_word;
    reg chain_payload_word;
    reg chain_stack_word;
    reg chain_grant_word;
    reg [LANE_COUNT_W-1:0] used0;
    reg [LANE_COUNT_W-1:0] used1;
    reg [LANE_SEL_W-1:0] slot_base;
    reg [LANE_COUNT_W-1:0] slot_step;
    reg eligible0;
    reg eligible1;
    reg pick0;
    reg pick1;
    reg [LANES-1:0] take0_word;
    reg [LANES-1:0] take1_word;
    reg [LANE_SEL_W-1:0] take_index;
    reg [SELECT_W-1:0] select0_word;
    reg [SELECT_W-1:0] select1_word;
    integer lane;
    integer slot_lane;
    integer source_lane;
    integer lane_base;
    begin
      chain_payload_word = 1'b0;
      chain_stack_word = 1'b0;
      chain_grant_word = 1'b0;
      used0 = {LANE_COUNT_W{1'b0}};
      used1 = {LANE_COUNT_W{1'b0}};
      slot_base = {LANE_SEL_W{1'b0}};
      slot_step = fmt_68b_word ? 1 : FLIT_LANES;
      take0_word = {LANES{1'b0}};
      take1_word = {LANES{1'b0}};
      select0_word = {SELECT_W{1'b0}};
      select1_word = {SELECT_W{1'b0}};
      lane_base = 0;
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        slot_lane  = lane % `LK_LANES;
        take_index = lane[LANE_SEL_W-1:0];
        if (slot_lane == 0 || fmt_68b_word) begin
          eligible0 = allow0_word && (lanes0 > used0) &&
              !(restrict0_word && chain_payload_word && !chain_stack_word);
          eligible1 = allow1_word && (lanes1 > used1) &&
              !(restrict1_word && chain_payload_word && chain_stack_word);
          if (lane == 0) begin
            pick0 = (first == FIRST_STACK0);
            pick1 = (first == FIRST_STACK1);
          end else begin
            pick1 = eligible1 && (!eligible0 || !chain_grant_word);
            pick0 = eligible0 && !pick1;
          end
          if (pick0) begin
            take0_word[lane] = 1'b1;
            slot_base = used0[LANE_SEL_W-1:0];
            used0 = used0 + slot_step;
            chain_payload_word = 1'b1;
            chain_stack_word = 1'b0;
            chain_grant_word = 1'b0;
          end else if (pick1) begin
            take1_word[lane] = 1'b1;
            slot_base = used1[LANE_SEL_W-1:0];
            used1 = used1 + slot_step;
            chain_payload_word = 1'b1;
            chain_stack_word = 1'b1;
            chain_grant_word = 1'b1;
          end else begin
            chain_payload_word = 1'b0;
          end
          take_index = slot_base;
        end else begin
          take0_word[lane] = take0_word[lane-slot_lane];
          take1_word[lane] = take1_word[lane-slot_lane];
          take_index = slot_base + slot_lane[LANE_SEL_W-1:0];
        end
        for (source_lane = 0; source_lane <= lane; source_lane = source_lane + 1) begin
          if (take_index == source_lane[LANE_SEL_W-1:0]) begin
            select0_word[lane_base+source_lane] = take0_word[lane];
            select1_word[lane_base+source_lane] = take1_word[lane];
          end
        end
        lane_base = lane_base + lane + 1;
      end

      // Pop what was placed
      place_word = {
        select1_word,
        select0_word,
        (|take0_word) || (|take1_word),
        chain_grant_word,
        chain_stack_word,
        chain_payload_word,
        {{(COUNTS - 1) {1'b0}}, 1'b1} << used1,
        {{(COUNTS - 1) {1'b0}}, 1'b1} << used0,
        take1_word,
        take0_word
      };
    end
  endfunction

  // Place every pair of head counts
  // Every outcome of the placement is a constant for a given mode, first slot and pair of head
  // counts, so each bit of the table is an OR of mode one-hot bits.
  genvar count0;
  genvar count1;
  genvar mode;
  generate
    for (count0 = 0; count0 < COUNTS; count0 = count0 + 1) begin : g_count0
      for (count1 = 0; count1 < COUNTS; count1 = count1 + 1) begin : g_count1
        localparam [LANE_COUNT_W-1:0] COUNT0 = count0;
        localparam [LANE_COUNT_W-1:0] COUNT1 = count1;
        localparam ENTRY = count0 * COUNTS + count1;
        localparam KIND = (count0 > 0 ? 1 : 0) + (count1 > 0 ? 2 : 0);
        wire [PLACE_W-1:0] after_none  [0:MODES];
        wire [PLACE_W-1:0] after_stack0[0:MODES];
        wire [PLACE_W-1:0] after_stack1[0:MODES];
        wire [PLACE_W-1:0] outcome;

        // Look the outcome of each first slot up by the mode
        assign after_none[0]   = {PLACE_W{1'b0}};
        assign after_stack0[0] = {PLACE_W{1'b0}};
        assign after_stack1[0] = {PLACE_W{1'b0}};
        for (mode = 0; mode < MODES; mode = mode + 1) begin : g_mode
          localparam [MODE_W-1:0] MODE = mode;
          localparam [PLACE_W-1:0] NONE = place_word(
              COUNT0, COUNT1, FIRST_NONE, MODE[0], MODE[1], MODE[2], MODE[3], MODE[4]
          );
          localparam [PLACE_W-1:0] STACK0 = place_word(
              COUNT0, COUNT1, FIRST_STACK0, MODE[0], MODE[1], MODE[2], MODE[3], MODE[4]
          );
          localparam [PLACE_W-1:0] STACK1 = place_word(
              COUNT0, COUNT1, FIRST_STACK1, MODE[0], MODE[1], MODE[2], MODE[3], MODE[4]
          );

          assign after_none[mode+1] = after_none[mode] | ({PLACE_W{mode_onehot[mode]}} & NONE);
          assign after_stack0[mode+1] = after_stack0[mode] |
              ({PLACE_W{mode_onehot[mode]}} & STACK0);
          assign after_stack1[mode+1] = after_stack1[mode] |
              ({PLACE_W{mode_onehot[mode]}} & STACK1);
        end

        // Take the outcome of the first slot
        assign outcome = ({PLACE_W{first_none[KIND]}} & after_none[MODES]) |
            ({PLACE_W{first_stack0[KIND]}} & after_stack0[MODES]) |
            ({PLACE_W{first_stack1[KIND]}} & after_stack1[MODES]);
        assign place_table[ENTRY*PLACE_W+:PLACE_W] = outcome;
        assign select_table[ENTRY*ENTRY_W+:ENTRY_W] = outcome[PLACE_SELECT+:ENTRY_W];
      end
    end
  endgenerate

  // Pick the outcome of the head counts
  // Control picks from its own copy of the head counts, apart from the lane queues' own use of
  // the port's lane valids, for the same reason as the data slices.
  assign onehot0 = head_onehot0;
  assign onehot1 = head_onehot1;

  generate
    if (MODULES == 1) begin : g_pick
      integer index0;
      integer index1;

      always @* begin
        placed = {PLACE_W{1'b0}};
        for (index0 = 0; index0 < COUNTS; index0 = index0 + 1) begin
          for (index1 = 0; index1 < COUNTS; index1 = index1 + 1) begin
            placed = placed | ({PLACE_W{onehot0[index0] && onehot1[index1]}} &
                place_table[(index0*COUNTS+index1)*PLACE_W+:PLACE_W]);
          end
        end
      end
    end else begin : g_pair_pick
      // Decode the pair of head counts before the pick, as the data slices do
      // The pop counts take their own copy of the pairs, because they end at the lane queues'
      // occupancy, the latest path of the placement.
      (* dont_touch = "true" *)
      wire [COUNTS*COUNTS-1:0] pair;
      (* dont_touch = "true" *)
      wire [COUNTS*COUNTS-1:0] pop_pair;

      genvar pair0;
      genvar pair1;
      for (pair0 = 0; pair0 < COUNTS; pair0 = pair0 + 1) begin : g_pair0
        for (pair1 = 0; pair1 < COUNTS; pair1 = pair1 + 1) begin : g_pair1
          assign pair[pair0*COUNTS+pair1] = onehot0[pair0] && onehot1[pair1];
          assign pop_pair[pair0*COUNTS+pair1] = onehot0[pair0] && onehot1[pair1];
        end
      end

      // Pick each bit of the outcome with one OR over the pairs
      genvar place_bit;
      genvar entry;
      for (place_bit = 0; place_bit < PLACE_W; place_bit = place_bit + 1) begin : g_bit
        localparam POP_FIELD = (place_bit >= PLACE_POP0) && (place_bit < PLACE_POP0 + 2 * COUNTS);
        wire [COUNTS*COUNTS-1:0] column;

        for (entry = 0; entry < COUNTS * COUNTS; entry = entry + 1) begin : g_entry
          assign column[entry] = place_table[entry*PLACE_W+place_bit];
        end

        always @* begin
          placed[place_bit] = |((POP_FIELD ? pop_pair : pair) & column);
        end
      end
    end
  endgenerate

  assign take0 = placed[PLACE_TAKE0+:LANES];
  assign take1 = placed[PLACE_TAKE1+:LANES];
  assign pop0 = placed[PLACE_POP0+:COUNTS];
  assign pop1 = placed[PLACE_POP1+:COUNTS];
  assign chain_payload = placed[PLACE_PAYLOAD];
  assign chain_stack = placed[PLACE_STACK];
  assign chain_grant = placed[PLACE_GRANT];
  assign payload_ready = placed[PLACE_READY];

endmodule
