# Velletri-MUD

Velletri-MUD is a soft-output linear MMSE uplink detector for 5G NR PUSCH.
It reads frequency-domain antenna samples and channel estimates from
shared memory, forms an MMSE filter per channel block, equalizes every
resource element, and writes per-UE LLR streams, per-block SINR reports
and completion records back to memory. Software drives it through a
descriptor ring and a completion ring. It runs on one 491.52 MHz clock,
with an AXI4-Lite 32-bit slave for its registers and one AXI4 512-bit
master for all data.

```
 s_axil --> vmd_regs <------> vmd_job_sched <------------------------------+
                                | descriptors, job table                   | job done, errors
 m_axi AR/R <--> vmd_rd_engine -+--> vmd_chan_cond --> H rows -------------+
                      |                (exponent, normalization)           |
                      +--> vmd_sample_buf --> data lane --> y -------------+
                                                                           v
               vmd_array_seq --pass commands--> vmd_mac_array (64 PEs x 4 lanes)
                                                  | Gram A           ^ A^-1
                                                  v                  |
                                            vmd_ldl_solver (LDL^H) --+
                                                  | 1/mu, LLR weight, SINR
                                                  v
 m_axi AW/W/B <-- vmd_wr_engine <-- vmd_demapper (unbias, max-log, 8-bit LLR, SINR report)
```

## What works

The shipped build runs direct-mode MMSE detection end to end through the
real AXI engines, bit for bit against the reference model:

- 64 antennas, 1 to 16 layers, QPSK, 16QAM, 64QAM and 256QAM, up to 16
  UEs per job with their own modulations, any PRB range of the 273-PRB
  carrier, any data-symbol mask, 1-PRB channel blocks held per DMRS
  interval (1 to 4 estimates), byte-aligned sample, channel, LLR and SINR
  addresses.
- LDL^H solver with a Newton-Raphson reciprocal, exact post-equalization
  SINR, unbiasing, max-log LLRs for the TS 38.211 Gray constellations,
  8-bit saturation, and SINR records in Q8.8 dB.
- Descriptor validation with a field code per rule, in-order completion,
  completion ring back-pressure, read and write errors, abort, and the
  fatal halts. Pivot underflow zeroes the item's LLRs and SINR.

Not built yet, and rejected as UNSUPPORTED by the descriptor check:
iterative mode, noise whitening, DMRS interpolation, 2- and 4-PRB blocks,
and antenna counts other than 64 (RE packing). See the known issues.

## Using it

`doc/interface.rst` specifies everything seen at the ports and registers,
`doc/microarchitecture.rst` the units and their contracts, and
`doc/numerics.rst` every format and rounding. `sw/vmd_regs.h` is the
register header for software.

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys,
Python 3.11 with NumPy and SciPy, and py3gpp (`.ci/run` installs the
Python packages into `.ci/py`).

The test command is `make ci`, which runs the lint, test, elab and
mutants suites and closes with one `N passed, N failed` line. Other
targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped, layout (16 PE) and proof (4 PE) builds |
| `make test` | Unit and top-level testbenches and the model's self-tests |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/table.tsv` against their tests |
| `make formal` | SymbiYosys proofs of the scheduler, read engine and sequencer |
| `make long` | Longer runs: sweeps, the throughput run, the model's accuracy and convergence studies |
| `make accuracy`, `make convergence`, `make throughput` | One target of `make long` each |
| `make synth DESIGN=<unit>`, `make pnr` | ASAP7 synthesis and layout through the OpenROAD flow (`syn/`) |

## Measured results

