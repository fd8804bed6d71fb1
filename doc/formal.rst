==========================
Villach-TNR Formal Proofs
==========================

1 Design
========

Five small units are proved with SymbiYosys at small or shipped sizes: the
flop FIFO, the DMA burst splitter, the DMA arbiter, the DMA outstanding burst
pool and the slot ring of the sequencer. Each proof reads the unit's own RTL
through the slang front end of Yosys and places it in a property wrapper in
``dv/formal/``. The wrapper holds a reference model written from the unit's
contract, the input contracts as assumptions, and the properties.

The proof engines take only immediate assertions or single-expression
assertions, so every property is written twice in its wrapper. The proof form
(``ifdef FORMAL``) uses immediate assertions. The simulation form uses the same
expressions as concurrent assertions and is run by the testbench
``tb_formal_props`` of section 5. Note that the slang front end defines
``SYNTHESIS``, so the concurrent assertions inside the RTL files take no part
in the proofs. They are run in simulation only.

``make formal`` runs every proof task and prints a table from
``build/formal/summary.txt``. It fails when a tool is missing, when a task
fails, is undecided or times out (120 s a task), and when a task has no result.

2 Method
========

Properties named ``f_`` are the claims of this page. Properties named ``h_``
are induction helpers that tie the reference model to the unit's registers.
Helpers are proved like any other assertion, and a failing helper fails the
task.

Order through the FIFO is shown with a tracked token. At any push the proof
may choose to track the entry, records its data and the number of entries
ahead of it, and counts that number down at each pop. When it reaches the
head, the popped data must equal the recorded data. Because the choice is
free, this holds for every entry, so no entry is lost, duplicated or
reordered.

The splitter is checked against a model of the request in progress (next beat
address, beats left, side field). The arbiter is checked with one counter per
requester of the takes won by others while it keeps asking. The pool and the
slot ring are checked against their own counts of issued and finished bursts
and of acknowledged rows.

Two proof kinds are used. k-induction (smtbmc) proves a property for every
reachable state when both its base case and its induction step of depth k
pass. PDR (abc pdr) proves it for every reachable state without a depth.
Cover tasks show that the wrappers reach their interesting states, and the
depth of each cover task is given in section 3.

3 Results
=========

The table below gives each proof task, as measured by ``make formal`` on the
shared eight-core machine with two tasks at a time. Times are wall-clock
seconds of the task.

======================= ============================== ================= ====== =======
Task                    Unit and size                  Kind              Result Seconds
======================= ============================== ================= ====== =======
fifo_prove_d1           vtnr_fifo, WIDTH 4, DEPTH 1    k-induction, k 4  PASS   1
fifo_prove_d3           vtnr_fifo, WIDTH 4, DEPTH 3    k-induction, k 4  PASS   2
fifo_prove_d4           vtnr_fifo, WIDTH 4, DEPTH 4    k-induction, k 4  PASS   2
fifo_cover_d3           vtnr_fifo, DEPTH 3             cover, depth 16   PASS   2
dma_split_prove         vtnr_dma_split, SIDE_W 2       k-induction, k 4  PASS   1
dma_split_cover         vtnr_dma_split, SIDE_W 2       cover, depth 20   PASS   1
dma_arb_prove_n3        vtnr_dma_arb, N 3              PDR               PASS   1
dma_arb_prove_n4        vtnr_dma_arb, N 4              PDR               PASS   1
dma_arb_prove_n6        vtnr_dma_arb, N 6 (read DMA)   PDR               PASS   2
dma_arb_cover_n6        vtnr_dma_arb, N 6              cover, depth 12   PASS   1
dma_pool_prove_small    vtnr_dma_pool, small pool      k-induction, k 4  PASS   3
dma_pool_prove_write    vtnr_dma_pool, write DMA pool  k-induction, k 4  PASS   5
dma_pool_prove_read     vtnr_dma_pool, read DMA pool   k-induction, k 4  PASS   36
dma_pool_cover_small    vtnr_dma_pool, small pool      cover, depth 12   PASS   3
seq_slots_prove         vtnr_seq_slots, 6 slots        k-induction, k 3  PASS   3
seq_slots_cover         vtnr_seq_slots, 6 slots        cover, depth 10   PASS   12
======================= ============================== ================= ====== =======

