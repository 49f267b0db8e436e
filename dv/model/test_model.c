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
    check_value(rd(0x004), 0x00010100u, "VERSION");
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

/* ternary, stateful, meter and counter units */

static void put_field(unsigned int *words, int lo, int width, unsigned long long value)
{
    int i;
    for (i = 0; i < width; i++) {
        int bit = lo + i;
        if ((value >> i) & 1ull)
            words[bit >> 5] |= 1u << (bit & 31);
        else
            words[bit >> 5] &= ~(1u << (bit & 31));
    }
}

static void commit(void)
{
    wr(0x00C, 1);
    km_commit_flip();
    km_commit_done();
}

static void ordered(unsigned int value, const char *what)
{
    command(value);
    check(km_ordered_pending() == 1, what);
    check(km_ordered_apply() == 1, what);
    check(km_ordered_pending() == 0, what);
}

static void write_instr(int stage, int number, const unsigned int *instr)
{
    staging(instr, 16);
    command(CMD(1, 1, 0, stage, 0, number));
}

/* an instruction that sets container dst to value, and a second one when dst2 is not negative */
static void set_instr(int stage, int number, int dst, int value, int dst2, int kind2, int b2)
{
    unsigned int instr[16];

    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(dst, 0, 0, 3, value));
    if (dst2 >= 0)
        put_slot(instr, 1, opslot(dst2, 0, 0, kind2, b2));
    write_instr(stage, number, instr);
}

/* ethernet then ipv4, W0 source, W1 destination, B0 ttl, B7 protocol, B9 identification low byte */
static void base_parser(void)
{
    unsigned int words[24];

    wr(0x1000, 12u << 8);
    wr(0x1040, 14u | (20u << 8));
    wr(0x1100 + 4 * 64, fmap(0, 1, 12));
    wr(0x1100 + 4 * 65, fmap(0, 1, 16));
    wr(0x1100 + 4 * 0, fmap(0, 1, 8));
    wr(0x1100 + 4 * 7, fmap(0, 1, 9));
    wr(0x1100 + 4 * 9, fmap(0, 1, 5));
    memset(words, 0, sizeof(words));
    words[1] = 0x08000000u;
    words[2] = 0xFF;
    words[3] = 0xFFFF0000u;
    words[4] = 1u | (0u << 8) | (1u << 13) | (1u << 15);
    staging(words, 5);
    command(CMD(3, 1, 0, 0, 0, 0));
    words[0] = 1;
    words[1] = 0;
    words[3] = 0;
    words[4] = 2u | (1u << 8) | (1u << 13) | (1u << 14) | (1u << 15);
    staging(words, 5);
    command(CMD(3, 1, 0, 1, 1, 0));
    wr(0x2040, 0x80u | ((0x80u | 1u) << 8));
}

static void set_src(unsigned char *bytes, unsigned int address)
{
    bytes[26] = (unsigned char)(address >> 24);
    bytes[27] = (unsigned char)(address >> 16);
    bytes[28] = (unsigned char)(address >> 8);
    bytes[29] = (unsigned char)address;
}

static unsigned int run_phv[56];
static unsigned int run_desc[4];
static unsigned int run_en[32];

static void run(const unsigned char *bytes, int frame_len, long long ts)
{
    unsigned char out[160];
    unsigned int md[5];
    unsigned int hv = 0;
    int out_len = 0;

    km_packet(bytes, 64, 1, frame_len, ts, 0, out, &out_len, run_desc, run_en);
    km_last_header(run_phv, &hv, md);
}

static void tern_entry(int stage, int index, int valid, unsigned long long value, unsigned long long mask,
                       unsigned long long high_value, unsigned long long high_mask, int instr, unsigned long long imm)
{
    unsigned int words[24];

    memset(words, 0, sizeof(words));
    put_field(words, 0, 64, value);
    put_field(words, 80, 64, mask);
    put_field(words, 160, 64, high_value);
    put_field(words, 240, 64, high_mask);
    put_field(words, 320, 1, (unsigned long long)valid);
    put_field(words, 321, 5, (unsigned long long)instr);
    put_field(words, 326, 48, imm);
    staging(words, 24);
    ordered(CMD(2, 1, 0, stage, 0, index), "ternary entry write");
}

