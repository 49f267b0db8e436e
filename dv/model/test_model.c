#include <stdio.h>
#include <string.h>

#include "kmap_model.h"

static int passed;
static int failed;

static void check(int ok, const char *what)
{
    if (ok) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s\n", what);
    }
}

static void check_value(unsigned int got, unsigned int want, const char *what)
{
    if (got == want) {
        passed++;
    } else {
        failed++;
        printf("FAIL %s: got 0x%08x, want 0x%08x\n", what, got, want);
    }
}

/* bus helpers */

static void wr(int addr, unsigned int data)
{
    int resp = km_axil_write(addr, (int)data);
    if (resp != 0) {
        failed++;
        printf("FAIL write 0x%04x answered %d\n", addr, resp);
    }
}

static unsigned int rd(int addr)
{
    int data = 0;
    int resp = km_axil_read(addr, &data);
    if (resp != 0) {
        failed++;
        printf("FAIL read 0x%04x answered %d\n", addr, resp);
    }
    return (unsigned int)data;
}

#define STAGE(s, off) (0x4000 + 0x1000 * (s) + (off))
#define CMD(tgt, op, view, stage, unit, index) \
    ((tgt) | ((op) << 3) | ((view) << 5) | ((stage) << 6) | ((unit) << 9) | ((index) << 12))

static void staging(const unsigned int *words, int count)
{
    int i;
    for (i = 0; i < 24; i++)
        wr(0x040 + 4 * i, i < count ? words[i] : 0);
}

static void command(unsigned int value)
{
    wr(0x010, value);
}

/* crc by long division over a message given most significant bit first */
static unsigned int crc_divide(const unsigned char *msg_bits, int nbits, unsigned int poly, unsigned int init)
{
    unsigned char dividend[32 + 256];
    int total = nbits + 32;
    int i;
    int j;
    unsigned int remainder = 0;

    memset(dividend, 0, sizeof(dividend));
    for (i = 0; i < 32; i++)
        dividend[i] = (unsigned char)((init >> (31 - i)) & 1u);
    for (i = 0; i < nbits; i++)
        dividend[i] ^= msg_bits[i];

    for (i = 0; i < nbits; i++) {
        if (!dividend[i])
            continue;
        dividend[i] = 0;
        for (j = 0; j < 32; j++)
            dividend[i + 1 + j] ^= (unsigned char)((poly >> (31 - j)) & 1u);
    }
    for (i = nbits; i < total; i++)
        remainder = (remainder << 1) | dividend[i];
    return remainder;
}

static unsigned int crc_key(const unsigned char *key, unsigned int poly, unsigned int seed)
{
    unsigned char bits[128];
    int i;

    for (i = 0; i < 128; i++)
        bits[i] = (unsigned char)((key[(127 - i) >> 3] >> ((127 - i) & 7)) & 1u);
    return crc_divide(bits, 128, poly, seed);
}

static void test_crc(void)
{
    static const unsigned int polys[4] = {0x04C11DB7u, 0x1EDC6F41u, 0x741B8CD7u, 0x814141ABu};
    static const char text[] = "123456789";
    unsigned char bits[72];
    unsigned char key[16];
    unsigned int seed = 0;
    int i;
    int p;
    int trial;
    int agree = 1;

    /* long division against the published crc-32/mpeg-2 check value */
    for (i = 0; i < 72; i++)
        bits[i] = (unsigned char)((text[i >> 3] >> (7 - (i & 7))) & 1);
    check_value(crc_divide(bits, 72, polys[0], 0xFFFFFFFFu), 0x0376E6E7u, "crc long division check value");

    for (i = 0; i < 16; i++)
        key[i] = (unsigned char)i;
    check_value(km_crc128(key, 0, 0xFFFFFFFFu), 0x841F9BB8u, "crc-32 of key 00..0f");
    memset(key, 0, sizeof(key));
    check_value(km_crc128(key, 2, 0), 0, "crc of zero key and seed");

    for (trial = 0; trial < 64; trial++) {
        for (i = 0; i < 16; i++)
            key[i] = (unsigned char)(trial * 37 + i * 101 + (i * i) * 7);
        seed = seed * 1103515245u + 12345u;
        for (p = 0; p < 4; p++)
            if (km_crc128(key, p, seed) != crc_key(key, polys[p], seed))
                agree = 0;
    }
    check(agree, "crc of 64 keys under four polynomials against long division");
}

/* secded */

static void flip(unsigned int *word, int bit)
{
    word[bit >> 5] ^= 1u << (bit & 31);
}

