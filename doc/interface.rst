Kitchener-MAP interface specification
=====================================

Kitchener-MAP is a match-action pipeline that takes up to the first 128 bytes
of each frame as a header, parses it into a packet header vector (PHV), runs it
through eight stages of exact-match tables and actions, and emits the edited
header with a 128-bit descriptor. A second input returns headers from the
traffic manager for an egress pass through the same stages. Everything runs on
one clock, ``clk``, and one active-low asynchronous reset, ``rst_n``. This document specifies what is
seen at the ports and in the registers, completely enough to write a reference
model and tests from. Where two requests can meet on one address or resource,
the outcome is given, or the order is stated to be free.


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
   * - ``s_axis_egr_tvalid``, ``s_axis_egr_tready``
     - in, out
     - 1
     - egress pass input handshake
   * - ``s_axis_egr_tdata``
     - in
     - 512
     - header bytes, as ``s_axis_tdata``
   * - ``s_axis_egr_tkeep``
     - in
     - 64
     - valid bytes, contiguous from byte 0
   * - ``s_axis_egr_tlast``
     - in
     - 1
     - last beat of a header
   * - ``s_axis_egr_tuser``
     - in
     - 192
     - queue and frame fields from the traffic manager (see `Egress input`_),
       sampled on the first beat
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
     - AXI4-Lite slave, 16-bit byte address with bits ``[1:0]`` ignored,
       32-bit data, ``awprot`` and ``arprot`` ignored, ``wstrb`` must be all
       ones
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
``i%64``, and a first beat without ``tlast`` has every ``tkeep`` bit set. The
window is the bytes that ``tkeep`` marks in these beats, and the window length
is their number. The frame length in ``tuser`` is the length of the whole
frame, and the window holds its first ``min(frame length, 128)`` bytes. The
ingress input ``s_axis_*`` and the egress input ``s_axis_egr_*`` follow the
same beat rules, each with its own state.

The block runs in two-cycle slots, an even and an odd cycle. A header's first
beat is accepted only in an even cycle and its second beat must be presented in
the cycle after it. A slot is open unless one of the following holds, and then
it accepts no header on either input:

- the block is in reset or the memory initialization sweep has not ended;
- the output is held (see `Flow control`_);
- the previous slot accepted a header with
  ``min(window length, PRS_PACE.max_parse) + PRS_PACE.max_growth > 128``,
  taken from ``PRS_PACE`` of that header's own pass and epoch;
- the slot is one of the five empty slots of a commit that changes a memory
  unit role (see `Program and commit`_);
- a register, meter or counter command has found no free slot in its stage
  within 64 slots, and this is the first slot after its request that would
  otherwise be open (see `Ordered operations`_).

In the even cycle of an open slot, the ``tready`` of the input that holds the
grant is high and that of the other input is low (see `Arbitration`_). A
held cycle is not part of any slot, and the slot goes on in the next cycle
that is not held.

An input's ``tready`` is high in the odd cycle after its first beat without
``tlast``. If its ``tvalid`` is low in that cycle, the header is dropped
with reason ``GAP``, and the later beats of that input are accepted and
discarded until ``tlast``, in every cycle that is not held. Beats after the
second beat of a header are likewise accepted and discarded until ``tlast``,
and the header goes on with its first 128 bytes. While an input discards, its
``tready`` is high in every cycle that is not held, even and odd, and no
first beat is taken from it. Its ``tready`` is low in every other odd cycle.

Egress input
~~~~~~~~~~~~

The egress input takes headers of frames that the traffic manager has queued
and now dequeues for the egress pass. Its ``tdata``, ``tkeep`` and ``tlast``
are those of the ingress input. Its ``tuser`` is sampled on the first beat.

.. list-table:: ``s_axis_egr_tuser``
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[7:0]``
     - eport
     - egress port of the frame
   * - ``[23:8]``
     - flen
     - frame length in bytes
   * - ``[87:24]``
     - ts
     - dequeue timestamp in ns
   * - ``[95:88]``
     - iport
     - ingress port of the frame
   * - ``[103:96]``
     - queue
     - queue the frame was dequeued from. Programs use the low four bits,
       as the descriptor's queue field does
   * - ``[119:104]``
     - qdepth
     - queue depth, in the traffic manager's own units
   * - ``[151:120]``
     - qdelay
     - time the frame spent in the queue, in ns
   * - ``[152]``
     - iepoch
     - epoch bit of the frame's ingress pass (descriptor bit 39)
   * - ``[159:153]``
     - 
     - ignored
   * - ``[191:160]``
     - bridge
     - bridged metadata, the descriptor bridge field of the frame's ingress
       pass

For an egress-pass header, the frame length, the dequeue timestamp and the
ingress port take the place of the ingress ``tuser`` fields wherever this
document uses them: the ``RUNT`` check, the meters, the counters' byte count,
the stateful timestamp operand, the metadata bytes 0 to 10 and the
descriptor's inport. The other egress fields reach a program only through the
metadata bytes of the field map (see `Parser`_).

Arbitration
~~~~~~~~~~~

Both inputs feed one slot sequence. A registered weighted round robin decides
which input may present a first beat in each even cycle. Its state is reset to
the values given below.

.. list-table:: Arbiter state
   :header-rows: 1

   * - state
     - reset
     - description
   * - grant
     - ingress
     - input whose ``tready`` may be high in the next even cycle
   * - last
     - ingress
     - input that took the last accepted first beat
   * - turn
     - ingress
     - input that used the latest grant
   * - run
     - 0
     - grants used in a row by ``turn``, 1 to 15, saturating at 15

The weights ``w(ingress)`` and ``w(egress)`` are the fields of ``ARB``, a
weight of 0 acting as 1. They are not part of the program and have no epoch.

An input is *waiting* in an odd cycle when its ``tvalid`` is high in that
cycle (a first beat held, or the last beat of its current header) and it will
not be discarding late beats in the next cycle. At the end of every odd cycle
that is not held, grant is loaded as follows:

1. If exactly one input is waiting, grant becomes that input.
2. If neither is waiting, grant becomes last.
3. If both are waiting, grant becomes turn if ``run < w(turn)``, and the other
   input otherwise.

In the even cycle of every open slot the granted input uses one grant,
whether it presents a first beat or not. If it is turn, run counts up,
saturating at 15. Otherwise turn becomes the granted input and run becomes 1.
A granted input that does not present a first beat, or that is still
discarding late beats, leaves the slot empty. A slot that is not open, and a
held cycle, use no grant and leave turn and run unchanged. grant is loaded at
the end of every odd cycle that is not held, also in a slot that is not open
and during the initialization sweep.

