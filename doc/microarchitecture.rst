Microarchitecture
=================

Velletri-MUD reads frequency-domain antenna samples and channel estimates
from shared memory, forms a linear MMSE filter for each channel block,
equalizes every resource element (RE) and writes per-UE LLR streams, SINR
reports and completion records back to memory. It runs on one clock at
491.52 MHz (2,034 ps), so a 0.5 ms slot is 245,760 cycles.

.. code-block:: text

    s_axil --> vmd_regs <------> vmd_job_sched <-----------------------------+
                                   | descriptors, job table                  | job done, errors
    m_axi AR/R <--> vmd_rd_engine -+--> vmd_chan_cond --> H rows ------------+
                         |                  (whiten, normalize, interpolate) |
                         +--> vmd_sample_buf --> data lane --> y ------------+
                                                                             v
                  vmd_array_seq --pass commands--> vmd_mac_array (64 PEs x 4 lanes)
                                                     | Gram A           ^ A^-1
                                                     v                  |
                                               vmd_ldl_solver (LDL^H) --+
                                                     | estimates, 1/mu, SINR
                                                     v
    m_axi AW/W/B <-- vmd_wr_engine <-- vmd_demapper (unbias, max-log, 8-bit LLR)

Units
-----

============== ================ ==============================================
Unit           Module           Role
============== ================ ==============================================
Registers      vmd_regs         AXI4-Lite slave, control, ring pointers,
                                interrupt, status and error counters
Job scheduler  vmd_job_sched    Descriptor fetch and validation, three-entry
                                job table, in-order completion, abort
Read engine    vmd_rd_engine    AXI4 read master for the descriptor, channel
                                and data streams, realignment, RRESP errors
Sample buffer  vmd_sample_buf   Beat FIFO of antenna samples in RAM
Conditioner    vmd_chan_cond    Channel buffer, block exponent, whitening,
                                interpolation, H row load, data lane
MAC array      vmd_mac_array    64 antenna PEs by 4 layer lanes, Gram, filter
                                and RE passes
Sequencer      vmd_array_seq    Item and group walk, read requests, pass
                                issue, W slot and buffer credits
Direct solver  vmd_ldl_solver   LDL^H, Newton-Raphson pivots, A^-1, SINR,
                                1/mu, pivot flag
Demapper       vmd_demapper     Estimate FIFO, unbiasing, max-log LLRs
Write engine   vmd_wr_engine    LLR staging and packing, SINR and completion
                                records, AXI4 write master, BRESP errors
============== ================ ==============================================

Shared pieces are ``rtl/vmd_defs.vh``, the RAM wrappers, a synchronous
FIFO, the reset synchronizer and the pipelined reciprocal. Units talk only
through the contracts below.

Work decomposition
------------------

A job splits into channel blocks of 1, 2 or 4 PRBs (the last block may be
shorter). An item is one block over one channel interval: a DMRS hold
interval, or one data symbol when interpolating. Each item gets one Gram
matrix, one solve and one filter. A group is the 12 REs of one PRB in one
data symbol. Groups are the unit of data reads, RE passes, estimate FIFO
reservation and LLR chunks.

Jobs are processed PRB-major. For each block the sequencer walks its items
in symbol order, and for each item the groups of every PRB of the block in
every data symbol of the interval.

Array passes
------------

======== ================================================ ========================= =====
Pass     Operation                                        Cycles at 64 x 16         Built
======== ================================================ ========================= =====
Gram     Lower triangle of H^H H, 4 entries per cycle     34, ``ceil(L(L+1)/8)``    yes
FILTER   W = A^-1 H^H, 4 A^-1 entries broadcast a cycle   64 plus 1 idle            yes
RE       x = W y, 4 layers per cycle, 12 REs per group    48 per group              yes
MF       y_MF = H^H y, per group                          48 per group              no
ITER     A x_k in the 16 x 16 shape, per group            12 per group              no
======== ================================================ ========================= =====

A FILTER pass books ``5 - J`` idle cycles after it (``J`` W slots in
use), so that the next RE pass never reads a W slot before it is written.
The measured item period at 64 antennas and 16 layers with 13 groups is
723 cycles (``mac_array_pe64_period``), and the sequencer holds a
726-cycle PRB period against modelled units (``array_seq_rate``).

Direct schedule
---------------

