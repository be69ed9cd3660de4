// Transmit retry data slice

module lk_txretry_slice (
    clk,
    t1_valid,
    t1_data,
    hold,
    fmt,
    unit_phase,
    load_t2,
    emit_nop,
    retry_on_load,
    next_seq_load,
    una_load,
    rp_ptr_load,
    ram_room,
    read_on,
    seq_unit_ready,
    seq_skip_ready,
    seq_trail_ready,
    t2_data,
    t2_crc_part
);

  `include "lk_defs.vh"

  localparam DATA_W = `LK_DATA_W;
  localparam PART_W = `LK_CHUNKS * 32;
  localparam AW = `LK_RAM_AW;
  localparam DEPTH = `LK_WIN_UNITS;

  // RAM wrappers of the slice, each with its own address registers
  localparam PORTS = 4;
  localparam PORT_W = DATA_W / PORTS;

  input wire clk;
  input wire t1_valid;
  input wire [DATA_W-1:0] t1_data;
  input wire hold;
  input wire [`LK_FMT_W-1:0] fmt;
  input wire unit_phase;
  input wire load_t2;
  input wire emit_nop;
  input wire retry_on_load;
  input wire [AW-1:0] next_seq_load;
  input wire [AW-1:0] una_load;
  input wire [AW-1:0] rp_ptr_load;
  input wire ram_room;
  input wire read_on;
  input wire seq_unit_ready;
  input wire seq_skip_ready;
  input wire seq_trail_ready;
  output wire [DATA_W-1:0] t2_data;
  output wire [PART_W-1:0] t2_crc_part;

  wire [DATA_W-1:0] ram_rdata;
  wire [DATA_W-1:0] sel_data;
  wire [PART_W-1:0] sel_crc_part;

  reg [DATA_W-1:0] t2_data_reg;
  reg [PART_W-1:0] t2_crc_part_reg;
  reg t2_blank_reg;

  // Store and read the replay RAM, one port at a time
  // Each wrapper's address and enables come from copies of the window numbers
  // and of the retry flag, kept apart from the control's registers and from
  // each other, so that every net to the macro pins has a driver of its own.
  // One shared net to all macros missed the clock. Hold and the T1 valid
  // enter in the last gates, and the copies need no reset of their own
  // because the control folds its resets into the loads.
  genvar port;

  generate
    for (port = 0; port < PORTS; port = port + 1) begin : g_port
      (* keep *) reg retry_on_reg;
      (* keep *) reg [AW-1:0] next_seq_reg;
      (* keep *) reg [AW-1:0] una_reg;
      (* keep *) reg [AW-1:0] rp_ptr_reg;

      wire write_ok;
      wire [AW-1:0] take_addr;
      wire [AW-1:0] seq_addr;
      wire ram_we;
      wire ram_rd;
      wire ram_ce;
      wire [AW-1:0] ram_addr;

      always @(posedge clk) begin
        retry_on_reg <= retry_on_load;
        next_seq_reg <= next_seq_load;
        una_reg      <= una_load;
        rp_ptr_reg   <= rp_ptr_load;
      end

      // Pick the entry of a taken word or of the sequencer
      assign write_ok = !hold && retry_on_reg && ram_room;
      assign take_addr = write_ok ? next_seq_reg : rp_ptr_reg;
      assign seq_addr = hold ? rp_ptr_reg : seq_skip_ready ? una_reg :
          seq_unit_ready ? rp_ptr_reg + 1'b1 : rp_ptr_reg;

      assign ram_we = t1_valid && write_ok;
      assign ram_rd = read_on && (t1_valid ? !write_ok : (hold || !seq_trail_ready));
      assign ram_ce = ram_we || ram_rd;
      assign ram_addr = t1_valid ? take_addr : seq_addr;

      lk_ram_1p #(
          .DEPTH (DEPTH),
          .WIDTH (PORT_W),
          .ADDR_W(AW)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(t1_data[port*PORT_W+:PORT_W]),
          .rdata(ram_rdata[port*PORT_W+:PORT_W])
      );
    end
  endgenerate

  // Select the word for T2 and start its CRC
  // The sequencer's NOP decision comes from the replay pointer late in the
  // cycle, so it clears the word and its CRC part behind the T2 flops instead
  // of steering the data into it. The CRC part of a zero word is zero. The
  // arbiter issues no word while a replay runs and the leading NOP waits for
  // an empty T1, so T1 is empty in the unit phase. The phase flop therefore
  // picks the data, which keeps the late T1 valid off the CRC inputs.
  assign sel_data = unit_phase ? ram_rdata : t1_data;

  lk_crc_s1 #(
      .COVER_RESERVED(0)
  ) u_crc_s1 (
      .data(sel_data),
      .fmt (fmt),
      .part(sel_crc_part)
  );

  // Load the T2 word
  // A flag loaded with the word clears a NOP word at the outputs, so the
  // NOP decision drives one flop and not every data and CRC bit.
  always @(posedge clk) begin
    if (load_t2) begin
      t2_data_reg     <= sel_data;
      t2_crc_part_reg <= sel_crc_part;
      t2_blank_reg    <= emit_nop;
    end
  end

  assign t2_data = t2_data_reg & {DATA_W{!t2_blank_reg}};
  assign t2_crc_part = t2_crc_part_reg & {PART_W{!t2_blank_reg}};

endmodule