With both inputs saturated, the accepted slots therefore go in rounds of
``w(ingress)`` ingress headers and ``w(egress)`` egress headers (7 and 1 after
reset). A single active input is granted every open slot, also when its
source raises ``tvalid`` only in the cycle after each handshake, because last
keeps the grant with it while the other input is idle.

A grant decision made after the write response of an ``ARB`` write uses the
new weights. A decision between the write's address handshake and its
response may use the old or the new weights.

Each ``tready`` is a function of registers only, so no logic path runs from
either ``tvalid`` to either ``tready``.

Output and latency
~~~~~~~~~~~~~~~~~~

The headers accepted on both inputs form one sequence in the order of their
first beats, and arrival order in this document means the order of that
sequence. Every accepted header leaves exactly once, in arrival order, on the
one output. An edited header of ``n`` bytes leaves in ``max(1, ceil(n/64))``
beats, the last one with ``tlast``. A dropped header leaves as one beat with
``tkeep`` zero and ``tlast`` set. ``m_axis`` follows the AXI4-Stream rules:
once ``m_axis_tvalid`` is high, the beat is held until ``m_axis_tready``.

The latency from the cycle in which the first input beat is accepted to the
cycle in which ``m_axis_tvalid`` first presents that header's first beat is
130 cycles for every header of either pass and every program, when
``m_axis_tready`` has not held the pipeline in between. Under backpressure a
header also waits for the beats buffered ahead of it. The traffic manager must
not use that backpressure for a port (see `Rules for the traffic manager`_).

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
     - ingress port from the input ``tuser`` (``iport`` on the egress input)
   * - ``[79:72]``
     - outlen
     - edited header length in bytes
   * - ``[87:80]``
     - pend
     - parse end offset, where the payload splice starts
   * - ``[88]``
     - pass
     - 0 for a header of the ingress input, 1 for one of the egress input
   * - ``[89]``
     - egr
     - bit 2 of the container named by ``DEP_DSC_FLAGS``, the request for an
       egress pass of the frame
   * - ``[63:57]``, ``[95:90]``
     - 
     - zero
   * - ``[127:96]``
     - bridge
     - the 32-bit container named by ``DEP_DSC_BRIDGE``, metadata for the
       frame's egress pass

The container selects are those of the header's own pass and epoch. A
container field whose select register is not enabled reads as zero. A
dropped header's descriptor carries drop, reason, error, epoch, pass, inport
and pend. Its other fields are zero, egr and bridge included.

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
intrinsic metadata (ingress port, frame length, timestamp, epoch, pass,
next-table number, drop state, parse end offset, the received IPv4 sum and the
error flag). The pass is 0 for a header of the ingress input and 1 for one of
the egress input.

Parser
------

The parser locates up to eight headers in the window with eight steps, then
fills the containers. A header number ``h`` (0 to 31) has the fixed length
``PRS_HLEN[h]`` in bytes.

Each step has a state (8 bits), a position ``pos`` and a lookahead offset
``la``, both in bytes. The first step starts with ``PRS_START.state``, ``pos``
0 and ``PRS_START.la``, from ``PRS_START`` of the header's own pass and epoch.
The parser entries, header lengths and field map are shared by both passes. A step forms the key ``{state, lookahead}``, where the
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
``PRS_FMAP[c]``. If the entry is not enabled, or has ``meta`` clear and names a
header that is not valid, the container is zero. With ``meta`` clear, the
container takes the bytes at ``start(hdr) + off`` onward, the first byte as the
most significant, and bytes outside the window read as zero. With ``meta`` set,
it takes the metadata bytes at ``off`` onward in the same way, from the 32-byte
list below, and bytes past 31 read as zero. A field of several bytes is stored
with its most significant byte at the lowest byte number. Bytes 11 to 24 are
zero for a header of the ingress input.

.. list-table:: Metadata bytes
   :header-rows: 1

   * - bytes
     - field
   * - 0
     - ingress port
   * - 1, 2
     - frame length
   * - 3 to 10
     - timestamp (the dequeue timestamp for the egress pass)
   * - 11
     - egress port, ``eport``
   * - 12
     - queue, ``queue``
   * - 13, 14
     - queue depth, ``qdepth``
   * - 15 to 18
     - queue delay, ``qdelay``
   * - 19 to 22
     - bridged metadata, ``bridge``
   * - 23
     - ingress epoch ``iepoch`` in bit 0, bits 7 to 1 zero
   * - 24
     - pass in bit 0, bits 7 to 1 zero
   * - 25 to 31
     - zero

For example, a 32-bit container with ``meta`` set and ``off`` 19 receives the
bridged metadata exactly as ``s_axis_egr_tuser[191:160]``, and a 16-bit
container at ``off`` 23 receives ``iepoch`` in bit 8 and the pass in bit 0.

The first valid header in parse order whose bit is set in ``PRS_IPV4`` is the
IPv4 header. The parser records its number and the one's complement sum of its
16-bit words (first byte most significant) over its length, leaving out word 5,
the checksum. The last byte of an odd length forms a word with a zero low byte,
here and in the deparser's sum.

Every header leaves the parser with the next-table number
``PRS_START.first`` of its own pass and epoch.

Stages
------

Stage ``s`` (0 to 7) works on the PHV as the previous stage left it. A header
uses the sequencer registers (``SEQ_*``, offsets 0x100 to 0x1FF) of its own
pass and epoch, and every other register, table and memory of the stage is
shared by both passes. The stage is *active* for a header that is not dropped,
when ``SEQ_CTRL.bypass`` of the header's pass is clear and the next-table
number is at most ``s``. An inactive stage changes nothing. A stage bypassed
for a header's pass keeps its clocks gated for that header as a bypassed stage
does (see `Activity counters`_). An active stage does the following.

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
table.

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
     - stateful index
     - unused
   * - ``[158:150]``
     - meter index
     - unused
   * - ``[167:159]``
     - counter index
     - unused
   * - ``[171:168]``
     - selector group exponent ``sel_k``
     - unused
   * - ``[173:172]``
     - bucket source ``sel_src``
     - unused
   * - ``[175:174]``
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
     - ternary action data
   * - 7, 8
     - register array of stateful ALU 0 or 1
   * - 9
     - meter state
   * - 10
     - counters

Only the lowest-numbered unit with a given way role serves that way. When the
exact table applies, each way unit reads the word at its way index. A word with
a single-bit error is corrected and counted. A way whose word has a
double-bit error is flagged, and then the exact table misses for the header
whatever the other ways hold. Otherwise way ``w`` hits when its word is valid
and its bytes 0 to ``kb-1`` equal those of the key, where ``kb`` is
``EM_CTRL.key_bytes`` (0 and values over 16 mean 16). The lowest hitting way
wins, so an entry can be moved hitlessly by writing its new copy before the old
one is cleared.

Ternary table
~~~~~~~~~~~~~

