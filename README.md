# Teakwood-DEMOD

Eight-lane blind demodulator IP for the baseband ASIC of a satellite flyaway
terminal. It finds carriers in a wideband complex ADC stream, measures symbol
rate and carrier offset from cyclostationary features, classifies each carrier
from higher-order cumulants and streams 6-bit LLRs for every carrier through one
shared demodulation pipeline. Verilog-2005, one clock `clk` at 450 MHz, ASAP7.

```
 ADC AXI4-Stream ──┬──> tkd_psd ──> detections, noise floor ──> tkd_sch, tkd_reg
 (12-bit I/Q)      │
                   └──> tkd_ddc (8 lanes) ──> tkd_cap (32K-sample capture SRAM)
                                                │ analysis          │ demod
                                                v                   v
                        tkd_sch <────> tkd_cyc, tkd_cum        tkd_tim ──> tkd_car ──> tkd_llr
                        (DRR, admission,                                                 │
                         handover)                                                       v
 AXI4-Lite <──> tkd_reg                          AXI4 master (128 bit) <────────── tkd_dma
```

## Status

Every unit has RTL and unit tests on main, and `tkd_top` connects all eleven
of them. A bit-true transaction model of the whole block
(`dv/model/cpp/tkd_block_model.*` with the demodulation back end in
`tkd_demod_model.*`) supplies expected values for the top-level tests. In the
use-case-1 tests `tkd_top` equals the model on every record field and LLR,
but four of ten carriers are classified wrongly (see Known issues), so use
case 1 is not met yet. Use cases 2, 3 and 4 have no top-level test yet.

| Unit | RTL | Unit tests (`make test`) |
|---|---|---|
| common modules (RAM wrappers, FIFO, reset synchronizer, reciprocal, DRR arbiter, rotator table) | yes | `dv/unit/common` |
| FFT core, one and two samples a cycle | yes | `dv/unit/fft` |
| tkd_ddc | yes | `dv/unit/ddc` |
| tkd_psd | yes | `dv/unit/psd` |
| tkd_reg | yes | `dv/unit/reg`, register header check in `dv/unit/regmap` |
| tkd_dma | yes | `dv/unit/dma` |
| tkd_llr | yes | `dv/unit/llr` |
| tkd_cap | yes, ring protocol model-checked (`make model`) | `dv/unit/cap` |
| tkd_tim | yes | `dv/unit/tim` |
| tkd_car | yes | `dv/unit/car` |
| tkd_cyc | yes | `dv/unit/cyc`, with the rate accuracy sweep |
| tkd_cum | yes | `dv/unit/cum`, with the classification sweep |
| tkd_sch | yes | `dv/unit/sch` |
| whole-block model, demodulation back end | | `dv/unit/demod` |
| tkd_top | yes | `dv/unit/top` (harness in `dv/tb`, block model in `dv/model/cpp`) |

Features of the finished block:

- carrier detection from a 4,096-point Welch spectrum with noise-floor tracking
- eight lanes of NCO, mixer and CIC/halfband decimation by 4 to 256
- symbol rate, offset and PSK-order hint from 8,192-point cyclic spectra
- BPSK, QPSK, 8PSK, 16APSK, 32APSK, 16QAM and 64QAM classification with a reject class
- a 64-slot calendar shared by all lanes for timing, equalization, carrier recovery and LLRs
- per-lane descriptor rings over a 128-bit AXI4 master, with per-burst records

## Running

The tools are Verilator 5.052, slang, Yosys with `read_slang`, Python 3 with
NumPy and SciPy, and the ASAP7 platform of the OpenROAD flow under `FLOW_HOME`
(default `/opt/orfs/flow`). `make model` also needs rumur (Debian package).

```
make ci      # lint and elab beside test, as run by .ci/run
make lint    # Verilator -Wall and slang on every build list and common module
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # every dv/unit/*/Makefile, summary as "N passed, M failed"
make model   # Murphi models of the capture ring, outside CI
make mutants # planted faults of dv/mutants/mutants.tsv, outside CI for now
make synth TOP=tkd_psd   # OpenROAD synthesis and slow-corner timing of one build
```