static void test_ternary(void)
{
    unsigned char bytes[64];
    unsigned int words[24];
    unsigned int entry[12];
    unsigned char key[16];
    unsigned int index;
    int i;

    km_reset();
    base_parser();

    /* stage 0, 128 entries on the source address, action data from the second role-6 unit */
    wr(STAGE(0, 0x100), 1u << 2);
    wr(STAGE(0, 0x104), 2u << 2);
    wr(STAGE(0, 0x010), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(0, 0x014), 0xFFFFFFFFu);
    wr(STAGE(0, 0x018), 0xFFFFu);
    wr(STAGE(0, 0x200), (6u << 8) | (6u << 16));
    wr(STAGE(0, 0x300 + 4 * 2), 1u << 4);
    set_instr(0, 1, 1, 1, -1, 0, 0);
    set_instr(0, 2, 1, 2, 2, 1, 0);
    set_instr(0, 3, 1, 3, -1, 0, 0);
    set_instr(0, 4, 1, 4, -1, 0, 0);
    memset(words, 0, sizeof(words));
    words[0] = 0xABu;
    staging(words, 6);
    command(CMD(0, 1, 0, 0, 4, 5));

    /* stage 1, exact and ternary on the source address */
    wr(STAGE(1, 0x100), (1u << 1) | (1u << 2));
    wr(STAGE(1, 0x104), 3u << 2);
    wr(STAGE(1, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(1, 0x004), 0xFFFFFFFFu);
    wr(STAGE(1, 0x008), 0xFFFFFFFFu);
    wr(STAGE(1, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(1, 0x200), 1u);
    wr(STAGE(1, 0x204), 4);
    set_instr(1, 6, 3, 6, -1, 0, 0);
    set_instr(1, 7, 3, 7, -1, 0, 0);
    memset(key, 0, sizeof(key));
    key[0] = 0x01;
    key[2] = 0xA8;
    key[3] = 0xC0;
    index = crc_key(key, 0x04C11DB7u, 0) & 0x1FFu;
    memset(words, 0, sizeof(words));
    words[0] = 0xC0A80001u;
    words[5] = (1u << 16) | (6u << 17);
    staging(words, 6);
    command(CMD(0, 1, 0, 1, 0, index));

    /* stage 2, chained: destination in the low half, exact key bytes 0 to 9 in the high half */
    wr(STAGE(2, 0x100), 1u << 2);
    wr(STAGE(2, 0x104), 2u << 2);
    wr(STAGE(2, 0x400), 1);
    wr(STAGE(2, 0x010), 100u | (101u << 8) | (102u << 16) | (103u << 24));
    wr(STAGE(2, 0x014), 0xFFFFFFFFu);
    wr(STAGE(2, 0x018), 0xFFFFu);
    wr(STAGE(2, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(2, 0x004), 0xFFFFFFFFu);
    wr(STAGE(2, 0x008), 0xFFFFFFFFu);
    wr(STAGE(2, 0x00C), 0xFFFFFFFFu);
    set_instr(2, 8, 4, 8, -1, 0, 0);
    set_instr(2, 9, 4, 9, -1, 0, 0);
    commit();

    /* overlapping entries, the lowest valid one wins */
    tern_entry(0, 1, 0, 0xC0A80001ull, 0xFFFFFFFFull, 0, 0, 4, 0);
    tern_entry(0, 3, 1, 0xC0A80001ull, 0xFFFFFFFFull, 0, 0, 2, (1u << 9) | 5u);
    tern_entry(0, 5, 1, 0xC0A80000ull, 0xFFFFFF00ull, 0, 0, 1, 0);
    tern_entry(0, 70, 1, 0, 0, 0, 0, 3, 0);
    tern_entry(1, 0, 1, 0, 0, 0, 0, 7, 0);
    tern_entry(2, 0, 1, 0xC0A800C7ull, 0xFFFFFFFFull, 0x0A000001ull, 0xFFFFFFFFull, 8, 0);
    tern_entry(2, 65, 1, 0, 0, 0, 0, 9, 0);

    memcpy(bytes, frame, 64);
    run(bytes, 128, 0);
    check_value(cont(run_phv, 1), 2, "ternary entry 3 wins over 5 and 70, entry 1 invalid");
    check_value(cont(run_phv, 2), 0xAB, "ternary action data from the second role-6 unit");
    check_value(run_en[0], 0x600u, "stage 0 compares both blocks in cycle 2");
    check_value(run_en[1], (1u << 4) | (1u << 8), "stage 0 action data unit 4 and instruction in cycle 6");
    check_value(cont(run_phv, 3), 6, "exact first without tfirst");
    check_value(run_en[4], 0x601u, "stage 1 way unit and both blocks");
    check_value(cont(run_phv, 4), 9, "chained entry 0 misses on the high half, entry 65 wrote entry 1");

    set_src(bytes, 0xC0A80009u);
    run(bytes, 128, 0);
    check_value(cont(run_phv, 1), 1, "ternary prefix entry 5");
    check_value(cont(run_phv, 2), 0, "no action data without ad_en");
    check_value(run_en[1], 1u << 8, "stage 0 instruction only");
    check_value(cont(run_phv, 3), 7, "exact miss defers to the ternary table");

    set_src(bytes, 0x0A000001u);
    run(bytes, 128, 0);
    check_value(cont(run_phv, 1), 3, "ternary catch-all entry 70 in block 1");
    check_value(cont(run_phv, 4), 8, "chained entry 0 hits on both halves");

    /* readback in both modes */
    wr(0x008, 0x3F0u);
    command(CMD(2, 0, 0, 2, 0, 1));
    check(km_ordered_peek(&i, &i, &i, &i) == 1, "ternary read queued");
    check_value(rd(0x008) & 0x18u, 0x08u, "cmd_busy and not done while queued");
    check(km_axil_write(0x010, CMD(0, 0, 0, 0, 0, 0)) == 2, "second command refused while one is queued");
    km_ordered_apply();
    check_value(rd(0x008) & 0x18u, 0x10u, "cmd_done after the apply");
    for (i = 0; i < 12; i++)
        entry[i] = rd(0x0C0 + 4 * i);
    check_value(entry[10], 1u | (9u << 1), "chained read valid and instruction");
    km_tern_peek(2, 1, entry);
    check_value(entry[10], 1u | (9u << 1), "ternary peek");
    ordered(CMD(2, 0, 0, 2, 0, 0), "chained entry read");
    check_value(rd(0x0C0 + 4 * 5), 0x0A000001u, "chained read high value at bit 160");
    check_value(rd(0x0C0 + 4 * 7) >> 16, 0xFFFFu, "chained read high mask at bit 240");
    ordered(CMD(2, 0, 0, 0, 0, 3), "128-entry read");
    check_value(rd(0x0C0), 0xC0A80001u, "128-entry read value");
    check_value(rd(0x0C0 + 4 * 2) >> 16, 0xFFFFu, "128-entry read mask at bit 80");
    check_value(rd(0x0C0 + 4 * 5), 0, "128-entry read high half zero");
    check_value(rd(0x0C0 + 4 * 10), 1u | (2u << 1) | (((1u << 9) | 5u) << 6), "128-entry read result");
    check_value(rd(0x0C0 + 4 * 11), 0, "128-entry read upper immediates");

    /* ternary first */
    wr(STAGE(1, 0x100), (1u << 1) | (1u << 2) | (1u << 3));
    commit();
    memcpy(bytes, frame, 64);
    run(bytes, 128, 0);
    check_value(cont(run_phv, 3), 7, "ternary first with tfirst");

    /* a way double-bit error defers to the ternary table */
    wr(STAGE(1, 0x100), (1u << 1) | (1u << 2));
    commit();
    command(CMD(0, 2, 0, 1, 0, index));
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[1] ^= 0x11u;
    staging(words, 24);
    command(CMD(0, 3, 0, 1, 0, index));
    wr(0x204, 0);
    run(bytes, 128, 0);
    check_value(cont(run_phv, 3), 7, "way double-bit error defers to the ternary table");
    check_value((run_desc[1] >> 6) & 1u, 1, "error flag from the way word");
    check_value(rd(0x204), 1, "ERR_DBE of the way read");
}

/* stateful alus */

static unsigned int pctl(int pair, int bsel, int bkind, int adw, int p0op, int p1op, int p0lhs, int p0rhs, int p1lhs,
                         int p1rhs, int rsel, int rdst)
{
    return (unsigned int)pair | ((unsigned int)bsel << 1) | ((unsigned int)bkind << 8) | ((unsigned int)adw << 10) |
           ((unsigned int)p0op << 12) | ((unsigned int)p1op << 15) | ((unsigned int)p0lhs << 18) |
           ((unsigned int)p0rhs << 19) | ((unsigned int)p1lhs << 20) | ((unsigned int)p1rhs << 21) |
           ((unsigned int)rsel << 22) | ((unsigned int)rdst << 24);
}

static unsigned int pexp(int op0, int x0, int op1, int x1, int op2, int x2, int op3, int x3)
{
    return (unsigned int)(op0 | (x0 << 4)) | ((unsigned int)(op1 | (x1 << 4)) << 8) |
           ((unsigned int)(op2 | (x2 << 4)) << 16) | ((unsigned int)(op3 | (x3 << 4)) << 24);
}

static void test_stateful(void)
{
    unsigned char bytes[64];
    unsigned int words[24];
    unsigned int instr[16];
    unsigned int errors[4];
    int i;

    km_reset();
    base_parser();

    /*
     * stage 3: alu 0 on unit 0, cell from B0 (ttl 0x40), program 1 paired; alu 1 on unit 5, cell
     * 0, program 0 keeps the largest timestamp. The default instruction also sets B5.
     */
    wr(STAGE(3, 0x100), 0);
    wr(STAGE(3, 0x200), 7u | (8u << 20));
    wr(STAGE(3, 0x124), 0u);
    wr(STAGE(3, 0x120), (1u << 5) | (1u << 6) | (2u << 7) | (3u << 9) | (1u << 17) | (0u << 19));
    wr(STAGE(3, 0x500 + 0x10), pctl(1, 0, 2, 0, 4, 5, 0, 1, 0, 1, 3, 5));
    wr(STAGE(3, 0x504 + 0x10), pexp(1, 1, 4, 1, 5, 1, 2, 1));
    wr(STAGE(3, 0x508 + 0x10), 0x00100007u);
    wr(STAGE(3, 0x540), pctl(0, 0, 3, 0, 3, 0, 0, 0, 0, 0, 1, 67));
    wr(STAGE(3, 0x544), pexp(0, 0, 1, 0, 0, 0, 0, 0));
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(5, 0, 0, 3, 0x1F));
    write_def_instr(3, instr);
    commit();

    /* neighbours of cell 64 in word 16 */
    memset(words, 0, sizeof(words));
    words[0] = 0x22222222u;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 3, 0, 65), "register write cell 65");
    words[0] = 0x33333333u;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 3, 0, 67), "register write cell 67");

    memcpy(bytes, frame, 64);
    run(bytes, 100, 1000);
    check_value(km_reg_peek(3, 0, 64), 0x00100007u, "paired: low set to 7, high 0 plus 0x10");
    check_value(cont(run_phv, 5), 2, "predicate result {p1, p0} replaces the vliw result");
    check_value(km_reg_peek(3, 1, 0), 1000, "32-bit alu keeps the timestamp");
    check_value(cont(run_phv, 67), 0, "alu 1 returns the old cell");
    check_value(run_en[13], 0x21u, "stage 3 reads units 0 and 5 in cycle 6");
    check_value(run_en[14], 0x21u, "stage 3 writes units 0 and 5 in cycle 11");
    check_value(run_en[12], 0, "stage 3 default action reads no way");

    run(bytes, 100, 500);
    check_value(km_reg_peek(3, 0, 64), 0x0000000Eu, "paired: low 7 + 7, high 0x10 - 0x10");
    check_value(cont(run_phv, 5), 1, "p0 only");
    check_value(km_reg_peek(3, 1, 0), 1000, "older timestamp keeps the cell");
    check_value(cont(run_phv, 67), 1000, "old cell result");
    check_value(km_reg_peek(3, 0, 65), 0x22222222u, "neighbour cell 65 kept");
    check_value(km_reg_peek(3, 0, 67), 0x33333333u, "neighbour cell 67 kept");

    /* the halves saturate and wrap apart, and p1 compares signed */
    words[0] = 0xFFF0FFFCu;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 3, 0, 64), "register write cell 64");
    run(bytes, 100, 2000);
    check_value(km_reg_peek(3, 0, 64), 0x0000FFFFu, "low saturates, high wraps without a carry");
    check_value(cont(run_phv, 5), 3, "both predicates");
    ordered(CMD(4, 0, 0, 3, 0, 64), "register read cell 64");
    check_value(rd(0x0C0), 0x0000FFFFu, "register read of the cell");
    check_value(rd(0x0C4), 0, "register read returns one cell");

    /* a double-bit error in the word zeroes all four cells */
    ordered(CMD(4, 2, 0, 3, 0, 64), "register raw read");
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    check_value(words[1], 0x22222222u, "raw read returns the whole word");
    words[1] ^= 0x00000101u;
    staging(words, 24);
    ordered(CMD(4, 3, 0, 3, 0, 64), "register raw write");
    wr(0x204, 0);
    wr(0x208, 0);
    run(bytes, 100, 3000);
    check_value(km_reg_peek(3, 0, 64), 0x00100007u, "operation runs on a zero word");
    check_value(km_reg_peek(3, 0, 65), 0, "neighbour 65 zero after the double-bit error");
    check_value(km_reg_peek(3, 0, 67), 0, "neighbour 67 zero after the double-bit error");
    check_value((run_desc[1] >> 6) & 1u, 1, "error flag from the register word");
    check_value(rd(0x204), 1, "ERR_DBE of the register word");
    check_value(rd(0x208), 1u | (3u << 2) | (0u << 5) | (16u << 9), "ERR_LOG unit 0 word 16");
    check_value((unsigned int)km_last_errors(errors, 4), 1, "one logged error");
    ordered(CMD(4, 0, 0, 3, 0, 66), "register read after the rewrite");
    check_value(rd(0x008) & 0xC0u, 0, "the rewritten word is clean");

    /* a normal read leaves a double-bit error in place, a normal write keeps only its own cell */
    words[0] = 0x22222222u;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 3, 0, 65), "register write cell 65");
    ordered(CMD(4, 2, 0, 3, 0, 64), "register raw read");
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[2] ^= 0x00010001u;
    staging(words, 24);
    ordered(CMD(4, 3, 0, 3, 0, 64), "register raw write");
    wr(0x204, 0);
    ordered(CMD(4, 0, 0, 3, 0, 65), "register read of a double-bit word");
    check_value(rd(0x0C0), 0, "read of a double-bit word returns zero");
    check_value(rd(0x008) & 0xC0u, 0x80u, "read reports cmd_dbe");
    memset(words, 0, sizeof(words));
    words[0] = 0x44444444u;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 3, 0, 66), "register write over a double-bit word");
    check_value(rd(0x008) & 0xC0u, 0x80u, "write finds the error the read left and reports cmd_dbe");
    check_value(rd(0x204), 2, "ERR_DBE of the read and the write");
    check_value(km_reg_peek(3, 0, 64), 0, "write over a double-bit word: cell 64 zero");
    check_value(km_reg_peek(3, 0, 65), 0, "write over a double-bit word: cell 65 zero");
    check_value(km_reg_peek(3, 0, 66), 0x44444444u, "write over a double-bit word: own cell");
    ordered(CMD(4, 0, 0, 3, 0, 66), "register read after the write");
    check_value(rd(0x008) & 0xC0u, 0, "the written word is clean");

    /* a single-bit error is corrected and written back */
    ordered(CMD(4, 2, 0, 3, 1, 0), "register raw read alu 1");
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[0] ^= 1u << 12;
    staging(words, 24);
    ordered(CMD(4, 3, 0, 3, 1, 0), "register raw write alu 1");
    wr(0x200, 0);
    run(bytes, 100, 2500);
    check_value(rd(0x200), 1, "ERR_SBE of the register word");
    check_value(km_reg_peek(3, 1, 0), 3000, "corrected cell feeds the operation");
    ordered(CMD(4, 0, 0, 3, 1, 0), "register read alu 1");
    check_value(rd(0x008) & 0xC0u, 0, "corrected word written back clean");
}

/* meters and counters */

static void meter_word(int index, unsigned int committed, unsigned int peak, unsigned long long time, unsigned int top)
{
    unsigned int words[24];

    memset(words, 0, sizeof(words));
    words[0] = committed;
    words[1] = peak;
    words[2] = (unsigned int)time;
    words[3] = (unsigned int)((time >> 32) & 0xFFFFFFu) | (top << 24);
    staging(words, 4);
    ordered(CMD(5, 1, 0, 4, 0, index), "meter write");
}

static void check_meter(int index, unsigned int committed, unsigned int peak, unsigned long long time,
                        unsigned int top, const char *what)
{
    unsigned int word[4];
    char label[96];

    km_meter_peek(4, index, word);
    snprintf(label, sizeof(label), "%s: committed level", what);
    check_value(word[0], committed, label);
    snprintf(label, sizeof(label), "%s: peak level", what);
    check_value(word[1], peak, label);
    snprintf(label, sizeof(label), "%s: time [95:64]", what);
    check_value(word[2], (unsigned int)time, label);
    snprintf(label, sizeof(label), "%s: profile and time [119:96]", what);
    check_value(word[3], (unsigned int)((time >> 32) & 0xFFFFFFu) | (top << 24), label);
}

