Anoa-IFU design specification
=============================

This document specifies the inside of Anoa-IFU to the level that a unit can be
built and checked from it. The ports of the block are in the interface
specification. A fetch block is a contiguous range of halfwords inside one
32-byte aligned block, and its parity is address bit 5. Offsets inside a
block count halfwords, 0 to 15.

Units
-----

=============== =============================================================
Unit            Job
=============== =============================================================
af_ifu          Top level. Ports, restart bus, unit wiring.
af_regs         Register port with the CTRL, STATUS, CONFIG and ID registers.
af_bpu          Prediction pipeline: P1 pair formation, P2 verify and
                override, table training, clear walk, speculative history
                and checkpoints.
af_bpu_p2       P2 decision, compare with P1's entries and the override
                registers (inside af_bpu).
af_bpu_train    Update-record training of the main tables and the clear
                walk (inside af_bpu).
af_l0_btb       Linked L0 BTB, 64 entries, two read ports (inside af_bpu).
af_btb          Main BTB, 4,096 branches in two parity banks (inside
                af_bpu).
af_tage         Direction predictor with a bimodal base and four tagged
                tables, one af_tage_bank per parity (inside af_bpu).
af_itt          Indirect target table, 256 entries (inside af_bpu).
af_ras          Return stack with per-entry checkpoints (inside af_bpu).
af_ftq          Fetch target queue, update queue, delivery read ports.
af_fetch        Reads two FTQ entries per cycle, looks them up in the
                micro-op cache, sends each entry down one path, tail
                accesses, the first access after a restart, privilege level.
af_uop_cache    Micro-op cache: tags, data, lookup, fill buffer,
                invalidation, output toward the queue.
af_uc_replace   Fill stack, LRU and hit bits per set, victim choice and the
                escape-point controller (inside af_uop_cache).
af_icache       32 KB instruction cache, ITLB port, fetch-directed prefetch.
af_icache_miss  Eight MSHRs and the AXI4 read master (inside af_icache).
af_icache_fill  Valid bits, PLRU, victim choice and refill writes (inside
                af_icache).
af_icache_array Tag and data RAMs with their address and write muxing.
af_icache_out   Output and skid registers toward predecode.
af_icache_pf    Fetch-directed prefetcher.
af_predecode    Instruction boundaries, straddle carry, group selection.
af_decode       RVC expansion, decode, cracking and fusion, eight lanes.
af_uop_queue    48-entry micro-op queue, merge of both paths in FTQ order,
                alignment, entry boundary check and the rename lanes.
af_ram_*        RAM wrappers with behavioural models.
=============== =============================================================

Micro-op format
---------------

A micro-op is 109 bits. The decode path produces it, the queue stores it, and
it leaves the block on ``m_uop_data``.

========= ======= ==============================================================
Field     Bits    Meaning
========= ======= ==============================================================
inst      31:0    Instruction word after RVC expansion. For a fused pair, the
                  word of the second instruction. For an illegal 16-bit
                  encoding, the raw halfword in bits 15:0. For a fetch fault,
                  zero.
imm       63:32   Immediate, see below.
fu        67:64   Functional unit class, see below.
rd_t      69:68   Destination type: 0 none, 1 integer, 2 floating point.
rd        74:70   Destination register.
rs1_t     76:75   Source 1 type.
rs1       81:77   Source 1 register.
rs2_t     83:82   Source 2 type.
rs2       88:84   Source 2 register.
rs3_t     90:89   Source 3 type (floating-point fused multiply-add only).
rs3       95:91   Source 3 register.
fused     96      The micro-op is a fused pair.
crack     97      Second micro-op of a cracked instruction.
last      98      Last micro-op of its instruction.
hw_len    101:99  Halfwords covered by the instruction, or by both instructions
                  of a fused pair (1 to 4).
pc_off    105:102 Offset of the (first) instruction's first halfword.
exc       107:106 Exception tag: 0 none, 1 illegal instruction, 2 instruction
                  page fault, 3 instruction access fault.
exc_hi    108     The fault is on the second half of a straddling instruction.
========= ======= ==============================================================

An integer register x0 in any operand position gives type 0 and register
field 0. A floating-point register is always type 2. Unused operands are
type 0 with register field 0. A micro-op with an exception tag has
``inst`` as stated above, ``hw_len`` and ``pc_off`` of its instruction,
``last`` set, and every other field zero. A fetch fault micro-op has the
start offset of the access as ``pc_off`` and ``hw_len`` 1; for a fault on
the second half of a straddling instruction, ``pc_off`` 15 and ``hw_len``
2.

Functional unit classes
~~~~~~~~~~~~~~~~~~~~~~~~

===== ======= =================================================================
Value Name    Instructions
===== ======= =================================================================
0     ALU     LUI, AUIPC, OP-IMM, OP, OP-IMM-32, OP-32 other than M, fused
              lui/addi.
1     BRANCH  BEQ, BNE, BLT, BGE, BLTU, BGEU.
2     JAL     JAL.
3     JALR    JALR, fused auipc/jalr.
4     LOAD    Integer loads.
5     STA     Address micro-op of an integer or floating-point store.
6     STD     Data micro-op of an integer store, of SC and of an AMO.
7     MUL     MUL, MULH, MULHSU, MULHU, MULW.
8     DIV     DIV, DIVU, REM, REMU and their W forms.
9     AMO     LR, and the first micro-op of SC and of every AMO.
10    FPU     Every F and D instruction other than loads and stores.
11    FLOAD   FLW, FLD.
12    FSTD    Data micro-op of FSW and FSD.
13    CSR     CSRRW, CSRRS, CSRRC and their immediate forms.
14    FENCE   FENCE, FENCE.I.
15    SYSTEM  ECALL, EBREAK, MRET, SRET, WFI, SFENCE.VMA.
===== ======= =================================================================

Immediates
~~~~~~~~~~

``imm`` is the sign-extended immediate of the instruction's format, in the
32-bit form after RVC expansion: I-type for OP-IMM, OP-IMM-32, loads, JALR,
FENCE, FENCE.I and SYSTEM; S-type for stores (on the STA micro-op); B-type
for branches; U-type (``inst[31:12]`` in bits 31:12, zero below) for LUI and
AUIPC; J-type for JAL. CSR instructions carry the CSR address in bits 11:0
and, for the immediate forms, the 5-bit immediate in bits 16:12. A fused pair
carries the U immediate of its first instruction in bits 31:12 and the 12-bit
I immediate of its second in bits 11:0. Every other micro-op has ``imm``
zero, including the STD, FSTD and AMO micro-ops and every micro-op of
R-type, R4-type and floating-point instructions.

Operands
~~~~~~~~

Operands follow the instruction's format: R-type uses rd, rs1, rs2; R4-type
also rs3; I-type rd and rs1; S and B types rs1 and rs2; U and J types rd. The
register file of each operand follows the RV64GC definitions: FMV.X.*,
FCVT.{W,WU,L,LU}.*, FEQ, FLT, FLE and FCLASS write an integer register;
FMV.*.X and FCVT.*.{W,WU,L,LU} read an integer rs1; floating-point loads
and stores take their address from an integer rs1. Instructions without an
rs2 field in use (FSQRT, FCVT, FMV, FCLASS, LR) have rs2 type 0. CSR
immediate forms have rs1 type 0. SFENCE.VMA uses rs1 and rs2. FENCE,
FENCE.I, ECALL, EBREAK, xRET and WFI have no operands.

Cracking
~~~~~~~~

========================== ===================================== =====================================
Instruction                First micro-op                        Second micro-op
========================== ===================================== =====================================
SB, SH, SW, SD             STA: rs1, S immediate                 STD: rs2
FSW, FSD                   STA: rs1 (integer), S immediate       FSTD: rs2 (floating point)
SC.W, SC.D, AMO*.W, AMO*.D AMO: rd, rs1                          STD: rs2
========================== ===================================== =====================================

LR has a single AMO micro-op with rd and rs1. Both micro-ops of a cracked
instruction carry the same ``inst``, ``hw_len`` and ``pc_off``; the second
has ``crack`` set, and only the second has ``last`` set. Every other
instruction is one micro-op.

Fusion
~~~~~~

Two consecutive instructions are fused into one micro-op when all of these
hold:

* both start inside the same FTQ entry's range, in the same access;
* neither crosses the end of its 32-byte block;
* the pair is LUI (or C.LUI) rd, then ADDI (or C.ADDI) rd, rd, with the same
  rd, not x0; or AUIPC rd, then JALR (or C.JALR) rd, imm(rd), with the same
  rd as destination and base, not x0.

The fused lui/addi micro-op has class ALU, rd, no sources. The fused
auipc/jalr micro-op has class JALR, rd, no sources. Both have ``fused`` set,
``pc_off`` of the first instruction, ``hw_len`` the sum of both, ``inst``
and ``imm`` as stated above. Fusion does not depend on how the
instructions are grouped into decode cycles. C.ADDI16SP is not a fusion
partner, although it expands to an ADDI. Fusion uses the end offset of the
access, so when the queue later trims the entry to an end that falls inside
a fused pair (a taken exit predicted on the first instruction), the fused
micro-op is kept whole.

Legal encodings
~~~~~~~~~~~~~~~

An encoding is legal when it is an instruction of RV64I, M, A, F, D, C,
Zicsr or Zifencei, or MRET, SRET, WFI or SFENCE.VMA, with every fixed field
as the ISA defines it. Fields that the ISA leaves to the implementation
(FENCE's fm, predecessor, successor, rs1 and rd; FENCE.I's immediate, rs1
and rd) may hold any value. These are illegal in addition: a static rounding
mode of 5 or 6 in an instruction with an rm field; LR with rs2 not zero;
SLLIW, SRLIW and SRAIW with bit 25 set; and the reserved RVC encodings, which
are the all-zero halfword, C.ADDI4SPN with a zero immediate, C.LUI with a
zero immediate, C.ADDI16SP with a zero immediate, C.LWSP and C.LDSP with rd
x0, C.JR with rs1 x0, C.ADDIW with rd x0, quadrant 0 funct3 100, and
quadrant 1 funct3 100 with bit 12 set and bits 6:5 of 10 or 11. RVC HINT
encodings are legal and expand like their base instruction. An illegal
encoding becomes one micro-op with tag 1. An encoding whose bits 1:0 are 11
is 32 bits long whatever bits 6:2 hold, and one with bits 4:2 of 111 (a
longer format) is illegal.

Each RVC instruction expands to the 32-bit instruction that the RVC
chapter of the unprivileged ISA gives as its equivalent, written in the
canonical encoding of that instruction (for example C.MV rd, rs2 expands to
ADD rd, x0, rs2, C.J to JAL x0, C.JR to JALR x0, 0(rs1), C.JALR to
JALR x1, 0(rs1), C.NOP to ADDI x0, x0, imm).

Fetch blocks and FTQ entries
----------------------------

An FTQ entry names one fetch block: its start PC (start offset in bits 4:1),
its end offset and its predicted exit. The entry's last instruction may
extend past the end offset and, from offset 15, into the next block.

================= ======= =========================================================
Field             Width   Meaning
================= ======= =========================================================
start_pc          39      Address of the first halfword.
end_off           4       An offset within the entry's last instruction, from its
                          first halfword to its last one in the block. An
                          instruction belongs to the entry when it starts at or
                          after the start offset and at or below end_off.
taken             1       Predicted to exit taken after the entry's last
                          instruction.
kind              3       Predicted exit kind (as ``redir_kind``).
target            39      Predicted next address after the entry (the next block
                          for a fall-through entry ending at offset 15).
meta              32      Prediction metadata for training, opaque to the FTQ.
hist              64      Global history before the block.
ras               19      Return-stack checkpoint before the block.
================= ======= =========================================================

The FTQ keeps head (oldest live), verified (passed by P2), fetch, prefetch
and tail pointers, each six bits with the wrap bit on top. Internal FTQ
indexes are always these six-bit pointers.

Allocation
~~~~~~~~~~

The FTQ keeps two entries free for a restart. An ordinary pair is written
only while at least four entries are free; the first pair after a restart
needs two. The update queue holds 40 records, and a slot is reserved for
every live FTQ entry: the first pair after a restart is allowed only while
the queued updates plus the live entries plus 2 are at most 40, and an
ordinary pair only while they plus 4 are at most 40, so that a restart pair
always fits. So a commit record always finds a slot, and commit never
waits. Both rules are combined in ``ftq_alloc_ok`` and ``ftq_restart_ok``,
which are worked out one cycle ahead. In an override's cycle they still
describe the tail before the override, which is at or above the new one, so
P1's pair of that cycle is allowed on the old tail.

Restart
~~~~~~~