For consecutive items the array runs FILTER(n) and then the groups of
RE(n). H(n+1) loads into the H register that FILTER(n-1) freed, one row
per cycle, and GRAM(n+1) runs between two groups of RE(n-1) as soon as
its rows are in and the solver's input matrix is reserved. The solver
therefore has more than one PRB period for each solve, and it runs one
solve at a time (597 cycles at 16 layers, ``ldl_solver_budget``). The
first Gram of the next job runs between the last groups of the current
one, so jobs follow each other without draining the array.

W slots are granted in item order. A direct filter above 12 layers takes
all four, and a later item's pass never takes a slot before every earlier
item's filter has its slots, so a direct job followed by an iterative one
cannot deadlock on them.

Storage
-------

======================== =============================================== =====================
Storage                  Size                                            Form
======================== =============================================== =====================
Sample buffer            1,024 beats of 512 bits                         8 one-port 256 x 256
                                                                         macros in banks
Channel buffer           4 banks of 128 beats                            one-port macros
Solver input and A^-1    one input matrix, two A^-1 buffers              flops
PE state                 two H registers, 16 W, two y per PE             flops
Estimate FIFO            two groups of 12 REs x 16 layers                flops
Write staging            64 beats                                        1R1W register files
Job table                three 512-byte descriptors                      flops
======================== =============================================== =====================

Flow control
------------

The read engine uses one ARID, so data returns in request order, and it
keeps RREADY high, because every requester reserves its destination space
before it requests. It bounds its reads in flight by beats, at
``MAX_OUTSTANDING x BURST_BEATS`` (512), and tracks up to twice
MAX_OUTSTANDING bursts, so that short requests (a 384-byte group at 8
antennas) still cover the 300-cycle memory latency. A request that fits
in one burst without crossing a 4 KB boundary is sent as one burst. The
channel stream has priority over data. The sequencer keeps at most two
channel blocks in the conditioner and at most the sample buffer's depth
of beats reserved. The estimate FIFO is
reserved group by group before the RE pass, and the write engine may push
back on the demapper, which the FIFO absorbs. Completion records follow
the last write response of their job, in descriptor order. The block
does not order its reads after its own writes, so the buffers of jobs in
flight must not overlap.

Rate by configuration
---------------------

The table gives PRBs per 245,760-cycle slot in direct mode with 13 data
symbols, computed from the cycle counts above: per group
``12 max(A/16, L/8, ceil(L/4)/C)`` cycles (the data lane, the demapper and
the array, with ``C`` RE copies when packing), the Gram and FILTER cycles
per item, and the solver's measured 51, 153, 289 and 597 cycles at 1, 4,
8 and 16 layers, one solve at a time. A configuration whose item is
shorter than its solve is bound by the solver. Figures are capped at the
273 PRBs of the carrier. Only 64 antennas, 1-PRB blocks and hold mode are
built; the other columns are what the same counts give once packing,
larger blocks and interpolation land.

====== =========== =========== ============ =========== ============
Layers Hold, one   Hold, two   Interpolated Hold, one   Interpolated
       interval,   intervals,  per symbol,  interval,   per symbol,
       1 PRB       1 PRB       1 PRB        4 PRBs      4 PRBs
====== =========== =========== ============ =========== ============
1      273         273         273          273         273
4      273         273         123          273         273
8      273         273         65           273         261
16     273         205         31           273         126
====== =========== =========== ============ =========== ============

The antenna count does not change these figures, because fewer antennas
shorten the data lane as much as the packed copies share the demapper.

The write engine splits each LLR word at UE boundaries into up to four
segments a cycle and writes one staging beat a cycle, so it keeps up with
the array for one to four UEs at 16 layers (25 and 36 cycles per group,
``wr_rate``). With one UE per layer a 16-layer group takes 71.5 cycles
against the array's 48, because every UE's beat fills at the same RE and
those staging writes wait for one another (``wr_rate_array``, a known
failure). A slot of 273 PRBs at 13 data symbols with 16 single-layer UEs
at 256QAM has 3,549 groups of 16 chunks of 96 bytes: 56,784 write bursts
and 113,568 W beats (141,960 when LLR_BASE is not 32-byte aligned), which
the write port carries in under 60 percent of the slot, but about 254,000
cycles of staging, above the 245,760-cycle slot.
Iterative mode is not built. Its plan budget at 16 layers and two
iterations is 126 cycles per PRB and symbol including the first-order
step of the numerics chapter, so 150 PRBs of 13 symbols take 245,700
cycles, which meets the fast-fading figure with no margin.

Contracts between units
-----------------------