static void test_meter(void)
{
    unsigned char bytes[64];
    unsigned int word[4];
    unsigned int instr[16];
    long long base = 0x100000000LL;
    long long flood = base + 0x10000;
    int red = 1;
    int k;

    km_reset();
    base_parser();

    /*
     * stage 4: meter on unit 2 and counter on unit 6, both indexed by B9. Profile 0 is byte mode
     * with a 2 ns quantum, committed 3 and peak 8 per quantum, bursts of 100 and 200 tokens.
     * Profile 1 is aware, pre-color from B7, without credit. Profile 2 is packet mode with a 16 ns
     * quantum, 20 and 25 per quantum. Profile 3 is packet mode with a 2^24 ns quantum, 100 and 200
     * per quantum, and exponent bits written to MTR_PIR that must not count. The color goes to B6,
     * which the default instruction also sets.
     */
    wr(STAGE(4, 0x100), 0);
    wr(STAGE(4, 0x200), (9u << 8) | (10u << 24));
    wr(STAGE(4, 0x124), (9u << 16) | (9u << 24));
    wr(STAGE(4, 0x120), (1u << 11) | (2u << 12) | (1u << 14) | (2u << 15));
    wr(STAGE(4, 0x600), 3u | (1u << 16) | (1u << 24));
    wr(STAGE(4, 0x604), 8u);
    wr(STAGE(4, 0x608), 100u);
    wr(STAGE(4, 0x60C), 200u);
    wr(STAGE(4, 0x610), (1u << 24) | (1u << 25));
    wr(STAGE(4, 0x618), 0xFFFFFFu);
    wr(STAGE(4, 0x61C), 0xFFFFFFu);
    wr(STAGE(4, 0x620), 20u | (4u << 16));
    wr(STAGE(4, 0x624), 25u);
    wr(STAGE(4, 0x628), 0xFFFFFFu);
    wr(STAGE(4, 0x62C), 0xFFFFFFu);
    wr(STAGE(4, 0x630), 100u | (24u << 16));
    wr(STAGE(4, 0x634), 200u | (3u << 16));
    wr(STAGE(4, 0x638), 0xFFFFFFu);
    wr(STAGE(4, 0x63C), 0xFFFFFFu);
    wr(STAGE(4, 0x680), 6u | (7u << 8));
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(6, 0, 0, 3, 0x1F));
    write_def_instr(4, instr);
    commit();
    check_value(rd(STAGE(4, 0x634)), 200u, "MTR_PIR holds only the peak mantissa");

    meter_word(0, 0, 0, 0xFFFFFF00ull, 0);
    memcpy(bytes, frame, 64);
    bytes[19] = 0;

    /* 512 ns across a carry out of T[31:0]: 256 quanta, Tc 768, Tp 2048, red below 16384 */
    run(bytes, 64, base + 0x100);
    check_meter(0, 768, 2048, 0x100000100ull, 0, "wrap of the low time bits");
    check_value(cont(run_phv, 6), 2, "red, the color replaces the vliw result");
    check_value(run_en[17], 0x44u, "stage 4 reads meter and counter units");

    /* 16384 ns: Tc 25344 and Tp capped at 51200, green */
    run(bytes, 64, base + 0x4100);
    check_meter(0, 8960, 34816, 0x100004100ull, 0, "green takes from both levels");
    check_value(cont(run_phv, 6), 0, "green");

    /* 256 ns: Tc 9344 is short, yellow */
    run(bytes, 64, base + 0x4200);
    check_meter(0, 9344, 19456, 0x100004200ull, 0, "yellow takes from the peak level");
    check_value(cont(run_phv, 6), 1, "yellow");

    /* a timestamp older than T earns nothing and leaves T */
    run(bytes, 64, base + 0x4000);
    check_meter(0, 9344, 3072, 0x100004200ull, 0, "older timestamp");
    check_value(cont(run_phv, 6), 1, "older timestamp, yellow from the levels alone");

    /* idle for 2^32 + 0x1234 ns: credit capped, both buckets full, T jumps to the timestamp */
    run(bytes, 64, base + 0x100005434LL);
    check_meter(0, 9216, 34816, 0x200005434ull, 0, "idle over 2^32 ns");
    check_value(cont(run_phv, 6), 0, "full buckets, green");

    /* counter of index 0 after five frames */
    km_count_peek(4, 0, word);
    check_value(word[0], 5, "packet count");
    check_value(word[1], 0, "packet count high word");
    check_value(word[2], 320, "byte count");
    ordered(CMD(6, 0, 1, 4, 0, 0), "counter read and clear");
    check_value(rd(0x0C0), 5, "counter read packets");
    check_value(rd(0x0C8), 320, "counter read bytes");
    km_count_peek(4, 0, word);
    check_value(word[0] | word[2], 0, "counter cleared");

    /* 512 ns across the wrap of ts[55:0], ts[63:56] ignored, reserved bits kept */
    meter_word(0, 0, 0, 0xFFFFFFFFFFFF00ull, 0xA8);
    run(bytes, 64, (long long)0x5A00000000000100ull);
    check_meter(0, 768, 2048, 0x100ull, 0xA8, "wrap of the whole time");
    check_value(cont(run_phv, 6), 2, "red after the whole wrap");

    /*
     * flood of packets 5 ns apart on profile 2: the 16 ns quanta are earned as they complete, so
     * 32 packets over 160 ns earn 10 quanta, all red at Tp 250, and one more quantum turns yellow
     */
    bytes[19] = 3;
    meter_word(3, 0, 0, (unsigned long long)flood, 2);
    for (k = 1; k <= 32; k++) {
        run(bytes, 64, flood + 5 * k);
        red &= cont(run_phv, 6) == 2;
    }
    check(red, "flood below one packet per quantum stays red");
    check_meter(3, 200, 250, (unsigned long long)flood + 160, 2, "flood keeps the partial quantum in T");
    run(bytes, 64, flood + 165);
    check_meter(3, 200, 250, (unsigned long long)flood + 160, 2, "5 ns into a quantum earns nothing");
    run(bytes, 64, flood + 176);
    check_meter(3, 220, 19, (unsigned long long)flood + 176, 2, "flood, one more quantum");
    check_value(cont(run_phv, 6), 1, "flood turns yellow");

    /* idle over 2^32 ns on profile 2: 2^28 - 1 quanta of 20 and 25 overflow 32 bits before the cap */
    run(bytes, 64, flood + 176 + 0x200000000LL);
    check_meter(3, 0xFFFFFE00u, 0xFFFFFE00u, (unsigned long long)flood + 176 + 0x200000000ull, 2,
                "idle credit capped at the bursts");
    check_value(cont(run_phv, 6), 0, "full profile 2 buckets, green");

    /* profile 3: an idle of 2^40 ns earns the 255 quanta of 4.29 s, both rates with the exponent of MTR_CIR */
    bytes[19] = 4;
    meter_word(4, 0, 0, (unsigned long long)base, 3);
    run(bytes, 64, base + 0x10000000005LL);
    check_meter(4, 25244, 50744, 0x10100000005ull, 3, "idle of 2^40 ns earns 4.29 s");
    check_value(cont(run_phv, 6), 0, "green after the capped idle");
    run(bytes, 64, base + 0x10001800005LL);
    check_meter(4, 25088, 50688, 0x10101000005ull, 3, "one 2^24 ns quantum for both rates");

    /* aware profile, protocol 0x11 pre-colors yellow */
    meter_word(2, 20000, 20000, 0x102004200ull, 1);
    bytes[19] = 2;
    run(bytes, 64, base + 0x2004200);
    check_value(cont(run_phv, 6), 1, "pre-colored yellow");
    check_meter(2, 20000, 3616, 0x102004200ull, 1, "pre-colored yellow takes from the peak level");

    /* counter wraps its byte count into the high word */
    memset(word, 0, sizeof(word));
    {
        unsigned int words[24];
        memset(words, 0, sizeof(words));
        words[0] = 0xFFFFFFFFu;
        words[1] = 0;
        words[2] = 0xFFFFFFF0u;
        staging(words, 4);
        ordered(CMD(6, 1, 0, 4, 0, 2), "counter write");
    }
    run(bytes, 64, base);
    km_count_peek(4, 2, word);
    check_value(word[0], 0, "packet count carries");
    check_value(word[1], 1, "packet count high word");
    check_value(word[2], 0x30, "byte count low word");
    check_value(word[3], 1, "byte count carries");
}

/* an action error cancels the hit's operations, and the default action's too */

