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
`tkd_demod_model.*`) supplies expected values for the top-level tests, one
lane or eight. Use case 1 passes at the top level on ten seeded carriers.
Use case 3 passes for rising and falling modulation steps and for a shadow
bank rewrite under traffic. The retune, overflow and reset corner tests
pass, with a retune ending the old stream at the next sample to be written
in every lane state. The MER of use case 4 is measured on the bit-true
model, which the top level equals on four points. Use case 2 is not met:
in the eight-lane auto test seven lanes commit their carrier's class and
the 8PSK lane of roll-off 0.1 at D = 256 finds no rate, and the analysis
shares cannot be measured with the engine saturated. Narrow carriers at D = 256 and roll-off 0.1 are reported
unknown or, rarely, with a wrong rate. `make coverage` exists but has not
been run over the whole suite, the proofs do not yet cover the sample order
through replay, and no unit has been placed. These are listed under Known issues.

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

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and
eqy, Python 3 with NumPy and SciPy, and the ASAP7 platform of the OpenROAD flow
under `FLOW_HOME` (default `/opt/orfs/flow`). `make model` also needs rumur (Debian package).

```
make ci      # lint, elab and formal beside test, then the mutant rows, as run by .ci/run
make lint    # Verilator -Wall and slang on every build list and common module
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # every dv/unit/*/Makefile, summary as "N passed, M failed"
make model   # Murphi models of the capture ring, outside CI
make formal  # SymbiYosys proofs of dv/formal
make mutants # every planted fault of dv/mutants/mutants.tsv
make coverage            # the tests again with coverage builds, lines, branches and cover points per unit, outside CI
make synth TOP=tkd_psd   # OpenROAD synthesis and slow-corner timing of one build
make synth TOP=tkd_top   # bottom-up: the eleven units alone, the top glue with them as black boxes, one timing run
make -C dv/unit/top run TESTS="top_eight_auto" SEED=2   # chosen top-level tests at a seed
make -C dv/unit/top share-long                          # analysis shares over 64 jobs, outside CI
```

`make synth TOP=tkd_top` keeps each unit's netlist under `build/syn/<unit>`
with a hash of its sources, synthesizes again only the units whose hash
changed (SYNTH_JOBS at a time, default 2), and fails when a unit netlist is
missing or stale or when the timing run cannot link a module.
`make coverage` builds every bench with `--coverage-line --coverage-user`
under `build/coverage`, runs the suite once and merges the data with
`verilator_coverage`. It fails when a unit is below 90% of its lines or
branches, when a cover point is never hit without a reason in
`dv/coverage_exclusions.list`, or when that file gives an exclusion without a
reason. The coverage build runs the top-level tests about 2.3 times slower,
which is why CI does not build its test binaries that way yet.

`make ci` runs the mutant rows of every unit (MUTANT_JOBS, default 4), the
rows of the top-level bench first. Under `make test` each area's Verilator
build uses half the cores, a unit Makefile run alone uses every core unless
TKD_JOBS is set, and the top-level tests run one per core. Every Verilator
build compiles through ccache when it is on PATH (cache in `build/ccache`),
and the generated code is grouped into 24 compile units whatever the job
count, so a mutant row recompiles only the units its change touches: a
top-level mutant row took about 3.5 minutes instead of 13 with two rows at
once on a loaded machine.
Unit logs are in `build/unit/<area>.log`. Expected failures are listed with a
reason in `dv/known_issues.list`.

The register header for software is `sw/tkd_regs.h`. The documents are
`doc/interface.rst` (ports, registers, formats, races, reset),
`doc/microarchitecture.rst` with one page per unit in `doc/uarch/`,
`doc/design_review.rst` and `doc/test_plan.rst`.

## Measured results