On an eight-core machine `.ci/run` on a clean clone took 20 minutes, most of
it the Yosys read of `tkd_top` and the Verilator build of the top-level bench.
Unit logs are in `build/unit/<area>.log`. Expected failures are listed with a
reason in `dv/known_issues.list`.

The register header for software is `sw/tkd_regs.h`. The documents are
`doc/interface.rst` (ports, registers, formats, races, reset),
`doc/microarchitecture.rst` with one page per unit in `doc/uarch/`,
`doc/design_review.rst` and `doc/test_plan.rst`.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| Reciprocal, every 24-bit input | exact floor(2^E/x) | all 16,777,216 inputs | `make test` (`recip_24`) |
| DRR share over 64 jobs, every lane backlogged, fixed item cost | within 3% of weight | 0.00% | `make test` (`drr_8_share_fixed_cost`) |
| DRR jobs of other lanes before a requesting lane starts | at most 7 | 7 | `make test` (`drr_8_share_fixed_cost`) |
| tkd_ddc passband tone level, D = 4 to 256 | | within 0.002 dB, largest spur -79.0 dBc | `make test` (`ddc_spectral`) |
| tkd_llr reclassification request after QPSK to 8PSK, 8PSK to QPSK and QPSK to BPSK | within 512 symbols | 255 to 511 symbols | `make test` (`llr_monitor_*`) |
| Capture ring models, cut-down sizes | no error within 5 minutes each | no error, 77,949 to 14,096,460 states | `make model` |
| tkd_cyc rate within 2.5e-4, 300 captures, Es/N0 6 dB, roll-off 0.2 to 0.35, C = 8,192 | at least 95% | 98.0% (294), 6 reported unknown | `make test` (`cyc_rate_accuracy`) |
| tkd_cyc rate within 2.5e-4, as above at C = 4,096 and 2,048 | reported | 87.3% and 51.3% | `make test` (`cyc_rate_accuracy`) |
| tkd_cyc at roll-off 0.05, 300 captures at 15 dB | unknown, never a wrong rate | 296 unknown, 3 right, 1 wrong (missed) | `make test` (`cyc_unknown_rate`) |
| tkd_cyc on two merged carriers, 50 captures | unknown | 50 unknown | `make test` (`cyc_merged_carriers`) |
| tkd_cyc cycles per analysis | at most 13,000 | 12,388 | `make test` (`cyc_cycles_per_analysis`) |
| tkd_cum correct class, 100 bursts of 4,096 symbols per class at Es/N0 15 dB | at least 95% per class | 100% for all seven classes | `make test` (`cum_classify`) |
| tkd_cum at 11 dB and 8 dB (confusion matrices printed) | printed | 11 dB: 64QAM 98%, others 100%; 8 dB: 16QAM 94%, 64QAM 96%, others 100% | `make test` (`cum_classify`) |
| tkd_cum pure noise, 100 bursts | rejected | 100 rejected | `make test` (`cum_classify`) |
| tkd_cum after an SNR step, QPSK at 6 dB then 32APSK at 16 dB | right class | 20 of 20 and 20 of 20 | `make test` (`cum_noise_step_reclass`) |
| tkd_tim Farrow instant against the exact instant (1/W rule) | within 6 LSBs of mu | 3.1 LSBs | `make test` (`tim_farrow_instant`) |
| tkd_car MER at Es/N0 20 dB from 2,500 symbols after the decision, every class | test threshold 19 dB | 19.1 dB or more on seed 1 | `make test` (`car_lock_*`) |
| tkd_sch jobs over 64, weights 3 and 1, unknown rates only | within 3% of weight | 48 and 16 | `make test` (`sch_retry_weight_share`) |
| tkd_sch wait of a requesting lane for its job | within seven job budgets (8,024 cycles here) | 6,719 cycles | `make test` (`sch_drr_wait`) |
| One lane in auto mode on a QPSK carrier through `tkd_top` | none yet (use case 1 needs the block model) | lane reaches RUN, RATE off by 9.1e-7 relative, acquisition and QPSK records with LLR data written | `make test` (`top_one_lane_smoke`) |
| Planted faults, 30 rows | every row killed, proved or waived (at most two) | 26 killed, 1 proved equivalent, 2 waived, 1 open (m017) | `make mutants` |
| SymbiYosys proofs at small sizes | proved | FIFO order, DRR start bound and capture ring table proved unbounded, slot allocator to depth 10 | `make formal` |
| tkd_psd synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 138,390 cells (95 regfile macros), worst slack +425 ps | `make synth TOP=tkd_psd` |
| tkd_ddc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 454,094 cells, worst slack +572 ps | `make synth TOP=tkd_ddc` |
| tkd_llr synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 250,123 cells, worst slack +289 ps (run before its log2 table moved to `rtl/common`, table unchanged) | `make synth TOP=tkd_llr` |
| tkd_dma synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 109,088 cells (17 regfile macros), worst slack +382 ps | `make synth TOP=tkd_dma` |
| tkd_reg synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 64,201 cells, worst slack +943 ps | `make synth TOP=tkd_reg` |
| tkd_cum synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 108,999 cells, worst slack +369 ps | `make synth TOP=tkd_cum` |
| tkd_tim synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 328,670 cells, worst slack +349 ps | `make synth TOP=tkd_tim` |
| tkd_car synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 657,791 cells, worst slack +172 ps (run before its rotator table moved to `rtl/common`, table unchanged) | `make synth TOP=tkd_car` |
| tkd_cap synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 93,046 cells (16 SRAM macros), worst slack +493 ps | `make synth TOP=tkd_cap` |
| tkd_sch synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 16,069 um2, worst slack +145 ps (before the last tkd_sch fixes) | `make synth TOP=tkd_sch` |