A redirect for entry k sets k's end offset to the resolving instruction's
offset, its taken, kind and target to the resolved values, and the tail to
k+1. A flush for entry k sets the tail to k. In both cases the verified
pointer is set to the new tail, and the fetch and prefetch pointers to the
new tail plus one, because fetch control starts the first entry itself (see
Latency plan). Fetch reads an entry only below the verified pointer. An
override of entry j rewrites j's end offset, taken, kind, target and
metadata, sets the verified pointer to j+1, and writes P1's pair of the same
cycle at j+1, so the tail becomes j+1 plus the entries written.

Only the slots from the head up to the tail hold defined entries. P1's pair
is written into the two slots at the tail (at j+1 in an override's cycle,
a registered signal) in every cycle in which they are free, whether or not
P1 writes or a restart comes. Only the
pointers follow ``bpu_wr_valid`` and the restart, so the late restart
signals stay off the entry write enables. A slot becomes live only when a
P1 write moves the tail over it in the same cycle.

The QUIET bit of the metadata is kept apart from the other fields. P1 writes
it with its entry (as zero), an override with its metadata, and a passed
entry takes it from ``bpu_verify_quiet`` in the cycle of ``bpu_verify``. A
redirect for entry k clears k's QUIET bit, because k's predicted fields now
hold the resolved exit and the skip rule of the main tables would otherwise
drop the record of the mispredicted entry.

Global history
~~~~~~~~~~~~~~

The global history is a 64-bit path history. A taken exit shifts it left
by two bits and puts into bits 1:0 the exclusive OR over k from 0 to 18 of
PC bits 2k+2 and 2k+1, where PC is the address of the exiting instruction's
first halfword. A not-taken exit shifts nothing. A redirect for entry k
restores k's checkpoint and then shifts once if the resolved exit is taken,
with the PC of the resolving instruction. A flush restores k's checkpoint
alone. A flush before the first FTQ write after reset restores nothing, so
history and the return-stack checkpoint stay zero.

Prediction
----------

P1 predicts up to two fetch blocks per cycle from the linked L0 BTB and
writes them into the FTQ at the end of the cycle. A block address is PC bits
38:5 (``AF_BLOCK_W``).

L0 entries
~~~~~~~~~~

The L0 holds 64 entries, fully associative, and at most one entry per block
address (asserted).

============ ======= ==============================================================
Field        Width   Meaning
============ ======= ==============================================================
valid        1       The entry holds a block.
block        34      Block address.
end_off      4       Exit offset. The entry covers every start offset from 0 to
                     end_off, which is its start range.
hw_len       3       Halfwords from the exit instruction's first halfword to the
                     end of the exit (1 to 4). Not used for a fall-through entry.
next_off     4       Offset of the halfword after the exit instruction, modulo 16.
                     It lies in the next block when end_off is 15. 0 for a
                     fall-through entry.
kind         3       Exit kind, as ``redir_kind``. 0 for a fall-through entry.
taken        1       The block exits taken at end_off. Clear for a fall-through
                     entry, whose end_off is 15.
target       39      Next address after the block: the branch target, or for a
                     fall-through entry the next block at offset 0. For a return
                     or an indirect jump it is the last target seen.
link_valid   1       The link names an entry.
link         6       Index of the entry whose block is the target's block.
============ ======= ==============================================================

A return exit's target is the last one written. P1 uses it only to check
port 2's link, and takes the target from the return stack.

Lookup
~~~~~~

Port 1 looks up the block of P1's PC with start offset s. It hits when an
entry is valid, its block equals the PC's block and s is at or below its
end_off. P1's PC, history and link state advance only when P1 writes its
pair into the FTQ. Port 1 reads the entry named by the link of the last entry
that P1 wrote, and applies the same compare to it, when that entry came from
an L0 hit with link_valid set and nothing has been written into the L0 since.
In every other case (after a restart, after an override, after an L0 write,
or when the last entry had no link) port 1 compares all 64 blocks. The result
always equals the all-tags compare.

Port 2 reads the entry named by port 1's link. It hits when port 1 read its
entry through the link (not by the all-tags compare), port 1 hit with a
taken exit or a fall-through exit (taken clear and end_off 15), port 1's
link_valid is set, the linked entry is valid, its block equals the block of
port 1's target, and the target's offset is at or below its end_off. A link
alone never names the block. A cycle that compares all blocks therefore
writes one entry at most, and the next cycle follows that entry's link.

P1 loop
~~~~~~~

P1 is a single-cycle loop. In steady state it holds only registered state,
the port-1 read at the registered link, the port-2 read at the registered
link of that link with its block compare, and the select of the next state.
The registered state is the PC, the history, the link to follow, the link of
that link (``l0_rd2_idx``) and the return-stack registers, from which a pair
reads its top addresses (``ras_pair_top``, ``ras_pair_second``). The
all-tags compare never feeds port 2 in the same cycle, because it is used
only in a cycle that writes one entry. A restart, an override or an L0 write
therefore costs one single-block cycle at most before pairs resume. A held
return-stack restore (see Return stack) falls only in such a cycle. The
return stack writes its slots one cycle after the push that makes them, and
its reads see those writes, so the order of operations is unchanged.

Every FTQ entry field that P1 writes (start_pc, end_off, taken, kind,
target, meta, hist and ras) is written at the end of the P1 cycle, as
``bpu_wr_*``.

Pair formation
~~~~~~~~~~~~~~

============================================ ==========================================
Case                                         Entries written by P1
============================================ ==========================================
Port 1 misses                                One fall-through entry from the PC to
                                             offset 15, target the next block.
Port 1 hits, port 2 misses or is disabled    One entry from the port-1 entry.
Port 1 compared all blocks                   One entry from the port-1 entry, or a
                                             fall-through entry on a miss.
Both hit, blocks of different parity         Two entries, the second starting at
                                             port 1's target.
Both hit, the same block twice               Two entries (a one-block loop).
Both hit, two blocks of equal parity         One entry. The second block is looked
                                             up again next cycle.
============================================ ==========================================

An entry written from an L0 entry takes its end_off, taken, kind and target.
The next P1 PC is the target of the last entry written. Both blocks of a pair
are predicted with the history at the pair's start, and the FTQ checkpoint
of the second entry is that history shifted by the first entry's exit when
it is taken. The exit PC of an L0 entry is its block plus end_off + 1 -
hw_len halfwords. The second port is off when ``DUAL_TAKEN_EN`` is 0 (not built)
or CTRL bit 1 is set, which takes effect at the next P1 lookup.

The FTQ metadata of each written entry holds the L0 hit bit
(``AF_META_L0_HIT``), the index of the L0 entry that predicted it
(``AF_META_L0_IDX``, zero on a miss) and the fields listed under P2
decision.

Training
~~~~~~~~

The BPU takes update records from the update queue in order and turns each
into an L0 write request:

* A record whose entry exits taken, with its exit of n halfwords at offset
  off, writes block = the start PC's block, end_off = min(15, off + n - 1),
  hw_len = end_off - off + 1, kind and taken from the record, next_off =
  (off + n) modulo 16, and target = the record's target. The exit instruction's first halfword is then
  end_off - hw_len + 1 also for a straddling exit, and next_off keeps the
  part of a straddling exit that lies in the next block (a 4-byte call at
  offset 15 has end_off 15, hw_len 1 and next_off 1).
* A record that exits not taken and whose last instruction reaches the end
  of the block (off + hw_len at least 16) writes a fall-through entry
  (end_off 15, taken clear, kind 0, next_off 0, target the next block at
  offset 0) with the record's hw_len.
* Any other not-taken record writes nothing, because the following record of
  the same block trains that block's exit.

A request is applied as follows. The L0 searches its blocks. The new link is
the index of the valid entry whose block is the new target's block, found by
the same search at write time, or none. On a hit the entry is overwritten,
and only when one of end_off, hw_len, next_off, kind, taken, target or the
link changes. On a miss a victim is chosen: the lowest-numbered invalid
entry, else the entry at a round-robin pointer, which then advances by one
(modulo 64). Every link that names the victim is cleared in the same cycle. The new
link is searched among the entries as they were before the write, and is
none when the entry found is the victim itself.

Every write request, from an update record or from P2, takes two cycles. In
the request cycle the L0 compares the request's block and its target's
block with every tag and registers the results. In the next cycle, the write
cycle, it decides whether the request changes the L0, chooses the victim and
writes. A request is judged and written in its write cycle exactly as if it
had been made in that cycle with the entries as they are then. The compares
of the request cycle are corrected for the entries that the writes at the
end of the request cycle made or replaced, so the following cases hold:

* A record whose entry is replaced between its two cycles misses and
  allocates a victim of its own, and one whose block was allocated in
  between hits that new entry.
* A record whose entry was rewritten in between is judged against the new
  contents.
* A new link to an entry that was replaced in between is none, and one to an
  entry allocated in between for the target's block names that entry.

A record's write therefore takes effect at the end of the cycle after the one
in which the BPU takes it (``bpu_upd_take``), and P2's write at the end of
the cycle after the one in which its override is presented. At most one
update write is made per cycle. The BPU always takes record 0 and takes
record 1 in the same cycle only when record 0 would change nothing as judged
in the take cycle (``l0_upd_change`` bit 0 clear), and the L0 drops request 1
in its request cycle otherwise. When record 0 does change the L0 in the write
cycle, because of a write in between, record 1 is not written. A lookup in the cycle of a write sees the entries as they were
before it, and the next lookup compares all blocks.

The second write port is reserved for P2's decisions. It wins over an update
write to the same block in the same write cycle; both are applied when their
blocks differ. P2's victim is then chosen first, and when it would come from
the round-robin pointer it skips the entry that the update write hits. The
update write's victim skips P2's entry: it is the lowest invalid entry other
than P2's, else the pointer, or the pointer plus one when the pointer names
P2's entry, or P2's victim plus one when P2 took the pointer. The pointer
ends one past the last victim that it supplied. Links that name either
victim are cleared, and a new link that names either victim is none.
Whether a request changes the L0 is judged on the entries as they are in
the write cycle, before that cycle's victims. A write whose
only change was a link to the other port's victim is therefore still made,
and leaves its entry as it was.

Main predictors
~~~~~~~~~~~~~~~

The main BTB, the direction predictor (TAGE) and the indirect target table
are looked up in P1 for the blocks that P1 writes and read in P2. Every
table is split into an even and an odd bank by block bit 0 (PC bit 5), and
each bank has one single-port RAM per array, so a bank does one read or one
write per cycle. Both blocks of a pair use the history at the start of the
pair. A pair of the same block twice reads each row once and uses it for
both entries. In the formulas below ``B`` is the 34-bit block address,
``b = B[33:1]`` its address inside the bank, and ``H`` the 64-bit lookup
history. ``fold(H, L, n)`` is the exclusive OR of the n-bit chunks of
``H[L-1:0]``, starting at bit 0, with the last chunk padded with zeros.

=================== ============ ========= ==================================
Table               Rows a bank  Row       Index and tag
=================== ============ ========= ==================================
BTB                 512          4 ways    set ``b[8:0]``, tag ``b[32:9]``
Bimodal             512          32 bits   row ``b[8:0]``
Tagged table t      256          2 slots   see below
Indirect table      128          49 bits   see below
=================== ============ ========= ==================================

A BTB way holds one branch of any block that maps to its set.

========= ====== ============================================================
Field     Bits   Meaning
========= ====== ============================================================
valid     0      The way holds a branch.
tag       24:1   ``b[32:9]`` of the branch's block.
off       28:25  Offset of the branch's first halfword.
kind      31:29  As ``redir_kind`` (1 to 5).
len       33:32  Length in halfwords minus one (1 to 4 halfwords).
target    71:34  Target bits 38:1. Not used for a return.
========= ====== ============================================================

Way w sits in bits 72w+71:72w of the 288-bit set row. Bits 255:0 of a row
are kept in a 256 x 256 RAM and bits 287:256 in a 256 x 32 RAM, and sets
256 to 511 in a second pair of RAMs.

The bimodal row of a block holds sixteen 2-bit counters, the one for offset
o in bits 2o+1:2o. A counter predicts taken at 2 or 3. The rows of a bank
are kept in two 256 x 32 RAMs.