static void test_cancel(void)
{
    unsigned char bytes[64];
    unsigned int words[24];
    unsigned int word[4];
    unsigned int before[6];
    unsigned int after[6];
    unsigned char key[16];
    unsigned int index;
    int i;

    km_reset();
    base_parser();

    /* stage 5: exact hit on the source, instruction 2 counts at immediate index 3 with action data */
    wr(STAGE(5, 0x100), 1u << 1);
    wr(STAGE(5, 0x104), 1u << 2);
    wr(STAGE(5, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(5, 0x004), 0xFFFFFFFFu);
    wr(STAGE(5, 0x008), 0xFFFFFFFFu);
    wr(STAGE(5, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(5, 0x204), 4);
    wr(STAGE(5, 0x200), 1u | (5u << 4) | (10u << 12));
    wr(STAGE(5, 0x300 + 4 * 2), (1u << 4) | (1u << 14));
    wr(STAGE(5, 0x120), (1u << 14) | (3u << 15));
    set_instr(5, 2, 1, 9, -1, 0, 0);
    memset(key, 0, sizeof(key));
    key[0] = 0x01;
    key[2] = 0xA8;
    key[3] = 0xC0;
    index = crc_key(key, 0x04C11DB7u, 0) & 0x1FFu;
    commit();

    /* immediate counter index 3 sits at [167:159], bit 31 of word 4 and bit 0 of word 5 */
    memset(words, 0, sizeof(words));
    words[0] = 0xC0A80001u;
    words[4] = 4u | (1u << 31);
    words[5] = 1u | (1u << 16) | (2u << 17);
    staging(words, 6);
    command(CMD(0, 1, 0, 5, 0, index));

    memcpy(bytes, frame, 64);
    run(bytes, 64, 0);
    check_value(cont(run_phv, 1), 9, "hit runs instruction 2");
    km_count_peek(5, 3, word);
    check_value(word[0], 1, "hit counts at immediate index 3");
    km_count_peek(5, 0, word);
    check_value(word[0], 0, "default counter untouched on a hit");
    check_value(run_en[21], (1u << 1) | (1u << 3) | (1u << 8), "cycle 6: action data, counter, instruction");
    check_value(run_en[22], 1u << 3, "cycle 11: counter write-back");

    /* double-bit error in the action data word */
    command(CMD(0, 2, 0, 5, 1, 4));
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[2] ^= 0x5u;
    staging(words, 24);
    command(CMD(0, 3, 0, 5, 1, 4));
    km_mem_peek(5, 3, 3, before);
    run(bytes, 64, 0);
    km_mem_peek(5, 3, 3, after);
    check_value(cont(run_phv, 1), 0, "default action replaces the hit");
    check(memcmp(before, after, sizeof(before)) == 0, "cancelled counter word written back unchanged");
    km_count_peek(5, 0, word);
    check_value(word[0], 0, "default action's counter does not run");
    check_value(run_en[21], (1u << 1) | (1u << 3) | (1u << 8), "cancelled operation still reads");
    check_value(run_en[22], 1u << 3, "cancelled operation still writes back");
    check_value((run_desc[1] >> 6) & 1u, 1, "error flag");

    /* a cancelled operation writes back the corrected word after a single-bit error */
    ordered(CMD(6, 2, 0, 5, 0, 3), "raw counter read");
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[1] ^= 0x10u;
    staging(words, 24);
    ordered(CMD(6, 3, 0, 5, 0, 3), "raw counter write");
    wr(0x200, 0);
    run(bytes, 64, 0);
    km_mem_peek(5, 3, 3, after);
    check_value(cont(run_phv, 1), 0, "default action replaces the hit again");
    check(memcmp(before, after, sizeof(before)) == 0, "cancelled operation writes back the corrected word");
    check_value(rd(0x200), 1, "ERR_SBE of the cancelled operation's read");

    /* a miss runs the default action's counter at index zero */
    set_src(bytes, 0x0A000001u);
    run(bytes, 64, 0);
    km_count_peek(5, 0, word);
    check_value(word[0], 1, "default action counts on a miss");
    check_value(word[2], 64, "default action byte count");
    check_value(run_en[21], 1u << 3, "default action reads only the counter");

    /* action data and counter words both uncorrectable: two lookups, the second overflows the log */
    km_set_cycle(7000);
    ordered(CMD(6, 2, 0, 5, 0, 3), "raw counter read");
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[0] ^= 0x3u;
    staging(words, 24);
    ordered(CMD(6, 3, 0, 5, 0, 3), "raw counter write");
    wr(0x204, 0);
    wr(0x208, 0);
    memcpy(bytes, frame, 64);
    km_set_cycle(7100);
    run(bytes, 64, 0);
    check_value(cont(run_phv, 1), 0, "default action replaces the hit with two errors");
    check_value(rd(0x204), 2, "ERR_DBE of the action data and counter lookups");
    check_value(rd(0x208), 1u | 2u | (5u << 2) | (1u << 5) | (4u << 9), "ERR_LOG unit 1 word 4 with overflow");
}

/* conditional operations */

#define COND_B(k) (k)
#define COND_H(k) (32 + (k))
#define COND_W(k) (64 + (k))

static unsigned int cond_mask(int width)
{
    return width == 32 ? 0xFFFFFFFFu : (1u << width) - 1;
}

static unsigned int cond_ad_operand(const unsigned char *ad, int b, int width)
{
    unsigned int value = 0;
    int i;

    for (i = width / 8 - 1; i >= 0; i--)
        value = (value << 8) | (b + i < 16 ? ad[b + i] : 0u);
    return value;
}

static void test_conditional(void)
{
    static const int zero_cont[3] = {COND_B(1), COND_H(0), COND_W(8)};
    static const int a_cont[3] = {COND_B(0), COND_H(9), COND_W(0)};
    static const int b_cont[3] = {COND_B(7), COND_H(10), COND_W(1)};
    static const int ad_zero[3] = {8, 8, 8};
    static const int ad_nonzero[3] = {5, 3, 15};
    static const unsigned int def_ad[4] = {0, 0x44332211u, 0, 0x88776655u};
    unsigned char ad[16];
    unsigned char bytes[64];
    unsigned int phv_in[56];
    unsigned int hv;
    unsigned int md[5];
    unsigned int instr[16];
    unsigned int before;
    char what[96];
    int opc;
    int w;
    int kind;
    int taken;
    int k;
    int i;

    km_reset();
    base_parser();
    for (k = 0; k < 8; k++) {
        wr(0x1100 + 4 * COND_B(10 + k), fmap(0, 1, 20 + k));
        wr(0x1100 + 4 * COND_H(1 + k), fmap(0, 1, 28 + 2 * k));
    }
    wr(0x1100 + 4 * COND_H(9), fmap(0, 1, 44));
    wr(0x1100 + 4 * COND_H(10), fmap(0, 1, 46));
    for (k = 0; k < 6; k++)
        wr(0x1100 + 4 * COND_W(2 + k), fmap(0, 1, 24 + 4 * k));
    wr(0x1100 + 4 * COND_W(9), fmap(0, 1, 0));
    wr(0x1100 + 4 * COND_W(10), fmap(0, 1, 4));
    for (i = 0; i < 4; i++)
        wr(STAGE(2, 0x180 + 4 * i), def_ad[i]);
    for (i = 0; i < 16; i++)
        ad[i] = (unsigned char)(def_ad[i >> 2] >> (8 * (i & 3)));
    wr(STAGE(2, 0x100), 0);
    commit();
    memcpy(bytes, frame, 64);
    km_parse(bytes, 64, 1, 128, 0, 0, phv_in, &hv, md);

    /* one instruction per operation and width, both outcomes of every operand B source */
    for (opc = 11; opc <= 15; opc++)
        for (w = 0; w < 3; w++) {
            int width = 8 << w;
            int dst[8];
            unsigned int expect[8];

            memset(instr, 0, sizeof(instr));
            instr[13] = 0x5A5A5A5Au;
            for (kind = 0; kind < 4; kind++)
                for (taken = 0; taken < 2; taken++) {
                    int slot = 2 * kind + taken;
                    int a;
                    int b;
                    unsigned int va;
                    unsigned int vb;
                    int cond;

                    dst[slot] = w == 0 ? COND_B(10 + slot) : w == 1 ? COND_H(1 + slot) : COND_W(2 + slot % 6);
                    if (w == 2 && slot >= 6)
                        dst[slot] = COND_W(slot == 6 ? 9 : 10);
                    if (opc == 11 || opc == 12) {
                        a = ((opc == 11) == taken) ? a_cont[w] : zero_cont[w];
                        b = kind == 0 ? b_cont[w] - 32 * w : kind == 1 ? ad_nonzero[w] : kind == 2 ? 1 : 0x15;
                    } else {
                        int nonzero = (opc == 13) == taken;
                        a = a_cont[w];
                        if (kind == 0)
                            b = (nonzero ? b_cont[w] : zero_cont[w]) - 32 * w;
                        else if (kind == 1)
                            b = nonzero ? ad_nonzero[w] : ad_zero[w];
                        else if (kind == 2)
                            b = nonzero;
                        else
                            b = nonzero ? 0x15 : 0;
                    }
                    put_slot(instr, slot, opslot(dst[slot], opc, a - 32 * w, kind, b));

                    va = cont(phv_in, a);
                    if (kind == 0)
                        vb = cont(phv_in, 32 * w + b);
                    else if (kind == 1)
                        vb = cond_ad_operand(ad, b, width);
                    else if (kind == 2)
                        vb = instr[12 + b] & cond_mask(width);
                    else
                        vb = (unsigned int)b;
                    before = cont(phv_in, dst[slot]);
                    cond = opc == 11 ? va != 0 : opc == 12 ? va == 0 : opc == 13 ? vb != 0 : opc == 14 ? vb == 0 : 0;
                    check(opc == 15 || cond == taken, "conditional case built with the intended outcome");
                    expect[slot] = cond ? (opc <= 12 ? vb : va) : before;
                    check(before != 0 && (opc == 15 || before != (opc <= 12 ? vb : va)),
                          "conditional destination distinguishable from its result");
                }
            write_def_instr(2, instr);
            commit();
            run(bytes, 128, 0);
            for (i = 0; i < 8; i++) {
                snprintf(what, sizeof(what), "opc %d width %d operand B kind %d %s", opc, width, i / 2,
                         (i & 1) ? "taken" : "not taken");
                check_value(cont(run_phv, dst[i]), expect[i], what);
            }
        }

    /* the lowest slot wins, also when a conditional operation leaves the destination unchanged */
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(COND_B(10), 11, 1, 3, 7));
    put_slot(instr, 1, opslot(COND_B(10), 0, 0, 3, 9));
    put_slot(instr, 2, opslot(COND_H(1), 14, 9, 3, 4));
    put_slot(instr, 3, opslot(COND_H(1), 0, 0, 3, 9));
    put_slot(instr, 4, opslot(COND_W(2), 15, 0, 3, 0));
    put_slot(instr, 5, opslot(COND_W(2), 0, 0, 3, 9));
    put_slot(instr, 6, opslot(COND_B(11), 12, 1, 3, 7));
    put_slot(instr, 7, opslot(COND_B(11), 0, 0, 3, 9));
    put_slot(instr, 8, opslot(COND_W(3), 13, 0, 3, 1));
    put_slot(instr, 9, opslot(COND_W(3), 0, 0, 3, 9));
    write_def_instr(2, instr);
    commit();
    run(bytes, 128, 0);
    check_value(cont(run_phv, COND_B(10)), cont(phv_in, COND_B(10)), "CSET not taken in slot 0 beats SET in slot 1");
    check_value(cont(run_phv, COND_H(1)), cont(phv_in, COND_H(1)), "CCOPYZ not taken in slot 2 beats SET in slot 3");
    check_value(cont(run_phv, COND_W(2)), cont(phv_in, COND_W(2)), "opc 15 in slot 4 beats SET in slot 5");
    check_value(cont(run_phv, COND_B(11)), 7, "CSETZ taken in slot 6 beats SET in slot 7");
    check_value(cont(run_phv, COND_W(3)), cont(phv_in, COND_W(0)), "CCOPY taken in slot 8 beats SET in slot 9");
}

/* raw writes of register and counter words, and the operations within two slots after them */

static void raw_word(int tgt, int alu, int index, unsigned int *words)
{
    int i;

    ordered(CMD(tgt, 2, 0, 4, alu, index), "raw read");
    for (i = 0; i < 6; i++)
        words[i] = rd(0x0C0 + 4 * i);
}

static void test_raw_window(void)
{
    unsigned char bytes[64];
    unsigned int words[24];
    unsigned int clean[6];
    unsigned int stored[6];
    unsigned int count[4];
    int i;

    km_reset();
    base_parser();

    /* stage 4: alu 0 adds one to cell 0, result the old cell into W3, counter 0 counts */
    wr(STAGE(4, 0x100), 0);
    wr(STAGE(4, 0x200), 7u | (10u << 4));
    wr(STAGE(4, 0x120), (1u << 5) | (3u << 7) | (1u << 14) | (3u << 15));
    wr(STAGE(4, 0x500), pctl(0, 0, 2, 0, 7, 0, 0, 0, 0, 0, 1, 67));
    wr(STAGE(4, 0x504), pexp(0, 0, 2, 1, 0, 0, 0, 0));
    wr(STAGE(4, 0x508), 1);
    commit();
    memcpy(bytes, frame, 64);

    /* a clean word written raw is forwarded one and two slots later */
    memset(words, 0, sizeof(words));
    words[0] = 0x100;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 4, 0, 0), "register write");
    raw_word(4, 0, 0, words);
    words[0] = 0x200;
    km_secded_encode(0, words, clean);
    memcpy(words, clean, sizeof(clean));
    staging(words, 6);
    km_set_cycle(1000);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write");
    km_set_cycle(1002);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0x200, "one slot after a clean raw write");
    km_set_cycle(1004);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0x201, "two slots after a clean raw write");

    /* a flipped data bit is used as written within two slots, and corrected later */
    raw_word(4, 0, 0, words);
    words[0] ^= 1u << 4;
    staging(words, 6);
    wr(0x200, 0);
    km_set_cycle(2000);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write with a flipped bit");
    km_set_cycle(2004);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0x212, "two slots after: the flipped bit is used");
    check_value(rd(0x200), 0, "two slots after: nothing counted");
    check_value(km_reg_peek(4, 0, 0), 0x213, "two slots after: written back from the raw data");
    raw_word(4, 0, 0, stored);
    check_value((unsigned int)km_secded_decode(0, stored, words), 0, "written back with new check bits");
    km_set_cycle(3000);
    raw_word(4, 0, 0, words);
    words[0] ^= 1u << 8;
    staging(words, 6);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write with another flipped bit");
    km_set_cycle(3006);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0x213, "three slots after: corrected");
    check_value(rd(0x200), 1, "three slots after: counted");

    /* two flipped data bits: used as written within the window, zero outside */
    raw_word(4, 0, 0, words);
    words[0] ^= 0x3u << 12;
    staging(words, 6);
    wr(0x204, 0);
    wr(0x208, 0);
    km_set_cycle(4000);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write with two flipped bits");
    km_set_cycle(4002);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0x3214, "one slot after two flipped bits: used as written");
    check_value(rd(0x204), 0, "one slot after two flipped bits: no error");
    check_value((run_desc[1] >> 6) & 1u, 0, "one slot after two flipped bits: header not flagged");
    raw_word(4, 0, 0, words);
    words[0] ^= 0x3u << 12;
    staging(words, 6);
    km_set_cycle(5000);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write with two flipped bits again");
    km_set_cycle(5010);
    run(bytes, 100, 0);
    check_value(cont(run_phv, 67), 0, "five slots after two flipped bits: zero word");
    check_value(rd(0x204), 1, "five slots after two flipped bits: counted");

    /* commands: a read uses the raw data unchecked, a raw read returns the raw word */
    raw_word(4, 0, 0, words);
    words[1] ^= 1u << 9;
    staging(words, 6);
    wr(0x200, 0);
    km_set_cycle(6000);
    ordered(CMD(4, 3, 0, 4, 0, 0), "register raw write before a read");
    km_set_cycle(6002);
    ordered(CMD(4, 0, 0, 4, 0, 1), "register read one slot later");
    check_value(rd(0x0C0), 1u << 9, "read within the window returns the raw data bits");
    check_value(rd(0x008) & 0xC0u, 0, "read within the window reports no error");
    km_set_cycle(6004);
    ordered(CMD(4, 2, 0, 4, 0, 1), "register raw read two slots later");
    check_value(rd(0x0C4), words[1], "raw read within the window returns the raw word");
    km_set_cycle(6006);
    ordered(CMD(4, 0, 0, 4, 0, 1), "register read three slots later");
    check_value(rd(0x0C0), 0, "read outside the window corrects");
    check_value(rd(0x008) & 0xC0u, 0x40u, "read outside the window reports cmd_sbe");

    /* counter: a clearing read within the window and the next header */
    ordered(CMD(6, 2, 0, 4, 0, 0), "counter raw read");
    for (i = 0; i < 6; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[0] ^= 1u << 20;
    staging(words, 6);
    km_set_cycle(7000);
    ordered(CMD(6, 3, 0, 4, 0, 0), "counter raw write");
    km_set_cycle(7002);
    run(bytes, 100, 0);
    km_count_peek(4, 0, count);
    check_value(count[0], words[0] + 1, "counter one slot after a raw write counts from the raw data");
    km_set_cycle(7004);
    ordered(CMD(6, 0, 1, 4, 0, 0), "clearing counter read two slots after");
    check_value(rd(0x0C0), words[0] + 1, "clearing read takes the forwarded count");
}