| Figure | Result | Target | Make target (test) |
|---|---|---|---|
| Slot span, 273 PRBs, 64 x 16, 256QAM, 13 data symbols, two back-to-back slots | 201,697 and 202,080 cycles | 245,760 each | `make throughput` (top_throughput) |
| RTL accuracy margin, 9 points, 64 x 16 | 38.35 to 59.68 dB | 15 dB | `make accuracy` (top_accuracy) |
| Model accuracy margin, same 9 points | 38.12 to 59.77 dB | 15 dB | `make accuracy` (model-accuracy) |
| Model convergence loss, 64 x 8, 20 dB, ITERS 3 | 0.091 dB | 0.3 dB | `make convergence` (model-convergence) |
| Solver, 16 x 16, last Gram entry to last result | 597 cycles | 600 | `make test` (ldl_solver_budget) |
| Solver at 1, 4 and 8 layers | 51, 153, 289 cycles | | `make test` (ldl_solver_budget) |
| MAC array item period, 64 x 16, 13 groups | 723 cycles | 722 planned | `make test` (mac_array_pe64_period) |
| Sequencer PRB period with modelled units, 64 x 16 | 726 cycles | 722 planned | `make test` (array_seq_rate) |
| Read R-channel use, long stream, 300-cycle latency | 96.9 percent | 95 percent | `make test` (rd_engine_stream) |
| Write port use, 16 layers 256QAM, 1 UE / 4 UEs / 16 UEs | 1.000 / 0.781 / 0.361 | | `make test` (wr_rate) |
| Mutants killed | 19 of 30 | every one, at most 2 waived | `make mutants` |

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

## Known issues

- Not built: iterative mode (second-order Richardson, MF and ITER
  passes), noise whitening, DMRS interpolation, 2- and 4-PRB blocks, and
  RE packing for antenna counts other than 64. The shipped build rejects
  them with field code UNSUPPORTED, and the top-level cases that use them
  (top_whitening, top_corners, top_invalid, top_random_1 to 4) check that
  rejection. The 16 x 16 corner case therefore runs only as a rejection.
- Convergence target: the model meets 0.3 dB only when ITERS 3 counts
  three second-order passes after one first-order step, which is four
  products A x per group. With three products the loss is 0.63 to 0.66
  dB whatever the bound constants are, which misses. No iterative RTL
  exists, so the convergence and fast-fading targets are not measured on
  the RTL. The fast-fading budget (150 PRBs of 13 symbols at 126 cycles
  per PRB and symbol) needs 245,700 of 245,760 cycles.
- Mutants: 11 of the 30 deliberate faults survive their tests (listed
  with reasons in `dv/known_failures.txt`). Each needs a new test or an
  equivalence proof; none has been run through eqy or mcy yet.
- Write engine rate with many UEs: 16 single-layer UEs use the write port
  at 0.36 and run about 2.3 times slower than the array at 64 antennas.
- Read engine with short requests: 384-byte groups (8 antennas) reach
  only 46.8 percent R-channel use, because 32 short bursts do not cover
  300 cycles of latency.
- A pivot-flagged item whose pass shifts fall out of range (t below
  e + 12) gets zero LLRs, but its SINR report and W are not zeroed.
- An aborted job that had already written data reports LLR_BYTES 0, and
  its CYCLES runs to its record rather than its last write response.
- After a job fails, up to three requests already in the sequencer's
  address pipeline are still issued.
- The demapper spends 25 cycles per 16-layer group instead of 24.
- The MAC array holds about 213,000 flops at 64 PEs (estimated from 4-
  and 16-PE elaboration), against the plan's 140,000.
- Formal proofs are partly bounded: read-engine delivery at depth 16 and
  byte contents at depth 11, the sequencer's no-lost-RE property at
  depth 28 and its completion bound at depth 70, and the scheduler's
  progress at depth 90. The sequencer proof covers one job without
  job_fail or abort. The formal suite (`make formal`) is not part of CI.
- Synthesis has run on five units only (all with positive setup slack
  at the slow corner after synthesis). Flat synthesis of the solver ran
  out of memory, the demapper, MAC array and conditioner runs were not
  finished, the top was not synthesized, and no layout has completed.
  Input-to-output paths (abort to request ready, bready to awready) are
  combinational within units and have not been timed across the top.
- Coverage has not been measured.
- CI (`make ci`) takes longer than the ten minutes it aims at, mostly in
  the 64-PE Verilator builds and the mutant builds.