The four tagged tables use history lengths L = 8, 16, 32 and 64 bits (t = 1
to 4). The row index of table t is ``b[7:0] ^ b[15:8] ^ fold(H, L, 8)`` and
its tag is ``b[15:8] ^ b[23:16] ^ {fold(H, L, 7), 1'b0}``. A row holds two
slots, slot s in bits 16s+15:16s of a 256 x 32 RAM, and a useful bit per slot
in flip-flops.

========= ====== ============================================================
Field     Bits   Meaning
========= ====== ============================================================
valid     0      The slot holds a branch.
tag       8:1    Tag of the block and history.
off       12:9   Offset of the branch's first halfword.
ctr       15:13  Counter. Predicts taken at 4 to 7.
========= ====== ============================================================

A slot of table t hits for offset o when it is valid, its tag equals the
lookup's tag of table t and its off equals o. When both slots hit, slot 0 is
used. The provider of offset o is the hitting table with the highest t, and
the alternate is the next lower hitting table, or the bimodal counter when
there is none. A block with no tagged hit at o is predicted by its bimodal
counter. The prediction at o is the provider's.

The indirect table row index is ``b[6:0] ^ fold(H, 32, 7)`` and its tag
``b[14:7] ^ fold(H, 32, 8)``. A row holds valid (bit 0), tag (8:1), target
bits 38:1 (46:9) and a 2-bit confidence counter (48:47), in one 128 x 64 RAM
per bank. It hits when valid and the tag matches.

P2 decision
~~~~~~~~~~~

P2 decides each entry that P1 wrote in the cycle before, from the start
offset s of the entry, the rows of its block, and the return-stack top that
P1 passed for it. A branch of the block is a BTB way that is valid, whose tag
is the block's and whose off is at or above s. It is predicted taken when its
kind is not conditional, or when the tagged tables or the bimodal counter
predict taken at its off. The exit is the predicted-taken branch with the
lowest off. With an exit of length n halfwords at off o, the decision is
end_off ``min(15, o + n - 1)``, taken, the exit's kind, and as target the
return-stack top for a return, the indirect table's target for a jump, call
or indirect jump when the indirect table hits, and the BTB target otherwise.
With no exit, the decision is end_off 15, not taken, kind 0 and the next
block at offset 0.

The decision is compared with the entry as P1 wrote it, with every candidate
target compared in parallel with the selection. Let e be the entry's
end_off and d the decision's.

================================= =========================================
Case                              Result
================================= =========================================
Equal end_off, taken, kind and    The entry is passed.
target (a not-taken entry and a
not-taken decision compare on
end_off alone)
d below e                         Override: the entry takes the decision.
d equals e, any field differs     Override: the entry takes the decision.
d above e (the entry exits taken  Override: the entry keeps end_off e, is
at e and the decision has no exit marked not taken with kind 0, and its
up to e)                          target is the address of halfword e + 1 of
                                  the block. P1 continues there with a new
                                  entry.
================================= =========================================

An override is registered at the end of P2 and presented on
``bpu_ovr_valid`` in the next cycle. In that cycle P1 runs from the
override's target with the history and return stack that the entry's
checkpoints give after its new exit, looks the L0 up with the all-tags
compare, and its pair is written at the overridden index plus one. The pair
that P1 made during P2 and the second entry of an overridden first entry are
discarded, so an override costs one cycle. The overridden entry is
verified. A passed entry is counted on ``bpu_verify`` in the cycle after P2,
so fetch can read an entry written at the end of cycle t from cycle t + 3.
In an override's cycle ``bpu_verify`` counts the entries passed ahead of the
overridden one (1 when entry 0 passes and entry 1 is overridden), and the
FTQ sets their QUIET bits (``bpu_verify_quiet``) but takes the verified
pointer from the override. The first entry after a restart is read earlier
(see Restart), and an override of it is handled as described under First
entry after a restart.

The return stack, P1's PC and history and the all-tags compare are set for
an override already in P2: ``ras_fix_*`` with the entry's checkpoint and the
operation of its new exit, and P1's registers with the override's target
and the checkpoint after the new exit. P1's operations of that P2 cycle
belong to the discarded pair and are dropped. A restart in the P2 cycle
wins, and no override is then presented. The decision meets the P1 loop
only at its end, as the select of the next-state muxes, because P2 has time
to spare and the P1 loop has none.

The QUIET bit of an override that removes a taken exit (d above e) is set,
as for a decision without exit, because the entry then has no exit up to e.

Every override also writes the L0 through request 2 with the decision: the
block, end_off d, kind, taken and target, as hw_len d - o + 1 for an exit
of n halfwords at offset o (1 for a decision without exit), and as next_off
(o + n) modulo 16 (0 for a decision without exit). This is the exit's length
cut at the block end, as under Training, so that the exit PC of the new L0
entry is the exit's first halfword also for a straddling exit. The request
is made in the cycle in which the override is presented, also when a
restart comes in that cycle, and is written at the end of the next cycle
(see Training). P1 takes a return entry's target from the
return stack, not from the L0 entry. It then uses port 2 only when the L0
entry's stored target equals the return-stack top, because the link was
made for the stored target. For the same reason the next lookup compares
all blocks after a last entry that is a return whose return-stack target
differs from its stored target.

The metadata that P1 and P2 write into the FTQ:

================== ====== ===================================================
Field              Bits   Meaning
================== ====== ===================================================
AF_META_L0_HIT     0      Port 1 or port 2 hit for this entry.
AF_META_L0_IDX     6:1    The L0 entry that predicted it, zero on a miss.
AF_META_HIST_ADJ   7      The entry was the second of a pair whose first entry
                          exits taken, so its lookup history is its
                          checkpoint shifted right by two.
AF_META_HIST_TOP   9:8    Bits 63:62 of the lookup history when HIST_ADJ is
                          set, else zero.
AF_META_QUIET      10     Skip the main-table training of this entry when
                          its resolved exit equals the predicted one. Set
                          by P2 for every entry it passes or overrides,
                          under the rule below.
================== ====== ===================================================

QUIET is set for a decision without exit, whose not-taken branches are left
untrained. For a decision with exit it is set
when all of these hold: the exit's BTB way already has the kind, length and
(except for a return) the decision's target; for a conditional exit, the
provider's counter is 7 (tagged) or 3 (bimodal) and the useful bit would not
change (the provider is the bimodal counter, or the alternate also predicts
taken, or the useful bit is set); for a jump, call or indirect jump, the
indirect table misses and its BTB target is the decision's target, or the
indirect table hits with the decision's target and confidence 3. The other
metadata bits are zero.

First entry after a restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fetch control starts the first entry after a restart before P2 decides it,
so its override arrives when the entry may already be in fetch control, the
instruction cache, predecode, decode, the micro-op cache output or at the
queue's alignment stage (the override is presented in cycle 3 of the latency
plan). An override of that entry can only keep or lower its end_off. P2
presents no override in cycles 1 and 2 of a restart, because the entries that
it decided in cycles 0 and 1 were discarded, so the first override after a
restart names the first entry or a later one (asserted). The units then do
the following.

* Fetch control takes the new end_off for the entry and for
  ``fetch_first_end_off``, from the cycle after the override. When the new
  end_off is below 15, the entry has no straddler. A tail access of the entry
  that waits in fetch control is dropped, and one that is presented in the
  override's cycle is not followed by a tail. The end-15 and spill state that
  fetch control keeps for the entry is cleared, so the next entry is looked
  up and accessed at its own start offset.
* Predecode holds an access for the override's cycle when the override names
  the access's entry or the entry whose carry it holds. An override of any
  other entry does not hold it, so overrides of later entries never delay the
  first entry. From the next cycle on predecode ends the first entry's
  accesses at the new ``fetch_first_end_off``, also for the groups of an
  access that it has started. When the new end_off is below 15 and
  predecode holds a carry of the entry, it drops the carry and ends the
  entry with an empty group that carries ``entry_done`` (``done`` clear), as
  soon as its output register is free and without waiting for an access. A tail access of the entry that arrives later finds no carry, so it
  is taken without a group, whatever its fault. An override that keeps end
  15 keeps the carry, and the successor of a straddler that its tail access
  completed still starts at halfword 1.
* The queue writes no micro-op of that entry whose offset lies above the new
  end_off, also when it arrives in the override's cycle. In that cycle the
  FTQ read still shows the old fields, so for a decode-path group of the
  overridden entry the queue takes the end offset, the taken bit and the
  group target from ``bpu_ovr_end_off``, ``bpu_ovr_taken`` and
  ``bpu_ovr_target``. It takes no micro-op cache entry in an override's cycle
  (see Path switch), so a first hit offered in cycle 3 is taken in cycle 4
  with the new end and reaches the lanes in cycle 5. A trimmed micro-op with
  an exception tag therefore does not stop the path. The queue writes no
  micro-op of any other entry before P2 passed it, which fetch control
  ensures by reading only passed entries.
* A micro-op cache fill of that entry is dropped. The fill buffer keeps the
  index of the first override after each restart and treats every group
  marked ``dec_uq_first`` of that entry as lost, as for CTRL bit 0. The fill
  therefore never completes, and ``uc_fill_drop`` is not raised for it. The
  index applies from the override's cycle, so a group of that entry taken in
  that cycle is lost as well, and it is forgotten at the next restart. An
  override in the cycle of a restart is not kept, because the restart wins.

An override names an entry younger than any that the back end can redirect,
because the back end sees no micro-op of an entry before it is passed or,
for the first entry, before cycle 4. An override in the cycle of a restart
therefore names an entry that the restart discards (asserted), the restart
wins, and the FTQ writes the override's fields without looking at the
restart.

Return stack
~~~~~~~~~~~~

The return stack has a committed stack of 32 addresses, written in
update-record order by committed calls (push) and returns (pop), and a
speculative pool of 64 slots. A push allocates the slot at the write pointer
and records the address and a link to the previous top, with a link-valid
bit. The state that P1 works on is a checkpoint of three fields:

========= ====== ============================================================
Field     Bits   Meaning
========= ====== ============================================================
top       6:0    Slot of the top (pointer with wrap bit).
wptr      13:7   Next slot to allocate (pointer with wrap bit).
sp        18:14  Stack position of the top, modulo 32.
========= ====== ============================================================

A slot is live from its push until the committed stack takes its push, and
slots are freed in allocation order (pointer ``bos``), one for each committed
call. ``top`` names a live slot when ``top - bos`` is below ``wptr - bos``
(seven-bit differences). The top address is the slot's address when top
names a live slot, and the committed stack's entry at sp otherwise. A push
writes slot wptr with link ``top`` and link-valid set when top names a live
slot, then sets top to wptr and increments wptr and sp. A pop decrements sp
and follows top's link when top names a live slot with its link valid, else
sets top to wptr. When a slot is freed, every link that names it is cleared
and a top that names it is set to wptr. A live slot's valid link always
names an older live slot (asserted), so a pop never reaches a freed slot.

The committed stack has its own position, which starts at zero. A committed
call increments the position, writes its address there and frees slot bos.
A committed return decrements the position and writes nothing. The stack is
circular, so a 33rd call overwrites the oldest address, and a return on an
empty committed stack wraps the position from 0 to 31 and leaves every entry
as it was. A pop below the bottom reads whatever the committed stack holds
at the new sp. Every slot, link and committed entry is zero after reset, and
so are the pointers.

P1 reads the top and the entry below it (``ras_second``) from the current
state. ``ras_second`` is the top address that a pop would leave: the address
of the slot that top's link names when top names a live slot with its link
valid, and the committed stack's entry at sp - 1 otherwise. An entry
exiting with a call pushes the address after the call, and an entry exiting
with a return pops. P1 takes that address from the L0 entry as halfword
next_off of the entry's block, or of the next block when end_off is 15. A
restore forms it from the exit's offset and full length. P1 applies the
operations of both entries of its pair in order, and the checkpoint of
entry 1 is the state after entry 0's operation. A return in entry 1 after a
call in entry 0 takes entry 0's pushed address, and one after a return in
entry 0 takes ``ras_second``. The restore of a redirect loads the
checkpoint of entry k and applies the resolving instruction's operation when
it is taken; a flush loads the checkpoint alone; an override loads the
entry's checkpoint and applies the operation of the entry's new exit. An
override that removes a taken exit (d above e) leaves the entry not taken,
so it applies no operation and shifts no history. A restore wins over
P1's operations of the same cycle. Operation code 3 is never used
(asserted).

A restore is registered in the cycle in which it is presented and applied in
the next one, ahead of P1's operation of that cycle, because the checkpoint
of a restart arrives too late in its own cycle for the link reads that a
restore needs. P1 sees the restored stack in that next cycle (``ras_top``
and ``ras_ckpt``) exactly as if the restore had been applied at once. That
cycle compares all L0 blocks, so P1 applies one operation at most in it
(asserted). The slots freed in the restore's own cycle are freed before the
restore, and a restored top that names one of them is set to wptr, as it
would be if the restore came first. The stack's contents therefore evolve as
described here, and only the registers lag by a cycle.

Within a cycle the P1 operations or the restore are applied first, and the
slots of the cycle's committed calls are freed after them. A link written in
the same cycle that names a freed slot is therefore cleared, and a new top
that names a freed slot is set to the new wptr. The live tests of the
cycle's pops use bos as it was at the start of the cycle. Two committed
operations in one cycle are applied in record order, so a call and a return
of the same cycle leave the committed position where it was.