The splitter and the slot ring have no size parameters of their own and are
proved at the package sizes (40-bit addresses, 4 KB pages, requests of 1 to
256 beats, 6 slots, 10-bit block rows). The three pools are listed below.

========== ========= ===== =============== ===============
Pool       Requester Total Reserve         Cap
========== ========= ===== =============== ===============
small      3         5     1, 0, 2         3, 2, 4
write DMA  3         16    2 each          8 each
read DMA   6         32    2 each          16 each
========== ========= ===== =============== ===============

4 Properties
============

4.1 FIFO
--------

The FIFO properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_count_model    ``o_count`` equals pushes minus pops since reset
f_no_overflow    ``o_count`` never exceeds DEPTH
f_valid_count    ``o_valid`` is asserted exactly when ``o_count`` is above 0
f_ready_room     ``o_ready`` is asserted exactly when ``o_count`` is below DEPTH
f_token_held     a tracked entry is still stored (entries ahead below count)
f_token_order    a tracked entry leaves at its position with its own data
f_head_stable    a stalled head keeps ``o_valid`` and ``o_data``
================ ==============================================================

The helpers bound both pointers to DEPTH, tie their distance to the count and
hold the tracked data in its storage slot. ``f_valid_count`` and
``f_ready_room`` are removed by Yosys as true by construction before the
solver runs.

4.2 Burst splitter
------------------

The splitter properties hold for every cycle in which a burst is offered, not
only when it is taken. They are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_busy_model     ``o_valid`` is asserted exactly while a request is in progress
f_idle_ready     an idle splitter accepts a request
f_burst_range    every burst has 1 to 16 beats
f_burst_page     no burst crosses a 4 KB boundary
f_burst_order    the burst starts at the next beat of its request, holds no
                 more beats than are left, carries the request's side field,
                 and ``o_last`` is set exactly on the burst that completes it
f_burst_full     every burst but the last is 16 beats or ends at a page end
f_burst_held     an offered burst does not change until it is taken
================ ==============================================================

Together these show that the bursts of one request cover it exactly and in
order, because the model advances by the beats of each taken burst and the
last burst leaves no beat.

4.3 Arbiter
-----------

The arbiter properties are listed below. A take is a cycle with ``i_take``
and ``o_valid`` both asserted.

================ ==============================================================
Property         Claim
================ ==============================================================
f_valid_any      ``o_valid`` is asserted exactly when some requester asks
f_grant_single   ``o_grant`` is one-hot when valid and zero otherwise
f_grant_asked    no grant goes to a requester that does not ask
f_grant_named    ``o_grant_id`` names the granted requester
f_wait_bound     a requester that keeps asking loses at most N - 1 takes
================ ==============================================================

A requester that keeps asking is therefore granted by the N-th take, which is
within N cycles when every cycle takes. The bound is tight, because the cover
task reaches N - 1 lost takes at N = 6 and the proof at N = 4 fails when the
bound is lowered to N - 2.

4.4 Outstanding burst pool
--------------------------

The pool properties are listed below.

================ ==============================================================
Property         Claim
================ ==============================================================
f_count_match    every ``o_count`` equals its issues minus completions, so no
                 count wraps or goes below zero
f_within_cap     every count stays at or below its cap
f_within_pool    the sum of the counts stays at or below the pool size
f_allow_rule     ``o_allow`` is asserted exactly when the count is below its
                 cap and either below its reserve or a shared entry is free
================ ==============================================================

The helpers tie the shared count to the sum of the counts above their
reserves and bound it by the shared part of the pool.

4.5 Slot ring
-------------

The slot ring properties are listed below. A slot is open for writing from its
allocation until all three writers (strips, decimated lines, field entries)
have acknowledged their last row of every block row.

