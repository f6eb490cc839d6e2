Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and saw only the requirements and the plan. They worked concrete cases
through the plan and reported the faults that they could show. A second review
of the plan added five cases (S1 to S5). The table keeps each failing case, its
severity, the change made and the test or run that covers it. A row whose test
does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - R1
     - With one commit per cycle, and an entry freed only after its training
       update, prediction falls to about one block per cycle once the FTQ is
       full. A redirect on the youngest entry of a full FTQ then waits for the
       oldest entry to retire and misses the restart latency.
     - high
     - Two commit records per cycle. Each moves its update into an update
       queue and frees its entry at once. Predictor writes only on change and
       in idle bank cycles. Two entries are kept free for a restart.
     - FTQ unit testbench (``make test-ftq``: full FTQ, redirect on the
       youngest entry) and the ``perf_taken`` measurement (2.00 taken
       predictions per cycle, ``make test``).
   * - R2
     - A loop of one block makes pairs of equal parity, so a split rule gives
       only one taken prediction and six micro-ops per cycle.
     - high
     - A pair of the same block twice is kept. Both blocks use the history at
       the pair's start, so every banked table serves both with one read.
     - The prediction checker asserts the pair rule, one-block loops
       included, in every run of ``make test``, programs ``l0_loops`` and
       ``uc_bank_busy``, and kernel ``oneblock`` of the ``perf_uops``
       measurement.
   * - R3
     - Output groups limited to two FTQ entries give 6.75 micro-ops per cycle
       on a nine-instruction loop that starts at byte 24.
     - high
     - An output group spans up to four FTQ entries, each with its own entry
       fields.
     - Queue unit testbench (``make test-uq``, four-entry drain) and kernel
       ``nine24`` of the ``perf_uops`` measurement (``make test``).
   * - R4
     - A redirect to a 4-byte instruction at halfword 15 while a refill waits:
       the tail read loses to the refill and reaches rename in cycle 9 or
       later.
     - high
     - After a restart, demand reads win over refill writes until the first
       entry and its tail are read. A refill writes each half when demand
       leaves that parity idle. The tail access is issued in cycle 2.
     - Top-level programs ``straddle`` and ``redirect_refill`` and every
       harsh run, which holds restarts until a refill's last beat. The suite
       prints the worst restart latency (``make top-test``). The instruction
       cache unit testbench (``make test-icache``, case ``first_window``)
       checks that the window stays open across an ITLB miss on the first
       access, tail included.
   * - R5
     - P2 (about 3.2 ns) and the P1 loop (about 2.55 ns) miss the 2.5 ns
       clock.
     - high
     - P2 compares every candidate target with the L0 in parallel and ends in
       a register read by P1. Links are cleared when their target entry is
       replaced, and in steady state port 1 follows the previous link.
     - ``make synth``, before layout with ideal wires: the P1 loop back into
       the prediction registers has -40 ps of slack through the compare of
       all blocks and 332 ps from the link register. The layout estimate,
       which buffers the PC register's fan-out, meets the clock. P2 has no
       predictor tables yet.
   * - R6
     - An override of entry k while block k+1 of the old pair is fetched: the
       stale block is accepted under the reused index, so micro-ops are
       wrong, lost or duplicated, or the front end hangs.
     - high
     - Fetch reads an entry only after P2 passed it, except the first block
       after a restart, whose range the queue trims. Internal FTQ indexes
       carry a wrap bit that the queue checks.
     - Verified-pointer gating runs in the top-level suite and in the FTQ
       unit testbench. Program ``ovr_first`` overrides each block of the
       first pair after a redirect on both paths, and its cover point for
       R6 (the old pair's second block already fetched) is reached.
   * - R7
     - A straddling instruction whose successor is on the other path hangs the
       decode path. A fault on the successor is reported on the wrong
       instruction. A spilling micro-op cache block leaves its successor
       starting at halfword 0.
     - high
     - Each path completes its own straddler with its own tail access. The
       successor starts at halfword 1 on either path. A fault on the tail is
       reported on the straddler with the second-half flag.
     - Top-level programs ``straddle`` and ``straddle_fault`` (page fault
       and SLVERR on the tail) and ``uc_spill`` (successor on the other path,
       both ways).
   * - R8
     - FENCE.I as the last instruction of entry k: a commit record and the
       flush for k corrupt the FTQ.
     - high
     - The entry named by a flush gets no commit record, asserted. Redirect
       and flush indexes are asserted to lie in the live range.
     - FTQ unit testbench (flush with records for older entries in the same
       cycle) and the FTQ checker in every run.
   * - R9
     - A complete fill or a full MSHR buffer writes after the one-cycle clear
       of FENCE.I, so old code hits after FENCE.I.
     - high
     - A FENCE.I clear drops every unwritten fill. FENCE.I bars every MSHR
       that has not written its line. A clear wins over a write in the same
       cycle.
     - Instruction cache unit testbench (``make test-icache``: FENCE.I with
       a full line buffer and with a half written) and the top-level programs
       ``fencei`` and ``fencei_live``.
   * - R10
     - A satp write without SFENCE.VMA between two processes at one virtual
       address lets the micro-op cache serve the old process. xRET changes
       privilege without a flush.
     - high
     - A translation-change flush for SFENCE.VMA and every satp or PMP
       write clears the micro-op cache. Traps and xRET are flushes that carry
       the new privilege, and entries are tagged with it.
     - Top-level programs ``satp`` and ``uc_priv`` (two address spaces at
       one virtual address, machine, supervisor and user code at one address,
       with the micro-op cache on).
   * - R11
     - Reference-model sequences are not exact: an eviction while a fill of
       that line waits, same-cycle read and write of a predictor row, override
       and retire writes to the L0 in one cycle, two L0 entries of one block.
     - medium
     - Invalidation drops matching waiting fills. A lookup in the cycle of a
       write sees the old row. An override write beats an update write. One L0
       entry per block, asserted. The model follows a monitored trace.
     - Prediction and micro-op cache reference models, which follow every
       top-level run; L0 unit testbench (``make test-l0``); micro-op cache
       unit testbench (``make test-uc``, invalidation racing a waiting
       fill).
   * - R12
     - Instruction cache and micro-op cache tags in flops break the rule that
       arrays over 4,096 bits are macros.
     - medium
     - Instruction cache tags in eight 64 x 64 register files. Micro-op cache
       tags in sixteen 32 x 46 register files. Valid bits stay in flops.
     - ``make synth`` lists eight 64 x 64 register files and sixteen
       64 x 256 RAMs in the instruction cache, and sixteen 32 x 46 register
       files and forty-eight 64 x 256 RAMs in the micro-op cache.
   * - S1
     - A linked L0 entry followed without a tag compare gives a block the
       exit of another, ending an entry inside a 4-byte instruction. The
       second half is decoded as an instruction and nothing corrects it.
     - high
     - Port 2 compares the linked entry's block with the target. The queue
       checks every continuing entry's start against the end of the previous
       entry's last micro-op, on both paths, and restarts a failing entry at
       that address (design specification, Entry boundary check). The check
       sits in the queue rather than in predecode because only the queue
       sees both paths in FTQ order.
     - The L0 checker asserts port 2's compare and the block of every link
       in every run of ``make test``; the L0 unit testbench (``make
       test-l0``, link tag mismatch); the queue unit testbench (``make
       test-uq``, boundary cases); top-level program ``l0_stale``.
   * - S2
     - An illegal instruction beyond an overridden block end stops the decode
       path although the queue trims it away. The back end sees no exception
       and the core hangs.
     - high
     - Only the queue stops on an exception, after trimming, so a trimmed
       micro-op cannot stop the path.
     - Queue unit testbench: a tagged micro-op beyond the entry end is
       trimmed and the queue goes on, one inside the range stops it until a
       restart. The top-level override case needs the main predictor, not
       built yet.
   * - S3
     - With 30 live entries P1 writes another pair. A redirect on the youngest
       entry then writes its restart pair over the two oldest live entries.
     - high
     - Ordinary pairs need four free entries, so two stay free for a restart.
       A restart waits while fewer than two are free.
     - FTQ unit testbench (full FTQ, repeated redirects on the youngest
       entry).
   * - S4
     - With the update queue full, commits continue at two per cycle while
       updates drain at one, and records are lost.
     - high
     - A slot of the update queue is reserved for every live FTQ entry, so a
       pair is written only while the free slots cover the live entries and
       the pair.
     - FTQ unit testbench (update queue stalled under commits at two per
       cycle, every record drained and compared).
   * - S5
     - A loop of one block keeps its bank busy every cycle, so its own
       micro-op cache fill is never written.
     - medium
     - A fill that has waited four cycles takes its bank ahead of lookups,
       except the first lookup after a restart.
     - Micro-op cache smoke test (``make test-uc-smoke``): a fill of the bank
       that a one-block loop reads every cycle is written while the loop
       runs. The micro-op cache unit testbench (``make test-uc``, case
       conflict) bounds the wait of every fill under such a loop. Not yet
       run at the top level.

Review of the L0, micro-op cache and path switch
------------------------------------------------

The sections on prediction, the micro-op cache, the path switch and the entry
boundary check were reviewed in the same way before their RTL was written.
The rows below keep the faults found and the changes made to the
specification.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - N1
     - A spilling micro-op cache entry hit with a smaller requested end, or a
       first access read to offset 15 past its real end, makes the next
       block start at halfword 1 although the branch skipped the straddler.
     - high
     - A hit reports spill only when its requested end is 15. Predecode
       takes the first entry's real end from fetch. A successor starts at the
       larger of its start offset and 1.
     - Top-level programs ``uc_spill`` and ``straddle`` on every build.
   * - N2
     - The kill in cycle 2 drops an access of the entry after the first,
       and the queue waits for it forever.
     - high
     - The kill drops only the first entry's accesses, and no later entry
       is sent to a path before the first entry's result.
     - Instruction cache unit testbench (kill cases) and the top-level
       suite.
   * - N3
     - The micro-op cache offers entries k+1 and k+3 as a pair while k+2 is
       on the decode path, and the queue can take neither.
     - high
     - A pair is offered only when its indexes are consecutive.
     - Micro-op cache unit testbench and the top-level suite.
   * - N4
     - The boundary check's redirect names an entry that commit has already
       freed.
     - high
     - The check raises a trap flush of the failing entry, which is still
       live.
     - Queue unit testbench (boundary cases).
   * - N5
     - CTRL bit 0 set and cleared while an entry's groups arrive leaves a
       fill with a gap.
     - high
     - A fill that lost a group to the bit is dropped.
     - Top-level program ``uc_switch`` (CTRL toggled in mid-loop).
   * - N6
     - After a fetch fault the boundary check restarts the path again and
       again until the trap flush.
     - medium
     - No check while the queue is stopped after an exception.
     - Top-level programs ``traps`` and ``straddle_fault``.
   * - N7
     - A spilling entry and its successor are looked up in one cycle, so
       the successor always misses.
     - medium
     - The second lookup of the cycle is compared with key start 1 when the
       first hits with spill.
     - Micro-op cache unit testbench (spilling pair).
   * - N8
     - After a refused FTQ write, port 1 follows a link that no longer
       belongs to P1's PC and misses a block that the L0 holds.
     - medium
     - P1's state, its link included, advances only on an FTQ write, and
       the link is not followed after an L0 write.
     - Prediction reference model in every top-level run, L0 unit
       testbench.
   * - N9
     - A straddling taken exit at halfword 15 hashes halfword 14 into the
       history.
     - medium
     - The trained hw_len is clipped to the block, so the exit PC is its
       own first halfword.
     - Prediction reference model (history checkpoints compared).
   * - N10
     - Victim choice within one fill, and the order of two hits of one
       cycle, are not defined, so the model's victims can differ.
     - medium
     - Ways freed by the fill count as invalid, and hits apply in lookup
       order.
     - Micro-op cache reference model in every top-level run.
   * - N11
     - An eviction notice misses a fill that is still being collected, so
       an entry outlives its line.
     - medium
     - The notice drops complete and collecting fills of its line. Every
       stage from the instruction cache's tag compare to decode marks a
       block or group of the notice's line, and the fill buffer drops the
       entry of a marked group.
     - Micro-op cache unit testbench (notice racing a fill), the micro-op
       cache smoke test (a marked group), and the micro-op cache checker,
       which asserts in every run that no valid entry names a notice's line
       two cycles after it.
   * - N12
     - The escape-point hit counters have no width, so the winner depends
       on the implementation.
     - medium
     - 16-bit saturating counters.
     - Micro-op cache unit testbench (controller cases).
   * - N13
     - A fill write and a lookup's read of one bank in one cycle have no
       stated order.
     - medium
     - Every effect is timed against the lookup's result cycle, and no fill
       is written in a cycle in which a lookup of its bank is taken.
     - Micro-op cache reference model in every top-level run.
   * - N14
     - Reset value of the hit bits, and the STATUS epoch field against
       large HOLD_EPOCHS, are not stated.
     - low
     - Hit bits reset to 0. HOLD_EPOCHS is at most 256.
     - Specification only.

Review of the changes made during design
----------------------------------------

The rules that the unit designs added or changed (fetch control's rings and
stop rule, the queue's decode handshake and pair rule, the cache's fill
pipeline, the instruction cache's tail translation, kill and refill window,
and the L0's two writes in a cycle) were reviewed again in the same way. The
rows below keep the findings.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - M1
     - An override of the first entry after a restart that shortens it below
       offset 15 leaves fetch and predecode treating it as a spilling entry,
       so the next block starts at halfword 1 and its first instruction is
       lost.
     - high
     - Fetch control takes the new end for the entry and
       ``fetch_first_end_off``, drops a waiting tail access and the spill
       state, and predecode drops the carry, when the new end is below 15
       (design specification, First entry after a restart).
     - Predecode unit testbench (``make test-predecode``, override cases),
       program ``ovr_first`` and the first-entry override cover points of
       the top-level suite.
   * - M2
     - An entry with no micro-op after a straddler (a stale L0 exit at
       offset 0) passes the boundary check, hides its taken exit and is never
       freed at commit, so the FTQ hangs.
     - high
     - The boundary check fails an entry whose end offset is below its first
       halfword, and restarts it at the address after the previous entry.
     - Queue unit testbench (``make test-uq``, case
       ``empty_after_straddler``).
   * - M3
     - An override of an entry whose micro-ops the queue has already written
       changes its exit after the back end has seen the old one, and no
       redirect follows.
     - high
     - Fetch reads only entries that P2 passed. P2 decides the first entry
       after a restart in cycle 2, its override reaches the queue in cycle 3,
       and the queue trims that entry's micro-ops beyond the new end, also in
       the override's cycle.
     - Queue unit testbench (``make test-uq``, override cases) and program
       ``ovr_first`` (S2: an illegal encoding beyond the new end).
   * - M4
     - The order in which the queue advances its expected entry against a
       same-cycle offer is not stated. No failing case was found.
     - none
     - None.
     - None.
   * - M5
     - Fetch never looks an entry up together with an entry that ends at
       offset 15 in the block before it, so a resident three-block loop runs
       at 6.67 micro-ops per cycle.
     - high
     - None yet. The fix needs the cache to withhold lookup 1's hit when
       lookup 0 misses, and was not made in this release.
     - Kernel ``threeblock`` of the ``perf_uops`` measurement, listed as a
       known issue.
   * - M6
     - With a two- or three-cycle ITLB, a restart on an instruction cache hit
       reaches rename in cycle 9 or 10.
     - high
     - None yet. Sending the first access's ITLB request in cycle 0 from the
       restart target would gain one cycle, at the cost of a late input on
       the ITLB port.
     - itlb2 and itlb3 builds of the top-level suite, listed as a known
       issue.
   * - M7
     - A decode group taken in the cycle of a FENCE.I flush could complete a
       fill after the flush, so old code could hit later.
     - high
     - The fill buffer takes no group in a cycle with ``rs_valid`` (the RTL
       already did so); the specification now states it.
     - Top-level program ``uc_fencei`` and the micro-op cache reference
       model.
   * - M8
     - A kill in the cycle of a new restart could end the new restart's
       refill priority window.
     - high
     - The instruction cache opens the window on the restart after any kill
       of the same cycle, so the restart wins; the specification now states
       it.
     - No test aims at the coincidence. The prediction and fetch testbench
       saw ten or more such cycles per seed before the rule changed.
   * - M9
     - Entries sent to the decode path without a lookup were not counted by
       the stop rule, so the decode path's queue of four could overflow.
     - medium
     - Reading the design showed that they are counted from the next cycle.
       The rule is now stated and asserted in the fetch checker.
     - Fetch checker in every run.
   * - M10
     - Whether the hits of the cycle of an epoch's three-quarter fill count,
       and when a register read samples STATUS, were not stated.
     - medium
     - Hits count when the fills written before their cycle make up three
       quarters of the epoch. A read returns STATUS of the cycle in which it
       is accepted.
     - Micro-op cache reference model and unit testbench.
   * - M11
     - The stated fill wait bound was wrong when older fills of the same set
       or an epoch change delay the choice.
     - low
     - The fill sequence text in Replacement was rewritten with the waits.
     - Micro-op cache unit testbench (fill cases).

Review of the main predictors and P2
------------------------------------

The sections on the main predictors, P2, the first entry after a restart,
the return stack, table training and the clear walk were reviewed in the same
way while their RTL was written. The rows below keep the faults found and the
changes made. Rows Q14 and Q15 were found by the top-level suite, not by
the review, and each changed a rule of these sections.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - Q1
     - A redirect rewrites an entry's exit while its QUIET bit stays set, so
       its record matches itself and is never trained. A compressed back
       edge that the BTB never holds is then overridden on every pass.
     - high
     - A redirect clears the entry's QUIET bit.
     - The prediction check compares the QUIET bit and the skip decision of
       every update record with the reference model in every top-level
       run.
   * - Q2
     - P1 may not write in the first cycle after a restart (a forced
       training write, or the update-queue bound), so the override of the
       first entry comes after the queue has taken it.
     - high
     - No training takes a bank in the first P1 cycle after a restart or in
       an override cycle, and an ordinary write keeps two update-queue slots
       free for the restart pair.
     - The fetch checker asserts that no override comes in cycles 1 and 2
       of a restart, in every top-level run. FTQ unit testbench
       (``make test-ftq``).
   * - Q3
     - When P1 cannot write in an override's cycle, its state stays on the
       discarded path.
     - high
     - An override loads P1's PC, history and return stack at the end of P2
       whether or not P1 writes next.
     - Prediction check in every top-level run.
   * - Q4
     - A restore that ignores P1's operations in the override's cycle loses
       the push of the pair written after the override.
     - high
     - The override's restore is made at the end of the P2 cycle, in place
       of P1's operations of that cycle, which belong to discarded entries.
     - Prediction check (``ras_fix`` in the P2 cycle, checkpoints of every
       entry) and the return-stack unit testbench (``make test-ras``).
   * - Q5
     - A call predicted as a jump with the right target gets no redirect,
       and a committed stack that follows the resolved kind frees a slot
       that was never pushed.
     - medium
     - The committed stack and the slot frees follow the FTQ's exit of each
       record.
     - Prediction check in every top-level run.
   * - Q6
     - A call that straddles a block end is pushed with the address of the
       next block's first halfword, because the L0 keeps the clipped length.
     - medium
     - None in this release. Listed as a known issue.
     - None.
   * - Q7
     - QUIET for a decision without exit contradicted the definition of the
       bit.
     - medium
     - The bit is defined by the skip rule that uses it.
     - Specification text.
   * - Q8
     - After a return whose return-stack target differs from the stored
       target, port 1 followed a link made for the stored target.
     - medium
     - Port 1 compares all blocks after such a return.
     - Prediction check in every top-level run.
   * - Q9
     - A flush during the clear walk started fetch long before P1 could
       write the entry.
     - medium
     - The restart bus is held during the walk. The walk ends with one
       restart to the last flush's target, or to ``reset_pc``.
     - Program ``boot_walk``: flushes during the walk and in the first cycle
       after it.
   * - Q10
     - Whether an override keeps P1's metadata fields was not stated.
     - medium
     - An override keeps the L0 and history fields and replaces QUIET.
     - Prediction check of every override's metadata.
   * - Q11
     - After a restart the fetch pointer is one above the verified pointer,
       which a plain six-bit difference reads as 63 entries.
     - low
     - The readable count uses the difference only from 1 to 32.
     - FTQ unit testbench (``make test-ftq``).
   * - Q12
     - An override could leave the prefetch pointer beyond the new tail.
     - low
     - The prefetch pointer is moved back to the overridden index plus one.
     - FTQ unit testbench (``make test-ftq``).
   * - Q13
     - Every first training of a direct jump or call allocated an
       indirect-table row and evicted indirect targets.
     - low
     - Only branches whose BTB target moved, and indirect jumps that the
       BTB does not hold, allocate.
     - Prediction check of every indirect-table write.
   * - Q14
     - A tail access whose entry had already ended waited for a refill while
       the FTQ moved on by more than 32 entries. The six-bit age compare then
       took it for younger than an override, and the instruction cache
       dropped the older accesses behind it, so the front end hung.
     - high
     - Fetch reads only entries that P2 has passed, so no demand access is
       ever younger than an override, and the instruction cache's demand
       path ignores overrides. Its prefetcher still drops younger prefetches.
     - Instruction cache unit testbench (``make test-icache``): tails left
       waiting more than 32 entries behind an override. Program
       ``uc_evict`` in the top-level suite.
   * - Q15
     - The queue's entry boundary check restarts a failing entry through an
       internal trap flush, and the queue emptied itself on it. A group of
       an older, live entry waiting at the lanes was taken back and its
       micro-ops were lost, against the lanes' stability rule.
     - high
     - A port redirect or flush empties the queue. The internal restart
       keeps the queue and the lanes and only sets the queue to expect the
       failing entry next, whose micro-ops it does not write.
     - Queue unit testbench (``make test-uq``: about 280 internal
       restarts a seed, whose model keeps the queued micro-ops across them)
       and the port checker's stability assertion in every top-level run.
       Program ``l0_stale`` in the no_dual build reached the case.

Review of the restructured P1 loop
----------------------------------

The P1 loop was restructured for timing, and its new rules (Prediction:
Lookup, P1 loop and Training, and Return stack) were reviewed in the same
way. These rules are a compare of all blocks that writes one entry, port 2
read at a registered index, L0 write requests compared in one cycle and
written at the end of the next, and return-stack restores held for one cycle.
The cases worked through were restarts, flushes and overrides in the cycle of
a held restore or of a pending L0 write, two requests to one block in
consecutive cycles, a request whose victim is the entry that P1 follows, a
link to an entry that the pending write replaces, full and empty return
stacks, and pairs of equal parity after a compare cycle. None of them breaks
the rule of one entry per block, the block compare of port 2 or an exact
return-stack restore.

The taken-per-cycle and restart budgets still hold. In a loop that the L0
holds, every cycle follows a link and writes a pair, so the rate is 2.0 taken
predictions per cycle until a restart, an override or an L0 write. The compare
cycle after a restart or an L0 write costs one entry, so the 1.8 target allows
one of them every five cycles, and an override costs about four entries (T1).
A loop that has settled has none of them. The restart limits are unchanged,
because P1 still runs on the target in cycle 1 with the held restore applied,
and fetch control starts the first block in that cycle without the FTQ. With
these rules the ``perf_taken`` run of ``make top-test-default`` measured 2.00
taken predictions per cycle with no override, and the worst restarts of that
suite took 5 cycles on a micro-op cache hit and 8 on an instruction cache hit.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - T1
     - An override costs its bubble and two single-block cycles, where the
       P1 loop section states one: the override's own compare cycle, and the
       cycle after its L0 write, which lands at the end of the cycle after
       the override. In a loop of two blocks A and C whose L0 entry of A
       holds another exit than P2's decision, P1 compares all blocks at C in
       the override's cycle and follows C's link in the next one, where it
       reads the old entry of A because P2's write lands only at the end of
       that cycle. P2 then overrides A a second time. With the one-cycle
       write rule the second override did not happen.
     - low
     - None. The cost falls once for each change of an L0 entry, which in
       most loops happens only while they settle (T5 is a block whose entry
       changes on most passes), and the loop of the 1.8 target has no
       override once it has settled. Passing P2's pending write to port 1
       would lengthen the P1 loop.
     - Not covered. No test counts repeated overrides. The prediction check
       compares every override with the model, which follows the rule.
   * - T2
     - A block that ends in a 4-byte instruction at offset 14 and whose L0
       entry exits taken at a branch that P2 predicts not taken. P2's write
       gives the fall-through entry hw_len 1, and the next update record of
       the block gives it the record's hw_len 2, which counts as a change.
       Every such override is therefore followed by a second L0 write, and
       the cycle after it compares all blocks, although hw_len is not used
       for a fall-through entry.
     - low
     - None yet. Leaving hw_len out of the change test of a fall-through
       entry, in the RTL and the model, would remove the write.
     - Not covered.
   * - T3
     - Restores in consecutive cycles, each presented while the one before
       is held, with the call of the restored top committing in the cycle of
       the second restore, on an empty stack and on a wrapped stack with 39
       entries live. No failing case was found.
     - none
     - None.
     - Return-stack unit testbench (``make test-ras``, case
       ``restore_chain``).
   * - T4
     - After a compare of all blocks, port 2 of the next cycle reads at the
       link of the hit's link, which the L0 unit testbench checked only after
       a read by index. No failing case was found.
     - none
     - None.
     - L0 unit testbench (``make test-l0``), which now checks
       ``l0_e1_next_link`` after every compare hit whose links are valid.
   * - T5
     - The ``physics`` kernel of the ``perf_uops`` measurement, whose first
       block holds a taken branch at offset 8 and falls through from the
       branch's target at offset 12, so that the update records and P2
       rewrite the block's one L0 entry on most passes. It ran at 3.43
       micro-ops per cycle in ``make top-test-default``, where it ran at 6.00
       before the restructure, and the whole ``perf_uops`` run made 206
       overrides and 848 L0 writes. Under the
       new rules each of these writes is followed by a compare cycle that
       writes one entry, and P1 can read the block's entry in the cycle
       before a pending write lands (T1). Which of the two causes most of the
       loss was not traced.
     - medium
     - None yet. The kernel already missed the 7.0 target with one L0 entry
       per block.
     - Kernel ``physics`` of the ``perf_uops`` measurement, a known issue
       (``uop-rate:physics``).
   * - T6
     - A later change writes each return-stack slot one cycle after the push
       that makes it, and reads the pool through the pending writes. The
       cases worked through were a pop or a pair in the cycle after the push,
       a slot freed in the cycle in which a pending write links to it, a
       held restore whose top or whose push meets a pending write, and the
       two pushes of a pair. The rule that the order of operations is
       unchanged covers each of them, provided that a free also clears the
       link of a pending write. No failing case was found.
     - none
     - None.
     - Return-stack unit testbench (``make test-ras``), which compares the
       checkpoint and both top addresses in every cycle with a model that
       writes at once, and passed on the RTL with the delayed writes.

Review of kept fills, refill priority and next_off
--------------------------------------------------

Three rules were changed to mend the faults U1 to U3, and the changed sections
were reviewed in the same way, from the specification alone and without
running the design or the suite. They are Fills and Replacement of the
micro-op cache, the refill write priority of the instruction cache with the
Latency plan's rule for when a line counts as an instruction cache hit, and
next_off in L0 entries, Training, P2 decision and Return stack. Rows U4 and
U5 are changes to a checker and to the constraints made in the same release.
Row U10 was found later by the top-level suite and narrows the override rule
of Fills. That change has not been reviewed in the same way.

For the fills, the cases worked through were a wrong-path fill whose entry's
end was later cut by an override or a redirect, fills that complete in the
cycle of a restart, of a clear and of an eviction notice, a trap flush that
changes the privilege level between completion and write, two fills of one
key and a fill of a key already present, FENCE.I with fills in flight, CTRL
bit 0 set while fills wait, a full buffer under back-to-back restarts, aged
fills at the first lookup after a restart, and the rule that every hit equals
the decode of the bytes in memory. No failing case was found. A complete
fill holds the decode of its bytes from its start to its end offset, a fused
pair cut by a lookup's end already misses, and no write can be due in the
cycle of the first lookup after a restart. Only the wording of the key is
at fault (U8).

For the refill priority, the cases were a write that evicts the held
access's own line, a held access that is a straddling tail or the first
access after a restart, an ITLB miss or fault on the reissued access, a
FENCE.I or a restart in the cycle of the drop, eviction notices and marks,
and the order of accesses reaching predecode. No failing case was found,
because the demand-priority window keeps the first entry's accesses out of
the four-cycle rule and the held access is issued again in order with those
behind it. The hit rule was recomputed (U6 and U7).

For next_off, the cases were a 4-byte call at halfword 15 and at halfword 14,
a fused auipc/jalr call ending at 15, a compressed call at 15, calls in entry
0 and entry 1 of a pair, an override and a redirect of the call's entry, the
return-stack restores and the change test of L0 writes. In each of them P1's
push, the restores and the committed stack give the same address, and P2 and
the update records write the same next_off for one exit, because the BTB
length equals the record's length. Only the wording of the Training bullet
is at fault (U9).

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 29 20

   * - ID
     - Failing case
     - Severity
     - Change
     - Test or run
   * - U1
     - Overrides and restarts dropped every complete fill, so a block reached
       only by restarts was never filled.
     - medium
     - A complete fill is kept over restarts and overrides, and only a
       FENCE.I or translation-change clear, an eviction notice of its line
       or a full buffer drops it. No fill is chosen from a restart until
       fetch presents its next lookup, so the first lookup after a restart
       is never delayed.
     - Program ``uc_dispatch`` and its check ``uc-restart``, unit cases
       ``kept_ovr`` and ``kept_rs`` (``make test-uc``), and the micro-op
       cache smoke cases (``make test-uc-smoke``).
   * - U2
     - A refill half waited as long as a demand access was held in the tag
       compare stage by backpressure, so a restart to a line that had
       arrived long before took 10 to 16 cycles.
     - high
     - A half that has waited four cycles also takes its parity from the
       held access, which is dropped and issued again from the access queue
       with every access behind it. The Latency plan states when a line
       counts as an instruction cache hit.
     - Unit case ``held_refill`` (``make test-icache``), the checker
       assertion ``a_fill_prio_write``, and program ``cold_stall``, which
       runs in the stall mode of the top-level suite.
   * - U3
     - A 4-byte call at halfword 15 pushed the next block's halfword 0 (the
       known issue of Q6).
     - medium
     - Each L0 entry stores next_off, computed from the full length when it
       is written, and P1 pushes halfword next_off of the entry's block, or
       of the next block when end_off is 15.
     - Program ``ret_straddle`` (checks ``ret:*``) and L0 unit case
       ``straddle`` (``make test-l0``).
   * - U4
     - The bound assertion ``a_reset_no_restart`` forbade redirect, commit
       and flush inputs during reset, which the interface allows and
       ignores.
     - medium
     - The assertion now checks that the restart bus and the commit records
       that the block takes stay idle during reset.
     - The mid-run reset of the top-level harness drives these inputs.
   * - U5
     - The minimum output delay of the constraints was +50 ps, which
       loosened every output hold check by 50 ps instead of tightening it.
     - medium
     - The minimum output delay is -50 ps.
     - ``make pnr``, whose report fails a layout whose output hold path
       lacks the margin.
   * - U6
     - The hit rule places the first access's tag read in cycle
       ``ITLB_LATENCY``, but the Latency plan reads tags and data in cycle 2
       with ``ITLB_LATENCY`` 1, which is cycle ``ITLB_LATENCY`` + 1. With
       ``ITLB_LATENCY`` 1, a last beat in cycle -10 and no other half
       waiting, the first half is offered in cycle -8 and written by cycle
       -4, and the second is offered in cycle -3 and written by cycle 1,
       when no demand read is made. The tag read in cycle 2 hits, but the
       rule (11 cycles) does not count the restart. No limit is broken.
     - low
     - The rule keeps its figure, which is a sufficient condition, and now
       says that it leaves one cycle of margin before the tag read in cycle
       1 + ``ITLB_LATENCY``.
     - Not covered (see U7).
   * - U7
     - The suite's restart check does not follow the hit rule. Its L2 model
       counts a line as present 24 cycles after its last beat, whatever
       halves are ahead of it and whatever restart came while they waited.
       Eight lines whose bursts end together while rename holds the lanes
       put up to fourteen halves ahead of the last one, which the rule
       counts as a hit only after 81 cycles, so a redirect to it 24 cycles
       after its last beat is judged against the limit of 8 although the
       line may not be written yet. Restarts to lines whose last beat came
       11 to 23 cycles earlier are hits by the rule and are not judged.
     - low
     - None yet.
     - The restart latency check of the top-level suite (``make test``),
       once it classifies restarts by the rule.
   * - U8
     - Fills now names a fill's key as (block, start_off, priv), where
       Entries defines the key as block and start_off, and a fill of a key
       already present first invalidates the present entry. When machine
       and user code at one virtual block and start offset are filled one
       after the other, Entries' key makes the user fill invalidate the
       machine entry and reuse its ways, so the next machine-level lookup
       misses. With the key of Fills both entries stay and it hits. The
       reference model's hit and victim sequences depend on the reading.
     - low
     - Fills now says that a fill invalidates a present entry of the same
       block and start_off whatever its priv, which is what the reference
       model does, and that a hit needs the lookup's level (Lookup).
     - Program ``uc_priv`` with the micro-op cache reference model, provided
       that it fills one key at two levels, which was not checked.
   * - U9
     - The Training bullet sets hw_len to the clipped length and then writes
       next_off = (off + hw_len) modulo 16. Read in order, it gives a 4-byte
       call at halfword 15 next_off 0, which is the fault of U3. Only the
       example in the same bullet (next_off 1) shows that the record's full
       length is meant. P2 decision names the full length n and is clear.
     - low
     - The Training bullet names the record's exit length n and forms
       end_off and next_off from it.
     - L0 unit case ``straddle`` (``make test-l0``) and program
       ``ret_straddle``.
   * - U10
     - After U1, every group that the queue took in an override's cycle was
       still lost, and every fill being collected was still spoiled, also
       for an entry older than the overridden one. In the ``ITLB_LATENCY=2``
       build the only group of ``uc_dispatch``'s block b1 after its first
       restart met P2's override of a younger entry, so the fill was lost
       and the second restart to b1 missed in the micro-op cache.
     - medium
     - An override loses groups and spoils collected fills only of the
       overridden entry and younger ones, judged by FTQ order on the six-bit
       pointers (Micro-op cache, Fills).
     - Micro-op cache unit case ``older_ovr`` (``make test-uc``) and check
       ``uc-restart:b1`` of ``uc_dispatch`` in the itlb2 suite
       (``make test``).
