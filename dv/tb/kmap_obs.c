/* Verilator compiles this file as C++, and the DPI looks for C names */
#ifdef __cplusplus
extern "C" {
#endif

/* values of the last clock edge, stored by the stage probes */
static int obs_mem_en[8];
static int obs_ord_go[8];
static int obs_tc_wr[8];
static int obs_count_gate[8];

void kmap_obs_put(int stage, int mem_en, int ord_go, int tc_wr, int count_gate)
{
    obs_mem_en[stage & 7] = mem_en;
    obs_ord_go[stage & 7] = ord_go;
    obs_tc_wr[stage & 7] = tc_wr;
    obs_count_gate[stage & 7] = count_gate;
}

int kmap_obs_mem_en(int stage) { return obs_mem_en[stage & 7]; }
int kmap_obs_ord_go(int stage) { return obs_ord_go[stage & 7]; }
int kmap_obs_tc_wr(int stage) { return obs_tc_wr[stage & 7]; }
int kmap_obs_count_gate(int stage) { return obs_count_gate[stage & 7]; }

/* slot register copies of the last clock edge against the reference */
static int slot_ref = -1;
static int slot_seen[256];
static int slot_count;

void kmap_slot_put(int top, int hold, int phase)
{
    int value = (hold << 1) | phase;

    if (top)
        slot_ref = value;
    else if (slot_count < 256)
        slot_seen[slot_count++] = value;
}

int kmap_slot_check(void)
{
    int differ = 0;

    for (int i = 0; i < slot_count; i++)
        if (slot_ref >= 0 && slot_seen[i] != slot_ref)
            differ++;
    slot_count = 0;
    slot_ref = -1;
    return differ;
}

#ifdef __cplusplus
}
#endif