No layout has been run. The synthesis figures time data pins only, with ideal
clocks and no wire load, so they say little about the routed design.

## Known issues

- Not built: the bit-true model of the whole block and the top-level tests
  of the four use cases (multi-lane isolation, modulation steps, MER),
  coverage, and `make pnr`. `make formal` and `make mutants` run outside CI.
- `cyc_unknown_rate` fails and is listed in `dv/known_issues.list`. At the
  default rate threshold (11 dB) one roll-off 0.05 capture in 300 is reported
  with a wrong rate. On held-out captures no threshold gives both no wrong rate
  and 95% within 2.5e-4 at 6 dB (a threshold of 248 gives 1 wrong in 1,800 and
  95.1%, 252 gives none and 94.3%).
- The tkd_llr monitor requested reclassification on steady carriers above
  about 40 dB, because its error threshold scaled with a noise estimate that
  truncates to zero. The threshold now has a floor of 2^-9 (about 27 dB),
  taken from the prototype's implementation loss, not from hardware. With
  TE set below about 0.55 the floor no longer covers that loss. At the top
  level a clean QPSK carrier at about 41 dB still ends its first burst after
  the decision in a reclassification (`top_one_lane_smoke` prints the records
  and does not assert on this); the cause is not found yet.
- `car_lock_64qam` passes on the CI seed but reaches only 18.07 dB against its
  19 dB threshold on seed 3, because the phase loop starts from zero frequency
  for the non-APSK classes. RTL and model agree there.
- Mutant m017 (tkd_cap read rotation) survives. The rotation is always zero
  while tkd_sch advances the epoch at every restart and reset, so no legal
  stimulus reaches it, but eqy cannot show this at the tkd_cap ports and both
  waivers are used (m025, m027).
- The proofs leave out the sample order and ring ownership of tkd_cap's
  readers and writers, and the capture SRAM cannot be shrunk by a parameter.
  The slot allocator is proved to depth 10 only, which reaches no repack. The
  DRR start bound assumes the base quantum is constant after reset.
- The models and the RTL of each unit were written from the same pages by
  different engineers, so a misreading they share would not show. Functional
  coverage is not measured.
- The floating-point prototype misses two figures. The MER loss at 2.4
  samples per symbol is 0.35 dB for 32APSK against 0.25 dB, because of the
  cubic Farrow's own error (`make -C dv/model/py mer`). The APSK offset
  estimate needs blocks of at least 4,096 symbols and 32APSK at 16 dB or more
  (`make -C dv/model/py apsk`). 8PSK below about 13 dB and 16QAM at 6 dB give
  the cyclic unit no offset line.
- The built tkd_cap differs from the Murphi models in two places. A lane
  reset is closed by a token from tkd_sch straight to tkd_llr, and the
  analysis port reads the capture twice.
