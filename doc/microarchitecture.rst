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

Contracts between units
-----------------------

Every valid/ready pair follows the AXI rule: a transfer happens in a cycle
where both are high, valid never waits for ready, and the payload is stable
while valid is high and ready is low. Streams without a ready signal are
delivered into space that the receiver reserved beforehand, so they are
always accepted.

Job table
~~~~~~~~~

The scheduler exports ``job_desc``, the three validated 512-byte
descriptors as stored (slot ``s`` at bits ``[s*4096 +: 4096]``). Field
positions are the ``VMD_D_*`` ranges of ``vmd_defs.vh``. Every command
and stream item carries its job slot, and a unit reads the fields it needs
from the slot's descriptor. A slot's descriptor is stable from dispatch to
completion.

================== ========= ====================================================
Signal             Direction Meaning
================== ========= ====================================================
job_start_valid    sched>seq A validated job enters compute, in descriptor order
job_start_ready    seq>sched Sequencer can take another job (at most two active)
job_start_slot     sched>seq Slot of the job
job_fail[2:0]      sched>all Level per slot, set on the job's first read error;
                             no new read requests or passes for that slot
fetch_hint         seq>sched Pulse when the current job's read requests are
                             nearly all issued; the scheduler may fetch the next
                             descriptor after it
abort              sched>all Level from the abort request until flush
*_quiet            unit>sched Unit has no outstanding work it can still finish
flush              sched>all One-cycle pulse after every unit is quiet; empties
                             every buffer, FIFO and credit counter
================== ========= ====================================================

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
and ``rd_err_addr`` (the address of the first byte of the failing beat).
Every accepted request is delivered in full, with error beats flagged, so
credit accounting never depends on errors. Under ``abort`` the engine drops
the unissued remainder of its requests, drains the outstanding bursts into
the sinks and raises ``rd_quiet``.

Sample buffer
~~~~~~~~~~~~~

The sample buffer is written by the data stream and read with ``sb_rd_en``
(pop one beat); ``sb_rd_data`` and ``sb_rd_err`` follow exactly
``VMD_SB_RD_LATENCY`` cycles later. Popping an empty buffer is an
assertion failure. ``sb_count`` gives the beats held. Its depth is a
parameter (1,024 beats shipped).

Channel records and the conditioner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

One channel request brings one block with all its DMRS estimates (a
record is ``antennas x 64`` bytes, one 64-byte row per antenna). The
conditioner has two block slots. Blocks arrive in request order and fill
the slots alternately, starting with slot 0 after reset or flush. The
sequencer issues a channel request only while a block slot is free.

======================= ========= ================================================
Signal                  Direction Meaning
======================= ========= ================================================
hload_valid/ready       seq>cond  Load one item's H into an array H register
hload_slot              seq>cond  Job slot
hload_block_slot        seq>cond  Channel buffer block slot (0 or 1)
hload_est0, hload_est1  seq>cond  Estimate indices (hold uses est0 only)
hload_weight[15:0]      seq>cond  Interpolation weight, UQ1.15, 0 in hold mode
hload_hreg              seq>cond  Array H register (0 or 1)
hload_release           seq>cond  Last load from this block slot; free it after
hload_done_valid        cond>seq  H register written (one row per cycle)
hload_done_hreg         cond>seq  Register that was written
hload_done_exp[3:0]     cond>seq  Block exponent e of the item
hload_done_sigma2[39:0] cond>seq  Normalized noise variance for the Gram diagonal
block_free_valid        cond>seq  A block slot was released
======================= ========= ================================================

The data lane between the sample buffer and the array sits inside the
conditioner and the array and is timed by the array.

Array passes
~~~~~~~~~~~~

The sequencer starts a pass with ``pass_valid``/``pass_ready``. The array
raises ``pass_ready`` when it can begin the issue cycles of another pass.
A pass never stalls once started. The sequencer starts a pass only when its
inputs are present (a whole group of samples in the sample buffer, H in the
PEs, A^-1 ready, free W slots) and the space for its results is reserved.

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