The pool cannot overflow, because at most 40 entries are live in the FTQ and
the update queue together, each with one push at most. With P1's pair, at
most 42 slots are live, and ``wptr - bos`` never exceeds 42 (asserted). A
committed call frees a slot that was allocated in an earlier cycle, so bos
never passes wptr (asserted). The live test stays exact for a checkpoint that
waits in the FTQ. Its wptr is at or after bos, because every committed call
is older than the entry, and its top is at most 42 slots before its wptr
(both asserted at every restore). Every seven-bit difference in the test
therefore lies between -42 and 42. A top whose slot was freed after the
checkpoint was taken gives a negative difference, which wraps above every
live count, so the restored top reads the committed stack as it should.

Training of the main tables
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The L0 takes every record as described under Training. For the main tables a
record is skipped when its metadata has QUIET set and its resolved exit
equals the predicted one: both not taken, or both taken with the same kind
and target and ``min(15, off + hw_len - 1)`` equal to the predicted end_off.
Any other record trains the main tables in three steps, one record at a time
and in order.

1. A training lookup reads the bank of the record's block with its lookup
   history (the checkpoint, adjusted by HIST_ADJ and HIST_TOP).
2. In the next cycle each table computes its new rows from the rows read and
   the record, as below, and holds them with a flag that says they differ
   from the rows read.
3. In a later cycle the changed rows are written, in one write cycle of the
   bank. When no table changed, nothing is written.

The BTB, with the exit of the record at off o with length n, kind k,
direction and target T:

* Taken: a way with the block's tag and off o is rewritten with kind k,
  length n and target T (the old target for a return). Without such a way,
  the lowest invalid way is written, else the way named by the bank's 2-bit
  round-robin pointer, which then advances. A newly written way takes T also
  for a return.
* Not taken and k not conditional: a way with the block's tag and off o is
  cleared, which writes all 72 bits of the way with zeros.
* Not taken and k conditional: nothing.

The pointer advances when the write that used it is made, not when the row
is held.

The tagged tables and the bimodal counters train conditional exits alone,
with outcome d:

* The provider's counter moves one step toward d, saturating.
* When the provider is tagged and the alternate predicts otherwise, the
  provider's useful bit is set when the provider was right and cleared when
  it was wrong.
* When the provider was wrong, a slot is allocated in the lowest table above
  the provider whose row has a slot with a clear useful bit. Of the slots
  with a clear useful bit, the lower invalid one is taken, else the lower
  one. It is written valid with the row's tag, off o and counter 4 for taken
  or 3 for not taken, useful bit clear. When no table above the provider has
  such a slot, the useful bits of both slots of the rows above the provider
  are cleared.
* A conditional exit that has no BTB way in the training lookup trains its
  bimodal counter alone: the counter is set to 2 when d is taken (the BTB
  then allocates a way) and left as it is otherwise.
* Every ``2**TAGE_U_RESET_LOG`` conditional trainings (default 2**14) clear
  every useful bit in one cycle, together with that training's write.

A conditional training is a training lookup of a record whose kind is
conditional (``trn_valid`` with ``trn_kind`` 1), whatever it changes and
whether or not its exit has a BTB way. Skipped records are not counted. The
count starts at zero after reset, and the training that brings it to
``2**TAGE_U_RESET_LOG``, and to every multiple of it, raises
``tage_wr_need`` even when its rows are unchanged. Its write asserts
``useful_clear``, and every useful bit of both banks is zero after that
cycle, including the bits that the same write changes.

The rows and useful bits that a training or P2 uses are those of its lookup.
The useful bits are taken in the cycle after the read, so a useful-bit clear
made in the read cycle is already seen. The bimodal row, the tagged rows and
the useful bits of both slots are computed once, from the rows read, and
each is written only when it differs from what was read.

The indirect table trains taken jumps, calls and indirect jumps. On a hit, a
target equal to T increments the confidence (saturating at 3). Another
target decrements a confidence of 1 to 3, and replaces the target by T at
confidence 0, where the confidence stays 0. On a miss, the row is written
valid with the tag, T and confidence 0 when the training lookup found the
exit's BTB way with a target other than T, or found no BTB way for an
indirect jump.
A direct jump or call that the BTB does not hold yet allocates nothing, so
that it takes no row from an indirect branch. The BTB reports its lookup on
``btb_trn_hit`` and ``btb_trn_same_target``.

A bank is free for training in a cycle when P1 reads nothing in it. P1
reads both banks in every cycle in which the FTQ has room for its pair, also
in a restart cycle, whose lookup is then dropped: the bank of its first
block, and the other bank with the block of port 1's target, whether or not
a pair forms. The table addresses then wait for no pair decision. A training lookup or write that
has waited four cycles takes its bank, and P1 writes nothing in that cycle.
This is never done while P1's first pair after a restart is due, because
fetch control starts that entry as soon as the FTQ has room, nor in an
override's cycle, so the wait then goes on. A lookup never meets a write of the same bank, because each
bank has one port.

The trainer holds one record from its lookup to its write, or to the cycle
after ``trn_valid`` when no need flag is set, and is free to start the next
record in the cycle after that. The committed return stack takes every call
and return record when the record is taken. It follows the FTQ's exit of
the record (``AF_UPD_PRED_TAKEN`` and ``AF_UPD_PRED_KIND``, which a redirect
set to the resolved exit): a taken call pushes the record's exit PC plus
twice its hw_len, and a taken return pops. A record is taken
(``bpu_upd_take``) when the L0 takes it and, when it needs training of the
main tables, when the trainer is free to start it. Record 1 is taken with
record 0 only when both are skipped by the main tables and record 0 changes
nothing in the L0. No record is taken during the clear walk.

Clear walk
~~~~~~~~~~

After reset every RAM of the main tables is written with zeros, one row of
every RAM per cycle, for 256 cycles. The BTB clears sets ``walk_row`` and
``walk_row`` + 256 of both banks in one cycle, and the indirect table writes
only while ``walk_row`` is below 128. The useful bits and the round-robin
pointers are reset with the other control state. While ``rst_n`` is low the
direction predictor ignores ``tbl_rd_en``, ``walk_valid`` and ``trn_wr``, and
writes nothing.

The restart bus is held during the walk, and the FTQ offers no room
(``bpu_walk``). A flush during the walk only records its target and
privilege level. In the first cycle after the walk the prediction pipeline
presents one restart (``boot_rs_valid``), a trap flush naming the FTQ tail,
to the recorded target and level, or to ``reset_pc`` at machine level when
no flush came, with no checkpoint to restore. A back-end flush in that cycle
wins over it. P1 writes its first pair in the next cycle, and fetch control
starts its first entry with it.

Micro-op cache
--------------

The micro-op cache holds decoded micro-ops of block ranges. It has two banks,
selected by block parity (PC bit 5), of 32 sets (PC bits 10:6) by 8 ways. A
way holds six micro-ops, and an entry takes one way (up to six micro-ops) or
two ways of one set (seven to twelve).

Entries
~~~~~~~

============ ======= ==============================================================
Field        Width   Meaning
============ ======= ==============================================================
tag          28      PC bits 38:11 of the block.
start_off    4       Key start offset: the offset of the entry's first instruction.
end_off      4       The range's end offset, as the FTQ end offset.
spill        1       The last instruction continues into the next block.
priv         2       Privilege level of the fill (see Fills).
ic_way       3       Instruction cache way of the block's line (in flops).
line_hi      1       PC bit 11, the top bit of the line's cache set (in flops).
count        4       Micro-ops in the entry, 1 to 12.
two_way      1       The entry takes two ways.
second       1       This way holds micro-ops 6 to 11 of its entry.
============ ======= ==============================================================

The key is the block address and start_off. Tags sit in sixteen 32 x 46
register files (one per way and bank), and valid bits, ic_way and line_hi in
flops. The data of each way and bank sits in three 64 x 256 single-port RAMs
(``af_ram_sp_64x256``), of which 32 rows are used. A row holds the way's six
micro-ops and, in a first way, two tables indexed by the requested end that
are built when the fill is written: whether a fused micro-op is cut there,
and how many micro-ops have pc_off at or below it.

Lookup
~~~~~~

A lookup gives a block, a start offset s, a requested end offset e and the
current privilege level. It hits when a valid entry, read through its first
way, has the same tag, start_off equal to s, priv equal to the current level,
end_off at or above e, and no micro-op that is fused with pc_off at or below
e and pc_off + hw_len - 1 above e. The hit delivers the entry's micro-ops
whose pc_off is at or below e, in order, and the entry's spill flag. A
lookup reads the tags and data of all eight ways of its set and selects after
the compare, so both ways of an entry come from one read. The two lookups of
a cycle go to different banks, or are the same block with one read serving
both. The hit reports spill only when the requested end is 15, because only
then does it deliver the straddling instruction. When lookup 1's block is the
block after lookup 0's and lookup 1's key start is 0, lookup 1 is compared
with key start 1 if lookup 0 hits with spill, and with key start 0
otherwise.

Fills
~~~~~

The fill buffer watches the decode path's groups that the queue accepts and
collects the micro-ops of each FTQ entry. The fill's start_off is the pc_off
of the entry's first micro-op, and its end_off is the entry's current FTQ end
offset as read by the queue's decode-path alignment port. Micro-ops whose
pc_off is above that end are left out. An entry is not filled when it has
more than twelve micro-ops after that cut, no micro-op, a micro-op with an
exception tag, a last micro-op that is fused and whose pc_off + hw_len - 1
is above end_off, or a last instruction that crosses into another line (a
block of parity 1 whose last micro-op has pc_off + hw_len above 16). A last
instruction that crosses into the next block of the same line sets spill.

A complete fill waits in the buffer and is written, tag and data in one
cycle, in a cycle in which no lookup reads its bank. A fill that has waited
four cycles takes its bank ahead of the lookups, except the first lookup
after a restart, which is never delayed. The buffer holds four fills; a fill
that finds it full is dropped. A fill is complete in the cycle after the
queue takes its entry's last group, and it finds room when a slot is free
after the fills that leave the buffer in that cycle (written or dropped).
``uc_fill_drop`` is raised in the cycle in which a complete fill is dropped,
also for a fill that finds the buffer full. A fill whose block and start_off
are already present first invalidates the present entry, whatever its priv.

A complete fill holds the decode of the bytes of its block from its
start_off, taken at its priv, whichever path its entry was on, so restarts
and overrides keep it. A
restart (``rs_valid``, for a redirect or any flush) in cycle c drops only the
fill still being collected, which is that of an entry whose first group the
queue took before cycle c and whose last group it had not taken by then. An
override in cycle c drops that fill only when its entry is the overridden
entry or a younger one, because the override leaves older entries as they
are. A group that the queue takes in a cycle with ``rs_valid`` neither
starts, extends nor completes a fill. A group taken in an override's cycle
is lost, as for CTRL bit 0, when its entry is the overridden entry or a
younger one, so that entry is not filled. FTQ order is judged on the
six-bit pointers: entry e is older than the overridden entry j when j - e,
taken modulo 64, lies from 1 to 31.
Every fill that is complete in cycle c or earlier stays in the buffer or in
the fill sequence and is written as usual, also in cycle c itself. Its priv
is ``cur_priv`` in the cycle in which it became complete, which a flush
changes only from the cycle after it. A fill dropped while it is still being
collected never completes and raises no ``uc_fill_drop``.

No fill is chosen (see Replacement) in the cycle of a restart, nor in any
later cycle up to and including the cycle in which fetch presents its next
lookup (``fetch_uc_valid`` bit 0). So no fill is written from the cycle after
a restart up to the cycle after that lookup, and a write is never due in the
cycle of the first lookup after a restart, which is never delayed. Apart from
this hold a restart neither drops a fill in flight nor starts it again. While
CTRL bit 0 is set fetch presents no lookup, so a fill that was complete before
the restart waits until the bit is cleared and a lookup is presented. A
waiting fill keeps counting its age, so its bank is held from that lookup on
when it has waited four cycles.

A clear (a restart with ``rs_flush`` set and ``rs_flush_kind`` FENCE.I or
translation change) drops, in its cycle, every fill not yet written: each
fill in the buffer, each fill in the fill sequence including one in its
write cycle, and a fill that becomes complete in that cycle. It raises
``uc_fill_drop`` when it drops one. No fill is written in the cycle of a
clear. With the group rule above, nothing collected up to a clear is written
after it.

Invalidation and clear
~~~~~~~~~~~~~~~~~~~~~~