/* ordered commands, program registers and activity counters */

static void test_ordered_and_activity(void)
{
    unsigned char bytes[64];
    unsigned int words[24];
    int data = 0;
    int tgt;
    int stage;
    int unit;
    int op;
    int read;
    int write;
    unsigned int memen;

    km_reset();
    check_value(rd(STAGE(0, 0x710)), 0, "PWR_MEMEN does not count the sweep");
    check(km_pwr_exact(0, 0x710), "sweep count exact");
    check(km_axil_read(STAGE(0, 0x720), &data) == KM_RESP_UNPREDICTED, "PWR_OPEN is not predicted");
    check(km_axil_read(STAGE(0, 0x714), &data) == 2, "gap after PWR_MEMEN unmapped");
    check(km_axil_write(STAGE(0, 0xF00), 0) == 2, "active view clear refused");
    wr(STAGE(0, 0x710), 5);
    check_value(rd(STAGE(0, 0x710)), 0, "PWR_MEMEN cleared");
    check_value(rd(STAGE(0, 0xF10)), 0, "PWR_MEMEN read at the active view");

    /* register masks and readback */
    wr(STAGE(6, 0x124), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x124)), 0x7F7F7F7Fu, "SEQ_IDX fields");
    wr(STAGE(6, 0x018), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x018)), 0xFFFFu, "KX_TLANE lanes 8 and 9");
    wr(STAGE(6, 0x400), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x400)), 1, "TC_CTRL");
    wr(STAGE(6, 0x574), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x574)), 0x1F1F1F1Fu, "SFU_PEXP of alu 1 program 3");
    wr(STAGE(6, 0x570), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x570)), 0x7FFFFFFFu, "SFU_PCTL");
    wr(STAGE(6, 0x678), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x678)), 0xFFFFFFu, "MTR_CBS of profile 7");
    wr(STAGE(6, 0x670), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x670)), 0x031F0FFFu, "MTR_CIR");
    wr(STAGE(6, 0x674), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x674)), 0x00000FFFu, "MTR_PIR");
    wr(STAGE(6, 0x680), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x680)), 0x7F7Fu, "MTR_CTL");
    wr(STAGE(6, 0x300), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x300)), 0x3FFFFFu, "ACT_CTL");
    wr(STAGE(6, 0x120), 0xFFFFFFFFu);
    check_value(rd(STAGE(6, 0x120)), 0x3FFFFFu, "SEQ_DEF_CTL");
    check(km_axil_read(STAGE(6, 0x50C), &data) == 2, "SFU gap unmapped");
    check_value(rd(STAGE(6, 0xD70)), 0, "active view before the commit");
    base_parser();
    wr(STAGE(6, 0x100), 1);
    commit();
    check_value(rd(STAGE(6, 0xD70)), 0x7FFFFFFFu, "active view after the commit");
    check_value(rd(STAGE(6, 0x574)), 0x1F1F1F1Fu, "shadow copied at the commit");
    check_value(rd(STAGE(0, 0x710)), 64, "commit copy reads and writes 32 instruction words");

    /* stage 0 counts with alu 0 on unit 1, and stage 1 runs a meter without a meter unit */
    wr(STAGE(0, 0x100), 1u << 2);
    wr(STAGE(0, 0x104), 2u << 2);
    wr(STAGE(0, 0x200), 7u << 4);
    wr(STAGE(0, 0x120), (1u << 5) | (3u << 7));
    wr(STAGE(1, 0x100), 0);
    wr(STAGE(1, 0x120), 1u << 11);
    commit();
    for (stage = 0; stage < 8; stage++)
        wr(STAGE(stage, 0x710), 0);
    check_value(rd(STAGE(0, 0x700)), 0, "PWR_SLOTS zero");

    memcpy(bytes, frame, 64);
    run(bytes, 64, 0);
    run(bytes, 64, 0);
    check_value(rd(STAGE(0, 0x700)), 2, "PWR_SLOTS");
    check_value(rd(STAGE(7, 0x700)), 2, "PWR_SLOTS of a bypassed stage");
    check_value(rd(STAGE(0, 0x704)), 0, "PWR_XLOOK");
    check_value(rd(STAGE(0, 0x708)), 2, "PWR_TLOOK");
    check_value(rd(STAGE(0, 0x70C)), 2, "PWR_RMW");
    check_value(rd(STAGE(0, 0x710)), 4, "PWR_MEMEN: read and write-back per header");
    check(!km_pwr_exact(1, 0x70C), "operation without a unit leaves PWR_RMW open");
    check(km_pwr_exact(1, 0x710), "PWR_MEMEN of stage 1 exact");

    /* ordered command placement and enables */
    memset(words, 0, sizeof(words));
    words[0] = 0x1234u;
    staging(words, 1);
    command(CMD(4, 1, 0, 0, 0, 9));
    check(km_ordered_peek(&tgt, &stage, &unit, &op) == 1, "peek finds the command");
    check(tgt == 4 && stage == 0 && unit == 1 && op == 1, "peek fields");
    km_ordered_enables(&stage, &unit, &read, &write);
    check(stage == 0 && unit == 1 && read == 1 && write == 1, "write enables read and write");
    check_value(km_reg_peek(0, 0, 9), 0, "no effect before the apply");
    run(bytes, 64, 0);
    check_value(km_reg_peek(0, 0, 9), 0, "no effect for a header before the apply");
    km_ordered_apply();
    check_value(km_reg_peek(0, 0, 9), 0x1234u, "effect after the apply");
    memen = rd(STAGE(0, 0x710));
    check_value(memen, 8, "PWR_MEMEN with the command");
    check_value(rd(STAGE(0, 0x70C)), 4, "PWR_RMW with the command");
    command(CMD(4, 0, 0, 0, 0, 9));
    km_ordered_enables(&stage, &unit, &read, &write);
    check(unit == 1 && read == 1 && write == 0, "normal read enables only a read");
    km_ordered_apply();
    check_value(rd(STAGE(0, 0x710)), 9, "PWR_MEMEN with the read");
    command(CMD(5, 0, 0, 2, 0, 0));
    km_ordered_enables(&stage, &unit, &read, &write);
    check(stage == 2 && unit == -1 && read == 0 && write == 0, "no meter unit, no enables");
    km_ordered_apply();
    check_value(rd(0x0C0), 0, "command without a unit returns zero");
    check(!km_pwr_exact(2, 0x70C), "command without a unit leaves PWR_RMW open");
    wr(STAGE(2, 0x70C), 0);
    check(km_pwr_exact(2, 0x70C), "a clear closes it");

    /* a commit applies a queued command first */
    command(CMD(4, 1, 0, 0, 0, 10));
    wr(0x00C, 1);
    km_commit_flip();
    check(km_ordered_pending() == 0, "flip applies the queued command");
    km_commit_done();
    check_value(km_reg_peek(0, 0, 10), 0x1234u, "queued command took effect");
}

/* memory unit commands to a unit in a register, meter or counter role */

static void test_rmw_memcmd(void)
{
    unsigned int words[24];
    unsigned int status;
    int i;

    km_reset();
    wr(STAGE(0, 0x200), (7u << 4) | (9u << 8) | (10u << 12));
    commit();
    memset(words, 0, sizeof(words));
    words[0] = 0x5A5A0001u;
    staging(words, 1);
    ordered(CMD(4, 1, 0, 0, 0, 6), "register write cell 6");
    wr(STAGE(0, 0x710), 0);
    wr(0x008, 0x3F0u);

    /* normal and raw writes change nothing, reads return zero */
    for (i = 0; i < 24; i++)
        words[i] = 0xFFFFFFFFu;
    staging(words, 24);
    command(CMD(0, 1, 0, 0, 1, 1));
    command(CMD(0, 3, 0, 0, 1, 1));
    command(CMD(0, 3, 0, 0, 3, 1));
    check_value(km_reg_peek(0, 0, 6), 0x5A5A0001u, "cell 6 after memory writes to its unit");
    check_value(km_reg_peek(0, 0, 7), 0, "cell 7 after memory writes to its unit");
    command(CMD(0, 0, 0, 0, 1, 1));
    check_value(rd(0x0C0 + 8), 0, "memory read of a register unit");
    command(CMD(0, 2, 0, 0, 2, 0));
    check_value(rd(0x0C0), 0, "raw memory read of a meter unit");
    status = rd(0x008);
    check((status & 0x10u) && !(status & 0xC0u), "status after the commands");
    check_value(rd(STAGE(0, 0x710)), 0, "PWR_MEMEN without an access");

    /* an unused unit is accessed */
    command(CMD(0, 1, 0, 0, 4, 1));
    command(CMD(0, 0, 0, 0, 4, 1));
    check_value(rd(0x0C0 + 8), 0xFFFFFFFFu, "memory read of an unused unit");
    check_value(rd(STAGE(0, 0x710)), 2, "PWR_MEMEN of two accesses");

    /* the role of the active epoch decides */
    wr(STAGE(0, 0x200), 7u << 16);
    command(CMD(0, 0, 0, 0, 1, 1));
    check_value(rd(0x0C0 + 8), 0, "shadow role does not open a register unit");
    commit();
    command(CMD(0, 0, 0, 0, 1, 1));
    check_value(rd(0x0C0 + 8), 0x5A5A0001u, "register unit read after it lost its role");
    command(CMD(0, 0, 0, 0, 4, 1));
    check_value(rd(0x0C0 + 8), 0, "unused unit read after it became a register unit");
}

/* hash and zero index sources, and a gateway skip that runs nothing */