static void test_secded_width(int instr)
{
    int nbits = instr ? 523 : 192;
    int dwords = instr ? 16 : 6;
    unsigned int data[16];
    unsigned int word[17];
    unsigned int bad[17];
    unsigned int out[17];
    int singles = 1;
    int doubles = 1;
    int i;
    int j;
    int step = instr ? 7 : 1;

    memset(data, 0, sizeof(data));
    for (i = 0; i < dwords; i++)
        data[i] = 0x9E3779B9u * (unsigned int)(i + 3);
    if (!instr)
        data[5] &= 0x7FFFFFu;
    km_secded_encode(instr, data, word);

    memset(out, 0, sizeof(out));
    check(km_secded_decode(instr, word, out) == 0 && memcmp(out, data, (size_t)dwords * 4) == 0,
          instr ? "instruction word decodes clean" : "memory word decodes clean");

    for (i = 0; i < nbits; i++) {
        memcpy(bad, word, sizeof(bad));
        flip(bad, i);
        if (km_secded_decode(instr, bad, out) != 1 || memcmp(out, data, (size_t)dwords * 4) != 0)
            singles = 0;
    }
    check(singles, instr ? "instruction word corrects every single flip" : "memory word corrects every single flip");

    for (i = 0; i < nbits; i += step)
        for (j = i + 1; j < nbits; j++) {
            memcpy(bad, word, sizeof(bad));
            flip(bad, i);
            flip(bad, j);
            if (km_secded_decode(instr, bad, out) != 2)
                doubles = 0;
        }
    check(doubles, instr ? "instruction word flags double flips" : "memory word flags every double flip");
}

static void test_secded(void)
{
    unsigned int data[16];
    unsigned int word[17];

    /* data bit 0 sits at position 3, so check bits 0 and 1 and the parity bit */
    memset(data, 0, sizeof(data));
    data[0] = 1;
    km_secded_encode(0, data, word);
    check_value(word[0], 1, "memory code of bit 0, data");
    check_value(word[5], (1u << 23) | (1u << 24) | (1u << 31), "memory code of bit 0, check bits 183 184 191");

    /* data bit 1 sits at position 5, check bits 0 and 2 */
    data[0] = 2;
    km_secded_encode(0, data, word);
    check_value(word[5], (1u << 23) | (1u << 25) | (1u << 31), "memory code of bit 1");

    data[0] = 1;
    km_secded_encode(1, data, word);
    check_value(word[16], (1u << 0) | (1u << 1) | (1u << 10), "instruction code of bit 0, check bits 512 513 522");

    /* data bits 0 and 1 cancel in check bit 0 */
    data[0] = 3;
    km_secded_encode(1, data, word);
    check_value(word[16], (1u << 1) | (1u << 2), "instruction code of bits 0 and 1");

    test_secded_width(0);
    test_secded_width(1);
}

/* program */

static const unsigned char frame[64] = {
    0x00, 0x11, 0x22, 0x33, 0x44, 0x55, 0x66, 0x77, 0x88, 0x99, 0xaa, 0xbb, 0x08, 0x00,
    0x45, 0x00, 0x00, 0x73, 0x00, 0x00, 0x40, 0x00, 0x40, 0x11, 0xb8, 0x61,
    0xc0, 0xa8, 0x00, 0x01, 0xc0, 0xa8, 0x00, 0xc7,
    0xa0, 0xa1, 0xa2, 0xa3, 0xa4, 0xa5, 0xa6, 0xa7, 0xa8, 0xa9, 0xaa, 0xab, 0xac, 0xad, 0xae, 0xaf,
    0xb0, 0xb1, 0xb2, 0xb3, 0xb4, 0xb5, 0xb6, 0xb7, 0xb8, 0xb9, 0xba, 0xbb, 0xbc, 0xbd};

static unsigned int fmap(int meta, int hdr, int off)
{
    return 1u | ((unsigned int)meta << 1) | ((unsigned int)hdr << 2) | ((unsigned int)off << 8);
}

static unsigned int opslot(int dst, int opc, int a, int kind, int b)
{
    return (1u << 23) | ((unsigned int)dst << 16) | ((unsigned int)opc << 12) | ((unsigned int)a << 7) |
           ((unsigned int)kind << 5) | (unsigned int)b;
}

static void put_slot(unsigned int *instr, int k, unsigned int slot)
{
    int bit;
    for (bit = 0; bit < 24; bit++)
        if ((slot >> bit) & 1u)
            instr[(24 * k + bit) >> 5] |= 1u << ((24 * k + bit) & 31);
}

static void write_def_instr(int stage, const unsigned int *instr)
{
    int i;
    for (i = 0; i < 16; i++)
        wr(STAGE(stage, 0x140 + 4 * i), instr[i]);
}

static unsigned int way_index;