An eviction notice from the instruction cache (set, way) invalidates, in the
cycle after it is presented, every entry in both banks whose set is the
notice's set bits 4:0, whose line_hi is its bit 5 and whose ic_way is its
way. In the cycle in which it is presented it also drops every fill of that
line, complete or still being collected, and no fill of that line is
written in that cycle. Groups that arrive later for a dropped fill's entry
are ignored.

A block read from the line before the notice can still be on its way to the
fill buffer. The cache sends the notice in the cycle after the refill's
first write, and from that write on no read hits the old line. Every stage
that holds a block or group of the decode path compares each notice with
the line that it carries (PC bits 11:6 and the way), and a match marks the
block as evicted: the tag compare stage (by set alone, as its way is found
in the same cycle), stage 3, the output and skid registers of the cache,
predecode's open entry and output register, and decode's output register.
The mark travels with the block and its groups (``ic_pd_evicted``,
``pd_dec_evicted``, ``dec_uq_evicted``), and the fill buffer treats a
marked group like a group that a notice meets at the port: the group is
lost and its entry is not filled, without ``uc_fill_drop``.

If a notice is presented in cycle n, then from cycle n + 2 on no valid
entry has the notice's set bits, line_hi and way, until a block read from
the line's new contents is filled. Such a fill takes far longer than two
cycles, because its block must pass predecode, decode and the fill buffer.

A FENCE.I or translation-change flush invalidates every entry in the cycle
in which it is presented, and drops every fill. A clear wins over a fill in
the same cycle.

Timing is stated against a lookup's result cycle (``uc_lk_valid``). A fill
takes effect at the end of the cycle in which it is written, a clear at the
end of the cycle in which its flush is presented, and an invalidation at the
end of the cycle after its notice. A lookup sees exactly the effects that
took place before its result cycle. A fill chooses its ways from the entries
as they were before the cycle in which it is written, with the hits of that
cycle applied, so an invalidation that takes effect at the end of the same
cycle applies after the fill. No fill is written in a cycle in which a
lookup of its bank is taken.

Replacement
~~~~~~~~~~~

Each set keeps, per way, a fill-stack position (0 is the top), an LRU rank
(0 is the most recently used) and a hit bit. Positions and ranks are
permutations of 0 to 7, set to the way number at reset, and hit bits are
clear at reset. A clear or an invalidation leaves all three unchanged.

* Moving way w to the top of the fill stack moves every way above it down by
  one, clears the hit bit of each way whose position changed, and puts w at
  position 0 with its hit bit clear. Touching w moves every way with a lower
  rank down one rank and gives w rank 0.
* A one-way fill into way a moves a to the top and touches it. A two-way
  fill into ways a then b moves b to the top, then a, and touches b, then a,
  so that a is at position 0 and MRU.
* A hit touches the entry's second way, if any, then its first way, and sets
  the hit bit of each.
* The victim is the lowest-numbered invalid way. Otherwise it is the valid
  way with the lowest position at or below the escape point (position at or
  above the escape point's number) whose hit bit is clear. Otherwise it is
  the way with rank 7. With coarse-grain replacement off (not built, or CTRL
  bit 2 set) the second step is skipped, which is plain LRU.
* A two-way fill chooses its first way, then chooses its second by the same
  rule with the first way excluded. When the first way has rank 7, the last
  step of the second choice takes the way with rank 6.
* Evicting a way of a two-way entry also invalidates the entry's other way.
  Ways freed by the fill itself (the other way of an evicted two-way entry,
  or the ways of a present entry with the same key) count as invalid for the
  choices that follow within the same fill.
* Two hits in one bank and one cycle are applied in lookup order (lookup 0
  first). Two lookups of the same block hit the same set twice.

The hits of the lookups of one cycle are applied before the fill written in
that cycle. Each bank updates its state in order, behind the lookup compare,
so every victim is chosen from the state that all earlier operations left.
Hits are registered in their result cycle and written into their set's row
in the next cycle. A fill takes four cycles in which its bank takes no
lookup: it reads the tags of its set, compares them (to find a present entry
of its key and the other ways of two-way entries), chooses its ways, and is
written. The set's replacement row is copied in the compare cycle, with a
hit written in that same cycle forwarded into the copy, and no later hit of
the bank can land before the write. So the choice sees every earlier hit.

Fills move through these four cycles in order, one behind the other, so
with their banks free one fill can be written in every cycle. A fill of the
set and bank of an older fill still in flight reads its tags in the cycle
after that fill's write. With its bank free of lookups and no restart in
between, a fill is written in the fourth cycle after it becomes complete. The
choice of a fill waits while the escape point changes (up to two cycles after
the write of a fill that closes an epoch), so that it sees the new escape
point, and after a restart until fetch presents a lookup (see Fills). A fill
waits counting the cycle in which it became complete as its first, so the bank of
a fill that is not written by then is held from the fourth cycle after it
became complete, and the fill is written three cycles later.

In its write cycle a fill holds its bank against every lookup but the first
lookup after a restart. A fill starts again when a lookup takes its bank in
one of the four cycles, when an invalidation of its set takes effect at the
end of its choice cycle, or when CTRL bit 2 in its write cycle differs from
the value that its choice used (the value of the cycle before the choice). A
written fill therefore always follows CTRL bit 2 as it is in its write
cycle. When a fill starts again, so does every fill behind it, so fills are
written in the order in which they became complete.

Escape-point controller
~~~~~~~~~~~~~~~~~~~~~~~

One controller serves both banks. An epoch is ``EPOCH_FILLS`` written fills
of either bank. The controller trains positions 0 to 7, one epoch each, then
holds the winner for ``HOLD_EPOCHS`` epochs, then trains again. In a training
epoch it counts the lookup hits (each hitting lookup counts one) of the
cycles in which the fills written before that cycle already make up at least
three quarters of the epoch. The current and best counts are 16 bits and saturate. At the end of a
training epoch, a count strictly above the best count so far makes that
position the best. The best count is cleared when
training starts, and the best position is then 0. The escape point is the
position under training, or the winner while holding. The controller runs
whatever CTRL bit 2 says. STATUS shows the escape point (bits 2:0), the
training phase (bit 3) and the epoch within the phase (bits 15:8). STATUS
reads zero when ``COARSE_REPLACE_EN`` or ``UOP_CACHE_EN`` is 0. The
controller takes the hits and the fill of a cycle in the next cycle, so the
escape point, phase and epoch that a fill leaves appear on
``uc_status_*`` in the second cycle after its write. A register read returns
STATUS as it stands in the cycle in which the read is accepted. A fill's choice always
sees the escape point that every earlier fill left.

Path switch
-----------

Fetch control reads up to two verified entries per cycle and sends each one
to exactly one path, in FTQ order.

* With the micro-op cache built and enabled, fetch looks both entries up
  (lookup cycle) and learns their hit or miss in the next cycle (result
  cycle). Two entries are looked up together only when their blocks differ
  in parity or are the same block; otherwise the second waits a cycle.
* A hit entry goes to the micro-op cache path. Its micro-ops are registered
  at the end of the result cycle and offered to the queue, up to two entries
  and sixteen micro-ops per cycle, until the queue takes them.
* A miss entry goes to the decode path, whose accesses fetch issues one per
  cycle, with tail accesses as before. Lookups stop while the decode path
  holds two entries that wait for their access, or the output toward the
  queue is full. They also stop while the entries that wait for their access
  and the lookups in their result cycle are more than two together, because
  every one of them may still take the decode path, whose queue holds four.
  An entry sent to the decode path without a lookup counts toward this rule
  from the next cycle on, as an entry that waits for its access. Entries that
  wait for their access and lookups in their result cycle therefore never
  exceed four together, and no entry enters the decode-path queue without a
  free place.
* The lookup key start is the FTQ start offset, except that an entry whose
  FTQ start offset is 0, in the block after a spilling hit, is looked up, and
  on the decode path accessed, with start offset 1 (see the Lookup rule for
  two lookups of one cycle). An entry after a decode-path entry
  that ends at offset 15 and whose block is the next sequential block goes
  to the decode path without a lookup, because only predecode knows whether
  the first straddles. A decode-path access that follows a spilling hit needs
  no tail from that hit. The first entry after a restart counts as ending
  at the end offset that P1 writes for it. Fetch never looks an entry up
  together with an entry that ends at offset 15 in the block before it, so
  the rule for a decode-path predecessor always holds. While that
  predecessor is in its result cycle, the entry is looked up only on a hit,
  and otherwise waits a cycle and then takes the decode path.
* Fetch takes up to two verified entries per cycle from the FTQ into a ring
  of four, and looks up or sends on the two oldest in the next cycle. An
  entry sent to the decode path without a lookup, or a miss, waits in a
  second ring of four, from which its access is issued in the next cycle at
  the earliest. An entry goes to the decode path without a lookup only while
  no lookup is in its result cycle. No lookup is presented in a cycle with
  ``rs_valid``.
* After a restart, fetch issues the first access to the instruction cache in
  cycle 1 as before and, in the same cycle, looks the target up with the end
  offset that P1 writes for entry 0. No later entry is sent to either path
  before entry 0's result in cycle 2. On a hit in cycle 2, the entry goes to
  the micro-op cache path, and fetch asserts ``fetch_ic_kill`` in cycle 3,
  which makes the instruction cache drop the first entry's accesses (those
  with ``fetch_ic_first``, its tail included). The kill is registered so
  that the hit compare stays off the ITLB request and the cache's RAM
  reads. An access of the first entry that is presented in cycle 2 or 3 is
  therefore accepted or dropped by the kill, and none reaches predecode,
  because the first block leaves the tag compare in cycle 3 at the
  earliest. On a miss the instruction cache access goes on. A restart in
  cycle 2 cancels the kill. A kill in the cycle of a new restart has no
  effect of its own: the restart drops the old first entry's accesses
  anyway, and it opens the refill priority window of the new restart, which
  wins over the kill's end of the window.
* Fetch registers the end offset that P1 writes for entry 0 by the end of
  cycle 1 and gives it to predecode (``fetch_first_end_off``), which uses it
  instead of 15 as the end of the first entry's access. The first entry's
  straddler and fusion therefore follow its real end, as for any other
  entry.
* With the micro-op cache not built, or CTRL bit 0 set, every entry takes
  the decode path. The bit takes effect at the next lookup. No fill is
  collected while it is set, and a fill whose entry lost a group to it is
  dropped.

The queue accepts, in one cycle, either a decode-path group or up to two
micro-op cache entries, and only the entry that it expects next in FTQ order
(index and wrap bit). A group or entry of another FTQ entry waits. Decode
drops its group when ``uq_dec_ready`` is high, so the queue raises
``uq_dec_ready`` only while at least eight slots are free and the group is
the one expected next, or the queue has stopped after an exception.
``uq_dec_take`` is high when the group is written. The queue takes micro-op
cache entries only while at least sixteen slots are free, so it never
overflows. It takes none in a cycle with an override, and after the stop it
takes every offer and drops it. Both paths' micro-ops are trimmed to the
entry's current end as before.

Entry boundary check
~~~~~~~~~~~~~~~~~~~~

The queue checks every entry that continues the previous one in FTQ order.
The previous entry continues into this one when its taken bit is clear. Let
b be the address after the previous entry's last micro-op (its block plus
twice pc_off + hw_len). The entry passes when its start PC equals b, or when
b is halfword 1 of a block and the entry starts at halfword 0 of that block
(the successor of a straddler). The first entry after a restart is not
checked, and no entry is checked while the queue is stopped after an
exception. Nor is the entry after one that an override changed once its
micro-ops were written, because that entry's end and taken bit are then no
longer those the queue saw. Entry 1 of a micro-op cache pair is checked
against entry 0 of the pair. An entry that fails is an entry that starts inside an instruction,
or one that skips halfwords.

An entry that passes this compare still fails when its current end offset is
below its first halfword, which is its start offset, or halfword 1 when it
is the successor of a straddler. Such an entry delivers no micro-op, so it
would never get a last micro-op and could never be freed at commit. A stale
L0 prediction can make one: an entry of the block after a straddler that
ends at offset 0 and exits taken. The decode path then delivers an empty
group with ``entry_done``, and the micro-op cache a hit with no micro-op. The
first entry after a restart is not checked for this either. It starts at the
restart target, which the interface defines as the address of an
instruction, and an FTQ entry never ends below its start offset, so it
always delivers at least that instruction.

When an entry fails either check, the queue accepts nothing more, and in the
next cycle raises an internal restart for the failing entry, which is still
live because none of its micro-ops has been delivered. It acts as a trap
flush of that entry with target b and the current privilege level: the entry
and every younger one are discarded, history and the return stack are
restored from the failing entry's checkpoint (the previous entry exits not
taken, so that is the history after it), and prediction restarts at b with
that entry, on either path. The top level merges it into the restart bus
below a port redirect or flush, which win in the same cycle, and drops it
when a restart comes first.

