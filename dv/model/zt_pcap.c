/* ============================================================================
 * zt_pcap.c : pcap writer for egress PTP frames
 * ============================================================================ */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "zt_model_ptp.h"

#define ZT_PCAP_FILES       8
#define ZT_PCAP_NS_MAGIC    0xA1B23C4Du
#define ZT_PCAP_ETHERNET    1u
#define ZT_PCAP_SNAPLEN     65535u

typedef struct {
    FILE    *capture;
    FILE    *expect;
    unsigned frames;
} pcap_zt_pcap_t;

static pcap_zt_pcap_t pcap_files[ZT_PCAP_FILES];

static void pcap_put32(FILE *file, uint32_t value)
{
    fwrite(&value, 4, 1, file);
}

static void pcap_put16(FILE *file, uint16_t value)
{
    fwrite(&value, 2, 1, file);
}

/* ----------------------------------------------------------------------------
 * Open, one capture and one side file of expected values
 * ---------------------------------------------------------------------------- */

int zt_pcap_open(const char *path)
{
    int handle = -1;
    for (int i = 0; i < ZT_PCAP_FILES; i++) {
        if (!pcap_files[i].capture) {
            handle = i;
            break;
        }
    }
    if (handle < 0)
        return -1;

    char side[1024];
    snprintf(side, sizeof(side), "%s.exp", path);
    pcap_files[handle].capture = fopen(path, "wb");
    pcap_files[handle].expect  = fopen(side, "w");
    pcap_files[handle].frames  = 0;
    if (!pcap_files[handle].capture || !pcap_files[handle].expect) {
        if (pcap_files[handle].capture)
            fclose(pcap_files[handle].capture);
        if (pcap_files[handle].expect)
            fclose(pcap_files[handle].expect);
        pcap_files[handle].capture = NULL;
        pcap_files[handle].expect  = NULL;
        return -1;
    }

    /* Host byte order, as the magic tells the reader */
    pcap_put32(pcap_files[handle].capture, ZT_PCAP_NS_MAGIC);
    pcap_put16(pcap_files[handle].capture, 2);
    pcap_put16(pcap_files[handle].capture, 4);
    pcap_put32(pcap_files[handle].capture, 0);
    pcap_put32(pcap_files[handle].capture, 0);
    pcap_put32(pcap_files[handle].capture, ZT_PCAP_SNAPLEN);
    pcap_put32(pcap_files[handle].capture, ZT_PCAP_ETHERNET);

    fprintf(pcap_files[handle].expect,
            "# frame port msg_type sequence action expected_units seen_units fcs udp\n");
    return handle;
}

/* ----------------------------------------------------------------------------
 * One egress frame with FCS, its egress time and the model's expectation
 *
 * fcs: 1 good, 2 inverted. udp: 0 none, 1 valid, 2 zero.
 * ---------------------------------------------------------------------------- */

void zt_pcap_write(int handle, const unsigned char *frame, int len, long long time_ps, int port,
                   int msg_type, int sequence_id, int action, long long expected_units,
                   long long seen_units, int fcs, int udp)
{
    if (handle < 0 || handle >= ZT_PCAP_FILES || !pcap_files[handle].capture)
        return;

    pcap_zt_pcap_t *file   = &pcap_files[handle];
    long long time_ns = time_ps / 1000;

    pcap_put32(file->capture, (uint32_t)(time_ns / 1000000000LL));
    pcap_put32(file->capture, (uint32_t)(time_ns % 1000000000LL));
    pcap_put32(file->capture, (uint32_t)len);
    pcap_put32(file->capture, (uint32_t)len);
    fwrite(frame, 1, (size_t)len, file->capture);

    file->frames++;
    fprintf(file->expect, "%u %d %d %d %d %lld %lld %d %d\n", file->frames, port, msg_type,
            sequence_id, action, expected_units, seen_units, fcs, udp);
}

void zt_pcap_close(int handle)
{
    if (handle < 0 || handle >= ZT_PCAP_FILES || !pcap_files[handle].capture)
        return;
    fclose(pcap_files[handle].capture);
    fclose(pcap_files[handle].expect);
    pcap_files[handle].capture = NULL;
    pcap_files[handle].expect  = NULL;
}
