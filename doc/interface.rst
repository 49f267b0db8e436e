Kitchener-MAP interface specification
=====================================

Kitchener-MAP is a match-action pipeline that takes up to the first 128 bytes
of each frame as a header, parses it into a packet header vector (PHV), runs it
through eight stages of exact-match tables and actions, and emits the edited
header with a 128-bit descriptor. Everything runs on one clock, ``clk``, and
one active-low asynchronous reset, ``rst_n``. This document specifies what is
seen at the ports and in the registers, completely enough to write a reference
model and tests from. Where two requests can meet on one address or resource,
the outcome is given, or the order is stated to be free.

Features marked *not built* are reserved in this version. Their registers are
unmapped, their fields in other registers read as zero, and their commands are
refused.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, deassertion synchronized inside
   * - ``s_axis_tvalid``, ``s_axis_tready``
     - in, out
     - 1
     - header input handshake
   * - ``s_axis_tdata``
     - in
     - 512
     - header bytes, byte ``i`` of a beat at bits ``[8i+7:8i]``
   * - ``s_axis_tkeep``
     - in
     - 64
     - valid bytes, contiguous from byte 0
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a header
   * - ``s_axis_tuser``
     - in
     - 88
     - ingress port ``[7:0]``, frame length in bytes ``[23:8]``,
       timestamp in ns ``[87:24]``, sampled on the first beat
   * - ``m_axis_tvalid``, ``m_axis_tready``
     - out, in
     - 1
     - edited header output handshake
   * - ``m_axis_tdata``
     - out
     - 512
     - edited header bytes, byte ``i`` of a beat at bits ``[8i+7:8i]``
   * - ``m_axis_tkeep``
     - out
     - 64
     - valid bytes, contiguous from byte 0
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a header
   * - ``m_axis_tuser``
     - out
     - 128
     - descriptor, constant over the beats of one header
   * - ``s_axil_*``
     - 
     - 
     - AXI4-Lite slave, 16-bit byte address, 32-bit data, ``awprot`` and
       ``arprot`` ignored, ``wstrb`` must be all ones
   * - ``irq``
     - out
     - 1
     - level interrupt, active high

The top-level parameter ``STAGES`` sets the number of stages. The shipped
block has 8. A reduced build (2 stages for fast simulation) shortens the latency
by 12 cycles for each stage left out, and the register regions of the absent
stages are unmapped.

Header input
~~~~~~~~~~~~

A header is one or two beats. Header byte ``i`` is in beat ``i/64`` at lane
``i%64``. The window length is the number of bytes kept in its beats, at most
128. The frame length in ``tuser`` is the length of the whole frame, and may be
larger than the window.

The block runs in two-cycle slots, an even and an odd cycle. A header's first
beat is accepted only in an even cycle and its second beat must be presented in
the cycle after it. ``s_axis_tready`` is high in an even cycle unless one of the
following holds, and then that slot accepts no header:

- the block is in reset or the memory initialization sweep has not ended;
- the output is held (see `Flow control`_);
- the previous slot accepted a header with
  ``min(window length, PRS_PACE.max_parse) + PRS_PACE.max_growth > 128``;
- the slot is one of the five empty slots of a commit that changes a memory
  unit role (see `Program and commit`_).

``s_axis_tready`` is high in the odd cycle after a first beat without
``tlast``. If ``s_axis_tvalid`` is low in that cycle, the header is dropped
with reason ``GAP``, and its later beats are accepted and discarded until
``tlast``, in every cycle that is not held. Beats after the second beat of a
header are likewise accepted and discarded until ``tlast``, and the header
goes on with its first 128 bytes. ``s_axis_tready`` is low in every other odd
cycle.

Output and latency
~~~~~~~~~~~~~~~~~~

Every accepted header leaves exactly once, in arrival order. An edited header
of ``n`` bytes leaves in ``max(1, ceil(n/64))`` beats, the last one with
``tlast``. A dropped header leaves as one beat with ``tkeep`` zero and
``tlast`` set. ``m_axis`` follows the AXI4-Stream rules: once
``m_axis_tvalid`` is high, the beat is held until ``m_axis_tready``.

