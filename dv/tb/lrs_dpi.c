/* CRC-32 for the testbench, from zlib */
#include <zlib.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Continue a running zlib CRC-32 over one byte. Start with 0; the value after
   the last byte is the FCS, sent least significant byte first. */
unsigned int lrs_crc32_byte(unsigned int crc, unsigned char value) {
  return (unsigned int)crc32(crc, &value, 1);
}

#ifdef __cplusplus
}
#endif