The queue keeps its contents and its output group through the internal
restart. Every micro-op that it holds belongs to an entry older than the
failing one, which stays live, so those micro-ops are still delivered in
order. A group that waits at the lanes under backpressure therefore stays
stable, as the interface requires, because the internal restart is not
visible at the ports. Otherwise the queue only resynchronizes. It expects
the FTQ tail of the next cycle, which is the failing entry, and does not
check that entry.

When entry 1 of a pair fails, the queue takes the pair, writes none of
entry 1's micro-ops, and restarts entry 1 as above. It does the same, with
entry 1's own start PC (``uc_uq_pc``) as target, when entry 0 of a pair must
be trimmed, because the lanes that it writes must stay contiguous. Only an
override can shorten an entry that the micro-op cache has delivered, and
the restarted entry 1 is then fetched again.

Decode path
-----------

Fetch control issues one access per cycle. An access names one FTQ entry and
one 32-byte block: the entry's own block, or the next block as a tail access
for the entry's straddling instruction. The instruction cache reads the
block, predecode splits it into instructions, decode turns them into
micro-ops, and the queue trims them to the entry's current range and stores
them.

Straddling instructions
~~~~~~~~~~~~~~~~~~~~~~~

A 32-bit instruction that starts at offset 15 straddles into the next block.
It belongs to the entry where it starts. Predecode keeps its low half as a
carry and completes it from halfword 0 of the next access on the decode
path, which must be either a tail access for the same entry or the first
access of the next entry when that entry's block is the sequential next
block. Either way the next entry's instructions start at the larger of its
start offset and 1 when it is on the sequential next block, because halfword
0 holds the straddler's second half. In the second case predecode first
delivers the straddling instruction as a group of its own entry, because a
group never mixes entries. Fetch control issues a tail access after every access whose range
ends at offset 15, unless the next access that it issues is of the next
entry and of the sequential next block. A tail access whose entry has no
carry is taken and produces no group at all. A 32-bit instruction can
straddle only from offset 15, so an entry that ends below 15 never needs a
tail. An entry whose last instruction ends on halfword 15 without straddling
also gets this tail access, which produces no group and takes an access
cycle.

A fault (page or access) on the access that supplies the tail is reported on
the straddling instruction, as one micro-op with the fault's tag, ``exc_hi``
set, and the straddling instruction's ``pc_off``.

Group selection
~~~~~~~~~~~~~~~

Predecode delivers the instructions of an access in groups, in order, one
group per cycle. A group holds at most eight instructions and at most eight
micro-ops, counting every store, SC and AMO as two. When the last instruction
that fits is a LUI, C.LUI or AUIPC whose fusion partner would start the next
group, it is held for the next group, unless it is the group's only
instruction. A fault access delivers one group with one fault micro-op.
Every access except a tail access without a carry ends with a group marked
``done``, which may hold no instruction. A group with ``entry_done`` also
ends its entry. When the last instruction of an access does not straddle,
the last group of that access carries ``entry_done``, also when its range
ends at offset 15. When it straddles, the group that completes it does.

Alignment and stop
~~~~~~~~~~~~~~~~~~

The micro-ops of a group are in program order, so their ``pc_off`` never
decreases from lane to lane. The queue reads each arriving group's entry from
the FTQ and keeps a
micro-op only when its ``pc_off`` is at or below the entry's current end
offset. A kept micro-op is the entry's last one when it has ``last`` set and
``pc_off + hw_len`` exceeds the end offset; it then gets ``m_uop_last`` and
the entry's taken bit. After the queue has written a micro-op with an
exception tag, it drops every later micro-op until a redirect or flush. No
unit before the queue stops on an exception, so a tagged micro-op that is
trimmed away cannot stop the path.

Queue order
~~~~~~~~~~~

The queue accepts a group only when its six-bit FTQ index equals the entry
that it expects next: the entry after the last one ended by ``entry_done``.
After a restart it expects the restart entry. A group or micro-op cache
entry of any other FTQ entry waits on its path (see Path switch), and after
the stop above it is dropped.

Micro-op queue
--------------

The queue holds 48 micro-ops. Decode writes a group of up to eight only when
eight slots are free, and the micro-op cache path up to sixteen only when
sixteen are free, so the queue never overflows. When the queue and the
output registers are empty, an arriving group goes straight into the output
registers. An output group holds up to eight micro-ops of at most four FTQ
entries, in order. The per-entry fields of the output group (start PC,
target) are read from the FTQ when the group is formed. A redirect or flush
presented in cycle 0 empties the queue and its output registers at the end
of cycle 0. The internal restart empties neither (see Entry boundary check).

The storage writes the arriving lanes into the slots at the tail in every
cycle in which the queue can take a group of that path, whether or not the
group passes the order check, the boundary check and the trim. Only the tail
and the count follow those checks, so a slot becomes live only when the tail
moves over it in the same cycle, and its content is never read before that
write.

Restart bus
-----------

The top level combines the redirect and flush inputs, and the queue's
internal restart (see Entry boundary check), into one restart bus that every
unit sees in cycle 0, the cycle in which the redirect or flush is presented.
A flush wins over a redirect, and both over the internal restart, which
appears on the bus as a trap flush with ``cur_priv`` as its privilege level. Every unit discards its in-flight work at the end of cycle 0.
The queue is told when the bus carries the internal restart alone
(``rs_internal``), because it then keeps what it holds.
During reset the bus is idle.

================ ===== ===========================================================
Signal           Width Meaning
================ ===== ===========================================================
rs_valid         1     A redirect or flush is presented.
rs_flush         1     It is a flush (else a redirect).
rs_internal      1     It is the internal restart alone, with no port
                       redirect or flush and no restart of the prediction
                       pipeline in the cycle (to the queue only).
rs_flush_kind    2     Flush kind.
rs_ftq_idx       5     FTQ index from the port.
rs_pc_off        4     Redirect: offset of the resolving instruction.
rs_hw_len        3     Redirect: its length.
rs_kind          3     Redirect: its kind.
rs_taken         1     Redirect: its direction.
rs_target        39    Restart address.
rs_priv          2     Flush: new privilege level.
================ ===== ===========================================================

Latency plan
------------

Cycle 0 is the cycle in which the redirect or flush is presented. In cycle
1 the BPU runs P1 on the target and fetch control issues the first access
on the restart bus's target without reading the FTQ, using the FTQ's tail
pointer (``ftq_tail``) as its index and offset 15 as its end. The queue trims
it to the entry's real end. Instruction cache hit: ITLB response, tags and
data in cycle 2, compare and way select in cycle 3, predecode in 4, decode in
5, alignment in 6, valid at the lanes in 7. The limit is 8. A target at offset
15 issues its tail access in cycle 2 and reaches the lanes in cycle 8. The
first access waits only while the FTQ has fewer than two free entries.

These cycles hold for ``ITLB_LATENCY`` 1. Each further cycle of ITLB latency
moves the tag compare, and everything after it, one cycle later. A tail
access in the page of its entry takes the entry's translation and makes no
lookup, but predecode still takes its block one cycle after the entry's, so
the tail does not catch up. A restart on an instruction cache hit therefore
reaches the lanes in cycle 6 + ``ITLB_LATENCY``, and one cycle later for a
target at offset 15 (9 and 10 cycles with ``ITLB_LATENCY`` 3).

After a restart, demand reads win over refill writes until the first entry,
tail included, has been read, or until ``fetch_ic_kill`` ends the window.
The window closes when an access of a later entry passes the tag compare, so
an ITLB miss or a replay of the first entry keeps it open.

For these limits a line counts as an instruction cache hit when the last
beat of its refill arrived at least 12 - ``ITLB_LATENCY`` cycles before
cycle 0 (11 cycles, or 9 with ``ITLB_LATENCY`` 3), provided that no other
half is waiting for the fill port. The line's first half is offered two
cycles after the last beat, each half is written by the fifth cycle of its
offer, and the second half is offered in the cycle after the first is
written. The line is therefore valid twelve cycles after its last beat, one
cycle before the tag read of the first access in cycle 1 + ``ITLB_LATENCY``,
which this figure keeps as a margin. Each
half of another line that is offered first, including the one on offer when
the last beat arrives, adds at most five cycles. With h such halves the line
counts as a hit at 12 + 5h - ``ITLB_LATENCY`` cycles. The figures also need
the following:

* no FENCE.I and no eviction of the line since its last beat;
* no other restart while its halves wait, because a demand-priority window
  suspends the four-cycle rule;
* for a target at offset 15 whose tail lies in the next line, the same
  figure for that line, less one cycle.

Apart from the second half of a line already started, demand lines are
offered before prefetch lines and in round-robin order among themselves, so a demand line has at most seven other lines (h = 14)
ahead of it, and counts as a hit after 81 cycles (79 with ``ITLB_LATENCY``
3). A prefetch line has no such bound while demand lines keep arriving.

On a micro-op cache hit, fetch looks the target up in cycle 1, the tags and
data are read, compared and selected in cycle 2 and registered, the queue
aligns them in cycle 3, and they are valid at the lanes in cycle 4. The limit
is 5. Nothing on either path waits for a fill, a refill or a bank conflict.

Internal interfaces
-------------------

Every signal name below is the name of the wire in ``af_ifu``; a unit's
port has the same name. ``bpu_verify``, ``fetch_ftq_take`` and
``bpu_upd_take`` are counts from 0 to 2. A tail access carries start and end
offset 0. Vectors of several entries or lanes pack entry 0 in
the lowest bits. ``P`` is ``AF_PC_W`` (39), ``I`` is ``AF_FTQ_PTR_W`` (6),
``U`` is ``AF_UOP_W`` (109).

L0 and the prediction pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These signals are internal to ``af_bpu``. Fields of an L0 entry read out on
port n are ``l0_eN_end_off``, ``l0_eN_hw_len``, ``l0_eN_next_off``,
``l0_eN_kind``, ``l0_eN_taken``, ``l0_eN_target``, ``l0_eN_link_valid`` and
``l0_eN_link``, with the widths of the L0 entry table. Write request fields
are ``l0_wr_block`` (3 x 34), ``l0_wr_end_off`` (3 x 4), ``l0_wr_hw_len``
(3 x 3), ``l0_wr_next_off`` (3 x 4), ``l0_wr_kind`` (3 x 3), ``l0_wr_taken``
(3) and ``l0_wr_target`` (3 x P). Request 0 and 1 are the two update records at the update queue head,
in order, and request 2 is P2's.

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
l0_rd1_valid        1       bpu    Port 1 looks up this cycle.
l0_rd1_cam          1       bpu    Compare all blocks (else read entry l0_rd1_idx).
l0_rd1_idx          6       bpu    Entry to read when not comparing all.
l0_rd1_block        34      bpu    Block address looked up.
l0_rd1_off          4       bpu    Start offset looked up.
l0_hit1             1       l0     Port 1 hit (same cycle).
l0_hit1_idx         6       l0     Its entry.
l0_rd2_en           1       bpu    Port 2 is enabled this cycle.
l0_rd2_idx          6       bpu    Entry that port 2 reads. When port 1 reads
                                   entry l0_rd1_idx with link_valid set, it
                                   equals that entry's link (asserted).
l0_e1_next_link     6       l0     Link of the entry that port 1's link names.
l0_e2_next_link     6       l0     Link of the entry that port 2's link names.
l0_e2_start         P       l0     Target of port 1's indexed entry, the start
                                   of port 2's entry.
l0_e2_after_ret     1       l0     Port 1's indexed entry exits with a taken
                                   return.
l0_hit2             1       l0     Port 2 hit (same cycle). With
                                   ``DUAL_TAKEN_EN`` 0 the port-2 logic is not
                                   built and its outputs read zero.
l0_hit2_idx         6       l0     Its entry.
l0_wr_req           3       bpu    Write requests.
l0_upd_change       2       l0     Update request 0 or 1 would change the L0 if
                                   applied to the entries as they are (request
                                   cycle).
l0_wr_valid         2       l0     A write takes effect at the end of this cycle,
                                   the write cycle of its request: bit 0 from an
                                   update request, bit 1 from P2.
l0_wr_idx           2 x 6   l0     The entries written.
l0_wr_alloc         2       l0     The write allocates a victim.
=================== ======= ====== =================================================

``l0_wr_req`` and the request fields are those of the request cycle, and
``l0_wr_valid``, ``l0_wr_idx`` and ``l0_wr_alloc`` report the write one
cycle later. Update request 1 is written only when request 0 makes no
change in the write cycle. A lookup on either port sees the entries as they
were before the cycle's write.

Main tables
~~~~~~~~~~~