Every valid/ready pair follows the AXI rule: a transfer happens in a cycle
where both are high, valid never waits for ready, and the payload is
stable while valid is high and ready is low. Under abort a requester may
withdraw a request at ``flush`` instead (the read engine and the
sequencer refuse new requests while ``abort`` is high). Streams without a
ready signal are delivered into space that the receiver reserved
beforehand, so they are always accepted.

Registers and scheduler
~~~~~~~~~~~~~~~~~~~~~~~

``vmd_regs`` holds every register. It gives the scheduler ``ctrl_enable``,
``ctrl_abort``, the ring bases, sizes and indices (``desc_*``, ``cpl_*``)
and ``axi_attr``. The scheduler advances DESC_CONS with ``desc_cons_inc``,
reports each written completion record with ``cpl_event_valid`` and its
tag, status, detail and pivot count (the registers then advance CPL_PROD,
update LAST_TAG, LAST_STATUS and the counters, and raise the interrupt
bits), and reports ``abort_done``, ``fatal_valid`` with ``fatal_cause``
and ``fatal_index``, and ``sched_idle`` and ``sched_busy`` for STATUS.

Inside the scheduler, ``vmd_job_fetch`` fetches descriptors, runs
``vmd_desc_check`` and stores the job table, one ``vmd_job_slot`` per
table entry keeps the job's state and record fields, and ``vmd_job_cpl``
writes the records in order. ``vmd_job_sched`` holds dispatch, abort and
the fatal halts.

Job table
~~~~~~~~~

The scheduler exports ``job_desc``, the three validated 512-byte
descriptors as stored (slot ``s`` at bits ``[s*4096 +: 4096]``). Field
positions are the ``VMD_D_*`` ranges of ``vmd_defs.vh``. Every command
and stream item carries its job slot, and a unit reads the fields it needs
from the slot's descriptor. A slot's descriptor is stable from dispatch to
completion.

================= ========== ===================================================
Signal            Direction  Meaning
================= ========== ===================================================
job_start_valid   sched>seq  A validated job enters compute, in descriptor order
job_start_ready   seq>sched  The sequencer can take another job (two active)
job_start_slot    sched>seq  Slot of the job
job_fail[2:0]     sched>all  Level per slot, set on the job's first read error
fetch_hint        seq>sched  Pulse when the job's read requests are nearly all
                             issued; the next descriptor may be fetched after it
pivot_valid       top>sched  A pivot-flagged item, with ``pivot_slot``, from
                             the solver's ``solve_done_*``
abort             sched>all  Level from the abort request until flush
rd_quiet          rd>sched   The read engine has drained every outstanding burst
seq_quiet         seq>sched  The sequencer has nothing in flight
dem_quiet         dem>sched  The demapper has nothing in flight
wr_quiet          wr>sched   Every issued write burst has its response
flush             sched>all  One-cycle pulse while every unit is quiet; empties
                             every buffer, FIFO and credit counter
================= ========== ===================================================

Read requests and delivery
~~~~~~~~~~~~~~~~~~~~~~~~~~

The read engine has three request ports (descriptor from the scheduler,
channel and data from the sequencer). Each is valid/ready with ``addr``
(64 bits, any byte alignment), ``len`` (bytes, 1 to 65,535) and ``slot``.
A requester issues a request only after reserving ``ceil(len/64)`` beats
of space in its destination.

The engine delivers each request, in order per stream, as ``ceil(len/64)``
realigned beats: beat ``i`` holds request bytes ``64i`` to ``64i+63``
in byte lanes 0 to 63, and bytes past ``len`` are zero. Delivery ports
have no ready: ``*_beat_valid``, ``*_beat_data[511:0]``, ``*_beat_last``
(last beat of the request), ``*_beat_err`` (some byte of the beat came
with SLVERR or DECERR) and ``*_beat_slot``.

A read error is also reported once per failing response beat on
``rd_err_valid`` with ``rd_err_slot``, ``rd_err_stream``, ``rd_err_resp``
and ``rd_err_addr``, the 64-byte aligned address of the failing bus beat.
Every accepted request is delivered in full, with error beats flagged, so
credit accounting never depends on errors. Under ``abort`` the engine drops
the unissued remainder of its requests, drains the outstanding bursts into
the sinks and raises ``rd_quiet``. ``abort`` stays high until ``flush``,
and ``flush`` comes only while ``rd_quiet`` is high.

Sample buffer
~~~~~~~~~~~~~