| Figure | Target | Measured | Make target (test) |
|---|---|---|---|
| `.ci/run` on a clean clone with an empty HOME, eight cores shared with a unit synthesis and other runs | | f57642e: 55 min; lint, elab and ten proofs clean; 397 tests passed and 8 failed, 42 mutant rows with 36 killed, 1 proved equivalent, 1 waived, 1 survivor and 3 errors. The commits after it fix each of those (the lane register table of the top bench, a fixed lane waiting for the floor only while tkd_psd runs, the mutant line rule and the m032 wrapper); the failed tests and rows were rerun alone and pass or are listed, and `.ci/run` was not repeated on the last commit | `.ci/run` |
| Reciprocal, every 24-bit input | exact floor(2^E/x) | all 16,777,216 inputs | `make test` (`recip_24`) |
| DRR share over 64 jobs, every lane backlogged, fixed item cost | within 3% of weight | 0.00% | `make test` (`drr_8_share_fixed_cost`) |
| DRR jobs of other lanes before a requesting lane starts | at most 7 | 7 | `make test` (`drr_8_share_fixed_cost`) |
| tkd_ddc passband tone level, D = 4 to 256 | | within 0.002 dB, largest spur -79.0 dBc | `make test` (`ddc_spectral`) |
| tkd_llr reclassification request after QPSK to 8PSK, 8PSK to QPSK and QPSK to BPSK | within 512 symbols | 255 to 511 symbols | `make test` (`llr_monitor_*`) |
| Capture ring models, cut-down sizes | no error within 5 minutes each | no error, 77,949 to 14,096,460 states | `make model` |
| tkd_cyc rate within 2.5e-4, 300 captures, Es/N0 6 dB, roll-off 0.2 to 0.35, C = 8,192 | at least 95% | 98.0% (294), 6 reported unknown | `make test` (`cyc_rate_accuracy`) |
| tkd_cyc rate within 2.5e-4, as above at C = 4,096 and 2,048 | reported | 87.3% and 51.0% | `make test` (`cyc_rate_accuracy`) |
| tkd_cyc at roll-off 0.05, 300 captures at 15 dB | unknown, never a wrong rate | 299 unknown, 0 right, 1 wrong (missed) | `make test` (`cyc_unknown_rate`) |
| tkd_psd width of QPSK carriers of 2 to 16 bins against Rs (1 + alpha), 16 frames, Es/N0 6 and 15 dB | rate inside the tkd_cyc window (margin 4 bins) | -4 to +2 bins at 6 dB, -2 to +1 at 15 dB, every rate inside its window | `make test` (`cyc_narrow_rate`) |
| tkd_cyc on carriers of 2 to 16 bins through the tkd_ddc model at unity GAIN, D = 128 and 256, C = 8,192, pass 1 with its block exponent | unknown, never a wrong rate; 95% within 2.5e-4 at 6 dB | 6 dB: 0 wrong and 56.5% within of 46 (`cyc_narrow_rate`), 1 wrong and 54.2% of 48 (`cyc_narrow_accuracy`); 15 dB: 1 wrong and 73.1% of 52, 0 wrong and 79.6% of 54; roll-off 0.35 within in 66 of 67 and 0.2 in 57 of 67 with no wrong rate, roll-off 0.1 within in 10 of 66 with both wrong rates (missed) | `make test` (`cyc_narrow_rate`, `cyc_narrow_accuracy`) |
| tkd_cyc on two merged carriers, 50 captures | unknown | 50 unknown | `make test` (`cyc_merged_carriers`) |
| tkd_cyc cycles per analysis | at most 13,000 | 12,494 | `make test` (`cyc_cycles_per_analysis`) |
| tkd_cyc on the BPSK carrier of `top_eight_auto` (25.4 Msym/s) with its neighbours through the tkd_ddc model at D = 4, 12 captures at C = 2,048 to 8,192 | hint PSK2, rate within 2.5e-4, offset within 1.62e-5 of the rate | 12 of 12, rate error at most 6.9e-5, offset error at most 1.0e-6 of the rate (the RTL before the centroid change gave PSK2 in 4 of 12) | `make test` (`cyc_bpsk_hint`) |
| tkd_cyc offset error of the hint line, interpolated x^n peaks, 60 captures per row, C = 8,192, 95th percentile in units of Rs | within twice the prototype figure: BPSK 15 dB 4.4e-6, QPSK 15 dB 8.8e-6, 8PSK 15 dB 1.6e-5, QPSK 10 dB 1.46e-5 | 2.6e-6, 4.8e-6, 5.7e-6, 6.7e-6 | `make test` (`cyc_offset_interp`) |
| tkd_cyc offset error, floating-point prototype, 95th percentile in units of Rs at 6, 10 and 15 dB | below 1e-5 (x^4) and 5e-6 (x^8), the limit for a harmless turn over a block | BPSK x^2 8.1e-6, 3.4e-6, 2.2e-6; QPSK x^4 1.3e-5, 7.3e-6, 4.4e-6; 16QAM x^4 2.2e-5, 1.5e-5, 1.0e-5; 8PSK x^8 8.0e-6 at 15 dB | `make -C dv/model/py hint` |
| tkd_cum correct class, 100 bursts of 4,096 symbols per class at Es/N0 15 dB, and 100 acquisition blocks per class from the bit-true tkd_tim and tkd_car models at lane level 0.1 to 0.35 rms with a residual offset within 1e-5 of the rate | at least 95% per class | 100% for all seven classes in both sets; smallest margin 0.001 (16QAM on C42), 0.055 and more for the PSK and APSK splits | `make test` (`cum_classify`) |
| tkd_cum acquisition blocks at 11 dB and 8 dB (confusion matrices printed) | printed | 11 dB: 64QAM 98%, others 100%; 8 dB: 16QAM 94%, 64QAM 90%, others 100% | `make test` (`cum_classify`) |
| tkd_cum pure noise, 100 bursts | rejected | 100 rejected | `make test` (`cum_classify`) |
| tkd_cum acquisition blocks at lane level 0.05 to 0.1 rms, 15 dB | at least 95% for the PSK and APSK classes | BPSK 100, QPSK 99, 8PSK 99, 16APSK 97, 32APSK 99; 16QAM 61 and 64QAM 100 printed, not checked | `make test` (`cum_classify_low_level`) |
| tkd_cum features of one burst at levels 2^0 down to 0.7 x 2^-7 (block shift) | within 0.01 (C42, C40) and 0.05 (C63) | 0.0007, 0.0012 and 0.038 (the unit before the block shift moved by up to 7.3) | `make test` (`cum_block_shift`) |
| tkd_cum after an SNR step, QPSK at 6 dB then 32APSK at 16 dB | right class | 20 of 20 and 20 of 20 | `make test` (`cum_noise_step_reclass`) |
| tkd_tim Farrow instant against the exact instant (1/W rule) | within 6 LSBs of mu | 3.1 LSBs | `make test` (`tim_farrow_instant`) |
| tkd_car MER at Es/N0 20 dB from 2,500 symbols after the decision, every class | test threshold 19 dB | 19.13 dB or more on seeds 1 to 5 (64QAM 19.44 dB), lock within 500 symbols | `make test` (`car_lock_*`) |
| tkd_car frequency of the block, 1,024-symbol blocks, residual within the tkd_cyc line error, BPSK to 64QAM | omega error below 6e-5 at 10 dB and 4e-5 at 20 dB cycles per symbol | at most 2.6e-5 at 10 dB and 1.4e-5 at 20 dB, seeds 1 to 5 | `make test` (`car_frequency_10db`, `car_frequency_20db`) |
| tkd_car APSK start phase, 16APSK and 32APSK at 20 dB, eight lanes with carrier phases spread over a quarter turn, residual 1e-5 cycles a symbol | lock within 5 degrees | within 0.1 degrees on all eight lanes at seeds 1 to 3 (6 of 8 lanes 23 to 45 degrees off before) | `make test` (`car_apsk_start_phase`) |
| Block model back end, steady carriers at 20 dB, every class, carrier phase 0 to 45 degrees | no reclassification request | none at seeds 1 to 5 (8 to 10 16APSK requests a seed before) | `make test` (`demod_steady_no_reclass`) |
| tkd_sch rate confirmation on the RTL, held-out pairs, confirm level CYC_THRESHOLD.RATE + 54 (288 at reset) | no wrong rate at roll-off 0.05, 95% within 2.5e-4 at 6 dB | 0 wrong of 300 at roll-off 0.05 and 15 dB, 97.0% of 300 at 6 dB (35 confirming captures) | `make test` (`sch_rate_confirm`) |
| tkd_sch confirm level on bit-true tkd_cyc model pairs | as above | selection (seeds 101, 102): 0 wrong of 3,000, 96.2% of 1,000 at 6 dB; held out (seeds 201 to 203): 0 wrong of 3,000, 95.7% of 1,000 at 6 dB, 100% of 300 at 15 dB with no confirming capture | `make -C dv/unit/sch level` |
| tkd_sch jobs over 64, weights 3 and 1, unknown rates only | within 3% of weight | 48 and 16 | `make test` (`sch_retry_weight_share`) |
| tkd_sch wait of a requesting lane for its job | within seven job budgets (8,024 cycles here) | 6,719 cycles | `make test` (`sch_drr_wait`) |
| tkd_sch DRAIN and paused lane whose record token never comes | restart at 2^22 cycles | failed attempt, new epoch and RESTART 4,194,304 cycles after DRAIN | `make test` (`sch_drain_expire`, `sch_halt_expire`) |
| tkd_sch refused RING | restart after 1,024 refusals | failed attempt 35,807 cycles after the first RING | `make test` (`sch_ring_expire`) |
| tkd_sch confirm level after a change of CYC_THRESHOLD.RATE to 250 and 200 | level RATE + 54 | one or two jobs as the rule gives at both (the RTL before used 288) | `make test` (`sch_confirm_threshold`) |
| tkd_sch automatic lane gain of an auto lane from DET_POWER | G = GAIN shifted by floor((1893 - P) / 128), saturating | as specified (the RTL before kept GAIN) | `make test` (`sch_auto_gain`) |
| tkd_sch retune in ACQUIRE, RUN (maximum burst pending) and RECLASS | stream ends after the writer's sample w, at w + 1 | w + 1 in all three (the RTL before ended at a pending boundary or the block end); DECIDE takes it at once | `make test` (`sch_retune_*`) |
| tkd_sch cancel of a cyclic item in the cycle of its grant | no stream for a stopped lane | 0 stale streams in 16 rounds | `make test` (`sch_cancel_grant`) |
| tkd_sch overflow after tkd_cap has read a commit boundary | first burst without ERROR, the rest with ERROR | as specified | `make test` (`sch_overflow_read_boundary`) |
| tkd_sch expired DRAIN wait | close token, EVENT.EXPIRED and CNT_EXPIRE, restart at 2^22 cycles | close token 4,194,302 cycles after DRAIN, expiry event at 4,194,310 | `make test` (`sch_drain_expire`) |
| Fixed lane committed before PSD_FLOOR.VALID | waits in TUNE for the first floor | waits (the RTL before latched floor 0) | `make test` (`sch_fixed_floor_late`) |
| tkd_llr queues at the worst specified rate | no overflow of the 8-entry input queue or the 48-item beat queue | peaks of 8 entries and 28 items | `make test` (`llr_queue_worst`) |
| tkd_dma join FIFOs, three records of every lane back to back, every record merging | no overflow | none with four entries (the two-entry FIFOs overrun) | `make test` (`dma_join_crowd`) |
| One lane in auto mode on a QPSK carrier through `tkd_top`, default tree | RUN with QPSK | QPSK in RUN with LOCK, RATE off by 2.2e-6 relative, two demodulated records | `make test` (`top_one_lane_smoke`) |
| Use case 1 through `tkd_top`: one lane in auto mode per scenario, one seeded carrier per class and two low-rate carriers (3.3 to 31 Msym/s, D = 4 to 32, about 39 to 49 dB), three data bursts of 1,024 lane samples each | records and LLRs equal to the block model, the scenario's class committed | records and LLRs equal in all ten, class right in all ten (seed 1), and in the four that failed at SCH_SETTLE 256 also at SEED=3 | `make test` (`top_blind_lock_*`) |
| Use case 2 through `tkd_top`: eight lanes in auto mode, one carrier each at 0.62 to 31 Msym/s (D = 4 to 256, all seven decimations), roll-off 0.1 to 0.29, unequal weights, 4K quotas filling the 32K pool | every lane in RUN with data and its carrier's class, records and LLRs equal to the block model, no overflow | seven lanes in RUN with their carrier's class (the BPSK and 16APSK lanes now right) and every record and LLR equal to the block model; the 8PSK lane of roll-off 0.1 at D = 256 and C = 2,048 gets LOW_QUALITY in every capture and writes no data burst by beat 4,300,000 (seed 1, missed) | `make test` (`top_eight_auto`) |
| Commit with QUOTA one unit below the quota rule, CLEN 0, 1 and 2 | refused with code QUOTA | refused, lane stays OFF, for all three | `make test` (`top_eight_auto`) |
| Use case 2 isolation: six carriers (D = 4 to 32) alone and beside a pure-noise lane and a lane whose ring stalls for 14 bursts | the six rings bit-identical to the run without the two lanes | 283, 123, 131, 73, 45 and 9 completions identical, every lane of both runs equal to the block model; 14 stalled bursts in 4 records, CNT_DROP 301 equal to the DROP_COUNT sum, RUN with LOCK throughout; the test fails on its count of the noise lane's analyses, which the bench takes from STATE and the model lists per confirming pair (seed 1, listed) | `make test` (`top_eight_isolation`) |
| Analysis shares through `tkd_top`, weights 3, 1, 2, 2, 1, 1, 4, 2, D = 4 to 16, five lanes on noise, the first 64 cyclic jobs of all lanes | within 3% of weight | 0.00% for every lane (the retry spacing is exactly periodic, so the engine is not saturated) | `make test` (`top_share_weights`) |
| Wait of a requesting lane for its cyclic job through `tkd_top` | within seven job budgets (91,000 cycles here) | 66,235 cycles | `make test` (`top_share_weights`) |
| Analysis shares through `tkd_top` with requests queued: weights 3, 1, 2, 2, 1, 1, 4, 2, D = 4 to 16, five lanes on noise, SCH_RETRY.PERIOD 453,632 cycles, all lanes starting together | within 3% of weight over 64 jobs per lane | 9 to 33 jobs per lane in 4 million cycles (64 need about 29 million, not run), worst error 1.98%, 133 retry captures at c' (missed for the 64 jobs) | `make test` (`top_share_busy`); 64 jobs: `make -C dv/unit/top share-long`, not run |
| Analysis shares at the highest load the anchor rule allows: eight noise lanes, SCH_RETRY.PERIOD 4,096, weights 3, 1, 2, 2, 1, 1, 4, 2, 16 jobs per weight-1 lane | within 3% of weight, start within seven job budgets | load 0.80 and engine busy 81%, shares 11.4% to 13.6% whatever the weight, worst error 11.43% (missed), worst wait 79,195 of 91,000 cycles | `make test` (`top_share_saturated`) |
| Wait of a requesting lane for its cyclic job with up to six lanes queued | within seven job budgets (91,000 cycles here) | 66,779 cycles | `make test` (`top_share_busy`) |
| tkd_sch retry spacing with the low 16 bits of SCH_RETRY.PERIOD set | R = (PERIOD x RW) >> (18 + dcode) | every retry at c' (the RTL before the fix came 4,096 samples early) | `make test` (`sch_retry_period_bits`) |
| Retry captures of six lanes with a neighbour's weight changed and another lane off | unchanged | unchanged, every capture at c' = max(c + R, x) | `make test` (`top_share_weights`) |
| A fifth lane at 56 of 64 reserved slots | refused and reported | waits in ADMIT with CNT_REFUSE 1, its overflow ends the attempt, admitted after a lane leaves | `make test` (`top_admission`) |
| Replay handover from peak backlog B with k lanes in replay | within 64 ceil(k (B - 32) / 8) + 128 cycles (Microarchitecture, Replay and handover), also asserted every cycle in every top-level test | longest 2,510 cycles against 2,752, least margin 187 cycles, 80,131 episodes | `make test` (`top_admission`) |
| Repack for a D = 4 lane on a fragmented calendar | admitted, moved lanes' LLRs unchanged | admitted, three lanes moved, records and LLRs bit-identical to a run without the move | `make test` (`top_admission_repack`) |
| AXI errors, a stalled ring and a lane reset under random AXI timing | other lanes bit-identical | lanes 0 and 4 identical (56 and 26 records), 174 groups dropped equal to the sum of DROP_COUNT, reset left with nothing outstanding after 829 cycles | `make test` (`top_axi_stress`) |
| Use case 3 through `tkd_top`: one carrier at 31.25 Msym/s (D = 4, about 28 dB), QPSK to 8PSK to 32APSK, no maximum burst length | request within 512 symbols of each step, new class committed, records and LLRs equal to the block model | requests 214 and 248 symbols after the steps (68 and 102 at seed 2), 8PSK and 32APSK committed, records and LLRs equal, one epoch | `make test` (`top_mod_steps_up`) |
| As above, 32APSK to 8PSK to QPSK to BPSK | as above | requests 106.5, 372.5 and 126.4 symbols after the steps (ERROR, POINTS, ERROR), 8PSK, QPSK and BPSK committed, records and LLRs equal, one epoch (seed 1) | `make test` (`top_mod_steps_down`) |
| Shadow bank rewrite of one of three streaming lanes | other lanes equal to the model, the lane switching at its next boundary | all records and LLRs equal to the block model, the lane unchanged in 9 bursts before its next boundary and changed in 3 after | `make test` (`top_reprogram_traffic`) |
| Retune, lane reset, ring overflow and a carrier appearing at a retune, under traffic | closing record of the open burst, the old stream ended at the next sample to be written, other lanes equal to the model, re-acquisition | all pass: a retune written in RUN with a commit boundary pending ends the old stream at the writer's sample (4 lane samples before the write reached the lane, `top_corner_retune_run_pending`), in RECLASS and on a new carrier likewise, in DECIDE it is taken 6 beats after the write; overflow and reset close the open burst with its record; every record and LLR equal to the block model | `make test` (`top_corner_*`) |
| Global reset and a soft reset of every lane, eight lanes streaming | accesses in the first cycle after reset taken as specified | read and write in cycle 0 taken in cycle 1, each lane's first commit accepted 0 to 2 cycles after CTRL.RESET read 0, all lanes back in RUN | `make test` (`top_corner_reset_every_lane`) |
| Use case 4: fixed-point MER against the floating-point chain at Es/N0 20 dB, 32APSK and 64QAM, timing phase, drift (up to 2e-4) and residual offset sweeps, 2.25 to 5.3 samples per symbol, 30 points | within 0.25 dB on every point | largest difference 0.01 dB (0.06 dB over seeds 1 to 3), fixed MER 19.2 to 20.2 dB | `make test` (`mer_32apsk_*`, `mer_64qam_*`) |
| 32APSK and 64QAM at Es/N0 20 dB through `tkd_top`, 2.7 to 5.0 samples per symbol, class forced by the tree | records and LLRs equal to the block model | equal in all four, 12,352 to 27,648 LLRs each | `make test` (`top_mer_*`) |
| Two overlapping carriers reported as one band | unknown rate, BACKOFF, a record per attempt | BACKOFF twice, CNT_RETRY 2, EVENT.RESTART, two records of zero symbols | `make test` (`top_detect_merged`) |
| tkd_psd from its reset values, two carriers of 180 and 260 bins, through `tkd_top` | one entry per carrier | 2 entries | `make test` (`top_detect_reset_values`, `psd_reset_values`) |
| One 874-bin carrier at 37 dB, dip 8 dB, 4 and 16 frames per period | one entry in every table | one at 4 frames and one at 16 | `make test` (`top_detect_wide_4`, `top_detect_wide_16`, `psd_wide_4`, `psd_wide_16`) |
| Roll-off 0.05, three carriers at 15, 20 and 25 dB, 9 captures through `tkd_top` | no wrong rate in RATE or a record | all 9 unknown, RATE 0 in the register and every record | `make test` (`top_detect_rolloff005`) |
| Narrow carriers through `tkd_top`: 0.7 Msym/s at D = 128 and 0.38 Msym/s at D = 256, C = 8,192, SCH_SETTLE 512 | RATE within 2.5e-4 or unknown, never wrong | not reached: the claim measures the 0.7 Msym/s carrier 7 bins wide and tunes it at D = 256, so the test stops at its setup check (missed) | `make test` (`top_narrow_rates`) |
| 8PSK (0.5 Msym/s) and 16QAM (0.45 Msym/s) at D = 256, about 26.5 dB, auto lanes | class right, RATE within 2.5e-4, records and LLRs equal to the block model | 8PSK and 16QAM committed, lane gain 0x4000 on both, RATE errors 3.3e-6 and 4.0e-7, SNR 26.35 dB, records and LLRs equal to the block model | `make test` (`top_narrow_classes`) |
| 16APSK (four carriers) and 32APSK at Es/N0 20 dB, 3.1 to 4.2 samples per symbol, 20,000 symbols after the decision | no reclassification request, records and LLRs equal to the block model | 32APSK 20,827 symbols with no request; 16APSK: lane 2 raises one request after its first decision and then holds, the other three hold, records equal (missed) | `make test` (`top_apsk_steady_*`) |
| Fixed lane committed before PSD_FLOOR.VALID | waits for the first floor, SNR of the carrier | takes the first table's floor (0x3b4), SNR 15.01 dB on a 15 dB carrier, records equal to the block model | `make test` (`top_fixed_before_floor`) |
| 50 Msym/s QPSK, roll-off 0.35, Es/N0 28 dB, auto mode | DCODE by the dcode rule, RATE within 2.5e-4, QPSK in RUN | width 602 bins, DCODE 0, RATE off by 5.0e-7, QPSK in RUN, the first data burst carries RECLASS | `make test` (`top_acq_50msym`) |
| QPSK whose occupied bandwidth lies on the dcode 0 to 1 boundary (256 bins), Es/N0 28 dB | as above | width 248, DCODE 1, RATE off by 1.5e-7, QPSK in RUN | `make test` (`top_acq_decimation_boundary`) |
| Clean QPSK at 41.5 dB and 30 dB, 20,000 symbols after the decision | RUN without RECLASS | 20,390 and 20,389 symbols in RUN, no RECLASS (seed 1) | `make test` (`top_steady_41db`, `top_steady_30db`) |
| Global reset and lane reset in mid-traffic | accesses in the first cycle after reset taken as specified, no hang | read, write and ADC beat in cycle 0 taken in cycle 1, open buffer closed with ERROR, the other lane untouched | `make test` (`top_reset_first_access`, `top_lane_reset_in_flight`) |
| `tkd_top` simulation speed in Verilator, one lane streaming | | 9,800 to 12,200 cycles per second per test, five tests at once on eight cores | `make test` (each top test prints it) |
| Block model back end, class of the first acquisition block, 4,096 symbols at 15 dB, seven classes, no residual offset | class sent | 7 of 7 | `make test` (`demod_classify_15db`) |
| Block model back end, bit errors of the LLR signs at 20 dB from 3,000 symbols after the commit | ideal slicer at 19 dB plus 3 errors | none for BPSK, QPSK, 8PSK and 16APSK, 16QAM 9.7e-6, 32APSK 1.6e-3, 64QAM 8.8e-3 (seed 1) | `make test` (`demod_ber_20db`) |
| Block model back end, steps from 32APSK to 8PSK, QPSK to BPSK and 8PSK to QPSK at 20 dB | request within 512 symbols, new class decided, no further request | met at seeds 1, 2, 3 and 7 | `make test` (`demod_reclass_down`) |
| Block model back end, 8PSK to QPSK step at 20 dB | request within 512 symbols, QPSK decided | requests after 175 and 216 symbols, QPSK | `make test` (`demod_reclass_step`) |
| Planted faults in CI, 42 rows of every unit (m017 left the table when its line was removed; m037 to m043 show the new proofs and assertions fire) | every row killed, proved or waived (at most two) | rerun of the rows that failed in `.ci/run`: m033 and m034 killed at their moved lines, m032 proved equivalent by eqy, m027 waived; all other rows killed there, m023 proved equivalent, m025 waived | `make ci` (`mutants-ci`) |
| SymbiYosys proofs at small sizes | proved; a bounded proof reaches two wraps of every ring pointer and one repack | unbounded: FIFO order, DRR start bound, shared reciprocal (PORTS - 1 other acknowledgements), DMA descriptor fetch (LANES - 1 other reads), DMA write arbitration (WEIGHT.DMA bursts of each other lane), capture ring table, capture-lane ring ownership past every wrap (k-induction); bounded: slot allocator depth 10 (no repack reached), tkd_cap analysis reads depth 30, tracked-sample write side depth 20 (no read of it reached); sample order through replay and slots through a repack not proved (missed) | `make formal` |
| `make formal` run time | about 10 minutes | 6 min 16 s, ten proofs in series, on a machine at load 40 | `make formal` |
| Line and branch coverage per unit, whole suite | 90% of lines and of branches per unit | not measured over the whole suite; the coverage builds of the reg, dma, ddc and common areas alone gave reg 98.1% and dma 98.9% of lines (missed as a figure) | `make coverage` (not run in full); `TKD_COVERAGE=1` builds of single areas |
| Cover points of the test plan | every point hit or listed with its reason | 94 of 169 hit over the reg, dma, ddc and common unit tests and `top_one_lane_smoke` and `top_reset_first_access` only (missed) | `TKD_COVERAGE=1` builds of those areas, `scripts/coverage.py` |
| Top-level simulation speed with coverage builds | | 3,799 against 8,675 cycles per second (2.3 times slower) on `top_one_lane_smoke` | `make -C dv/unit/top build TKD_COVERAGE=1` |
| `tkd_top` at two lanes and a 256-sample pool (TKD_BUILD_LANES, TKD_BUILD_POOL) | lint and elaboration clean | 0 failures in Verilator, slang and Yosys | `make lint`, `make elab` (item `build rtl/tkd_top.f small`) |
| tkd_psd synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 140,714 cells (95 regfile macros), 45,529 um2, worst slack +691 ps on an FFT twiddle product half; run on the tree at c08eb53 | `make synth TOP=tkd_psd` |
| tkd_ddc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 446,952 cells, 60,912 um2, worst slack +512 ps (one folded quarter-wave table per lane); the same figures again on the tree at c08eb53 | `make synth TOP=tkd_ddc` |
| tkd_llr synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 260,493 cells (27 regfile macros), 39,291 um2, worst slack +398 ps on the lane scale select and its 16 x 17 product | `make synth TOP=tkd_llr` |
| tkd_dma synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 143,832 cells (17 regfile macros), 23,298 um2, worst slack +263 ps from the lane reset through the write grant into the completion sequence count | `make synth TOP=tkd_dma` |
| tkd_reg synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 64,201 cells, worst slack +943 ps | `make synth TOP=tkd_reg` |
| tkd_cum synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 108,999 cells, worst slack +369 ps | `make synth TOP=tkd_cum` |
| tkd_tim synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 328,537 cells, 44,448 um2, worst slack +394 ps from the Farrow mu product into the Horner stage (below the 20% rule); run on the tree at c08eb53, with the correction queue as a flat vector | `make synth TOP=tkd_tim` |
| tkd_car synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 669,296 cells (19 regfile macros), 90,695 um2, worst slack +152 ps from the lane pipeline into the phase mean of `u_phase`; run on the tree at c08eb53, before the APSK start phase | `make synth TOP=tkd_car` |
| tkd_cap synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 93,046 cells (16 SRAM macros), worst slack +493 ps | `make synth TOP=tkd_cap` |
| tkd_sch synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 16,069 um2, worst slack +145 ps (before the bounded waits, the block margin, the overflow end, the lane split and the single retune stop) | `make synth TOP=tkd_sch` |
| tkd_cyc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 562,534 cells (220 regfile macros, 60,500 of the 136,459 um2), worst slack +529 ps on a 16 x 16 FFT product half; run on the tree at c08eb53, before the centroid change, the block exponent of pass 1 and the sign-count stage (2 h 03 min on a loaded machine) | `make synth TOP=tkd_cyc` |
| Whole-block synthesis of `tkd_top`, bottom-up | no negative slack at 2.222 ns | not finished. The flat and hierarchical runs of earlier rounds did not finish on this machine, so `make synth TOP=tkd_top` now synthesizes the eleven units alone and then the top glue with them as black boxes. Of the units, tkd_cyc, tkd_car, tkd_ddc, tkd_tim and tkd_psd finished on the tree at c08eb53 (rows above, 2 h 03 min, 2 h 39 min, 57 min, 45 min and 14 min two at a time on a loaded machine); tkd_llr, tkd_dma, tkd_cap, tkd_cum, tkd_reg and tkd_sch had not run when this was written, and the glue and the whole-block timing have not run | `make synth TOP=tkd_top` |

