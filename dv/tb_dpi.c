/* Testbench CRC references */
#include <stdint.h>
#include <zlib.h>
#include "svdpi.h"

/* The longest vector any testbench passes is a 68B group of 272 bytes. The
   caller's vector must hold bytes offset..offset+len-1, because the width of
   the packed argument is not passed to C. */
#define TB_MAX_BYTES 272

#ifdef __cplusplus
extern "C" {
#endif

/* Copy bytes out of a packed vector, byte i = bits 8i+7..8i */
static void unpack_bytes(const svBitVecVal *vec, int offset, int len, unsigned char *out)
{
    for (int i = 0; i < len; i++) {
        int b = offset + i;
        out[i] = (unsigned char)((vec[b / 4] >> ((b % 4) * 8)) & 0xffu);
    }
}

/* CRC-32 of zlib over bytes offset..offset+len-1 */
unsigned int tb_crc32(const svBitVecVal *vec, int offset, int len)
{
    unsigned char buf[TB_MAX_BYTES];
    if (offset < 0 || len < 0 || offset + len > TB_MAX_BYTES)
        return 0xdeadbeefu;
    unpack_bytes(vec, offset, len, buf);
    return (unsigned int)crc32(0L, buf, (uInt)len);
}

/* CRC-16/CCITT-FALSE, polynomial 0x1021, MSB first, init 0xFFFF */
unsigned int tb_crc16(const svBitVecVal *vec, int offset, int len)
{
    unsigned char buf[TB_MAX_BYTES];
    unsigned int crc = 0xffffu;
    if (offset < 0 || len < 0 || offset + len > TB_MAX_BYTES)
        return 0x1deadu;
    unpack_bytes(vec, offset, len, buf);
    for (int i = 0; i < len; i++) {
        crc ^= (unsigned int)buf[i] << 8;
        for (int k = 0; k < 8; k++)
            crc = (crc & 0x8000u) ? ((crc << 1) ^ 0x1021u) : (crc << 1);
        crc &= 0xffffu;
    }
    return crc;
}

#ifdef __cplusplus
}
#endif