static void test_index_sources(void)
{
    unsigned char bytes[64];
    unsigned char key[16];
    unsigned int word[4];
    unsigned int hash0;
    unsigned int hash1;
    int cell;
    int index;

    km_reset();
    base_parser();
    wr(STAGE(6, 0x100), 0);
    wr(STAGE(6, 0x104), 1u | (1u << 6) | (9u << 8));
    wr(STAGE(6, 0x108), 0);
    wr(STAGE(6, 0x10C), 0xFF);
    wr(STAGE(6, 0x110), 0x40);
    wr(STAGE(6, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(6, 0x004), 0xFFFFFFFFu);
    wr(STAGE(6, 0x008), 0xFFFFFFFFu);
    wr(STAGE(6, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(6, 0x020), 1);
    wr(STAGE(6, 0x024), 0x1111u);
    wr(STAGE(6, 0x028), 3);
    wr(STAGE(6, 0x02C), 0x2222u);
    wr(STAGE(6, 0x200), 7u | (10u << 4) | (9u << 8));
    wr(STAGE(6, 0x120), (1u << 5) | (1u << 7) | (1u << 11) | (3u << 12) | (1u << 14) | (1u << 15));
    wr(STAGE(6, 0x504), pexp(2, 1, 0, 0, 0, 0, 0, 0));
    wr(STAGE(6, 0x508), 1);
    wr(STAGE(6, 0x680), 0x7Fu);
    commit();

    memset(key, 0, sizeof(key));
    key[0] = 0x01;
    key[2] = 0xA8;
    key[3] = 0xC0;
    hash0 = crc_key(key, 0x1EDC6F41u, 0x1111u);
    hash1 = crc_key(key, 0x814141ABu, 0x2222u);
    cell = (int)(hash0 >> 21);
    index = (int)(hash1 >> 23);

    memcpy(bytes, frame, 64);
    run(bytes, 80, 0x12345678LL);
    check_value(km_reg_peek(6, 0, cell), 1, "alu 0 cell from h0[31:21]");
    km_count_peek(6, index, word);
    check_value(word[0], 1, "counter index from h1[31:23]");
    check_value(word[2], 80, "counter adds the frame length");
    km_meter_peek(6, 0, word);
    check_value(word[2], 0x12345678u, "meter index zero");
    check_value(run_en[25], 0x7u, "three units read");
    check_value(run_en[26], 0x7u, "three units written back");

    /* ttl 0x41 fails the gateway, which skips to table 9 */
    bytes[22] = 0x41;
    run(bytes, 80, 0x12345679LL);
    check_value(run_en[25] | run_en[26], 0, "a skip reads and writes nothing");
    km_meter_peek(6, 0, word);
    check_value(word[2], 0x12345678u, "a skip runs no meter");
    check_value(rd(STAGE(6, 0x70C)), 3, "PWR_RMW counts the three operations of the first header");
}

/* egress pass */

static void egr_tuser(unsigned int *tuser, unsigned int eport, unsigned int flen, unsigned long long ts,
                      unsigned int iport, unsigned int queue, unsigned int qdepth, unsigned int qdelay,
                      unsigned int iepoch, unsigned int bridge)
{
    memset(tuser, 0, 6 * sizeof(tuser[0]));
    put_field(tuser, 0, 8, eport);
    put_field(tuser, 8, 16, flen);
    put_field(tuser, 24, 32, (unsigned int)ts);
    put_field(tuser, 56, 32, (unsigned int)(ts >> 32));
    put_field(tuser, 88, 8, iport);
    put_field(tuser, 96, 8, queue);
    put_field(tuser, 104, 16, qdepth);
    put_field(tuser, 120, 32, qdelay);
    put_field(tuser, 152, 1, iepoch);
    put_field(tuser, 160, 32, bridge);
}

static void arb_cycles(int slots, int ingress, int egress, int *grants, int *taken_counts)
{
    int k;

    taken_counts[0] = taken_counts[1] = 0;
    for (k = 0; k < slots; k++) {
        int grant = km_arb_grant();
        int wants = grant ? egress : ingress;
        grants[k] = grant;
        km_arb_even(1, wants ? grant : -1);
        if (wants)
            taken_counts[grant]++;
        km_arb_odd(ingress, egress);
    }
}

static void test_arbiter(void)
{
    int grants[64];
    int counts[2];
    int ok;
    int k;

    km_reset();
    check_value((unsigned int)km_arb_grant(), 0, "grant resets to ingress");
    check_value(rd(0x01C), 0x107u, "REG_ARB reset");

    /* 7 to 1 under saturation */
    arb_cycles(32, 1, 1, grants, counts);
    ok = 1;
    for (k = 0; k < 32; k++)
        if (grants[k] != ((k % 8) == 7))
            ok = 0;
    check(ok, "weights 7 and 1 give seven ingress grants, then one egress");

    /* neither waiting keeps the last taker, egress took last here */
    arb_cycles(4, 0, 0, grants, counts);
    check(grants[0] == 0 && grants[1] == 1 && grants[2] == 1 && grants[3] == 1,
          "neither waiting keeps the grant with the last taker");

    /* egress alone: every slot */
    arb_cycles(16, 0, 1, grants, counts);
    check_value((unsigned int)counts[1], 16, "egress alone takes every slot");

    /* 1 to 15 */
    km_reset();
    wr(0x01C, 0x0F01u);
    arb_cycles(48, 1, 1, grants, counts);
    ok = 1;
    for (k = 0; k < 48; k++)
        if (grants[k] != ((k % 16) != 0))
            ok = 0;
    check(ok, "weights 1 and 15 give one ingress grant, then fifteen egress");

    /* a weight of zero acts as one */
    km_reset();
    wr(0x01C, 0);
    check_value(rd(0x01C), 0, "REG_ARB holds zero weights");
    arb_cycles(8, 1, 1, grants, counts);
    check(counts[0] == 4 && counts[1] == 4 && grants[0] == 0 && grants[1] == 1, "zero weights alternate");

    /* closed slots use no grant */
    km_reset();
    counts[0] = counts[1] = 0;
    ok = 1;
    for (k = 0; k < 48; k++) {
        int grant = km_arb_grant();
        int open = (k % 3) != 2;
        km_arb_even(open, open ? grant : -1);
        if (open)
            counts[grant]++;
        if (open && (counts[0] + counts[1]) % 8 == 0 && counts[1] != (counts[0] + counts[1]) / 8)
            ok = 0;
        km_arb_odd(1, 1);
    }
    check(ok && counts[0] == 28 && counts[1] == 4, "closed slots leave the shares of the open ones");

    /* a grant not taken uses the turn */
    km_reset();
    for (k = 0; k < 7; k++) {
        km_arb_even(1, -1);
        km_arb_odd(1, 1);
    }
    check_value((unsigned int)km_arb_grant(), 1, "seven untaken ingress grants end the ingress turn");

    /* the run saturates at 15 */
    km_reset();
    wr(0x01C, 0x010Fu);
    for (k = 0; k < 40; k++) {
        km_arb_even(1, 0);
        km_arb_odd(1, 0);
    }
    km_arb_even(1, 0);
    km_arb_odd(1, 1);
    check_value((unsigned int)km_arb_grant(), 1, "a saturated run of 15 ends the turn at weight 15");
}

static void test_egress(void)
{
    unsigned int tuser[6];
    unsigned int phv[56];
    unsigned int md[5];
    unsigned int hv = 0;
    unsigned int desc[4];
    unsigned int mem_en[32];
    unsigned int instr[16];
    unsigned char out[160];
    int out_len = 0;
    int data;

    km_reset();
    check_value(rd(0x018), 0, "REG_PASS reset");
    wr(0x018, 0xFFFFFFFFu);
    check_value(rd(0x018), 1, "REG_PASS keeps bit 0");
    wr(0x01C, 0xFFFFFFFFu);
    check_value(rd(0x01C), 0xF0Fu, "REG_ARB keeps its weights");
    wr(0x01C, 0x107u);
    check_value(rd(0x22C), 0, "PKT_EGR reset");
    check(km_axil_write(0x22C, 1) == 2, "PKT_EGR is read-only");
    check_value(rd(STAGE(0, 0x100)), 1, "egress SEQ_CTRL resets to bypass");
    check_value(rd(STAGE(1, 0x900)), 1, "egress SEQ_CTRL active view resets to bypass");

    /* egress copies */
    wr(0x1000, 0x5u | (0u << 8));
    wr(0x1004, 0x4048u);
    wr(0x2094, 0xFFu);
    check_value(rd(0x2094), 0x9Fu, "DEP_DSC_BRIDGE keeps enable and index");
    wr(0x2094, 0x80u | 2u);
    wr(0x208C, 0x80u | 6u);
    wr(STAGE(0, 0x100), 1u << 1);
    wr(STAGE(0, 0x104), 1u << 2);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(6, 0, 0, 3, 6));
    put_slot(instr, 1, opslot(66, 0, 0, 2, 0));
    instr[12] = 0xCAFEF00Du;
    write_def_instr(0, instr);
    wr(STAGE(0, 0x124), 0x01020304u);

    /* shared registers seen from both passes */
    wr(0x1008, 0x1u);
    wr(0x1040, 14u);
    wr(STAGE(0, 0x200), 0x1u);
    wr(0x018, 0);
    check_value(rd(0x1008), 0x1u, "PRS_IPV4 shared");
    check_value(rd(0x1040), 14u, "PRS_HLEN shared");
    check_value(rd(STAGE(0, 0x200)), 0x1u, "EM_ROLES shared");
    check_value(rd(0x1000), 0, "ingress PRS_START untouched by the egress write");
    check_value(rd(0x1004), 0, "ingress PRS_PACE untouched");
    check_value(rd(0x2094), 0, "ingress DEP_DSC_BRIDGE untouched");
    check_value(rd(STAGE(0, 0x100)), 1, "ingress SEQ_CTRL still bypass");
    check_value(rd(STAGE(0, 0x124)), 0, "ingress SEQ_IDX untouched");
    check_value(rd(STAGE(0, 0x140)), 0, "ingress SEQ_DEF_INSTR untouched");

    /* ingress program: start state 1, header 0 of 14 bytes, accept */
    wr(0x1000, 0x1u);
    parser_entry(0, 0, 1, 0, 0, presult(0, 0, 1, 1, 0));
    wr(0x1100 + 4 * 64, fmap(1, 0, 19));
    wr(0x1100 + 4 * 65, fmap(1, 0, 15));
    wr(0x1100 + 4 * 32, fmap(1, 0, 13));
    wr(0x1100 + 4 * 0, fmap(1, 0, 11));
    wr(0x1100 + 4 * 1, fmap(1, 0, 12));
    wr(0x1100 + 4 * 2, fmap(1, 0, 23));
    wr(0x1100 + 4 * 3, fmap(1, 0, 24));
    wr(0x1100 + 4 * 4, fmap(1, 0, 0));
    wr(0x1100 + 4 * 33, fmap(1, 0, 1));
    wr(0x1100 + 4 * 5, fmap(1, 0, 31));
    wr(0x1100 + 4 * 34, fmap(1, 0, 30));
    wr(0x1100 + 4 * 67, fmap(1, 0, 3));
    wr(0x2040, 0x80u);
    wr(0x018, 1);
    wr(0x1000, 0x1u);
    wr(0x00C, 1);
    km_commit_flip();
    km_commit_done();
    check_value(rd(0x1800), 0x1u, "egress PRS_START active after the commit");
    check_value(rd(0x1804), 0x4048u, "egress PRS_PACE copied by the commit");
    check_value(rd(0x2894), 0x82u, "egress DEP_DSC_BRIDGE active");
    check_value(rd(STAGE(0, 0x924)), 0x01020304u, "egress SEQ_IDX active");
    check_value(rd(STAGE(0, 0x124)), 0x01020304u, "egress SEQ_IDX copied into the shadow");
    wr(0x018, 0);
    check_value(rd(0x1804), 0, "ingress PRS_PACE active");
    check_value(rd(STAGE(0, 0x900)), 1, "ingress SEQ_CTRL active");
    check(km_pace_slot_pass(64, 1) == 1 && km_pace_slot_pass(64, 0) == 0, "pacing per pass");

    /* metadata of an egress header */
    egr_tuser(tuser, 0x5A, 0x0222, 0x1122334455667788ULL, 0x07, 0xA3, 0xBEEF, 0x01020304u, 1, 0x89ABCDEFu);
    km_parse_egr(frame, 64, tuser, 0, phv, &hv, md);
    check_value(cont(phv, 64), 0x89ABCDEFu, "bridged metadata bytes 19 to 22");
    check_value(cont(phv, 65), 0x01020304u, "queue delay bytes 15 to 18");
    check_value(cont(phv, 32), 0xBEEFu, "queue depth bytes 13 and 14");
    check_value(cont(phv, 0), 0x5Au, "egress port byte 11");
    check_value(cont(phv, 1), 0xA3u, "queue byte 12");
    check_value(cont(phv, 2), 1u, "ingress epoch byte 23");
    check_value(cont(phv, 3), 1u, "pass byte 24");
    check_value(cont(phv, 4), 7u, "ingress port byte 0 from the egress tuser");
    check_value(cont(phv, 33), 0x0222u, "frame length bytes 1 and 2");
    check_value(cont(phv, 5), 0u, "byte 31 zero");
    check_value(cont(phv, 34), 0u, "bytes 30 and 31 zero");
    check_value(cont(phv, 67), 0x11223344u, "dequeue timestamp bytes 3 to 6");
    check_value((md[4] >> 5) & 1u, 1u, "MD_PASS of an egress header");
    check_value(md[0] & 0xFFu, 7u, "md port of an egress header");

    km_parse(frame, 64, 9, 128, 5, 0, phv, &hv, md);
    check(cont(phv, 64) == 0 && cont(phv, 65) == 0 && cont(phv, 32) == 0 && cont(phv, 0) == 0 &&
              cont(phv, 1) == 0 && cont(phv, 2) == 0 && cont(phv, 3) == 0,
          "egress bytes read zero for an ingress header");
    check_value((md[4] >> 5) & 1u, 0u, "MD_PASS of an ingress header");

    /* descriptors and enables of both passes */
    km_packet(frame, 64, 9, 128, 5, 0, out, &out_len, desc, mem_en);
    check_value((unsigned int)out_len, 14, "ingress output length");
    check_value(desc[2], 9u | (14u << 8) | (14u << 16), "ingress descriptor word 2, pass 0, egr 0");
    check_value(desc[3], 0, "ingress bridge zero without a select");
    check_value(mem_en[0] | mem_en[1] | mem_en[2], 0, "ingress stage 0 bypassed enables nothing");

    km_packet_egr(frame, 64, tuser, 0, out, &out_len, desc, mem_en);
    check_value((unsigned int)out_len, 14, "egress output length");
    check_value(desc[2], 7u | (14u << 8) | (14u << 16) | (1u << 24) | (1u << 25),
                "egress descriptor inport, pass and egr");
    check_value((desc[1] >> 5) & 1u, 1u, "egress mirror from its flags select");
    check_value(desc[3], 0xCAFEF00Du, "egress bridge from its select");
    check_value(mem_en[0], 0x1u, "egress stage 0 reads its way unit");
    check_value(rd(0x220), 2, "PKT_IN counts both inputs");
    check_value(rd(0x22C), 1, "PKT_EGR counts the egress input");

    /* an egress program drop carries the pass and no egr or bridge */
    wr(0x018, 1);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(6, 0, 0, 3, 7));
    put_slot(instr, 1, opslot(66, 0, 0, 2, 0));
    instr[12] = 0xCAFEF00Du;
    write_def_instr(0, instr);
    wr(0x00C, 1);
    km_commit_flip();
    km_commit_done();
    km_packet_egr(frame, 64, tuser, 0, out, &out_len, desc, mem_en);
    check_value((unsigned int)out_len, 0, "egress program drop leaves empty");
    check_value(desc[2], 7u | (14u << 16) | (1u << 24), "dropped egress header keeps the pass, no egr");
    check_value(desc[3], 0, "dropped egress header has no bridge");
    check_value(desc[1] & 0xFF10u, (1u << 4) | (0x10u << 8), "egress program drop reason");

    /* gap drop on the egress input */
    km_packet_egr(frame, 64, tuser, 1, out, &out_len, desc, mem_en);
    check_value(desc[2], 7u | (1u << 24), "egress gap drop descriptor word 2");
    check_value(rd(0x22C), 3, "PKT_EGR after three egress headers");

    /* the pass select does not reach shared or global registers */
    check(km_axil_read(0x1008, &data) == 0 && data == 1, "PRS_IPV4 read with PASS 1");
    wr(0x018, 0);
}