The latency from the cycle in which the first input beat is accepted to the
cycle in which ``m_axis_tvalid`` first presents that header's first beat is
130 cycles for every header and every program, when ``m_axis_tready`` has not
held the pipeline in between. Under backpressure a header also waits for the
beats buffered ahead of it.

Descriptor
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[15:0]``
     - portmap
     - egress port bitmap, from the container named by ``DEP_DSC_PORT``
   * - ``[31:16]``
     - mcast
     - multicast group, from ``DEP_DSC_MCAST``
   * - ``[35:32]``
     - queue
     - low four bits of the container named by ``DEP_DSC_QUEUE``
   * - ``[36]``
     - drop
     - the header was dropped
   * - ``[37]``
     - mirror
     - bit 1 of the container named by ``DEP_DSC_FLAGS``
   * - ``[38]``
     - error
     - the header met an uncorrectable memory error
   * - ``[39]``
     - epoch
     - program epoch the header was admitted in
   * - ``[47:40]``
     - reason
     - drop reason, or the container named by ``DEP_DSC_REASON``
   * - ``[56:48]``
     - delta
     - signed header length change, edited length minus parse end offset
   * - ``[71:64]``
     - inport
     - ingress port from the input ``tuser``
   * - ``[79:72]``
     - outlen
     - edited header length in bytes
   * - ``[87:80]``
     - pend
     - parse end offset, where the payload splice starts
   * - ``[127:88]``
     - 
     - zero

A container field whose select register is not enabled reads as zero. A
dropped header's descriptor carries drop, reason, error, epoch, inport and pend.
Its other fields are zero.

.. list-table:: Drop reasons
   :header-rows: 1

   * - code
     - name
     - cause
   * - 0x01
     - ``RUNT``
     - a parsed header reaches past the frame length
   * - 0x02
     - ``DEPTH``
     - a parsed header reaches past byte 128, or no entry accepted within
       eight steps
   * - 0x03
     - ``NOMATCH``
     - no parser entry matched
   * - 0x04
     - ``GAP``
     - the second beat was missing in the cycle after the first
   * - 0x05
     - ``OVERSIZE``
     - the edited header is longer than 160 bytes
   * - 0x10
     - ``PROGRAM``
     - program drop with no reason container enabled

Packet header vector
--------------------

The PHV has 96 containers: ``B0`` to ``B31`` of 8 bits, ``H0`` to ``H31`` of 16
bits and ``W0`` to ``W31`` of 32 bits, 224 bytes in all. Containers are numbered
0 to 95 in that order where an instruction or gateway names one. PHV byte ``b``
is numbered for the key crossbar as follows. ``Bk`` is byte ``k``. ``Hk`` is
bytes ``32+2k`` (low) and ``33+2k`` (high). ``Wk`` is bytes ``96+4k`` (low) to
``99+4k`` (high). Beside the containers travel 32 header valid bits and the
intrinsic metadata (ingress port, frame length, timestamp, epoch, next-table
number, drop state, parse end offset, the received IPv4 sum and the error
flag).

Parser
------

The parser locates up to eight headers in the window with eight steps, then
fills the containers. A header number ``h`` (0 to 31) has the fixed length
``PRS_HLEN[h]`` in bytes.

Each step has a state (8 bits), a position ``pos`` and a lookahead offset
``la``, both in bytes. The first step starts with ``PRS_START.state``, ``pos``
0 and ``PRS_START.la``. A step forms the key ``{state, lookahead}``, where the
lookahead is the four window bytes at ``pos+la`` to ``pos+la+3``, the first of
them in bits ``[31:24]``. A byte outside the window reads as zero. The step
compares the key with its 32 parser entries, and the lowest-numbered valid
entry with ``(key ^ value) & mask == 0`` wins. With no winner the header is
dropped as ``NOMATCH``. With a winner:

1. If the entry's ``hdr_en`` is set, header ``h`` starts at ``pos``. The header
   is dropped as ``RUNT`` if ``pos + PRS_HLEN[h]`` exceeds the frame length,
   else as ``DEPTH`` if it exceeds 128. Otherwise header ``h`` is valid and
   ``pos`` advances by ``PRS_HLEN[h]``. A header number found twice keeps its
   later position.
2. The next step takes the entry's ``next_state`` and ``la_next``, a signed
   offset relative to the new ``pos``.
3. If ``accept`` is set, parsing ends and the parse end offset is ``pos``.

