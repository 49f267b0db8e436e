#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

static const uint32_t km_polys[4] = {0x04C11DB7u, 0x1EDC6F41u, 0x741B8CD7u, 0x814141ABu};

/* hamming position of data bit i, and its inverse */
static int km_pos[KM_INS_BITS];
static int km_pos_bit[1024];
static int km_pos_ready;

static void km_pos_init(void)
{
    int i;
    int pos = 3;

    if (km_pos_ready)
        return;
    for (i = 0; i < 1024; i++)
        km_pos_bit[i] = -1;
    for (i = 0; i < KM_INS_BITS; i++) {
        while ((pos & (pos - 1)) == 0)
            pos++;
        km_pos[i] = pos;
        km_pos_bit[pos] = i;
        pos++;
    }
    km_pos_ready = 1;
}

static void km_encode(const uint32_t *data, uint32_t *stored, int nbits, int rbits, int nwords)
{
    int i;
    int syndrome = 0;
    int parity = 0;

    km_pos_init();
    memset(stored, 0, (size_t)nwords * sizeof(uint32_t));
    for (i = 0; i < nbits; i++) {
        if (km_bit(data, i)) {
            km_set_bit(stored, i, 1);
            syndrome ^= km_pos[i];
            parity ^= 1;
        }
    }
    for (i = 0; i < rbits; i++) {
        int check = (syndrome >> i) & 1;
        km_set_bit(stored, nbits + i, check);
        parity ^= check;
    }
    km_set_bit(stored, nbits + rbits, parity);
}

static int km_decode(const uint32_t *stored, uint32_t *data, int nbits, int rbits, int dwords)
{
    int i;
    int syndrome = 0;
    int parity = 0;

    km_pos_init();
    memset(data, 0, (size_t)dwords * sizeof(uint32_t));
    for (i = 0; i < nbits; i++) {
        if (km_bit(stored, i)) {
            km_set_bit(data, i, 1);
            syndrome ^= km_pos[i];
            parity ^= 1;
        }
    }
    for (i = 0; i <= rbits; i++) {
        int check = km_bit(stored, nbits + i);
        if (i < rbits)
            syndrome ^= check << i;
        parity ^= check;
    }

    if (syndrome == 0 && !parity)
        return 0;
    if (!parity)
        return 2;
    if (syndrome == 0 || (syndrome & (syndrome - 1)) == 0)
        return 1;
    if (km_pos_bit[syndrome] >= 0 && km_pos_bit[syndrome] < nbits) {
        int bit = km_pos_bit[syndrome];
        km_set_bit(data, bit, !km_bit(data, bit));
        return 1;
    }
    return 2;
}

void km_encode_mem(const uint32_t *data, uint32_t *stored)
{
    km_encode(data, stored, KM_MU_DATA_BITS, 8, KM_MU_WORDS);
}

void km_encode_imem(const uint32_t *data, uint32_t *stored)
{
    km_encode(data, stored, KM_INS_BITS, 10, KM_IMEM_WORDS);
}

int km_decode_mem(const uint32_t *stored, uint32_t *data)
{
    return km_decode(stored, data, KM_MU_DATA_BITS, 8, KM_MU_WORDS);
}

int km_decode_imem(const uint32_t *stored, uint32_t *data)
{
    return km_decode(stored, data, KM_INS_BITS, 10, KM_INS_BITS / 32);
}

void km_secded_encode(int instr, const unsigned int *data, unsigned int *word)
{
    uint32_t buffer[KM_IMEM_WORDS];

    memset(buffer, 0, sizeof(buffer));
    if (instr) {
        memcpy(buffer, data, 16 * sizeof(uint32_t));
        km_encode_imem(buffer, word);
    } else {
        memcpy(buffer, data, KM_MU_WORDS * sizeof(uint32_t));
        buffer[5] &= (1u << (KM_MU_DATA_BITS - 160)) - 1;
        km_encode_mem(buffer, word);
    }
}

int km_secded_decode(int instr, const unsigned int *word, unsigned int *data)
{
    if (instr)
        return km_decode_imem(word, data);
    return km_decode_mem(word, data);
}

unsigned int km_crc128(const unsigned char *key, int poly_select, unsigned int seed)
{
    uint32_t poly = km_polys[poly_select & 3];
    uint32_t crc = seed;
    int i;

    for (i = 127; i >= 0; i--) {
        uint32_t feedback = (crc >> 31) ^ ((uint32_t)(key[i >> 3] >> (i & 7)) & 1u);
        crc <<= 1;
        if (feedback)
            crc ^= poly;
    }
    return crc;
}

int km_cont_width(int cont)
{
    if (cont < 32)
        return 1;
    if (cont < 64)
        return 2;
    return 4;
}

static int km_cont_base(int cont)
{
    if (cont < 32)
        return cont;
    if (cont < 64)
        return 32 + 2 * (cont - 32);
    return 96 + 4 * (cont - 64);
}

uint32_t km_cont_get(const uint8_t *phv, int cont)
{
    int base;
    int width;
    int i;
    uint32_t value = 0;

    if (cont < 0 || cont >= KM_CONTS)
        return 0;
    base = km_cont_base(cont);
    width = km_cont_width(cont);
    for (i = width - 1; i >= 0; i--)
        value = (value << 8) | phv[base + i];
    return value;
}

void km_cont_set(uint8_t *phv, int cont, uint32_t value)
{
    int base = km_cont_base(cont);
    int width = km_cont_width(cont);
    int i;

    for (i = 0; i < width; i++)
        phv[base + i] = (uint8_t)(value >> (8 * i));
}