/* selector groups and hash operands */

static unsigned int sel_seed;

static unsigned int sel_random(void)
{
    sel_seed = sel_seed * 1103515245u + 12345u;
    return sel_seed >> 8;
}

static unsigned long long sel_imm(int pointer, int counter, int k, int source)
{
    return (unsigned long long)pointer | ((unsigned long long)counter << 31) | ((unsigned long long)k << 40) |
           ((unsigned long long)source << 44);
}

static int sel_row(int pointer, int k, unsigned int bucket)
{
    int mask = (1 << (k > 8 ? 8 : k)) - 1;

    return (pointer & 0x1FF & ~mask) | (int)(bucket & (unsigned int)mask);
}

/* bucket word tagged with its row and unit in the low 16 bits */
static unsigned int sel_tag(int unit, int row)
{
    return (unsigned int)row | ((unsigned int)unit << 12);
}

static void sel_bucket(int stage, int unit, int row)
{
    unsigned int words[24];

    memset(words, 0, sizeof(words));
    words[0] = sel_tag(unit, row) | (0xA5u << 16);
    staging(words, 6);
    command(CMD(0, 1, 0, stage, unit, row));
}

static void sel_exact_entry(int stage, int unit, int index, const unsigned char *key, int instr,
                            unsigned long long imm)
{
    unsigned int words[24];
    int i;

    memset(words, 0, sizeof(words));
    for (i = 0; i < 16; i++)
        words[i >> 2] |= (unsigned int)key[i] << (8 * (i & 3));
    put_field(words, 128, 48, imm);
    put_field(words, 176, 1, 1);
    put_field(words, 177, 5, (unsigned long long)instr);
    staging(words, 6);
    command(CMD(0, 1, 0, stage, unit, index));
}

static void sel_key_of(unsigned char *key, unsigned int address)
{
    memset(key, 0, 16);
    key[0] = (unsigned char)address;
    key[1] = (unsigned char)(address >> 8);
    key[2] = (unsigned char)(address >> 16);
    key[3] = (unsigned char)(address >> 24);
}

static void sel_flip_word(int stage, int unit, int row, unsigned int mask0)
{
    unsigned int words[24];
    int i;

    command(CMD(0, 2, 0, stage, unit, row));
    for (i = 0; i < 24; i++)
        words[i] = rd(0x0C0 + 4 * i);
    words[0] ^= mask0;
    staging(words, 24);
    command(CMD(0, 3, 0, stage, unit, row));
}

static void test_selector_registers(void)
{
    km_reset();
    check_value(rd(STAGE(3, 0x128)), 0, "SEQ_SEL reset");
    wr(STAGE(3, 0x128), 0xFFFFFFFFu);
    check_value(rd(STAGE(3, 0x128)), 0x7Fu, "SEQ_SEL keeps cont");
    wr(STAGE(3, 0x300 + 4 * 31), 0xFFFFFFFFu);
    check_value(rd(STAGE(3, 0x300 + 4 * 31)), 0x3FFFFFu, "ACT_CTL keeps hash_op");
    wr(STAGE(3, 0x120), 1u << 21);
    check_value(rd(STAGE(3, 0x120)), 1u << 21, "SEQ_DEF_CTL keeps hash_op");

    wr(0x018, 1);
    check_value(rd(STAGE(3, 0x128)), 0, "egress SEQ_SEL reset");
    wr(STAGE(3, 0x128), 0x42u);
    wr(STAGE(3, 0x120), 0x5u | (1u << 21));
    check_value(rd(STAGE(3, 0x128)), 0x42u, "egress SEQ_SEL shadow");
    check_value(rd(STAGE(3, 0x928)), 0, "egress SEQ_SEL active before the commit");
    wr(0x018, 0);
    check_value(rd(STAGE(3, 0x128)), 0x7Fu, "ingress SEQ_SEL untouched by the egress write");
    check_value(rd(STAGE(3, 0x928)), 0, "ingress SEQ_SEL active before the commit");
    check_value(rd(STAGE(3, 0x300 + 4 * 31)), 0x3FFFFFu, "ACT_CTL shared by both passes");
    wr(STAGE(3, 0x128), 0x11u);
    commit();
    check_value(rd(STAGE(3, 0x928)), 0x11u, "ingress SEQ_SEL active after the commit");
    check_value(rd(STAGE(3, 0x128)), 0x11u, "ingress SEQ_SEL copied into the shadow");
    check_value(rd(STAGE(3, 0xB00 + 4 * 31)), 0x3FFFFFu, "ACT_CTL active after the commit");
    check_value(rd(STAGE(3, 0x920)), 1u << 21, "ingress SEQ_DEF_CTL active after the commit");
    wr(0x018, 1);
    check_value(rd(STAGE(3, 0x928)), 0x42u, "egress SEQ_SEL active after the commit");
    check_value(rd(STAGE(3, 0x128)), 0x42u, "egress SEQ_SEL copied into the shadow");
    check_value(rd(STAGE(3, 0x920)), 0x5u | (1u << 21), "egress SEQ_DEF_CTL active after the commit");
    wr(STAGE(3, 0x128), 0x80u | 0x23u);
    check_value(rd(STAGE(3, 0x128)), 0x23u, "egress SEQ_SEL shadow rewritten");
    check_value(rd(STAGE(3, 0x928)), 0x42u, "egress SEQ_SEL active kept");
    wr(0x018, 0);
}

