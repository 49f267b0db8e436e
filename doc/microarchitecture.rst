Kitchener-MAP microarchitecture
===============================

This document fixes the units, the signals between them and their timing. The
interface specification defines what is seen at the ports. The shared figures
are in the localparam include files ``rtl/include/kmap_defs.vh``,
``kmap_isa.vh`` and ``kmap_regs.vh``, which every module includes inside its
body.

Hierarchy
---------

.. code-block:: text

   kmap_top
     u_rst_sync   kmap_rst_sync
     u_slot       kmap_slot
     u_csr        kmap_csr
     u_prs        kmap_prs
     g_stage[s].u_stage   kmap_stage #(.STAGE(s))
       u_kx       kmap_kx
       u_em       kmap_em        (memory units: kmap_sram_sp)
       u_seq      kmap_seq
       u_act      kmap_act       (instruction memory: kmap_sram_sp)
     u_dep        kmap_dep

Support modules: ``kmap_sram_sp`` (single-port SRAM wrapper), ``kmap_icg``
(clock gate around ``sg13g2_lgcp_1``), ``kmap_rst_sync``, ``kmap_secded_enc``
and ``kmap_secded_dec``.

Slots, hold and timing
----------------------

``slot_phase`` is 0 in the even cycle of a slot and 1 in the odd cycle. It
toggles in every cycle in which ``slot_hold`` is low. ``slot_hold`` is a flop
output of the deparser, high in a cycle in which no pipeline register, memory
enable or slot counter may change, from the input capture to the deparser's
output buffer. Every pipeline register and every memory enable is qualified
with ``!slot_hold``, and a memory's read data stays at its output while held.

A packet's cycles are counted from the cycle in which its first input beat is
accepted (cycle 0, even). The unit boundaries are registered and hold a packet
for one whole slot:

.. list-table::
   :header-rows: 1

   * - boundary
     - cycles
   * - parser output, stage 0 input
     - 22, 23
   * - stage ``s`` input
     - 22 + 12 s, plus 1
   * - deparser input
     - 118, 119
   * - ``m_axis_tvalid`` with the first beat
     - 130

A stage boundary is ``{vld, phv[1791:0], hv[31:0], md[MD_W-1:0]}``, loaded at
the end of an odd cycle that is not held. Inside a stage, a signal named
``*_c<k>`` is valid in stage cycle ``k``. A name ending in ``_o`` is a
registered unit output.

Stage cycles
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cycle
     - unit work
   * - 0
     - ``kx`` builds the exact key, ``seq`` compares the gateway conditions
   * - 1
     - ``kx`` computes both CRCs, ``seq`` decides what applies
   * - 2
     - ``em`` enables the way units (even)
   * - 3
     - ``em`` registers the way words
   * - 4
     - ``em`` corrects the words and compares the keys, results registered
   * - 5
     - ``seq`` resolves the action, ``act`` supplies its controls from flops,
       memory addresses registered
   * - 6
     - ``act`` reads the instruction, ``em`` the action data (even)
   * - 7
     - words registered
   * - 8
     - words corrected, registered
   * - 9
     - ``act`` selects operands, substitutes the default action on an error
   * - 10
     - ``act`` ALU results
   * - 11
     - ``act`` merges results into the PHV, stage output register

Signals between the stage units
-------------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - width
     - meaning
   * - ``kx_xkey_c2``
     - kx, em
     - 128
     - exact key
   * - ``kx_hash0_c2``, ``kx_hash1_c2``
     - kx, em
     - 32
     - CRC results
   * - ``seq_xapply_c2``
     - seq, em
     - 1
     - the exact table applies
   * - ``seq_epoch_c2``
     - seq, em
     - 1
     - packet epoch
   * - ``em_xhit_c5``, ``em_xdbe_c5``
     - em, seq
     - 1
     - exact hit, double-bit error in a way word (flops)
   * - ``em_xinstr_c5``, ``em_xext_c5``
     - em, seq
     - 5, 48
     - winning entry's instruction number and immediates (flops)
   * - ``seq_instr_c5``, ``seq_epoch_c5``
     - seq, act
     - 5, 1
     - resolved action's instruction number and epoch
   * - ``act_ctl_c5``
     - act, seq
     - 32
     - that instruction's action controls, combinational from flops
   * - ``seq_ad_rd_c6``, ``seq_ad_ptr_c6``, ``seq_epoch_c6``
     - seq, em
     - 1, 11, 1
     - action data read (flops)
   * - ``seq_ins_rd_c6``, ``seq_instr_c6``
     - seq, act
     - 1, 5
     - instruction read (flops)
   * - ``em_ad_c9``, ``em_ad_dbe_c9``
     - em, act
     - 128, 1
     - corrected action data word, double-bit error (flops)
   * - ``seq_vld_c8``, ``seq_phv_c8``, ``seq_hv_c8``, ``seq_md_c8``
     - seq, act
     - 
     - PHV carriage, valid in cycles 8 and 9
   * - ``seq_run_c8``, ``seq_hit_c8``, ``seq_ntbl_c8``
     - seq, act
     - 1, 1, 4
     - an action runs, it is a hit, its next table
   * - ``seq_def_instr_c8``, ``seq_def_ad_c8``, ``seq_def_ntbl_c8``
     - seq, act
     - 512, 128, 4
     - the default action of the packet's epoch

