#ifndef KMAP_PCAP_H
#define KMAP_PCAP_H

#ifdef __cplusplus
extern "C" {
#endif

/* classic pcap files, microsecond or nanosecond, either byte order on read */
int kp_open_read(const char *path);
int kp_read(int h, unsigned char *buf, int max, int *len, long long *ts_ns);
int kp_open_write(const char *path);
void kp_write(int h, const unsigned char *buf, int len, long long ts_ns);

/*
 * Sidecar text files hold one frame per line as whitespace-separated
 * integers (decimal, or hex with 0x). kp_side_read returns the number of
 * values on the next non-empty line, unused outputs zero, or -1 at the end.
 */
int kp_side_open(const char *path);
int kp_side_read(int h, long long *v0, long long *v1, long long *v2, long long *v3);

void kp_close(int h);

#ifdef __cplusplus
}
#endif

#endif