/* kind 2 reads a hash only under hash_op and with b[1] set */
static void test_hash_operand(void)
{
    static const int dst_base[3] = {10, 40, 70};
    unsigned char bytes[64];
    unsigned char key[16];
    unsigned int instr[16];
    unsigned int phv_in[56];
    unsigned int hv;
    unsigned int md[5];
    unsigned int hash[2];
    char what[96];
    int trial;
    int i;

    km_reset();
    base_parser();
    sel_seed = 7;
    wr(STAGE(1, 0x100), 0);
    wr(STAGE(1, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(1, 0x004), 100u | (101u << 8) | (102u << 16) | (103u << 24));
    wr(STAGE(1, 0x008), 0xFFFFFFFFu);
    wr(STAGE(1, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(1, 0x020), 2);
    wr(STAGE(1, 0x024), 0x600DF00Du);
    wr(STAGE(1, 0x028), 1);
    wr(STAGE(1, 0x02C), 0x0BADCAFEu);
    memcpy(bytes, frame, 64);

    for (trial = 0; trial < 48; trial++) {
        int hash_op = trial & 1;
        int b[16];
        int dst[16];

        memset(instr, 0, sizeof(instr));
        instr[12] = sel_random() | (sel_random() << 24);
        instr[13] = sel_random() | (sel_random() << 24);
        for (i = 0; i < 16; i++) {
            int w = i % 3;
            b[i] = (int)(sel_random() & 0x1Fu);
            if (i < 4)
                b[i] = (b[i] & ~3) | i;
            dst[i] = dst_base[w] + i / 3;
            put_slot(instr, i, opslot(dst[i], 0, 0, 2, b[i]));
        }
        write_def_instr(1, instr);
        wr(STAGE(1, 0x120), (unsigned int)hash_op << 21);
        commit();

        set_src(bytes, sel_random() | (sel_random() << 16));
        bytes[31] = (unsigned char)sel_random();
        km_parse(bytes, 64, 1, 128, 0, 0, phv_in, &hv, md);
        memset(key, 0, sizeof(key));
        for (i = 0; i < 8; i++)
            key[i] = bytes[29 - (i & 3) + 4 * (i >> 2)];
        hash[0] = crc_key(key, 0x741B8CD7u, 0x600DF00Du);
        hash[1] = crc_key(key, 0x1EDC6F41u, 0x0BADCAFEu);
        run(bytes, 128, 0);
        for (i = 0; i < 16; i++) {
            unsigned int mask = cond_mask(8 << (i % 3));
            unsigned int want = (hash_op && (b[i] & 2)) ? hash[b[i] & 1] : instr[12 + (b[i] & 1)];
            snprintf(what, sizeof(what), "trial %d hash_op %d slot %d b %d", trial, hash_op, i, b[i]);
            check_value(cont(run_phv, dst[i]), want & mask, what);
        }
    }
}

static void test_selector(void)
{
    static const int k_list[] = {0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 15};
    unsigned char bytes[64];
    unsigned char key[16];
    unsigned char flow[16];
    unsigned int instr[16];
    unsigned int count[4];
    static unsigned int counts[2][512];
    unsigned int hash0;
    unsigned int hash1;
    unsigned int exact_hash0;
    unsigned int exact_hash1;
    char what[96];
    int tern_pointer = 0;
    int exact_pointer = 0;
    int tern_k = 0;
    int exact_k = 0;
    int exact_counter = 0;
    int exact_index;
    int bad_row;
    int row;
    int trial;
    int n;
    int s;
    int i;

    km_reset();
    base_parser();
    sel_seed = 11;

    /* stage 0: ternary group on a hash, exact table not applied, flow hash h1 into W3 */
    wr(STAGE(0, 0x100), 1u << 2);
    wr(STAGE(0, 0x104), 3u << 2);
    wr(STAGE(0, 0x000), 96u | (97u << 8) | (98u << 16) | (99u << 24));
    wr(STAGE(0, 0x004), 0xFFFFFFFFu);
    wr(STAGE(0, 0x008), 0xFFFFFFFFu);
    wr(STAGE(0, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(0, 0x020), 1);
    wr(STAGE(0, 0x024), 0x1234u);
    wr(STAGE(0, 0x028), 3);
    wr(STAGE(0, 0x02C), 0x5678u);
    wr(STAGE(0, 0x010), 100u | (101u << 8) | (102u << 16) | (103u << 24));
    wr(STAGE(0, 0x014), 0xFFFFFFFFu);
    wr(STAGE(0, 0x018), 0xFFFFu);
    wr(STAGE(0, 0x200), (6u << 8) | (6u << 12) | (10u << 20));
    wr(STAGE(0, 0x300 + 4 * 1), (1u << 4) | (1u << 14) | (1u << 21));
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(33, 0, 0, 1, 0));
    put_slot(instr, 1, opslot(67, 0, 0, 2, 3));
    write_instr(0, 1, instr);

    /* stage 1: exact group on W3, the default action counts at index 0 and reads h0 */
    wr(STAGE(1, 0x100), 1u << 1);
    wr(STAGE(1, 0x104), 1u << 2);
    wr(STAGE(1, 0x000), 100u | (101u << 8) | (102u << 16) | (103u << 24));
    wr(STAGE(1, 0x004), 0xFFFFFFFFu);
    wr(STAGE(1, 0x008), 0xFFFFFFFFu);
    wr(STAGE(1, 0x00C), 0xFFFFFFFFu);
    wr(STAGE(1, 0x204), 4);
    wr(STAGE(1, 0x028), 2);
    wr(STAGE(1, 0x02C), 0x99u);
    wr(STAGE(1, 0x128), 67);
    wr(STAGE(1, 0x200), 1u | (5u << 4) | (5u << 8) | (10u << 12));
    wr(STAGE(1, 0x300 + 4 * 2), (1u << 4) | (1u << 14));
    wr(STAGE(1, 0x120), (1u << 14) | (1u << 21));
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(34, 0, 0, 1, 0));
    put_slot(instr, 1, opslot(68, 0, 0, 2, 3));
    write_instr(1, 2, instr);
    memset(instr, 0, sizeof(instr));
    put_slot(instr, 0, opslot(2, 0, 0, 3, 0x1D));
    put_slot(instr, 1, opslot(68, 0, 0, 2, 2));
    instr[12] = 0x13572468u;
    write_def_instr(1, instr);
    commit();

    sel_key_of(key, 0xC0A800C7u);
    exact_hash0 = crc_key(key, 0x04C11DB7u, 0);
    exact_hash1 = crc_key(key, 0x741B8CD7u, 0x99u);
    exact_index = (int)(exact_hash0 & 0x1FFu);
    for (row = 0; row < 512; row++) {
        sel_bucket(0, 3, row);
        sel_bucket(1, 2, row);
    }

    /* every k code, hash 0 and hash 1, aligned and unaligned pointers */
    memcpy(bytes, frame, 64);
    memset(counts, 0, sizeof(counts));
    for (trial = 0; trial < 48; trial++) {
        int tern_source = 1 + (trial & 1);
        int tern_counter = (int)(sel_random() & 0x1FFu);

        exact_counter = (int)(sel_random() & 0x1FFu);

        tern_k = k_list[trial % 12];
        exact_k = k_list[(trial * 5 + 3) % 12];
        tern_pointer = (1 << 9) | (int)(sel_random() & 0x1FFu);
        exact_pointer = (1 << 9) | (int)(sel_random() & 0x1FFu);
        if (trial % 3 == 0)
            tern_pointer &= ~((1 << (tern_k > 8 ? 8 : tern_k)) - 1);
        tern_entry(0, 0, 1, 0, 0, 0, 0, 1, sel_imm(tern_pointer, tern_counter, tern_k, tern_source));
        sel_exact_entry(1, 0, exact_index, key, 2, sel_imm(exact_pointer, exact_counter, exact_k, 3));
        for (n = 0; n < 6; n++) {
            unsigned int tern_bucket;
            int tern_row;
            int exact_row;

            set_src(bytes, sel_random() | (sel_random() << 16));
            memset(flow, 0, sizeof(flow));
            for (i = 0; i < 4; i++)
                flow[i] = bytes[29 - i];
            hash0 = crc_key(flow, 0x1EDC6F41u, 0x1234u);
            hash1 = crc_key(flow, 0x814141ABu, 0x5678u);
            tern_bucket = tern_source == 1 ? hash0 : hash1;
            tern_row = sel_row(tern_pointer, tern_k, tern_bucket);
            exact_row = sel_row(exact_pointer, exact_k, hash1);
            counts[0][sel_row(tern_counter, tern_k, tern_bucket)]++;
            counts[1][sel_row(exact_counter, exact_k, hash1)]++;
            run(bytes, 64, 0);

            snprintf(what, sizeof(what), "trial %d k %d pointer 0x%x ternary bucket", trial, tern_k, tern_pointer);
            check_value(cont(run_phv, 33), sel_tag(3, tern_row), what);
            check_value(cont(run_phv, 67), hash1, "flow hash h1 written to W3 under hash_op");
            check_value(run_en[1], (1u << 3) | (1u << 5) | (1u << 8), "ternary bucket reads its own unit");
            snprintf(what, sizeof(what), "trial %d k %d pointer 0x%x exact bucket", trial, exact_k, exact_pointer);
            check_value(cont(run_phv, 34), sel_tag(2, exact_row), what);
            check_value(cont(run_phv, 68), 0, "exact hit without hash_op reads constant 1");
            check_value(run_en[5], (1u << 2) | (1u << 3) | (1u << 8), "exact bucket reads only unit 2");
            check_value((run_desc[1] >> 6) & 1u, 0, "no error flag");
        }
    }
    for (s = 0; s < 2; s++)
        for (i = 0; i < 512; i++) {
            km_count_peek(s, i, count);
            if (count[0] != counts[s][i]) {
                snprintf(what, sizeof(what), "stage %d per-bucket counter %d", s, i);
                check_value(count[0], counts[s][i], what);
            }
        }

    /* double-bit error in the bucket word: the default action runs with its own hash_op */
    wr(0x204, 0);
    wr(0x208, 0);
    set_src(bytes, 0x0A0B0C0Du);
    memset(flow, 0, sizeof(flow));
    for (i = 0; i < 4; i++)
        flow[i] = bytes[29 - i];
    hash1 = crc_key(flow, 0x814141ABu, 0x5678u);
    bad_row = sel_row(exact_pointer, exact_k, hash1);
    sel_flip_word(1, 2, bad_row, 0x3u);
    km_count_peek(1, sel_row(exact_counter, exact_k, hash1), count);
    run(bytes, 64, 0);
    check_value(cont(run_phv, 2), 0x1D, "default action replaces the hit on a bad bucket");
    check_value(cont(run_phv, 34), 0, "no bucket data after the error");
    check_value(cont(run_phv, 68), exact_hash0, "default action's hash_op reads h0");
    check_value((run_desc[1] >> 6) & 1u, 1, "error flag of the bucket word");
    check_value(rd(0x204), 1, "ERR_DBE of the bucket read");
    check_value(rd(0x208), 1u | (1u << 2) | (2u << 5) | ((unsigned int)bad_row << 9), "ERR_LOG bucket address");
    check_value(run_en[5], (1u << 2) | (1u << 3) | (1u << 8), "bad bucket read still enables unit 2 only");
    {
        unsigned int after[4];
        km_count_peek(1, sel_row(exact_counter, exact_k, hash1), after);
        check_value(after[0], count[0], "no counter update after the error");
    }

    /* the hit's hash_op does not survive the error */
    wr(STAGE(1, 0x300 + 4 * 2), (1u << 4) | (1u << 14) | (1u << 21));
    wr(STAGE(1, 0x120), 1u << 14);
    commit();
    run(bytes, 64, 0);
    check_value(cont(run_phv, 68), 0x13572468u, "default action without hash_op reads constant 0");

    /* a good bucket under the hit's hash_op */
    for (n = 0x0E; n < 0x100; n++) {
        set_src(bytes, 0x0A0B0C00u | (unsigned int)n);
        memset(flow, 0, sizeof(flow));
        for (i = 0; i < 4; i++)
            flow[i] = bytes[29 - i];
        hash1 = crc_key(flow, 0x814141ABu, 0x5678u);
        if (sel_row(exact_pointer, exact_k, hash1) != bad_row)
            break;
    }
    run(bytes, 64, 0);
    check_value(cont(run_phv, 34), sel_tag(2, sel_row(exact_pointer, exact_k, hash1)),
                "good bucket next to the bad one");
    check_value(cont(run_phv, 68), exact_hash1, "hit's hash_op reads h1 of stage 1");
    sel_bucket(1, 2, bad_row);

    /* no ad_en: no bucket read, zero action data, the counter still selects */
    wr(STAGE(1, 0x300 + 4 * 2), 1u << 14);
    commit();
    sel_exact_entry(1, 0, exact_index, key, 2, sel_imm((1 << 9) | 0x40, 0x100, 4, 3));
    km_count_peek(1, 0x100 | (int)(hash1 & 0xFu), count);
    run(bytes, 64, 0);
    check_value(cont(run_phv, 34), 0, "no action data without ad_en");
    check_value(run_en[5], (1u << 3) | (1u << 8), "no bucket read without ad_en");
    {
        unsigned int after[4];
        km_count_peek(1, 0x100 | (int)(hash1 & 0xFu), after);
        check_value(after[0], count[0] + 1, "per-bucket counter without ad_en");
    }

    /* a container number above 95 selects bucket 0, a 16-bit container by its low byte */
    wr(STAGE(1, 0x300 + 4 * 2), 1u << 4);
    wr(STAGE(1, 0x128), 100);
    commit();
    sel_exact_entry(1, 0, exact_index, key, 2, sel_imm((1 << 9) | 0x40, 0, 8, 3));
    run(bytes, 64, 0);
    check_value(cont(run_phv, 34), sel_tag(2, 0), "container 100 reads as zero");
    wr(STAGE(1, 0x128), 33);
    commit();
    run(bytes, 64, 0);
    check_value(cont(run_phv, 34), sel_tag(2, (int)(cont(run_phv, 33) & 0xFFu)),
                "H1 selects by its low byte");

    /* a miss runs the default action, which never selects */
    km_count_peek(1, 0, count);
    bytes[33] = 0xC8;
    run(bytes, 64, 0);
    check_value(cont(run_phv, 2), 0x1D, "miss runs the default action");
    check_value(run_en[5], 1u << 3, "default action reads only the counter");
    {
        unsigned int after[4];
        km_count_peek(1, 0, after);
        check_value(after[0], count[0] + 1, "default action counts at index 0");
    }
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
    test_ternary();
    test_stateful();
    test_meter();
    test_cancel();
    test_conditional();
    test_raw_window();
    test_index_sources();
    test_ordered_and_activity();
    test_rmw_memcmd();
    test_arbiter();
    test_egress();
    test_selector_registers();
    test_hash_operand();
    test_selector();
    printf("%d passed, %d failed\n", passed, failed);
    return failed ? 1 : 0;
}
