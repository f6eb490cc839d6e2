Anoa-IFU interface
==================

Anoa-IFU (``af_ifu``) is the instruction front end of an RV64GC core. It runs on
one clock ``clk`` and one synchronous active-low reset ``rst_n``, which is also
the reset of its AXI interface. Every input is sampled on the rising edge of
``clk`` and every output is driven from a register or from logic whose inputs
are registers and the inputs of the same cycle, as stated per group below.

The back end sees the block through five groups of ports: mispredict
redirects, commit records and commit flushes go in, micro-op lanes come out,
and a register port reads and writes the control registers. The ITLB and the
L2 are outside the block and are reached through the ITLB port and the AXI4
read master.

Widths below use these names, defined in ``rtl/include/af_defines.vh``.

=================== ===== =================================================
Name                Value Meaning
=================== ===== =================================================
``AF_PC_W``         39    Virtual address width (Sv39). Bit 0 is always zero.
``AF_PA_W``         40    Physical address width.
``AF_PPN_W``        28    Physical page number width.
``AF_VPN_W``        27    Virtual page number width.
``AF_FTQ_IDX_W``    5     FTQ index width seen at the ports.
``AF_UOP_W``        109   Micro-op payload width.
=================== ===== =================================================

Parameters
----------

====================== ======= ===================================================
Parameter              Default Meaning
====================== ======= ===================================================
``UOP_CACHE_EN``       1       Build the micro-op cache and its replacement.
``DUAL_TAKEN_EN``      1       Build the second port of the L0 BTB.
``COARSE_REPLACE_EN``  1       Build the escape-point controller (else plain LRU).
``EPOCH_FILLS``        256     Micro-op cache fills per epoch, a power of two.
``HOLD_EPOCHS``        8       Epochs for which a chosen escape point is held,
                               a power of two, at most 256.
``ITLB_LATENCY``       1       Cycles from an ITLB request to its response, 1 to 3.
====================== ======= ===================================================

The FTQ indexes seen at the ports are five bits wide and name one of the 32
FTQ slots. The block keeps a wrap bit for each index internally, so the back
end never needs one.

Clock and reset
---------------

============ ===== ========== ==================================================
Port         Width Direction  Meaning
============ ===== ========== ==================================================
clk          1     in         Clock.
rst_n        1     in         Synchronous reset, active low.
reset_pc     39    in         Static start address after reset.
============ ===== ========== ==================================================

While ``rst_n`` is low the block accepts no transfer on any port:
``m_axi_arvalid``, ``m_uop_valid``, ``s_reg_ready`` and ``itlb_req_valid``
are low, and the redirect, commit and flush inputs are ignored. All control
state is reset. The L2 and the ITLB must be reset together with the block, so
no AXI response or ITLB response of a request made before reset arrives after
it.

In the first cycle after ``rst_n`` rises, a commit flush and a register access
are accepted. The predictor tables are then cleared, which takes 256 cycles.
A flush in that time only replaces the address at which fetch starts and the
privilege level. Fetch starts at ``reset_pc`` (or at the last such flush's
target and privilege level, else in machine mode) once the tables have been
cleared.
No mispredict redirect can arrive before the first micro-op has been
delivered, because a redirect names an FTQ entry. A flush before the first
micro-op has been delivered names entry 0.

Mispredict redirect
-------------------

================ ===== ========= ===================================================
Port             Width Direction Meaning
================ ===== ========= ===================================================
redir_valid      1     in        A redirect is presented this cycle. No ready.
redir_ftq_idx    5     in        FTQ index of the entry holding the resolving
                                 instruction.
redir_pc_off     4     in        Halfword offset of the resolving instruction in its
                                 32-byte block.
redir_hw_len     3     in        Length of the resolving instruction in halfwords
                                 (1 or 2, 3 or 4 for a fused pair).
redir_kind       3     in        Kind of the resolving instruction: 0 none,
                                 1 conditional, 2 direct jump, 3 call, 4 return,
                                 5 indirect jump.
redir_taken      1     in        Resolved direction.
redir_target     39    in        Correct address of the next instruction.
================ ===== ========= ===================================================

A JAL or JALR whose rd is x1 or x5 is a call. A JALR with another rd and rs1
x1 or x5 is a return. Any other JALR is an indirect jump and any other JAL a
direct jump. A fused auipc/jalr takes its JALR's kind.

A redirect for entry k truncates k after the resolving instruction, discards
every younger entry, restores the global history and the return stack from
k's checkpoint with the resolved exit applied, and restarts fetch at
``redir_target``. From the cycle after the redirect is presented, the
micro-op lanes carry only micro-ops of the new path. A micro-op transferred
in the same cycle as the redirect belongs to the old path.