A header that has not ended after the eighth step is dropped as ``DEPTH``. A
dropped header applies no table in any stage, has no valid header, all its
containers are zero and its parse end offset is 0.

Extraction then sets every container ``c`` from its field map entry
``PRS_FMAP[c]``. If the entry is not enabled, or names a header that is not
valid, the container is zero. With ``meta`` clear, the container takes the
bytes at ``start(hdr) + off`` onward, the first byte as the most significant,
and bytes outside the window read as zero. With ``meta`` set, it takes the
metadata bytes at ``off`` onward in the same way, from this 16-byte list:
ingress port (byte 0), frame length (bytes 1 and 2, most significant first),
timestamp (bytes 3 to 10, most significant first), zero (bytes 11 to 15).

The first valid header in parse order whose bit is set in ``PRS_IPV4`` is the
IPv4 header. The parser records its number and the one's complement sum of its
16-bit words (first byte most significant) over its length, leaving out word 5,
the checksum. The last byte of an odd length forms a word with a zero low byte,
here and in the deparser's sum.

Every header leaves the parser with the next-table number
``PRS_START.first``.

Stages
------

Stage ``s`` (0 to 7) works on the PHV as the previous stage left it. It is
*active* for a header that is not dropped, when ``SEQ_CTRL.bypass`` is clear
and the next-table number is at most ``s``. An inactive stage changes nothing.
An active stage does the following.

Gateway
~~~~~~~

Condition ``n`` (0 or 1) is ``(zext32(container GWn_SEL.cont) & GWn_MASK) op
GWn_CONST``, where a container number above 95 reads as zero, with ``op`` one of equal, not equal, unsigned less than and
unsigned greater or equal. The gateway result ``g`` is true, condition 0,
their AND, or their OR, as ``SEQ_GW_MODE.mode`` selects. If ``g`` is false and
``false_skip`` is set, no table applies, no action runs, no memory is read and
the next-table number becomes ``false_next``. Otherwise the exact table applies
when ``SEQ_CTRL.xen`` and bit 0 of ``apply_true`` (when ``g``) or
``apply_false`` (when not ``g``) are set. Bit 1 does the same for the ternary
table, which is *not built* and never hits.

Keys and hashes
~~~~~~~~~~~~~~~

The exact key has 16 bytes. Key byte ``j`` (bits ``[8j+7:8j]``) is PHV byte
``KX_XLANE[j]``, or zero when the lane value is 224 or more. Hash unit ``n``
computes a CRC of the 128-bit key ``K`` with the polynomial selected by
``KX_HASHn`` and the initial value ``KX_SEEDn``: for ``i`` from 127 down to 0,
``f = crc[31] ^ K[i]``, then ``crc = (crc << 1) ^ (f ? poly : 0)``. There is no
reflection and no final inversion. The way indexes are ``h0[8:0]`` for way 0,
``h1[8:0]`` for way 1, ``h0[24:16]`` for way 2 and ``h1[24:16]`` for way 3.

.. list-table:: Hash polynomials
   :header-rows: 1

   * - select
     - polynomial
   * - 0
     - 0x04C11DB7 (CRC-32)
   * - 1
     - 0x1EDC6F41 (CRC-32C)
   * - 2
     - 0x741B8CD7 (CRC-32K)
   * - 3
     - 0x814141AB (CRC-32Q)

Memory units and the exact table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A stage has eight memory units of 512 words. ``EM_ROLES`` gives each unit a
role. A word has 183 data bits, protected by SECDED check bits.

.. list-table:: Memory unit word
   :header-rows: 1

   * - bits
     - exact way
     - action data
   * - ``[127:0]``
     - key in bytes 0 to ``kb-1``, the rest ignored
     - action data, byte ``j`` at ``[8j+7:8j]``
   * - ``[138:128]``
     - action data pointer
     - unused
   * - ``[149:139]``
     - stateful index (*not built*)
     - unused
   * - ``[158:150]``
     - meter index (*not built*)
     - unused
   * - ``[167:159]``
     - counter index (*not built*)
     - unused
   * - ``[175:168]``
     - reserved
     - unused
   * - ``[176]``
     - valid
     - unused
   * - ``[181:177]``
     - instruction number
     - unused
   * - ``[182]``
     - reserved
     - unused