No layout has been run. The synthesis figures time data pins only, with ideal
clocks and no wire load, so they say little about the routed design.

## Known issues

- Use case 2 is not met. In `top_eight_auto` every record and LLR of every
  lane equals the block model, and seven lanes commit their carrier's class
  (seed 1): the BPSK lane at 25.4 Msym/s now gets its PSK2 hint and offset
  (the tkd_cyc centroid is taken from the prefiltered capture,
  `cyc_bpsk_hint`), and the 16APSK lane is decided with the new feature Q of
  tkd_cum. The 8PSK carrier of roll-off 0.1 at D = 256 and C = 2,048 gets
  LOW_QUALITY at every capture and never streams, because at the design
  level of the lane (reached by the auto lane gain, and in tkd_cyc by the
  block exponent of pass 1) its cyclic line stays below CYC_THRESHOLD.RATE.
  At unity gain it had a rate only because pass 1 rounded |x|^2 to a few
  levels. Seeds 2 and 3 were run only before this round's changes.
- The 16QAM and 64QAM split of the default tree still rests on C42 (margin
  0.001 and 0.011 at 15 dB over the acquisition blocks of `cum_classify`),
  because the two classes differ by only 0.06 in C42 and no feature free of
  the normalizer separates them. The thresholds of the new tree were tuned on
  model runs with other seeds, not on a held-out set. The 16QAM carrier of
  `top_mod_traffic` is decided 64QAM in both the RTL and the model.
