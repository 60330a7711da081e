# Velletri-MUD

Velletri-MUD is a soft-output linear MMSE uplink detector for 5G NR PUSCH.
It reads frequency-domain antenna samples and channel estimates from
shared memory, forms an MMSE filter per channel block or runs a
second-order Richardson iteration per resource element group, and writes
per-UE LLR streams, per-block SINR reports and completion records back to
memory. Software drives it through a descriptor ring and a completion
ring. It runs on one 491.52 MHz clock, with an AXI4-Lite 32-bit slave for
its registers and one AXI4 512-bit master for all data.

This is release 1.0. It has every feature of the requirements, and the
shipped 64-PE build has no known case of data corruption or hang. The figures below were run on the
release commit unless a row says otherwise, and the known issues at the
end list every missed target and every check that is waived.

```
 s_axil --> vmd_regs <------> vmd_job_sched <------------------------------+
                                | descriptors, job table                   | job done, errors
 m_axi AR/R <--> vmd_rd_engine -+--> vmd_chan_cond --> H rows -------------+
                      |          (whitening, exponent, interpolation)      |
                      +--> vmd_sample_buf --> data lane (whiten, pack) ----+
                                                                           v
               vmd_array_seq --pass commands--> vmd_mac_array (64 PEs x 4 lanes)
                                         Gram A |  ^ A^-1    Gram, MF and ITER sums |  ^ Aq, x_k
                                                v  |                                v  |
                                  vmd_ldl_solver (LDL^H)           vmd_iter_ctrl (Richardson)
                                                | 1/mu, LLR weight, SINR            | estimates, 1/mu, SINR
                                                v                                   v
 m_axi AW/W/B <-- vmd_wr_engine <-- vmd_demapper (unbias, max-log, 8-bit LLR, SINR report)
```

## What works

The shipped build runs MMSE detection end to end through the real AXI
engines, bit for bit against the reference model, over the parameter
range of the descriptor:

- Direct mode (LDL^H solve and filter per channel block) and iterative
  mode (matched filter, one first-order and ITERS second-order Richardson
  steps on the exact Gram matrix, ITERS 1 to 4), in any mix of jobs.
- 8 to 64 antennas in steps of 8, with RE packing below 64 antennas
  (copies of H and W at multiples of the next power of two), 1 to 16
  layers up to the antenna count, QPSK, 16QAM, 64QAM and 256QAM, up to 16
  UEs per job with their own modulations.
- Any PRB range of the 273-PRB carrier and any data-symbol mask, channel
  blocks of 1, 2 and 4 PRBs (the last one may be shorter), channels held
  per DMRS interval (1 to 4 estimates) or interpolated per data symbol
  between two estimates, and noise whitening by the per-antenna variances.
- Byte-aligned sample, channel, LLR and SINR addresses.
- LDL^H solver with a Newton-Raphson reciprocal, exact post-equalization
  SINR, unbiasing, max-log LLRs for the TS 38.211 Gray constellations,
  8-bit saturation, and SINR records in Q8.8 dB.
- Descriptor validation with a field code per rule, in-order completion,
  completion ring back-pressure, read and write errors, abort, and the
  fatal halts. A pivot-flagged item (pivot underflow, out-of-range pass
  shifts, or an iterative item that fails the pivot rule) has zero LLRs
  and SINR and counts in the completion record's PIVOT_BLOCKS.

The 16-PE layout build (`rtl/vmd_top_pe16.f`) runs direct mode at 8 and
16 antennas bit for bit against the model, and rejects iterative mode and
more than 16 antennas with field code UNSUPPORTED before any data read
(top_pe16_limit, top_pe16_over).

## Using it

`doc/interface.rst` specifies everything seen at the ports and registers,
`doc/microarchitecture.rst` the units and their contracts, and
`doc/numerics.rst` every format and rounding. `sw/vmd_regs.h` is the
register header for software. `doc/verification.rst` lists the tests and
`doc/design_review.rst` the review findings with the tests that cover
them.

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
eqy, Python 3.11 with NumPy and SciPy, and py3gpp (`.ci/run` installs the
Python packages into `.ci/py`).