- tkd_sch does not latch the claimed entry's band power, because no unit
  reads it. A burst ended by an overflow counts SAMPLE_COUNT up to the write
  pointer, so it can exceed what was delivered. A lane stays in DRAIN if the
  record token of a reported boundary never comes, and retries a refused
  RING for ever. SCH_MAX_BURST.LENGTH 0 means 1 on the interface page and no
  boundary on the tkd_sch page. The reject distance and record timestamp at
  dcode 6, fixed late, have no unit test.
- tkd_cum opens a block with the old epoch if an old-epoch BLOCK token is in
  its input register when the lane epoch changes; the job then returns ABORT.
- The top-level tests program the tkd_psd thresholds, because at their reset
  values a two-carrier stream breaks into 16 entries. `top_one_lane_smoke`
  requires only that the lane leaves ANALYSE in time, and `top_psd_detect`
  compares with the scenario, not with the tkd_psd model.
- The two-lane Murphi runs took 110 to 270 s against their 300 s limit on a
  loaded machine, and the cuts leave out two lanes with the demod reader,
  boundaries and resets together, and ring changes in the pipeline model.
- Constant tables (NCO sine, FFT twiddles, window, LLR tables) synthesize as
  logic, so the flow's memory limit is raised to 65,536 bits in
  `syn/config.mk`. tkd_ddc takes 454,094 cells with a full chain and two sine
  tables per lane.
- FFT stage multipliers are up to 24 x 16 bits, wider than the 16 x 16 timing
  rule. tkd_llr has 35-bit compares, a 17-way select before a 32-bit add and
  17 x 17 multiplies in single stages. tkd_dma has a 20-bit subtract,
  minimum chain and compare in one stage. tkd_car has a three-term phase add,
  35-bit slicer compares, 58-bit noise-gain adds and a 50-bit APSK chain in
  single stages, tkd_tim sums four or five 20-bit terms in the Farrow and
  reads a 256-to-1 queue before a 34-bit add, and tkd_cyc compares 48-bit
  powers and counts 64-bit leading signs in one stage. tkd_cyc and tkd_top
  have no synthesis figure, and no unit has been placed. tkd_car takes
  657,791 cells, largely because its APSK estimate holds 20 copies of the
  rotator table.
- `tkd_sch_lane.v` (about 1,340 lines), `tkd_cyc.v` and `tkd_car.v` are longer
  than the 600 lines of logic after which a module is split.
- `tkd_ram_1r1w` arrays deeper than 128 words tile many regfile macros
  (tkd_psd uses 95).
- tkd_psd splits a wide carrier at interior dips when averaging is short
  (4 or 16 frames), because the dip is measured against the run's peak. The
  tag pipeline of its Welch stage has no reset, so a short reset while the
  last bin of a period is in flight could start a pass on an abandoned bank.
  No test covers that corner.
- A planted-fault probe of the common, FFT, tkd_ddc and tkd_psd tests caught
  14 of 19 faults. Four survivors were deleted reset assignments on
  registers that are loaded before use, and one was a register with no
  effect in the tkd_psd detector (`det_after_peak`, whose value never beats
  the rising sample). No check enforces that control state is reset.
- The RAM checkers' known-address assertions can only fire in a four-state
  simulator, and the FFT checkers' unknown-output check likewise.
- The tkd_dma record merge holds the join for five cycles, so three records
  of one lane within that time would overflow its two-entry FIFOs; only
  assertions watch this. tkd_llr's 8-entry input queue and 48-item beat
  queue are sized for the specified rates and watched by assertions alone.
- The tkd_llr tests change lane settings only well after a burst's first
  token, because the page does not give the exact latch cycle.
- While the tkd_ddc and tkd_psd tests were written, parts of `tkd_ddc.v` and
  of the declarations in `tkd_psd.v` were displayed by mistake. No expected
  value was taken from them.
- `sw/tkd_regs.h` was converted from `rtl/include/tkd_regmap.vh`, so
  `dv/unit/regmap` catches later drift between them. Its independent check is
  the comparison with the register tables of `doc/interface.rst`.
- The Verilator waiver for unused parameters applies to the whole design,
  because Verilator reports an include file's localparams against the
  module that includes it.