static void load_program(void)
{
    unsigned int words[24];
    unsigned int instr[16];
    unsigned char key[16];

    /* parser */
    wr(0x1000, 0u | (12u << 8));
    wr(0x1008, 1u << 1);
    wr(0x1040, 14u | (20u << 8));
    wr(0x1100 + 4 * 66, fmap(0, 0, 0));
    wr(0x1100 + 4 * 67, fmap(0, 0, 4));
    wr(0x1100 + 4 * 68, fmap(0, 0, 8));
    wr(0x1100 + 4 * 33, fmap(0, 0, 12));
    wr(0x1100 + 4 * 69, fmap(0, 1, 0));
    wr(0x1100 + 4 * 70, fmap(0, 1, 4));
    wr(0x1100 + 4 * 0, fmap(0, 1, 8));
    wr(0x1100 + 4 * 1, fmap(0, 1, 9));
    wr(0x1100 + 4 * 32, fmap(0, 1, 10));
    wr(0x1100 + 4 * 64, fmap(0, 1, 12));
    wr(0x1100 + 4 * 65, fmap(0, 1, 16));
    wr(0x1100 + 4 * 34, fmap(1, 0, 1));
    wr(0x1100 + 4 * 2, fmap(1, 0, 0));
    wr(0x1100 + 4 * 76, fmap(1, 0, 7));

    /* ethernet, then ipv4 on type 0x0800 */
    memset(words, 0, sizeof(words));
    words[0] = 0;
    words[1] = 0x08000000u;
    words[2] = 0xFF;
    words[3] = 0xFFFF0000u;
    words[4] = 1u | (0u << 8) | (1u << 13) | (1u << 15);
    staging(words, 5);
    command(CMD(3, 1, 0, 0, 0, 0));
    words[0] = 1;
    words[1] = 0;
    words[2] = 0xFF;
    words[3] = 0;
    words[4] = 2u | (1u << 8) | (1u << 13) | (1u << 14) | (1u << 15);
    staging(words, 5);
    command(CMD(3, 1, 0, 1, 1, 0));

    /* deparser */
    wr(0x2000, 1);
    wr(0x2040, 0x80u | ((0x80u | 1u) << 8));
    wr(0x2080, 0x80u | 3u);
    wr(0x2088, 0x80u | 3u);

    /* stage 0, default action decrements ttl */
    wr(STAGE(0, 0x100), 0);
    wr(STAGE(0, 0x120), 1);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(0, 3, 0, 3, 1));
    write_def_instr(0, instr);

    /* stage 1, exact table on the ipv4 source address */
    wr(STAGE(1, 0x100), 2);
    wr(STAGE(1, 0x104), 1u << 2);
    wr(STAGE(1, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(1, 0x004), 0xFFFFFFFFu);
    wr(STAGE(1, 0x008), 0xFFFFFFFFu);
    wr(STAGE(1, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(1, 0x020), 0);
    wr(STAGE(1, 0x024), 0xFFFFFFFFu);
    wr(STAGE(1, 0x028), 1);
    wr(STAGE(1, 0x02C), 0x12345678u);
    wr(STAGE(1, 0x200), 1u | (2u << 4) | (5u << 8) | (1u << 12));
    wr(STAGE(1, 0x204), 4);
    wr(STAGE(1, 0x300 + 4 * 3), 2u | (1u << 4));
    wr(STAGE(1, 0x120), 8);

    memset(key, 0, sizeof(key));
    key[0] = 0x01;
    key[1] = 0x00;
    key[2] = 0xa8;
    key[3] = 0xc0;
    way_index = crc_key(key, 0x1EDC6F41u, 0x12345678u) & 0x1FFu;
    memset(words, 0, sizeof(words));
    words[0] = 0xC0A80001u;
    words[1] = 0x55555555u;
    words[4] = 7;
    words[5] = (1u << 16) | (3u << 17);
    staging(words, 6);
    command(CMD(0, 1, 0, 1, 1, way_index));

    memset(words, 0, sizeof(words));
    words[0] = 0xDEADBEEFu;
    words[1] = 0x11223344u;
    staging(words, 4);
    command(CMD(0, 1, 0, 1, 2, 7));

    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(65, 0, 0, 1, 0));
    staging(instr, 16);
    command(CMD(1, 1, 0, 1, 0, 3));

    /* stage 2, one operation of each class in the default action */
    wr(STAGE(2, 0x100), 0);
    wr(STAGE(2, 0x120), 3);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(3, 0, 0, 2, 1));
    put_slot(instr, 1, opslot(35, 1, 1, 0, 0));
    put_slot(instr, 2, opslot(71, 2, 0, 0, 1));
    put_slot(instr, 3, opslot(4, 3, 1, 3, 0x12));
    put_slot(instr, 4, opslot(36, 4, 0, 2, 0));
    put_slot(instr, 5, opslot(37, 5, 1, 3, 5));
    put_slot(instr, 6, opslot(72, 6, 0, 2, 1));
    put_slot(instr, 7, opslot(38, 7, 1, 3, 4));
    put_slot(instr, 8, opslot(73, 8, 0, 3, 31));
    put_slot(instr, 9, opslot(5, 0, 0, 3, 0x1E));
    put_slot(instr, 10, opslot(6, 9, 0, 3, 0x1F));
    put_slot(instr, 11, opslot(74, 10, 0, 0, 1));
    put_slot(instr, 12, opslot(39, 11, 1, 3, 7));
    put_slot(instr, 13, opslot(40, 11, 9, 3, 7));
    put_slot(instr, 14, opslot(3, 0, 0, 3, 1));
    instr[12] = 0x0000F00Fu;
    instr[13] = 0x89ABCDEFu;
    write_def_instr(2, instr);

    /* stage 3, action data past the word, shifts, header valid masks */
    wr(STAGE(3, 0x100), 0);
    wr(STAGE(3, 0x120), 8);
    wr(STAGE(3, 0x18C), 0xBBAA0000u);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(75, 0, 0, 1, 14));
    put_slot(instr, 1, opslot(5, 7, 5, 3, 8));
    put_slot(instr, 2, opslot(8, 8, 5, 3, 1));
    put_slot(instr, 3, opslot(42, 2, 0, 2, 0));
    put_slot(instr, 4, opslot(7, 0, 0, 1, 15));
    instr[12] = 0x0000A000u;
    instr[14] = 1u << 5;
    instr[15] = 1u << 4;
    write_def_instr(3, instr);
}