The back end sends a redirect only for a correct-path instruction whose
micro-ops it has received. Kind 0 is used when the front end predicted a
taken exit on an instruction that is not a branch.

Commit records
--------------

================ ======= ========= ===================================================
Port             Width   Direction Meaning
================ ======= ========= ===================================================
cmt_valid        2       in        Record 0 and record 1 are valid. No ready.
cmt_ftq_idx      2 x 5   in        FTQ index of an entry whose last micro-op committed.
cmt_pc_off       2 x 4   in        Offset of the entry's last instruction.
cmt_hw_len       2 x 3   in        Length of that instruction in halfwords.
cmt_kind         2 x 3   in        Kind of that instruction (as ``redir_kind``).
cmt_taken        2 x 1   in        The entry exits taken.
cmt_target       2 x 39  in        Address of the next instruction after the entry.
================ ======= ========= ===================================================

Records name entries in FTQ order, and only entries whose last micro-op has
been delivered at the lanes. Record 1 is valid only together with
record 0 and names the entry after record 0's. Each record frees its entry in
the same cycle and queues its training update, so two entries per cycle can
leave the FTQ. A record for an entry that is not the oldest live entry is a
protocol error, and a bound assertion fires.

Commit flush
------------

================ ===== ========= ===================================================
Port             Width Direction Meaning
================ ===== ========= ===================================================
flush_valid      1     in        A flush is presented this cycle. No ready.
flush_kind       2     in        0 trap, 1 FENCE.I, 2 translation change.
flush_ftq_idx    5     in        FTQ index of the entry holding the flushing
                                 instruction.
flush_target     39    in        Address at which fetch restarts.
flush_priv       2     in        Privilege level from the next instruction on
                                 (0 user, 1 supervisor, 3 machine).
================ ===== ========= ===================================================

A trap flush is used for exceptions, interrupts, xRET and every other
serializing refetch. A FENCE.I flush also clears the instruction cache and
the micro-op cache and bars every outstanding refill from writing. A
translation-change flush is used for SFENCE.VMA and every write of ``satp``
or a PMP register, and also clears the micro-op cache.

A flush for entry k discards k and every younger entry, restores the global
history and the return stack from k's checkpoint, and restarts at
``flush_target`` with entry k. The entry named by a flush never gets a commit
record. Commit records presented in the same cycle as a flush are applied
first and name only entries older than k.

Redirect and flush in one cycle
-------------------------------

=========================================== ========================================
Case                                        Outcome
=========================================== ========================================
Redirect and flush in the same cycle        The flush is taken, the redirect ignored.
Commit records and a flush in one cycle     Records first, then the flush.
Commit records and a redirect in one cycle  Records first, then the redirect.
Redirect or flush index outside the live    Protocol error. A bound assertion fires.
entries (oldest live through tail)
Flush or register access in the first       Accepted.
cycle after reset
Redirect while the FTQ holds fewer than     The restart waits until commit frees
two free entries                            entries. The lanes stay empty meanwhile.
=========================================== ========================================

ITLB port
---------

================ ===== ========= ===================================================
Port             Width Direction Meaning
================ ===== ========= ===================================================
itlb_req_valid   1     out       Lookup request. No ready.
itlb_req_vpn     27    out       Virtual page number.
itlb_req_priv    2     out       Privilege level of the access.
itlb_resp_valid  1     in        Response, exactly ``ITLB_LATENCY`` cycles after
                                 the request.
itlb_resp_status 2     in        0 hit, 1 miss, 2 page fault, 3 access fault.
itlb_resp_ppn    28    in        Physical page number on a hit.
================ ===== ========= ===================================================

A miss means that the translation is not yet available. The block asks
again, and the ITLB must eventually answer with a hit or a fault. A page
fault or access fault is reported on the micro-op of the access, and a
prefetch that misses or faults is dropped.

AXI4 read master
----------------

================ ===== ========= ===================================================
Port             Width Direction Meaning
================ ===== ========= ===================================================
m_axi_arvalid    1     out       Address valid.
m_axi_arready    1     in        Address ready.
m_axi_arid       3     out       MSHR number.
m_axi_araddr     40    out       Line address, 64-byte aligned.
m_axi_arlen      8     out       Always 3 (four beats).
m_axi_arsize     3     out       Always 4 (16 bytes).
m_axi_arburst    2     out       Always 1 (INCR).
m_axi_arlock     1     out       Always 0.
m_axi_arcache    4     out       Always 2 (normal, non-cacheable, non-bufferable
                                 at the L2 port).
m_axi_arprot     3     out       Bit 2 set (instruction), bit 0 set for an access
                                 above user level, bit 1 clear.
