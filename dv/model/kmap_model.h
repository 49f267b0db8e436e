#ifndef KMAP_MODEL_H
#define KMAP_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/*
 * km_init sets the number of built stages (8 unless called, kept across
 * km_reset). Stage regions and commands of absent stages are unmapped.
 * Control port and commit. Memory unit, instruction and parser commands
 * complete inside km_axil_write, the ordered ones below later. A commit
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
 * descriptor bits [32k+31:32k]. mem_en has four words per stage: mem_en[4s]
 * the enables of stage cycle 2 (memory units in bits 0 to 7, ternary blocks
 * in bits 9 and 10), mem_en[4s+1] those of cycle 6 (units, instruction memory
 * in bit 8), mem_en[4s+2] the write-backs of cycle 11 (units), and
 * mem_en[4s+3] zero. km_parse returns PHV bits [32k+31:32k] in phv[k] and the
 * metadata at its MD_* positions in md[0..4], and changes no state.
 */
void km_packet(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
               unsigned char *out_bytes, int *out_len, unsigned int *desc, unsigned int *mem_en);
void km_parse(const unsigned char *in_bytes, int win_len, int port, int frame_len, long long ts, int gap,
              unsigned int *phv, unsigned int *hv, unsigned int *md);

/*
 * Egress pass headers, one call per header accepted on s_axis_egr, in the one
 * acceptance order of both inputs. tuser[k] is the egress input's tuser bits
 * [32k+31:32k] (six words, 192 bits), sampled on the first beat. The header
 * runs its epoch's egress pass copy of PRS_START, PRS_PACE, every stage's
 * sequencer block and the DEP_DSC_* selects, and the shared rest of the
 * program. Outputs are as for km_packet; the descriptor carries the pass bit,
 * and md[4] bit 5 (MD_PASS) is set. km_packet stays the ingress entry.
 */
void km_packet_egr(const unsigned char *in_bytes, int win_len, const unsigned int *tuser, int gap,
                   unsigned char *out_bytes, int *out_len, unsigned int *desc, unsigned int *mem_en);
void km_parse_egr(const unsigned char *in_bytes, int win_len, const unsigned int *tuser, int gap, unsigned int *phv,
                  unsigned int *hv, unsigned int *md);

/*
 * Grant prediction of the input arbiter, reset by km_reset and km_arb_reset.
 * Call per cycle that is not held, in cycle order: km_arb_even in an even
 * cycle with open set when the slot may accept a header and taken the input
 * whose first beat was accepted (0 ingress, 1 egress, -1 none), and km_arb_odd
 * in an odd cycle with each input's waiting flag (tvalid high and not
 * discarding late beats in the next cycle). km_arb_grant returns the input
 * granted for the next even cycle. Weights come from the model's REG_ARB at
 * the km_arb_odd call. A decision made while a write of ARB is owed its
 * response may use the old or the new weights: km_arb_choice returns the
 * grant that km_arb_odd would load under the weights arb without loading it,
 * and km_arb_set_grant loads the grant the design took.
 */
void km_arb_reset(void);
int km_arb_grant(void);
void km_arb_even(int open, int taken);
void km_arb_odd(int ingress_waiting, int egress_waiting);
int km_arb_choice(int ingress_waiting, int egress_waiting, int arb);
void km_arb_set_grant(int grant);

/*
 * Ordered commands. A write to CMD with target TERN, REG, METER or COUNT is
 * accepted or refused at once, but takes effect only when km_ordered_apply
 * is called between the two km_packet calls of the headers it falls between.
 * The call completes the oldest queued command (state, RDATA, STATUS bits,
 * error counters, log and interrupt status) and returns 1, or returns 0 when
 * none is queued. STATUS.cmd_busy reads set while one is queued, and
 * km_commit_flip applies any queued command first.
 *
 * km_ordered_peek describes the oldest queued command and returns 1, or
 * returns 0 when none is queued. unit is the memory unit it addresses in the
 * active epoch, -1 for a ternary entry or when no unit serves the role.
 * km_ordered_enables gives the same unit and whether the command enables it
 * for a read (even cycle, where stg_ord_go is seen) and for a write (five
 * cycles later).
 */
int km_ordered_pending(void);
void km_set_cycle(long long cycle);
int km_ordered_apply(void);
int km_ordered_peek(int *tgt, int *stage, int *unit, int *op);
void km_ordered_enables(int *stage, int *unit, int *read, int *write);

/*
 * Slot timing of register, meter and counter operations. An operation within
 * two slots after a raw write of the same word works on the written data bits
 * unchecked. km_set_cycle gives the time of the next km_packet or
 * km_ordered_apply call as a cycle count that does not advance in held
 * cycles: the cycle in which the header's first beat was accepted, and for a
 * command the cycle in which a header of the same slot would have been
 * accepted. Two slots are four cycles. Without any km_set_cycle call since
 * km_reset, every operation reads the stored word and checks it.
 */

/*
 * Stateful, meter, counter and ternary state, as stored, for checks. The
 * register, meter and counter peeks read the unit that serves the role in the
 * active epoch (zero without one) and return the data bits uncorrected. A
 * meter or counter word is bits [127:0] in words[0..3]. km_tern_peek returns
 * an entry in the command data layout, bits [373:0] in words[0..11], read in
 * the mode of the active epoch.
 */
unsigned int km_reg_peek(int stage, int alu, int cell);
void km_meter_peek(int stage, int index, unsigned int *words);
void km_count_peek(int stage, int index, unsigned int *words);
void km_tern_peek(int stage, int entry, unsigned int *words);

/*
 * Activity counters. km_axil_read of PWR_SLOTS, PWR_XLOOK, PWR_TLOOK, PWR_RMW
 * and PWR_MEMEN returns the count of every header passed to km_packet, every
 * command applied, the sweep after km_reset and every commit's copy, so it
 * matches the hardware only once those have all reached the stage. A clear
 * acts on the model at once, so a test clears only while no header is in
 * flight. A read of PWR_OPEN returns KM_RESP_UNPREDICTED with zero data.
 * km_pwr_exact returns 0 for a counter whose count since its last clear
 * includes an event the specification leaves open (an operation or command
 * on a role that no unit serves, a clear of PWR_MEMEN during the sweep, any
 * read of PWR_MEMEN before km_set_sweep_done(1)), and 1 otherwise.
 */
#define KM_RESP_UNPREDICTED 16
int km_pwr_exact(int stage, int offset);

/*
 * State the testbench may need for timing. km_pace_slot tells whether the
 * slot after an ingress header of win_len bytes accepts nothing under the
 * active PRS_PACE, km_pace_slot_pass the same for a header of either pass
 * (0 ingress, 1 egress) under its pass's copy, and km_roles_differ whether the pending commit changes a unit role.
 */
void km_set_sweep_done(int done);
int km_pace_slot_pass(int win_len, int pass);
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