These signals are internal to ``af_bpu`` and connect it to ``af_btb``,
``af_tage`` and ``af_itt``. Vectors per bank pack bank 0 in the lowest bits;
per-way and per-table fields pack way or table 0 lowest inside each bank.
Outputs named ``*_rd_*`` are valid in the cycle after the read and hold
until the bank's next read. ``H`` is ``AF_HIST_W`` (64).

=================== =========== ====== ==========================================
Signal              Width       From   Meaning
=================== =========== ====== ==========================================
tbl_rd_en           2           bpu    Read bank b this cycle (a P1 or training
                                       lookup).
tbl_rd_block        2 x 34      bpu    Block read in bank b (its bit 0 is b).
tbl_rd_hist         2 x H       bpu    Lookup history for bank b.
walk_valid          1           bpu    Clear walk: write zero into row
                                       ``walk_row`` of every RAM.
walk_row            8           bpu
btb_rd_hit          2 x 4       btb    Way is valid and its tag is the block's.
btb_rd_off          2 x 4 x 4   btb
btb_rd_kind         2 x 4 x 3   btb
btb_rd_len          2 x 4 x 3   btb    Length in halfwords (1 to 4).
btb_rd_target       2 x 4 x P   btb    Target (bit 0 zero).
tage_rd_taken       2 x 16      tage   Prediction at each offset.
tage_rd_quiet       2 x 16      tage   Training the predicted direction at this
                                       offset would change nothing (QUIET rule).
itt_rd_hit          2           itt    The row is valid and its tag matches.
itt_rd_target       2 x P       itt
itt_rd_conf         2 x 2       itt
trn_valid           1           bpu    The read data of this cycle is a training
                                       lookup's; the tables compute and hold
                                       their new rows.
trn_bank            1           bpu    Bank of the training lookup, held until
                                       its write.
trn_off             4           bpu    Record exit: first halfword offset,
trn_len             3           bpu    length, kind, direction and target.
trn_kind            3           bpu
trn_taken           1           bpu
trn_target          P           bpu
btb_trn_hit         1           btb    In the trn_valid cycle, a valid way has
                                       the block's tag and off trn_off.
btb_trn_same_target 1           btb    That way's target equals trn_target (0
                                       without such a way).
btb_wr_need         1           btb    The held BTB row differs from the one read.
tage_wr_need        1           tage   A held bimodal or tagged row, or a useful
                                       bit, differs.
itt_wr_need         1           itt    The held indirect-table row differs.
trn_wr              1           bpu    Write the held rows that differ in bank
                                       trn_bank this cycle. Clears the need flags.
=================== =========== ====== ==========================================

The tables' RAM writes are visible as ``btb_wr_en`` (2), ``btb_wr_set`` (9)
and ``btb_wr_data`` (288); ``bim_wr_en`` (2), ``bim_wr_row`` (9) and
``bim_wr_data`` (32); ``tag_wr_en`` (2 x 4), ``tag_wr_row`` (4 x 8) and
``tag_wr_data`` (4 x 32); ``useful_wr_en`` (2 x 4), ``useful_wr_row`` (4 x 8)
and ``useful_wr_data`` (4 x 2), ``useful_clear`` (1); ``itt_wr_en`` (2),
``itt_wr_row`` (7) and ``itt_wr_data`` (49). They are outputs of the table
units, wired in ``af_bpu`` under these names, and carry the clear walk too.
During the walk ``btb_wr_set`` is ``walk_row`` with bit 8 clear, and the
write also covers the set 256 above it.

A unit takes only the signals it uses. ``af_btb`` takes no history,
``af_tage`` takes neither trn_len nor trn_target, and ``af_itt`` takes
neither trn_off nor trn_len. ``btb_trn_hit`` goes to ``af_tage`` and
``af_itt``, and ``btb_trn_same_target`` to ``af_itt``.

The direction predictor shows a training write in the cycle of ``trn_wr``.
``bim_wr_en`` has the written bank's bit set, ``bim_wr_row`` is the block's
``b[8:0]`` and ``bim_wr_data`` the whole new row. ``tag_wr_en`` and
``useful_wr_en`` have bit 4b + t - 1 set for table t of bank b, and the row of
table t is in bits 8t - 1 to 8t - 8 of ``tag_wr_row`` and ``useful_wr_row``,
which are equal. ``useful_wr_data`` holds the two bits of a row, slot 0 in
the lower bit. In a walk cycle every bit of ``bim_wr_en`` and ``tag_wr_en``
is set, ``bim_wr_row`` is ``walk_row`` with bit 8 clear, every
``tag_wr_row`` field is ``walk_row``, and the data is zero. The walk writes
row ``walk_row`` of both bimodal RAMs of a bank, that is rows ``walk_row``
and ``walk_row + 256``. The walk writes no useful bit.

``tage_rd_quiet`` applies the QUIET rule with the predicted direction of its
offset. For a taken prediction it is the rule of P2 decision. For a
not-taken prediction the provider's counter, tagged or bimodal, must be 0,
and the useful bit must not change (the provider is the bimodal
counter, or the alternate also predicts not taken, or the useful bit is
set). The BTB way is not part of it.

The direction predictor also has the parameter ``TAGE_U_RESET_LOG``
(default 14), the number of conditional trainings between useful-bit clears
as a power of two.

Return stack
~~~~~~~~~~~~

These signals connect ``af_bpu`` and ``af_ras``. Operations are 0 none,
1 push and 2 pop. ``R`` is ``AF_RAS_CKPT_W`` (19).

=================== ======= ====== ==================================================
Signal              Width   From   Meaning
=================== ======= ====== ==================================================
ras_top             P       ras    Top address of the current state, a held
                                   restore applied.
ras_second          P       ras    The address below it.
ras_pair_top        P       ras    Top and second address from the registers
ras_pair_second     P       ras    alone, equal to ras_top and ras_second when
                                   no restore is held. P1 uses them for a pair.