static unsigned int cont(const unsigned int *phv, int c)
{
    int base;
    int width;
    unsigned int value = 0;
    int i;

    if (c < 32) {
        base = c;
        width = 1;
    } else if (c < 64) {
        base = 32 + 2 * (c - 32);
        width = 2;
    } else {
        base = 96 + 4 * (c - 64);
        width = 4;
    }
    for (i = width - 1; i >= 0; i--)
        value = (value << 8) | ((phv[(base + i) >> 2] >> (8 * ((base + i) & 3))) & 0xFFu);
    return value;
}

static unsigned int ipv4_full_checksum(const unsigned char *ip)
{
    unsigned long sum = 0;
    int i;

    for (i = 0; i < 20; i += 2)
        if (i != 10)
            sum += ((unsigned long)ip[i] << 8) | ip[i + 1];
    while (sum >> 16)
        sum = (sum & 0xFFFF) + (sum >> 16);
    return (unsigned int)(~sum & 0xFFFF);
}

static void test_registers(void)
{
    int data;

    check_value(rd(0x000), 0x4B4D4150u, "ID");
    check_value(rd(0x004), 0x00010000u, "VERSION");
    check_value(rd(0x008), 0x1u, "STATUS after reset");
    check_value(rd(STAGE(5, 0x100)), 1, "SEQ_CTRL resets to bypass");
    check_value(rd(STAGE(5, 0x900)), 1, "SEQ_CTRL active view resets to bypass");
    check(km_axil_read(0x0300, &data) == 2 && data == 0, "unmapped read answers SLVERR with zero");
    check(km_axil_write(0x0000, 5) == 2, "write to ID answers SLVERR");
    check(km_axil_write(0x1800, 5) == 2, "write to an active view answers SLVERR");
    check(km_axil_write(0xC000, 5) == 2, "write past the stage regions answers SLVERR");
    wr(0x1100, 0xFFFFFFFFu);
    check_value(rd(0x1100), 0x7F7Fu, "PRS_FMAP keeps its fields only");
    check_value(rd(0x1900), 0, "active view unchanged by a shadow write");
    wr(0x1100, 0);
    check(km_axil_write(0x010, CMD(7, 0, 0, 0, 0, 0)) == 2, "target 7 refused");
    check_value(rd(0x008) & 0x20u, 0x20u, "STATUS.cmd_refused");
    check(km_axil_write(0x010, CMD(1, 1, 1, 0, 0, 0)) == 2, "instruction write to the active view refused");
    wr(0x008, 0x3F0u);
    wr(0x210, 0x1Fu);
}