The test command is `make ci`, which runs the lint, test, elab,
coverage, formal and mutants suites and closes with one `N passed, N
failed` line. It runs the top-level tests on a coverage build, so the
coverage suite only merges their data. A test listed in
`dv/known_failures.txt` is reported but does not fail the run. Other
targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped and layout (16 PE) builds |
| `make test` | Unit and top-level testbenches and the model's self-tests |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/table.tsv` against their tests, and the equivalence proofs |
| `make formal` | SymbiYosys proofs of the scheduler, read engine and sequencer |
| `make long` | Longer runs: rate runs, long sweeps, the model's accuracy and convergence studies, the scheduler's unbounded proof |
| `make accuracy`, `make convergence`, `make throughput` | One target of `make long` each |
| `make rate-table` | The rate runs of the microarchitecture chapter's rate table, measured against the plan |
| `make coverage` | The top-level tests on the coverage build, then line, branch and cover-property coverage against the targets |
| `make synth` | ASAP7 synthesis of every unit and post-synthesis timing (`syn/README.rst`) |
| `make pnr UNIT=<unit>` | ASAP7 layout of one unit and its routing and timing checks (`syn/README.rst`) |
| `make gate` | Gate-level run of the control units in Icarus from an unknown state, outside CI (`syn/README.rst`) |

## Measured results

