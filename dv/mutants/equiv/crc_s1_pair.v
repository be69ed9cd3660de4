// CRC stage 1 in both uses
module crc_s1_pair (
    data,
    fmt,
    part_rx,
    part_tx
);
  `include "lk_defs.vh"

  input wire [`LK_DATA_W-1:0] data;
  input wire [`LK_FMT_W-1:0] fmt;
  output wire [`LK_CHUNKS*32-1:0] part_rx;
  output wire [`LK_CHUNKS*32-1:0] part_tx;

  lk_crc_s1 #(
      .COVER_RESERVED(1)
  ) u_rx (
      .data(data),
      .fmt (fmt),
      .part(part_rx)
  );

  lk_crc_s1 #(
      .COVER_RESERVED(0)
  ) u_tx (
      .data(data),
      .fmt (fmt),
      .part(part_tx)
  );
endmodule