static void test_commit_and_parse(void)
{
    unsigned int phv[56];
    unsigned int hv = 0;
    unsigned int md[5];

    load_program();
    wr(0x00C, 1);
    check_value(rd(0x008) & 0x6u, 0x2u, "commit busy before the flip");
    check(km_axil_write(0x1004, 3) == 2, "shadow write refused while busy");
    check(km_axil_write(0x00C, 1) == 2, "second commit refused while busy");
    check(km_axil_write(0x010, CMD(0, 0, 0, 0, 0, 0)) == 2, "command refused while busy");
    check_value(rd(0x008) & 0x320u, 0x320u, "refusal status bits");
    check_value(rd(0x210) & 0x10u, 0x10u, "IRQ_STATUS.refusal");
    km_commit_flip();
    check_value((unsigned int)km_status_epoch(), 1, "epoch after the flip");
    check_value(rd(0x008) & 0x6u, 0x6u, "busy with the new epoch");
    check_value(rd(0x1000), 0, "shadow holds the old program until done");
    km_commit_done();
    check_value(rd(0x008) & 0x6u, 0x4u, "commit done");
    check_value(rd(0x210) & 0x4u, 0x4u, "IRQ_STATUS.commit");
    check_value(rd(0x1000), 12u << 8, "shadow copied from the active program");
    check_value(rd(0x1800), 12u << 8, "active PRS_START");
    wr(0x008, 0x3F0u);
    wr(0x210, 0x1Fu);

    km_parse(frame, 64, 9, 128, 0x0102030405060708LL, 0, phv, &hv, md);
    check_value(hv, 0x3u, "parse header valid bits");
    check_value(cont(phv, 64), 0xC0A80001u, "parse W0 ipv4 source");
    check_value(cont(phv, 0), 0x40u, "parse B0 ttl");
    check_value(cont(phv, 32), 0xB861u, "parse H0 checksum");
    check_value(cont(phv, 33), 0x0800u, "parse H1 type");
    check_value(cont(phv, 66), 0x00112233u, "parse W2 destination");
    check_value(cont(phv, 34), 128u, "parse H2 frame length from metadata");
    check_value(cont(phv, 2), 9u, "parse B2 port from metadata");
    check_value(cont(phv, 76), 0x05060708u, "parse W12 timestamp low from metadata");
    check_value(md[0] & 0xFFu, 9u, "md port");
    check_value((md[3] >> 6) & 0xFFu, 34u, "md parse end offset");
    check_value((md[3] >> 14) & 0xFFFFu, 0x479Eu, "md received ipv4 sum");
    check_value((md[3] >> 30) & 1u, 1u, "md ipv4 valid");
    check_value(((md[3] >> 31) & 1u) | ((md[4] & 0xFu) << 1), 1u, "md ipv4 header number");
    check_value((md[2] >> 24) & 1u, 1u, "md epoch");

    km_parse(frame, 64, 9, 20, 0, 0, phv, &hv, md);
    check_value(((md[2] >> 29) & 1u) | (((md[2] >> 30) | (md[3] << 2)) & 0xFFu) << 1, 1u | (1u << 1),
                "runt drop and reason");
    check_value((md[3] >> 6) & 0xFFu, 0u, "runt parse end at the dropped header");
    check_value(hv, 0, "runt has no valid header");
    check_value(cont(phv, 34), 0u, "containers zero on a drop");
    check_value(cont(phv, 0), 0, "header container empty on a drop");
}