ras_ckpt            R       ras    Current state (checkpoint of P1's entry 0), a
                                   held restore applied.
ras_p1_valid        1       bpu    Apply ras_p1_op at the end of the cycle.
ras_p1_op           2 x 2   bpu    Operations of P1's entries 0 and 1, in order.
ras_p1_addr         2 x P   bpu    Addresses pushed.
ras_ckpt1           R       ras    State after ras_p1_op of entry 0 (checkpoint
                                   of entry 1).
ras_fix_valid       1       bpu    Restore: load ras_fix_ckpt and apply ras_fix_op
ras_fix_ckpt        R       bpu    at the end of the next cycle, ahead of that
                                   cycle's P1 operation, and ignore P1's
                                   operations this cycle.
ras_fix_op          2       bpu
ras_fix_addr        P       bpu
ras_cmt_op          2 x 2   bpu    Committed operations of the records taken this
ras_cmt_addr        2 x P   bpu    cycle, record 0 first.
=================== ======= ====== ==================================================

BPU to FTQ
~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
bpu_wr_valid        2       bpu    P1 writes entries at the tail (bit 1 only with 0).
bpu_wr_start_pc     2 x P   bpu    Entry fields.
bpu_wr_end_off      2 x 4   bpu
bpu_wr_taken        2       bpu
bpu_wr_kind         2 x 3   bpu
bpu_wr_target       2 x P   bpu
bpu_wr_meta         2 x 32  bpu
bpu_wr_hist         2 x 64  bpu
bpu_wr_ras          2 x 19  bpu
bpu_verify          2       bpu    P2 passes this many entries (0 to 2) at the
                                   verified pointer.
bpu_verify_quiet    2       bpu    QUIET bits of the passed entries, entry 0 in
                                   bit 0.
bpu_walk            1       bpu    The clear walk runs. ftq_alloc_ok and
                                   ftq_restart_ok read zero.
ftq_upd_skip        2       ftq    The record is skipped by the main tables,
                                   decided at commit and queued with it.
bpu_ovr_valid       1       bpu    P2 overrides entry bpu_ovr_idx: its fields are
                                   rewritten and every younger entry is discarded.
bpu_ovr_idx         I       bpu
bpu_ovr_end_off     4       bpu
bpu_ovr_taken       1       bpu
bpu_ovr_kind        3       bpu
bpu_ovr_target      P       bpu
bpu_ovr_meta        32      bpu
ftq_tail            I       ftq    Tail pointer (registered).
ftq_alloc_ok        1       ftq    An ordinary pair may be written this cycle.
ftq_restart_ok      1       ftq    The first pair after a restart may be written.
ftq_rs_start_pc     P       ftq    Fields of the entry named by rs_ftq_idx, read
ftq_rs_hist         64      ftq    in cycle 0 for the restart.
ftq_rs_ras          19      ftq
ftq_upd_valid       2       ftq    Update records at the update queue head (bit 1
                                   only with 0), oldest first.
ftq_upd_rec         2 x 251 ftq    Update records (fields in af_defines.vh).
bpu_upd_take        2       bpu    Records taken this cycle (0 to 2).
=================== ======= ====== =================================================

The override is also seen by fetch, predecode, decode, the queue, the
micro-op cache and the prefetcher of the instruction cache, which drop work
for entries younger than ``bpu_ovr_idx``. Fetch control and predecode also
take ``bpu_ovr_end_off``, and the queue ``bpu_ovr_end_off``,
``bpu_ovr_taken`` and ``bpu_ovr_target`` (see First entry after a restart).
Fetch control reads only entries that P2 has passed, and the first entry
after a restart. An override names an entry that P2 has not passed or that
first entry, and never an older one. No demand access, tail access or block
in the instruction cache can therefore belong to an entry younger than an
override, and the cache's demand path ignores overrides. The prefetcher runs
ahead of the fetch pointer over entries that P2 has not passed, so it still
drops them.

FTQ to fetch control and prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
ftq_fetch_valid     2       ftq    Verified, unfetched entries at the fetch pointer.
ftq_fetch_idx       I       ftq    Index of entry 0 (entry 1 is the next).
ftq_fetch_start_pc  2 x P   ftq
ftq_fetch_end_off   2 x 4   ftq
fetch_ftq_take      2       fetch  Entries consumed this cycle (0 to 2).
ftq_pf_valid        1       ftq    Written entry at the prefetch pointer, which
                                   runs at or ahead of the fetch pointer.
ftq_pf_idx          I       ftq
ftq_pf_pc           P       ftq    Its start PC.
ic_pf_take          1       ic     The prefetcher has taken it.
=================== ======= ====== =================================================

Fetch control to the instruction cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
fetch_ic_valid      1       fetch  Demand access.
ic_fetch_ready      1       ic     Accepted. High in cycle 1 of every restart.
fetch_ic_pc         P       fetch  Start PC of the access (block of a tail access,
                                   offset 0).
fetch_ic_start_off  4       fetch
fetch_ic_end_off    4       fetch
fetch_ic_ftq_idx    I       fetch
fetch_ic_tail       1       fetch  Tail access for the entry's straddler.
fetch_ic_first      1       fetch  First entry after a restart (with its tail).
cur_priv            2       fetch  Current privilege level.
fetch_first_end_off 4       fetch  End offset of the first entry after a restart,
                                   for predecode (registered).
=================== ======= ====== =================================================

Instruction cache to predecode
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
ic_pd_valid         1       ic     A block, in access order.
pd_ic_ready         1       pd     Accepted.
ic_pd_data          256     ic     The 32 bytes, byte 0 in bits 7:0.
ic_pd_pc            P       ic     As the access.
ic_pd_start_off     4       ic
ic_pd_end_off       4       ic
ic_pd_ftq_idx       I       ic
ic_pd_tail          1       ic
ic_pd_first         1       ic
ic_pd_fault         2       ic     0 none, 2 page fault, 3 access fault (ITLB access
                                   fault or AXI error). Data is zero with a fault.
ic_pd_way           3       ic     Way that held the line, for micro-op cache fills.
ic_pd_evicted       1       ic     A notice named the block's line after it was read.
ic_uc_inv_valid     1       ic     A valid line was evicted (set, way).
ic_uc_inv_set       6       ic
ic_uc_inv_way       3       ic
=================== ======= ====== =================================================

Predecode and decode also take the eviction notice (``ic_uc_inv_*``), to
mark the groups that they hold.

Predecode to decode
~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
pd_dec_valid        1       pd     A group.
dec_pd_ready        1       dec    Accepted.
pd_dec_inst_valid   8       pd     Instructions valid, contiguous from lane 0.
pd_dec_inst         8 x 32  pd     Raw encoding; a 16-bit one in bits 15:0.
pd_dec_pc_off       8 x 4   pd     Start offset.
pd_dec_cross        8       pd     The instruction crosses the block end.
pd_dec_fault        8 x 2   pd     Fault tag of the lane (fault micro-op).
pd_dec_fault_hi     8       pd     Fault on the second half.
pd_dec_ftq_idx      I       pd
pd_dec_pc           P       pd     Start PC of the access.
pd_dec_done         1       pd     Last group of the access.
pd_dec_entry_done   1       pd     Last group of the entry.
pd_dec_way          3       pd
pd_dec_first        1       pd
pd_dec_evicted      1       pd     A notice named the group's line after its read.
=================== ======= ====== =================================================

Decode to the queue
~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
dec_uq_valid        1       dec    A group of micro-ops.
uq_dec_ready        1       uq     The group leaves decode: eight slots are free and
                                   it is the entry expected next, or the queue has
                                   stopped.
dec_uq_uop_valid    8       dec    Micro-ops valid, contiguous from lane 0.
dec_uq_uop          8 x U   dec
dec_uq_ftq_idx      I       dec
dec_uq_pc           P       dec
dec_uq_done         1       dec
dec_uq_entry_done   1       dec
dec_uq_way          3       dec
dec_uq_first        1       dec
dec_uq_evicted      1       dec    A notice named the group's line after its read.
=================== ======= ====== =================================================

Queue and FTQ
~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
uq_align_idx        3 x I   uq     Entries of the arriving group or groups (see
                                   Queue, FTQ and the fill buffer).
ftq_align_end_off   3 x 4   ftq    Their current end offsets (combinational read).
ftq_align_taken     3       ftq    Their current taken bits.
uq_grp_idx          4 x I   uq     Entries of the group being formed.
ftq_grp_start_pc    4 x P   ftq    Their start PCs (combinational read).
ftq_grp_target      4 x P   ftq    Their targets.
=================== ======= ====== =================================================

Fetch control and the micro-op cache
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
fetch_uc_valid      2       fetch  Lookups (bit 1 only with bit 0), in FTQ order.
uc_fetch_ready      1       uc     The lookups are taken this cycle.
fetch_uc_pc         2 x P   fetch  Block and key start offset (bits 4:1).
fetch_uc_end_off    2 x 4   fetch  Requested end offset.
fetch_uc_ftq_idx    2 x I   fetch
fetch_uc_first      1       fetch  Lookup 0 is the first entry after a restart.
uc_fetch_hit        2       uc     Result cycle: the lookups taken in the previous
                                   cycle hit.
uc_fetch_spill      2       uc     Result cycle: the hit entry spills.
fetch_ic_kill       1       fetch  Drop the first entry's demand accesses in the
                                   instruction cache, the one presented in this
                                   cycle included (registered, the cycle after a
                                   first hit).
=================== ======= ====== =================================================

``uc_fetch_ready`` is low while the output toward the queue cannot take two
more entries, and while a waiting fill takes the bank of a lookup. It never
holds off a first lookup. The micro-op cache sees ``cur_priv``, the restart
bus, the override, ``ctrl_uc_dis`` and ``ctrl_coarse_dis``.

Micro-op cache and the queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
uc_uq_valid         2       uc     Entries offered (bit 1 only with bit 0), complete
                                   and in FTQ order.
uq_uc_take          1       uq     The offered entries are taken this cycle.
uc_uq_ftq_idx       2 x I   uc
uc_uq_pc            2 x P   uc     Block and key start offset of each entry.
uc_uq_uop_valid     16      uc     Micro-ops valid, contiguous from lane 0.
uc_uq_uop_ent       16      uc     The lane's micro-op belongs to entry 1.
uc_uq_uop           16 x U  uc     Entry 0's micro-ops first, then entry 1's.
=================== ======= ====== =================================================

A lane whose valid bit is clear carries no defined micro-op.

The micro-op cache offers a pair only when both entries' micro-ops fit in
sixteen lanes and the second entry's index is the first's plus one (a miss
between them goes to the decode path, so the queue must take it in between);
otherwise it offers the first alone. Two hits of one result cycle are never
paired with each other, so that no lane shift waits for a hit's micro-op
count: with nothing waiting, the first is offered alone and the second waits
behind the offer to pair with the next hit. Up to five hit entries wait
behind the offer, and ``uc_fetch_ready`` stays high while the waiting
entries, the lookups in their result cycle and two more fit in those five.
An entry whose requested end is below its key start hits with no micro-op.

Queue, FTQ and the fill buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The queue's alignment read has three ports: port 0 for the decode-path group,
ports 1 and 2 for the micro-op cache path's two entries.

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
uq_align_idx        3 x I   uq     Entries to read. Port 0 is ``dec_uq_ftq_idx``
                                   whenever ``dec_uq_valid`` is high.
ftq_align_end_off   3 x 4   ftq    Current end offsets (combinational read).
ftq_align_taken     3       ftq    Current taken bits.
uq_dec_take         1       uq     The decode-path group is accepted this cycle.
=================== ======= ====== =================================================

The fill buffer watches ``dec_uq_*`` with ``uq_dec_take`` and port 0 of the
alignment read.

Internal restart
~~~~~~~~~~~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
uq_bnd_valid        1       uq     Internal restart from the boundary check
                                   (registered).
uq_bnd_ftq_idx      5       uq     The entry that failed the check.
uq_bnd_target       P       uq     The address after the previous entry's last
                                   micro-op.
boot_rs_valid       1       bpu    Restart that ends the clear walk (registered).
boot_rs_target      P       bpu    Its target: the last flush of the walk, else
                                   reset_pc.
boot_rs_priv        2       bpu    Its privilege level.
=================== ======= ====== =================================================

Status
~~~~~~

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
uc_status_escape    3       uc     Current escape point.
uc_status_train     1       uc     Training phase.
uc_status_epoch     8       uc     Epoch within the phase.
=================== ======= ====== =================================================

Instruction cache and miss unit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These signals are internal to ``af_icache``.

=================== ======= ====== =================================================
Signal              Width   From   Meaning
=================== ======= ====== =================================================
mq_req_valid        1       ic     Allocate or join an MSHR for a line.
mq_req_ready        1       miss   Accepted (an MSHR holds the line or a free one
                                   was allocated this cycle).
mq_req_line         34      ic     Physical line address, PA[39:6].
mq_req_prefetch     1       ic     Prefetch (else demand).
mq_req_priv         2       ic     Privilege level, for ARPROT.
mq_req_id           3       miss   MSHR that holds the line (same cycle).
mq_done_valid       1       miss   MSHR mq_done_id has finished: its line is written,
                                   or it ended with an error, or it was barred.
mq_done_id          3       miss
mq_done_err         1       miss   The burst ended with SLVERR or DECERR.
mq_fill_valid       1       miss   A half line is ready to be written.
mq_fill_ready       1       ic     It is written this cycle.
mq_fill_id          3       miss
mq_fill_line        34      miss
mq_fill_half        1       miss   Which 32-byte half (its parity).
mq_fill_data        256     miss
mq_fill_wait4       1       miss   The half has waited four cycles.
=================== ======= ====== =================================================

A half is offered only after the last beat of its burst has arrived without
an error, and the offer is held until ``mq_fill_ready`` or until a FENCE.I
withdraws it. ``mq_fill_wait4`` counts from the first cycle of the offer. A
request that joins an MSHR in the cycle of its done pulse gets a second done
pulse in the next cycle. A prefetch request may be withdrawn before it is
accepted; a demand request is held until accepted, except that a restart or
a kill of its access withdraws it. ``ic_uc_inv_valid`` reports
evictions only; a FENCE.I clear sends no notices, because the micro-op cache
is cleared by the same flush.

In a cycle with ``fetch_ic_kill`` the cache drops every demand access of the
first entry (``fetch_ic_first`` set, its tail included) that it holds, in the
queue, in a waiting ITLB lookup or replay, in the pipeline stages or in the
output and skid registers, and such an access presented in that cycle. A
waiting demand MSHR request of such an access is withdrawn. Every other
access goes on untouched, and so do MSHRs and refills. A kill has no FENCE.I
effect and opens no demand-priority window, but it ends the window of the
current restart. Fetch asserts the kill in cycle 3 of a restart, and never
in cycle 1, where it would drop the new first access before its lookup
(asserted).

An override drops no demand access, tail access or block, for the reason
given under BPU to FTQ. The cache compares no FTQ indexes on its demand
path, because a tail access for a straddler that its entry turned out not
to have can wait for a refill while its entry commits and the FTQ moves on
by more than 32 entries, and an index distance would then alias. The
prefetcher drops the entry that waits for its ITLB lookup when
(idx - ``bpu_ovr_idx``) mod 64 is 1 to 32. Translations, probes and MSHR
requests already under way are kept.

A tail access whose block lies in the page of its entry's access makes no
ITLB lookup. It takes that access's translation, or its fault. A tail in the
next page makes its own lookup. The demand side and the prefetcher can send
a lookup in cycle 0 of a restart, because the restart is kept off the
request. The response to such a lookup is not used.

A line is never held in two ways of its set (asserted). A miss that asks for
an MSHR joins the MSHR that holds its line, which stays busy until the done
pulse after the line's last write. A lookup or prefetch probe whose snapshot
of the valid bits was taken before a refill finished may miss on a line that
has just become valid, and by the time it asks, that MSHR can be gone. So a
demand miss whose own line finished its refill after the snapshot is read
again instead of asking, and a prefetch probe or request whose line finished
before its request was accepted is dropped. A demand request that is already
waiting is never withdrawn this way, because an MSHR that held its line
would have accepted it.

The victim way of an offered line is chosen, and registered, while the offer
waits, so the first half is written at the earliest in the second cycle of
its offer. A demand read, and a demand access that backpressure holds in the
tag compare stage, keep their data parity from the offered half until it has
waited four cycles (``mq_fill_wait4``). From then on the half takes its
parity from both, except in the demand-priority window after a restart (see
Latency plan), so outside that window every half is written by the fifth
cycle of its offer. A held access that loses its parity is dropped from the
tag compare stage and issued again from the access queue, together with
every access behind it. It reads the tags, valid bits and data after the
write, so when the write evicted its line, it misses and fetches the line
again.

The miss unit sees the restart bus for FENCE.I, after which every MSHR that
has not finished writing is barred: its burst completes, no half of it is
offered, and its done pulse is sent with ``mq_done_err`` clear. The cache
writes the second half of a line into the way of its first half. The line becomes valid when both halves
are written. A clear in the same cycle as a write wins.

Trace points
------------

The transaction-level reference model follows the design through monitors
bound to ``af_bpu`` and ``af_uop_cache``. A monitor reads only the units'
ports and the signals below, each named as here inside its unit and valid
in the cycle stated.

=============================== ======= ==========================================================
Signal (unit)                   Width   Meaning
=============================== ======= ==========================================================
l0_wr_valid (af_bpu)            2       An L0 write takes effect at the end of this cycle. Bit 0
                                        is the update port, bit 1 the P2 port (zero today).
l0_wr_idx (af_bpu)              2 x 6   The entry written.
l0_wr_alloc (af_bpu)            2       The write allocates a victim (else overwrites a hit).
uc_lk_valid (af_uop_cache)      2       A lookup reaches its compare in this cycle (result
                                        cycle). Its hit updates the replacement state.
uc_lk_pc (af_uop_cache)         2 x P   Its block and key start (after the spill rule).
uc_lk_end_off (af_uop_cache)    2 x 4   Its requested end.
uc_lk_priv (af_uop_cache)       2       Privilege level of the lookups.
uc_lk_hit (af_uop_cache)        2       It hit.
uc_lk_way (af_uop_cache)        2 x 3   First way of the hit entry.
uc_fill_valid (af_uop_cache)    1       A fill is written at the end of this cycle.
uc_fill_pc (af_uop_cache)       P       Its block and key start.
uc_fill_end_off (af_uop_cache)  4       Its end offset.
uc_fill_count (af_uop_cache)    4       Its micro-op count, 1 to 12.
uc_fill_priv (af_uop_cache)     2       Its privilege level.
uc_fill_ic_way (af_uop_cache)   3       Its instruction cache way.
uc_fill_way (af_uop_cache)      2 x 3   First and second way chosen (the second is valid for
                                        a fill of more than six micro-ops).
uc_fill_drop (af_uop_cache)     1       A complete fill left the buffer without being written.
=============================== ======= ==========================================================

Invalidations, clears and restarts are read from the ports of
``af_uop_cache``.

Build options and registers
---------------------------

``UOP_CACHE_EN``, ``DUAL_TAKEN_EN`` and ``COARSE_REPLACE_EN`` remove the
micro-op cache with its fill buffer and replacement, the L0 second port, and
the escape-point controller (leaving plain LRU) from the RTL. The CTRL bits
are decoded by ``af_regs`` and go to the units as ``ctrl_uc_dis``,
``ctrl_dual_dis``, ``ctrl_coarse_dis`` and ``ctrl_pf_dis``. Each takes effect
at the unit's next lookup.