A stage has two ternary blocks of 64 entries of 80 bits. The ternary key has
10 bytes. Key byte ``j`` (bits ``[8j+7:8j]``) is PHV byte ``KX_TLANE[j]``, or
zero when the lane value is 224 or more. ``TC_CTRL.chain`` selects the mode,
that of the header's epoch for a lookup and that of the active epoch for a
``TERN`` command:

- With ``chain`` clear the blocks form one table of 128 entries. Entry ``e``
  is entry ``e % 64`` of block ``e / 64``, and every entry compares the
  80-bit ternary key.
- With ``chain`` set the blocks form one table of 64 entries of 160 bits.
  Entry ``e`` (0 to 63) is entry ``e`` of both blocks. Its low half, in block
  0, compares the ternary key and its high half, in block 1, compares bits
  ``[79:0]`` of the exact key. Both halves must match. Index bit 6 is ignored.
  A chained entry's valid bit and result are written to both blocks and read
  from block 0.

An entry matches when it is valid and ``(key ^ value) & mask`` is zero, so a
mask bit of 1 compares and 0 ignores. The lowest-numbered matching entry wins.
Its result has the layout of an exact entry: an instruction number and 48 bits
of immediates (action data pointer, stateful, meter and counter indexes and
the selector fields).

Entries are flops without check bits, and every entry is zero after reset.
They are written and read with the ``TERN`` target of the indirect command. A
write replaces the whole entry (in chained mode both halves) between two slots,
so a lookup uses the whole old entry or the whole new one. A chained write of
entry ``e`` also stores its valid bit and result in block 1, so that after a
change to 128-entry mode entry ``64 + e`` holds the high half with the same
valid bit and result. Which one a header that meets the write sees is
free within the window of `Ordered operations`_. Entries are not versioned. The
mode changes only with a commit, and the entries are read in the new mode at
once.

Table priority
~~~~~~~~~~~~~~

The exact table applies when ``SEQ_CTRL.xen`` and bit 0 of the gateway's
apply field are set, and the ternary table when ``SEQ_CTRL.ten`` and bit 1 are
set. The applied tables are tried in priority order, exact first unless
``SEQ_CTRL.tfirst`` is set. The first table that hits supplies the action, a
miss or an exact lookup with a double-bit error defers to the other table, and
when no applied table hits, or none applies, the stage's default action runs.

Action resolution
~~~~~~~~~~~~~~~~~