static void test_packet(void)
{
    unsigned char out[160];
    unsigned char want[34];
    unsigned char odd[64];
    unsigned int desc[4];
    unsigned int mem_en[32];
    unsigned int phv[56];
    unsigned int md[5];
    unsigned int hv = 0;
    unsigned int raw[24];
    unsigned int errors[4];
    int out_len = 0;
    int i;
    int s;
    int enables_ok = 1;

    km_packet(frame, 64, 9, 128, 1000, 0, out, &out_len, desc, mem_en);
    km_last_header(phv, &hv, md);

    /* exact hit and action data */
    check_value(cont(phv, 65), 0xDEADBEEFu, "exact hit sets W1 from action data");
    check_value(mem_en[4], 0x3u, "stage 1 way units in cycle 2");
    check_value(mem_en[5], 0x104u, "stage 1 action data and instruction in cycle 6");
    for (s = 0; s < 8; s++)
        if (s != 1 && (mem_en[4 * s] || mem_en[4 * s + 1] || mem_en[4 * s + 2]))
            enables_ok = 0;
    check(enables_ok, "no enables outside stage 1");

    /* one operation of each class */
    check_value(cont(phv, 3), 0xEFu, "SET constant cut to 8 bits, lowest slot wins");
    check_value(cont(phv, 35), 0x0800u, "COPY 16 bits");
    check_value(cont(phv, 71), 0x9F55BEF0u, "ADD 32 bits wraps");
    check_value(cont(phv, 4), 0xFFu, "SUB 8 bits wraps");
    check_value(cont(phv, 36), 0xB001u, "AND with constant");
    check_value(cont(phv, 37), 0x0805u, "OR with immediate");
    check_value(cont(phv, 72), 0x4903CDEEu, "XOR 32 bits");
    check_value(cont(phv, 38), 0x8000u, "SHL 16 bits");
    check_value(cont(phv, 73), 1u, "SHR 32 bits");
    check_value(cont(phv, 6), 0x1Fu, "MIN");
    check_value(cont(phv, 74), 0xDEADBEEFu, "MAX reads the stage input");
    check_value(cont(phv, 39), 7u, "CSET taken");
    check_value(cont(phv, 40), 0u, "CSET not taken");
    check_value(cont(phv, 75), 0x0000BBAAu, "action data past bit 127 reads zero");
    check_value(cont(phv, 5), 0u, "SHL by the width gives zero");
    check_value(cont(phv, 8), 0x0Fu, "operand read from the stage input");
    check_value(cont(phv, 42), 0x5861u, "ADD 16 bits wraps");
    check_value(cont(phv, 7), 0xBBu, "SET from action data byte");
    check_value(hv, 0x23u, "header valid set and clear");
    check_value(cont(phv, 0), 0x3Fu, "ttl decremented");

    /* edited header and checksum */
    memcpy(want, frame, 34);
    want[22] = 0x3F;
    want[30] = 0xDE;
    want[31] = 0xAD;
    want[32] = 0xBE;
    want[33] = 0xEF;
    want[24] = (unsigned char)(ipv4_full_checksum(want + 14) >> 8);
    want[25] = (unsigned char)ipv4_full_checksum(want + 14);
    check_value((unsigned int)out_len, 34, "output length");
    check(memcmp(out, want, 34) == 0, "output bytes with the incremental checksum");
    check_value(((unsigned int)out[24] << 8) | out[25], 0xDD33u, "checksum value");
    check_value(desc[0], 0x0800u, "descriptor portmap and mcast");
    check_value(desc[1], 0xFu | (1u << 7), "descriptor queue, flags, epoch, reason, delta");
    check_value(desc[2], 9u | (34u << 8) | (34u << 16), "descriptor inport, outlen, pend");
    check_value(desc[3], 0, "descriptor top word");

    /* a wrong checksum stays wrong by the same amount */
    memcpy(odd, frame, 64);
    odd[25] ^= 0x01;
    km_packet(odd, 64, 9, 128, 1000, 0, out, &out_len, desc, mem_en);
    check_value(((unsigned int)out[24] << 8) | out[25], 0xDD32u, "received error kept");

    /* single-bit error planted in the way entry */
    command(CMD(0, 2, 0, 1, 1, way_index));
    for (i = 0; i < 24; i++)
        raw[i] = rd(0x0C0 + 4 * i);
    check_value(raw[5] & 0x7FFFFFu, (1u << 16) | (3u << 17), "raw read of the entry overhead");
    raw[0] ^= 1u << 3;
    staging(raw, 24);
    command(CMD(0, 3, 0, 1, 1, way_index));
    km_packet(frame, 64, 9, 128, 1000, 0, out, &out_len, desc, mem_en);
    km_last_header(phv, &hv, md);
    check_value(cont(phv, 65), 0xDEADBEEFu, "hit with a corrected way word");
    check_value(rd(0x200), 1, "ERR_SBE after the header");
    check_value(rd(0x210) & 0x2u, 0x2u, "IRQ_STATUS.sbe");
    command(CMD(0, 0, 0, 1, 1, way_index));
    check_value(rd(0x0C0), 0xC0A80001u, "normal read corrects");
    check_value(rd(0x008) & 0xD0u, 0x50u, "STATUS.cmd_done and cmd_sbe");
    check_value(rd(0x200), 2, "ERR_SBE after the command");

    /* double-bit error in the action data word */
    command(CMD(0, 2, 0, 1, 2, 7));
    for (i = 0; i < 24; i++)
        raw[i] = rd(0x0C0 + 4 * i);
    raw[0] ^= 0x3u;
    staging(raw, 24);
    command(CMD(0, 3, 0, 1, 2, 7));
    km_packet(frame, 64, 9, 128, 1000, 0, out, &out_len, desc, mem_en);
    km_last_header(phv, &hv, md);
    check_value(cont(phv, 65), 0xC0A800C7u, "default action replaces the hit");
    check_value(cont(phv, 3), 0, "default next table ends the program");
    check_value(mem_en[5], 0x104u, "stage 1 enables with the planted error");
    check_value((desc[1] >> 6) & 1u, 1u, "descriptor error flag");
    check_value(rd(0x204), 1, "ERR_DBE");
    check_value(rd(0x208), 1u | (1u << 2) | (2u << 5) | (7u << 9), "ERR_LOG");
    check_value(rd(0x210) & 0x1u, 0x1u, "IRQ_STATUS.dbe");
    check_value((unsigned int)km_last_errors(errors, 4), 1, "one error from the header");
    wr(0x214, 0x1u);
    check(km_irq(), "irq with dbe enabled");

    check_value(rd(0x220), 4, "PKT_IN");
    check_value(rd(0x224), 4, "PKT_OUT");
    check_value(rd(0x228), 0, "PKT_DROP");
}