================ ==============================================================
Property         Claim
================ ==============================================================
f_free_exclusive a free slot is not open for writing, not held by a reference,
                 has no read burst in flight and is not writing
f_write_held     ``o_writing`` stays asserted while the slot is open
f_write_released ``o_writing`` falls one cycle after the last row
                 acknowledgement is counted
f_reads_idle     ``o_reads_idle`` is asserted exactly when no read is in flight
================ ==============================================================

Because a slot is only allocated while it is free, no slot is allocated for
writing while it is held. The abstraction is the unit itself with every input
free within its contract. It leaves out how the sequencer computes
``i_ref_held`` and which free slot it picks, that the sequencer allocates only
free slots (assumed, as the unit's own assertion ``a_alloc_free`` states), and
that the DMA reports issues before their completions. The commit error fields,
the frame numbers and the write error record are not checked.

5 Input contracts
=================

The assumptions of each proof are the contracts that the unit's own RTL
assertions place on its inputs. They are listed below. In simulation they are
concurrent assertions named ``m_`` that check the testbench.

============== ================================================================
Unit           Assumption
============== ================================================================
every unit     reset is asserted in the first cycle
vtnr_dma_split a request is 32-byte aligned and holds 1 to 256 beats, and
               ``i_take`` is asserted only while a burst is offered
vtnr_dma_pool  an issue goes only to an allowed requester, and a completion
               only to a requester with a burst outstanding
vtnr_seq_slots an allocation names a free slot, an acknowledgement names an
               open slot and follows row order for its writer, a read issue
               stays within 33 bursts a slot, and a read completion names a
               slot with a burst in flight or one issued in the same cycle
============== ================================================================

The FIFO and the arbiter have no assumption besides reset.

6 Simulation of the properties
==============================

``tb_formal_props`` instantiates every wrapper (FIFO depths 1, 3 and 4, the
splitter, arbiters of 3 and 6 requesters, the small and write DMA pools, and
the slot ring), drives them randomly within the contracts of section 5 for
40,000 cycles with one reset in the middle, and counts the failures of the
concurrent assertions. It also fails when a wrapper never reaches its
interesting states, for example fewer than ten tracked FIFO tokens or an
arbiter wait shorter than N - 1. The runs are listed below.

=================================== ============================ ===============
Test                                List                         Plusargs
=================================== ============================ ===============
formal_props_s1, _s2, _s3           ``dv/tests/formal.list``     +seed=1, 2, 3
fs_formal_props_s1                  four-state list              +seed=1
fs_formal_props_random_start_s2     four-state list              +random_start
                                                                 +seed=2
=================================== ============================ ===============

The four-state lines are kept in ``dv/formal/four_state.lines`` for the
four-state list.

7 Known limits
==============

* The read DMA pool proof finished in 36 s with bitwuzla. With yices its
  induction step did not finish within five minutes, so the pool and slot ring
  proofs use bitwuzla.
* The arbiter bound counts takes. A cycle without a take does not advance the
  arbiter, so no bound in cycles holds when the consumer stalls.
* The concurrent assertions inside the RTL are not part of the proofs, as
  section 1 states.
* The properties of ``vtnr_fifo_ram`` are not proved.

8 Files
=======

The files of the proofs are listed below.

============================== ================================================
File                           Content
============================== ================================================
dv/formal/formal.mk            ``formal`` target and one target a proof file
dv/formal/summary.py           Result table of every proof task
dv/formal/fifo.sby             FIFO proof tasks
dv/formal/dma_split.sby        Splitter proof tasks
dv/formal/dma_arb.sby          Arbiter proof tasks
dv/formal/dma_pool.sby         Pool proof tasks
dv/formal/seq_slots.sby        Slot ring proof tasks
dv/formal/vtnr_*_props.sv      Property wrappers, proof and simulation forms
dv/formal/tb_formal_props.sv   Random testbench of the simulation forms
dv/formal/tb_formal_props.f    File list of that testbench
dv/formal/four_state.lines     Four-state run lines
============================== ================================================
