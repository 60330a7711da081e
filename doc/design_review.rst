Design review
=============

The architecture plan was reviewed before design work by reviewers who
had no part in it and who were given only the requirements and the plan.
They worked concrete cases through it and reported faults that they could
show. A second reading of the fixed plan found five more. The table keeps
each failing case, its severity, the fix now in the plan or in the
specification, and the test or run that covers it.

Severity is high for a hang, data loss or a missed target, medium for
wrong results in a corner of the parameter range or a local overrun, and
low otherwise.

Findings on the plan
--------------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A 4-PRB block at 64 x 16 and 256QAM makes a 48-RE group of 6,144
       LLR bytes, but write staging holds 3,072 bytes, so the group can
       never reserve its output and the job hangs. Iterative state holds
       only 12-RE groups.
     - High
     - A group is always the 12 REs of one PRB in one data symbol, for
       passes, reservation, iterative state and LLR chunks, whatever the
       block size.
     - top_blocks (direct, 1-, 2- and 4-PRB blocks with a short last
       block, 16 layers, 256QAM) and top_iterative_blocks (the same in
       iterative mode)
   * - 2
     - A direct 64 x 16 job fills all four W slots. The next iterative
       job's Gram runs before the last RE pass of the direct job and
       either waits forever or overwrites four layers of W.
     - High
     - W slots are a sequencer resource, and a pass waits until the
       slot's last user has finished.
     - array_seq_random with the sequencer checker's slot ownership
       assertions; array_seq_direct_then_iter, array_seq_iter_then_direct,
       top_direct_then_iterative and top_iterative_then_direct
   * - 3
     - At 24, 40, 48 or 56 antennas the RE copies do not line up with the
       adder-tree splits. At 24 antennas copies at PEs 0 and 24 straddle
       the 32-PE split, so both sums mix two REs.
     - Medium
     - Copies start at multiples of S = 2^ceil(log2 antennas), PEs past
       the antennas add zero, and the data lane scatters each RE to its
       copy.
     - model-sweep in the model; top_antennas (every antenna count from
       8 to 64 in steps of 8, layers up to min(16, antennas)) and
       mac_array_pe64 (every antenna count in the unit testbench)
   * - 4
     - Iterative SINR taken from diag(A) is the matched-filter SINR. At 64
       x 8 and 20 dB its mean is 64 P/sigma^2 against about 57 P/sigma^2
       for MMSE (0.5 dB high, 1.2 dB at 64 x 16), so LLRs are 12 to 31
       percent over-confident.
     - Medium
     - SINR_l = (A_ll - sigma^2)(B - U + 1)/(B sigma^2) and 1/mu_l = 1 +
       1/SINR_l.
     - top_iterative and top_iterative_mixed (SINR records and LLRs
       bit-exact against the model). No test compares the reported
       SINR with exact MMSE.
   * - 5
     - At 16 antennas and 16 layers a packed pass makes 192 estimates in
       12 cycles while the demapper takes 96, and a pass never stalls, so
       half the estimates are lost.
     - Medium
     - An estimate FIFO between the array and the demapper, reserved
       with the pass.
     - demapper_packed (16 estimates per cycle into the FIFO, with its
       overflow assertion); top_antennas and top_exponent_packed (8 and
       16 antennas, 256QAM)
   * - 6
     - Job 2's descriptor fetch returns SLVERR while jobs 0 and 1 are in
       flight. Neither gets a record, which breaks exactly-once
       completion.
     - Medium
     - Fetching stops, the jobs already in the table complete in order,
       then the block halts FATAL with the failing ring index.
     - top_desc_read_error, job_sched_desc_read_error and the scheduler
       proofs job_sched_order and job_sched_ctx_order (formal suite,
       bounded)
   * - 7
     - At 16 x 16, rho = 2 sqrt(UB)/(B + U) = 1 and gamma = 2, so every
       error mode keeps magnitude 1 and the iteration never converges.
     - Medium
     - rho keeps sigma^2, rho = 2 sqrt(U/B)(d - sigma^2) alpha, and gamma
       comes from a table indexed by rho.
     - top_iterative_square (16 x 16 and 8 x 8 with RE packing,
       bit-exact against the model)
   * - 8
     - With the plan's parameters, 64 x 8 at 20 dB and three iterations
       loses 0.49 dB with per-antenna total SNR (2.7 dB with per-layer
       SNR), against the 0.3 dB target.
     - High
     - SNR is the per-receive-antenna total SNR, SINR is measured from the
       estimates, the bound constants may carry a finite-size correction,
       and the model must meet the target before the iterative RTL is
       written. A miss after two attempts is listed with its best figure.
     - model-convergence (long suite, 0.091 dB) and top_convergence
       (the RTL, 0.103 dB at ITERS 3)
   * - 9
     - With a one-port channel buffer in fast fading, interpolation reads
       both banks in 64 of 114 cycles while the next block's 128 beats
       arrive one per cycle. Loads slip up to 78 cycles per block, 11,700
       cycles over 150 PRBs.
     - Medium
     - Four banks of 128 beats, by block and by estimate parity.
     - top_fast_fading (long suite, 150 PRBs by 13 symbols at ITERS 2
       in 233,293 cycles)
   * - 10
     - Iterative state is 43 kbit with four reads and two writes per
       cycle, and the A^-1 buffer is 8.7 kbit with four reads per cycle,
       which exceeds both the flop limit for inferred memory and the
       ports of one-port RAM.
     - Medium
     - One store per vector with three rotating x buffers, A^-1 in
       registers, and no inferred memory over 4,096 bits.
     - elab suite (no inferred memory over 4,096 bits in the direct
       path) and iter_ctrl_elab; top_iterative (ITERS 1 to 4). The x
       buffers are two per context, not three (iterative chapter), and
       Y and the x buffers are held in 1R1W register files
       (``iter_ctrl_flops``)
   * - 11
     - Direct mode with 1-PRB blocks over two hold intervals of 6
       symbols has a 288-cycle RE pass per item, so a 600-cycle solve
       leaves the array waiting and the slot takes 157 percent.
     - Medium
     - The two H registers are used in turn and Gram runs as soon as its
       H is loaded, which widens the solver's window past one PRB
       period. The remaining limit for multi-interval 1-PRB blocks is
       stated in the specification's rate table. The throughput target's
       configuration is not affected.
     - top_rate_hold_two (long suite, two hold intervals of 1-PRB
       blocks at 64 x 16), listed as a missed figure

Second reading
--------------