static void test_drops(void)
{
    unsigned char out[160];
    unsigned char other[64];
    unsigned int words[24];
    unsigned int desc[4];
    unsigned int mem_en[32];
    int out_len = 0;

    memcpy(other, frame, 64);
    other[12] = 0x86;
    other[13] = 0xDD;
    km_packet(other, 64, 3, 128, 0, 0, out, &out_len, desc, mem_en);
    check(out_len == 0 && desc[0] == 0, "nomatch leaves empty");
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x03u << 8), "nomatch descriptor");
    check_value(desc[2], 3u, "nomatch inport and pend");

    km_packet(frame, 64, 3, 128, 0, 1, out, &out_len, desc, mem_en);
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x04u << 8), "gap descriptor");

    /* program drop from the flags container, B3 has bit 0 set */
    memset(words, 0, sizeof(words));
    words[0] = 0xDEADBEEFu;
    staging(words, 4);
    command(CMD(0, 1, 0, 1, 2, 7));
    wr(0x208C, 0x80u | 3u);
    wr(0x00C, 1);
    km_commit_flip();
    km_commit_done();
    check_value((unsigned int)km_status_epoch(), 0, "second commit returns to epoch 0");
    check_value(rd(0x1000), 12u << 8, "parser program kept across two commits");
    km_packet(frame, 64, 3, 128, 0, 0, out, &out_len, desc, mem_en);
    check_value((unsigned int)out_len, 0, "program drop leaves empty");
    check_value(desc[1], (1u << 4) | (0x10u << 8), "program drop descriptor");
    check_value(desc[2], 3u | (34u << 16), "program drop inport and pend");
    check_value(rd(0x228), 3, "PKT_DROP");
}

static void parser_entry(int step, int entry, unsigned int state, unsigned int look, unsigned int look_mask,
                         unsigned int result)
{
    unsigned int words[5];

    words[0] = state;
    words[1] = look;
    words[2] = 0xFF;
    words[3] = look_mask;
    words[4] = result | (1u << 15);
    staging(words, 5);
    command(CMD(3, 1, 0, step, step, entry));
}

static unsigned int presult(int next, int hdr, int hdr_en, int accept, int la_next)
{
    return (unsigned int)next | ((unsigned int)hdr << 8) | ((unsigned int)hdr_en << 13) |
           ((unsigned int)accept << 14) | (((unsigned int)la_next & 0xFFu) << 16);
}