m_axi_rvalid     1     in        Read data valid.
m_axi_rready     1     out       High outside reset.
m_axi_rid        3     in        MSHR number.
m_axi_rdata      128   in        Beat data, lowest address first.
m_axi_rresp      2     in        0 OKAY; 2 SLVERR and 3 DECERR are errors.
m_axi_rlast      1     in        Last beat.
================ ===== ========= ===================================================

At most eight bursts are outstanding, one per MSHR, so the IDs of the
outstanding bursts are distinct. Beats of one ID arrive in order, and beats
of different IDs may interleave in any order. A burst that ends with an error
in any beat is not written into the cache. The waiting demand access, if any,
delivers one micro-op with the access-fault tag; a prefetch error is
dropped.

Micro-op lanes
--------------

==================== ============ ========= ===============================================
Port                 Width        Direction Meaning
==================== ============ ========= ===============================================
m_uop_valid          8            out       Lane valid, contiguous from lane 0.
m_uop_ready          1            in        Rename takes the whole group.
m_uop_data           8 x 109      out       Micro-op payload (see the design
                                            specification, section Micro-op format).
m_uop_ftq_idx        8 x 5        out       FTQ index of the micro-op's entry.
m_uop_last           8            out       Last micro-op of its FTQ entry.
m_uop_taken          8            out       The entry is predicted to exit taken after
                                            this micro-op (set only with ``m_uop_last``).
m_grp_valid          4            out       Entry slot valid, contiguous from slot 0.
m_grp_ftq_idx        4 x 5        out       FTQ index of the slot's entry.
m_grp_start_pc       4 x 39       out       Address of the entry's first halfword.
m_grp_target         4 x 39       out       Predicted address after the entry.
==================== ============ ========= ===============================================

A group is transferred when ``m_uop_valid[0]`` and ``m_uop_ready`` are both
high. While ``m_uop_valid[0]`` is high and ``m_uop_ready`` is low, every
output of this group stays stable until the transfer. The group's entries
appear in the slots in FTQ order, every lane's index appears in a slot, and
every valid slot names the entry of at least one valid lane.
The PC of a micro-op is the 32-byte block of its slot's ``m_grp_start_pc``
plus twice its ``pc_off``.

Register port
-------------

================ ===== ========= ===================================================
Port             Width Direction Meaning
================ ===== ========= ===================================================
s_reg_valid      1     in        Request valid.
s_reg_ready      1     out       Request accepted. Low during reset.
s_reg_write      1     in        Write (else read).
s_reg_addr       4     in        Byte address of a 32-bit register.
s_reg_wdata      32    in        Write data.
s_reg_rvalid     1     out       Response, one cycle after acceptance, for reads
                                 and writes.
s_reg_rdata      32    out       Read data (zero for a write).
s_reg_err        1     out       The address is not mapped.
================ ===== ========= ===================================================

Registers
---------

======= ========= ====== ===============================================================
Offset  Name      Access Fields
======= ========= ====== ===============================================================
0x0     CTRL      RW     bit 0 disables the micro-op cache, bit 1 the L0 second port,
                         bit 2 coarse-grain replacement (LRU only), bit 3 prefetch.
                         Reset 0. A change takes effect at the next lookup.
0x4     STATUS    RO     bits 2:0 current escape point, bit 3 training phase,
                         bits 15:8 epoch count within the phase.
0x8     CONFIG    RO     bit 0 ``UOP_CACHE_EN``, bit 1 ``DUAL_TAKEN_EN``,
                         bit 2 ``COARSE_REPLACE_EN``, bits 7:4 log2 ``EPOCH_FILLS``,
                         bits 11:8 log2 ``HOLD_EPOCHS``, bits 13:12 ``ITLB_LATENCY``.
0xC     ID        RO     0x41460001.
======= ========= ====== ===============================================================

Bits that no field names read zero, and writes to them are ignored. An
offset that is not a multiple of 4 is unmapped. A write to a read-only
register is ignored and answered without error. An access to an unmapped
offset reads zero and sets ``s_reg_err``. The C
header ``sw/af_ifu_regs.h`` gives the same map.

Correct-path rule
-----------------

The micro-op stream at the lanes, with every micro-op dropped that the back
end discards, equals in order the decode of the committed instruction stream.
The back end discards a micro-op when it lies after an instruction whose next
address differs from the prediction, up to and including the cycle in which
it presents the redirect or flush for it, and every micro-op after one with an
exception tag up to that flush. Every other micro-op must be correct.

The predicted next address of an instruction is the next sequential address,
unless its micro-op has ``m_uop_last`` set: then it is the slot's
``m_grp_target`` when ``m_uop_taken`` is set, and the next sequential address
otherwise.