The second reading was done on paper. Each case below held for the plan,
and each fix is now in the specification.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A 16-layer direct job with 1-PRB blocks and one data symbol ends
       with item n, and the next job's first item n+1 is iterative. All
       four W slots fall free while A^-1 of n is still being solved, so
       the Gram of n+1 takes one. Filter(n) then needs all four slots and
       waits for the last pass of n+1, whose matched filter needs samples
       queued behind those of n, which only RE(n) removes. The block
       hangs.
     - High
     - W slots are granted strictly in item order: a pass may not take a
       slot until every earlier item's filter has been given its slots.
     - array_seq_random and the sequencer checker for direct jobs;
       array_seq_direct_then_iter, top_direct_then_iterative and
       top_iter_handover_alt (1-PRB blocks, one data symbol, 16 layers).
       The sequencer proof covers direct jobs only
   * - 13
     - 64 x 8, nearly orthogonal channels, K = 3, one UE 10 dB above the
       other seven. The diagonal of A is 640 for that layer and 64 for
       the rest, so alpha from the mean diagonal gives alpha lambda near
       4.2 on the strong layer and its error grows by about 3.5 times a
       step. The LLRs saturate with random signs.
     - High
     - Each layer gets its own step from its own diagonal entry,
       alpha_l = 1/(A_ll (1 + U/B) - sigma^2 U/B), with bounds that
       depend only on the antenna and layer counts.
     - model-convergence (long suite, strong-layer case at -60.1 dB
       against +34.0 dB with one alpha); top_iterative_unequal_power
   * - 14
     - Whitening is on, one of 64 antennas is muted with variance 0 and
       the other 63 have variance 10,000. The smallest variance is zero,
       so the plan bypasses whitening and sets sigma^2 to zero. The
       channel has full rank, so no pivot flag is raised, and every LLR
       saturates while SINR is reported at its maximum.
     - Medium
     - N_min is the smallest nonzero variance, a zero-variance antenna
       keeps weight 1, and sigma^2 is zero only when every variance of
       the job is zero.
     - model-convergence (long suite, 18.54 dB measured and 18.53 dB
       reported, against 60.2 dB reported under the plan's rule);
       top_whiten (unequal variances, one dead antenna, every variance
       zero) and chan_cond_dead_antenna
   * - 15
     - At 64 x 8 and 20 dB, starting from x_0 = 0 and x_1 = alpha y_MF,
       three iterations leave a residual polynomial of degree 4 with
       p(0) = 1. Over the Marchenko-Pastur spectrum at U/B = 1/8 its mean
       square is at least about 2.1e-4 whatever alpha and gamma are,
       which adds about 15 percent to the MMSE error, a loss near 0.6 dB
       against the 0.3 dB target.
     - High
     - x_0 = alpha y_MF (the low-complexity initial solution of the
       thesis on massive MIMO detection, section 3.2.2), then x_1 = x_0 +
       alpha (y_MF - A x_0), then ITERS second-order passes. The loss is
       0.09 dB at ITERS 3, which costs four products A x per group.
     - model-convergence (long suite); top_convergence
   * - 16
     - With a one-group estimate FIFO, group g+1 can start only after the
       last estimate of g has crossed the array and left the FIFO, about
       16 cycles of pipeline, release and restart. Gram and filter hide
       two of the 13 gaps per PRB, so the period becomes 722 + 11 x 16 =
       898 cycles, and 273 PRBs take about 246,654 cycles against the
       245,760-cycle slot.
     - High
     - The estimate FIFO holds two groups, so the next group can reserve
       its space while the previous one is still in the array or
       draining.
     - array_seq_rate (726-cycle PRB period with modelled units);
       top_throughput (long suite)

Iterative-mode chapter
----------------------

The iterative-mode part of the microarchitecture chapter (passes,
contracts with ``vmd_iter_ctrl``, schedule, W slots, state and pivot rule)
was reviewed before its RTL by a reviewer who was given only the
requirements and that chapter. Hand-over between direct and iterative
jobs, H register and x buffer reuse, back-pressure, read errors, the
parameter range, the fast-fading budget and the port loads were worked
through without a fault. The five faults below were found and the
chapter was changed for each.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The sum port carries one ``sum_iter`` and one ``sum_ctx`` for all
       16 ports, and the contract bounded only the first and last sum of
       a pass. An array whose MF sums take 18 cycles and whose ITER sums
       take 12 met it, yet put the last MF sums of group n+1 and the
       first ITER sums of group n on ports 0 to 3 in the same cycles, so
       Y and X_2 were corrupted.
     - High
     - MF and ITER passes have one fixed issue-to-sum latency, and sums
       of different passes never share a cycle. The iterative checker
       asserts it.
     - iter_ctrl unit tests with the checker bound; top_iterative and
       the top checker with the array's real timing
   * - 18
     - An abort just after an iterative item's Gram pass, with no group
       of the item yet, left its parameters up to 60 cycles from
       complete when flush came. The item then reached the demapper after
       flush, so every later item was off by one, and each such abort
       kept one of the four parameter entries until the block hung.
     - High
     - Flush clears every item entry, the Gram buffer, the parameter
       pipeline, the pending item reports, the group contexts, their
       ITER pass counts and ``iter_x_ready``. Row 25 adds the array's
       tail after a flush.
     - iter_ctrl unit tests (flush in mid item);
       top_iter_abort_outstanding
   * - 19
     - A rank-deficient channel (two identical columns) with every noise
       variance zero in an iterative job gave ``Ad_l`` in range, so no
       pivot flag was raised, and both SINRs were at the top of the
       range, so the LLRs saturated where the requirements want them zero.
     - Medium
     - An iterative item is pivot-flagged when ``sf`` is zero, as well as
       for ``dmax`` zero or some ``Ad_l`` below ``2^11``. The model
       follows.
     - model self-tests; top_iter_pivot
   * - 20
     - With 1-PRB blocks and a per-symbol channel, the command of item
       n+2 is accepted while MF sums of item n+1 are still arriving, and
       the Y shift needs item n+1's block exponent. Held once, it would
       scale the last REs of the group by the wrong power of two. The
       pivot flag had the same problem.
     - Low
     - Each item entry holds the Y shift ``sA - 12 - e`` and the pivot
       flag, and every group reads them through its context.
     - iter_ctrl unit tests (items across blocks with different
       exponents)
   * - 21
     - The chapter claimed at most 1 percent loss of the scheduling rule
       against the array's work, but its own table gave 145 cycles
       against 142 at ITERS 4 with one group.
     - Low
     - The rates are restated as the RTL and its unit testbench measure
       them.
     - iter_ctrl_rate (unit testbench)

Iterative chapter with the array's real latency
-----------------------------------------------

The array delivers MF and ITER sums 24 cycles after a pass's issue
cycle, not the 16 that the chapter first assumed. The chapter was changed
for it (``iter_x_ready`` rises in cycle 4 of a pass's last sum, the x
buffers swap then, ``VMD_MF_SUM_MIN`` is 24, and the group command of an
item's first group is taken after its last Gram entry), and the change
was reviewed before the sequencer's iterative items were merged, by a
reviewer given only the requirements and the changed chapter. The
reviewer also ran the pass rule as a small cycle model with the chapter's
latencies, which gave the chapter's cycles per item. One group per item
at ITERS 1 to 4, hold with 4 and 13 groups at ITERS 1 and 4, 1 and 4
layers, 16 antennas with packing, a direct job of 13 to 16 layers
followed by an iterative one and the reverse showed no fault. The five
faults below were found.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 22
     - The x buffers swap in cycle 4 of a pass's last sum, while the
       update writes the results of REs 4 to 11 until cycle 12. Chosen at
       write time, those writes land in the buffer that the next pass
       reads, so ITER1 reads stale rows.
     - High
     - The update chooses its write buffer in cycle 0 and carries it
       with the beat, and the swap moves only the read selects.
     - iter_ctrl unit tests (``a_read_written`` in the iterative
       checker) and top_iterative. The RTL already chose the buffer in
       cycle 0; the chapter now says so.
   * - 23
     - A direct 64 x 8 job whose last item has 13 groups, followed by an
       iterative 64 x 16 job. The FILTER takes two W slots, so the
       iterative item and its Gram pass start early, its group command
       raises ``iter_busy``, and the direct job's remaining RE passes can
       no longer start while the MF pass waits for samples behind them.
     - High
     - The group command of an iterative job is sent only after the last
       RE pass of every earlier job has been accepted. Item commands and
       Gram passes may still run early.
     - array_seq_iter_handover (direct 64 x 8 with 13 held groups per
       item, then iterative 64 x 16); array_seq_direct_then_iter,
       top_direct_then_iterative. The sequencer walks the groups of every
       item, direct or iterative, in one ordered walk, so the rule held in
       the RTL already; the chapter now states it.
   * - 24
     - At 16 antennas, 16 layers, one group per item and ITERS 1, the
       next item's Gram entries reach the single Gram buffer from 38
       cycles after the last entry of the item before, which still reads
       it for Aq and the SINR stage until 41 cycles after it.
     - Medium
     - The Gram buffer takes the next item command only once the item's
       last Aq column has left, 25 cycles after its last entry, and the
       parameter pipeline keeps its own copy of the diagonal. The RTL
       already held the command back; the chapter now says so.
     - iter_ctrl unit tests; top_iterative_square (16 x 16 with RE
       packing)
   * - 25
     - After a flush, sums of passes accepted before it keep arriving for
       up to 24 cycles and the update lanes still hold 13 cycles of
       beats, so estimates and Gram entries reach cleared state.
     - Medium
     - Flush also clears the update lanes. ``vmd_iter_ctrl`` counts the
       passes in flight and raises ``iter_quiet`` when there are none,
       which the top ANDs into the sequencer's quiet, so the scheduler's
       flush waits for the array's tail; entries and sums of passes
       accepted before a flush are dropped. This fault was in the RTL,
       and it explained a sample buffer assertion in top_iter_slverr_cpl.
       The same rule now covers the direct path: the array counts its
       passes until their last output (``array_quiet``), the solver its
       solves until their done (``solver_quiet``), and the sequencer's
       quiet, which the flush waits for, is the AND of the three, in
       place of a fixed 32-cycle drain. ``vmd_top_checker`` asserts that
       no Gram entry, estimate or sum arrives while its producer counts
       nothing in flight.
     - iter_ctrl unit tests (the array model keeps delivering across a
       flush); array_seq_abort_re, array_seq_abort_filter_iter (abort
       with RE, FILTER and ITER passes in flight, unit level);
       top_abort_flight_direct_1 to _3, top_abort_flight_packed_1 to _3,
       top_iter_slverr_cpl, top_iter_abort_outstanding,
       top_abort_flight_iter_1 to _3 (abort at three points of an
       iterative job's compute phase)
   * - 26
     - ``iter_x_ready`` raised after a group's final pass stays high when
       a new group takes the context, so the new group's first ITER pass
       could be accepted before its X_0 is written.
     - Medium
     - ``iter_x_ready`` rises only after a MF pass or a non-final ITER
       pass and clears when a group command takes the context. The
       sequencer never takes an ITER pass before the group's MF pass.
     - iter_ctrl unit tests (the checker asserts that ``iter_x_ready``
       is never high for a free context); sequencer checker (an ITER
       pass only on a complete operand)

Write engine with per-UE beat assembly
--------------------------------------

The write engine was redesigned so that it keeps up with the array for
every grouping of 16 layers into UEs: eight gather lanes build each UE's
staging beats, and the staging RAM is written only with whole beats. The
changed chapter was reviewed before its RTL by a reviewer who was given
only the requirements, the chapter and the output formats of the
interface specification. The reviewer checked the gather rule with a
byte-level script over every listed layout and 3,000 random ones and
found it correct, and worked the queues and the AXI side through cycle
by cycle.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - An abort after 10 words of a 16-UE group leaves every UE's fill
       count at 40 bytes. The flush cleared the group table and the ring
       but not the fill counts, so every chunk of the next job would
       carry 40 stale bytes. A group's first word held in the accept
       stage for ring room was neither taken nor dropped, so
       ``wr_quiet`` would never rise.
     - High
     - Under abort the accept stage consumes every word it does not
       take, and the flush clears every fill count, lane queue and
       credit with the group table and the ring. The checker asserts
       that every fill count is zero at a group's first word.
     - wr_abort, mutant_stage_reset; top_abort_flight_direct_1 to _3
       and top_abort_flight_iter_1 to _3
   * - 28
     - With 32 write bursts outstanding and 16 one-layer UEs (about 16
       bursts per group), 48 cycles per group need every write response
       within about 94 cycles of the burst's AW load. At a 300-cycle
       write response the 16-UE slot would take about 547,000 cycles.
     - High
     - The specification gives writes the 300-cycle latency of reads,
       from WLAST to BVALID. The write side has its own WR_OUTSTANDING of
       128 bursts, with their addresses in a register file, and the
       testbench memory answers writes after 300 cycles.
     - wr_rate_slow_bresp (40.8 cycles per group at 300 cycles after
       WLAST), wr_limit; top_slot_16ues
   * - 29
     - W and B records were to be pushed at the AW handshake, so WVALID
       waited for AWREADY. A subordinate that waits for WVALID before
       AWREADY, which AXI allows, would hang the engine and any abort.
     - High
     - W and B records are pushed when a burst is loaded into the AW
       register, and the AXI write checker accepts W beats ahead of
       their AW.
     - wr_stall, top_wr_ues_mixed (AW, W and B stalled separately)
   * - 30
     - A 1,536-byte chunk at an unaligned address goes out as bursts
       of 16 and 9 beats. If an error arrives between them, either the second burst is written
       after the error, or the whole chunk is dropped and 16 of its
       staging beats are freed twice.
     - Medium
     - The drop is decided per burst, and the marker frees only the
       staging beats that no loaded burst reads. The chapter now says
       so.
     - wr_error_mid, top_wr_ues_stall_bresp, top_wr_ues_stall_decerr
   * - 31
     - The chapter gave SINR records neither storage nor a place in the
       command order, so a job end could pass an SINR write not yet
       issued, and the completion record could precede it.
     - Medium
     - The chapter now describes the SINR path, which already had its
       own command and payload queues ahead of the job end: the end
       marker takes at least four cycles through decode and the group
       table after the last record, so that record's burst is
       outstanding when the end is checked.
     - wr_errors, top_slverr_sinr, top_iter_slverr_sinr
   * - 32
     - The rate table gave job means as per-group figures, and its burst
       rule missed the 16-beat split.
     - Low
     - The table gives per-group ranges and means, and the bound of
       ``24 + 3U/2`` W beats per group.
     - wr_rate, wr_rate_array

Iterative job hand-over
-----------------------

Back-to-back jobs were allowed to overlap in the array and in
``vmd_iter_ctrl``, iterative ones included, instead of draining the
recurrence at every job boundary. The new subsection of the iterative
chapter was reviewed before its RTL by a reviewer who was given only the
requirements and the iterative chapter with the contracts it relies on.
The reviewer recomputed the cost table from the chapter's figures and with a
small cycle model of the schedule rule.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - Iterative job n with one group at ITERS 4, then iterative job
       n+1. The group command of n+1 opens a context while n still
       iterates. The end marker of n waits for that context's FIFO
       command, which waits for the final ITER pass of n+1, which waits
       for MF(n+1), which waits for the marker of n.
     - High
     - The marker waits only for the FIFO commands of its own job's
       groups. A direct group command waits for a pending marker, and an
       iterative group opened while a marker is pending sends its FIFO
       command after it.
     - array_seq_cross_job_order, array_seq_handover_cost;
       top_iter_handover_16
   * - 34
     - Under the rule as first written the iterative-to-iterative
       hand-over could not reach the 119-cycle item period, because the
       marker waited for the FIFO room of the job before.
     - Low
     - With the fix of row 33 the gaps are 111 and 119 cycles within
       each run of three jobs; the chapter gives the measured mean,
       because every third job waits for a job-table slot.
     - array_seq_handover_cost
   * - 35
     - At 16 layers a direct FILTER holds all four W slots, so the next
       iterative item command waits for the last RE pass's
       ``pass_done``, and its MF pass cannot start at ``T + 48`` as the
       table said.
     - Low
     - The table is split by layer count: ``T + 48`` at 12 layers or
       fewer, ``T + 106 + d`` at 16 layers, before and after the change.
       Taking the Aq slot at its first column write instead is not
       built.
     - array_seq_cross_job_wslots, top_direct_then_iterative
   * - 36
     - Two of the table's earlier FILTER figures were one cycle short.
     - Low
     - Corrected to ``T + 52``, ``T + 117`` and ``T + 77``.
     - array_seq_handover_cost_mixed
   * - 37
     - The chapter said ``vmd_iter_ctrl`` can hold groups of four jobs,
       but every open group needs a live job slot, and there are three.
     - Low
     - The chapter says at most three jobs.
     - iter_ctrl unit tests

Demapper item handshake
-----------------------

The demapper's item readies were combinational from ``item_valid`` and
``iter_item_valid``. A version that took each source's items into a
two-entry buffer hung top_sweep_3 and was taken out before the cause was
known. That version was run again on the current RTL with the checkers
bound and the item, group and pass handshakes traced. The fault below was
in ``vmd_iter_ctrl`` and was reached only because the buffer took an item
as soon as it was offered, which the valid/ready rule allows.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 38
     - top_sweep_3: a direct 64 x 12 job, then the first iterative job
       since reset (48 x 13, ITERS 3). The iterative group command waits
       for the direct job's last RE pass, so the buffer took the report
       of iterative item 0 (cycle 1,648 of the run) before its first
       group command. ``vmd_iter_ctrl`` freed an entry once its report
       was taken and its tag differed from that of the latest group,
       which after reset or flush is the initial 3, so entry 0 was freed
       in the next cycle and item 1 was freed at its report in the same
       way (cycle 1,983). After that no item, group or pass handshake
       took place up to cycle 140,000, where the run was stopped: the
       group command stayed valid with ``it_group_ready`` low because no
       entry was live, and the demapper waited for the group's
       reservation. With more items in flight, a freed entry would have
       been reallocated and a group would have read another item's
       parameters.
     - High
     - An entry is freed only after its own first group command and the
       first group command of the next item. The demapper holds one item
       per source in a stage whose ready is a register, so no input
       reaches the readies through logic.
     - iter_ctrl_group_hold and iter_ctrl_group_hold_flush (every first
       group command after its item's report, failing on the old rule)
       and ``a_free_after_groups`` in the iterative checker;
       top_sweep_3, the demapper unit tests and demapper_comb_paths

Component-carrier contexts
--------------------------

The contexts chapter of the plan, the first later feature, was reviewed
before design work by a reviewer who had no part in it and who read the
requirements and the whole plan. The reviewer worked cases through the
new chapter against the existing units. The fixes are in the plan, the
interface chapter (Contexts, and the context rules under Errors, abort and
reset) and the microarchitecture chapter (Component-carrier contexts). The
top-level tests named below exist. ``vmd_top`` gives the scheduler
SLICE_PRBS 0 until the sequencer and the write engine take slices, so
every job runs whole. top_ctx_back_to_back, top_ctx_abort_replay_next,
top_ctx_cpl_full, top_ctx_error_next_write and top_ctx_abort_drain_finish
pass on that build, and top_ctx_error_next_read, top_ctx_start_latency
and top_ctx_throughput fail for the lack of slices
(``dv/known_failures.txt``).

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - One context-store entry had to hold two jobs at once. One
       context, SLICE_PRBS 16, a 32-PRB job A and then job B: B's
       descriptor is fetched while A's last slice computes and
       overwrites A's tag, fetch cycle and sums, so A's record is wrong
       and B's carries A's bytes, and an abort replay of A's slice would
       use B's descriptor.
     - High
     - Each table entry carries its own copy of the descriptor, its
       context and the job's sequence bit. A job's progress sits in one
       of two records per context, chosen by the sequence bit, and a
       replay uses the entry's own copy.
     - top_ctx_back_to_back (back-to-back sliced jobs in one context,
       records compared with the model) and top_ctx_abort_replay_next
       (a slice replayed after an abort of another context while the
       next job of its own context is loaded)
   * - 40
     - Only a job's last slice reserved completion space, so error,
       invalid and abort records stalled every context. With context
       0's ring full, its READ_ERROR or DESC_INVALID record blocks the
       shared write-back stage and context 1 misses its slot, and the
       ABORTED records of an abort never fit, so no context resumes.
     - High
     - A context fetches only while its completion ring has a free entry
       that is not reserved, and the job reserves it at its fetch
       request, so every record has space when it is written. Other
       contexts resume as soon as the abort's drain ends.
     - top_ctx_cpl_full (context 0's ring held full while it takes a
       read error, an invalid descriptor and an abort, context 1 at full
       rate); job_sched_ctx2_reserve and job_sched_ctx4_reserve;
       and job_sched_ctx_bound_proof, in which no counted job of either
       context waits on a scheduler without work while context 0's ring
       is full
   * - 41
     - An error stopped only the failing slice, not the job's next slice
       already in the table. SLVERR in slice k of a 273-PRB job while
       slice k+1 is loaded: k+1 writes PRBs 48 to 63 after a hole, or
       after software has seen READ_ERROR.
     - High
     - The job's later slices in the table (same context and sequence
       bit, higher first PRB) are cancelled as an aborted job's are:
       reads drained, passes dropped, no further write bursts. No further
       slice of the job is picked, and its record waits until they have
       drained.
     - top_ctx_error_next_read and top_ctx_error_next_write (read and
       write errors injected in a slice whose successor is loaded, bytes
       compared with the model's error image)
   * - 42
     - The start latency of a new context was two slice periods. With the
       load entry filled as soon as it is free, context 1's first slice
       computes about 23,100 cycles after its doorbell, against about
       12,000.
     - Medium
     - The load entry is filled at the channel look-ahead point, so a new
       context competes for the next slice. The bound is restated as
       about 13,300 cycles at SLICE_PRBS 16 and WEIGHT 1 (one slice
       period, two channel blocks and the descriptor fetch).
     - top_ctx_start_latency (context 1 posted while context 0 runs a
       273-PRB job), in ``make contexts``
   * - 43
     - An abort replay ran again a slice that had finished during the
       drain. Context 1's last slice finishes its writes during context
       0's abort drain and its record lands, then the replay rewrites
       the slice, counts it twice and writes the record again.
     - Medium
     - A slice that finished its data writes before the flush is
       complete, and only the other slices run again.
     - top_ctx_abort_drain_finish (an abort of one context timed while
       another context's last slice is in write-back)
   * - 44
     - The chapter did not say that the gate's close wins in the cycle of
       the fetch request, nor that the store is not empty while a fetch
       is in progress. Read so, the gate reopens at once after a request,
       and one context fetches job B at job A's pick, which doubles
       CYCLES.
     - Low
     - The RTL already gave the close priority and moved the store to
       FETCH the cycle after the request. The interface (Scheduling) and
       the microarchitecture chapter (Fetch) now say so.
     - a_fetch_point and a_fetch_point_store in
       ``vmd_job_sched_checker``, run in every scheduler unit test
   * - 45
     - The text did not say which of a pick commit and the newest entry's
       hint wins when both fall in one cycle, nor what a dropped pick
       does to ``newest_hinted_reg``.
     - Low
     - The RTL already gave the committed pick priority, and a dropped
       pick commits nothing and leaves both registers unchanged. The
       Fetch section lists the priority order.
     - a_newest_pick and a_newest_done in ``vmd_job_sched_checker``; no
       test forces a hint and a commit into one cycle
   * - 46
     - A newest slice that never gives its hint (cancelled or aborted
       before dispatch, ended by an abort) left the fetch point to "every
       entry FREE or END", so one context at SLICE_PRBS 0 fetched its next
       job only after the failed job's writes drained, where the release
       rule fetched at once. A read error of a slice in the sequencer's
       data walk was already followed by a hint from the sequencer. A
       hinted newest entry replayed after a flush kept the flag set.
     - Medium
     - RTL: ``newest_hinted_reg`` is also set when the newest entry has
       ``job_fail`` high or is END or FREE, and a flush clears it when
       that entry is READY or RUN. The interface defines when a slice has
       ended.
     - job_sched_fail_fetch (new: the sequencer model drops the hint after
       a read error, and fetches before the drain are counted, 22 to 28
       per seed, none with the previous rule); a_newest_done and
       a_newest_replay
   * - 47
     - With WEIGHT above 1 a turn holder with an empty store is passed by
       the pick's search, so ``pick_skip`` names it and it fetches right
       after picking its last slice. Its next job's CYCLES then include
       the current job's slices still computing, the whole job at
       SLICE_PRBS 0.
     - Low
     - Kept in the RTL, because the early fetch lets the next job take
       the rest of the turn that the WEIGHT rule gives. The interface
       states the CYCLES exception, the chapter gives the reason, and
       ``dv/known_failures.txt`` lists it (ctx_fetch_weight_cycles).
     - job_sched_ctx_turns (WEIGHT 1 to 6 over four contexts) runs the
       case with the checker's a_fetch_point; no test measures the
       CYCLES it adds
   * - 48
     - The interface no longer defined when a slice has ended, the first
       case lacked "when some context has a slice ready", the reset state
       was not given, and "since its last fetch request" left the request
       cycle open.
     - Low
     - The interface defines an ended slice (a replayed one has not
       ended), adds the condition, states that every context is at its
       fetch point after reset through the second case, and reads "in a
       cycle after".
     - Text only; a_fetch_point starts from the reset state in every
       scheduler unit test
   * - 49
     - No checker covered the fetch rule, and the gate,
       ``newest_slot_reg`` and ``newest_hinted_reg`` were in no table.
     - Low
     - The scheduler's bound checker asserts the rule (a_fetch_point) and
       the flag's updates, and the Fetch section tables the three
       registers with their reset values.
     - Every scheduler unit test and the ``top_ctx`` tests, which bind
       the checker
   * - 50
     - Notes. The hint path adds a cycle against the release rule, and
       the hint leaves flops in ``vmd_seq_data_req``. A lead of one slice
       is too short for slices shorter than a descriptor fetch, and a
       round is lost. The second case opens every empty-store gate at
       once, also during another context's fetch, so the CYCLES claim
       holds only for slices picked before the context's own last slice.
       The fetch order follows the context that fetched last, not the
       pick's turn. The start-latency bound's fetch term is the whole
       fetch, not the read latency.
     - Low
     - Each is stated in the interface (Scheduling) or the chapter
       (Fetch). The bound keeps its figure. The short-slice round and the
       CYCLES of the contexts that fetch when the work ends are listed in
       ``dv/known_failures.txt``.
     - Text only; top_ctx_single_span and top_ctx_throughput measure the
       one-cycle hint path, top_ctx_start_latency the fetch term

Three job records per context
-----------------------------

The change to three job records per context, with the sequence bit
widened to a record count that wraps at three, was read before its RTL
against the requirements and the changed sections of the interface
chapter (Scheduling, Completion space, Errors in a sliced job, Abort of
one context) and of the microarchitecture chapter (Job records, Fetch,
Completion reservation, Records and the writer, Error cancellation, Abort
and replay). No RTL was read. Five cases were worked through the text,
cycle by cycle where it allows, and each row gives the records that the
case should produce. Cases 2 and 4 come out as the text states. The
fixes in the fourth column are now in the text. For rows 54 and 56, which
asked for a choice, the text takes the rule that the read engine, the
write engine and ``vmd_job_fetch`` already followed under abort. The
top_ctx_three_records tests are written on the top-level verification
branch and the job_sched_three tests on the scheduler unit testbench's
branch, and each passes on this RTL merged there. Neither set is in this
tree yet.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 51
     - Four short jobs of one context at SLICE_PRBS 0, a completion ring
       of SIZE 2 (three usable entries), CPL_PROD and CPL_CONS 0, and
       software that writes CPL_CONS only after CPL_PROD reaches 3.
       Jobs 0, 1 and 2 are fetched against 3, 2 and 1 unreserved
       entries, DESC_CONS goes to 1, 2 and 3, records 0, 1 and 2 are
       written OK into entries 0, 1 and 2 in that order, and CPL_PROD
       goes to 1, 2 and 3. Job 3 is fetched into count 0 and entry 3
       only after the CPL_CONS write. The text determines this, but two
       sentences contradict it. The Fetch section says that with three
       busy records the fetch follows the write response of the oldest
       record, while here that response leaves ``busy`` 2 against 2 free
       entries and the fetch follows the CPL_CONS write. The interface
       row "Completion ring full" says that the record waits, while
       Rings says that no record waits for ring space.
     - Low
     - The Fetch section now says that the fetch follows the first cycle
       in which the record at the fetch count is free and the ring has
       more free entries than busy records, which can be a CPL_CONS
       write. The interface row "Completion ring full" says that the
       context's fetches wait and its records do not.
     - top_ctx_three_records_ring: the four jobs with
       CPL_CONS written late, CPL_PROD, DESC_CONS and record order
       compared with the model, and job 3's fetch request checked to
       follow the CPL_CONS write; job_sched_three_ring at the scheduler's
       ports
   * - 52
     - Context 0 at SLICE_PRBS 0 with jobs 0, 1 and 2 (counts 0, 1, 2),
       job 0 in write-back, job 1 computing and job 2 in its store, and
       context 1 running slices of SLICE_PRBS 16 in the third entry. A
       sample read of job 1 returns SLVERR. Context 0's records are 0
       OK, 1 READ_ERROR (stream 2, the response and the first failing
       beat's address) and 2 OK, in that order, and its DESC_CONS and
       CPL_PROD each advance by 3. Context 1's records are unchanged
       apart from CYCLES. The cancel match on ``ctx`` 0 and ``seq`` 1
       finds no other entry, the store holds count 2 and is left alone,
       and context 1's entries differ in ``ctx``. The text determines
       this.
     - None
     - None needed
     - top_ctx_three_records_read_error: the records and
       bytes of both contexts compared with the model's error image;
       job_sched_three_read_error
   * - 53
     - Context 0 at SLICE_PRBS 0 with job 0 in write-back (end marker
       queued), job 1 computing and job 2's descriptor arriving, and
       context 1's last slice in write-back with its end marker queued.
       You write CTRL.ABORT of context 0, and job 1 starts a drain. The
       interface expects records 0 (own status), 1 (ABORTED) and 2
       (ABORTED), context 1's record with its own status, and then
       ABORT_DONE. The microarchitecture empties the store and closes
       busy records with ``aborted`` only on the path without a drain,
       and its flush table names table entries only. On the drain path
       job 2 is validated into HOLD and record 2, closed by the abort
       with no slice open, is ready without ``aborted``, so it is
       written as OK. Once the abort is done the pick sees a slice ready
       (store in HOLD, no abort) and runs job 2 again after its record.
     - High
     - The microarchitecture (Abort and replay) now states the rule for
       both paths. While A stops, a store of A in HOLD empties and closes
       its record with ``aborted``, and a fetch of A that ends validation
       with a valid descriptor leaves the store empty and closes its
       record with ``aborted``. The scheduler RTL already did both
       through ``store_clear`` and the record's ``abort_close``, so job
       2 completes ABORTED and is not run.
     - top_ctx_three_records_abort, with the abort
       written while job 2's descriptor is in flight;
       job_sched_three_abort_fetch, with the descriptor returning in the
       drain, cut off or already stored
   * - 54
     - Case 53 with job 2's descriptor requested but its read burst not
       yet issued when the drain starts, for example behind 32 sample
       reads outstanding. The interface says that a descriptor whose
       fetch was requested is read in full, counted in DESC_CONS and
       completed with ABORTED, so DESC_CONS and CPL_PROD advance by 3.
       Completion space in the same chapter ends the reservation of "a
       fetch cut off by an abort drain" without counting it, and the
       read engine drops the unissued remainder of its requests under
       ``abort``, which gives DESC_CONS and CPL_PROD an advance of 2 and
       record 2 released. Nothing says how ``vmd_job_fetch`` learns that
       a dropped request has ended, so read the second way record 2
       stays busy and the abort never completes.
     - Medium
     - The cut-off rule is kept, as the RTL behaves. The interface (Abort
       of one context) says that a fetch in progress when the drain
       starts completes only if its read was issued before the drain,
       and that otherwise the flush cuts it off, uncounted, with no record
       and its entry released. The sentence on "read in full" now defers
       to it. The microarchitecture says that a fetch in FETCH_REQ or
       FETCH_BEATS at the flush is dropped and frees its record through
       ``fetch_release``. In the case above, DESC_CONS and CPL_PROD
       advance by 2 and the abort completes after record 1.
     - top_ctx_three_records_abort_reads: the abort written with 32
       reads outstanding while job 1 reads its samples and job 2's
       descriptor read waits behind them, DESC_CONS and the records
       compared with the model; job_sched_three_abort_fetch
   * - 55
     - Job 1's LLR_BYTES in case 53. The new interface example counts
       the bytes answered OKAY before the drain. The flush takes the
       entry's ``wr_llr_bytes``, which include the responses that the
       drain collects for bursts issued before the abort, and the
       interface's general rule counts every byte answered OKAY. With
       bursts of job 1 issued before the abort, the example expects a
       smaller LLR_BYTES than the microarchitecture gives.
     - Medium
     - The interface example and the rule above it count the bytes
       answered OKAY up to the flush, including the responses that the
       drain collects, and the microarchitecture example says that
       ``wr_llr_bytes`` includes them.
     - top_ctx_three_records_abort_drain: job 1's record compared with
       the model when some of its bursts are answered during the drain;
       job_sched_three_abort_fetch
   * - 56
     - Job 0 in case 53 between the load of its last burst and the
       queueing of its end marker. The example gives job 0 its own
       status because it has issued all of its write bursts, but the
       write engine queues an end marker only outside ``abort``. Job 0's
       entry is then RUN at the flush and its record closes ABORTED with
       all of its bytes written. Context 1's last slice in the same
       window is replayed, so its record is unchanged but its CYCLES
       include the drain and the second run, although the interface
       calls a slice whose data writes finished before the flush
       complete.
     - Low
     - The outcome is stated in terms of the queued end marker, as the
       write engine behaves. The interface defines a slice as finishing
       its data writes when the block closes it (its end is queued), says
       that no slice is closed once the drain starts, and that a slice
       with every burst issued but not closed is ended (A) or started
       again (another context). The flush table row and the "Abort
       written in the cycle a job finishes its data writes" row follow
       it, and the example says that job 0 has been closed. A slice
       counts as computing until its last write response, which is when
       the scheduler's entry leaves RUN.
     - job_sched_three_abort_window: the testbench's write engine queues
       the end marker three cycles after the last load and only outside
       ``abort``, and the abort is written in each cycle of that window.
       The scheduler's half is checked (own status when the end was
       queued, ABORTED with every byte or a replay otherwise); the write
       engine's own rule has no unit test
   * - 57
     - Context 0 with job 0 in write-back and job 1 computing, and job
       2's descriptor failing validation (MODE 2, code 1). DESC_CONS
       advances by 3 as each fetch returns, records 0 OK, 1 OK and 2
       DESC_INVALID with DETAIL 1 are written in that order, CPL_PROD
       advances by 3, and job 2's CYCLES runs to the issue of its record
       after record 1. The store empties at the end of validation and
       the gate opens at once, because the entry picked last (job 1) has
       given its hint. With records 0, 1 and 2 busy, job 3 is fetched at
       record 0's write response. The text determines this.
     - None
     - None needed
     - top_ctx_three_records_invalid: records, CYCLES and
       the cycle of job 3's fetch request compared with the model
   * - 58
     - Reset in the middle of case 51, with DESC_CONS 3, CPL_PROD 1 and
       record 1's write in flight. Every register returns to its reset
       value, the records and counts are emptied, entry 0 holds record 0
       and entry 1 may hold record 1 although CPL_PROD never moved, and
       jobs 1 and 2 get no record until the context is programmed again.
       Reset in the interface determines this, but Order and Normal
       operation promise a record for every counted descriptor except
       after a fatal completion write error, and reset is not among the
       exceptions. The microarchitecture gives no reset value for the
       fetch and write counts. Any value from 0 to 2 works, because the
       write count takes the fetch count while no record is busy, but no
       assertion keeps a count below 3, and a count of 3 names record
       ``3 c + 3`` of the next context.
     - Low
     - Reset joins the exceptions in Normal operation and Order, and
       Reset says that a counted job gets no record after a reset. Both
       counts reset to 0, and ``a_count_range`` in the Checkers table
       holds them below 3.
     - top_ctx_three_records_reset: reset at several
       points of case 51 from random initial state, with an AXI4-Lite
       access in the first cycle after reset ends; job_sched_three_reset

A second reading of the fixed text, again without the RTL, worked twelve
cases of short one-PRB jobs through the same sections and the contexts
chapter's neighbours (the write engine contract, flush and results in
flight). Seven came out as written, among them the fixes of rows 51 to
58. The rows below are the others. For row 59 and row 63 the RTL of the
write engine and the scheduler was read, and the text now says what it
does. Each row's test was written afterwards from the fixed text.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - Context 0 with job 0 in write-back and its end marker queued, job
       1 computing, and CTRL.ABORT of context 0 written. The contexts
       chapter calls job 0 complete, but the write engine contract said
       that end markers are dropped under abort and that those jobs
       report no done, which would leave job 0 in RUN at the flush and
       complete it ABORTED.
     - Medium
     - The contract now says that an end marker taken from the command
       queue under abort is dropped and that one taken into the end queue
       before ``abort`` rose still reports its done, which is what
       ``vmd_wr_axi`` does (``end_push`` is ``take_end`` outside
       ``abort``). Abort and replay names the command queue.
     - top_ctx_abort_closed_slice: abort 28 cycles after job 0's last
       write burst, with the responses of job 0 and of context 1's closed
       slice held for the 290 cycles after it, job 0 expected OK with all
       of its bytes, jobs 1 and 2 ABORTED, DESC_CONS 3, and context 1's
       slice not replayed
   * - 60
     - An abort written near job 0's last write burst, or near a
       descriptor read. "Issued" was not defined, and the windows of a
       few cycles let a testbench written from the interface expect
       either outcome.
     - Low
     - The interface defines a burst and a descriptor read as issued when
       AWVALID or ARVALID has risen with it, and says that an abort close
       to either may give either outcome, which the records and DESC_CONS
       show.
     - top_ctx_abort_window: the abort swept from 4
       cycles before to 4 after the last AWVALID and the descriptor
       ARVALID, either outcome accepted when the records agree with
       DESC_CONS
   * - 61
     - Context 0 with three jobs, record 0's completion write answered
       SLVERR while job 1 is in RUN, and CTRL.ENABLE written 1 during the
       drain that the kill starts. The chapter said that the flush
       samples only ``ctrl_abort``, so job 1 would be replayed after the
       halt was cleared, possibly without a busy record.
     - Medium
     - The RTL already takes the stop term (``ctrl_abort`` or
       ``kill_reg``) as the flush's abort of each entry, keeps the kill
       until the context has no busy record, refuses fetches while it
       lasts, and releases each record of the context as it becomes
       ready. Abort and replay and Fatal halts now say so, and the
       interface says that the stopped jobs never run again and that
       fetching resumes only once they have ended.
     - top_ctx_cpl_write_err_reenable: SLVERR on a
       record write with a job in RUN and ENABLE written 1 within 10
       cycles of HALTED; no write of job 1 after the flush, and the next
       job complete with all of its bytes
   * - 62
     - Context 0 aborted while its job 2 descriptor read returns SLVERR,
       with no slice of context 0 computing. The text did not say whether
       the abort, the halt or both complete.
     - Low
     - Requests that meet gives the outcome that the scheduler's RTL
       forms, read and not run: both events fire in the first cycle in
       which the context has no busy record, so ABORT_DONE and HALTED
       are both set with FATAL_CAUSE 1.
     - top_ctx_abort_desc_err: the abort written 40 cycles into the
       read of job 2's descriptor, which returns SLVERR, after jobs 0 and
       1 have completed. Records 0 and 1 OK, none for job 2, DESC_CONS 2,
       ABORT_DONE and HALTED with FATAL_CAUSE 1 and FATAL_INDEX 2, both
       interrupt causes and no drain. Whether both are set in one cycle
       is not checked
   * - 63
     - CTRL.ABORT written in the cycle of the context's fetch request.
       The interface did not say whether that fetch counts as requested.
     - Low
     - Requests that meet says that an abort written before the fetch
       request or in its cycle cancels the fetch, uncounted and without
       a record, and that one written later lets the descriptor count
       and complete ABORTED. The fetch machine cancels a fetch stopped in
       FETCH_ADDR_LO or FETCH_ADDR_HI, the two cycles after the request,
       and ``ctrl_abort`` rises two cycles after the CTRL write is
       accepted. The first text of this row named the request's cycle
       and the cycle after, one cycle late, which
       top_ctx_abort_at_fetch found (a write accepted in the cycle after
       the request let the descriptor count).
     - top_ctx_abort_at_fetch: the abort write accepted from one cycle
       before to three cycles after the fetch request
   * - 64
     - Registers and scheduler said that one ``vmd_job_slot`` per entry
       keeps the record fields and that ``vmd_top`` builds one context,
       and the Job table said that a validated job enters compute in
       descriptor order.
     - Low
     - Both paragraphs now name the slices, ``vmd_job_record``, four
       contexts and pick order.
     - Text only

Interference-rejection combining
--------------------------------

The interference-rejection combining chapter of the microarchitecture
plan was reviewed before any RTL by a reviewer who had no part in it and
who was given only the requirements and the chapter. The reviewer worked
concrete cases through it, with a NumPy sketch of its fixed-point rules
for the accuracy cases. The fixes are in that chapter. No RTL, model code
or test of the feature exists yet, so every test named below is planned
and none has run.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 65
     - 64 x 8 with rank 8 from raw residuals, four interferers, 2,004 REs.
       One 16-bit scale for the whole row of ``M`` is set by the residual
       coefficients at high SNR. In the reviewer's sketch they were 13 to
       23 times ``X_ll`` at 30 dB, the layer coefficients kept about 9
       bits and the error sat only 13.4 to 14.5 dB below MMSE-IRC's,
       short of the 15 dB target. The loss grows with SNR.
     - High
     - ``M`` has two scales: ``v`` from the layers' diagonal for the
       layer columns and ``v_r`` from the residual entries, with
       ``d = v_r - v`` clamped to -7 ... 7. The FILTER shifts the terms
       of the coarser columns left by ``|d|`` and rounds at
       ``f + max(0, -d)``, and the PE sums grow from 38 to 45 bits. A
       signed ``d`` was taken over the proposed one-sided shift because
       under strong interference the residual coefficients fall below
       ``X_ll`` and need the finer scale.
     - Planned: ``make accuracy`` at the chapter's points, 30 and 40 dB
       SNR included. Solver unit vectors with residual entries from
       1/128 to 128 times ``X_ll``, and the array's FILTER at every ``d``
   * - 66
     - The same item written with IRC_RANK 4 and with IRC_RANK 8 as an
       eigen factor whose four noise columns are zero. ``G G^H`` is the
       same, but every one of the ``K`` pivots was tested, so the rank-8
       item was flagged whenever the normalized ``sigma2`` fell below
       the threshold.
     - High
     - Only the layers' pivots flag the item. A residual pivot below the
       threshold drops its column (reciprocal zero, factor column zero).
       A residual column equal to a channel column with zero noise still
       flags, through that layer's pivot. The zero-column test now
       expects the bytes of the job without the column.
     - Planned: ``G`` against ``[G, 0]`` just above and below the
       threshold, eigen-factor inputs, 8 antennas with 4 layers and rank
       12 at 30 dB SNR, and a residual equal to a channel column with
       zero noise, which must flag
   * - 67
     - 64 x 16 with IRC set and IRC_RANK 0 failed rule 15 and wrote no
       LLRs, although the chapter defined ``N = 0`` as direct mode.
     - Medium
     - With IRC set, IRC_RANK 0 runs direct mode, and rule 15 is only
       LAYERS + IRC_RANK at most 16.
     - Planned: IRC set with rank 0 against IRC clear, byte for byte,
       and rule-15 descriptors at ``L + N`` of 16 and 17
   * - 68
     - The A^-1 read contract was given three ways. An array that took
       entries above the diagonal as conjugates of the lower triangle
       would read the residual coefficients from rows at or above
       LAYERS, which read zero, and form ``W`` from ``X_LL`` alone.
     - Medium
     - ``ainv_rd_data`` returns ``M_lk`` for ``l < L`` and every
       ``k < K`` from row ``l`` as written, rows at or above LAYERS read
       zero, and the solver writes both sides of the diagonal of the
       layers' rows. The unit table and the numerics steps say the same.
     - Planned: FILTER unit test with ``L`` and ``K`` apart and nonzero
       residual coefficients, and an assertion that the FILTER reads only
       rows below LAYERS
   * - 69
     - The slot fits rested on solve cycles that were isolated direct
       solves of ``K`` layers, with no schedule for the residual columns
       and no fill. Two hold intervals of 1-PRB blocks at ``K = 12``
       left 15 cycles per solve before the fill.
     - Medium
     - The chapter gives the solve schedule, built from the measured
       phases of the direct solve, and its cycles for every ``(L, N)``
       (548 at 8 + 8 against 597). Solves run back to back at no more
       than those cycles. The fits count a fill of 7,687 cycles, taken
       from top_throughput, so a period of at most 872 cycles fits.
     - Planned: solver unit test at every ``(L, N)`` back to back
       against the budget, and 273-PRB throughput runs at two hold
       intervals with ``K = 12`` and at interpolated 4-PRB blocks with
       ``K = 7``
   * - 70
     - The accuracy target left out the correlated channels of the
       requirements, eigen-factor inputs and interference stronger than
       10 dB over a layer, and it counted saturated entries with no
       limit.
     - Medium
     - The target adds the 0.3 and 0.5 correlated channels, eigen
       factors, 30 dB interference at 10 and 20 dB SNR and a 40 dB SNR
       point. Any saturated entry or clamped ``d`` fails the run.
     - Planned: ``make accuracy``
   * - 71
     - The FILTER formula ``J K + 5 - J`` gives 65 cycles at 16 layers,
       where the requirements give 64 (197,379 = 273 x (624 + 34 + 65)).
     - Low
     - The chapter says once that the 64 cycles are the issue cycles and
       that every budget counts the 65 booked.
     - Planned: throughput run at 64 x 16
   * - 72
     - The full-carrier summary held only for 1-PRB blocks. Two hold
       intervals with 2- or 4-PRB blocks fit at any ``K``, and
       interpolated 2-PRB blocks fit at ``K <= 3``.
     - Low
     - The rate table has rows for two hold intervals at 1, 2 and 4 PRBs
       and interpolation at 1, 2 and 4 PRBs, and the summary names the
       block size of each case.
     - Planned: a model rate sweep over the table
   * - 73
     - The reported SINR is that under the supplied ``R``. Against the
       true covariance the median error was +2.5 dB at 64 x 8 with rank 8
       from 8 REs, and -1.3 to -2.0 dB at 8 antennas with 4 layers and
       rank 8 or 12.
     - Low
     - The SINR report row says what the report means with IRC.
     - Planned: a model run that prints the reported SINR against the
       SINR under the true covariance
   * - 74
     - ``N_job`` was undefined, ``A`` named two matrices, the top-left
       block of ``sigma^2 A^-1`` was called the Schur complement, ``W``
       named both the word width and the filter, W copies were said to
       hold ``K`` entries, and the flop total cited a 4-bit rank field
       for a 5-bit ``pass_streams``.
     - Low
     - Each term is defined or renamed (``B`` for the model's matrix),
       the block is ``sigma^2`` times the inverse of the Schur
       complement, and the flop growth is listed by register with the
       command widths.
     - Text only
   * - 75
     - Whether a 2.0 descriptor with bits 83:80 set behaves as before,
       and whether a slice keeps bits 44 and 83:80, depended on rules the
       chapter did not give.
     - Low
     - The chapter says that version 2.0 ignores reserved bits, so IRC
       clear ignores IRC_RANK and bit 44 set turns IRC on, and that a
       slice copies the whole descriptor.
     - Planned: a descriptor with IRC clear and IRC_RANK nonzero, and a
       sliced IRC job in a context against the same job unsliced

Second reading of the IRC chapter
---------------------------------

The fixed chapter was read again by a reviewer who had no part in it and
who was given only the requirements and the chapter.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 76
     - 64 x 8 with rank 8 from raw residuals at high SNR. A layer's
       residual coefficients grow with SNR against ``X_ll``, and with
       ``d`` clamped at +7 the residual entries of ``M`` saturated with no
       flag. In a NumPy sketch of the chapter's rules ``d`` reached 8 in
       14 to 24 percent of blocks at 50 dB, with the error of ``M`` alone
       34 dB above MMSE-IRC's, and the accuracy set stopped at 40 dB. The
       sketch took SNR per layer. With the chapter's SNR per receive
       antenna the same rules reach 7 at 50 dB.
     - High
     - No column of ``M`` is more than 7 bits finer than the coarsest. A
       residual column that needs a coarser scale raises ``v``, and the
       layer columns lose low bits instead of any entry saturating. ``q``
       is one bit lower for the headroom of ``X``. IRC is specified up to
       50 dB SNR per receive antenna, and the accuracy set has points at
       45 and 50 dB.
     - Planned: ``make accuracy`` at 40, 45 and 50 dB, counting saturated
       words and raised ``v``. Solver unit vectors with residual entries
       up to ``2^10`` times ``X_ll``
   * - 77
     - 10 dB SNR with interferers at 30 dB missed the target, with cause
       and remedy left open. In a NumPy sketch of the chapter's rules the
       cause was one block of 167 in which the four interferers' QPSK
       DMRS sequences were linearly dependent over the 8 REs. ``R``
       missed a 30 dB interferer, MMSE-IRC's own error in that block was
       85 percent of the point's, and its estimates lay beyond the range
       of ``r``. The sketch saturated 96 components of ``r`` there, which
       carried 99 percent of its error (5.8 dB margin, 28.4 dB against a
       truth clamped to the range of ``r``).
     - High
     - The target draws independent DMRS sequences, and a separate run
       covers dependent ones against a truth clamped to the range of
       ``r``. Per-column residual scales are adopted: a 3-bit shift
       ``c_k`` beside every A^-1 column, returned on each read, a 3-bit
       ``b`` in the commands, and a PE shift of 0 to 7. In the sketch the
       smallest margin over five seeds is 20.1 dB at 10 dB SNR and 20.2 dB
       at 20 dB SNR.
     - Planned: ``make accuracy`` at every listed point with per-block
       error shares, and the dependent-sequence run at 10 dB SNR
   * - 78
     - The 25 dB reserve failed at 40 dB SNR with interferers at 20 dB,
       24.2 dB from the rounding of ``M`` alone in the reviewer's sketch,
       which took SNR per layer.
     - Medium
     - Per-column scales as in row 77. In a NumPy sketch of the chapter's
       rules with every quantizer in place and SNR per receive antenna
       the point gives at least 30.8 dB over five seeds. The reserve
       applies up to 40 dB SNR, and the run counts the saturation of
       every word.
     - Planned: ``make accuracy`` at the 40/20 point before the solver
       RTL changes
   * - 79
     - The slot fits for interpolated 2- and 4-PRB blocks counted
       fractional blocks, although the short last block costs 13 full
       solves. At 4 + 4, 69 x 13 x 267 + 7,687 = 247,186 cycles, so 273
       PRBs do not fit, and 1 + 7, 2 + 6 and 3 + 5 fit but were not
       listed.
     - Medium
     - The budget counts ``ceil(PRB_COUNT / P)`` blocks aligned to the
       job's first PRB. The rows read 118, 136, 94, 70, 88, 66, 64 and
       236, 272, 188, 140, 176, 132, 128, and the fit list gives the
       solve limits, 265 cycles for 4-PRB blocks and 133 for 2-PRB
       blocks.
     - Planned: throughput runs of 273 PRBs at interpolated 4-PRB blocks
       with 3 + 5 and of 272 PRBs with 4 + 4
   * - 80
     - The solve formula gave 90 cycles at 1 + 1 against the text's 87,
       and 615 and 304 at 16 + 0 and 8 + 0, where the job runs direct
       mode at 597 and 289.
     - Medium
     - The first residual column costs 10 at one layer and
       ``max(13, L)`` above. The formula holds for ``N >= 1`` with its 57
       at every ``L``, and ``N = 0`` takes the direct list.
     - Planned: solver unit test budgets at ``(1, N)`` for every ``N``
       and at ``(L, 0)``
   * - 81
     - The chapter said that the estimator chooses ``N`` per block, but
       IRC_RANK is a field of the job, and a block with fewer residuals
       had no defined content.
     - Low
     - ``N`` is IRC_RANK for every block, and a block with fewer residuals
       carries zero columns, which give the bytes of the smaller rank.
     - Planned: a rank-8 job whose blocks carry 8, 3 and 0 nonzero
       columns, against the model
   * - 82
     - IRC set with IRC_RANK 0 and MODE 1 fails with code 14, although
       the chapter said that IRC_RANK 0 gives the bytes of IRC clear.
     - Low
     - The statement holds in direct mode only. Rule 14 is unchanged, so
       an iterative job must have IRC clear.
     - Planned: a descriptor with IRC set, IRC_RANK 0 and MODE 1
   * - 83
     - The 28-bit lane maxima for ``p_r`` could not hold the magnitude
       of a component at ``-2^28``.
     - Low
     - The solver keeps a 5-bit ``bitlen`` maximum per residual column,
       and ``-2^28`` counts as ``2^28``.
     - Planned: a solver unit vector with a residual entry at the most
       negative word
   * - 84
     - The formats of the factor and of ``X`` were not stated, although
       residual-first order changes their magnitudes, so saturation at
       the accuracy points could not be checked.
     - Low
     - The chapter gives the bounds of ``C`` and ``L_ij`` and the growth
       of ``l_ij`` and of the residual columns of ``X`` with SNR. In a
       NumPy sketch of the chapter's rules the largest entry of ``X``
       stays below ``2^27`` at 50 dB.
     - Planned: ``make accuracy`` counting saturated ``X``, ``M``,
       ``W``, ``x`` and ``r``
   * - 85
     - The noise term was named both ``N_job`` and ``N_min``, and whether
       ``A`` stays positive definite with one zero variance depended on
       which.
     - Low
     - ``sigma^2`` is ``N_job``, defined once. ``N_min`` is the smallest
       nonzero variance, so one zero variance leaves ``sigma^2`` nonzero.
       The case in which the normalized ``sigma2`` rounds to zero is
       stated.
     - Planned: 8 antennas with 4 layers and rank 12 and one zero
       variance, against the model
   * - 86
     - The limit ``L + N <= 16`` was put down to the array's 16 layer
       lanes, but the array has 4.
     - Low
     - The limit is put down to the 16 H entries per PE and the 16 x 16
       input matrix and A^-1 buffer of the solver.
     - Text only
   * - 87
     - The throughput run at two hold intervals with ``K = 12`` named no
       split, and the four-eigenvector accuracy point named no rank.
     - Low
     - The run uses 11 + 1, the tightest split (243,559 cycles, 2,201
       spare). The point uses IRC_RANK 8 with columns 4 to 7 zero.
     - Planned: the throughput run at 11 + 1 and the accuracy point as
       specified

Third reading of the IRC chapter
--------------------------------

The twice-fixed chapter was read a third time with only the requirements
beside it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 88
     - A rank-8 job whose residual columns are all zero was said to give
       the bytes of the job with IRC clear. Solver step 3 lowers ``q`` by
       one bit whenever IRC_RANK is nonzero, so ``X`` is rounded one bit
       coarser and entries of ``M`` can differ in the last bit.
     - Medium
     - Byte equality with IRC clear is claimed for IRC_RANK 0 only. Zero
       columns give the bytes of the same job at a smaller IRC_RANK of 1
       or more, and a job whose columns are all zero is checked against
       the model.
     - Planned: a rank-8 job with all columns zero against the model,
       with a model check that its ``q`` is one lower than with IRC
       clear, and ``G`` against ``[G, 0]``
   * - 89
     - At zero ``sigma^2`` the truth was undefined. At 64 x 8 with rank 4,
       ``R = G G^H`` is singular and a NumPy sketch solving with it gave
       estimates far from the sent symbols, while the augmented form
       recovered them. At 8 x 4 with rank 8, ``R`` is invertible but the
       layers lie in the span of the residual columns, so every item
       flags.
     - Medium
     - The identity is stated for ``sigma^2 > 0``. With IRC_RANK 1 or
       more, an item whose normalized ``sigma2`` is zero is pivot-flagged.
       This was chosen over a truth defined by the drop rule because
       validation is unchanged and the outcome needs no truth. The
       estimator must write its noise into NOISE.
     - Planned: zero noise at 64 x 8 with rank 4 and at 8 x 4 with rank
       8, every item flagged, in the model and at the top level
   * - 90
     - The solver stimulus of residual entries from ``2^-7`` to ``2^10``
       times ``X_ll`` could not be built at the top, because the largest
       ``X_ll`` is above ``2^19`` and ``2^10`` times that exceeds the
       29-bit word. At ``2^-7`` it does not engage the ``c - 7`` clamp,
       so no stimulus raised ``v``.
     - Medium
     - The chapter gives ``1/D_min`` in ``(2^19, 2^20]`` in the scale of
       ``X``, ``v0`` from 5 to 13 and ``u_k - v0`` at most 9, and when
       ``v`` is raised. The stimuli are stated as ``X`` words: a residual
       component in ``[2^27, 2^28)`` or at ``-2^28`` with the largest
       ``X_ll`` in ``[2^19, 2^20)``, and a column with ``p_k`` near
       ``2^-12`` of it. In a NumPy sketch of the solver steps, 64-antenna
       1 + 1 items reached all three.
     - Planned: solver unit test with these words, bit for bit against
       the model, with covers for ``v`` raised and a column clamped by
       one bit or more
   * - 91
     - Whitening was said to turn ``diag(N_a) + G G^H`` into
       ``N_job I + (wG)(wG)^H``, which cannot hold for an antenna with
       zero variance, so the truth of the one-zero-variance test was
       undefined.
     - Low
     - An antenna with zero variance keeps ``w_a = 65536`` (numerics
       chapter), and the design and the truth both add ``N_job`` on it.
     - Planned: 8 antennas with 4 layers and rank 12 and one zero
       variance, against the model with that truth
   * - 92
     - The descriptor test listed accepted and refused cases together as
       failing rules 14 and 15. ``L + N`` of 16, IRC clear with IRC_RANK
       nonzero and IRC on the 16-PE build all run.
     - Low
     - Each case has its expected outcome, including MODE 1 at ``L + N``
       of 17, which fails with code 14 by code order.
     - Planned: descriptor validation test with an expected code or run
       per case
   * - 93
     - The accuracy stimulus did not say what the interferers send on the
       data REs, whether ``H`` is exact, or the residual form and the
       number of interferers at the correlated, 30 dB and high-SNR points.
     - Low
     - ``H`` is the exact channel rounded to 16 bits. Every point has
       four rank-1 interferers of equal power, sending QPSK on the DMRS
       REs and unit-power symbols of random phase on the data REs, with
       i.i.d. Rayleigh channels and raw residuals unless the point says
       otherwise.
     - Planned: ``make accuracy`` printing these settings for every
       point
   * - 94
     - One set of column shifts sat beside the A^-1 buffer with no
       banking. A solve that writes before the previous item's FILTER
       reads would hand that item the next item's ``c_k``.
     - Low
     - Two sets of 16 three-bit shifts, one per A^-1 buffer, written into
       the set of ``solve_buf`` and read from the set of ``ainv_rd_buf``.
     - Planned: back-to-back solver and array items with different
       ``c_k``, the first FILTER held back until the second solve is
       written