``seq_md_c8`` already carries the next table of a gateway skip and the error
flag of a way word. ``act`` sets the next table of the action that runs and
the error flag of an instruction or action data error.

Configuration bus
-----------------

``kmap_csr`` drives one write or read strobe per cycle, from flops:
``csr_cfg_wr``, ``csr_cfg_rd``, ``csr_cfg_addr[13:0]`` (word address, the byte
address shifted right by two) and ``csr_cfg_wdata[31:0]``. Every program unit
answers in the following cycle, from flops, with ``<unit>_cfg_hit`` when the
address is one of its registers in either view, and with
``<unit>_cfg_rdata[31:0]``, zero when it does not answer a read. The CSR
combines the answers with OR. A write strobe only reaches the shadow view.

Every program register exists in two banks. ``prs_epoch`` is the active
epoch. A write goes to bank ``!prs_epoch``, a read at offset 0x800 reads bank
``prs_epoch`` and one below reads bank ``!prs_epoch``. A packet uses the bank of
its own epoch bit. ``csr_cfg_copy`` is a one-cycle strobe on which every unit
copies bank ``prs_epoch`` into bank ``!prs_epoch``, parser entries included.

Table access bus
----------------

``csr_tbl_req`` is a one-cycle strobe that starts a command. Its fields are
held stable until the target's ``*_tbl_ack``: ``csr_tbl_tgt[2:0]``,
``csr_tbl_op[1:0]``, ``csr_tbl_view``, ``csr_tbl_stage[2:0]``,
``csr_tbl_unit[2:0]``, ``csr_tbl_index[11:0]`` and ``csr_tbl_wdata[767:0]``,
the copy of the staging vector taken when the command was accepted. The target
pulses ``*_tbl_ack`` once and drives ``*_tbl_rdata[767:0]``, ``*_tbl_sbe`` and
``*_tbl_dbe`` in the same cycle, all zero otherwise. ``kmap_em`` serves
``TGT_MEM`` of its stage, ``kmap_act`` ``TGT_INSTR`` of its stage and
``kmap_prs`` ``TGT_PARSER``. A memory access takes the next odd cycle that is
not held.

Commit and sweep signals
------------------------

.. list-table::
   :header-rows: 1

   * - signal
     - from, to
     - meaning
   * - ``csr_flip_req``
     - csr, prs
     - level, flip the epoch at the next input slot
   * - ``prs_flip_ack``
     - prs, csr
     - one-cycle pulse in the cycle ``prs_epoch`` toggles
   * - ``prs_epoch``
     - prs, all
     - active epoch
   * - ``stg_roles_diff``
     - stage, prs
     - the two banks of ``EM_ROLES`` differ (OR over the stages at the top)
   * - ``csr_cfg_copy``
     - csr, all
     - copy the active program into the shadow
   * - ``stg_copy_busy``
     - stage, csr
     - the instruction bank copy is running
   * - ``stg_sweep_done``, ``csr_sweep_done``
     - stage to csr, csr to prs
     - initialization sweep finished

After ``prs_flip_ack`` the CSR waits ``LAT_TOTAL + 8`` cycles that are not held,
so the last old-epoch header has left the deparser's configuration, then
strobes ``csr_cfg_copy`` and waits until no stage reports ``stg_copy_busy``.

Error and count signals
-----------------------

Each stage reports ``stg_err_sbe[3:0]``, the number of corrected errors found
in the cycle, ``stg_err_dbe`` and ``stg_err_loc[12:0]`` (memory number in
``[12:9]``, word address in ``[8:0]``). The parser pulses ``prs_pkt_in`` per
accepted header and the deparser pulses ``dep_pkt_out`` and ``dep_pkt_drop``
per emitted header.

The deparser takes the field map and header lengths of both banks from the
parser: ``prs_fmap_b0``, ``prs_fmap_b1`` (96 entries of ``FM_W`` bits) and
``prs_hlen_b0``, ``prs_hlen_b1`` (32 of ``HLEN_W`` bits).

Memories
--------

A memory unit is ``kmap_sram_sp`` with 512 words of 192 bits, three
``RM_IHPSG13_1P_512x64`` macros. The instruction memory is ``kmap_sram_sp``
with 64 words of 523 bits, nine ``RM_IHPSG13_1P_64x64`` macros, bank ``b`` at
addresses ``32b`` to ``32b+31``. The wrapper has the macro's timing in
simulation: the read data appears after the clock edge that samples an enabled
read and stays until the next enabled read. The SECDED code is an extended
Hamming code, so an all-zero word is a valid codeword.
