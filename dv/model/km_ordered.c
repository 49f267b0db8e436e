#include <string.h>

#include "kmap_model.h"
#include "km_state.h"

int km_ordered_pending(void)
{
    return 0;
}

int km_ordered_apply(void)
{
    return 0;
}

int km_ordered_peek(int *tgt, int *stage, int *unit, int *op)
{
    *tgt = 0;
    *stage = 0;
    *unit = -1;
    *op = 0;
    return 0;
}

void km_ordered_enables(int *stage, int *unit, int *read, int *write)
{
    *stage = 0;
    *unit = -1;
    *read = 0;
    *write = 0;
}

unsigned int km_reg_peek(int stage, int alu, int cell)
{
    (void)stage;
    (void)alu;
    (void)cell;
    return 0;
}

void km_meter_peek(int stage, int index, unsigned int *words)
{
    (void)stage;
    (void)index;
    memset(words, 0, 4 * sizeof(unsigned int));
}

void km_count_peek(int stage, int index, unsigned int *words)
{
    (void)stage;
    (void)index;
    memset(words, 0, 4 * sizeof(unsigned int));
}

void km_tern_peek(int stage, int entry, unsigned int *words)
{
    (void)stage;
    (void)entry;
    memset(words, 0, 12 * sizeof(unsigned int));
}

int km_pwr_exact(int stage, int offset)
{
    (void)stage;
    (void)offset;
    return 0;
}