- At top-level acquisition the residual offset of the front rotator (about
  1e-2 of the rate before the block frequency is known) averages the
  inner-ring sum of the APSK start phase out, so the first APSK decision can
  still start from an arbitrary phase, and a 32APSK lane can then stay one
  outer point off with no request. No test covers it. With all eight lanes
  queued at once the tkd_car estimate engine can need about 532 cycles,
  more than the 512 cycles that tkd_sch allows for it. In a 40,000-symbol
  model run one 32APSK lane at 20 dB raised a single ERROR request 26,623
  symbols after its commit, not analysed.
- A retune ends the old stream after the writer's sample of the cycle in
  which it is seen, in ACQUIRE, RUN and RECLASS, and block ends and maximum
  burst boundaries are sent 64 lane samples ahead of the writer, so a
  pending boundary delays the end by at most that much plus the reader's
  lag. Left open: an AXI error and a retune that end the same stream drain
  as a failure and the retune taken at that lock is lost; a token that
  arrives in the cycle of a DRAIN expiry can draw an extra close token,
  which tkd_dma treats as a design error; the close at a DRAIN expiry
  completes only one owed record; a refused block end after DEMOD is handled
  like an AXI error and no test reaches it; a retune cut in ACQUIRE has no
  top-level test.
- The block model drops a reclassification block that has not started when
  a retune ends the stream, but it does not restore a maximum burst boundary
  that the dropped block had cancelled.