| Figure | Result | Target | Make target (test) |
|---|---|---|---|
| Slot span, 273 PRBs, 64 x 16, 256QAM, 13 data symbols, direct, two back-to-back slots | 204,503 and 204,815 cycles | 245,760 each | `make throughput` (top_throughput) |
| Fast fading: 150 PRBs x 13 symbols, 64 x 16, 256QAM, ITERS 2, per-symbol channel | 233,293 cycles, 119.6 per item | 245,760 | `make long` (top_fast_fading) |
| RTL accuracy margin, 9 points, 64 x 16 | 38.35 to 59.68 dB | 15 dB | `make accuracy` (top_accuracy) |
| Iterative convergence loss on the RTL, 64 x 8, 20 dB, ITERS 3, 3,072 REs per layer | 0.103 dB (RTL equal to the model) | 0.3 dB | `make test` (top_convergence) |
| Model convergence loss, 64 x 8, 20 dB, ITERS 3 | 0.091 dB | 0.3 dB | `make convergence` (model-convergence) |
| Solver, 16 x 16, last Gram entry to last result | 597 cycles | 600 | `make test` (ldl_solver_budget) |
| Solver at 1, 4 and 8 layers | 51, 153, 289 cycles | | `make test` (ldl_solver_budget) |
| MAC array item period, 64 x 16, 13 groups | 689 to 723 cycles | 722 planned | `make test` (mac_array_pe64_period) |
| MAC array flop bits at 64 PEs | 201,836 | 140,000 planned | `make elab` (mac_array_flops) |
| Iterative control flop bits, Y and x buffers in 44 register-file macros | 97,803 | | `make elab` (iter_ctrl_flops) |
| Sequencer PRB period with modelled units, 64 x 16 | 726 cycles | 722 planned | `make test` (array_seq_rate) |
| Iterative control, 64 x 16, ITERS 2, one group per item, modelled array with its 24-cycle latency | 119 cycles per item | 122 aimed at | `make test` (iter_ctrl_rate) |
| Read R-channel use, 300-cycle latency, groups of 8, 16 and 32 antennas | 98.5, 98.3, 98.3 percent | 90 percent | `make test` (rd_engine_stream_8ant, _16ant, _32ant) |
| Slot span, 273 PRBs, 64 x 16, 256QAM, 13 data symbols, 16 one-layer UEs, two back-to-back slots | 204,533 and 204,845 cycles | 245,760 each | `make long` (top_slot_16ues) |
| Write engine, 16 layers, cycles per group with 1, 2, 4, 8 and 16 UEs of 256QAM and 16 UEs of mixed modulation | 25.0, 26.0, 28.0, 32.0, 40.5, 30.5 | 48 (the array's) | `make test` (wr_rate) |
| Demapper, 16-layer group | 24.0 cycles | 24 (the array's 48 at two REs a cycle) | `make test` (demapper_rate) |
| Mutants killed or proved equivalent | 45 killed by their tests and 9 proved equivalent of 58; M16, M40, M60 and M61 survive | every one, at most 2 waived | `make mutants` |
| Iterative job hand-over, 16 single-item jobs at ITERS 2, modelled units | 3,516 cycles (4,190 before the hand-over rule) | | `make test` (array_seq_handover_cost) |

Iterative convergence on the RTL, 64 x 8 i.i.d. Rayleigh at 20 dB, 16QAM,
3,072 REs per layer, the same draws at every ITERS. The RTL's estimates
and bytes equal the model's in every run, and the loss is that of the
mean post-equalization SINR against exact MMSE (28.451 dB). The 0.3 dB
target applies at ITERS 3.

| ITERS | Mean SINR dB | Loss dB | Make target (test) |
|---|---|---|---|
| 1 | 24.614 | 3.836 | `make convergence` (top_convergence_iters1) |
| 2 | 27.684 | 0.766 | `make convergence` (top_convergence_iters2) |
| 3 | 28.348 | 0.103 | `make test` (top_convergence) |
| 4 | 28.435 | 0.016 | `make convergence` (top_convergence_iters4) |

The rate table of the microarchitecture chapter is measured by `make
rate-table`, and `doc/verification.rst` gives its rows, which were not
rerun on the release commit. At 8, 16 and 32 antennas and at 1 and 4
layers with interpolated 4-PRB blocks the full 273 PRBs fit the slot,
and three rows miss (see the known issues).

The RTL's accuracy against double-precision MMSE (64 x 16, 256QAM, 2,004
REs per point, `make accuracy`). The estimates that the demapper reads
equal the model's bit for bit, and the LLRs and records of every run equal
the model's byte for byte, so the unbiased estimates are the model's
unbiasing of the RTL's estimates:

| Channel | SNR dB | MMSE error dB | RTL error dB | Margin dB |
|---|---|---|---|---|
| Rayleigh | 10 | -14.84 | -74.52 | 59.68 |
| Rayleigh | 20 | -24.74 | -74.81 | 50.07 |
| Rayleigh | 30 | -34.81 | -74.81 | 40.00 |
| Correlated 0.3 | 10 | -14.63 | -73.97 | 59.34 |
| Correlated 0.3 | 20 | -24.56 | -74.23 | 49.67 |
| Correlated 0.3 | 30 | -34.53 | -73.94 | 39.42 |
| Correlated 0.5 | 10 | -14.16 | -72.19 | 58.04 |
| Correlated 0.5 | 20 | -24.09 | -72.02 | 47.93 |
| Correlated 0.5 | 30 | -34.09 | -72.44 | 38.35 |

SNR is the per-receive-antenna SNR, total received signal power over
noise power. The model's own table, on its own draws, is in
`doc/numerics.rst`.

Post-synthesis timing per unit at the slow corner is in
`syn/README.rst` (`make synth`). Every unit that finished synthesis has
positive setup slack at 491.52 MHz, the least being the conditioner's
310.7 ps, so no timing exception is needed. The layouts that finished (`make pnr`) are routed without DRC
violations and meet setup and hold at WC and BC. The gate-level run of
the control units (`make gate`) keeps every handshake output and the
interrupt known from reset and matches the model on a small job.

Coverage of the shipped build over the 108 top-level tests, iterative
mode included, is 91.8 percent of Verilator's line points (4,109 of
4,474) and 98.3 percent of branch points (2,479 of 2,523) of `rtl/`,
against the 90 percent targets, with no exclusion, and every one of the
test plan's 74 cover properties is hit (`make ci`, top_coverage, on the
release commit). `doc/verification.rst` lists the least covered files
and the unit covers that no top-level test reaches. `.ci/run` on a clean
clone of that commit took 22.6 minutes on 8 cores (335 passed, 0 failed,
six listed known failures).

## Known issues

- The write engine holds at most MAX_OUTSTANDING (32) write bursts
  without a response. With 16 one-layer UEs a group has about 16.4
  bursts, so 48 cycles per group need every write response within about
  94 cycles of the burst's AW load. The testbenches answer 50 cycles
  after WLAST. With responses 90 cycles after WLAST, 16 UEs take 49.7
  cycles per group at 256QAM and 48.9 at mixed modulation
  (`wr_rate_slow_bresp`, listed). The specification gives no
  write-response latency.
