#include "kmap_pcap.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define KP_MAX_FILES 16
#define KP_MAGIC_US 0xA1B2C3D4u
#define KP_MAGIC_NS 0xA1B23C4Du
#define KP_SNAPLEN 65535u
#define KP_LINK_ETHERNET 1u

enum kp_kind { KP_FREE, KP_PCAP_IN, KP_PCAP_OUT, KP_SIDE };

struct kp_file {
    enum kp_kind kind;
    FILE *fp;
    int swapped;
    int nanosec;
};

static struct kp_file kp_files[KP_MAX_FILES];

static int kp_alloc(FILE *fp, enum kp_kind kind)
{
    for (int h = 0; h < KP_MAX_FILES; h++) {
        if (kp_files[h].kind == KP_FREE) {
            kp_files[h].kind = kind;
            kp_files[h].fp = fp;
            kp_files[h].swapped = 0;
            kp_files[h].nanosec = 0;
            return h;
        }
    }
    fclose(fp);
    return -1;
}

static struct kp_file *kp_get(int h, enum kp_kind kind)
{
    if (h < 0 || h >= KP_MAX_FILES || kp_files[h].kind != kind)
        return NULL;
    return &kp_files[h];
}

static uint32_t kp_swap32(uint32_t v)
{
    return (v >> 24) | ((v >> 8) & 0xFF00u) | ((v << 8) & 0xFF0000u) | (v << 24);
}

static void kp_put32(unsigned char *p, uint32_t v)
{
    p[0] = v & 0xFF;
    p[1] = (v >> 8) & 0xFF;
    p[2] = (v >> 16) & 0xFF;
    p[3] = v >> 24;
}

static void kp_put16(unsigned char *p, uint32_t v)
{
    p[0] = v & 0xFF;
    p[1] = (v >> 8) & 0xFF;
}

int kp_open_read(const char *path)
{
    FILE *fp = fopen(path, "rb");
    unsigned char head[24];
    uint32_t magic;
    int h;

    if (fp == NULL)
        return -1;
    if (fread(head, 1, sizeof head, fp) != sizeof head) {
        fclose(fp);
        return -1;
    }
    memcpy(&magic, head, 4);
    h = kp_alloc(fp, KP_PCAP_IN);
    if (h < 0)
        return -1;
    if (magic == KP_MAGIC_US || magic == KP_MAGIC_NS) {
        kp_files[h].nanosec = magic == KP_MAGIC_NS;
    } else if (kp_swap32(magic) == KP_MAGIC_US || kp_swap32(magic) == KP_MAGIC_NS) {
        kp_files[h].swapped = 1;
        kp_files[h].nanosec = kp_swap32(magic) == KP_MAGIC_NS;
    } else {
        kp_close(h);
        return -1;
    }
    return h;
}

int kp_read(int h, unsigned char *buf, int max, int *len, long long *ts_ns)
{
    struct kp_file *f = kp_get(h, KP_PCAP_IN);
    uint32_t rec[4];
    uint32_t keep;

    *len = 0;
    *ts_ns = 0;
    if (f == NULL)
        return -1;
    if (fread(rec, 4, 4, f->fp) != 4)
        return 0;
    if (f->swapped)
        for (int i = 0; i < 4; i++)
            rec[i] = kp_swap32(rec[i]);
    keep = rec[2] < (uint32_t)max ? rec[2] : (uint32_t)max;
    if (fread(buf, 1, keep, f->fp) != keep)
        return -1;
    if (rec[2] > keep && fseek(f->fp, rec[2] - keep, SEEK_CUR) != 0)
        return -1;
    *len = (int)rec[2];
    *ts_ns = (long long)rec[0] * 1000000000LL + (long long)rec[1] * (f->nanosec ? 1 : 1000);
    return 1;
}

int kp_open_write(const char *path)
{
    FILE *fp = fopen(path, "wb");
    unsigned char head[24];

    if (fp == NULL)
        return -1;
    kp_put32(head, KP_MAGIC_NS);
    kp_put16(head + 4, 2);
    kp_put16(head + 6, 4);
    kp_put32(head + 8, 0);
    kp_put32(head + 12, 0);
    kp_put32(head + 16, KP_SNAPLEN);
    kp_put32(head + 20, KP_LINK_ETHERNET);
    if (fwrite(head, 1, sizeof head, fp) != sizeof head) {
        fclose(fp);
        return -1;
    }
    return kp_alloc(fp, KP_PCAP_OUT);
}

void kp_write(int h, const unsigned char *buf, int len, long long ts_ns)
{
    struct kp_file *f = kp_get(h, KP_PCAP_OUT);
    unsigned char rec[16];

    if (f == NULL || len < 0)
        return;
    if (ts_ns < 0)
        ts_ns = 0;
    kp_put32(rec, (uint32_t)(ts_ns / 1000000000LL));
    kp_put32(rec + 4, (uint32_t)(ts_ns % 1000000000LL));
    kp_put32(rec + 8, (uint32_t)len);
    kp_put32(rec + 12, (uint32_t)len);
    fwrite(rec, 1, sizeof rec, f->fp);
    fwrite(buf, 1, (size_t)len, f->fp);
    fflush(f->fp);
}

int kp_side_open(const char *path)
{
    FILE *fp = fopen(path, "r");

    if (fp == NULL)
        return -1;
    return kp_alloc(fp, KP_SIDE);
}

int kp_side_read(int h, long long *v0, long long *v1, long long *v2, long long *v3)
{
    struct kp_file *f = kp_get(h, KP_SIDE);
    long long *out[4] = {v0, v1, v2, v3};
    char line[512];

    for (int i = 0; i < 4; i++)
        *out[i] = 0;
    if (f == NULL)
        return -1;
    while (fgets(line, sizeof line, f->fp) != NULL) {
        char *at = line;
        int count = 0;

        while (count < 4) {
            char *end;
            long long value = strtoll(at, &end, 0);

            if (end == at)
                break;
            *out[count++] = value;
            at = end;
        }
        if (count > 0)
            return count;
    }
    return -1;
}

void kp_close(int h)
{
    if (h < 0 || h >= KP_MAX_FILES || kp_files[h].kind == KP_FREE)
        return;
    fclose(kp_files[h].fp);
    kp_files[h].kind = KP_FREE;
    kp_files[h].fp = NULL;
}