- The delay from a record's fields at tkd_dma to its token is not bounded by
  any page. `tkd_record_path_chk` measures it in every top-level test and
  saw 60 to 79 cycles, above the 33 cycles on which the tkd_dma page rests
  the depth of its four-entry join FIFOs; with three records back to back
  that allows up to five fields of one lane waiting. The checker asserts
  that at most three fields wait, and no test has exceeded that, but the
  depth is not argued from a stated bound. `a_same_cycle` of that checker
  was not shown firing on a planted fault.
- The block model keeps detection claims by entry number across tables, so
  it would go wrong if a later table changed the order of entries. The
  tables of the scenarios keep their order.
- Mutant rows m037 to m043 (the faults that show the new proofs and
  assertions fire) were run before they were committed, which the table
  rule does not allow, and m039, m042 and m043 were checked by hand runs of
  the same fault, not by `scripts/mutants.py`, before this landing. The
  token faults of `a_token_sample` and `a_token_order` have no row, because
  no operator of the script produces them. The `tkd_recip_share` fault
  survives `top_one_lane_smoke`, so `a_share_*` and `a_burst_*` were not
  shown firing in simulation.
- Use case 3 is met for rising and falling steps at seed 1
  (`top_mod_steps_up`, `top_mod_steps_down`). Two of the three falling steps
  are requested for reason ERROR, not POINTS.