Gram entries leave the array on ``gram_valid`` with ``gram_index`` (the
lower-triangle index ``i(i+1)/2 + j`` of lane 0's entry, lanes 1 to 3 hold
the next three), ``gram_mask[3:0]``, ``gram_data`` (four complex 40-bit
entries, lane ``L`` at ``[80L +: 80]`` with the real part low) and
``gram_last``. The solver accepts them without backpressure into its
input matrix, which the sequencer reserves with the solve command.

A FILTER pass reads A^-1 through ``ainv_rd_valid``, ``ainv_rd_buf`` and
``ainv_rd_index`` (``t = 16j + k``); ``ainv_rd_data`` returns exactly
``VMD_AINV_RD_LATENCY`` cycles later with the entries
``(A^-1)[4j+L][k]`` for lanes ``L`` 0 to 3 (16-bit complex, lane ``L``
at ``[32L +: 32]``), zero for layers at or above the job's layer count.

Estimates leave the array on a 16-wide port: ``est_valid[15:0]``,
``est_re`` (4 bits each), ``est_layer`` (4 bits each), ``est_data`` (32
bits each, I low) and ``est_last`` on the final beat of a group.

Solver
~~~~~~

======================= ========== ===============================================
Signal                  Direction  Meaning
======================= ========== ===============================================
solve_valid/ready       seq>solver Reserve the input matrix for the next Gram
solve_buf               seq>solver A^-1 buffer to fill (0 or 1)
solve_slot, solve_layers seq>solver Job slot and layer count
solve_sigma2[39:0]      seq>solver Normalized sigma^2 for the diagonal
solve_done_valid        solver>seq A^-1 buffer complete
solve_done_buf          solver>seq Buffer that completed
solve_done_pivot        solver>seq Pivot underflow in this item
solve_done_shift[5:0]   solver>seq A^-1 exponent for the W and estimate shifts
ainv_release_valid/buf  seq>solver Buffer free after its FILTER pass
item_valid/ready        solver>dem Per-item layer parameters, in item order
item_unbias             solver>dem 16 unbiasing gains 1/mu
item_llr_scale          solver>dem 16 LLR weights from SINR
item_sinr               solver>dem 16 SINR values for the report
item_pivot              solver>dem Item is pivot-flagged, its LLRs are zero
======================= ========== ===============================================

Demapper and write engine
~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer reserves estimate FIFO space with one group command per
group (``grp_valid``/``grp_ready``, ``grp_slot``, ``grp_prb_index``,
``grp_symbol_index`` counting data symbols, ``grp_item_first`` to take the
next item parameters, ``grp_drop`` to discard a failed job's group, and
``grp_job_end`` for a marker entry that carries no estimates). The FIFO
holds two groups of 12 REs by 16 layers, so a group can be reserved while
the previous one is still in the array or draining.

The demapper sends LLRs to the write engine on ``llr_valid``/``llr_ready``
with ``llr_slot``, ``llr_prb_index``, ``llr_symbol_index``, ``llr_re``,
``llr_layer0``, ``llr_layers`` (1 to 8), ``llr_data[511:0]`` (layer
``llr_layer0+j`` in bytes ``8j`` to ``8j+Qm-1``), ``llr_group_last`` and
``llr_job_end`` (a marker with no data). SINR records use ``sinr_valid``/
``sinr_ready`` with ``sinr_slot``, ``sinr_block_index`` and
``sinr_data[255:0]``.

The write engine reports ``wr_job_done_valid`` with ``wr_job_done_slot``,
``wr_job_done_err``, ``wr_job_err_resp``, ``wr_job_err_addr`` and
``wr_job_llr_bytes`` once a job's end marker has passed and every one of its
data writes has its response. The scheduler then asks for the completion
record on ``cpl_valid``/``cpl_ready`` with ``cpl_addr`` and
``cpl_data[511:0]``, answered by ``cpl_done_valid`` and ``cpl_done_err``.
