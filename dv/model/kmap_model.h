#ifndef KMAP_MODEL_H
#define KMAP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * km_init sets the number of built stages (8 unless called, kept across
 * km_reset). Stage regions and commands of absent stages are unmapped.
 * Control port and commit. Commands complete inside km_axil_write. A commit
 * written to COMMIT stays busy until km_commit_done, km_commit_flip moves the
 * later headers to the new epoch, and km_commit_done flips first if needed.
 */
void km_reset(void);
void km_init(int stages);
int km_axil_write(int addr, int data);
int km_axil_read(int addr, int *data);
void km_commit_flip(void);
void km_commit_done(void);
int km_status_epoch(void);

/*
 * Headers, one call per accepted header in arrival order. desc[k] is
 * descriptor bits [32k+31:32k]. mem_en[2s] holds the units stage s enables in
 * stage cycle 2, and mem_en[2s+1] those of cycle 6 with the instruction memory
 * in bit 8. km_parse returns PHV bits [32k+31:32k] in phv[k] and the metadata
 * at its MD_* positions in md[0..4], and changes no state.
 */
void km_packet(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
               unsigned char *out_bytes, int *out_len, unsigned int *desc, unsigned int *mem_en);
void km_parse(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
              unsigned int *phv, unsigned int *hv, unsigned int *md);

/*
 * State the testbench may need for timing. km_pace_slot tells whether the
 * slot after a header of win_len bytes accepts nothing under the active
 * PRS_PACE, and km_roles_differ whether the pending commit changes a unit role.
 */
void km_set_sweep_done(int done);
int km_commit_busy(void);
int km_flip_pending(void);
int km_roles_differ(void);
int km_pace_slot(int win_len);
int km_irq(void);

/*
 * Uncorrectable errors met by the last km_packet call, in ERR_LOG format, in
 * stage order. The model logs errors in header order, while the hardware logs
 * the first in time, so a test that plants errors for several headers in
 * flight together can rebuild the log from these.
 */
int km_last_errors(unsigned int *log_words, int max_words);

/* the last km_packet header as it left the last stage, in the km_parse format */
void km_last_header(unsigned int *phv, unsigned int *hv, unsigned int *md);

/*
 * Codes and backdoor reads, for planting errors and placing entries. With
 * instr 0 a word is a memory unit word (183 data bits in 6 words, 192 stored
 * bits in 6 words), with instr 1 an instruction word (512 data bits in 16
 * words, 523 stored bits in 17 words). The decoder returns 0 for a clean
 * word, 1 for a corrected one and 2 for an uncorrectable one.
 */
unsigned int km_crc128(const unsigned char *key, int poly_select, unsigned int seed);
void km_secded_encode(int instr, const unsigned int *data, unsigned int *word);
int km_secded_decode(int instr, const unsigned int *word, unsigned int *data);
void km_mem_peek(int stage, int unit, int index, unsigned int *word);
void km_instr_peek(int stage, int bank, int index, unsigned int *word);

#ifdef __cplusplus
}
#endif

#endif
