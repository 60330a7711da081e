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
                      |          (whitening, exponent, interpolation)      |
                      +--> vmd_sample_buf --> data lane (whiten, pack) ----+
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
real AXI engines, bit for bit against the reference model, over the
parameter range of the descriptor:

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
  fatal halts. A pivot-flagged item has zero W, LLRs and SINR.

Iterative mode (second-order Richardson) is not wired into `vmd_top` yet,
so the descriptor check rejects it with field code UNSUPPORTED. Its
iterative control unit, `vmd_iter_ctrl`, and the MF and ITER passes of the
MAC array are built and pass their unit tests against the model; the
sequencer's iterative items are missing. See the known issues.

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

The test command is `make ci`, which runs the lint, test, elab and
mutants suites and closes with one `N passed, N failed` line. A test
listed in `dv/known_failures.txt` is reported but does not fail the run.
Other targets:

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped, layout (16 PE) and proof (4 PE) builds |
| `make test` | Unit and top-level testbenches and the model's self-tests |
| `make elab` | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/table.tsv` against their tests, and the equivalence proofs |
| `make formal` | SymbiYosys proofs of the scheduler, read engine and sequencer |
| `make long` | Longer runs: rate runs, long sweeps, the model's accuracy and convergence studies |
| `make accuracy`, `make convergence`, `make throughput` | One target of `make long` each |
| `make synth` | ASAP7 synthesis of every unit and post-synthesis timing (`syn/README.rst`) |

## Measured results

| Figure | Result | Target | Make target (test) |
|---|---|---|---|
| Slot span, 273 PRBs, 64 x 16, 256QAM, 13 data symbols, two back-to-back slots | 204,502 and 204,844 cycles | 245,760 each | `make throughput` (top_throughput) |
| RTL accuracy margin, 9 points, 64 x 16 | 38.35 to 59.68 dB | 15 dB | `make accuracy` (top_accuracy) |
| Model convergence loss, 64 x 8, 20 dB, ITERS 3 | 0.091 dB | 0.3 dB | `make convergence` (model-convergence) |
| Solver, 16 x 16, last Gram entry to last result | 597 cycles | 600 | `make test` (ldl_solver_budget) |
| Solver at 1, 4 and 8 layers | 51, 153, 289 cycles | | `make test` (ldl_solver_budget) |
| MAC array item period, 64 x 16, 13 groups | 689 to 723 cycles | 722 planned | `make test` (mac_array_pe64_period) |
| Sequencer PRB period with modelled units, 64 x 16 | 726 cycles | 722 planned | `make test` (array_seq_rate) |
| Read R-channel use, 300-cycle latency, groups of 8, 16 and 32 antennas | 98.5, 98.3, 98.3 percent | 95 percent planned | `make test` (rd_engine_stream_8ant, _16ant, _32ant) |
| Write engine, 16 layers 256QAM, cycles per group with 1, 4 and 16 UEs | 25.0, 35.8, 71.5 | 48 (the array's) | `make test` (wr_rate) |
| Iterative control, 64 x 16, ITERS 2, one group per item, modelled array and sequencer | 120 cycles per item, 234,000 for 150 PRBs of 13 symbols | 150 PRBs of 13 symbols in 245,760 cycles | `make test` (iter_ctrl_rate) |
| Mutants killed or proved equivalent | 30 killed by their tests and 8 proved equivalent of 41, 3 survive (M04, M16, M40) | every one, at most 2 waived | `make mutants` |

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
positive setup slack at 491.52 MHz.

## Known issues

- Iterative mode is not built end to end. `vmd_iter_ctrl` and the MF and
  ITER passes exist, but the sequencer does not issue iterative items and
  `vmd_iter_ctrl` is not instantiated in `vmd_top`, so iterative
  descriptors get UNSUPPORTED. The 30 top-level iterative tests, the
  random sweeps and the 40-job slot (which draw iterative jobs), and the
  convergence and fast-fading runs on the RTL are listed in
  `dv/known_failures.txt`. The convergence and fast-fading targets are
  therefore measured in the model and in the iterative control's unit
  testbench only.
- The array returns MF and ITER sums 24 cycles after a pass's last booked
  cycle, while the iterative chapter budgets 16. The recurrence then needs
  about 40 cycles against the 34-cycle gap before the last ITER pass of
  the schedule, which by estimate gives about 124 cycles per item instead
  of 118 (still within the 150-PRB fast-fading budget). Nothing has run
  this at the top level.
- A slot of 16 single-layer UEs (273 PRBs, 64 x 16, 256QAM, 13 symbols)
  takes 257,832 cycles against 245,760 (`top_slot_16ues`, long suite),
  because the write engine's staging takes one write a cycle and every
  UE's beat fills in the same RE (71.5 cycles per group, `wr_rate_array`).
  This is the best figure after two attempts.
- Two hold intervals per 1-PRB block at 64 x 16 reach 205 PRBs in
  245,904 cycles, 144 over the slot that the rate table gives
  (`top_rate_hold_two`, long suite).
- After a job fails, at most one channel and one data request that were
  already on the read port are accepted, and the read engine still issues
  every burst of the requests it accepted before the failure.
- Two unit-crossing paths stay combinational: `item_valid` to
  `item_ready` through the demapper, and the write engine's `cpl_done_*`
  through the scheduler's `abort_flush_next` into the read engine's ready
  registers. Their slack has not been measured. The reset input still
  gates the handshake outputs at once.
- Synthesis (`make synth`) is incomplete: the whole solver, the
  demapper, the conditioner, the iterative control and the top with the
  16-PE array did not finish, and several unit rows predate their units'
  latest changes (`syn/README.rst` says which). No layout has completed.
- The MAC array holds 201,836 flops at 64 PEs (Yosys elaboration,
  `mac_array_flops`), against the plan's 140,000. Nearly all of it is
  storage or a multiply, wide-add or broadcast stage. The iterative control holds
  about 173,000 flop bits plus 93,000 bits in small register arrays.
- Three of the 41 deliberate faults survive their tests (M04, M16 and
  M40, listed with reasons in `dv/known_failures.txt`), one more than the
  two that may be waived. M04 needs a direct job followed by an iterative
  one. M16 and M40 change flags that appear to be read only behind a busy
  bit, but an induction proof of either needs the neighbouring units as
  its environment.
- Formal proofs are partly bounded (depths are in `doc/verification.rst`),
  the sequencer proof covers neither `job_fail` nor interpolation, and
  on a loaded machine the scheduler's unbounded proof can exceed the
  30-minute limit. The formal suite is not part of CI.
- Coverage has not been measured.
- CI (`make ci`) took about 16 minutes on 8 cores against the ten minutes it
  aims at. The longest chain was the top-level testbench build (about 7
  minutes, nearly all C++ compilation), which every top-level test waits
  for, followed by the nine accuracy runs, and one mutant run took 20
  minutes. The runner now starts that build first and keeps the tests that
  wait for it off the workers, the accuracy runs go three at a time and a
  mutant run stops at its first failure. CI has not been timed on 8 cores
  since.