.. list-table:: Roles
   :header-rows: 1

   * - code
     - role
   * - 0
     - unused
   * - 1 to 4
     - exact table way 0 to 3
   * - 5
     - exact action data
   * - 6
     - ternary action data (*not built*)
   * - 7, 8
     - register array of stateful ALU 0 or 1 (*not built*)
   * - 9
     - meter state (*not built*)
   * - 10
     - counters (*not built*)

Only the lowest-numbered unit with a given way role serves that way. When the
exact table applies, each way unit reads the word at its way index. A word with
a single-bit error is corrected and counted. A way whose word has a
double-bit error is flagged, and then the exact table misses for the header
whatever the other ways hold. Otherwise way ``w`` hits when its word is valid
and its bytes 0 to ``kb-1`` equal those of the key, where ``kb`` is
``EM_CTRL.key_bytes`` (0 and values over 16 mean 16). The lowest hitting way
wins, so an entry can be moved hitlessly by writing its new copy before the old
one is cleared.

Action resolution
~~~~~~~~~~~~~~~~~

The applied tables are tried in priority order, exact first unless
``SEQ_CTRL.tfirst`` is set, and the first hit supplies the action. If no applied
table hits, or none applies, the stage's default action runs.

A hit action runs instruction ``i`` (the entry's instruction number) of the
header's epoch, with the action controls ``ACT_CTL[i]``. If ``ACT_CTL[i].ad_en``
is set, the action data word is read from the ``k``-th unit with role 5 in
ascending unit order, ``k`` being bits ``[10:9]`` of the entry's pointer, at
word ``pointer[8:0]``. Without ``ad_en``, or without such a unit, the action
data is zero. If the instruction word or the action data word has a double-bit
error, the default action's instruction, action data and next-table number are
used instead, the header is flagged, and no stateful, meter or counter
operation of either action runs.

The default action takes its instruction from ``SEQ_DEF_INSTR``, its action
data from ``SEQ_DEF_AD`` and its controls from ``SEQ_DEF_CTL``, and reads no
memory.

Every action sets the next-table number to its controls' ``ntbl``.

Instructions
~~~~~~~~~~~~

An instruction word has 512 bits: sixteen operation slots of 24 bits at
``[24k+23:24k]``, constant 0 at ``[415:384]``, constant 1 at ``[447:416]``, the
header valid set mask at ``[479:448]`` and the clear mask at ``[511:480]``.

.. list-table:: Operation slot
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[23]``
     - en
     - slot enabled
   * - ``[22:16]``
     - dst
     - destination container 0 to 95, other values disable the slot
   * - ``[15:12]``
     - opc
     - operation
   * - ``[11:7]``
     - a
     - operand A, container ``a`` of the destination's width class
   * - ``[6:5]``
     - kind
     - operand B source: 0 container, 1 action data, 2 constant, 3 immediate
   * - ``[4:0]``
     - b
     - operand B: container ``b`` of the class, action data byte offset,
       constant ``b[0]``, or the value ``b`` itself

Every operand is read from the PHV as it entered the stage and is ``w`` bits
wide, ``w`` being the destination's width. Action data operand ``b`` is bits
``[8b+w-1:8b]`` of the action data word, with bits past 127 read as zero. A
constant is cut to its low ``w`` bits.

.. list-table:: Operations
   :header-rows: 1

   * - opc
     - name
     - result
   * - 0
     - SET
     - B
   * - 1
     - COPY
     - A
   * - 2
     - ADD
     - A + B modulo 2\ :sup:`w`
   * - 3
     - SUB
     - A - B modulo 2\ :sup:`w`
   * - 4, 5, 6
     - AND, OR, XOR
     - bitwise
   * - 7
     - SHL
     - A shifted left by B, zero when B is at least ``w``
   * - 8
     - SHR
     - A shifted right logically by B, zero when B is at least ``w``
   * - 9, 10
     - MIN, MAX
     - unsigned
   * - 11
     - CSET
     - B when A is not zero, else the destination unchanged
   * - 12 to 15
     - 
     - destination unchanged

When several enabled slots name one destination, the lowest slot wins. The
header valid bits become ``(hv & ~clear) | set``.

Deparser
--------

The deparser emits, for each enabled ``DEP_ORDER`` slot in ascending order
whose header is valid, that header's ``PRS_HLEN`` bytes. Byte ``o`` of header
``h`` is taken from the lowest-numbered container ``c`` whose field map entry
is enabled with ``meta`` clear, names ``h`` and covers ``o``
(``off <= o < off + width/8``), as byte ``o - off`` of the container, the most
significant byte first. An uncovered byte is zero.

If ``DEP_CTRL.csum`` is set and the parser recorded an IPv4 header ``h`` that is
still valid and at least 20 bytes long, its checksum bytes 10 and 11 in the
first emitted copy are replaced by ``~(~HC + ~m + m')``, in one's complement
arithmetic, where ``HC`` is the emitted checksum, ``m`` the received sum and
``m'`` the sum of the emitted header's words without word 5. A checksum that
arrived wrong therefore stays wrong.

The header is dropped as ``OVERSIZE`` if the edited length exceeds 160 bytes.
It is a program drop when ``DEP_DSC_FLAGS`` is enabled and bit 0 of its
container is set, with the reason from ``DEP_DSC_REASON`` or ``PROGRAM``. A
parser reason takes precedence over ``OVERSIZE``, and that over a program
drop.

Flow control
------------

The pipeline never stalls inside. When its output buffer cannot take another
header, the whole pipeline from the input to the deparser is held for that
cycle. A held cycle changes no pipeline state, accesses no memory and accepts
no input beat. The output buffer holds two headers of up to three beats each,
so headers are never lost to backpressure. Bytes outside ``tkeep`` are zero.

Program and commit
------------------

The program is every register of the parser, deparser and stage regions, the
parser entries and the instruction words. It exists twice, as two epochs. The
*active* epoch is the one new headers are admitted in, and ``STATUS.epoch``
names it. The control plane writes the *shadow* epoch at a region's base
address and reads the active epoch at the base plus 0x800. Every header runs
with the program of the epoch it was admitted in, in every stage. Table
entries and memory unit words are not versioned.

Writing 1 to ``COMMIT`` starts a commit and sets ``STATUS.commit_busy``. Once
every indirect command accepted before it has completed, the active epoch flips
at the next input slot. Headers accepted in or after that slot carry the new
epoch. If the two epochs give any memory unit of any stage a different role,
the five slots starting with the flip slot accept no header. When the last
header of the old epoch has left, the new program is copied into the shadow,
and then ``STATUS.commit_busy`` clears and ``IRQ_STATUS.commit`` is set.

While ``STATUS.commit_busy`` is set, a write to ``COMMIT``, a write to a shadow
program register and an indirect command are refused with ``SLVERR``, and set
``STATUS.commit_refused``, ``STATUS.write_refused`` or
``STATUS.cmd_refused``. A refused write changes nothing.

Indirect table access
---------------------

Parser entries, instruction words and memory unit words are reached through
24 staging words (``STAGING0`` to ``STAGING23``, bits ``[32n+31:32n]`` of the
staging vector) and the command register ``CMD``. A write to ``CMD`` is
accepted when no command or commit is busy and the initialization sweep has
ended, and is otherwise refused. An accepted command copies the staging
vector, so the staging words may be rewritten at once, sets
``STATUS.cmd_busy`` and clears ``cmd_sbe`` and ``cmd_dbe``. On completion,
``cmd_busy`` clears, ``cmd_done`` and ``IRQ_STATUS.cmd`` are set, and a read
leaves its data in ``RDATA0`` to ``RDATA23``. The bus response never waits for
the command.

.. list-table:: ``CMD`` fields
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[2:0]``
     - tgt
     - 0 memory unit word, 1 instruction word, 3 parser entry; 2, 4, 5 and 6
       (ternary entry, register cell, meter, counter) are *not built* and
       refused
   * - ``[4:3]``
     - op
     - 0 read, 1 write, 2 raw read, 3 raw write
   * - ``[5]``
     - view
     - instruction and parser entries: 0 shadow, 1 active. Writes to the
       active view are refused
   * - ``[8:6]``
     - stage
     - stage number. A memory unit or instruction command for a stage
       that a reduced build lacks is refused
   * - ``[11:9]``
     - unit
     - memory unit, or parser step
   * - ``[23:12]``
     - index
     - word address, instruction number or entry number, bits above the
       target's address width ignored

.. list-table:: Command data
   :header-rows: 1

   * - target
     - write and read data
     - raw data
   * - memory unit word
     - staging bits ``[182:0]``, check bits computed
     - bits ``[191:0]`` including the nine check bits ``[191:183]``
   * - instruction word
     - bits ``[511:0]``
     - bits ``[522:0]`` including the eleven check bits ``[522:512]``
   * - parser entry
     - ``STAGING0[7:0]`` state value, ``STAGING1`` lookahead value,
       ``STAGING2[7:0]`` state mask, ``STAGING3`` lookahead mask,
       ``STAGING4[23:0]`` result
     - as the normal data

A normal read returns the corrected data and sets ``cmd_sbe`` or ``cmd_dbe``.
A raw read returns the stored bits uncorrected and counts nothing. A raw write
stores the given bits, so a test can plant an error. A memory unit word or
instruction word access takes its memory's spare cycle, and a lookup beside a
write sees the whole old or the whole new word, which one is free.

.. list-table:: Parser entry result
   :header-rows: 1

   * - bits
     - field
   * - ``[7:0]``
     - next_state
   * - ``[12:8]``
     - hdr
   * - ``[13]``
     - hdr_en
   * - ``[14]``
     - accept
   * - ``[15]``
     - valid
   * - ``[23:16]``
     - la_next, signed

Check bits
~~~~~~~~~~

Memory unit words and instruction words are protected by an extended Hamming
code, and raw commands see its bits. Data bit ``i`` (from 0) takes Hamming
position ``p(i)``, the ``(i+1)``-th integer from 3 upward that is not a power of
two. Check bit ``j`` (``j`` from 0 to ``r-1``) is the XOR of the data bits whose
position has bit ``j`` set. The last check bit is the XOR of every data bit and
every other check bit. A memory unit word has ``r = 8`` and an instruction word
``r = 10``. The stored word is the data followed by the check bits, check bit
``j`` at bit ``N + j`` for ``N`` data bits. A zero word is therefore a valid
codeword.

On a read, the syndrome is the XOR of the stored and recomputed Hamming check
bits, and the parity is the XOR of every stored bit. Zero syndrome and parity
mean no error. A set parity means a single-bit error, which is corrected: the
last check bit if the syndrome is zero, Hamming check bit ``j`` if the
syndrome is ``2^j``, and otherwise the data bit whose position equals the
syndrome. A syndrome that names no bit, or a non-zero syndrome with clear
parity, is a double-bit error.

Errors and interrupt
--------------------

Every normal read of a memory unit word or instruction word, by a header or a
command, that finds a single-bit error increments ``ERR_SBE`` and sets
``IRQ_STATUS.sbe``. A double-bit error sets ``IRQ_STATUS.dbe``. ``ERR_DBE``
counts lookups rather than words: it increments once for the way reads of a
header in a stage, once for the instruction and action data reads of a header
in a stage, and once for a command read, when at least one of the words read
has a double-bit error. The first double-bit error since ``ERR_LOG`` was
cleared is logged there. Of several errors found in one cycle, the lowest
stage and in it the lowest memory number is logged. Every uncorrectable lookup
counted in ``ERR_DBE`` after the logged one sets the overflow bit, including a
second lookup counted in the same cycle, in the same stage or another. The
counters saturate. A write clears a counter or the log, and errors
counted in the cycle of the write are kept. ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero. A status bit that hardware sets in the
cycle of its clearing write stays set.

Registers
---------

Register addresses are byte addresses. Every register is 32 bits and resets to
zero unless stated, so after reset every stage is bypassed, no parser entry is
valid and every header is dropped as ``NOMATCH``.

.. list-table:: Regions
   :header-rows: 1

   * - base
     - region
   * - 0x0000
     - global registers
   * - 0x1000
     - parser program (shadow), 0x1800 active
   * - 0x2000
     - deparser program (shadow), 0x2800 active
   * - 0x4000 + 0x1000 s
     - stage ``s`` program (shadow), plus 0x800 active

.. list-table:: Global registers
   :header-rows: 1

   * - offset
     - name
     - access
     - description
   * - 0x000
     - ``ID``
     - RO
     - 0x4B4D4150
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
   * - 0x008
     - ``STATUS``
     - RO, W1C
     - ``[0]`` sweep_done, ``[1]`` commit_busy, ``[2]`` epoch, ``[3]``
       cmd_busy; sticky, cleared by writing 1: ``[4]`` cmd_done, ``[5]``
       cmd_refused, ``[6]`` cmd_sbe, ``[7]`` cmd_dbe, ``[8]`` commit_refused,
       ``[9]`` write_refused
   * - 0x00C
     - ``COMMIT``
     - WO
     - writing 1 to bit 0 starts a commit, writing 0 does nothing, reads
       return zero
   * - 0x010
     - ``CMD``
     - RW
     - indirect command, reads the last one accepted
   * - 0x040 to 0x09C
     - ``STAGING0`` to ``STAGING23``
     - RW
     - command data
   * - 0x0C0 to 0x11C
     - ``RDATA0`` to ``RDATA23``
     - RO
     - read data of the last read command
   * - 0x200
     - ``ERR_SBE``
     - RO, W
     - corrected error count
   * - 0x204
     - ``ERR_DBE``
     - RO, W
     - uncorrectable error count
   * - 0x208
     - ``ERR_LOG``
     - RO, W
     - ``[0]`` valid, ``[1]`` overflow, ``[4:2]`` stage, ``[8:5]`` memory
       (0 to 7 memory unit, 8 instruction memory), ``[17:9]`` word address
       (for instruction memory the bank times 32 plus the instruction number)
   * - 0x210
     - ``IRQ_STATUS``
     - RO, W1C
     - ``[0]`` dbe, ``[1]`` sbe, ``[2]`` commit done, ``[3]`` command done,
       ``[4]`` refusal
   * - 0x214
     - ``IRQ_ENABLE``
     - RW
     - interrupt enables, bit for bit
   * - 0x220
     - ``PKT_IN``
     - RO
     - headers accepted, wrapping
   * - 0x224
     - ``PKT_OUT``
     - RO
     - headers emitted, wrapping
   * - 0x228
     - ``PKT_DROP``
     - RO
     - headers emitted with the drop flag, wrapping

A read of an unmapped address returns zero with ``SLVERR``, and a write to one,
or to an active view or a read-only register, is answered with ``SLVERR`` and
changes nothing. Register bits outside the listed fields read as zero. Roles 11
to 15 mean unused.

.. list-table:: Parser program
   :header-rows: 1

   * - offset
     - name
     - description
   * - 0x000
     - ``PRS_START``
     - ``[7:0]`` state, ``[15:8]`` la, ``[19:16]`` first
   * - 0x004
     - ``PRS_PACE``
     - ``[7:0]`` max_growth, ``[15:8]`` max_parse (bytes)
   * - 0x008
     - ``PRS_IPV4``
     - header numbers that are IPv4, one bit each
   * - 0x040 to 0x05C
     - ``PRS_HLEN``
     - header ``h`` length in bits ``[8(h%4)+6:8(h%4)]`` of word ``h/4``
   * - 0x100 to 0x27C
     - ``PRS_FMAP[c]``
     - ``[0]`` en, ``[1]`` meta, ``[6:2]`` hdr, ``[14:8]`` off

.. list-table:: Deparser program
   :header-rows: 1

   * - offset
     - name
     - description
   * - 0x000
     - ``DEP_CTRL``
     - ``[0]`` csum
   * - 0x040 to 0x05C
     - ``DEP_ORDER``
     - slot ``j`` in byte ``j%4`` of word ``j/4``: ``[7]`` en, ``[4:0]`` hdr
   * - 0x080
     - ``DEP_DSC_PORT``
     - ``[7]`` en, ``[4:0]`` 16-bit container
   * - 0x084
     - ``DEP_DSC_MCAST``
     - ``[7]`` en, ``[4:0]`` 16-bit container
   * - 0x088
     - ``DEP_DSC_QUEUE``
     - ``[7]`` en, ``[4:0]`` 8-bit container
   * - 0x08C
     - ``DEP_DSC_FLAGS``
     - ``[7]`` en, ``[4:0]`` 8-bit container, bit 0 drop, bit 1 mirror
   * - 0x090
     - ``DEP_DSC_REASON``
     - ``[7]`` en, ``[4:0]`` 8-bit container

.. list-table:: Stage program
   :header-rows: 1

   * - offset
     - name
     - description
   * - 0x000 to 0x00C
     - ``KX_XLANE``
     - exact key lane ``j`` in byte ``j%4`` of word ``j/4``
   * - 0x010 to 0x018
     - ``KX_TLANE``
     - ternary key lanes (*not built*)
   * - 0x020, 0x028
     - ``KX_HASH0``, ``KX_HASH1``
     - ``[1:0]`` polynomial
   * - 0x024, 0x02C
     - ``KX_SEED0``, ``KX_SEED1``
     - CRC initial value
   * - 0x100
     - ``SEQ_CTRL``
     - ``[0]`` bypass (resets to 1), ``[1]`` xen, ``[2]`` ten, ``[3]``
       tfirst
   * - 0x104
     - ``SEQ_GW_MODE``
     - ``[1:0]`` mode (0 true, 1 condition 0, 2 AND, 3 OR), ``[3:2]``
       apply_true, ``[5:4]`` apply_false, ``[6]`` false_skip, ``[11:8]``
       false_next
   * - 0x108, 0x114
     - ``SEQ_GW0_SEL``, ``SEQ_GW1_SEL``
     - ``[6:0]`` container, ``[9:8]`` op (0 eq, 1 ne, 2 lt, 3 ge)
   * - 0x10C, 0x118
     - ``SEQ_GW0_MASK``, ``SEQ_GW1_MASK``
     - condition mask
   * - 0x110, 0x11C
     - ``SEQ_GW0_CONST``, ``SEQ_GW1_CONST``
     - condition constant
   * - 0x120
     - ``SEQ_DEF_CTL``
     - default action controls
   * - 0x140 to 0x17C
     - ``SEQ_DEF_INSTR``
     - default instruction, word ``k`` is bits ``[32k+31:32k]``
   * - 0x180 to 0x18C
     - ``SEQ_DEF_AD``
     - default action data
   * - 0x200
     - ``EM_ROLES``
     - unit ``u`` role in ``[4u+3:4u]``
   * - 0x204
     - ``EM_CTRL``
     - ``[4:0]`` key_bytes
   * - 0x300 to 0x37C
     - ``ACT_CTL[i]``
     - controls of instruction ``i``: ``[3:0]`` ntbl, ``[4]`` ad_en; the
       stateful, meter and counter fields ``[16:5]`` are *not built*

Reset and initialization
------------------------

While ``rst_n`` is low no port accepts a transfer, ``m_axis_tvalid`` and
``irq`` are low, and every header in flight is lost. The deassertion of
``rst_n`` passes a two-flop synchronizer, so the reset ends inside the block on
the second rising edge of ``clk`` at which ``rst_n`` is high. The control port
accepts register accesses from the cycle after that edge. The memories are then
swept with zero words, which are invalid entries with correct check bits.
``STATUS.sweep_done`` sets when the sweep ends, and only then does
``s_axis_tready`` rise and are indirect commands accepted.

Memory enables
--------------

A memory unit is enabled only for a header that applies the table it serves,
a command, the sweep, or a commit's copy. For verification, ``kmap_stage`` has
the signal ``stg_mem_en[8:0]``: bit ``u`` is high in a cycle in which memory
unit ``u`` is enabled, and bit 8 when the instruction memory is. A header that
applies the exact table enables every serving way unit once, in stage cycle 2.
A hit whose controls set ``ad_en`` enables the selected action data unit once,
in stage cycle 6. A hit enables the instruction memory once, in stage cycle 6.
A default action enables nothing. A command enables its memory once in an odd
cycle. A commit reads and writes each of the 32 instruction words once.

Known limits of this version
----------------------------

The ternary tables, the stateful ALUs, the meters and counters, the clock
gating and activity counters are not built. Their registers read as zero and
their commands are refused.

The parser supports fixed-length headers only. A header's length comes from
``PRS_HLEN`` of its header number, never from a field of the header, so the
parser cannot go past an IPv4 header with options or any header whose length
is carried in a field. Such a header can be matched as an alternative header
number only where each number stands for one fixed length (an IPv4 header with
``IHL`` 6 as its own number, for example), chosen by the parser entries.