static void test_limits(void)
{
    unsigned char in[128];
    unsigned char out[160];
    unsigned int desc[4];
    unsigned int mem_en[32];
    unsigned int phv[56];
    unsigned int md[5];
    unsigned int hv = 0;
    unsigned int instr[16];
    int out_len = 0;
    int c;
    int i;
    int step;
    int copies_ok = 1;

    km_reset();

    /* ethernet found, then lookahead two bytes back at the type */
    wr(0x1040, 14u | (20u << 8) | (64u << 16) | (20u << 24));
    parser_entry(0, 0, 0, 0, 0, presult(1, 0, 1, 0, -2));
    parser_entry(1, 0, 1, 0x08000000u, 0xFFFF0000u, presult(2, 1, 1, 1, 0));
    parser_entry(1, 1, 1, 0x12340000u, 0xFFFF0000u, presult(2, 2, 1, 1, 0));
    parser_entry(1, 2, 1, 0x99990000u, 0xFFFF0000u, presult(1, 0, 0, 0, 0));
    parser_entry(1, 3, 1, 0x77770000u, 0xFFFF0000u, presult(3, 2, 1, 0, 0));
    parser_entry(2, 0, 3, 0, 0, presult(2, 2, 1, 1, 0));
    for (step = 2; step < 8; step++)
        parser_entry(step, 1, 1, 0, 0, presult(1, 0, 0, 0, 0));

    for (c = 0; c < 7; c++)
        wr(0x1100 + 4 * (32 + c), fmap(0, 0, 2 * c));
    for (c = 0; c < 32; c++)
        wr(0x1100 + 4 * c, fmap(0, 2, c));
    for (c = 0; c < 8; c++)
        wr(0x1100 + 4 * (64 + c), fmap(0, 2, 32 + 4 * c));
    for (c = 0; c < 5; c++)
        wr(0x1100 + 4 * (72 + c), fmap(0, 3, 4 * c));
    wr(0x2040, 0x80u | ((0x80u | 2u) << 8) | ((0x80u | 2u) << 16) | ((0x80u | 3u) << 24));

    /* stage 0 pushes header 3 when B0 is 0xaa, else skips to stage 3 */
    wr(STAGE(0, 0x100), 0);
    wr(STAGE(0, 0x104), 1u | (1u << 6) | (3u << 8));
    wr(STAGE(0, 0x108), 0);
    wr(STAGE(0, 0x10C), 0xFF);
    wr(STAGE(0, 0x110), 0xAA);
    wr(STAGE(0, 0x120), 1);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(1, 0, 0, 3, 0x15));
    instr[14] = 1u << 3;
    write_def_instr(0, instr);
    for (step = 1; step < 4; step++) {
        wr(STAGE(step, 0x100), 0);
        wr(STAGE(step, 0x120), (unsigned int)(step + 1));
        memset(instr, 0, sizeof(instr));
        put_slot(instr, 0, opslot(step + 1, 0, 0, 3, 0x10 + step));
        write_def_instr(step, instr);
    }
    wr(0x00C, 1);
    km_commit_flip();
    km_commit_done();

    for (i = 0; i < 128; i++)
        in[i] = (unsigned char)(i + 1);
    in[12] = 0x12;
    in[13] = 0x34;

    /* gateway false: skip to stage 3, two copies of header 2 */
    in[14] = 0xAB;
    km_packet(in, 128, 1, 300, 0, 0, out, &out_len, desc, mem_en);
    km_last_header(phv, &hv, md);
    check_value(hv, 0x5u, "ethernet and header 2 valid");
    check_value(cont(phv, 1), in[15], "stage 0 skipped");
    check_value(cont(phv, 2), in[16], "stage 1 inactive after the skip");
    check_value(cont(phv, 4), 0x13u, "stage 3 runs");
    check_value((unsigned int)out_len, 142, "two copies of header 2");
    for (i = 0; i < 64; i++)
        if (out[14 + i] != out[78 + i] || out[14 + i] != (i == 4 ? 0x13 : in[14 + i]))
            copies_ok = 0;
    check(copies_ok, "copies of header 2 from the edited containers");
    check_value(desc[2], 1u | (142u << 8) | (78u << 16), "outlen and pend");
    check_value((desc[1] >> 16) & 0x1FFu, 64u, "delta");

    /* gateway true: the push makes it oversize */
    in[14] = 0xAA;
    km_packet(in, 128, 1, 300, 0, 0, out, &out_len, desc, mem_en);
    km_last_header(phv, &hv, md);
    check_value(hv, 0xDu, "header 3 pushed");
    check_value(cont(phv, 1), 0x15u, "stage 0 default action");
    check_value(cont(phv, 2), 0x11u, "stage 1 runs after stage 0");
    check_value((unsigned int)out_len, 0, "oversize leaves empty");
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x05u << 8), "oversize descriptor");
    check_value(desc[2], 1u | (78u << 16), "oversize inport and pend");

    /* eight steps without accept */
    in[12] = 0x99;
    in[13] = 0x99;
    km_packet(in, 128, 1, 300, 0, 0, out, &out_len, desc, mem_en);
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x02u << 8), "depth after eight steps");
    check_value(desc[2] >> 16, 0u, "depth parse end");

    /* header 2 twice reaches past the window, or past the frame */
    in[12] = 0x77;
    in[13] = 0x77;
    km_packet(in, 128, 1, 300, 0, 0, out, &out_len, desc, mem_en);
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x02u << 8), "depth past byte 128");
    km_packet(in, 128, 1, 100, 0, 0, out, &out_len, desc, mem_en);
    check_value(desc[1], (1u << 4) | (1u << 7) | (0x01u << 8), "runt before depth");
    check_value(desc[2] >> 16, 0u, "runt parse end");

    /* a short window reads zero past its end */
    in[12] = 0x12;
    in[13] = 0x34;
    in[14] = 0xAB;
    km_parse(in, 40, 1, 300, 0, 0, phv, &hv, md);
    check_value(cont(phv, 25), 0x28u, "byte inside the window");
    check_value(cont(phv, 26), 0, "byte past the window");
}

int main(void)
{
    km_reset();
    test_crc();
    test_secded();
    test_registers();
    test_commit_and_parse();
    test_packet();
    test_drops();
    test_limits();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
