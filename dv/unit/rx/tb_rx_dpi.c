/* Reference CRCs for the receive unit testbench */

#include <stdint.h>
#include <zlib.h>

#include "svdpi.h"

#define TB_RX_MAX_BYTES 272

#ifdef __cplusplus
extern "C" {
#endif

/* Copy bytes out of a packed SystemVerilog vector, byte i at bits 8i+7:8i */
static void tb_rx_unpack(const svBitVecVal *vec, int offset, int len, unsigned char *buf) {
  for (int i = 0; i < len; i++) {
    int pos = offset + i;
    buf[i] = (unsigned char)(vec[pos / 4] >> (8 * (pos % 4)));
  }
}

/* CRC-32 as zlib computes it */
int tb_rx_crc32(const svBitVecVal *data, int offset, int len) {
  unsigned char buf[TB_RX_MAX_BYTES];
  if (offset < 0 || len < 0 || offset + len > TB_RX_MAX_BYTES) return 0;
  tb_rx_unpack(data, offset, len, buf);
  return (int)crc32(0L, buf, (uInt)len);
}

/* CRC-16/CCITT-FALSE: poly 0x1021, init 0xFFFF, MSB first, no final XOR */
int tb_rx_crc16(const svBitVecVal *data, int offset, int len) {
  unsigned char buf[TB_RX_MAX_BYTES];
  uint16_t crc = 0xFFFF;
  if (offset < 0 || len < 0 || offset + len > TB_RX_MAX_BYTES) return 0;
  tb_rx_unpack(data, offset, len, buf);
  for (int i = 0; i < len; i++) {
    crc ^= (uint16_t)(buf[i] << 8);
    for (int k = 0; k < 8; k++) crc = (crc & 0x8000) ? (uint16_t)((crc << 1) ^ 0x1021) : (uint16_t)(crc << 1);
  }
  return crc;
}

#ifdef __cplusplus
}
#endif