- tkd_cyc alone gives 1 wrong rate in 300 roll-off 0.05 captures
  (`cyc_unknown_rate`, kept as the measure of the cyclic unit). tkd_sch
  takes a first rate whose line quality reaches CYC_THRESHOLD.RATE + 54 at
  once and confirms a weaker one with a second capture, which adds about R
  lane samples (about 2.3 ms at the reset PERIOD). The worst wrong line seen
  (quality 257) lies only 1.5 dB below the confirm level at reset, spurious
  lines were tested only at roll-off 0.05 and 15 dB, and the 6 dB held-out
  model set reaches 95.7% against 95%. Through `tkd_top` all 9 roll-off 0.05
  captures came back unknown, so the known-rate path at roll-off 0.05 is not
  exercised there.
- Narrow carriers: pass 1 of tkd_cyc now takes a block exponent from the
  first 32 filtered samples, so its result no longer depends on the lane
  level, and an auto lane works at the design level through its automatic
  gain. Through the tkd_ddc model at unity GAIN, carriers of roll-off 0.2 and
  0.35 at D = 128 and 256 give no wrong rate, but roll-off 0.1 gives a rate
  within 2.5e-4 in only 10 of 66 analyses and gave the two wrong rates (line
  quality 234 and 242, just over the threshold), and the roll-off 0.2 misses
  are LOW_QUALITY at D = 256, so 95% within 2.5e-4 at 6 dB is missed
  (`cyc_narrow_rate`, `cyc_narrow_accuracy`). For B of 4 bins or fewer at
  D = 256 the rate window covers the whole spectrum, and one wrong rate lay
  at 0.03 Msym/s, below the block's 500 ksym/s minimum, which no rule
  rejects. At 4 frames per period the remaining width error (up to +6 bins)
  exceeds the window margin. Wide carriers at low SNR are reported 2 to 8
  bins narrower than their occupied bandwidth. The floating-point prototype
  of tkd_cyc still uses the window without the margin. In
  `top_narrow_rates` the claim measures the 0.7 Msym/s carrier 7 bins wide
  and tunes it at D = 256 where the scenario wants D = 128, so the test stops
  at its setup check.
