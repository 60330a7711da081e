Verification
============

Velletri-MUD is verified against a bit-accurate NumPy transaction model of
a job, written from the specification without reading the RTL. The model's
case generator (``dv/model/gen_cases.py``) turns a case definition in
``dv/tests/cases`` into a memory image, the expected output image and a
ring set-up. The top-level testbench loads the image into a behavioral AXI
memory, drives the registers as software would and compares every output
byte with the model. Bound SystemVerilog checkers (``dv/checkers``) assert
the handshakes, FIFOs and invariants of every unit in every run, and
SymbiYosys proves ordering, exactly-once delivery and progress at small
sizes (``dv/formal``).

Every test is listed in a ``tests.txt`` next to its sources and is run with
``python3 dv/run_tests.py <suite> -k <name>``. A test passes only if it
exits 0, prints a line starting with ``PASS`` and prints no line starting
with ``FAIL``. Set ``VMD_BUILD`` to keep your builds apart from other
runs.

Testbench
---------

The testbench (``dv/tb/vmd_tb_top.sv``) instantiates ``vmd_top`` with its
shipped parameters, the AXI memory on the master port and an AXI4-Lite
driver on the slave port. It is built by Verilator with ``--timing
--assert`` and run from random initial state (``--x-initial unique``,
``+verilator+rand+reset+2`` and a seed). ``run_tb.py --build pe16`` builds
it instead on the 16-PE file list, whose defines set PE_COUNT and
BURST_BEATS in the testbench too, in its own folder (``tb_top_pe16``).

================================ ===========================================================
Piece                            Role
================================ ===========================================================
``dv/tb/vmd_axi_mem.sv``         AXI4 slave memory: sparse image of 64-byte beats, hex load
                                 and dump, read latency (300 cycles from the AR handshake)
                                 with up to 64 bursts in flight and one beat per cycle after
                                 it, write latency (300 cycles from WLAST to BVALID, changed
                                 by the parameter, the plusarg ``+wr_latency`` or the case
                                 key ``wr_latency``), random stalls
                                 on every channel (one rate, or each channel's own, each
                                 stall one cycle or a run of cycles), RRESP
                                 and BRESP injection by address, a record of every byte
                                 written and of the bytes of bursts answered with an
                                 error, protocol checks (4 KB
                                 crossing, WLAST position, size, burst type, alignment,
                                 valid or payload dropped before ready)
``dv/tb/vmd_axil_master.sv``     AXI4-Lite driver: read and write tasks with random valid
                                 and ready delays, an access in the first cycle after reset
``dv/tb/vmd_tb_pkg.sv``          Hex image class and a seeded random source
``dv/tb/vmd_regs_dpi.cpp``       Register offsets taken from ``sw/vmd_regs.h`` through DPI
``dv/tb/run_tb.py``              Generates the case folder, builds and runs
``dv/tb/iterative_rtl.py``       Runs an iterative case with the estimate dump and
                                 compares the model's error with exact MMSE
================================ ===========================================================

The top-level testbench runs the memory at its default latencies, the
ones of the specification. The write engine's unit testbench answers
writes 50 cycles after WLAST, except in wr_rate_slow_bresp (300 cycles),
wr_abort (400) and wr_limit (1,000, which fills the 128 outstanding
bursts).

The build rejects some descriptor features with field code UNSUPPORTED
until they are implemented. ``BUILD_UNSUPPORTED`` in ``dv/tb/run_tb.py``
lists them, and it is the one place to change when a feature lands. A case
run with ``--as-built`` expects UNSUPPORTED for the listed features, so the
tests that use it follow the build. Every other case expects every feature
to work, and its test stays in ``dv/known_failures.txt`` with the reason
"feature not built yet" until the feature is built.

A case run goes as follows:

#. Read ``setup.txt``, ``regions.txt`` and ``expect.hex`` and load
   ``memory.hex`` into the memory.
#. Hold ``rst_n`` low for a random 8 to 40 cycles and read ID in the first
   cycle after release.
#. Program both rings, enable every interrupt, set CTRL.ENABLE and write
   the job count to DESC_PROD.
#. Wait for ``irq`` (or 2,000 cycles), read and clear IRQ_STATUS, read
   CPL_PROD, copy the new records out of the ring and advance CPL_CONS,
   until every record has arrived. A record that arrives without ``irq``
   having been high fails the run.
#. Compare every byte of every region with the expected image (records as
   copied from the ring), except the CYCLES field of each record. A job
   that got a data write response (LLR or SINR, OKAY or an error) must
   report CYCLES within 2 cycles of the span from its fetch request (seen
   by ``vmd_tb_fetch_probe``) to its last data write response, whatever
   its status, in this mode and in the contexts mode. Any other job's
   CYCLES must be nonzero and at most ``max_cycles`` (in the contexts
   mode, at most the span from its doorbell to its record's issue).
   Check that no byte outside the regions was written, that
   STATUS is idle and that the counters, LAST_TAG and LAST_STATUS match the
   records. When the model expects every job of the case to fail
   validation, check that the master read 8 beats per descriptor and
   nothing else.

When every record has arrived, the testbench prints the span from the
doorbell to the last write response, with the bursts and beats of the
master in that span.

Options move both rings to a nonzero start entry (the descriptors are
moved in the image, and DESC_INDEX is expected at the new entries), shrink
the completion ring and keep it full for a number of cycles after each
record, so that ring wrap and a full completion ring are tested with the
same case folders.

A cycle watchdog (``watchdog`` in ``setup.txt``, 5,000,000 cycles by
default) ends a hung run with ``FAIL``. With ``--dump`` the final memory
image is written to ``final.hex`` in the run's build folder.

Assertions in the testbench check, in every run, that no port accepts a
transfer while ``rst_n`` is low or in the cycle it is released, that
AXI4-Lite responses hold until taken, and that every AXI4 request has ID
0, no lock, at most BURST_BEATS beats and the cache and protection
attributes of AXI_ATTR.

Outcomes that depend on timing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model does not predict how far a job gets before an abort or an
injected error. For those runs the testbench reads each job's descriptor
from the image, finds the LLR and SINR regions that belong to it, and
treats the jobs in three ways:

================== ===============================================================
Job                Check
================== ===============================================================
Not affected       Every byte of its regions and its record, as in a normal run
Aborted or failed  TAG and DESC_INDEX of its record; for an injected error also
                   STATUS, DETAIL {stream, resp} and ERROR_ADDR (the aligned address
                   of the failing beat, or for a write error an aligned address
                   within one burst before the fault); its data regions are skipped
Never fetched      No byte of its regions or its record was written
================== ===============================================================

Error injection places the fault from the job's descriptor: ``data`` at an
offset into the first data symbol's samples of the job, ``chan`` into its
channel records, ``llr`` into the stream of UE 0 (or of the UE given as a
fifth field, ``llr:JOB:OFFSET:RESP:UE``) and ``sinr`` into its SINR
records (write responses), ``desc`` into the descriptor itself and ``cpl``
on the job's completion record. A descriptor read error must complete the
jobs before it and halt with FATAL_CAUSE 1 and FATAL_INDEX set to the
failing entry, with DESC_CONS at that entry. A completion write error must
leave the records before it, halt with FATAL_CAUSE 2 and FATAL_INDEX set to
the failing completion entry, and keep CPL_PROD at that entry with
DESC_CONS past it. The failing job and the jobs after it are then not
checked, because the halt stops them at any point and they get no record.

With ``--abort-at-record N`` the testbench writes CTRL.ABORT once N records
have arrived, waits for CTRL.ABORT to read 0 and STATUS.ABORT_DONE, and
enables the block again, so that the rest of the ring is fetched from
DESC_CONS. At least one job must have completed ABORTED, and those jobs are
compared by identity as above. ``--abort-at-cycle N`` does the same with the
abort written N cycles after the doorbell, which places it inside a job's
compute phase without a view of the RTL.

``--abort-at-filter N`` times the abort from an event instead. The
testbench watches the sequencer's pass port (``pass_valid``,
``pass_ready`` and ``pass_type`` of ``dut.u_array_seq``) and writes
CTRL.ABORT as soon as the Nth FILTER pass after the doorbell is accepted.
The write reaches the register unit a few cycles later, well inside the 64
issue cycles of a FILTER pass at 64 antennas. With ``--filter-iter-window
C`` only FILTER passes accepted at most C cycles after an ITER pass count,
so that the abort falls while ITER passes of an iterative job are still in
flight. A run whose Nth FILTER pass never comes fails. When ABORT_DONE is
seen, in every resumed abort, ``irq`` must have been high, CTRL must read
0 and STATUS must show ABORT_DONE with BUSY and HALTED clear, before
CTRL.ENABLE is written again.

The testbench also watches the sequencer's job start (``job_start_valid``
and ``job_start_ready``), its pass port and its ``abort`` and ``flush``
inputs. A pass accepted while ``abort`` or ``flush`` is high fails the run,
in every test, and so does a job start accepted while ``abort`` is high. In
the first cycle of every abort it prints the pass that the sequencer
presents and the passes in flight by type, counted from their acceptance to
their ``pass_done_valid`` (which comes in acceptance order), and at every
flush it prints the pass presented. With ``--pass-log FILE`` it writes the
cycle of every accepted pass and job start, of the first channel read of
every job and of the first write burst of every slice, counted from the
doorbell (from the start of a contexts run).

``dv/tb/abort_sweep.py`` places the abort from such a log. For each seed it
runs the case once without the abort, which must pass, and keeps the log.
Then it runs the case once per target and offset, with the abort written so
that it rises that many cycles after the target. A target is the Nth event
of a kind (GRAM, FILTER, RE, MF, ITER, START, CHAN or WB, the last two of a
given job). The two runs are taken to be the same cycle for cycle until the
abort is written, because the memory and the AXI4-Lite driver draw from
their own seeded generators and register reads do not reach the datapath.
The runs at offset 0 bear this out, since each of them found the target's
pass presented in the first cycle of the abort. The write is made with no
driver delay (``--abort-exact``), so the abort rises a fixed number of
cycles after it. The first run of a sweep measures that number and the
later runs use it. Every run is a resumed abort with ``--check-partial``
and ``--check-abort-order``, which requires the jobs before the abort to be
exact, then one run of ABORTED jobs in ring order with DETAIL and
ERROR_ADDR zero, then at least one job after re-enable. In a contexts run
the abort is added with ``--ctx-abort-cycle``, and ``--ctx-resume`` enables
the aborted context again once its abort is done, so that its unfetched and
later jobs must complete exactly after its ABORTED run, while the other
context's jobs must match the model whether or not their slices ran again.
``--require-hit`` fails a sweep in which, for some seed and target, no run
raised the abort in the target's own cycle. ``--require-in-flight TYPE``
fails a run with no pass of that type in flight when the abort rose, and
``--require-replay`` fails a contexts sweep in which no job of another
context read its samples again, as a slice that runs again does.

With ``--check-partial`` the aborted and failed jobs are checked further.
Every byte that was written in their LLR and SINR regions must equal the
model, and LLR_BYTES of their records must equal the LLR bytes written by
bursts that were answered OKAY. For a write error injected on a UE's
stream, ERROR_ADDR must be exactly the first data byte of the first burst
answered with the error, and the testbench prints how many write bursts of
the job the memory accepted after that response. That count is not
checked, because the interface gives the block no reaction time.

The options ``--ar-stall``, ``--r-stall``, ``--aw-stall``, ``--w-stall``
and ``--b-stall`` give a channel its own stall percentage in place of
``--backpressure``. ``--ar-stall-run`` to ``--b-stall-run`` make each
stall of that channel last a run of cycles, so that a low percentage gives
long stretches of ready (or valid on R and B) low. A run of 1, the
default, draws every cycle afresh as before. On R and B the run counts
only cycles in which a beat or a response is due.

Tests
-----

Memory model, driver and header
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These run in the ``test`` suite now.

=========================== ====================================================================
Test                        Checks
=========================== ====================================================================
tb_selftest                 Hex load of ``dv/tests/cases/tb_selftest/memory.hex`` and a dump
                            round trip. 64 back-to-back 16-beat reads at no backpressure: first
                            beat 301 cycles after the AR handshake (latency 300 plus the
                            handshake cycle), 1,024 beats in 1,326 cycles, 64 bursts in flight.
                            400 random reads and 300 random writes with random strobes, data
                            before address half of the time, compared with a golden image and
                            the strobe record. RRESP and BRESP injection. Provoked 4 KB
                            crossing, early WLAST and changed AR payload are each caught.
                            Reset with 8 bursts in flight drops them and returns nothing
                            stale. The AXI4-Lite driver against a register model: a write in
                            the first cycle after reset, 300 random accesses with strobes and
                            SLVERR offsets, an access cut off by reset
tb_selftest_backpressure    The same at 30 percent stalls on every channel, seed 2
tb_regs_header              Every value of ``sw/vmd_regs.h`` against ``rtl/vmd_defs.vh`` (256
                            values), names without a counterpart on either side, and a
                            compile of the header with its layout assertions
=========================== ====================================================================

Four one-line faults planted in a copy of the memory model (RLAST one beat
early, read latency one cycle longer, write strobes ignored, 4 KB check
removed) each made tb_selftest fail.

Top level
~~~~~~~~~

These run from ``dv/tb/tests.txt``. Each line is a ``run_tb.py``
command unless it names another script. The tests of this first table run
with ``--as-built``, in direct mode at 64 antennas unless the case says
otherwise.

======================== ================================================= ==========================================
Test                     Command                                           Covers
======================== ================================================= ==========================================
top_regs                 ``regs``                                          Reset values at the header's offsets, ID
                                                                           and VERSION, RW read-back with strobes,
                                                                           read-only and unmapped offsets, ring
                                                                           registers locked while enabled, SIZE
                                                                           write clearing the indices, abort while
                                                                           idle, irq against IRQ_STATUS
top_reset_alone          ``reset-alone --seed 2``                          Five resets of random length with
                                                                           registers written between them, first-
                                                                           cycle ID read after each
top_reset_traffic        ``case tb_errors --reset-traffic``                Reset 500 to 4,000 cycles after the
                                                                           doorbell with STATUS.BUSY set, then the
                                                                           full case again
top_smoke                ``case smoke``                                    64 x 4 and 64 x 16 with two UEs
top_layers               ``case tb_layers``                                1, 2, 4, 8 and 16 layers
top_layers_one           ``case tb_layers_one``                            One layer at 16QAM, 64QAM and 256QAM, at
                                                                           8, 32 and 64 antennas
top_mods                 ``case tb_mods``                                  QPSK, 16QAM, 64QAM, 256QAM
top_ues                  ``case tb_ues``                                   One UE, 3 UEs, 8 UEs and 16 UEs with
                                                                           mixed modulations
top_prbs                 ``case tb_prbs``                                  1 PRB, 6 PRBs, starts 268 and 272
top_masks                ``case tb_masks``                                 Masks 0x3fff, 0x3ffb, 0x2000, 0x1111
top_unaligned            ``case tb_unaligned``                             Unaligned sample, channel, LLR and SINR
                                                                           addresses
top_back_to_back         ``case tb_back_to_back --backpressure 20``        Six jobs at 64 x 16, 256QAM, stalls
top_exponent             ``case tb_exponent``                              Channel at full scale and 40 dB below
top_corners              ``case corners``                                  16 x 16, rank-deficient with zero noise
                                                                           (pivot flag), zero channel
top_whitening            ``case whitening``                                Whitening, one zero-variance antenna
top_invalid              ``case invalid``                                  Every field code, and UNSUPPORTED for an
                                                                           iterative descriptor
top_slverr_data          ``case tb_errors --inject data:1:0x2000``         SLVERR on samples mid-job, later jobs
                                                                           proceed