The sample buffer is written by the data stream and read with ``sb_rd_en``
(pop one beat); ``sb_rd_data`` and ``sb_rd_err`` follow exactly
``VMD_SB_RD_LATENCY`` cycles later. Popping an empty buffer is an
assertion failure. ``sb_count`` gives the beats held, and the sequencer
releases its credits on ``sb_rd_en``. Its depth is a parameter (1,024
beats shipped).

Channel records and the conditioner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One channel request brings one block with all its DMRS estimates (a
record is ``antennas x 64`` bytes, one 64-byte row per antenna). The
conditioner has two block slots. Blocks arrive in request order and fill
the slots alternately, starting with slot 0 after reset or flush. The
sequencer issues a channel request only while a block slot is free, and
it may issue an H load before its block has arrived; the conditioner
holds ``hload_ready`` low until the block is complete.

======================= ========== ================================================
Signal                  Direction  Meaning
======================= ========== ================================================
hload_valid/ready       seq>cond   Load one item's H into an array H register
hload_slot              seq>cond   Job slot
hload_block_slot        seq>cond   Channel buffer block slot (0 or 1)
hload_est0, hload_est1  seq>cond   Estimate indices (hold uses est0 only)
hload_weight[15:0]      seq>cond   Interpolation weight, UQ1.15, 0 in hold mode
hload_hreg              seq>cond   Array H register (0 or 1)
hload_release           seq>cond   Last load from this block slot; free it after
hload_done_valid        cond>seq   H register written (one row per cycle)
hload_done_hreg         cond>seq   Register that was written
hload_done_exp[3:0]     cond>seq   Block exponent e of the item
hload_done_sigma2       cond>seq   Normalized noise for the Gram diagonal, 40 bits,
                                   zero for an all-zero block
hload_done_zero         cond>seq   The block is all zero
block_free_valid        cond>seq   A block slot was released
h_row_valid             cond>array One antenna row, with ``h_row_hreg``,
                                   ``h_row_index[5:0]`` and ``h_row_data[511:0]``
lane_pop                array>cond Pop one sample beat, with ``lane_pop_tag[2:0]``
lane_valid              cond>array The popped beat, ``VMD_SB_RD_LATENCY + 1``
                                   cycles later, with ``lane_tag`` and
                                   ``lane_data[511:0]``
======================= ========== ================================================

An H row may be written into register ``r`` only while the array's
``hreg_busy[r]`` is low.

Array passes
~~~~~~~~~~~~

The sequencer starts a pass with ``pass_valid``/``pass_ready``. The array
raises ``pass_ready`` when it can begin the issue cycles of another pass,
whatever the next pass is. A pass never stalls once started. The
sequencer starts a pass only when its inputs are present (a whole group
of samples in the sample buffer, H in the PEs, A^-1 ready, free W slots)
and the space for its results is reserved.

=============== ======================================================
Field           Meaning
=============== ======================================================
pass_type       GRAM, FILTER, RE (MF and ITER in iterative mode)
pass_slot       Job slot
pass_hreg       H register used
pass_layers     Layers of the job (1 to 16)
pass_antennas   Antennas of the job (8 to 64)
pass_ainv_buf   A^-1 buffer read by a FILTER pass
pass_shift      FILTER: W requantization shift; RE: estimate shift
=============== ======================================================

The array pulses ``pass_done_valid`` with ``pass_done_type`` and
``pass_done_hreg`` once per pass, in acceptance order, in the cycle after
the pass's last read of H, W and A^-1. ``hreg_busy[1:0]`` is high from the
acceptance of a Gram or FILTER on a register until its ``pass_done``. W
slots are released when the last RE pass of the item is accepted; a later
FILTER writes W only after its own issue cycles.

Gram entries leave the array on ``gram_valid`` with ``gram_index[7:0]``
(the lower-triangle index ``i(i+1)/2 + j`` of lane 0's entry, lanes 1 to 3
hold the next three), ``gram_mask[3:0]``, ``gram_data`` (four complex
40-bit entries, lane ``L`` at ``[80L +: 80]`` with the real part low) and
``gram_last``. The solver accepts them without backpressure into its
input matrix, which the sequencer reserves with the solve command.

A FILTER pass reads A^-1 through ``ainv_rd_valid``, ``ainv_rd_buf`` and
``ainv_rd_index[5:0]`` (``t = 16j + k``); ``ainv_rd_data`` returns exactly
``VMD_AINV_RD_LATENCY`` cycles later with the entries
``(A^-1)[4j+L][k]`` for lanes ``L`` 0 to 3 (16-bit complex, lane ``L``
at ``[32L +: 32]``), zero for layers at or above the job's layer count.