- SCH_SETTLE resets to 3,072 symbols, because the tkd_tim timing loop (BnT
  0.002) needs 2,000 to 3,000 symbols to pull in and CMA hardly moves the
  taps in that time. Acquisition takes about 2,800 symbols longer than with
  256. The acquisition block is not derotated, so the class relies on the
  interpolated tkd_cyc offset (right at 1e-5 of the symbol rate, wrong from
  2e-5 at 4,096 symbols). The block frequency of tkd_car aliases beyond
  1/(1,024 M) of the symbol rate and uses only the first 1,024 block
  symbols.
- The tkd_cyc offset goal (1e-5 of the rate for x^4, 5e-6 for x^8) is missed
  in the prototype for QPSK at 6 dB (1.3e-5), 16QAM below 15 dB (1.5e-5 to
  2.2e-5) and 8PSK at 15 dB (8.0e-6). 8PSK below about 13 dB and 16QAM at
  6 dB give no line.
- The automatic gain of an auto lane is a power of two, so the lane level
  lies anywhere within 3 dB of its target and the detector gain of the
  Gardner loop varies by a factor of up to two either way. The gain applied
  to an auto lane cannot be read back (ACTIVE GAIN shows the committed
  GAIN), so software works it out from DET_POWER of the claimed entry. A
  fixed lane at unity GAIN on a narrow carrier still reaches tkd_car at a
  low level, where the acquisition blocks are noise-like (8PSK at 0.024 rms
  gives C42 -0.47 and Q 1.07 in the model). A fixed lane committed with
  PSD_CTRL.ENABLE at 0 tunes at once on the floor in force (0 before the
  first table), so its decisions have no noise correction and its SNR is
  reported against that floor. The top-level tests of fixed lanes without
  tkd_psd show the unchanged behaviour; the wait itself is shown by
  `sch_fixed_floor_late` and `top_fixed_before_floor`.
- The MER of use case 4 is measured on the bit-true model (`mer_*`). The
  top level is shown equal to the model on four points (`top_mer_*`) and
  does not measure MER itself. The floating-point chain loads omega from the
  block estimate for the APSK classes only, while tkd_car now loads it for
  every class, so the two chains differ on the 64QAM offset points. The
  sweep uses the ideal roll-off bank.
- Shares over 64 jobs per lane with the engine saturated cannot be measured
  as the specification asks. Each searching lane captures at most once per
  anchor distance, so the highest load the anchor rule allows is about 0.80
  (`top_share_saturated`: engine busy 81%, shares of 11.4% to 13.6% for every
  lane whatever its weight, worst error 11.43%, worst wait 79,195 of 91,000
  cycles). Shares follow the weights only when R >= A, which caps the load at
  about 0.44 with these weights, and in full saturation the weighted shares
  and the seven-budget start bound cannot both hold. `top_share_busy` reaches
  9 to 33 jobs per lane in its 4 million cycles with a worst share error of
  1.98% and a worst wait of 66,779 cycles, but 64 jobs of a weight-1 lane
  need about 29 million cycles; `make -C dv/unit/top share-long` runs 64 jobs
  (about 9 million cycles) and has not been run. The rule that shares follow
  the weights when R >= A ignores the reject distance x. AXI errors are
  injected only on a buffer write and a descriptor fetch.
- The pages leave open the flags, RATE and OFFSET of the record of a failure
  before admission, and how software tells an unknown rate from another
  failure before admission. The RTL writes RATE and OFFSET zero, and the
  block model carries the values in force (zero before the first admitted
  attempt), which the tests reach only before a first admission.
- tkd_psd decides dips on a 16-bin moving average, but its on and off
  levels use single bins. With thresholds a few dB above the floor and 4
  frames or fewer per period, noise bins reach the on level and a carrier
  near the off level can break into pieces. The reset dip depth of 3 dB is
  meant for 16 frames or more.
- Not built: `make pnr`. `make coverage` has not been run over the whole
  suite and is not part of CI, because building the CI test binaries with
  coverage makes the top-level tests 2.3 times slower. Of the cover points,
  feature 8 and the block shifts of tkd_cum have no cover property yet,
  and several points bind to internal signals of tkd_sch, tkd_cum and
  tkd_car that a redesign can rename. Benches other than the top, reg and
  dma ones were not checked for coverage written after their model is
  freed. The whole-block synthesis of `tkd_top` did not finish (see the
  synthesis rows).
- The lane count and the capture pool are build parameters
  (`TKD_BUILD_LANES`, `TKD_BUILD_POOL`), but the two-lane build is only
  linted, elaborated and proved, because the analysis units keep their
  transform sizes. The lane count must be a power of two, and nothing
  checks it.