top_slverr_chan          ``case tb_errors --inject chan:1:0x40``           SLVERR on a channel record
top_decerr_llr           ``case tb_errors --inject llr:0:0x100:3``         DECERR on an LLR write
top_desc_read_error      ``case tb_errors --inject desc:2:0x40``           Fatal halt after jobs 0 and 1 complete
top_abort_outstanding    ``case tb_abort --abort-outstanding 32``          Abort with 32 reads outstanding
top_random_1 to _4       ``case random:<seed> --backpressure 20``          Mixed slots drawn from seeds 1 to 4, with
                                                                           unbuilt features rejected as UNSUPPORTED
top_built_1 to _4        ``case built:<seed>:6``                           Six-job slots drawn only from the built
                                                                           features, with stalls on most
top_pivot                ``case tb_pivot``                                 Rank-deficient and all-zero channels with
                                                                           zero noise at 64 antennas
top_accuracy             ``accuracy_rtl.py``                               The nine 64 x 16 accuracy points, estimates
                                                                           bit for bit against the model
top_ring_wrap            ``case tb_layers --ring-start 6``                 Both rings start at entry 6 of 8 and wrap
top_cpl_full             ``case tb_back_to_back --cpl-log2 1               A two-entry completion ring kept full for
                         --cpl-hold 3000``                                 3,000 cycles after each record
top_throughput (long)    ``case tb_throughput``                            Two back-to-back slots of 273 PRBs at 64
                                                                           x 16, 256QAM, 13 data symbols, each
                                                                           record's CYCLES at most 245,760
top_slverr_sinr          ``case tb_errors --inject sinr:1:0x20``           SLVERR on a SINR record write
top_decerr_data          ``case tb_errors --inject data:0:0x3000:3``       DECERR on samples
top_decerr_chan          ``case tb_errors --inject chan:2:0x0:3``          DECERR on the first channel beat
top_slverr_cpl           ``case tb_errors --inject cpl:1:0``               Fatal completion write error on job 1
top_hold_intervals       ``case tb_hold --backpressure 10``                Hold over 1 to 4 DMRS intervals, indices
                                                                           that go back and forth
top_shift_range          ``case tb_shift_range``                           14-layer blocks at block exponent 14 and
                                                                           zero noise with ``t`` at ``e + 9`` (pass
                                                                           shifts out of range, item flagged), at
                                                                           ``e + 12`` and at ``e + 14``; PIVOT_BLOCKS
                                                                           and FLAGS count the flagged items
======================== ================================================= ==========================================

Features
~~~~~~~~

The tests below expect every feature to work. Each case names the
features it needs in its title, so that a test passes as soon as those
features are built.

=========================== ============================================ ==============================================
Test                        Case and options                             Covers
=========================== ============================================ ==============================================
top_antennas                ``tb_antennas``                              Every antenna count from 8 to 64, up to
                                                                         min(16, antennas) layers, 16 x 16, 256QAM
                                                                         over 13 symbols at 8 and 16 antennas
top_exponent_packed         ``tb_exponent_packed``                       Full scale and 40 dB below at 8 and 16
                                                                         antennas
top_blocks                  ``tb_blocks --backpressure 20``              2- and 4-PRB blocks with a short last block,
                                                                         64 x 16 at 256QAM, a block shorter than its
                                                                         size, starts near PRB 272
top_interp                  ``tb_interp``                                Interpolation with weights 0 and 32768 at
                                                                         both ends of the mask, full mask
top_blocks_interp           ``blocks_interp``                            Blocks, interpolation and packing together
top_whiten                  ``tb_whiten``                                Unequal variances, one dead antenna among 63
                                                                         at variance 10,000 (whitened and not), every
                                                                         variance zero, with a pivot on a
                                                                         rank-deficient channel
top_iterative               ``tb_iterative``                             Iterative at 1, 2, 4, 8 and 16 layers, all
                                                                         modulations, ITERS 1 to 4 (4 also at 16
                                                                         layers), up to 8 UEs
top_iterative_time          ``tb_iter_time``                             Iterative with interpolation and with hold
                                                                         over 3 and 4 intervals
top_iterative_blocks        ``tb_iter_blocks --backpressure 20``         Iterative with 2- and 4-PRB blocks, 64 x 16
                                                                         at 256QAM with a short last block
top_iterative_square        ``tb_iter_square``                           Iterative at 8 x 8, 16 x 16 and 24 x 16
top_iterative_mixed         ``iterative``                                Iterative with interpolation, 2-PRB blocks,
                                                                         whitening and 16 and 24 antennas
top_iterative_unequal_power ``iterative_rtl.py tb_iter_unequal``         64 x 8, eight UEs, UE 0 10 dB above the
                                                                         others, ITERS 3: every layer of the model
                                                                         within 0.3 dB of exact MMSE error, RTL bytes
                                                                         and estimates equal to the model
top_convergence             ``iterative_rtl.py tb_iter_convergence       The convergence target at 64 x 8, Rayleigh,
                            --check mean``                               20 dB, ITERS 3, 3,072 REs per layer: mean
                                                                         SINR of the model's unbiased estimates
                                                                         within 0.3 dB of exact MMSE, RTL equal to
                                                                         the model
top_direct_then_iterative   ``tb_direct_iter --backpressure 30``         Direct 16-layer 1-PRB jobs of one data
                                                                         symbol, each followed by an iterative job
top_iterative_then_direct   ``tb_iter_direct --backpressure 30``         The reverse order
top_iter_* and top_packed_* ``tb_errors_iter``, ``tb_errors_packed``     In iterative mode and at 16, 24 and 40
                                                                         antennas: every field code
                                                                         (``tb_invalid_*``), SLVERR and DECERR on
                                                                         descriptor, channel and sample reads and on
                                                                         LLR, SINR and completion writes, abort with
                                                                         32 reads outstanding (``tb_abort_*``), pivot
                                                                         underflow (``tb_pivot_*``) and reset in
                                                                         mid-traffic with an ID read in the first
                                                                         cycle after it
top_sweep_1 to _4           ``sweep:<seed>``, 10 to 30 percent stalls    Three to six jobs per seed drawn across the
                                                                         whole range: antennas, layers, UE grouping
                                                                         and modulations, PRB start and count, masks,
                                                                         blocks, hold indices and interpolation
                                                                         weights, whitening and noise profiles, per-UE
                                                                         power, direct and iterative with ITERS 1 to
                                                                         4, unaligned addresses and invalid fields
top_slot40                  ``tb_slot40 --inject data:3:0x40             40 sweep jobs in one ring, SLVERR on job 3,
                            --abort-at-record 20 --backpressure 10``     an abort after 20 records, then the rest of
                                                                         the ring; every region byte for byte,
                                                                         nothing written outside, span reported
top_slot_16ues (long)       ``tb_slot_16ues``                            Two back-to-back slots of 273 PRBs, 64 x 16,
                                                                         256QAM, 13 symbols, 16 one-layer UEs, each
                                                                         record's CYCLES at most 245,760 with
                                                                         300-cycle read and write latency
top_fast_fading (long)      ``tb_fast_fading``                           150 PRBs, 64 x 16, 256QAM, ITERS 2,
                                                                         interpolated per symbol, 13 symbols, CYCLES
                                                                         at most 245,760 with 300-cycle read latency