A hit action runs instruction ``i`` (the entry's instruction number) of the
header's epoch, with the action controls ``ACT_CTL[i]``. If ``ACT_CTL[i].ad_en``
is set, the action data word is read from the ``k``-th unit with role 5 (role
6 for a ternary hit) in ascending unit order, ``k`` being bits ``[10:9]`` of the entry's pointer, at
word ``pointer[8:0]``, or at the bucket of `Selector groups`_ when the entry
has a bucket source. Without ``ad_en``, or without such a unit, the action
data is zero. If the instruction word or the action data word has a double-bit
error, the default action's instruction, action data and next-table number are
used instead, the header is flagged, and no stateful, meter or counter
operation of either action runs.

The default action takes its instruction from ``SEQ_DEF_INSTR``, its action
data from ``SEQ_DEF_AD`` and its controls from ``SEQ_DEF_CTL``, and reads no
memory.

Every action sets the next-table number to its controls' ``ntbl``.

Selector groups
~~~~~~~~~~~~~~~

An exact or ternary entry can stand for a group of ``2^k`` action data words,
its buckets, of which each header reads one chosen by a bucket number. Bits
``[47:40]`` of the entry's immediates hold the group.

.. list-table:: Selector fields of the immediates
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[43:40]``
     - sel_k
     - group exponent ``k``, 9 to 15 read as 8
   * - ``[45:44]``
     - sel_src
     - bucket source: 0 none (an ordinary entry), 1 hash ``h0``, 2 hash
       ``h1``, 3 container ``SEQ_SEL.cont``
   * - ``[47:46]``
     - 
     - reserved, ignored

The bucket number ``b`` is ``h0[7:0]``, ``h1[7:0]`` or the low 8 bits of
container ``SEQ_SEL.cont`` of the header's pass, read as the stage received
the header, zero for a number above 95. With ``m = 2^k - 1``, a hit on an
entry with a bucket source and ``ad_en`` in its controls reads the action data
word ``(pointer[8:0] & ~m) | (b & m)`` of the unit that ``pointer[10:9]``
names, so a group never leaves its unit. An entry whose pointer is not a
multiple of ``2^k`` reads the buckets of the aligned group that holds it.

A hit on an entry with a bucket source whose controls update the counter
from the immediate index (``cnt_en`` with ``cnt_src`` 0) uses the counter
``(imm[39:31] & ~m) | (b & m)``, so each bucket can have its own counter. The
stateful and meter indexes are not changed by a group. The default action has
no entry and never selects.

The hashes are those of the header's exact key, computed for every header that
the stage runs, whether or not the exact table applies. A ternary group can
therefore select on the stage's own hash of flow fields. Every header that hits
one exact entry has the same key and so the same hash, so an exact group
selects on a container, into which an earlier stage wrote a flow hash (see
`Instructions`_).

A bucket is an ordinary action data word, read, written and checked as one. A
header that meets a bucket write sees the whole old or the whole new word, and
a header that meets an entry rewrite uses the whole old or the whole new group.
A bucket word with a double-bit error is handled as any action data word.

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
       constant ``b[0]`` or a hash, or the value ``b`` itself

Every operand is read from the PHV as it entered the stage and is ``w`` bits
wide, ``w`` being the destination's width. Action data operand ``b`` is bits
``[8b+w-1:8b]`` of the action data word, with bits past 127 read as zero. A
constant is cut to its low ``w`` bits. In an action whose controls have
``hash_op`` set, an operand of kind 2 with ``b[1]`` set reads hash ``h0``
(``b[0]`` clear) or ``h1`` (``b[0]`` set) of the stage, cut to its low ``w``
bits. Otherwise kind 2 reads constant ``b[0]`` for every ``b``. When the
default action replaces a hit after a double-bit error, the default action's
``hash_op`` applies.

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
   * - 12
     - CSETZ
     - B when A is zero, else the destination unchanged
   * - 13
     - CCOPY
     - A when B is not zero, else the destination unchanged
   * - 14
     - CCOPYZ
     - A when B is zero, else the destination unchanged
   * - 15
     - 
     - destination unchanged

A conditional operation tests its whole ``w``-bit operand. To choose between
two values without a gateway, a program writes one of them in an earlier stage
and the other with a conditional operation.

When several enabled slots name one destination, the lowest slot wins, even
a conditional operation that leaves the destination unchanged. The
header valid bits become ``(hv & ~clear) | set``.

Action controls
~~~~~~~~~~~~~~~

Every action has a control word, ``ACT_CTL[i]`` for instruction ``i`` and
``SEQ_DEF_CTL`` for the default action, in the program of the header's epoch.

.. list-table:: Action control word
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[3:0]``
     - ntbl
     - next-table number
   * - ``[4]``
     - ad_en
     - read the action data word (hit actions only)
   * - ``[5]``, ``[6]``
     - sfu0_en, sfu1_en
     - run stateful ALU 0 or 1
   * - ``[8:7]``, ``[10:9]``
     - sfu0_src, sfu1_src
     - index source of ALU 0 or 1
   * - ``[11]``
     - mtr_en
     - run the meter
   * - ``[13:12]``
     - mtr_src
     - meter index source
   * - ``[14]``
     - cnt_en
     - update the counter
   * - ``[16:15]``
     - cnt_src
     - counter index source
   * - ``[18:17]``, ``[20:19]``
     - sfu0_prog, sfu1_prog
     - stateful program of ALU 0 or 1
   * - ``[21]``
     - hash_op
     - operands of kind 2 with ``b[1]`` set read a hash

An index source is 0 for the entry's immediate, 1 for the hash, 2 for a
container, and 3 for index zero. The default action has no entry, so its
immediates are zero.

.. list-table:: Indexes
   :header-rows: 1

   * - user
     - width
     - immediate
     - hash
     - container
   * - ALU 0
     - 11
     - ``imm[21:11]``
     - ``h0[31:21]``
     - ``SEQ_IDX.sfu0``
   * - ALU 1
     - 11
     - ``imm[21:11]``
     - ``h1[31:21]``
     - ``SEQ_IDX.sfu1``
   * - meter
     - 9
     - ``imm[30:22]``
     - ``h0[31:23]``
     - ``SEQ_IDX.mtr``
   * - counter
     - 9
     - ``imm[39:31]``
     - ``h1[31:23]``
     - ``SEQ_IDX.cnt``

``imm`` is the 48-bit immediate field of the winning entry and ``h0``, ``h1``
are the stage's hashes of the header's exact key. An entry with a bucket
source changes its immediate counter index as `Selector groups`_ states. A container source takes the
low bits of the named container as the stage received it, zero for a number
above 95.

A hit action runs its controls' stateful, meter and counter operations, and so
does the default action on a miss. When the default action replaces a hit whose
instruction or action data word has a double-bit error, no stateful, meter or
counter operation runs for the header in that stage.

Stateful ALUs
~~~~~~~~~~~~~

A stage has two stateful ALUs. ALU ``a`` keeps its cells in the lowest unit
with role ``7 + a``. A unit holds 2,048 cells of 32 bits: cell ``i`` is bits
``[32c+31:32c]`` of word ``i / 4``, ``c`` being ``i % 4``. Without such a unit
the operation does nothing and writes no result.

An operation reads cell ``C``, runs program ``p`` of the ALU (the controls'
``sfu<a>_prog``) of the header's epoch, writes the new cell back and can write
one result to a container. A program is three registers, ``SFU_PCTL``,
``SFU_PEXP`` and ``SFU_PK``.

.. list-table:: ``SFU_PCTL``
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[0]``
     - pair
     - the cell is a pair of 16-bit halves
   * - ``[7:1]``
     - bsel
     - container of operand B
   * - ``[9:8]``
     - bkind
     - operand B: 0 container ``bsel``, 1 action data word ``adw``, 2 the
       constant ``K``, 3 timestamp bits ``[31:0]``
   * - ``[11:10]``
     - adw
     - action data bits ``[32 adw + 31 : 32 adw]``
   * - ``[14:12]``, ``[17:15]``
     - p0op, p1op
     - predicate comparison
   * - ``[18]``, ``[20]``
     - p0lhs, p1lhs
     - left operand: 0 the cell, 1 B
   * - ``[19]``, ``[21]``
     - p0rhs, p1rhs
     - right operand: 0 B, 1 K
   * - ``[23:22]``
     - rsel
     - result: 0 none, 1 the old cell, 2 the new cell, 3 ``{p1, p0}``
   * - ``[30:24]``
     - rdst
     - result container, none above 95

``SFU_PK`` is the constant ``K``. A container operand is read as the stage
received the header, zero-extended to 32 bits, and zero for a number above
95. The comparisons are 0 false, 1 equal, 2 not equal, 3 unsigned less, 4
unsigned greater or equal, 5 signed less, 6 signed greater or equal, 7 true.

``SFU_PEXP`` holds four update expressions, expression ``e`` in bits
``[8e+7:8e]``: ``[3:0]`` op and ``[4]`` operand ``X`` (0 B, 1 K).

.. list-table:: Update operations
   :header-rows: 1

   * - op
     - name
     - new value
   * - 0
     - KEEP
     - ``C``
   * - 1
     - SET
     - ``X``
   * - 2, 3
     - ADD, SUB
     - ``C + X``, ``C - X``, modulo the width
   * - 4
     - SADD
     - ``C + X``, saturating at the largest unsigned value
   * - 5
     - SSUB
     - ``C - X``, saturating at zero
   * - 6, 7, 8
     - AND, OR, XOR
     - bitwise
   * - 9, 10
     - MIN, MAX
     - unsigned
   * - 11 to 15
     - 
     - ``C``

With ``pair`` clear, both predicates compare 32-bit values and the new cell is
expression ``{p1, p0}`` applied to ``C`` and ``X``. With ``pair`` set, ``p0``
compares the low halves and ``p1`` the high halves of its operands, the low
half of the cell becomes expression ``p0`` (0 or 1) of the low halves, and the
high half becomes expression ``2 + p1`` of the high halves. The result is cut
to the width of its container.

Meters
~~~~~~

A stage has one meter unit, the lowest unit with role 9, of 512 two-rate
three-color meters, one per word. Levels are in 1/256 of a token, a token
being a byte or a packet as the profile says.

.. list-table:: Meter word
   :header-rows: 1

   * - bits
     - field
   * - ``[31:0]``
     - committed level ``Tc``
   * - ``[63:32]``
     - peak level ``Tp``
   * - ``[119:64]``
     - time ``T`` up to which credit has been given, in ns
   * - ``[122:120]``
     - profile
   * - ``[127:123]``
     - reserved, kept

A profile (``MTR_CIR``, ``MTR_PIR``, ``MTR_CBS`` and ``MTR_PBS`` of profile
``p``, 0 to 7, in the header's epoch) has the committed and peak rate mantissas
``m_c`` and ``m_p`` (12 bits each) and one exponent ``x`` (5 bits), a rate
being ``m`` level units per ``2^x`` ns, the burst sizes ``CBS`` and ``PBS`` in
tokens (24 bits), byte or packet mode and color awareness. A meter operation
at the header's timestamp ``ts`` does the following, with arithmetic wide
enough that nothing overflows:

1. ``d = (ts[55:0] - T) mod 2^56``, read as a signed 56-bit number.
2. If ``d`` is negative, ``q = 0`` and ``T`` is kept. If ``d`` is ``2^32`` or
   more, ``q = (2^32 - 1) >> x`` and ``T = ts[55:0]``. Otherwise ``q = d >>
   x`` and ``T`` grows by ``q 2^x``.
3. ``Tc = min(Tc + q m_c, 256 CBS)`` and ``Tp = min(Tp + q m_p, 256 PBS)``.
4. ``B`` is 256 times the frame length in byte mode and 256 in packet mode.
5. The color is red if the header is pre-colored red or ``Tp < B``. Else it is
   yellow, and ``Tp`` drops by ``B``, if the header is pre-colored yellow or
   ``Tc < B``. Else it is green and both levels drop by ``B``.
6. The word is written back with the new levels and ``T``.

Time that has not yet earned a whole ``2^x`` ns stays in ``T`` for the next
operation, so no credit is lost to rounding however often the meter runs. A
wrap of the timestamp's low bits gives the right elapsed time, a timestamp
older than ``T`` earns nothing, and a meter idle for 4.29 s or more gets the
credit of 4.29 s. Because the rates share the exponent, the ratio of the peak
to the committed rate is at most 4095.

Pre-coloring applies only to an aware profile, from bits ``[1:0]`` of the
container ``MTR_CTL.pre`` (0 green, 1 yellow, 2 and 3 red). The color (0
green, 1 yellow, 2 red) is written to container ``MTR_CTL.dst``, none above
95. Both containers are read as the stage received the header, and a number
above 95 reads as zero.

Counters
~~~~~~~~

A stage has one counter unit, the lowest unit with role 10, of 512 counters,
one per word: packets in bits ``[63:0]`` and bytes in ``[127:64]``, both
wrapping. An update adds one and the header's frame length.

Result merge
~~~~~~~~~~~~

The PHV that leaves a stage takes the VLIW results first, then the result of
ALU 0, then that of ALU 1, then the meter color, a later write of a container
replacing an earlier one.

Read-modify-write memories
~~~~~~~~~~~~~~~~~~~~~~~~~~

Register, meter and counter units keep the values of applying every operation
one at a time in arrival order, also when back-to-back headers use the same
word or cell. The word an operation works on is the one its read returns,
unless one of the two operations of the preceding slots of the same client
writes the same word of the same unit, whose write lands after this read. The
newer of those writes then supplies the word. Only an operation that writes
back supplies a word in this way.

The errors of a read count only when the read supplies the word. A single-bit
error is corrected, counted, and the corrected word is written back. A
double-bit error makes the whole word zero, the operation runs on it and writes
the result back with new check bits, and the header's error flag, ``ERR_DBE``
(one lookup per operation), ``ERR_LOG`` (the unit number and word address) and
``IRQ_STATUS.dbe`` are set. A normal write command and a clearing read check
their read in the same way and report it in ``cmd_sbe`` and ``cmd_dbe``, so a
write over a word with a double-bit error leaves the other cells zero. An
operation cancelled by an action error writes back the word it works on, after
the rule above, unchanged. A cancellation never applies to a command.

Ordered operations
~~~~~~~~~~~~~~~~~~

Commands to register cells, meters, counters and ternary entries are ordered
with the headers. Each takes effect between two consecutive headers in arrival
order. A command reaches its stage a few cycles after the write to ``CMD``, so
it comes after every header that had already reached stage cycle 6 (cycle 2 for
a ternary entry) of its stage when the write was accepted, and before every
header accepted after ``STATUS.cmd_done`` has been set. Where in that window is
free, and software that needs a header counted waits for it to leave before
reading. A register, meter or counter command enters its stage's pipeline in a
slot whose header does not use that memory. When no such slot comes within 64
slots, neither input accepts a header in one slot to make one, so the command
completes within 160 slots that are not held. A ternary entry write takes
effect at the end of an odd cycle that is not held, so no lookup compares with
one entry and selects the result of another.

Deparser
--------

The deparser emits, for each enabled ``DEP_ORDER`` slot in ascending order
whose header is valid, that header's ``PRS_HLEN`` bytes. Byte ``o`` of header
``h`` is taken from the lowest-numbered container ``c`` whose field map entry
is enabled with ``meta`` clear, names ``h`` and covers ``o``
(``off <= o < off + width/8``), as byte ``o - off`` of the container, the most
significant byte first. An uncovered byte is zero. The field map and the
header lengths are the parser's ``PRS_FMAP`` and ``PRS_HLEN`` of the header's
own epoch, and the deparser region has no registers of its own for them.

If ``DEP_CTRL.csum`` is set and the parser recorded an IPv4 header ``h`` that is
still valid and at least 20 bytes long, its checksum bytes 10 and 11 in the
first emitted copy are replaced by ``~(~HC + ~m + m')``, in one's complement
arithmetic, where ``HC`` is the emitted checksum, ``m`` the received sum and
``m'`` the sum of the emitted header's words without word 5. A checksum that
arrived wrong therefore stays wrong.

The header is dropped as ``OVERSIZE`` if the edited length exceeds 160 bytes.
It is a program drop when ``DEP_DSC_FLAGS`` is enabled and bit 0 of its
container is set, with the reason from ``DEP_DSC_REASON`` or ``PROGRAM``. The
deparser's ``DEP_DSC_*`` selects are those of the header's own pass and epoch,
and ``DEP_CTRL``, ``DEP_ORDER``, the field map and the header lengths are
shared by both passes. A
parser reason takes precedence over ``OVERSIZE``, and that over a program
drop.

Flow control
------------

The pipeline never stalls inside. When its output buffer cannot take another
header, the whole pipeline from the input to the deparser is held for that
cycle. A held cycle changes no pipeline state, accesses no memory and accepts
no input beat. The output buffer holds two headers of up to three beats each,
so headers are never lost to backpressure. Bytes outside ``tkeep`` are zero.

Rules for the traffic manager
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The hold stops both passes and both inputs, so ``m_axis_tready`` must never
carry the backpressure of one egress port, for headers of either pass. A port
paused by flow control or a closed transmission gate would otherwise stop the
ingress pass of every port for as long as the pause lasts. The traffic
manager that consumes ``m_axis`` must follow two rules:

- It drops an ingress-pass header (descriptor pass 0) that it cannot buffer,
  rather than lowering ``m_axis_tready``.
- It dequeues a frame for the egress pass only against transmit credit of its
  port. The credit must cover the frame and every frame of that port already
  presented on ``s_axis_egr`` and not yet taken from ``m_axis``, that is the
  headers within the 130-cycle latency and the two headers of the output
  buffer. An egress-pass header (descriptor pass 1) can then always be taken
  when it leaves.

The block never waits on ``s_axis_egr`` to free its output.

The egress pass of a frame can run under a newer program than its ingress
pass, because a commit can flip the epoch while the frame waits in a queue.
The ``iepoch`` field returns the epoch of the ingress pass, and metadata byte
23 gives it to the egress program. A commit that changes the layout of the
bridged metadata (the ingress program's ``DEP_DSC_BRIDGE`` container and what
it holds) must keep the old layout readable by the new egress program for
frames whose ``iepoch`` names the old epoch, or the new egress program must
drop those frames. The bit tells only two programs apart, so a frame that
waits in a queue across two such commits carries the epoch bit of the newest
program. Software must let the frames of the older layout leave the queues
before it commits a second layout change.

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
at the next input slot. Headers accepted in or after that slot, on either
input, carry the new epoch. If the two epochs give any memory unit of any
stage a different role, the five slots starting with the flip slot accept no
header. When the last header of the old epoch has left, the new program is
copied into the shadow, and then ``STATUS.commit_busy`` clears and
``IRQ_STATUS.commit`` is set.

While ``STATUS.commit_busy`` is set, a write to ``COMMIT``, a write to a shadow
program register and an indirect command are refused with ``SLVERR``, and set
``STATUS.commit_refused``, ``STATUS.write_refused`` or
``STATUS.cmd_refused``. A refused write changes nothing.

Passes
~~~~~~

Some program registers exist once per pass in each epoch, and a header uses
the copy of its own pass in its own epoch. They are listed below. Every other
program register, the parser entries and the instruction words exist once per
epoch and serve both passes.

.. list-table:: Registers with one copy per pass
   :header-rows: 1

   * - region
     - offsets
     - registers
   * - parser
     - 0x000, 0x004
     - ``PRS_START``, ``PRS_PACE``
   * - deparser
     - 0x080 to 0x094
     - ``DEP_DSC_PORT``, ``DEP_DSC_MCAST``, ``DEP_DSC_QUEUE``,
       ``DEP_DSC_FLAGS``, ``DEP_DSC_REASON``, ``DEP_DSC_BRIDGE``
   * - each stage
     - 0x100 to 0x1FF
     - ``SEQ_CTRL``, ``SEQ_GW_MODE``, ``SEQ_GW0_SEL``, ``SEQ_GW0_MASK``,
       ``SEQ_GW0_CONST``, ``SEQ_GW1_SEL``, ``SEQ_GW1_MASK``,
       ``SEQ_GW1_CONST``, ``SEQ_DEF_CTL``, ``SEQ_IDX``, ``SEQ_SEL``,
       ``SEQ_DEF_INSTR``, ``SEQ_DEF_AD``

A control-plane read or write of one of these registers, in the shadow or the
active view, reaches the copy of the pass that ``PASS`` selects when the
access is served. An access served after a write to ``PASS`` uses the new
value. Every other register ignores ``PASS``. Both copies reset to the reset
values of the register table, so after reset every stage is bypassed for both
passes. A commit flips both passes together, and its copy into the shadow
copies both. A program written for the ingress pass alone leaves every stage
bypassed for the egress pass.

Indirect table access
---------------------

Parser entries, instruction words and memory unit words are reached through 24
staging words (``STAGING0`` to ``STAGING23``, bits ``[32n+31:32n]`` of the
staging vector) and the command register ``CMD``. A write to ``CMD`` is
accepted when no command or commit is busy and the initialization sweep has
ended, and is otherwise refused. Every refused ``CMD`` write, including those
that the fields below refuse, is answered with ``SLVERR`` and sets
``STATUS.cmd_refused``. An accepted command copies the staging vector, so the
staging words may be rewritten at once, sets ``STATUS.cmd_busy`` and clears
``cmd_sbe`` and ``cmd_dbe``. On completion, ``cmd_busy`` clears, ``cmd_done``
and ``IRQ_STATUS.cmd`` are set, and a read leaves its data in ``RDATA0`` to
``RDATA23``. The bus response never waits for the command.

.. list-table:: ``CMD`` fields
   :header-rows: 1

   * - bits
     - field
     - description
   * - ``[2:0]``
     - tgt
     - 0 memory unit word (``MEM``), 1 instruction word (``INSTR``), 2
       ternary entry (``TERN``), 3 parser entry (``PARSER``), 4 register
       cell (``REG``), 5 meter (``METER``), 6 counter (``COUNT``), 7 refused
   * - ``[4:3]``
     - op
     - 0 read, 1 write, 2 raw read, 3 raw write
   * - ``[5]``
     - view
     - instruction and parser entries: 0 shadow, 1 active, and writes to the
       active view are refused. A counter read with ``view`` set clears
       the counter after reading it. Ignored by the other targets
   * - ``[8:6]``
     - stage
     - stage number. A command of any target but ``PARSER`` for a stage
       that a reduced build lacks is refused
   * - ``[11:9]``
     - unit
     - memory unit, parser step, or stateful ALU (bit 9)
   * - ``[23:12]``
     - index
     - word address, instruction number, entry number, cell, meter or
       counter number, bits above the target's address width ignored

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
   * - ternary entry
     - ``[79:0]`` value and ``[159:80]`` mask of the low half, ``[239:160]``
       value and ``[319:240]`` mask of the high half (chained mode only),
       ``[320]`` valid, ``[325:321]`` instruction number, ``[373:326]``
       immediates
     - as the normal data
   * - register cell
     - ``[31:0]`` the cell
     - the stored word ``[191:0]`` that holds the cell
   * - meter
     - ``[127:0]`` the meter word
     - the stored word ``[191:0]``
   * - counter
     - ``[63:0]`` packets, ``[127:64]`` bytes
     - the stored word ``[191:0]``

A normal read returns the corrected data and sets ``cmd_sbe`` or ``cmd_dbe``,
but for a memory unit word or instruction word with a double-bit error it
returns the stored data bits uncorrected.
A raw read returns the stored bits uncorrected and counts nothing. A raw write
stores the given bits, so a test can plant an error. A memory unit word or
instruction word access takes its memory's spare cycle, and a lookup beside a
write sees the whole old or the whole new word, which one is free. A memory
unit word command to a unit whose role in the active epoch is 7 to 10 is not
performed. It completes with zero data, sets neither ``cmd_sbe`` nor
``cmd_dbe`` and changes nothing, because such a unit is reached only with the
``REG``, ``METER`` and ``COUNT`` targets.

Ternary entries, register cells, meters and counters are ordered operations
(see `Ordered operations`_). A ternary entry read in 128-entry mode returns zero
in the high-half fields, and raw operations on a ternary entry are normal ones.
A register, meter or counter command addresses the unit that serves that role in
the active epoch, and without one it completes with zero data and no effect,
enables nothing and is not counted as an operation, though it still takes a
slot and ``stg_ord_go`` marks it. Its
normal read finds errors as a header's read does and returns zero data for a
double-bit error, without writing the word back. A normal write reads the word,
replaces the cell, the meter word or both counts and writes the word back with
new check bits, and a read that clears writes the counts back as zero. A raw
read returns the stored word after every earlier operation has written it, and
a raw write stores the given bits. An operation that follows a raw write on the
same word within two slots uses its data bits as written, without checking
them, and a raw read there returns the word as the raw write gave it. A
command that only reads writes nothing back, so an error it finds stays in the
word for the next operation to find.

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
counted in the cycle of the write are kept. ``irq`` is a register
output and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later, so it rises in
the cycle after the first enabled bit is set and falls in the cycle after the
last one is cleared or disabled. A status bit that hardware sets in the
cycle of its clearing write stays set.

Registers
---------

Register addresses are byte addresses. Every register is 32 bits and resets to
zero unless stated, so after reset every stage is bypassed, no parser entry is
valid and every header is dropped as ``NOMATCH``.

The control port serves one access at a time and holds at most one write and
one read that wait to be served. Up to four responses of each kind can be owed.
A response is owed from the cycle in which its access is served up to the
cycle before its handshake, so an access that waits on the limit is served in
the cycle of the handshake that frees it. A write is ready to be served when its address and its data have both
arrived and fewer than four write responses are owed, and a read when its
address has arrived and fewer than four read responses are owed. A ready
access is served in the cycle in which it becomes ready, unless an access of
the other kind is served in that cycle. When a write and a read are both ready in the same cycle, the write goes
first if the access served last was a read, and the read goes first otherwise,
also before the first access after reset. A read of an address that a write in the
same cycle changes can therefore return the old or the new value.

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
     - 0x00010100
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
   * - 0x018
     - ``PASS``
     - RW
     - ``[0]`` pass of the per-pass program registers that control-plane
       accesses reach, 0 ingress, 1 egress (see `Passes`_)
   * - 0x01C
     - ``ARB``
     - RW
     - arbitration weights, ``[3:0]`` ingress (resets to 7), ``[11:8]``
       egress (resets to 1), 0 acting as 1 (see `Arbitration`_)
   * - 0x040 to 0x09C
     - ``STAGING0`` to ``STAGING23``
     - RW
     - command data
   * - 0x0C0 to 0x11C
     - ``RDATA0`` to ``RDATA23``
     - RO
     - read data of the last read command, zero past the target's data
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
       (for instruction memory the epoch of the bank times 32 plus the
       instruction number)
   * - 0x210
     - ``IRQ_STATUS``
     - RO, W1C
     - ``[0]`` dbe, ``[1]`` sbe, ``[2]`` commit done, ``[3]`` command done,
       ``[4]`` refusal. Refusal is set together with ``STATUS.cmd_refused``,
       ``commit_refused`` or ``write_refused``, and not by the ``SLVERR`` of
       an unmapped, read-only or active-view access
   * - 0x214
     - ``IRQ_ENABLE``
     - RW
     - interrupt enables, bit for bit
   * - 0x220
     - ``PKT_IN``
     - RO
     - headers accepted on both inputs, wrapping
   * - 0x224
     - ``PKT_OUT``
     - RO
     - headers emitted, wrapping
   * - 0x228
     - ``PKT_DROP``
     - RO
     - headers emitted with the drop flag, wrapping
   * - 0x22C
     - ``PKT_EGR``
     - RO
     - headers accepted on the egress input, wrapping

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
     - ``[7:0]`` state, ``[15:8]`` la (unsigned), ``[19:16]`` first, one copy
       per pass
   * - 0x004
     - ``PRS_PACE``
     - ``[7:0]`` max_growth, ``[15:8]`` max_parse (bytes), one copy per pass
   * - 0x008
     - ``PRS_IPV4``
     - header numbers that are IPv4, one bit each
   * - 0x040 to 0x05C
     - ``PRS_HLEN``
     - header ``h`` length in bits ``[8(h%4)+6:8(h%4)]`` of word ``h/4``
   * - 0x100 to 0x27C
     - ``PRS_FMAP[c]``
     - ``[0]`` en, ``[1]`` meta, ``[6:2]`` hdr, ``[14:8]`` off

``DEP_DSC_PORT`` to ``DEP_DSC_BRIDGE`` have one copy per pass.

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
     - ``[7]`` en, ``[4:0]`` 8-bit container, bit 0 drop, bit 1 mirror, bit
       2 egr
   * - 0x090
     - ``DEP_DSC_REASON``
     - ``[7]`` en, ``[4:0]`` 8-bit container
   * - 0x094
     - ``DEP_DSC_BRIDGE``
     - ``[7]`` en, ``[4:0]`` 32-bit container

The stage registers at offsets 0x100 to 0x1FF (``SEQ_*``) have one copy per
pass.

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
     - ternary key lane ``j`` in byte ``j%4`` of word ``j/4``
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
     - default action controls (see `Action controls`_)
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
     - controls of instruction ``i`` (see `Action controls`_)
   * - 0x124
     - ``SEQ_IDX``
     - index containers: ``[6:0]`` sfu0, ``[14:8]`` sfu1, ``[22:16]`` mtr,
       ``[30:24]`` cnt
   * - 0x128
     - ``SEQ_SEL``
     - ``[6:0]`` cont, bucket number container
   * - 0x400
     - ``TC_CTRL``
     - ``[0]`` chain
   * - 0x500 + 0x40 a + 0x10 p
     - ``SFU_PCTL``
     - program ``p`` (0 to 3) of ALU ``a`` (0 or 1), see `Stateful ALUs`_
   * - 0x504 + 0x40 a + 0x10 p
     - ``SFU_PEXP``
     - update expressions
   * - 0x508 + 0x40 a + 0x10 p
     - ``SFU_PK``
     - constant ``K``
   * - 0x600 + 0x10 p
     - ``MTR_CIR``
     - profile ``p`` (0 to 7): ``[11:0]`` committed rate mantissa ``m_c``,
       ``[20:16]`` exponent ``x`` of both rates, ``[24]`` byte mode, ``[25]``
       color aware
   * - 0x604 + 0x10 p
     - ``MTR_PIR``
     - ``[11:0]`` peak rate mantissa ``m_p``
   * - 0x608 + 0x10 p
     - ``MTR_CBS``
     - ``[23:0]`` committed burst in tokens
   * - 0x60C + 0x10 p
     - ``MTR_PBS``
     - ``[23:0]`` peak burst in tokens
   * - 0x680
     - ``MTR_CTL``
     - ``[6:0]`` dst, color container, ``[14:8]`` pre, pre-color container
   * - 0x700 to 0x73C
     - ``PWR_*``
     - activity counters, see `Activity counters`_

Reset and initialization
------------------------

While ``rst_n`` is low no port accepts a transfer, ``m_axis_tvalid`` and
``irq`` are low, and every header in flight is lost. The deassertion of
``rst_n`` passes a two-flop synchronizer, so the reset ends inside the block on
the second rising edge of ``clk`` at which ``rst_n`` is high. The control port
accepts register accesses from the cycle after that edge. The memories are then
swept with zero words, which are invalid entries with correct check bits. The
sweep takes the same number of cycles after every reset, and
``STATUS.sweep_done`` sets when it ends. A ``CMD`` write is refused if its
address handshake falls before the cycle in which the sweep ends, and the
sweep refuses none from that cycle on. ``s_axis_tready`` and
``s_axis_egr_tready`` stay low until three cycles after that cycle. That cycle
is the even cycle of the first open slot, and the input that holds the grant
has its ``tready`` high in it and can deliver a first beat there. The grant
follows the rules of `Arbitration`_ through the sweep, so it is the egress
input if only that input was waiting in the cycle before, and the ingress
input otherwise. The sweep ends in the second cycle of a slot, so the inputs
open one whole slot after the slot in which the command path opens.

Memory enables
--------------

A memory unit is enabled only for a header that applies the table it serves,
a command, the sweep, or a commit's copy, and a ternary block only for a header
that applies the ternary table. For verification, ``kmap_stage`` has the signal
``stg_mem_en[10:0]``: bit ``u`` is high in a cycle in which memory unit ``u`` is
enabled, bit 8 when the instruction memory is, and bits 9 and 10 when ternary
block 0 or 1 compares a key.

.. list-table::
   :header-rows: 1

   * - access
     - enables
   * - header applying the exact table
     - every serving way unit once, in stage cycle 2
   * - header applying the ternary table
     - both ternary blocks once, in stage cycle 2
   * - hit whose controls set ``ad_en``
     - the selected action data unit once, in stage cycle 6
   * - hit
     - the instruction memory once, in stage cycle 6
   * - stateful, meter or counter operation of an action
     - its unit in stage cycles 6 (read) and 11 (write)
   * - default action
     - nothing but its stateful, meter and counter operations
   * - memory unit or instruction command
     - its memory once, in an odd cycle
   * - register, meter or counter command
     - its unit in an even cycle (read) and, unless it only reads, five cycles
       later (write)
   * - ternary entry command
     - nothing
   * - commit
     - each of the 32 instruction words once for a read and once for a write

Two more signals of ``kmap_stage`` show where the stage placed an ordered
operation within its window. ``stg_ord_go`` is high in the even cycle in which
a register, meter or counter command reads its unit, which is stage cycle 6 of
its slot, so the command is ordered after the headers of earlier slots and
before those of later ones. ``stg_tc_wr`` is high in the odd cycle at whose end
a ternary entry write takes effect.

Activity counters
-----------------

Each stage counts its activity in ``PWR_*`` registers of its region. They are
status, not program: one copy, read at either view's address, and cleared by a
write of any value to the shadow view's address, which a commit in progress
refuses like any shadow write. They count up to 2\ :sup:`32` - 1 and stay there.
Reset clears them. The event counts start at the end of the initialization
sweep, so the sweep's own enables are not counted, and the open counts start
at the end of reset.

A counter shows an event or a clear from the second cycle after the one in
which it occurs, and a read returns the value that the counter shows in the
cycle in which the stage takes the read. A read issued before the write
response of a clear to the same counter can therefore return the count from
before the clear. A counter that is cleared in a cycle in which it also counts
reads zero afterwards, so the count of that cycle is lost.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x700
     - ``PWR_SLOTS``
     - slots in which the stage received a header, bypassed or dropped ones
       included
   * - 0x704
     - ``PWR_XLOOK``
     - headers that applied the exact table
   * - 0x708
     - ``PWR_TLOOK``
     - headers that applied the ternary table
   * - 0x70C
     - ``PWR_RMW``
     - unit reads by stateful, meter and counter operations, of headers and
       commands, cancelled ones included
   * - 0x710
     - ``PWR_MEMEN``
     - memory unit and instruction memory enables, one per memory and cycle
   * - 0x720 + 4 b
     - ``PWR_OPEN[b]``
     - cycles in which clock bank ``b`` (0 to 7) was open

The clock banks of a stage are 0 the PHV carriage, 1 the match path (key
crossbar, hashes, way registers), 2 the ternary key and compare, 3 the action
engine, 4 the stateful, meter and counter pipeline, 5 the configuration and
ternary entry flops, 6 the instruction memory path, and 7 the activity
counters. The carriage of the PHV through every stage cycle, up to and
including the stage output register, belongs to bank 0, which has one clock
gate per slot register. ``PWR_OPEN[0]`` counts the cycles in which any of
them is open. A bank is gated in every cycle in which none of its registers
can change, and a bypassed stage keeps banks 1 to 4 and 6 gated while headers
pass through it, so their open counts do not advance. A stage that is bypassed
for one pass only does so for the headers of that pass. ``PWR_OPEN[7]`` is not
itself in bank 7. It counts the cycles in which another activity counter of
the stage changes or is cleared, so a stage that receives no header and no
access keeps every count, ``PWR_OPEN[7]`` included, unchanged. An access is a
configuration read or write in the stage's region, a table command to the
stage, or a commit. A commit is an access of every stage, because the copy of
the new program into the shadow bank opens bank 5, and the copy of the
instruction bank opens bank 6 and adds its instruction memory enables to
``PWR_MEMEN``. ``PWR_MEMEN`` and ``PWR_OPEN[5]``, ``[6]`` and ``[7]``
therefore advance after a commit in a stage that receives no header. The
initialization sweep writes the instruction memory through bank 6 and opens
no other bank, so after a reset ``PWR_OPEN[6]`` and ``[7]`` advance while the
sweep runs and every other count of an idle stage stays zero. The open
counts depend on the implementation and are not predicted by the reference
model.
The parser and deparser gate their own pipeline and program registers but
have no activity counters.

Known limits of this version
----------------------------

The parser supports fixed-length headers only. A header's length comes from
``PRS_HLEN`` of its header number, never from a field of the header, so the
parser cannot go past an IPv4 header with options or any header whose length
is carried in a field. Such a header can be matched as an alternative header
number only where each number stands for one fixed length (an IPv4 header with
``IHL`` 6 as its own number, for example), chosen by the parser entries.