Estimates leave the array on a 16-wide port: ``est_valid[15:0]``,
``est_re`` and ``est_layer`` (4 bits each per port), ``est_data`` (32
bits each, I low) and ``est_last`` on the final beat of a group. Direct
passes at 64 antennas use ports 0 to 3.

Solver
~~~~~~

======================= ========== ===============================================
Signal                  Direction  Meaning
======================= ========== ===============================================
solve_valid/ready       seq>solver Reserve the input matrix for the next Gram
solve_buf               seq>solver A^-1 buffer to fill (0 or 1)
solve_slot              seq>solver Job slot (the solver reads LAYER_MOD from it)
solve_layers            seq>solver Layer count
solve_sigma2[39:0]      seq>solver Normalized sigma^2 for the diagonal
solve_done_valid        solver>seq A^-1 buffer complete
solve_done_buf          solver>seq Buffer that completed
solve_done_slot         solver>seq Job slot of the item
solve_done_pivot        solver>seq Pivot underflow in this item
solve_done_shift[5:0]   solver>seq A^-1 exponent t for the pass shifts
ainv_release_valid      seq>solver Buffer ``ainv_release_buf`` is free again
item_valid/ready        solver>dem Per-item layer parameters, in item order
item_unbias             solver>dem 16 unbiasing gains u_l, UQ6.12
item_llr_scale          solver>dem 16 LLR weights, 5-bit exponent and
                                   13-bit mantissa
item_sinr               solver>dem 16 SINR values, UQ20.12 in 32 bits
item_pivot              solver>dem Item is pivot-flagged, its LLRs are zero
======================= ========== ===============================================

Demapper and write engine
~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer reserves estimate FIFO space with one group command per
group (``grp_valid``/``grp_ready``, ``grp_slot``, ``grp_prb_index``,
``grp_symbol_index`` counting data symbols, ``grp_item_first`` to take the
next item parameters, ``grp_drop`` to discard a failed job's group,
``grp_pivot`` to zero the LLRs and the SINR of an item whose pass shifts
are out of range (set on every group of the item), and ``grp_job_end``
for a marker entry that carries no estimates). A group with ``grp_item_first`` consumes an item even when
``grp_drop`` is set. The FIFO holds two groups of 12 REs by 16 layers, so
a group can be reserved while the previous one is still in the array or
draining.

Item parameters come from the solver on ``item_*`` and, for iterative
jobs, from ``vmd_iter_ctrl`` on ``iter_item_*`` in the same format. The
demapper takes the item of a group with ``grp_item_first`` from the port
that the MODE of the group's job names, so each source is read in its own
item order. Until ``vmd_iter_ctrl`` is wired, the top ties
``iter_item_valid`` low.

The demapper sends LLRs to the write engine on ``llr_valid``/``llr_ready``
with ``llr_slot``, ``llr_prb_index``, ``llr_symbol_index``, ``llr_re``,
``llr_layer0``, ``llr_layers`` (1 to 8), ``llr_data[511:0]`` (layer
``llr_layer0+j`` in bytes ``8j`` to ``8j+Qm-1``), ``llr_group_last`` and
``llr_job_end`` (a marker with no data). SINR records use ``sinr_valid``/
``sinr_ready`` with ``sinr_slot``, ``sinr_block_index`` and
``sinr_data[255:0]``. The SINR report inside the demapper follows the
group and item handshakes, and every SINR record of a job is accepted
before the job's ``llr_job_end``.

The write engine reports ``wr_job_done_valid`` with ``wr_job_done_slot``,
``wr_job_done_err``, ``wr_job_err_resp``, ``wr_job_err_addr`` and
``wr_job_llr_bytes`` once a job's end marker has passed and every one of its
data writes has its response. Under abort the end markers are dropped, so
those jobs report no done. The write engine also pulses ``wr_resp_valid``
with ``wr_resp_slot`` one cycle after each LLR or SINR write response and
shows on ``wr_llr_bytes`` (32 bits per slot) the LLR bytes of each slot
answered OKAY since the slot's last job end or flush. At the flush of an
abort the scheduler takes LLR_BYTES of a stopped job from
``wr_llr_bytes`` and ends its CYCLES at its last ``wr_resp_valid``, and a
job that had no write response counts to its record.

The scheduler then asks for the completion record on
``cpl_valid``/``cpl_ready`` with ``cpl_addr`` and ``cpl_data[511:0]``,
answered by ``cpl_done_valid`` and ``cpl_done_err``. Completion records
are written even under abort.
