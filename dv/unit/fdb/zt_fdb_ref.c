// =============================================================================
// zt_fdb_ref.c : reference set index of a forwarding key
// =============================================================================

#include <stdint.h>
#include <zlib.h>

// The simulator builds this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// Key bytes in wire order: DA[0..5], then the VID high and low bytes
unsigned int zt_ref_set(uint64_t mac, unsigned int vid)
{
    unsigned char key[8];
    int           i;

    for (i = 0; i < 6; i++) {
        key[i] = (unsigned char)(mac >> (40 - 8 * i));
    }
    key[6] = (unsigned char)((vid >> 8) & 0x0F);
    key[7] = (unsigned char)(vid & 0xFF);

    return (unsigned int)(crc32(0L, key, 8) & 0x3FF);
}

// Known check value of the CRC, to catch a broken zlib binding
unsigned int zt_ref_check(void)
{
    static const unsigned char text[] = "123456789";

    return crc32(0L, text, 9) == 0xCBF43926UL;
}

#ifdef __cplusplus
}
#endif