- Three rows of the microarchitecture chapter's rate table miss, with
  every byte equal to the model (`make rate-table`, listed in
  `dv/known_failures.txt`, not rerun on the release commit).
  Interpolated 4-PRB blocks reach 258 PRBs per slot at 64 x 8 (planned
  261) and 124 at 64 x 16 (planned 126), and two hold intervals per 1-PRB
  block reach 204 PRBs (205 take 245,904 cycles). All three are bound by
  the solver, one solve per block and interval, and the table neither
  rounds PRBs to whole blocks nor allows for the start and end of a job.
- Iterative mode with one group per item at ITERS 1 and 2 takes 119
  cycles per item against 106 and 118 of array work, because the path
  from a Gram pass through the step sizes to the next MF pass needs 26
  cycles.
- Back-to-back iterative jobs overlap in the array and the iterative
  control, but at 16 layers a direct-to-iterative hand-over still waits
  for the direct job's W slots, and jobs of one item are bound by the
  three-entry job table and the 300-cycle read latency rather than by
  the sequencer (16 single-item iterative jobs: 8,967 cycles against
  9,238 before, `top_iter_handover_16`).
- In direct mode the estimate FIFO's two groups give a loop of about 100
  cycles from reservation to release, so RE passes at 64 x 16 come 48
  and 52 cycles apart where the array alone would allow 48.
- After a job fails, at most one channel and one data request that were
  already on the read port are accepted, and the read engine still issues
  every burst of the requests it accepted before the failure.
- `make synth` fails on the conditioner, which keeps two input-to-output
  paths into neighbouring units: `hload_block_slot` to `hload_ready` (2
  levels) and `lane_pop` to `sb_rd_en`, a wire from the array through
  the data lane to the sample buffer (`chan_cond_comb_paths`, listed).
  Registering the pop would add a cycle to `VMD_LANE_LATENCY`, which the
  array schedules around. The 16-PE top, the iterative control, the
  sequencer and the write engine were not synthesized on the release
  RTL, and the solver row predates it. No top-level path has been timed
  after synthesis (`syn/README.rst`).
- Layout (`make pnr`) passes every check for the register file, the
  array control and the adder tree. The scheduler and the read engine
  were not laid out, and the PE, demapper, conditioner, solver and top do
  not fit the machine (`syn/README.rst` gives their cell counts and the
  memory the flow would need).
- `make gate` runs the register file, scheduler, engines and sample
  buffer as ASAP7 gates with the datapath units behavioral, and on the
  16-PE build, because a flat netlist of the whole block does not fit
  the machine.
- The MAC array holds 201,836 flop bits at 64 PEs against the plan's
  140,000. Storage and the operand, product, sum and tree stages alone
  hold 190,288.
- Four of the 58 deliberate faults survive their tests, two more than the
  two that may be waived (M16, M40, M60 and M61, each with its reason in
  `dv/known_failures.txt`). Each appears equivalent under a contract of
  its neighbouring units (a busy bit, or a flush only while the solver
  is quiet), but no proof was written.
- The sequencer and scheduler proofs in CI are bounded (depths in
  `doc/verification.rst`). The sequencer's ordering task reaches only
  20 cycles with a free environment, so it does not reach the end of a
  job; the end of every job is checked by the completion bound (40
  cycles, every unit answering at once, one PRB and up to two data
  symbols). The scheduler's unbounded proof runs in `make long`, and did
  not finish within 30 minutes on the shared machine.
- The demapper's item readies are registers of a one-entry stage per
  source, but the demapper has not been synthesized with the stages. Its
  synthesis row in `syn/README.rst` is of the two-entry item buffers of
  8e41445, which hung top_sweep_3 through the iterative control's item
  free rule (design review row 38, fixed).
- Abort with a FILTER pass in flight is reached in the sequencer's unit
  testbench (array_seq_abort_filter_iter) but not shown by a top-level
  test, whose aborts come at fixed cycles. The full-FIFO covers of the
  unit checkers are reported by top_coverage but not required there,
  because no top-level test fills those FIFOs.

