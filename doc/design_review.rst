Design review
=============

The architecture plan was reviewed before design work by reviewers who
had no part in it and who were given only the requirements and the plan.
They worked concrete cases through it and reported faults that they could
show. A second reading of the fixed plan found five more. The table keeps
each failing case, its severity, the fix now in the plan or in the
specification, and the test or run that covers it. A test marked
"planned" does not exist yet.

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
     - planned: top_blocks_2prb_4prb (direct and iterative, 16 layers,
       256QAM)
   * - 2
     - A direct 64 x 16 job fills all four W slots. The next iterative
       job's Gram runs before the last RE pass of the direct job and
       either waits forever or overwrites four layers of W.
     - High
     - W slots are a sequencer resource, and a pass waits until the
       slot's last user has finished.
     - planned: top_direct_then_iterative and the reverse order; planned:
       the sequencer proof of slot ownership
   * - 3
     - At 24, 40, 48 or 56 antennas the RE copies do not line up with the
       adder-tree splits. At 24 antennas copies at PEs 0 and 24 straddle
       the 32-PE split, so both sums mix two REs.
     - Medium
     - Copies start at multiples of S = 2^ceil(log2 antennas), PEs past
       the antennas add zero, and the data lane scatters each RE to its
       copy.
     - planned: top_random_1 to top_random_4, which draw antenna counts
       from 8 to 64; a sweep that forces every count is not written yet
   * - 4
     - Iterative SINR taken from diag(A) is the matched-filter SINR. At 64
       x 8 and 20 dB its mean is 64 P/sigma^2 against about 57 P/sigma^2
       for MMSE (0.5 dB high, 1.2 dB at 64 x 16), so LLRs are 12 to 31
       percent over-confident.
     - Medium
     - SINR_l = (A_ll - sigma^2)(B - U + 1)/(B sigma^2) and 1/mu_l = 1 +
       1/SINR_l.
     - planned: model check of the reported SINR against exact MMSE;
       planned: top_iterative (bit-exact against the model)
   * - 5
     - At 16 antennas and 16 layers a packed pass makes 192 estimates in
       12 cycles while the demapper takes 96, and a pass never stalls, so
       half the estimates are lost.
     - Medium
     - An estimate FIFO between the array and the demapper, reserved
       with the pass.
     - planned: top_small_arrays (8 and 16 antennas, 256QAM); FIFO
       overflow assertion in the demapper checker
   * - 6
     - Job 2's descriptor fetch returns SLVERR while jobs 0 and 1 are in
       flight. Neither gets a record, which breaks exactly-once
       completion.
     - Medium
     - Fetching stops, the jobs already in the table complete in order,
       then the block halts FATAL with the failing ring index.
     - planned: top_desc_read_error; planned: scheduler proof with
       descriptor errors
   * - 7
     - At 16 x 16, rho = 2 sqrt(UB)/(B + U) = 1 and gamma = 2, so every
       error mode keeps magnitude 1 and the iteration never converges.
     - Medium
     - rho keeps sigma^2, rho = 2 sqrt(U/B)(d - sigma^2) alpha, and gamma
       comes from a table indexed by rho.
     - planned: top_iter_square (16 x 16 and 8 x 8 with bounded output)
   * - 8
     - With the plan's parameters, 64 x 8 at 20 dB and three iterations
       loses 0.49 dB with per-antenna total SNR (2.7 dB with per-layer
       SNR), against the 0.3 dB target.
     - High
     - SNR is the per-receive-antenna total SNR, SINR is measured from the
       estimates, the bound constants may carry a finite-size correction,
       and the model must meet the target before the iterative RTL is
       written. A miss after two attempts is listed with its best figure.
     - model-convergence (long suite), then planned: top_convergence
   * - 9
     - With a one-port channel buffer in fast fading, interpolation reads
       both banks in 64 of 114 cycles while the next block's 128 beats
       arrive one per cycle. Loads slip up to 78 cycles per block, 11,700
       cycles over 150 PRBs.
     - Medium
     - Four banks of 128 beats, by block and by estimate parity.
     - planned: top_fast_fading (throughput run)
   * - 10
     - Iterative state is 43 kbit with four reads and two writes per
       cycle, and the A^-1 buffer is 8.7 kbit with four reads per cycle,
       which exceeds both the flop limit for inferred memory and the
       ports of one-port RAM.
     - Medium
     - One store per vector with three rotating x buffers, A^-1 in
       registers, and no inferred memory over 4,096 bits.
     - elab suite and make synth; planned: top_iter_k4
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
     - planned: rate-table entries from the throughput testbench

Second reading
--------------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 12
     - A direct 64 x 16 job is followed by an iterative job. The direct
       job's next item needs all four W slots, and a slot freed by its
       previous item is taken first by the iterative job's Gram, which
       comes later in item order. The direct item now waits for four free
       slots, and the iterative passes wait behind it, so the array
       deadlocks.
     - High
     - W slots are granted strictly in item order.
     - planned: top_direct_then_iterative; planned: the sequencer proof
       of progress within a bound
   * - 13
     - At 64 x 8 with one layer 10 dB stronger than the other seven, the
       mean diagonal is about a fifth of that layer's diagonal, so alpha
       from the mean diagonal makes alpha lambda_max well above 2 and the
       Richardson iteration diverges on that layer.
     - High
     - Each layer gets its own step from its own diagonal (Jacobi
       scaling), alpha_l = 1/(A_ll (1 + U/B) - sigma^2 U/B), as the
       numerics chapter specifies.
     - planned: model check with unequal layer powers; planned:
       top_iter_unequal_power
   * - 14
     - One antenna reports zero noise variance while the other 63 report
       10 dB SNR. Under the plan's whitening rule the smallest variance
       is zero, so whitening is bypassed and sigma^2 is zero for the
       whole job. The detector becomes zero-forcing with over-confident
       LLRs, and a poorly conditioned block raises the pivot flag.
     - Medium
     - N_min is the smallest nonzero variance, a zero-variance antenna
       keeps its full weight, and sigma^2 is zero only when every
       variance of the job is zero.
     - planned: top_whitening (case whitening, job with one zero
       variance)
   * - 15
     - At 64 x 8 the condition number of A is about 4.4, so the
       second-order Richardson error falls by about 0.35 per step. From
       x_0 = 0, the step to x_1 and three iterations leave an error about
       36 dB below the signal (0.35^4), while staying within 0.3 dB of an
       MMSE SINR near 28.5 dB needs it about 40 dB below.
     - High
     - Start from the low-complexity initial solution (the first Neumann
       term D^-1 y_MF) of the thesis on massive MIMO detection, section
       3.2.2, which is worth about one iteration, and show the target in
       the model before the iterative RTL is written.
     - model-convergence (long suite), then planned: top_convergence
   * - 16
     - With an estimate FIFO of one group, the next RE pass can be
       reserved only after the previous group has left the array and
       drained through the demapper. Each group then costs its 48 issue
       cycles plus the array latency and the drain, about 30 cycles more
       (assuming an array latency near 30 cycles), so a 13-symbol PRB
       takes about 1,100 cycles instead of 722 and 273 PRBs need about
       300,000 cycles against a 245,760-cycle slot.
     - High
     - The estimate FIFO holds two groups, so one group can be reserved
       while the previous one is still in the array or draining.
     - planned: top_throughput (two back-to-back slots, long suite)