top_rate_hold_two (long)    ``tb_rate_hold2``                            205 PRBs at 64 x 16, 256QAM, 13 symbols, two
                                                                         hold intervals per 1-PRB block, CYCLES at
                                                                         most 245,760 (the rate table's figure)
top_rate_a8, _a16, _a32     ``tb_rate_a8``, ``tb_rate_a16``,             273 PRBs at 8 x 8, 16 x 16 and 32 x 16,
(long)                      ``tb_rate_a32``                              256QAM, 13 symbols, 1-PRB blocks held over
                                                                         one interval, CYCLES at most 245,760
top_rate_interp4_l1 to _l16 ``tb_rate_interp4_l1`` to ``_l16``           4-PRB blocks interpolated per symbol at 64
(long)                                                                   x 1, 4, 8 and 16 with 273, 273, 261 and 126
                                                                         PRBs, CYCLES at most 245,760
top_rate_interp1_l1 to _l16 ``tb_rate_interp1_l1`` to ``_l16``,          1-PRB blocks interpolated per symbol at 64
and _a32 (long)             ``tb_rate_interp1_a32``                      x 1, 4, 8 and 16 with 273, 123, 65 and 31
                                                                         PRBs and at 32 x 1 with 273, CYCLES at most
                                                                         245,760
top_sweep_long (long)       ``sweep:100:24``, 20 percent stalls          24 sweep jobs
=========================== ============================================ ==============================================

Each random draw prints one line per job with the keys it drew, so a
failing seed can be turned into a case file.

The sweeps and top_slot40 once had ``--as-built`` twins. With
``BUILD_UNSUPPORTED`` empty, those drew and expected exactly the same jobs,
so they were removed. Add them back with ``--as-built`` if a feature is
ever left out of a build.

Write path, abort in flight and hand-over
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These expect every feature to work and compare every region with the
model. The write tests stall AW, W and B at their own rates, and the
others stall every channel at 20 percent. ``tb_wr_ues`` holds a 64 x 16
job of 16 one-layer UEs with mixed modulations, a 16-layer job of seven
UEs of one to four layers with unaligned bases, a 12-layer job of eight
UEs, and a second 16-UE job in another modulation order.

============================== ============================================ ==============================================
Test                           Case and options                             Covers
============================== ============================================ ==============================================
top_wr_ues_mixed               ``tb_wr_ues``, AW 40, W 25, B 50 percent     Every UE's stream byte for byte under write
                                                                            stalls
top_wr_ues_stall_bresp         ``tb_wr_ues --inject llr:0:0x534:2:5``,      SLVERR on UE 5 of the 16-UE job, in chunk 18
                               AW 20, W 40, B 30 percent                    of 32, mid-chunk: WRITE_ERROR, exact
                                                                            ERROR_ADDR, LLR_BYTES equal to the bytes
                                                                            answered OKAY, every written byte equal to
                                                                            the model, later jobs exact
top_wr_ues_stall_decerr        ``tb_wr_ues --inject llr:1:0x1710:3:2``,     DECERR on UE 2 (four layers) of the
                               AW 50, W 10, B 60 percent                    unaligned 16-layer job, in chunk 20 of 39,
                                                                            with the same checks
top_abort_flight_direct_*      ``tb_abort_flight_direct``,                  Abort at cycle N of a 6-PRB, 13-symbol direct
                               ``--abort-at-cycle N``                       64 x 16 job while its RE and FILTER passes
                                                                            run, then direct jobs after re-enable
top_abort_flight_iter_next_*   ``tb_abort_flight_then_iter``                The same, then iterative jobs
top_abort_flight_packed_*      ``tb_abort_flight_then_packed``              The same, then jobs packed at 16 antennas
top_abort_flight_iter_*        ``tb_abort_flight_iter``                     Abort at cycle N of a 4-PRB, 13-symbol
                                                                            iterative 64 x 16 job at ITERS 3 while its
                                                                            ITER passes run, then direct jobs
top_iter_handover_16           ``tb_iter_handover``                         16 back-to-back single-UE iterative jobs of
                                                                            one data symbol with 1-PRB blocks, ITERS 1
                                                                            to 4, 1 to 16 layers; span and CYCLES printed
top_iter_handover_alt          ``tb_iter_handover_alt``                     16 direct and iterative jobs in turn, one
                                                                            data symbol and 1-PRB blocks each, direct
                                                                            jobs of 8 and 13 to 16 layers
============================== ============================================ ==============================================

The abort tests run with ``--check-partial``. N is 1,500, 3,500 and 5,500
cycles (suffixes _1 to _3). In runs of the same cases and seeds without the
abort the first job takes 6,149 to 6,311 cycles. When the abort came, the
direct first job had no LLR bytes answered at 1,500 cycles (with 41 to 43
reads outstanding), 41 to 42 percent at 3,500 and 86 to 87 percent at
5,500, and the iterative one 8, 46 and 83 percent. A job that was fetched
before the abort completes ABORTED as well, so each case has three jobs
of its kind after the first.

Slices in the sequencer and the write engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The top level ties every entry's ``job_slice`` to one slice from PRB 0
over the job's PRBs, so slices are run in the unit testbenches only. The
sequencer's testbench cuts each job with ``--slice L`` into slices of
``L`` PRBs rounded up to whole blocks (``-1`` draws a length of 1 to 8 per
job), and each slice becomes an entry with the job's descriptor. Every
slice is checked against the job's walk restricted to its blocks, and in
random runs the data and channel requests, group commands and item
records of the slices, taken in order, must equal the whole job's. The
write engine's testbench sends each slice's LLR words and SINR records
with the job's PRB and block indices, and memory must end up holding
exactly the whole jobs' bytes.

============================== ==========================================================
Test                           Covers
============================== ==========================================================
array_seq_slice_block2         2-PRB blocks, slices of 4 PRBs
array_seq_slice_block4         4-PRB blocks, slices of 8 PRBs
array_seq_slice_short_block2   9 PRBs in 2-PRB blocks: slices of 4, 4 and 1 PRB, the last
                               one a short block
array_seq_slice_short_block4   10 PRBs in 4-PRB blocks: slices of 4, 4 and 2 PRBs
array_seq_slice_interp         Interpolated channel, slices of one or two blocks
array_seq_slice_packed         24 antennas, a random slice length per job
array_seq_slice_iter           Direct and iterative jobs, a random slice length per job
array_seq_slice_fail           Read errors of single slices at random times
array_seq_slice_abort          Abort with slices in flight, then the remaining slices
wr_slices                      Six jobs of 2- or 4-PRB blocks in slices of one to three
                               blocks, two of them with a short last block
wr_cancel                      ``job_cancel`` of one entry once its first bytes are
                               answered OKAY: its later bursts are dropped, none is
                               presented after the cancel, and it ends with the bytes
                               answered OKAY. Writes are answered 200 cycles after WLAST
============================== ==========================================================

Every write engine run also compares each ``wr_resp_valid`` report with
the bus response of its burst, and wr_errors and wr_error_mid require the
first failing response of a job to name its code and the first byte of
its burst.

Reduced builds
~~~~~~~~~~~~~~

The 16-PE layout build runs on its own Verilator build with ``--build
pe16``. ``VARIANTS`` in ``dv/tb/run_tb.py`` gives its file list and what
it rejects (iterative mode and more than 16 antennas, from the interface
chapter's table), and ``--as-built`` makes the model expect UNSUPPORTED
for exactly those jobs.

============== ============================ ==================================================
Test           Case and options             Covers
============== ============================ ==================================================
top_pe16_limit ``pe16_limit``, as built     16 x 16, 16 x 4 with two UEs, and 8 x 3 packed
                                            two REs to the 16 PEs, byte for byte against the
                                            model
top_pe16_over  ``pe16_over``, as built      24 and 64 antennas, and iterative mode at 16
                                            antennas, each DESC_INVALID with UNSUPPORTED,
                                            and no read but the three descriptors
============== ============================ ==================================================

Before the antenna rule, a 24 x 2 QPSK job of one PRB on the 16-PE build
completed with status OK and 4 of its 140 region bytes (its SINR record)
different from the model.

The tests below run the other direct-mode features on the 16-PE build,
with its refusal of iterative mode, errors, abort and contexts. The case
runs use ``--as-built``, and every byte and completion record is compared
with the model. Every job is at 8 or 16 antennas unless the row says
otherwise. Contexts mode has no ``--as-built``, so its case holds only
jobs that the build runs.

========================== ========================================= ===================================================
Test                       Case and options                          Covers
========================== ========================================= ===================================================
top_pe16_interp            ``pe16_interp``, 10 percent stalls        Interpolation over 2- and 4-PRB blocks with weights
                                                                     0, 32768 and eight between them, a job on PRBs 270
                                                                     to 272 at unaligned addresses, and hold over three
                                                                     DMRS estimates on 4-PRB blocks
top_pe16_whiten            ``pe16_whiten``                           Whitening with spread variances, a dead antenna at
                                                                     variance 10,000 whitened and not, a zero-variance
                                                                     antenna, zero noise, and a rank-deficient channel
                                                                     at zero noise (pivot flag)
top_pe16_iterative         ``pe16_iterative``                        Iterative descriptors at 8, 16, 32 and 64 antennas,
                                                                     one with blocks, interpolation and whitening, each
                                                                     DESC_INVALID with UNSUPPORTED, and five with an
                                                                     earlier rule broken (ITERS, BLOCK, ANTENNAS,
                                                                     LAYER_UE, STRIDE) that must give that rule's code,
                                                                     between two direct jobs
top_pe16_iterative_refused ``pe16_iterative_refused``                The ten refused descriptors alone, so that the
                                                                     testbench requires 8 read beats per descriptor and
                                                                     no other read
top_pe16_errors            ``pe16_errors --inject data:1:0x400       SLVERR on the samples of the second of two 16 x 8
                           --check-partial``, 10 percent stalls      jobs, then an invalid SYMBOL_CFG, a 32-antenna job
                                                                     (UNSUPPORTED) and an 8 x 4 job with 2-PRB blocks
top_pe16_abort             ``pe16_abort --abort-at-cycle 2000        Abort 2,000 cycles after the doorbell while a
                           --check-partial``, 20 percent stalls      16 x 16 job of 4 PRBs computes, then the rest of
                                                                     the ring
top_pe16_contexts          ``contexts pe16_ctx_two``, 10 percent     Two contexts at SLICE_PRBS 2 and 4, with 1-, 2- and
                           stalls                                    4-PRB blocks, interpolation and whitening, each job
                                                                     against the model of the job run alone
========================== ========================================= ===================================================

In the runs at the seeds of ``dv/tb/tests.txt``, the abort stopped the
16 x 16 job after 13,824 of its 79,872 LLR bytes and the next job before
any. In top_pe16_iterative the master read 240 beats, which are exactly
the 12 descriptors and the inputs of the two direct jobs. That count was
taken from the log and is not checked by the testbench. The seven tests
took 58 s of CPU together on the shared machine, without the build
(``python3 dv/run_tests.py test -k top_pe16``, a part of ``make test``).

The same cases also passed in single runs outside the suite, with options
that are not in it: aborts at 1,000, 3,000 and 4,500 cycles and after the first record,
a channel read error, LLR (DECERR on UE 1) and SINR write errors, a
descriptor read error, a completion write error, reset in mid-traffic,
both rings starting at entry 6, and 20 or 30 percent stalls on the
interpolation, whitening and contexts cases.

Abort on a FILTER pass and full queues
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These compare every region with the model as well. The abort tests run
with ``--check-partial`` and 20 percent stalls on every channel, and time
the abort from the sequencer's pass issue (``--abort-at-filter``) rather
than from a cycle count. FILTER passes run only in direct mode, so the
iterative variant aborts at a direct FILTER pass that follows an ITER pass
of the job before it. ``tb_abort_filter`` holds seven direct 64-antenna
jobs of one to three PRBs and two to four data symbols, and
``tb_abort_filter_iter`` four iterative jobs (ITERS 1 to 4) each followed
by a direct job of 2 to 16 layers.

============================== ============================================ ==============================================
Test                           Case and options                             Covers
============================== ============================================ ==============================================
top_abort_filter_first         ``tb_abort_filter --abort-at-filter 1``      Abort at the first FILTER pass of the slot,
                                                                            before any LLR write: the three fetched jobs
                                                                            ABORTED with no LLR bytes, the other four
                                                                            exact after re-enable
top_abort_filter_direct        ``tb_abort_filter --abort-at-filter 4``      Abort at the second FILTER pass of job 1: job
                                                                            0 completes OK, job 1 ABORTED after some of
                                                                            its LLR writes, jobs 2 and 3 ABORTED, jobs 4
                                                                            to 6 exact after re-enable
top_abort_filter_iter          ``tb_abort_filter_iter --abort-at-filter 1   Abort at the first direct FILTER pass
                               --filter-iter-window 16``                    accepted within 16 cycles of an ITER pass, so
                                                                            that FILTER and ITER passes are in flight
                                                                            together; iterative and direct jobs exact
                                                                            after re-enable
top_abort_chan_wait            ``tb_abort_chan_wait --abort-at-cycle 344    Abort just after the first channel request
                               --require-flush-waiting``                    of a direct 56 x 14 job with 4-PRB blocks
                                                                            and four estimates (14,336 bytes). The read
                                                                            engine drops the request's unissued bursts,
                                                                            so the first H load still waits for its
                                                                            block at the flush and is withdrawn there.
                                                                            The test fails unless such a flush is
                                                                            counted
top_abort_sweep_direct         ``abort_sweep.py case                        The abort raised 2 cycles before to 2 after
                               tb_abort_sweep_direct``, offsets -2 to 2,    job 0's first channel read, the second job
                               seeds 1 to 3, ``--require-hit``              start, Gram passes 1 and 2, FILTER pass 1
                                                                            and RE passes 1 and 2 of a 2-PRB 64 x 16
                                                                            direct job with three data symbols, and
                                                                            four short jobs behind it
top_abort_sweep_iterative      ``abort_sweep.py case tb_abort_sweep_iter``, The same around job 0's first channel read,
                               offsets -2 to 2, seeds 1 to 3,               the second job start, Gram pass 1, MF pass 1
                               ``--require-hit``                            and ITER passes 1, 2 and 8 of a 2-PRB 64 x 8
                                                                            iterative job at ITERS 2, with direct and
                                                                            iterative short jobs behind it
top_abort_filter               ``abort_sweep.py case tb_abort_filter``,     The abort raised 1 to 48 cycles after FILTER
                               offsets 1 to 48, seed 4,                     passes 1, 2 and 4 were accepted. Every run
                               ``--require-in-flight FILTER``               must have a FILTER pass in flight in the
                                                                            first cycle of the abort
top_fifo_fill                  ``tb_fifo_fill``, stall runs: AR 1 percent   Eight jobs of every class (16 one-layer UEs,
                               of 600 cycles, R 1 of 800, AW 1 of 800, W 2  iterative, 8 and 16 antennas with unaligned
                               of 800, B 1 of 600                           bases, 16 1-PRB blocks of one data symbol,
                                                                            2-PRB blocks) byte for byte while the queues
                                                                            of the read engine, solver, demapper, SINR
                                                                            report and write engine run full
============================== ============================================ ==============================================

In every abort test the write of CTRL.ABORT completed 5 to 7 cycles
after the FILTER pass was accepted, inside its 64 issue cycles, and the
sequencer's checker counted the abort with a FILTER pass in flight
(``c_abort_filter_in_flight``), in top_abort_filter_iter with ITER passes
in flight too (``c_abort_filter_iter_in_flight``). The FILTER passes came
1,530, 3,314 and 2,795 cycles after the doorbell. In
top_abort_filter_direct job 1 had 3,840 LLR bytes answered OKAY when it
stopped, and in top_abort_filter_iter the iterative job 0 had 2,688.

In the three sweeps the abort rose 6 cycles after its write started in
every run, and the runs without the abort put each target at the same
cycle for every seed. In the direct case job 0's first channel read came
345 cycles after the doorbell, the second job start at 788, its Gram
passes at 886 and 976, its first FILTER pass at 1,542 and its RE passes at
1,607 and 1,655. In the iterative case they came at 345, 768, 884 (Gram),
918 (MF), and 1,014, 1,040 and 1,212 (ITER passes 1, 2 and 8). Each of
the 105 runs of each sweep passed, with job 0 and in most runs job 1
ABORTED and the other jobs exact after re-enable. The 21 runs at offset 0
raised the abort in the target's own cycle. For a pass that is the cycle in
which ``pass_ready`` taken from a register of ``abort`` would still be
high, so the monitor fails such a design there. A pass was presented in the
first cycle of the abort in 33 direct and 15 iterative runs. All 24 runs of
top_abort_filter had one FILTER pass in flight when the abort rose, and 18
had an RE pass presented. The sweeps took 143, 129 and 59 seconds of CPU
time. In none of their runs, nor in those of top_ctx_abort_sweep, was a
pass presented in the cycle of the flush, so the sequencer's withdrawal of
a pass at the flush is not exercised at the top level.

The stall runs of top_fifo_fill were chosen by their coverage, from five
trial profiles of the same case and seed. The jobs take 4,572 to 28,572
cycles each, and the slot spans 59,979 cycles from the doorbell to the
last write response. The block has 19 FIFOs, whose full covers make 17
points because the three request FIFOs of the read splitters share one.
Thirteen of them ran full and were popped while full, and the read
engine held its most bursts (``c_full_outstanding``), with write
responses 50 cycles after WLAST. The demapper's command FIFO, the SINR
report's tally queue and the write engine's ``u_w_fifo`` and
``u_end_fifo`` never filled in any of the trials, nor did the read
realigners' queues. Since the write responses moved to 300 cycles and
the write side to 128 outstanding bursts (whose records replaced the
response FIFO), ten of them fill: the SINR report's item queue and the
write engine's SINR command FIFO no longer do, and the response tag
queue of 128 never does. On the coverage build the three abort tests took 7
to 8 seconds each and top_fifo_fill 31 seconds.

Component-carrier contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~

The transaction model stays a model of one job: each job's regions and
record are compared with the model's image of that job run alone, so a
sliced, interleaved or replayed job must produce exactly the model's
bytes. ``dv/model/vmd_model/contexts.py`` adds what the contexts need
around it: every context's descriptor and completion rings in the one
memory image, the slices of every job (the interface's rule, rounded up to
whole channel blocks), the bytes that each slice writes, and the address
and slice of every injected fault. It writes them to ``ctx_setup.txt`` in
the case folder.

A case of several contexts has one ``context`` line per context and a
``ctx`` key on every job:

=================== ========================================================
Line or key         Meaning
=================== ========================================================
``context C``       ``slice`` (SLICE_PRBS), ``weight``, ``desc_log2``,
                    ``cpl_log2``, ``ring_start``, ``doorbell`` (cycles after
                    the first doorbell), ``hold`` (cycles the completion
                    ring stays full after each batch of records), ``step``
                    (post one job at a time, job ``k`` at ``(k mod 8) x
                    step`` cycles after the record of job ``k - 1``) and
                    ``late_slice`` (SLICE_PRBS written before the jobs of
                    ``phase=1``)
job ``ctx``         Context of the job; its index in that context follows
                    the order of the file
job ``phase``       1 posts the job only when every job of phase 0 of every
                    context has its record
job ``slot``        Groups jobs for the slot span
``fault KIND``      ``ctx``, ``job``, ``prb``, ``ue``, ``symbol``,
                    ``resp``: a read error on a sample beat (``data``) or
                    channel beat (``chan``) of job PRB ``prb``, a write error
                    on an LLR or SINR beat that only the slice of ``prb``
                    writes (``llr``, ``sinr``), or ``desc`` and ``cpl``
``abort``           ``ctx`` and one event: ``cycle``, ``records`` (of its
                    own context), ``write_back=C job=J slice=S`` (the first
                    write burst of that slice of job J of context C, last
                    slice for -1) or ``fetch=C job=J`` (the descriptor read
                    of that job)
=================== ========================================================

``ctx_sweep:<seed>`` draws the jobs of ``sweep:<seed>`` over two to four
contexts, with a random SLICE_PRBS (0 to 16), WEIGHT (1 to 3), doorbell
cycle and ring start per context, some jobs of 8 to 24 PRBs, one
completion ring held full for 300 to 3,000 cycles, some rings of one or
three usable entries, a read or write error on a quarter of the valid
jobs and, in most seeds, an abort of one context at a record count.

The testbench (``run_tb.py contexts``) programs every page, leaves
SLICE_PRBS and WEIGHT at their reset values unless the case sets them,
posts each context's jobs from a thread of its own and serves each
context from another: it waits for that context's ``irq`` line, reads and
clears that page's IRQ_STATUS, copies the new records out of that ring and
advances that page's CPL_CONS. The threads share the AXI4-Lite master one
access at a time. At the end it checks per context that the records
arrived once each, in descriptor order, with the TAG and DESC_INDEX of
that ring, that the page's counters, LAST_TAG, LAST_STATUS, CPL_PROD,
DESC_CONS and STATUS match them, and that the line of an unused context
never rose.

The testbench also checks that no data byte is written twice without
cause, in the contexts testbench and in runs of one ring
(``run_tb.py case``) alike. It pairs every W beat with its burst in AW
order (the block uses one AWID) and keeps, for every byte of a job's LLR
and SINR regions, the flush count at the byte's last write. On one ring a
byte written again always fails the run, because only a slice of another
context may run again. With contexts a byte written again fails the run
unless a flush (``dut.flush``) came between the two writes and, at that
flush, the byte's slice had not written all of its bytes, its context was
not aborting (its CTRL.ABORT was low in the cycle of the flush) and its
job had not failed. That is the one case the interface allows, a slice of
another context that runs again after an abort drain. A job counts as
failed from the cycle after an error response (RRESP or BRESP not OKAY)
to one of its sample or channel reads or its data writes. The testbench
pairs R beats with their read bursts in AR order to find the address of
a failing read, and takes the job of a failing write from its burst.
Every run prints its number of flushes and of bursts that wrote bytes
again, a run of one ring also the number of data bytes written, and a
contexts run the number of unfinished slices that a flush ended only
because their job had failed. Only ``top_ctx_sweep_failed_slices``
(``ctx_sweep:10``) has such a flush, which ends two slices. The
check works on bytes
and strobes, so two bursts to the same AWADDR and AWLEN that write
different byte lanes are not counted. The block issues such pairs
routinely: the 32-byte SINR records of neighbouring blocks share a beat,
and so do the end of one LLR chunk and the start of the next when that
chunk's first burst is cut at a 4 KB boundary. A reset in mid-traffic
clears the record, because the case then runs again from a fresh image.

The outcomes that the interface leaves free are accepted per job:

=========================== ===================================================
Job                         Check
=========================== ===================================================
Own status, no fault        Every byte of its regions and every byte of its
                            record except CYCLES
Injected read or write      STATUS, DETAIL, ERROR_ADDR (the failing beat, or
error                       for a write the first byte of the first failing
                            burst, exact when the case has one fault), LLR_BYTES
                            equal to the LLR bytes answered OKAY, every written
                            byte equal to the model, every byte of the earlier
                            slices written and, after a read error, no byte
                            of the later slices written
ABORTED (aborted context    DETAIL and ERROR_ADDR zero, LLR_BYTES equal to the
only)                       bytes answered OKAY, every written byte equal to
                            the model
No record                   No byte written, except the jobs stopped by a
                            completion write error, which are not compared
=========================== ===================================================

CYCLES must lie between the last data write response of the job less its
last descriptor read (less one cycle) and the issue of its record less the
cycle before its doorbell write. A record of a job with no data writes
only needs a nonzero CYCLES below the upper bound.

The slot span of a multi-context slot runs from the first descriptor read
of its jobs to the last write response of its jobs, records included. The
start latency runs from the cycle before the DESC_PROD write to the first
sample read of the job. This is the port-side view of "computing": the
testbench does not look inside the block for the first array pass of a
context, and a slice reads its first samples when it starts, after the
channel look-ahead of two blocks.

=============================== ======================================= ==============================================
Test                            Case and options                        Checks
=============================== ======================================= ==============================================
top_ctx_one                     ``tb_ctx_one --backpressure 10``        One context through the contexts testbench:
                                                                        whole jobs, a read error, an invalid
                                                                        descriptor, a held ring of three entries
top_ctx_regs                    ``ctx-regs --contexts 4``               Every page: reset values, VERSION from
                                                                        ``VMD_VERSION_VALUE``, read-back of every
                                                                        page after writes to all, strobes, field
                                                                        widths, SLICE_PRBS and WEIGHT (a WEIGHT of 0
                                                                        ignored), ID, VERSION and AXI_ATTR unmapped
                                                                        outside page 0, offsets 0x070, 0x0A4 and
                                                                        0x0FC of each page and the page after the
                                                                        last unmapped, ring registers locked per
                                                                        context, abort while idle per context with
                                                                        exactly that context's ``irq`` line high
top_ctx_two                     ``tb_ctx_two --backpressure 20``        Two contexts interleaved at SLICE_PRBS 4 and
                                                                        16: direct and iterative jobs, 16 to 64
                                                                        antennas, 1 to 16 layers, 1-, 2- and 4-PRB
                                                                        blocks, all modulations
top_ctx_four                    ``tb_ctx_four --backpressure 20``       Four contexts with WEIGHT 1 to 3 and the same
                                                                        mix
top_ctx_short                   ``tb_ctx_short``                        Jobs shorter than a slice, of exactly one
                                                                        slice and of one PRB, beside a context at
                                                                        SLICE_PRBS 0
top_ctx_block_edges             ``tb_ctx_blocks --backpressure 10``     Slices ending on 2- and 4-PRB block
                                                                        boundaries, SLICE_PRBS rounded up to whole
                                                                        blocks (3 and 1 at 2-PRB blocks, 5 at 4-PRB
                                                                        blocks), a short last block as a slice of its
                                                                        own, jobs ending at PRB 272
top_ctx_sweep_1 to _4           ``ctx_sweep:1`` to ``4``, 10 to 30      As drawn by ``ctx_sweep``
                                percent stalls
top_ctx_back_to_back            ``tb_ctx_b2b --backpressure 10``        Review row 39: back-to-back sliced jobs in
                                                                        one context, every record equal to the model
top_ctx_abort_replay_next       ``tb_ctx_b2b_abort --backpressure 10``  Review row 39: an abort of context 1 at the
                                                                        descriptor read of context 0's second job,
                                                                        so while context 0's last slice of the first
                                                                        job computes; context 0's jobs byte for byte
top_ctx_cpl_full                ``tb_ctx_cpl_full``                     Review row 40: context 0's ring of one usable
                                                                        entry held full for 4,000 cycles after each
                                                                        record while it takes a read error, an
                                                                        invalid descriptor and an abort; context 1
                                                                        runs eight jobs meanwhile
top_ctx_error_next_read         ``tb_ctx_err_read``                     Review row 41: a sample read error in the last
                                                                        block of slice 1 and a channel read error in
                                                                        the first block of slice 2, each job's
                                                                        record, earlier slices whole, later slices
                                                                        untouched
top_ctx_error_next_write        ``tb_ctx_err_write``                    Review row 41: a write error late in slice 1;
                                                                        exact ERROR_ADDR and LLR_BYTES, every written
                                                                        byte equal to the model
top_ctx_abort_drain_finish      ``tb_ctx_drain``                        Review row 43: an abort of context 0 at the
                                                                        first write burst of context 1's last slice;
                                                                        context 1's record written once, equal to the
                                                                        model
top_ctx_abort_sweep             ``abort_sweep.py contexts               Context 0 aborted 300 and 100 cycles before,
                                tb_ctx_abort_sweep``, offsets -300,     in and 40 cycles after context 1's first
                                -100, 0 and 40, seeds 1 and 2,          channel read and the first write burst of
                                ``--require-replay``                    each of its three 4-PRB slices, while context
                                                                        0's 12-PRB and 4-PRB jobs alternate with them
                                                                        at SLICE_PRBS 4. Context 0 is enabled again,
                                                                        and one job of each context follows
top_ctx_reset_traffic           ``tb_ctx_four --reset-traffic``         Reset 500 to 4,000 cycles after the first
                                                                        doorbell, a read of page 2's STATUS in the
                                                                        first cycle after reset, then the whole case
                                                                        again
top_ctx_start_latency           ``tb_ctx_latency``                      Review row 42: context 0 runs 273 PRBs at
(long)                                                                  64 x 16, SLICE_PRBS 16, WEIGHT 1, and context
                                                                        1 posts eight jobs of 4 PRBs one at a time,
                                                                        1,444 cycles further into a slice period each
                                                                        time; every start latency at most 13,300
                                                                        cycles
top_ctx_throughput (long)       ``tb_ctx_throughput``                   Four contexts of 68 PRBs, 64 x 16, 256QAM,
                                                                        13 data symbols, direct, 1-PRB blocks,
                                                                        SLICE_PRBS 16, WEIGHT 1, posted together, for
                                                                        two back-to-back slots: each slot's span at
                                                                        most 245,760 cycles and within 2 percent of
                                                                        the span of one 272-PRB job that context 0
                                                                        runs alone at SLICE_PRBS 0 afterwards
top_ctx_single_span (long)      ``tb_throughput --span-reference        top_throughput's case with one context at
                                407848``                                SLICE_PRBS 0: the span within 0.5 percent of
                                                                        407,848 cycles, its span on the RTL of
                                                                        interface version 1.0 (commit 70923f3)
=============================== ======================================= ==============================================

In each of the 32 runs of top_ctx_abort_sweep the abort drained the
pipeline and context 1's job read samples again, so at least one of its
slices ran again, and its bytes and record equal the model's. Context 0
completed at most one job before the abort, ended one or two jobs ABORTED
and then completed one or two jobs exactly.
The sweep took 87 seconds of CPU time.

``make contexts`` runs top_ctx_throughput, top_ctx_start_latency and
top_ctx_single_span. The scheduler's proofs of contexts
(job_sched_ctx_order, job_sched_ctx_bound, job_sched_ctx_pair, the three
job_sched_ctx_reach tasks, job_sched_ctx_proof and
job_sched_ctx_bound_proof) are described under formal proofs. A cover of
a cancelled slice is still planned for job_sched_ctx_reach.

top_regs reads 0x070, 0x0FC, 0x400 and 0xFFC as unmapped offsets of the
four-context top, and VERSION from the header's ``VMD_VERSION_VALUE``,
which is 0x00020000 for the block of contexts. top_smoke, top_reset_alone, top_reset_traffic,
top_direct_then_iterative, top_desc_read_error, top_slverr_data,
top_random_1 and top_abort_outstanding pass on the four-context top, whose
``irq`` bit 0 the testbench reads.

CYCLES of jobs that fail after writing data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests fail a job after it has written data, where CYCLES must end at
the job's last data write response rather than near its record. Each one
failed on the RTL before the job records took the count at that
response, with CYCLES near the record.

=================================== =========================================== ===========================================
Test                                Case and options                            What it shows (CYCLES against the span)
=================================== =========================================== ===========================================
top_cycles_read_error               ``tb_cycles_read_error --inject             64 x 4, 6 PRBs, SLVERR on block 5's channel
                                    chan:0:0x5000``, rings of two entries       record after blocks 0 to 4 wrote LLRs
                                                                                (2,451 against 2,452)
top_pe16_cycles_read_error          ``pe16_cycles_read_error --build pe16       The same at 16 antennas on the 16-PE build
                                    --inject chan:0:0x1400``                    (2,055 against 2,056)
top_ctx_cycles_write_error          ``contexts tb_ctx_cycles_write_error``      Two contexts at SLICE_PRBS 2 and 1, SLVERR on
                                                                                every LLR burst of context 1 in chunk 5
                                                                                (4,352 against 4,353)
top_pe16_ctx_cycles_write_error     The same, ``--build pe16``                  5,261 against 5,262
top_ctx_cycles_flushed_failure      ``contexts tb_ctx_cycles_flushed_failure``  Context 1's job fails on the first burst of
                                                                                slice 6 and context 0's abort 25 cycles
                                                                                later flushes that slice (5,002 against
                                                                                5,003)
job_sched_three_fail_cycles         Scheduler unit test, seeds 1 to 3           A read error and a write error after a data
                                                                                write with the slice's end report 300
                                                                                cycles after its close, and a failed slice
                                                                                flushed after an earlier OK slice
=================================== =========================================== ===========================================

top_ctx_cycles_flushed_failure depends on timing: only abort delays of 0
to 50 cycles after the failing burst reach the flushed slice, and nothing
at the ports shows whether a run did. On the earlier RTL the tighter
check also failed seven existing tests whose failing jobs wrote data
(top_slverr_data, top_decerr_llr, top_slverr_sinr, top_ctx_one_abort,
top_ctx_sweep_failed_slices, top_ctx_error_next_read and
top_ctx_error_next_write), and every top-level test of the test suite
passes with it on the current RTL.

Register pages
~~~~~~~~~~~~~~

The register file's part of the contexts exists and is tested in its unit
testbench (``dv/units/regs``). One script builds the testbench twice, with
one context (the map of interface version 1.0) and with four
(``run_regs.py --contexts 4``). Its model of the pages is written from the
register tables of the interface. In every mode it checks every read and
every response, and in every cycle every output to the scheduler and
every ``irq`` line. The scheduler side is driven per context, with at
most one record event in a cycle.

=================== ======== =========================================================
Test                Contexts Checks
=================== ======== =========================================================
regs_random         1        Random accesses with strobes against the model, unmapped
                             offsets, events of the scheduler side, eight resets in
                             mid-traffic and every channel's transfer in the first
                             cycle after each, on 8 seeds
regs_pages          4        A read of page 3's STATUS in the first cycle after reset;
                             every word of the 4 KB space at reset (value, OKAY or
                             SLVERR); per page the access type of every register with
                             strobes, SIZE and WEIGHT writes of 0 ignored, ID,
                             VERSION, AXI_ATTR and offsets 0x070 to 0x0FC unmapped
                             outside their place; ENABLE and BUSY locking the ring
                             registers of their own context only; abort of each
                             context while the others stay enabled; each ``irq``
                             line against its page's causes and enables; two
                             contexts halting in one cycle; 40 records and
                             descriptor counts spread over the contexts, counters,
                             LAST_TAG and LAST_STATUS per page, CNT_CLEAR of one
                             page; page 0 unchanged by writes and events of the
                             others; a reset with a write, a read and events in
                             flight, then the reset sweep again
regs_pages_random   4        regs_random across pages 0 to 15, page 0 half of the
                             time, on 8 seeds
=================== ======== =========================================================

In the run of this branch every test passed. regs_pages checked 2,677
reads and 547 writes. regs_pages_random checked 251,159 reads and 261,633
writes over its 8 seeds, and each seed reached every collision that
regs_random counts (at least 24 counter clears against an increment and
35 W1C writes against an event) and, with several contexts, WEIGHT
writes of 0, global offsets outside page 0, two contexts halting in one
cycle and events of one context beside a write to another. The bound
checkers ``vmd_regs_checker`` and ``vmd_regs_page_checker`` (see the
microarchitecture) ran in every one of these runs. Four faults planted by
hand in a copy of the RTL (writes reaching two pages, a WEIGHT write of 0
taken, the ``irq`` lines swapped between contexts, ID, VERSION and
AXI_ATTR mapped in every page) each made regs_pages and
regs_pages_random fail. The lint, slang and elaboration of ``vmd_regs``
at four contexts run in the ``lint`` and ``elab`` suites
(``lint-verilator-regs``, ``lint-slang-regs``, ``elab-regs``), and
``regs_comb_paths`` elaborates it at four contexts. top_ctx_regs waits
for a top level of four contexts.

Scheduler unit tests of contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests exist. ``tb_job_sched`` is built again with two and four
contexts (``run_job_sched.py --contexts N``). In those builds the
testbench models the register file of every context, the descriptor read
port, the sequencer and the write engine, and checks each record against
its own reference of the rules of the interface chapter: the slicing
formula and slice order, descriptor order within a context, the WEIGHT
turn (fed the scheduler's vector of contexts with a slice ready), the
completion reservation at every descriptor request, the first error of a
job with its address, the end or replay of every slice at a flush, and
LLR_BYTES, PIVOT_BLOCKS, DESC_INDEX and, for OK jobs, CYCLES within one
cycle. The sequencer model writes only for its oldest slice, so after a
read error the cancelled slices must have written no byte. Every context
gets its own ring sizes (4 to 16 entries), SLICE_PRBS (0 to 12) and WEIGHT
(1 to 4), drawn from the seed, and jobs of 1 to 40 PRBs with 1-, 2- and
4-PRB blocks.

============================== ========================================================
Test                           Checks
============================== ========================================================
job_sched_ctx2_normal,         Interleaved rings with invalid descriptors; every record
job_sched_ctx4_normal          against the reference, 8 seeds each
job_sched_ctx2_slices,         SLICE_PRBS 1 to 7 with jobs of up to 24 PRBs: jobs shorter
job_sched_ctx4_slices          than a slice, settings off the block grid, slices ending
                               on 2- and 4-PRB block edges, short last blocks
job_sched_ctx_turns            Four contexts, WEIGHT 1 to 6, every pick against the
                               turn rule
job_sched_ctx2_reserve,        Context 0's one-entry completion ring held full for 3,000
job_sched_ctx4_reserve         cycles after each OK record, with read errors, invalid
                               descriptors and aborts; the other contexts' records
                               must keep landing meanwhile (18 to 70 per run)
job_sched_ctx2_cancel,         Read and write errors in slices with successors loaded:
job_sched_ctx4_cancel          status, DETAIL, ERROR_ADDR, LLR_BYTES, every later entry
                               of the job cancelled within four cycles of the report
job_sched_ctx2_replay,         Twelve aborts of random contexts with errors; slices of
job_sched_ctx4_replay          the other contexts replayed, records once and in order
job_sched_ctx2_drain_finish,   Ten aborts, each timed while another context's last slice
job_sched_ctx4_drain_finish    is in write-back and a slice of the aborted one computes
job_sched_ctx2_desc_err,       The last context takes a descriptor beat error in 30
job_sched_ctx4_desc_err        percent of its fetches beside the others' sliced jobs with
                               write errors: FATAL_CAUSE 1 and FATAL_INDEX of the failed
                               entry once the context's other records are written, the
                               entry fetched again after software enables the context,
                               at least one halt while another context has a job in
                               flight, and every copy 9 to 17 cycles long
job_sched_ctx4_reset           Three resets 500 to 4,000 cycles into traffic, requests
                               low through reset and in the release cycle, a fresh run
============================== ========================================================

The one-context scenarios (job_sched_normal to job_sched_reset) run the
scheduler with the paged register file built with one context, its
SLICE_PRBS and WEIGHT outputs (0 and 1) wired to the scheduler. The two-
and four-context builds keep the testbench's model of the register file,
because the real pages would move every ring pointer and CTRL write of the
model onto the AXI4-Lite port and change the timing the scenarios rely on. Two deliberate faults were
tried once on a copy of the working tree, outside the mutant table: a turn that keeps
one slice too many (caught by job_sched_ctx_turns) and cancellation
switched off (caught by job_sched_ctx2_cancel). The context tests do not
cover failed record writes or WEIGHT and SLICE_PRBS written while a
context runs. In the runs of job_sched_ctx2_desc_err and
job_sched_ctx4_desc_err, 6 to 9 halts per seed came with another
context's job in flight, and the longest copy took 17 cycles.

Cover points
------------

A cover point is met when a passing test shows it. The testbench prints
the facts it sees (record statuses, CYCLES, reads outstanding at an abort),
and the bound checkers carry the internal ones.

=================================== ==================================================== ==========================
Cover point                         Bins                                                 Test
=================================== ==================================================== ==========================
Layers                              1, 2, 3, 4, 8, 16                                    top_layers, top_unaligned
Modulation                          QPSK, 16QAM, 64QAM, 256QAM, mixed in one job         top_mods, top_ues
UEs per job                         1, 2, 3, 8, 16                                       top_ues, top_smoke
Antennas                            8, 16, 24, 32, 40, 48, 56, 64                        top_antennas
PRB start and count                 count 1, count above 4, START + COUNT = 273          top_prbs
Symbol mask                         full, one symbol, sparse, DMRS gap                   top_masks
Block size and time mode            1, 2, 4 PRBs; short last block; hold with 1 to 4     top_blocks, top_hold_intervals,
                                    estimates; interpolation weights 0 and 32768         top_interp
Whitening                           off, on, one zero variance, dead antenna, all zero   top_whiten
Channel level                       full scale, 40 dB below, zero; at 8, 16 and 64       top_exponent, top_corners,
                                    antennas                                             top_exponent_packed
Mode                                direct, iterative with ITERS 1 to 4, direct and      top_iterative,
                                    iterative jobs in turn, one UE 10 dB stronger        top_direct_then_iterative,
                                                                                         top_iterative_unequal_power
Alignment                           sample, channel, LLR, SINR base off 64 bytes         top_unaligned
Status                              OK, DESC_INVALID, READ_ERROR, WRITE_ERROR, ABORTED   top_invalid, top_slverr_*,
                                                                                         top_decerr_llr, top_abort_*
Field code                          1 to 14                                              top_invalid
Error stream and response           descriptor, data, channel, LLR, SINR, completion;    top_slverr_*, top_decerr_*,
                                    SLVERR, DECERR; direct, iterative, packed; one UE's  top_iter_*, top_packed_*,
                                    stream mid-chunk                                     top_wr_ues_stall_*
Fatal halt                          descriptor read error, completion write error        top_desc_read_error,
                                                                                         top_slverr_cpl
Pivot flag                          rank-deficient block, zero channel, pass shifts out  top_corners,
                                    of range                                             top_shift_range
Abort                               while idle, with 32 reads outstanding, in mid-slot   top_regs, top_*abort_*,
                                    followed by the rest of the ring, at three points    top_slot40
                                    of a direct and an iterative job's compute phase,
                                    at the acceptance of a FILTER pass, alone and with
                                    ITER passes in flight
Reset                               alone, in mid-traffic, first-cycle access            top_reset_*, every case
Ring registers                      written while enabled, SIZE write clears indices     top_regs
Rings                               wrap of both rings, completion ring full             top_ring_wrap, top_cpl_full
AXI stalls                          0 and 20 to 30 percent on every channel, AW, W and   top_back_to_back, tb_*,
                                    B at their own rates of 10 to 60 percent             top_wr_ues_*
Read depth                          32 bursts outstanding, the most bursts in flight     top_abort_outstanding,
                                                                                         top_fifo_fill
Queues full                         10 FIFOs of the read engine, solver, demapper, SINR  top_fifo_fill
                                    report and write engine, full and popped while full
=================================== ==================================================== ==========================

Cover properties
~~~~~~~~~~~~~~~~

``dv/checkers/vmd_cover_checker.sv`` is bound into ``vmd_top`` and carries
the test plan's cover points as cover properties, which the coverage
suite requires to be hit. A job counts for a configuration when its
completion record is written with status OK. The job class is iterative
for MODE 1, packed for a direct job below 64 antennas and direct
otherwise.

================================= ===========================================================
Cover properties                  Hit when
================================= ===========================================================
``c_qpsk_l1`` to ``c_qam256_l16`` A job with LAYERS 1, 2, 4, 8 or 16 and some layer of
                                  modulation QPSK, 16QAM, 64QAM or 256QAM completes (20)
``c_ant8`` to ``c_ant64``         A job with 8 to 64 antennas completes (8)
``c_block1``, ``_2``, ``_4``,     A job with BLOCK 1, 2 or 4 PRBs, TIME_MODE hold or
``c_hold``, ``c_interp``,         interpolate, WHITEN off or on completes
``c_whiten_off``, ``_on``
``c_iters1`` to ``c_iters4``      An iterative job with ITERS 1 to 4 completes
``c_<class>_invalid``             A DESC_INVALID record for a job of the class
``c_<class>_read_data``,          A read error on the data, channel or descriptor stream
``_read_chan``, ``_read_desc``    (``rd_err_valid``) of a job of the class
``c_<class>_write_llr``,          A failed write response of an LLR, SINR or completion
``_write_sinr``, ``_write_cpl``   burst of a job of the class
``c_abort_fetch``, ``_compute``,  A software abort starts while some job is fetching its
``_write``                        descriptor, running with no data write answered yet, or
                                  running with data writes answered
``c_pivot_solver``, ``_shift``,   The solver reports a pivot, a FILTER pass is taken with
``_iterative``                    its shifts out of range, or ``vmd_iter_ctrl`` flags an
                                  item
``c_wslot_direct_to_iterative``,  An iterative item command takes a W slot last held by a
``c_wslot_iterative_to_direct``   direct FILTER, or a direct FILTER takes one last held by
                                  an iterative item
================================= ===========================================================

``<class>`` is ``direct``, ``iterative`` or ``packed``. Each cover
property stands on its own source line, because Verilator merges the
coverage points of one line across generate instances, so covers written
in a generate loop would show as one point.

The cross-job rules of the sequencer (final ITER passes in group order
across jobs, FILTER held for an iterative item's W slot) get their cover
properties in the sequencer's own checker, and the coverage suite counts
them like every other.

Status
~~~~~~

Iterative mode is built, so ``BUILD_UNSUPPORTED`` is empty and the
``--as-built`` tests expect every feature to work. With iterative mode
enabled, every iterative test passed (top_iterative, top_iterative_time,
top_iterative_blocks, top_iterative_square, top_iterative_mixed,
top_iterative_unequal_power, top_convergence, top_direct_then_iterative,
top_iterative_then_direct and every top_iter_* test), as did top_sweep_1
to _4 and top_slot40, with their ``--as-built`` twins since removed. Each
took 5 to 63 seconds once the testbench was built (top_convergence 27,
with a loss of 0.103 dB of mean SINR against exact MMSE, top_slot40 63),
so no case was trimmed. A merge of the sequencer's and the iterative
control's work taken before the top level counted their pivot-flagged
items failed top_iter_pivot, top_sweep_4, top_slot40 and their
as-built versions on FLAGS and PIVOT_BLOCKS of iterative jobs with zero
noise, and they all pass with it. top_sweep_long has not been run with
iterative mode.

The 17 tests of the write path, abort in flight and hand-over pass, each
in 2 to 24 seconds once the testbench is built. In top_wr_ues_stall_bresp
the job had 12,888 LLR bytes answered OKAY when it stopped, and one more
of its bursts was offered one cycle after the error response, which is
the block's reaction time. top_iter_handover_16 spans 16,109 cycles from
the doorbell to the last write response (1,006 per job) and
top_iter_handover_alt 20,967 (1,310 per job), with CYCLES of 1,416 to
1,776 and 1,666 to 2,660 per job, at f2d2be2 with write responses 300
cycles after WLAST. Before contexts (1a59678) the first spanned 11,472
cycles. The difference was the two jobs in flight per context; no stage
of a job became slower. With three job records per context it spans
11,556 cycles.

top_shift_range passes. It failed on the direct build before the
scheduler counted the items whose pass shifts fall out of range: its LLR
and SINR bytes equalled the model, but both records carried FLAGS 0 and
PIVOT_BLOCKS 0 where the model counts 8 and 2 flagged items.

top_slot_16ues passes. It held one slot until it was made two
back-to-back slots, as top_throughput is. With write responses 300 cycles
after WLAST the two jobs take 204,784 and 205,096 cycles against 245,760
each, with every byte equal to the model (115,891 write bursts). With
responses after 50 cycles they took 204,533 and 204,845, and before the
write engine gathered each UE's bytes into whole staging beats the same
slots took 257,832 and 258,745 cycles.

top_rate_hold_two misses by 144 cycles. Its bytes equal the model, and
205 PRBs with two hold intervals take 245,904 cycles against the 245,760
that the rate table's figure implies.

The model checks of top_iterative_unequal_power and top_convergence run
after the RTL comparison and print their figures whatever its outcome.
With the unequal-power case (24 PRBs, 8 data symbols) every layer's error
is 0.07 to 0.15 dB above exact MMSE, the strong layer 0.10 dB. The
convergence case loses 0.10 dB of mean SINR against exact MMSE (28.45 dB).
The long-suite tests top_convergence_iters1, _iters2 and _iters4 run the
same case at ITERS 1, 2 and 4 with ``--check report``, which requires the
RTL to equal the model and prints the loss without the 0.3 dB target:
3.84, 0.77 and 0.02 dB (``make convergence``).

Measured rates
~~~~~~~~~~~~~~

``make rate-table`` runs the rate tests of the long suite with the memory
answering reads and writes after 300 cycles, and compares each with the
figure of "Rate by configuration" in the microarchitecture chapter. Each
test runs one job of the planned PRB count (two for top_throughput), and
the measured figure is ``PRB_COUNT * 245,760 / CYCLES`` of its slowest
job, capped at 273 PRBs as the plan is. The uncapped figure includes the
start and the end of the job, so it is a lower bound of the steady rate.
The table below is one run on the RTL of 0fbf618.

=================================== ======= ======= ======== ======== ==================== ======================
Configuration (13 symbols, 256QAM)  Planned CYCLES  Measured Uncapped Result               Test
=================================== ======= ======= ======== ======== ==================== ======================
64 x 16, hold, one interval, 1 PRB  273     205,064 273      327      met                  top_throughput
32 x 16, hold, one interval, 1 PRB  273     164,487 273      407      met                  top_rate_a32
16 x 16, hold, one interval, 1 PRB  273     164,355 273      408      met                  top_rate_a16
8 x 8, hold, one interval, 1 PRB    273     85,757  273      782      met                  top_rate_a8
64 x 16, hold, two intervals, 1 PRB 205     246,167 204      204      missed by 407 cycles top_rate_hold_two
64 x 1, interpolated, 1 PRB         273     326,081 205      205      missed by 80,321     top_rate_interp1_l1
32 x 1, interpolated, 1 PRB         273     278,019 241      241      missed by 32,259     top_rate_interp1_a32
64 x 4, interpolated, 1 PRB         123     244,434 123      123      met                  top_rate_interp1_l4
64 x 8, interpolated, 1 PRB         65      244,770 65       65       met                  top_rate_interp1_l8
64 x 16, interpolated, 1 PRB        31      241,695 31       31       met                  top_rate_interp1_l16
64 x 1, interpolated, 4 PRBs        273     180,850 273      370      met                  top_rate_interp4_l1
64 x 4, interpolated, 4 PRBs        273     182,792 273      367      met                  top_rate_interp4_l4
64 x 8, interpolated, 4 PRBs        261     248,514 258      258      missed by 2,754      top_rate_interp4_l8
64 x 16, interpolated, 4 PRBs       126     249,491 124      124      missed by 3,731      top_rate_interp4_l16
=================================== ======= ======= ======== ======== ==================== ======================

Every byte of every row equals the model, and the five rows that miss
are listed in ``dv/known_failures.txt``. The 8, 16 and 32 antenna rows of
the hold column confirm at 16 layers (8 at 8 antennas) that fewer
antennas do not lower the figure. The two-interval row and the
interpolated 4-PRB rows at 8 and 16 layers miss by up to 1.5 percent.

In the interpolated 1-PRB column the rows at 4, 8 and 16 layers meet
their figures with 1,326, 990 and 4,065 cycles to spare. The one-layer
row takes 1,194 cycles per PRB (91.9 per item of one data symbol) where
273 PRBs allow 900, and so reaches 205 PRBs per slot. At 32 antennas it
reaches 241 PRBs (1,018 cycles per PRB), more than at 64 antennas but
also short of the planned 273. The hold column of 4-PRB blocks was not
measured.

Code coverage
~~~~~~~~~~~~~

Coverage is taken on the shipped build (``rtl/vmd_top.f``) over every
top-level test of the ``test`` suite, iterative mode included. Set
``VMD_COVERAGE=tb_top`` and the top-level testbench is built with
Verilator line, branch and cover-property coverage (``--coverage-line
--coverage-user``) in ``build/sim/tb_top_cov``, and every run leaves its
data file under ``build/coverage/data/<test>``. ``make ci`` sets it, so
the test suite produces the data, and ``top_coverage`` (suite
``coverage``, ``dv/tb/coverage.py``) waits for the top-level tests of the
run, merges their files with ``verilator_coverage`` and checks the
targets. Run alone, it first reruns each test whose data is missing or
older than the build. ``make coverage`` runs the top-level tests and the
merge. Toggle coverage is not taken.

The check fails when the line or the branch points of the files under
``rtl/`` fall below 90 percent, when a top-level test left no data, or
when a cover property of the test plan is never hit. The test plan's
cover properties are every one of ``vmd_cover_checker``, the sequencer
checker's cross-job covers (``c_final_held_across_jobs``,
``c_filter_held_by_iter`` and both W-slot hand-overs) and its abort
covers (abort with RE, ITER or FILTER passes in flight, and with FILTER
and ITER passes together), and the full covers (``c_full`` and
``c_push_pop_full``) of the 10 FIFOs that top_fifo_fill fills, with the
read engine's ``c_full_outstanding``. ``PLAN_FULL_FIFOS`` in
``dv/tb/coverage.py`` names those FIFOs. The other covers of the unit
checkers bound in the top level are counted and every miss is printed,
but they are not required there, because no top-level test reaches them.
A point can be left out
only by a line of ``dv/tb/coverage_exclusions.txt`` with its reason, and
the report prints every exclusion it applied. A Verilator line point is
one block of statements, so the counts are far below the line counts of
the files.

The figures below come from ``top_coverage`` in a clean-clone run of
``.ci/run`` on commit bc10401, whose RTL is the release's. All 108
top-level tests left data. 4,109 of 4,474 line points (91.8 percent) and
2,479 of 2,523 branch points (98.3 percent) of ``rtl/`` were hit, with no
exclusion, so both targets are met, and all 74 of the test plan's cover
properties were hit (89 of the 118 cover properties in the data). The
files below 90 percent of their line points were:

============================ =========== ===========
RTL file                     Lines       Branches
============================ =========== ===========
vmd_ram_sp.v                 2/28        6/12
vmd_ram_1r1w.v               6/72        24/46
vmd_iter_tables.vh           42/122      none
vmd_job_fetch.v              14/17       31/34
vmd_rd_realign.v             7/8         8/8
============================ =========== ===========

The RAM wrappers hold one branch per macro shape, and a build uses only
some of them. The seed and step tables are indexed only by the values
that the cases reach. The uncovered points were not read against the RTL.

A run before the last merges missed one test-plan cover,
``c_qam64_l1`` (a one-layer 64QAM job), and top_layers_one was added for
it. The 29 unit covers that no top-level test reaches are the full-FIFO
covers (``c_full``, ``c_push_pop_full``) of twelve FIFOs of the
demapper, the SINR report and the read and write engines, the read
engine's ``c_full_outstanding``, the realigners' ``c_full`` and
``c_two_pushes``, and the sequencer's abort with a FILTER in flight,
alone and with ITER passes, which array_seq_abort_filter_iter reaches.
top_fifo_fill and the top_abort_filter tests were added after that run
and reach all but ten of them: the full covers of the demapper's command
FIFO, the SINR report's tally queue and the write engine's ``u_w_fifo``
and ``u_end_fifo``, and the realigners' two covers. Those stay not
required. ``top_coverage`` run on its own on commit 264ae8b, which added
them, reran all 112 top-level tests on the coverage build, and every one
passed. 4,119 of 4,474 line points (92.1 percent) and 2,480 of 2,523
branch points (98.3 percent) were hit, with the same five files below 90
percent, and all 103 of the test plan's cover properties were hit (108 of
the 118 in the data).

The top-level simulations run about 2.1 times slower on the coverage
build. Five tests run in turn on both builds took 1.84 and 3.87 s
(top_layers), 2.11 and 4.35 s (top_mods), 2.38 and 4.63 s
(top_iterative_mixed), 1.89 and 4.10 s (top_packed_slverr_data) and
1.53 and 3.17 s (top_sweep_built_1) of Verilator wall time. The build
costs more: the plain top-level build took 19.3 minutes and the coverage
build 44.6 minutes, at different loads of the shared machine.

Not covered yet
~~~~~~~~~~~~~~~

The following requests that meet in one cycle cannot be timed from the
ports and are left to the register unit's own testbench: an IRQ_STATUS
clear in the cycle an event sets the bit, a CNT_CLEAR in the cycle the
counter increments, and an AXI4-Lite read and write reaching one register
in one cycle.

Formal proofs
-------------

The proofs run with SymbiYosys from ``dv/formal``. Each runner starts one
task under a wall-clock limit, kills the solvers when the limit expires
and fails the test, so an undecided proof never passes. A bounded task
shows that no assertion fails within its depth, counted in clock cycles
from reset. An unbounded task proves its assertions in every reachable
state, by k-induction of the stated length or by abc pdr. Yosys through
``read_slang`` proves only immediate and single-expression clocked
assertions, so the harnesses keep their history in registers. The
concurrent forms of the same rules run in Verilator in the unit checkers
named below, in every unit and top-level test.

CPU is the time that SymbiYosys reports for the task's solvers
(``Elapsed process time``) in runs of ``python3 dv/run_tests.py formal``
on this branch, two tasks at a time, on the shared machine at a load
average of about 33 on 8 cores. Such load inflates CPU time as well as
wall-clock time, which was 1.1 to 1.5 times the CPU time. The read
engine's tasks were not rerun. The scheduler's eight tasks of the formal
suite were run with ``python3 dv/run_tests.py formal -k job_sched -j 1``
at a load of 12 to 14 on 8 cores, and took 7.5 minutes of CPU together.
Its long tasks job_sched_ctx_reach, job_sched_ctx_reach_ok and
job_sched_ctx_pair were run one at a time with ``run_formal.py`` beside
that run. job_sched_ctx_bound has no CPU figure because it does not
finish. The sequencer's three BMC tasks were later moved from
smtbmc (yices) to the engines in the table, at the same depths. Their CPU
is the figure that ``run_tests.py`` printed for the test, one test at a
time at a load of about 20, and it was 448, 568 and 166 s with the old
engines. The BMC tasks run abc bmc3 on the AIGER model of the unbounded
task, in which every undefined bit is a free input. With the bound task's
job limit lowered from 40 to 12 cycles in a copy, abc bmc3
reported the failure in frame 14.

============================== ================== ======= ===== ======== ===========================================
Test                           Engine             Depth   CPU s Limit s  Shows
============================== ================== ======= ===== ======== ===========================================
array_seq_formal_order         BMC, abc bmc3      20      45    1500     One job, free timing: every group is the
                                                                         next of the walk, once, and is dropped only
                                                                         after ``job_fail``; each group takes one
                                                                         RE pass, or one MF and ITERS + 1 ITER
                                                                         passes with ``iter_x_ready`` high; the end
                                                                         marker follows every group command of its
                                                                         job and, in a direct job, its last RE pass
array_seq_formal_bound         BMC, abc bmc3      42      87    1700     The same with every unit answering at
                                                                         once, and the job ends, with no pass in
                                                                         flight and no group context busy, within
                                                                         40 cycles
array_seq_formal_reach         cover, yices       40      242   1500     Direct, iterative (ITERS 1 and 2),
                                                                         interpolated and failed jobs each reach
                                                                         their end marker
array_seq_formal_pair          BMC, abc bmc3      34      50    1500     Two direct jobs of 2 layers, 1 PRB and one
                                                                         data symbol, every unit answering at once,
                                                                         each failed at any time: the rules of the
                                                                         first row for both jobs, and both end
                                                                         within 32 cycles
array_seq_formal_pair_reach    cover, yices       27      48    1500     The same two jobs without failures: the
                                                                         second job's end marker at cycle 26
array_seq_formal_proof (long)  unbounded, abc     \-      \-    3000     The rules of the first row for two jobs
                               pdr                                       under free timing, unbounded; does not
                                                                         close (known failure)
job_sched_proof                k-induction,       length  9     600      One context at SLICE_PRBS 0 and WEIGHT 1,
                               yices              3                      three jobs: every record names the next
                                                                         consumed ring entry, once; a failed record
                                                                         write resolves the jobs in flight
job_sched_order                BMC, abc bmc3      40      9     1800     The same under free timing
job_sched_bound                BMC, abc bmc3      60      105   1800     The same with every unit answering at once:
                                                                         every consumed job gets its record within
                                                                         40 cycles of progress, 32 without an abort
job_sched_reach                cover, bitwuzla    64      127   1800     Two completions, three busy records (step
                                                                         53), abort, fatal halt, drain after a
                                                                         failed record write
job_sched_ctx_order            BMC, abc bmc3      36      14    1800     Two contexts of two jobs each, one-block
                                                                         slices, context 0's ring of one record read
                                                                         only when the environment chooses: per
                                                                         context, records once and in ring order
job_sched_ctx_bound (long)     BMC, abc bmc3      72      \-    2400     The same with every unit answering at once:
                                                                         every copy ends within 17 cycles, and no
                                                                         consumed job of either context waits three
                                                                         cycles on a scheduler without work,
                                                                         whatever context 0's software does; not
                                                                         completed (known failure)
job_sched_ctx_reach (long)     cover, yices       70      471   1800     Every unit answering at once, no errors,
                                                                         slices held up to 15 cycles: context 1
                                                                         writes a record while context 0's ring is
                                                                         full (step 42), context 0 completes twice
                                                                         (52) and then ends an abort (55), a flush
                                                                         replays a slice (56)
job_sched_ctx_reach_fault      cover, yices       70      184   1800     Every unit answering at once: a descriptor
                                                                         read halt of context 0 (step 27), and
                                                                         context 0 idle after a failed record write
                                                                         with both jobs consumed (55)
job_sched_ctx_reach_ok (long)  cover, yices       120     347   1800     Every unit answering at once, no abort,
                                                                         error or invalid descriptor: both contexts'
                                                                         second records with status OK (step 113)
job_sched_ctx_pair (long)      BMC, yices         115     519   1800     The rules of job_sched_ctx_order and
                                                                         job_sched_ctx_bound in the environment of
                                                                         job_sched_ctx_reach_ok, past both
                                                                         contexts' second records
job_sched_ctx_proof            k-induction,       length  15    600      The rules of job_sched_ctx_order in every
                               yices              3                      reachable state, slices held up to 15
                                                                         cycles
job_sched_ctx_bound_proof      k-induction,       length  16    600      The rules of job_sched_ctx_bound in every
                               yices              4                      reachable state, slices held up to 15
                                                                         cycles
rd_engine_formal_bound         unbounded, abc     \-      \-    900      Beats in flight at most MAX_OUTSTANDING x
                               pdr                                       BURST_BEATS, bursts at most twice
                                                                         MAX_OUTSTANDING
rd_engine_formal_control       BMC, abc bmc3      16      \-    900      Beats delivered once, in order, with their
                                                                         slot and last flags, every beat at quiet
rd_engine_formal_data          BMC, abc bmc3      11      \-    900      The tracked byte and its error flag in
                                                                         place, bytes past the end zero
rd_engine_formal_reach         cover, yices       16      \-    900      The checked situations are reached
============================== ================== ======= ===== ======== ===========================================

The sequencer harness (``dv/formal/array_seq``) runs one or two jobs, in
slots 0 and 1, at 8 antennas with 1 or 2 layers, 1 or 2 PRBs in blocks
of 1 or 2 PRBs and up to three data symbols, held on one or two
estimates or interpolated between two. Each job is direct or iterative
with ITERS 1 or 2, its fields are drawn apart from the other's, and a
read error (``job_fail``) can come at any cycle after its start. The
scheduler offers the second job at any time after the first is taken,
and the harness follows the walk of each job in turn, from its first
group to its end marker. The environment models the sample buffer, the
conditioner, the array with passes finishing in order, the solver, the
demapper's two groups and ``vmd_iter_ctrl``'s four group contexts,
``iter_x_ready`` and ITER pass counts. Each reply is a free input in the
order and proof tasks and comes at once in the others. The bound task
takes one PRB and at most two data symbols, and the pair tasks fix both
jobs to the smallest kind (``FIXED_JOB=33``). A failed iterative job
drains the samples of its dropped groups with RE passes, which the
harness allows. ``desc_select.v`` maps the selection of a slot's
descriptor onto a word multiplexer before the solver sees it, because
the shift over all three descriptors otherwise becomes a 12,288-bit
barrel shifter at every step.

The scheduler harness (``dv/formal/job_sched``) drives the scheduler of
contexts. The descriptor check is replaced by a free verdict with its
five-cycle latency, and the descriptor store's RAM by free read data,
because that data only reaches ``job_desc``, which the proof does not
read. With one context, SLICE_PRBS and WEIGHT are tied to 0 and 1 as the
register file gives them, so each job is one slice. Two contexts get
SLICE_PRBS 1 (one-block slices), WEIGHT of 1 to 15 drawn at reset, and jobs
of 1 or 2 PRBs. Context 0's completion ring then holds one record and its
software reads it only when a free input says so, while context 1 reads its
records at once. The read engine, sequencer, write engine and completion
port are free within a patience of three cycles, so errors, aborts and
failed record writes come at any time. The bound tasks have every unit
answer in the cycle it is asked. The two-context cover tasks and
job_sched_ctx_pair narrow the environment further, as described below.
In job_sched_ctx_reach and the two-context k-induction tasks
(``LONG_RUNS``) the write engine may hold a slice for up to 15 cycles
instead of three, which is longer than a copy but still far shorter than
a real slice. The release harness's k-induction invariants name the release scheduler's slot ring, dispatch pointer and
abort states, which the scheduler of contexts no longer has. Those that
still apply are carried over per context where they concern records:
busy records against the counted jobs, the fetch under way and the record
being answered, the ring order of a context's busy records, the fetch and
check states against the store, the state encodings and outputs, and the
kill. The harness adds the open slices of each record, the running
entries against its own runs, the ring pointers in range and the kill
against its own counts. These alone did not close. Each induction
counterexample then started from a state that no run reaches, and the
invariant that excludes it was added:

* Every context field (head, fetch, pick, copy, retire, entries) names a
  context of the harness. With one context the field is one bit wide and
  unused by the RTL, so the solver could otherwise set it to 1.
* Entry states are in range, every taken entry belongs to a busy record
  with open slices, an entry is loading exactly while the copy names it,
  and an offered entry is ready.
* The store is fetching or checking exactly while the fetch of its
  context is, the fetch's record is busy and carries the store's and the
  fetch's sequence bit, and a held store's record is busy, valid, not
  failed and not closed.
* A free or invalid record has no open slices, the fetch's record is new
  (valid, not closed, failed or aborted, no slices), a failed record is
  closed, and any other busy record is invalid or closed.
* The write sequence bit names the oldest busy record, the fetch sequence
  bit follows it by the number of settled busy records, and the record
  being written is the one at the write sequence bit.
* The record being answered holds the last counted ring index, the
  fetch's record the next one to be counted, and the record write goes
  to the head context's ring.
* The scheduler's kill implies the harness's own kill flag.

``job_sched_proof`` and ``job_sched_ctx_proof`` close by k-induction of
length 3 on these invariants (length 2 fails on entries and records that
a retire and a record write change in the same cycle).
``job_sched_ctx_bound_proof`` adds the bound task's copy and idle rules,
with every unit answering at once, and one more invariant: a copy has
spent at most its read beats plus the beats of the one fetch that may
overlap it, which is the fetch's beat count while its beats arrive, none
before and eight after. It closes at length 4, because the idle rule
looks back three cycles. The invariants that concern the scheduler alone
are also concurrent assertions in ``vmd_job_sched_checker``, which ran in
the 22 job_sched unit tests and in seven top-level tests (top_smoke,
top_desc_read_error, top_slverr_cpl, top_abort_outstanding,
top_reset_traffic, top_ring_wrap and top_cpl_full). The checker has no
port for a record's closed flag, so it holds the record rules in a
weaker form, in which a busy record outside the fetch and the store is
ready once it has no open slices. The ring index rules, the kill flag
and the runs stay in the harness, because they are stated against the
harness's own counts.

A wait for a record in cycles has no useful bound at two contexts,
because a job also waits for the other context's slices and records and
each copy from the store takes 9 to 17 cycles. The earlier 44-cycle
bound failed at step 61 on a legal run: context 0's second slice stayed
17 cycles in LOAD while context 1's failing descriptor fetch and its fetch
again after the halt took the store's port, and the job's record came 46
cycles after its descriptor was counted. job_sched_ctx_bound therefore
holds that every copy ends within 17 cycles and that a consumed job never
waits three cycles while the scheduler has no fetch, pick, copy, taken
entry, retire, record or drain in hand. A copy could have outlasted 17
cycles when a failed or flushed fetch was followed at once by another
context's fetch, so no fetch now starts while a copy runs.

In that run job_sched_order passed to depth 40 in 10 s of wall clock,
job_sched_ctx_order to depth 36 in 27 s, job_sched_bound to depth 60 in
107 s and job_sched_reach reached its four covers in 84 s. An earlier
trial of job_sched_bound on a more loaded machine took 1,042 s. A first
bound task with a calm bound of 24 cycles failed at step 41 on an
ordinary job, whose record follows its last descriptor beat by 25 cycles
(check, pick, copy, dispatch, one cycle of work, retire and record),
which set the bounds above. Before the invariants above, abc pdr on
job_sched_proof reached frame 39 in about 14 minutes without converging.

Four one-block jobs of two contexts take about 110 cycles to complete,
and most of that time is the design's own. A fetch takes 17 cycles from
its start to a held slice (two address cycles, the request, eight
descriptor beats and the five-cycle check). Only one fetch runs at a time
and none starts while a copy runs. A copy takes 9 cycles, or 17 when
another fetch's beats take the store's port, and a job's record follows
its copy by about 10 cycles. Context 0's second fetch also waits until its
first record has been written and read, because its ring holds one
record. In the trace of job_sched_ctx_reach_ok the four fetches start at
cycles 3, 20, 53 and 71 and the last record is written at cycle 111. The
harness's own share is small. Its units already answer at once, and the
beat count and copy length are fixed by ``VMD_DESC_BEATS``, which is not a
parameter. The check abstraction keeps the real five-cycle latency, so
that the covers keep the design's timing.

The tasks finish because of the environment and the engine. A cover needs
one run only, so each two-context cover task drops the free choices its
covers do not use. A run of the narrower environment is also a run of the
free one. All three have every unit answer at once. job_sched_ctx_reach
has no read, write or record error and no dropped request, and its write
engine may hold a slice for up to 15 cycles. job_sched_ctx_reach_ok has
no error, no abort and only valid descriptors. job_sched_ctx_pair checks
all rules of the two-context tasks to depth 115 in the environment of
job_sched_ctx_reach_ok, whose cover shows that this environment has runs
to step 113. It leaves out aborts, errors, invalid descriptors and late
answers. job_sched_ctx_order checks those to depth 36 and
job_sched_ctx_proof in every reachable state, and
job_sched_ctx_bound_proof checks the bound rules with aborts and errors
but every unit answering at once. On these models yices was the fastest
engine tried. In trials with ``sby`` alone, job_sched_ctx_pair reached
depth 101 in 821 s of CPU with abc bmc3 and was stopped, and it finished
depth 115 in 541 s with yices. On the cover of job_sched_ctx_reach_ok,
bitwuzla took 193 s of wall clock to reach step 35 and yices 70 s to
reach step 80.

The flush with a replay was out of reach of the earlier harness at any
depth, by the following reasoning, which no proof task checks. A replay
needs a slice of one context to run while a slice of the other is
running or offered. A pick waits until no entry is loading or ready, so
the second slice is copied after the first has started, for at least 9
cycles, and the harness's write engine ended every slice within three
cycles. A probe that asserted no flush with a replay under that patience
was undecided. k-induction of length 6 on the harness's invariants
failed in its induction step, which leaves the question open, and abc
pdr ran 12 minutes without a result. With ``LONG_RUNS``
job_sched_ctx_reach reaches the replay at step 56. job_sched_ctx_proof
and job_sched_ctx_bound_proof run with the same freedom and still close
by k-induction of length 3 and 4, so their rules now hold across
replays. job_sched_ctx_order and job_sched_ctx_bound keep the
three-cycle patience, so by the reasoning above they see no replay.

job_sched_ctx_bound still does not finish. With abc bmc3 it found no
failure through step 66 in 54 minutes of wall clock at a load of about 18
on 8 cores, and each further step took about 7 minutes. With yices it
found none through step 54 in 13 minutes at a load of 10 to 20, where a
step took about 2.5 minutes, and it was stopped. It therefore stays in the
long suite (``make long``) and among the known failures. Its rules are
proved unbounded by job_sched_ctx_bound_proof, and job_sched_ctx_pair
checks them past both contexts' second records without aborts and
errors.

Under free timing each step of the order tasks takes about twice as long
as the one before past step 40, which is why their depths stop there.

The sequencer's unbounded proof does not close. On one job, abc pdr ran
40 minutes (about 8 minutes of CPU on the loaded machine) without a
result, a run on one fixed job kind ran 28 minutes without one, and
smtbmc k-induction of length 12 passed its base case and had not
decided its induction step after 7 minutes. No invariants yet relate the
sequencer's four walks, item ring, W slots, flight records and iteration
contexts to the harness. Under free timing each further BMC step takes
about twice as long as the one before, with yices and with abc bmc3
alike: two jobs reached step 16 in 7 minutes and two jobs of the
smallest kind step 19 in 8 minutes, against the 26 cycles at which the
second of them ends at the earliest (``array_seq_formal_pair_reach``).
``array_seq_formal_order`` therefore still stops at 20 cycles with one
job, short of the end of any job, and the end of every job and the
hand-over between two whole jobs are checked only with every unit
answering at once (``array_seq_formal_bound`` and
``array_seq_formal_pair``). The gap is listed in ``dv/known_failures.txt``.

========================== ==================================================================
Proof                      Concurrent assertions in Verilator
========================== ==================================================================
Sequencer                  ``vmd_array_seq_checker``: handshakes held, requests stopped after
                           ``job_fail`` (``a_chan_after_fail``, ``a_data_after_fail``), RE
                           passes with their samples (``a_re_samples``), ITER passes with
                           their operand and count (``a_iter_operand``, ``a_iter_count``),
                           final ITER passes in group order (``a_final_order``), job end
                           (``a_job_ends``), slices taken whole and stable
                           (``a_slice_shape``, ``a_slice_stable_0`` and ``_1``), walks and
                           group commands inside the slice (``a_chan_walk_inside`` to
                           ``a_grp_inside``), the look-ahead level (``a_lookahead_start``,
                           ``a_lookahead_walk``) and groups dropped after ``job_fail``. A
                           group loaded (``a_cancel_no_group``) or newly presented to the
                           demapper (``a_cancel_grp_port``) from the cycle after
                           ``job_fail`` of its entry rose carries ``grp_drop``, the groups
                           after a dropped one are dropped up to the entry's end marker
                           (``a_cancel_grp_to_end``), and a group is dropped only while
                           ``job_fail`` of its entry is high (``a_drop_only_failed``).
                           ``a_cancel_no_group`` looks at a load only where the stage's
                           valid rises, so a load right behind another is checked at the
                           port alone. A group command presented before ``job_fail`` rose
                           keeps its payload and is taken without ``grp_drop``, as the
                           handshake rule requires (cover 10,
                           ``c_fail_under_held``). The walk order of the groups and the
                           completion bound have no concurrent form; the unit testbench
                           compares every group with the model
Scheduler                  ``vmd_job_sched_checker``: per context one record per counted
                           descriptor and in ring order (``a_completed_le_consumed``,
                           ``a_record_order``), records only when ready and never into a
                           full ring (``a_record_ready``, ``a_cpl_reserved``), the slice,
                           cancel and replay rules listed in the microarchitecture's
                           contexts chapter. The invariants of the unbounded tasks that
                           concern the scheduler alone: busy records against the counts
                           (``a_busy_count``), ring order of the busy records
                           (``a_index_next``), open slices per record
                           (``a_open_count``), fetch and check against the store
                           (``a_fetch_store``, ``a_check_store``), the state encodings and
                           outputs (``a_state_range`` to ``a_flush_fetch``) and the kill
                           (``a_kill``). The two-context bound task's copy and idle bounds
                           are ``a_copy_time`` and ``a_record_idle``. The harness's own
                           relations (``a_running``, ``a_run_count``, ``a_killed``,
                           ``a_ring_range``, ``a_cons_count``, ``a_cons_left``,
                           ``a_older_index``, ``a_beats_follow``) and the one-context
                           record time bound have no concurrent form
Read engine                ``vmd_rd_engine_checker``: beats owed and last flags
                           (``a_beat_owed``, ``a_beat_last``, ``a_beat_slot``), quiet only
                           when complete (``a_quiet_complete``), the beat bound
                           (``a_beats_bound``). The data placement is checked by the unit
                           testbench's byte comparison
========================== ==================================================================

Deliberate faults
-----------------

``dv/mutants/table.tsv`` lists one-line faults that are planted in a copy
of the RTL to show that the tests catch them. They are deliberate test
bugs and never a switch in the product. Each row gives the file and line,
the old and new text and the test that must fail with the fault in place.
``python3 dv/mutants/run.py M48`` copies ``rtl``, ``dv`` and ``sw`` into
``build/mutants/M48``, applies the row there and runs its test, and
``python3 dv/run_tests.py mutants -k M48`` runs it as a test. A row is
killed when its test fails. A build error or a wall-clock time-out is not
a kill, but a testbench's cycle watchdog is. The test is stopped at its
first ``FAIL`` line or at the ``Verilog $stop`` that Verilator prints after
a failed assertion, because every unit script counts a run that exits
nonzero as a failed run. The runner finds the line at
its recorded number, or else by its text where that text stands once in
the file or in the RTL, so a row whose text has become ambiguous must have its line
number corrected in the table.

Rows are drawn by ``dv/mutants/draw.py`` with ``shuf`` from a seeded
random source, half of them from lines that it classes as control. Each
line's fault is the first operator of a fixed list that applies to it.
A draw can be limited to some files of the units (``--files``) and to the
lines changed since a commit (``--since``). A draw only appends rows, and
the table is committed before any new row is run. A row follows its
fault to the line that now does the same job, and it leaves the table
only when that job is gone from the RTL or its fault does not build.

============ ============ ================================================================
Draw         Rows         Lines drawn from
============ ============ ================================================================
First        M00 to M29   Every line of the ten units
Second       M31 to M42   Lines changed since the first draw in the iterative control, the
                          array, the conditioner, the solver and the read and write engines
Third        M43 to M56   Lines changed since b3e2798 in the write engine (5), sequencer
                          (4), array control (2), iterative update (2) and solver (1),
                          seeds wr-gather, seq-gram, array-count, iter-rows and solver-quiet
Fourth       M57 to M61   Lines changed since b3e2798 in the demapper (1), scheduler (1),
                          conditioner (1) and the solver's input stage (2), seeds
                          dem-items, sched-arm, cond-widths and solver-prep
Fifth        M62 to M77   Lines of the scheduler (10) and the register file (6) changed
                          since 27f9e7f, the scheduler and register pages of contexts,
                          seed velletri
Sixth        M78 to M83   Lines of the scheduler changed since 2b7747f, three job records
                          per context, seed velletri
============ ============ ================================================================

Only M32 has left the table. Its fault, ``<`` for ``<=`` in the pivot
slot write of ``vmd_iter_ctrl.v`` (``pivot_slot_reg[pivot_tail_reg] <=
item_slot_reg[rt];``), turned a nonblocking assignment into a comparison,
which does not build, so it was never a fault that a test could catch and
is counted neither as killed nor as surviving. ``draw.py`` now masks such
lines. Four
other rows left earlier when their lines were rewritten, although the job
that each faulted stayed in the RTL. They are back with their first
faults on the lines that now do those jobs:

===== ======= ================================== ================================ =========================
Row   Left at Fault                              Line now                         Outcome then and now
===== ======= ================================== ================================ =========================
M19   dece7a7 Negative clamp of a normalized     The clamp function of            Survived then and now
              channel entry gives zero           ``vmd_chan_norm.v``
M21   a237781 Descriptor read halt not held      The per-context halt in          Killed then and now
                                                 ``vmd_job_fetch.v``              (job_sched_desc_read_error)
M35   58d4780 Segment end taken with ``<=`` in   The segment end of the decode    Proved then and now
              place of ``<``                     lanes in ``vmd_wr_stage.v``      (equiv_M35)
M57   bc10401 Iterative item taken on either     The drain of the demapper's      Killed then and now
              term instead of both               iterative item stage             (demapper_iter_items)
===== ======= ================================== ================================ =========================

No row was redrawn and no fault was rewritten. The old and new text of
M01 follow its register's rename from ``gram_ptr_reg`` to ``gram_ptr``
(the fault, ``==`` for ``!=``, is the same), those of M05 the
sequencer's start ready, whose abort term became the registered
``abort_flush_reg`` (the fault, ``||`` for ``&&``, is the same), those of M66 the free
record of a context's fetch count, which became one term
``!busy_here[fetch_count]`` over three records in place of a choice
between two by the sequence bit (the fault, the dropped ``!``, is the
same), and those of M18 a change of spacing. Rows were repointed to new line numbers and files as their
lines moved, and some were given a test that reaches them: M02, M04, M06,
M08, M09, M14, M15, M16, M18, M19, M21 and M23 after the first run; M02,
M08, M09 and M14 then directed tests; M03 wr_limit; M04
array_seq_direct_then_iter; M31 mutant_gram_flush; M60
ldl_solver_reset_load; M63 job_sched_cpl_write_error; and M06, M16,
M18, M23, M29, M33, M34, M35, M42, M50, M55 and M61 their proofs. M00, M24
and M27 follow their lines into ``vmd_regs_page.v``, and M17 and M58
name the occurrence of their text, which now stands more than once in
its file, on which they were drawn.

All sixteen rows of the fifth draw and the five moved rows were run, one
at a time, on the shared machine in 37 to 146 s each. M63 (the failed
record write reported for every other context) survived
job_sched_ctx4_replay, because the context tests write no record that
fails, and is pointed at job_sched_cpl_write_error, which kills it. M62
(the slice's own read error taken only for the descriptor stream)
survived until the testbench checked that a read error raises
``job_fail`` of its own entry two cycles after the report, which every
context scenario now does.

A fault that no test can observe is proved equivalent instead. Its row
names a proof, ``equiv_Mxx``, which ``dv/mutants/prove.py`` runs between
the original file and the mutated copy, so that ``make mutants`` proves
it. The same proof runs on its own in the formal suite. Within one
``run_tests.py`` run the proof of a row is solved once: the mutant waits
for the formal suite's test, and ``prove.py`` reports that test's pass
when the digest of the proof's setup, the gold and gate files, every other
RTL file, the harness, ``prove.py`` itself and the versions of yosys, sby
and eqy is the same. The passes are kept in a folder of that run only, and
a failed proof leaves none, so it is solved again. M29 is proved by
eqy with a harness. The others are proved by k-induction (depth 2, and
depth 3 for M61) in sby on a miter of the flattened module, in which both
copies share every register except the mutated ones, which must agree
under the condition given below, wherever their consumers read them.

===== ================== =====================================================================
Row   Module             Condition under which the copies must agree
===== ================== =====================================================================
M06   vmd_array_seq      Queue entry slot, while the entry is valid
M16   vmd_seq_issue      H register 0 loaded flag, while the register is busy
M18   vmd_seq_equalize   ``grp_job_end``, while ``grp_valid``
M23   vmd_seq_items      Block index, once started, and ``item_data`` with ``item_valid``
M29   vmd_ldl_diag       MSE stage output, for a scale held within [4, 25] (eqy, depth 4)
M33   vmd_iter_gram      Last flags, with their valid flags
M34   vmd_rd_engine      Everything (the mutated bit feeds only a lint sink)
M35   vmd_wr_stage       Everything (the smaller of two layers is the same with ``<=``)
M42   vmd_iter_lane      Everything (the longer sign extension is cut back)
M50   vmd_seq_equalize   ``grp_drop``, for a valid group command but not an end marker
M55   vmd_iter_update    Operand lanes below the layer count of the last read
M61   vmd_ldl_prep       ``sigma_n``, once a column load has started since reset, except in
                         the two cycles after each column load starts
===== ================== =====================================================================

M50 and M55 rest on their consumers. The demapper and the SINR report
read ``grp_drop`` only for a group command. The array multiplies the
operand lanes past an item's layer count by Aq entries, which
``vmd_iter_gram`` sets to zero outside the item's layers. The proof of
M55 compares 4,868 registers of the flattened ``vmd_iter_update`` and
took 422 s in its mutant run on the shared machine, while the other
proofs that were rerun (all but M34) took 4 to 85 s.

M16 rests on the array and on invariants of the sequencer. The copies of
``hreg_loaded_reg[0]`` differ only after a release, which clears the
register's busy flag, and a load of a free register writes the flag in
both. The Gram stage reads the flag only for its item once loaded. The
proof shows that this item's register is busy with invariants, asserted
and so proved with the equivalence, that give every busy H register
exactly one owner and a free one none. The owners are listed below.

* The H load in progress.
* A ring item past its Gram pass that was solved, until the RE stage
  takes its FILTER pass or its last MF pass or frees it when idle.
* A loaded ring item that has not left the Gram stage.
* A taken pass that the array has not yet accepted.
* An entry of the 16-entry release record between its head and its fill.
* The idle release.

Further invariants keep the ring pointers in order and the Gram and RE
stage states consistent with their items. Two assumptions are made about
the array: ``pass_done_valid`` only while a pass is in flight, and no pass
accepted that would make a 17th in flight without a ``pass_done``. They
are checked by ``a_flight_done`` and ``a_flight_bound`` in
``vmd_array_seq_checker``, which is bound in the unit testbench and in
every top-level testbench, where the real array drives both ports. The
proof compares 178 registers of the flattened ``vmd_seq_issue`` and took
36 to 42 s (``equiv_M16`` and ``mutant_M16``) on the RTL of commit
3f04342. The copies do differ after every release of register 0, and
the same miter with the flag held equal at all times fails induction.

M61 rests on the solver core. At a zero shift the mutated line takes the
rounding path, whose half is zero except in the cycle after the shift
changes, when it still belongs to the previous item, so ``sigma_n`` can
differ in the second cycle after a column load starts. The window is not
reachable through the solver's ports, because ``sigma_n`` is read only by
the MSE multiplier together with a diagonal write of the inverse, which
comes long after the load. Assertion ``a_sigma_settled`` in
``vmd_ldl_solver_checker`` checks that condition in every simulation that
includes the solver (no diagonal write before the first column load since
reset, nor in the two cycles after one starts). The proof took 9 s.

The directed testbenches in ``dv/mutants/tests`` catch faults that the
unit tests miss. Each runs with seeds 1 and 2.

==================== ====== =========================================================
Test                 Row    Checks
==================== ====== =========================================================
mutant_stage_reset   M02    Staging RAM write enable low under reset and flush
mutant_diag_flush    M08    Solver diagonal stage cleared by flush and reset
mutant_axi_idle      M09    Write master not idle while a completion record is in
                            flight
mutant_realign_flush M14    Read realigner cleared by flush and reset
mutant_gram_flush    M31    No diagonal or Aq column from an item cut by a flush or
                            reset one cycle after its last beat
mutant_gram_grant    M48    An iterative item command waits for the W slots of the
                            earlier direct item and follows its FILTER within 8
                            cycles, while that item's RE passes still run
==================== ====== =========================================================

Two unit tests were added for rows that had survived. They run in the
test suite.

========================= ====== ===================================================
Test                      Row    Checks
========================= ====== ===================================================
ldl_solver_reset_load     M60    A reset 2, 6, 10, 14, 18 or 22 cycles after the
                                 last Gram beat of a 16-layer solve, then eight
                                 solves back to back against the model
array_seq_hreg_reuse      M16    pass_done one cycle after each pass's last booked
                                 cycle and no stalls, so that an H register is
                                 loaded again in the cycle after its release
                                 (checker cover 8)
array_seq_hreg_reuse_fail M16    The same with failing jobs and iterative items
                                 that end early and free their register when idle
========================= ====== ===================================================

ldl_solver_reset_load kills M60. The fault also keeps reset from
clearing the column loader, which then runs on after the reset and
releases the next solve's input matrix while its Gram entries still
arrive (``a_gram_reserved``). The unmutated solver passes. The reuse
tests loaded a released register again 258 and 132 times (seeds 1 and 2)
and 51 and 98 times (seeds 511 and 527), closest three cycles from
``pass_done`` to ``hload_valid``. Cover 8 was hit 258, 132, 44 and 95
times, and every check passed on the unmutated sequencer. M16 survives
both, as the flag it changes is never read while it differs, and is
proved equivalent instead (``equiv_M16``, above).

Of the 83 rows, 69 are killed by their tests and 12 are proved
equivalent, and two survive, within the two waivers allowed. Both are waived,
with their reasons in ``dv/known_failures.txt``: M40 (the reset value of
the iterative control's current-X flag) and M19 (the conditioner's
negative clamp). M19 cannot be reached: the block exponent keeps ``|H w| <= 2^(31 - e)`` for
every entry of a valid row, which ``a_norm_peak_bound`` in
``vmd_chan_cond_checker`` checks in every simulation with the
conditioner, so ``rnd(P, 16 - e)`` never falls below ``-2^15``. An
induction proof on ``vmd_chan_norm`` under that contract did not close
at 16 layers, because holding the interpolation stage's registers equal
under their valid bits ran 20 minutes without a result.

Neither is proved. For M40 the array names only busy contexts in the sums
and operand reads of passes accepted since the last flush
(``a_sum_busy`` and ``a_read_busy`` in ``vmd_iter_ctrl_checker``), and a
context's flag is cleared when it is taken. A miter of the whole
iterative control is too large (a 264 MB netlist for one copy). A proof
in four parts on smaller modules closed each part but left an operand
read in a reset cycle open, where ``a_read_busy`` is disabled, so it is
not used.

``make mutants`` and CI run every row and end with a count of the rows
by outcome (``mutant table: 83 of 83 rows run, 69 killed by their tests, ...``), and a run of the
whole suite fails if a row has no test.

Continuous integration
----------------------

``make ci`` (run by ``.ci/run`` on a clean clone) runs the lint, test,
elab, coverage, formal and mutants suites in one ``run_tests.py`` call
with one closing count. It sets ``VMD_COVERAGE=tb_top``, so the top-level
tests run on the coverage build and the coverage suite only merges their
data. The runner starts the top-level build and the equivalence proofs
first, then the formal suite's tasks, then the mutants and the other
builds, and holds the tests that share a build until it exists. A mutant whose row names an equivalence proof waits for
the formal suite's run of that proof and takes its pass (see the mutant
table above).

Each test's line gives its wall-clock and CPU time, the CPU time of its
whole process tree with its build, and the run ends with the CPU and
wall-clock time of all of it. The runner adopts the processes that a
mutant run leaves when it stops its test at the first failure, so their
CPU time is counted too. Verilator's C++ compiles go through ccache
when it is on the path (``.ci/run`` installs it from Debian's packages),
with one cache for the run in the build folder. It mostly serves the
Verilator runtime library, which every build compiles alike. Each mutant
rebuilds its unit testbench from a copy of the tree, and because the
mutated module is inlined, nearly every generated file changes (the copy
for ``mutant_M46`` found 3 of its 39 objects in the cache). The copy is
therefore compiled at ``-O0``, which ``dv/mutants/run.py`` sets through
``VMD_OPT_FAST``. Its test runs the same seeds and mostly stops at its
first failure, and ``mutant_M46`` took 84 CPU-s at ``-O0`` against 204
CPU-s at ``-O1``.

``dv/simlib.py`` builds every model with ``--output-groups 0`` and
``OPT_FAST=-O1``. Given ``-j 4``, Verilator otherwise concatenates the
generated C++ into four translation units of each kind and compiles the
fast ones at ``-Os``, and for the top level's coverage model those units
hold about 10 MB of C++ each. The C++ of the coverage model,
compiled one file at a time with ``make -j 1`` at a load of about 20 on
8 cores, took 682 CPU-s at ``-O1`` and 2,607 CPU-s at ``-Os``, and the
first of the four grouped units at ``-Os`` alone had used 500 CPU-s when
it was stopped. The simulation of ``top_random_1`` on that model took
2.3 to 2.6 s of CPU at ``-O1`` and 2.1 s at ``-Os``, so the slower code
costs far less than the compile saves.

The Verilator runtime library is compiled at ``-O2`` (``OPT_GLOBAL``)
rather than its default ``-Os``. A run of the coverage model spends a
large part of a short run in the runtime, which builds the table of
coverage points at start-up and writes it at the end, and it checks the
assertion controls at every assertion. The same model objects were
linked once with the runtime at each level and three top-level runs
repeated three times on each, alternating, at a load of about 20 on 8
cores. The mean CPU time per run fell from 1.84 to 1.47 s for
``top_smoke``, from 2.35 to 1.95 s for one run of
``top_abort_sweep_direct`` and from 4.24 to 3.87 s for ``top_iterative``.
The six runtime files took 23.7 CPU-s to compile at ``-Os`` and 23.6 at
``-O2``, and ccache serves them to the later builds of a run.

A build whose runs take seconds is compiled at ``-O0`` instead
(``simlib.build`` with ``brief=True``). These are the 16-PE top-level
build and the MAC array and write engine testbenches. ``-O0`` halves the
compile and makes the simulation about seven times slower, as the table
shows for one run of each test on the loaded machine.

.. list-table::
   :header-rows: 1

   * - Tests
     - CPU-s at ``-O1``
     - CPU-s at ``-O0``
   * - ``top_pe16_limit`` and ``top_pe16_over``, with their build
     - 437
     - 224
   * - ``mac_array_pe64`` and its three companions, with their build
     - 173
     - 133
   * - The write engine's thirteen test-suite tests, simulations only
     - 12
     - 77
   * - The write engine testbench's build alone
     - 224
     - 113

The induction proofs of the mutant table used to run ``prep`` on the
miter, which optimized both copies of the module before sby's own
preparation merged them. ``dv/mutants/prove.py`` now only flattens the
miter, merges the cells that both copies compute alike and drops unused
net names, and leaves the rest to sby. Run alone with ``run_tests.py
formal -k equiv_ -j 2`` at a load of 20 to 30 on 8 cores, ``equiv_M55``
took 889 CPU-s against 1,201 in the CI run before the change, and
``equiv_M35`` 219 against 268, and the ten induction proofs 21.3
CPU-minutes against 27.7. Of the 889 s, Yosys spent about 150 s flattening
the two copies of vmd_iter_update and about 255 s preparing the miter,
and the two smtbmc runs took most of the rest, much of it in reading
the 127 MB model. A mutant's test now stops at a failed assertion's ``$stop``
as well as at a ``FAIL`` line, which took ``mutant_M44`` from 262 to 116
CPU-s on the same machine. The runner also starts the equivalence proofs
with the top-level build, because ``equiv_M55`` started about nine
minutes into the last CI run and ended it; that change has not been
timed in a full run.

``equiv_M55`` now runs smtbmc with yices instead of bitwuzla, and every
induction proof reads its ports and register names from a JSON netlist
without cells. The full netlists in JSON had cost vmd_iter_update's gold
copy 66.8 s in Yosys and 23.7 s in Python, against 74.0 and 5.3 s now,
and each copy's Yosys run now peaks at about 1.85 GB, against 1.38 GB for
the gold copy and 2.98 GB for the gate copy before. The flattened
ports and registers of M06, M16, M35 and M55 were compared between the
two scripts and are the same. ``equiv_M55`` took 582 CPU-s in
``run_tests.py formal -k equiv_ -j 2`` after the change and 633 CPU-s in
``run_tests.py formal -k equiv_M55 -j 1`` on the tree before it, both run
at the same time at a load of about 22, and sby's own process time fell
from 469 to 418 s. A second pair, both run with ``-k equiv_M55 -j 1`` at a
load of about 6, took 681 CPU-s after the change and 787 before it.
Other proofs keep bitwuzla, because yices was no
faster on them. In runs a few minutes apart, not at the same time,
``equiv_M29`` took 142 CPU-s with yices against 128 with bitwuzla,
``equiv_M33`` 28 against 27 and ``equiv_M35`` 206 against 157, and the
induction steps of M06 and M16 in yices were stopped after more than two
minutes without a result, where bitwuzla finished the whole proofs in 77
and 27 CPU-s.

Two other cuts were tried and dropped. Compiling the top-level model's
largest file, the testbench's initial process, at ``-O0`` saved about
100 CPU-s of the coverage build's 790 but made ``tb_iterative`` simulate
18 percent slower. The top-level tests and ``top_accuracy`` spend about
19 CPU-minutes simulating on that model, so the slower runs would cost
more than the compile saves. At ``-Og`` the same file compiled in 73
CPU-s against 120 at ``-O1``, but ``tb_iterative`` took 9.4 CPU-s against
7.2 in one set of three runs each, so ``-Og`` was not taken up either.
A shared compiler cache does not help the mutants' copies, because a
mutation that changes a model header changes the precompiled header and
with it every object (``mutant_M45`` after ``mutant_M44`` found none of
its 33 objects in the cache).

Other engines for ``rd_engine_formal_control`` were run on its task with
``sby -f`` at a load of about 20, against 333 CPU-s and 941 s of wall
time for ``abc bmc3``, which spends most of that on the last step of
depth 16. Within the same or more time, smtbmc with yices had reached
step 14 of the 16 steps, bitwuzla step 11, boolector step 9 and btormc
step 7, and ``abc pdr``, which would prove the property at every depth,
had not converged after 392 CPU-s. The task keeps ``abc bmc3``.
Folding the comparisons that both copies of the ``equiv_M55`` miter
compute from the same merged net (``opt_expr`` after ``opt_merge``)
removed 4,586 of its 4,627 ``$eq`` cells but only 4,700 of its 315,378
cells, because the registers that the remaining comparisons read keep
nearly all of the gold copy's next-state logic, so it was not taken up.
In CI the top-level tests already share one model, the coverage build,
and no plain build of the top level is made.

``.ci/run`` on a clean clone of commit 261e9cc, with CI set, an empty
HOME and the 8 cores of a machine shared with other builds and
simulations (load 24 to 35), took 30.1 minutes and 129.9
CPU-minutes and closed with 351 passed and 0 failed, plus the two waived
mutants (M16 and M40). The proofs took 21.2 CPU-minutes, the equivalence
proofs of the mutants 24.4 (``equiv_M55`` alone 1,124 s), the other
mutant runs 27.2 and the top-level tests 33.9, of which the first
(``top_regs``, which builds the coverage model) took 659 s. The run
before the changes above, on a clean clone of 0bb1505 at a load of about
30, took 59 minutes and 281.5 CPU-minutes: the proofs about 63
CPU-minutes, the mutants about 49 and the first top-level test 63. Both
figures include the load of the shared machine, which inflates CPU time.
The per-test limit of ``make ci`` is 3,600 s, because a coverage build on
a loaded machine once took 44.6 minutes against the runner's default of
1,800 s.

``.ci/run`` on a clean clone of 76ddb26, with both changes and the
tests of three job records per context, ran 483 tests in 26.2 minutes
and 177.4 CPU-minutes on the 8 cores of a machine that also ran a
synthesis, with 481 passed, 0 failed and the two waived mutants. Its
largest tests were ``top_regs`` (904 CPU-s), ``equiv_M55`` (805) and
``top_accuracy`` (392).

``.ci/run`` on a clean clone of 1c2f56d, which adds the CYCLES tests of
failed jobs, ran 489 tests in 15.7 minutes and 107.0 CPU-minutes on the
8 cores of a machine that also ran a layout (load 8 to 13), with 487
passed, 0 failed and the two waived mutants. Its largest tests were
``top_regs`` (481 CPU-s), ``equiv_M55`` (434) and ``top_accuracy``
(289). No test or check was removed between the two runs, so the
difference is that of the machine's load.

The last run of ``.ci/run`` before the runtime was compiled at ``-O2``
and ``equiv_M55`` moved to yices ran 456 tests in 27.1 minutes and 172.6
CPU-minutes, with 454 passed, 0 failed and the two waived mutants (M19
and M40). Its largest tests were ``equiv_M55`` (855 CPU-s), ``top_regs``
(780), ``top_accuracy`` (446), ``top_abort_sweep_direct`` (444) and
``top_abort_sweep_iterative`` (417). The two changes were measured on the
tests they touch with ``run_tests.py`` at ``-j 2`` (``equiv_M55`` as given
above), the tree before and
the tree after each change run at the same time, at a load of 6 to 30 on
8 cores. ``VMD_COVERAGE=tb_top`` was set for the test suite, as in CI,
and each tree built its own coverage model with an empty compiler cache.

.. list-table::
   :header-rows: 1

   * - Test (``run_tests.py`` suite and ``-k``)
     - CPU-s before
     - CPU-s after
   * - ``top_regs``, with the coverage build (``test``)
     - 625
     - 647
   * - ``top_abort_sweep_direct`` (``test``)
     - 398
     - 346
   * - ``top_abort_sweep_iterative`` (``test``)
     - 306
     - 263
   * - ``top_ctx_abort_sweep`` (``test``)
     - 157
     - 144
   * - ``top_abort_filter`` (``test``)
     - 112
     - 106
   * - ``top_accuracy`` (``test``)
     - 354
     - 349
   * - ``top_smoke`` and three ``top_abort_filter_*`` tests (``test``)
     - 18
     - 18
   * - ``wr_random``, with its build (``test``)
     - 96
     - 100
   * - ``equiv_M55`` (``formal``), two pairs
     - 633 and 787
     - 582 and 681

A run of the coverage model saves about 0.4 CPU-s, so the sweeps, with
25 to 108 runs each, gain the most, and the coverage build took 22 CPU-s
more in this pair of runs, within the spread of that build on a loaded
machine. The full CI run has not been repeated with these changes.

The iterative control's mutants (M37 to M41) each build the iterative
control's unit testbench afresh, which now takes one to three minutes. They change the iterative
control itself, whose only tests are that testbench and the top level,
so no faster test kills them, and a build cannot be shared between two
different mutated copies.