- The capture ownership proofs rest on assumptions: `tkd_cap_lane_own`
  (unbounded) assumes the command rules of tkd_sch, the quota rule of
  tkd_reg and an SRAM arbiter that grants only a requester, which
  `tkd_cap_own` checks to depth 30 only. A wrap fault one word past the ring
  end is found by a bounded run of its harness at step 36, which the
  four-step induction does not reach. Under the quota rule the smallest ring
  that holds a capture in the small build has 32 samples, so the proofs do
  not use 16-sample rings.
- `cyc_unknown_rate` fails and is listed. At the default rate threshold (11
  dB) one roll-off 0.05 capture in 300 is reported with a wrong rate. On
  held-out captures no threshold gives both no wrong rate and 95% within
  2.5e-4 at 6 dB (a threshold of 248 gives 1 wrong in 1,800 and 95.1%, 252
  gives none and 94.3%).
- The tkd_llr monitor threshold has a floor of 2^-9 (about 27 dB), taken from
  the prototype's implementation loss, not from hardware. With TE set below
  about 0.55 the floor no longer covers that loss.
- The reject distance and record timestamp at dcode 6 have no unit test.
  The end of an overflow burst is formed from the tkd_cap word layout,
  checked only by the unit stand-in. The RING bound (1,024 refusals, about
  36,000 cycles) can expire during a long analysis job and then costs a
  failed attempt, now shown as EVENT.EXPIRED and CNT_EXPIRE. The cyclic wait
  bound assumes that SCH_ANCHOR.SPACING covers the gaps between jobs, which
  were not measured.
- The block models and the RTL of each unit were written apart from the same
  pages, so a misreading they share would not show.
  Most top-level tests ran at seed 1
  only.
- The proofs leave out the sample order through replay (`tkd_cap_order`
  reaches no read of its tracked sample within depth 20) and the calendar
  slots through a repack (the slot allocator is proved to depth 10, and with
  two lanes no repack can happen). The pages give no bound for slot
  admission across lanes, so none is proved. The DRR start bound assumes the
  base quantum is constant after reset, and the DMA proofs run at four lanes
  with fixed weights.
- The floating-point prototype misses two figures. The MER loss at 2.4
  samples per symbol is 0.35 dB for 32APSK against 0.25 dB, measured against
  the ideal demodulator, because of the cubic Farrow's own error
  (`make -C dv/model/py mer`). The APSK offset estimate needs blocks of at
  least 4,096 symbols and 32APSK at 16 dB or more
  (`make -C dv/model/py apsk`).
- The built tkd_cap differs from the Murphi models in two places. A lane
  reset is closed by a token from tkd_sch straight to tkd_llr, and the
  analysis port reads the capture twice. The two-lane Murphi runs took 110 to
  270 s against their 300 s limit on a loaded machine, and the cuts leave out
  two lanes with the demod reader, boundaries and resets together, and ring
  changes in the pipeline model.
- Constant tables (NCO sine, FFT twiddles, window, LLR tables) synthesize as
  logic, so the flow's memory limit is raised to 65,536 bits in
  `syn/config.mk`. `tkd_ram_1r1w` arrays deeper than 128 words tile many
  regfile macros (tkd_psd uses 95, all 128 x 64 regfiles with words of 34 to
  42 bits).
- Paths still wider than the per-stage rule, read from the RTL: the tkd_car
  slicer selects one of 17 products before a 33-bit add and compares 35-bit
  distances in each of the five levels of its minimum tree; the tap update
  rounds with a 34-bit add and a shift of up to 32 places in one stage; the
  noise gain engine selects one of 12 taps into a 16 x 16 product in one
  stage and adds 35 to 36 bits; the APSK lag chain has two variable shifts
  of w with their add, a 16 x 17 product with its rounding constant, and a
  16-level priority encode and shift ahead of the CORDIC in single stages;
  the inner-ring sums of the APSK start phase read, select and add 27 bits in
  one stage. Another slicer stage would move the symbol token and fits the
  31-cycle correction budget only once. The tkd_cum block shift adds an 8:1
  mux of 30 bits, a 15-bit priority encoder and a 10-bit add in its token
  path. tkd_tim's correction queue became a flat vector after its last
  synthesis and has not been synthesized since.
- Below 20% slack before placement: tkd_car +152 ps into the phase mean,
  tkd_tim +394 ps from the Farrow mu product, tkd_dma +263 ps from the lane reset
  through the write grant into the 32-bit completion sequence count, tkd_llr
  +398 ps on the scale select and product and +438 ps on the 16 x 16
  coordinate products (`make synth TOP=tkd_dma`, `make synth TOP=tkd_llr`).
- The unit synthesis rows of tkd_car, tkd_cyc, tkd_ddc, tkd_tim and tkd_psd
  are of the tree at c08eb53, before this round's changes to tkd_car,
  tkd_cyc, tkd_cum and tkd_sch; tkd_sch and tkd_cum were not synthesized
  again, so their rows predate the changes named in them. tkd_tim's worst
  path (+394 ps) is below the 20% rule. The five largest contributors of each unit are not listed.
  tkd_cyc uses 220 regfile macros (60,500 of its 136,459 um2), by the tiling
  rule of the RAM wrapper. No unit has been placed.
- Code written twice this round and left so for lack of time to rerun its
  tests: `dv/formal/tkd_cap_order_formal.sv` repeats about 120 lines of the
  `tkd_cap_own` harness, the two tests of `top_narrow.cpp` repeat their lane
  setup, `top_shares.cpp` repeats its share table code between the busy and
  saturated tests, and the new sch lane bench repeats checks of
  `tb_sch.cpp`. The cover checkers write one property per value, because
  Verilator merges cover points that share a source line.
- The ddc and psd mutant rows run every test of their bench, because those
  benches take no `+test`.
- A planted-fault probe of the common, FFT, tkd_ddc and tkd_psd tests caught
  14 of 19 faults. Four survivors were deleted reset assignments on
  registers that are loaded before use, and one was a register with no
  effect in the tkd_psd detector (`det_after_peak`, whose value never beats
  the rising sample). No check enforces that control state is reset. The new
  tkd_psd period-end reset test also passes on the RTL without the tag reset,
  because the valid bits were already reset.
- The RAM checkers' known-address assertions can only fire in a four-state
  simulator, and the FFT checkers' unknown-output check likewise.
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
