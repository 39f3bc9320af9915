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
lane or eight. Use case 1 passes at the top level on ten seeded carriers. Use
cases 2, 3 and 4 have top-level tests, and the ones that fail are listed
under Known issues: two of eight carriers are classified wrongly in the
eight-lane auto test, three lane corner tests fail, and a narrow carrier at
D = 256 gets a wrong rate. Rising and falling modulation steps pass. The
MER of use case 4 is measured on the bit-true model, which the top level
equals on four points.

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
make synth TOP=tkd_psd   # OpenROAD synthesis and slow-corner timing of one build
```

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
| `.ci/run` on a clean clone with an empty HOME, eight cores shared with a whole-block synthesis | | 33 min 38 s: 378 tests passed, 0 failed, the ten known failures listed; 35 mutant rows in 297 s with 4 jobs; lint, elab and five proofs clean | `.ci/run` |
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
| tkd_cyc on carriers of 2 to 16 bins through the tkd_ddc model at unity GAIN, D = 128 and 256, C = 8,192 | unknown, never a wrong rate; 95% within 2.5e-4 at 6 dB | 6 dB: 17 wrong, none within of 46; 15 dB: 10 wrong, 69.2% within of 52 (missed) | `make test` (`cyc_narrow_rate`, `cyc_narrow_accuracy`) |
| tkd_cyc on two merged carriers, 50 captures | unknown | 50 unknown | `make test` (`cyc_merged_carriers`) |
| tkd_cyc cycles per analysis | at most 13,000 | 12,474 | `make test` (`cyc_cycles_per_analysis`) |
| tkd_cyc offset error of the hint line, interpolated x^n peaks, 60 captures per row, C = 8,192, 95th percentile in units of Rs | within twice the prototype figure: BPSK 15 dB 4.4e-6, QPSK 15 dB 8.8e-6, 8PSK 15 dB 1.6e-5, QPSK 10 dB 1.46e-5 | 2.6e-6, 4.8e-6, 5.7e-6, 6.7e-6 | `make test` (`cyc_offset_interp`) |
| tkd_cyc offset error, floating-point prototype, 95th percentile in units of Rs at 6, 10 and 15 dB | below 1e-5 (x^4) and 5e-6 (x^8), the limit for a harmless turn over a block | BPSK x^2 8.1e-6, 3.4e-6, 2.2e-6; QPSK x^4 1.3e-5, 7.3e-6, 4.4e-6; 16QAM x^4 2.2e-5, 1.5e-5, 1.0e-5; 8PSK x^8 8.0e-6 at 15 dB | `make -C dv/model/py hint` |
| tkd_cum correct class, 100 bursts of 4,096 symbols per class at Es/N0 15 dB | at least 95% per class | 100% for all seven classes | `make test` (`cum_classify`) |
| tkd_cum at 11 dB and 8 dB (confusion matrices printed) | printed | 11 dB: 64QAM 98%, others 100%; 8 dB: 16QAM 94%, 64QAM 96%, others 100% | `make test` (`cum_classify`) |
| tkd_cum pure noise, 100 bursts | rejected | 100 rejected | `make test` (`cum_classify`) |
| tkd_cum after an SNR step, QPSK at 6 dB then 32APSK at 16 dB | right class | 20 of 20 and 20 of 20 | `make test` (`cum_noise_step_reclass`) |
| tkd_tim Farrow instant against the exact instant (1/W rule) | within 6 LSBs of mu | 3.1 LSBs | `make test` (`tim_farrow_instant`) |
| tkd_car MER at Es/N0 20 dB from 2,500 symbols after the decision, every class | test threshold 19 dB | 19.13 dB or more on seeds 1 to 5 (64QAM 19.44 dB), lock within 500 symbols | `make test` (`car_lock_*`) |
| tkd_car frequency of the block, 1,024-symbol blocks, residual within the tkd_cyc line error, BPSK to 64QAM | omega error below 6e-5 at 10 dB and 4e-5 at 20 dB cycles per symbol | at most 2.6e-5 at 10 dB and 1.4e-5 at 20 dB, seeds 1 to 5 | `make test` (`car_frequency_10db`, `car_frequency_20db`) |
| tkd_sch rate confirmation on the RTL, held-out pairs, confirm level 288 | no wrong rate at roll-off 0.05, 95% within 2.5e-4 at 6 dB | 0 wrong of 300 at roll-off 0.05 and 15 dB, 97.0% of 300 at 6 dB (35 confirming captures) | `make test` (`sch_rate_confirm`) |
| tkd_sch confirm level on bit-true tkd_cyc model pairs | as above | selection (seeds 101, 102): 0 wrong of 3,000, 96.2% of 1,000 at 6 dB; held out (seeds 201 to 203): 0 wrong of 3,000, 95.7% of 1,000 at 6 dB, 100% of 300 at 15 dB with no confirming capture | `make -C dv/unit/sch level` |
| tkd_sch jobs over 64, weights 3 and 1, unknown rates only | within 3% of weight | 48 and 16 | `make test` (`sch_retry_weight_share`) |
| tkd_sch wait of a requesting lane for its job | within seven job budgets (8,024 cycles here) | 6,719 cycles | `make test` (`sch_drr_wait`) |
| tkd_sch DRAIN and paused lane whose record token never comes | restart at 2^22 cycles | failed attempt, new epoch and RESTART 4,194,304 cycles after DRAIN | `make test` (`sch_drain_expire`, `sch_halt_expire`) |
| tkd_sch refused RING | restart after 1,024 refusals | failed attempt 35,807 cycles after the first RING | `make test` (`sch_ring_expire`) |
| tkd_llr queues at the worst specified rate | no overflow of the 8-entry input queue or the 48-item beat queue | peaks of 8 entries and 28 items | `make test` (`llr_queue_worst`) |
| tkd_dma join FIFOs, three records of every lane back to back, every record merging | no overflow | none with four entries (the two-entry FIFOs overrun) | `make test` (`dma_join_crowd`) |
| One lane in auto mode on a QPSK carrier through `tkd_top`, default tree | RUN with QPSK | QPSK in RUN with LOCK, RATE off by 2.2e-6 relative, two demodulated records | `make test` (`top_one_lane_smoke`) |
| Use case 1 through `tkd_top`: one lane in auto mode per scenario, one seeded carrier per class and two low-rate carriers (3.3 to 31 Msym/s, D = 4 to 32, about 39 to 49 dB), three data bursts of 1,024 lane samples each | records and LLRs equal to the block model, the scenario's class committed | records and LLRs equal in all ten, class right in all ten (seed 1), and in the four that failed at SCH_SETTLE 256 also at SEED=3 | `make test` (`top_blind_lock_*`) |
| Use case 2 through `tkd_top`: eight lanes in auto mode, one carrier each at 0.62 to 31 Msym/s (D = 4 to 256, all seven decimations), roll-off 0.1 to 0.29, unequal weights, 4K quotas filling the 32K pool | every lane in RUN with data, records and LLRs equal to the block model, no overflow, the carrier's class | all eight lanes (D = 4 to 256) stream by beat 4,036,036 of a 4.4 million-sample scenario with every record, LLR and SAMPLE_COUNT total equal to the block model, RATE within 4.9e-4 at C = 2,048; class right in six and wrong in two (seed 1, missed) | `make test` (`top_eight_auto`) |
| Commit with QUOTA one unit below the quota rule, CLEN 0, 1 and 2 | refused with code QUOTA | refused, lane stays OFF, for all three | `make test` (`top_eight_auto`) |
| Use case 2 isolation: six carriers (D = 4 to 32) alone and beside a pure-noise lane and a lane whose ring stalls for 14 bursts | the six rings bit-identical to the run without the two lanes | 370 completions and 137,808 buffer bytes identical, every lane of both runs equal to the block model; noise lane 4 failed attempts and no data; 14 stalled bursts in 4 records (the last merging 11), CNT_DROP 301 equal to the DROP_COUNT sum, RUN with LOCK throughout | `make test` (`top_eight_isolation`) |
| Analysis shares through `tkd_top`, weights 3, 1, 2, 2, 1, 1, 4, 2, D = 4 to 16, five lanes on noise, the first 64 cyclic jobs of all lanes | within 3% of weight | 0.00% for every lane (the retry spacing is exactly periodic, so the engine is not saturated) | `make test` (`top_share_weights`) |
| Wait of a requesting lane for its cyclic job through `tkd_top` | within seven job budgets (91,000 cycles here) | 66,235 cycles | `make test` (`top_share_weights`) |
| Analysis shares through `tkd_top` with requests queued: weights 3, 1, 2, 2, 1, 1, 4, 2, D = 4 to 16, five lanes on noise, SCH_RETRY.PERIOD 453,632 cycles, all lanes starting together | within 3% of weight over 64 jobs per lane | 10 jobs per lane in 4 million cycles (64 need about 29 million, not run), worst error 2.57%, up to 6 lanes waiting; captures of weight 1 to 3 early before the retry-spacing fix, not rerun since (missed) | `make test` (`top_share_busy`) |
| Wait of a requesting lane for its cyclic job with up to six lanes queued | within seven job budgets (91,000 cycles here) | 66,715 cycles | `make test` (`top_share_busy`) |
| tkd_sch retry spacing with the low 16 bits of SCH_RETRY.PERIOD set | R = (PERIOD x RW) >> (18 + dcode) | every retry at c' (the RTL before the fix came 4,096 samples early) | `make test` (`sch_retry_period_bits`) |
| Retry captures of six lanes with a neighbour's weight changed and another lane off | unchanged | unchanged, every capture at c' = max(c + R, x) | `make test` (`top_share_weights`) |
| A fifth lane at 56 of 64 reserved slots | refused and reported | waits in ADMIT with CNT_REFUSE 1, its overflow ends the attempt, admitted after a lane leaves | `make test` (`top_admission`) |
| Replay handover from peak backlog B with k lanes in replay | within 64 ceil(k (B - 32) / 8) + 128 cycles (Microarchitecture, Replay and handover), also asserted every cycle in every top-level test | longest 2,510 cycles against 2,752, least margin 187 cycles, 80,131 episodes | `make test` (`top_admission`) |
| Repack for a D = 4 lane on a fragmented calendar | admitted, moved lanes' LLRs unchanged | admitted, three lanes moved, records and LLRs bit-identical to a run without the move | `make test` (`top_admission_repack`) |
| AXI errors, a stalled ring and a lane reset under random AXI timing | other lanes bit-identical | lanes 0 and 4 identical (56 and 26 records), 174 groups dropped equal to the sum of DROP_COUNT, reset left with nothing outstanding after 829 cycles | `make test` (`top_axi_stress`) |
| Use case 3 through `tkd_top`: one carrier at 31.25 Msym/s (D = 4, about 28 dB), QPSK to 8PSK to 32APSK, no maximum burst length | request within 512 symbols of each step, new class committed, records and LLRs equal to the block model | requests 214 and 248 symbols after the steps (68 and 102 at seed 2), 8PSK and 32APSK committed, records and LLRs equal, one epoch | `make test` (`top_mod_steps_up`) |
| As above, 32APSK to 8PSK to QPSK to BPSK | as above | requests 106.5, 372.5 and 126.4 symbols after the steps (ERROR, POINTS, ERROR), 8PSK, QPSK and BPSK committed, records and LLRs equal, one epoch (seed 1) | `make test` (`top_mod_steps_down`) |
| Shadow bank rewrite of one of three streaming lanes | other lanes equal to the model, the lane switching at its next boundary | all records and LLRs equal to the block model, the lane unchanged in 9 bursts before its next boundary and changed in 3 after | `make test` (`top_reprogram_traffic`) |
| Retune, lane reset, ring overflow and a carrier appearing at a retune, under traffic | closing record of the open burst, other lanes equal to the model, re-acquisition | reset closes the open buffer with ERROR; overflow cuts at the block end and later acquisition records carry no class, but the cumulant wait assertion fires after the overflow (missed, not analysed); a retune closes the open burst inside the commit window (SAMPLE_COUNT 8), but one LLR of that 8-sample burst differs from the model since the tkd_car held-loop change (missed); a retune written in RECLASS ends the old stream 3,876 lane samples after the window (missed) | `make test` (`top_corner_*`) |
| Global reset and a soft reset of every lane, eight lanes streaming | accesses in the first cycle after reset taken as specified | read and write in cycle 0 taken in cycle 1, each lane's first commit accepted 0 to 2 cycles after CTRL.RESET read 0, all lanes back in RUN | `make test` (`top_corner_reset_every_lane`) |
| Use case 4: fixed-point MER against the floating-point chain at Es/N0 20 dB, 32APSK and 64QAM, timing phase, drift (up to 2e-4) and residual offset sweeps, 2.25 to 5.3 samples per symbol, 30 points | within 0.25 dB on every point | largest difference 0.01 dB (0.06 dB over seeds 1 to 3), fixed MER 19.2 to 20.2 dB | `make test` (`mer_32apsk_*`, `mer_64qam_*`) |
| 32APSK and 64QAM at Es/N0 20 dB through `tkd_top`, 2.7 to 5.0 samples per symbol, class forced by the tree | records and LLRs equal to the block model | equal in all four, 12,352 to 27,648 LLRs each | `make test` (`top_mer_*`) |
| Two overlapping carriers reported as one band | unknown rate, BACKOFF, a record per attempt | BACKOFF twice, CNT_RETRY 2, EVENT.RESTART, two records of zero symbols | `make test` (`top_detect_merged`) |
| tkd_psd from its reset values, two carriers of 180 and 260 bins, through `tkd_top` | one entry per carrier | 2 entries | `make test` (`top_detect_reset_values`, `psd_reset_values`) |
| One 874-bin carrier at 37 dB, dip 8 dB, 4 and 16 frames per period | one entry in every table | one at 4 frames and one at 16 | `make test` (`top_detect_wide_4`, `top_detect_wide_16`, `psd_wide_4`, `psd_wide_16`) |
| Roll-off 0.05, three carriers at 15, 20 and 25 dB, 9 captures through `tkd_top` | no wrong rate in RATE or a record | all 9 unknown, RATE 0 in the register and every record | `make test` (`top_detect_rolloff005`) |
| Narrow carriers through `tkd_top`: 0.7 Msym/s at D = 128 and 0.38 Msym/s at D = 256, C = 8,192, SCH_SETTLE 512 | RATE within 2.5e-4 or unknown, never wrong | 0.7 Msym/s within 3.3e-5; 0.38 Msym/s reported OK 60% high in RATE and its records, equal to the block model (missed, design review finding 26) | `make test` (`top_narrow_rates`) |
| 50 Msym/s QPSK, roll-off 0.35, Es/N0 28 dB, auto mode | DCODE by the dcode rule, RATE within 2.5e-4, QPSK in RUN | width 602 bins, DCODE 0, RATE off by 5.0e-7, QPSK in RUN, the first data burst carries RECLASS | `make test` (`top_acq_50msym`) |
| QPSK whose occupied bandwidth lies on the dcode 0 to 1 boundary (256 bins), Es/N0 28 dB | as above | width 248, DCODE 1, RATE off by 1.5e-7, QPSK in RUN | `make test` (`top_acq_decimation_boundary`) |
| Clean QPSK at 41.5 dB and 30 dB, 20,000 symbols after the decision | RUN without RECLASS | 20,390 and 20,389 symbols in RUN, no RECLASS (seed 1) | `make test` (`top_steady_41db`, `top_steady_30db`) |
| Global reset and lane reset in mid-traffic | accesses in the first cycle after reset taken as specified, no hang | read, write and ADC beat in cycle 0 taken in cycle 1, open buffer closed with ERROR, the other lane untouched | `make test` (`top_reset_first_access`, `top_lane_reset_in_flight`) |
| `tkd_top` simulation speed in Verilator, one lane streaming | | 9,800 to 12,200 cycles per second per test, five tests at once on eight cores | `make test` (each top test prints it) |
| Block model back end, class of the first acquisition block, 4,096 symbols at 15 dB, seven classes, no residual offset | class sent | 7 of 7 | `make test` (`demod_classify_15db`) |
| Block model back end, bit errors of the LLR signs at 20 dB from 3,000 symbols after the commit | ideal slicer at 19 dB plus 3 errors | none for BPSK, QPSK, 8PSK and 16APSK, 16QAM 9.7e-6, 32APSK 1.6e-3, 64QAM 8.8e-3 (seed 1) | `make test` (`demod_ber_20db`) |
| Block model back end, steps from 32APSK to 8PSK, QPSK to BPSK and 8PSK to QPSK at 20 dB | request within 512 symbols, new class decided, no further request | met at seeds 1, 2, 3 and 7 | `make test` (`demod_reclass_down`) |
| Block model back end, 8PSK to QPSK step at 20 dB | request within 512 symbols, QPSK decided | requests after 175 and 216 symbols, QPSK | `make test` (`demod_reclass_step`) |
| Planted faults in CI, 35 rows of every unit (m017 left the table when its line was removed) | every row killed, proved or waived (at most two) | 31 killed, 2 proved equivalent by eqy (m023, m032), 2 waived (m025, m027), in 297 s with 4 jobs | `make ci` (`mutants-ci`) |
| SymbiYosys proofs at small sizes | proved | FIFO order, DRR start bound and capture ring table (two lanes, 32 units) proved unbounded, slot allocator to depth 10, tkd_cap lane writes, demod reads and analysis reads inside their rings at two lanes and 8-sample units to depth 30 | `make formal` |
| `tkd_top` at two lanes and a 256-sample pool (TKD_BUILD_LANES, TKD_BUILD_POOL) | lint and elaboration clean | 0 failures in Verilator, slang and Yosys | `make lint`, `make elab` (item `build rtl/tkd_top.f small`) |
| tkd_psd synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 138,390 cells (95 regfile macros), worst slack +425 ps (before the 16-bin moving average of the dip decisions) | `make synth TOP=tkd_psd` |
| tkd_ddc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 446,952 cells, 60,912 um2, worst slack +512 ps (one folded quarter-wave table per lane) | `make synth TOP=tkd_ddc` |
| tkd_llr synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 260,493 cells (27 regfile macros), 39,291 um2, worst slack +398 ps on the lane scale select and its 16 x 17 product | `make synth TOP=tkd_llr` |
| tkd_dma synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 143,832 cells (17 regfile macros), 23,298 um2, worst slack +263 ps from the lane reset through the write grant into the completion sequence count | `make synth TOP=tkd_dma` |
| tkd_reg synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 64,201 cells, worst slack +943 ps | `make synth TOP=tkd_reg` |
| tkd_cum synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 108,999 cells, worst slack +369 ps | `make synth TOP=tkd_cum` |
| tkd_tim synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 331,356 cells, 44,415 um2, worst slack +472 ps on the mu product (run before the correction queue became a flat vector) | `make synth TOP=tkd_tim` |
| tkd_car synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 657,791 cells, worst slack +172 ps (before the tkd_car split, the rotator table halves and the pipelining of the phase step, noise gain and APSK chain, and before the block frequency for every class) | `make synth TOP=tkd_car` |
| tkd_cap synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 93,046 cells (16 SRAM macros), worst slack +493 ps | `make synth TOP=tkd_cap` |
| tkd_sch synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 16,069 um2, worst slack +145 ps (before the bounded waits, the block margin, the overflow end, the lane split and the single retune stop) | `make synth TOP=tkd_sch` |
| tkd_cyc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 546,141 cells (156 regfile macros), 116,225 um2, worst slack +264 ps on a 24 x 16 FFT product, run before the multiplier split, the search and count pipelining and the interpolated x^n peaks (57 minutes) | `make synth TOP=tkd_cyc` |
| Whole-block synthesis of `tkd_top` | no negative slack at 2.222 ns | not finished in two attempts. Flat: stopped after 3 h 17 min in the generic optimization after technology mapping, before ABC, at about 12 GB. Hierarchical (`SYNTH_HIERARCHICAL=1`): reached ABC mapping of the kept modules after about 3 h 20 min at 10.6 GB, still running when this was written, on a machine shared with other builds | `make synth TOP=tkd_top` (`SYNTH_HIERARCHICAL=1` for the second) |

No layout has been run. The synthesis figures time data pins only, with ideal
clocks and no wire load, so they say little about the routed design.

## Known issues

- Use case 2 is not met for classification. In `top_eight_auto` the seven
  lanes that stream equal the block model, but two carriers commit the wrong
  class at seed 1 (see `dv/known_issues.list` for the classes), and in the
  block model the class of a lane changed with T0 moved by a few beats. In
  the block model the BPSK lane at 25.4 Msym/s gets a tkd_cyc offset of
  about 6.2 MHz with a QPSK hint, so its block features are smeared before
  tkd_car, and the C42 of the 16APSK lane drifts around the -0.675
  threshold.
- Use case 3 is met for rising and falling steps at seed 1
  (`top_mod_steps_up`, `top_mod_steps_down`). A block held from RUN is now
  measured on the derotated symbols and its phase and frequency are added
  to the held loop. Two of the three falling steps are requested for reason
  ERROR, not POINTS. The tkd_car synthesis was not rerun after this change
  (one more phase state per lane and three early sums).
- 16APSK at 20 dB and 3.1 samples per symbol raises ERROR reclassification
  requests in the model (`demod_steady_no_reclass`). The lanes lock with the
  12-point ring 30 degrees off, because an APSK decision clears phi and the
  inner ring cannot pull it out. A start phase from the fourth power of the
  inner ring removed most of them in a floating-point trial and is not
  specified yet.
- A retune written while a lane is in RECLASS with a maximum-burst boundary
  pending is taken at that boundary's lock (CTRL.COMMIT reads 0), but the old
  epoch streams on to the block end, 3,876 lane samples past the commit
  window (`top_corner_carrier_during_retune`). The tkd_sch page takes such a
  commit at the lock of the block end, while the interface (Commits) ends
  the stream at the next sample to be written and says a retune does not
  wait for the maximum burst length. The lane does end locked on the new
  carrier. With SCH_MAX_BURST.LENGTH 2 a retune in RUN waits about 2,000
  lane samples for the pending boundary, which the tkd_sch page allows and
  the interface does not.
- Since the held-loop change of tkd_car, one LLR of the 8-sample burst that
  a retune closes in `top_corner_retune_record` differs from the block model
  (11 against 12). The cause is not analysed, and no other top-level test
  shows a difference.
- In `top_corner_overflow_record` the lane wait assertion `a_cum_wait` fires
  after the overflow: lane 0's cumulant item waits longer than seven job
  budgets plus 512 cycles. Whether the bound or tkd_sch is at fault is not
  analysed.
- The block model keeps detection claims by entry number across tables, so
  it would go wrong if a later table changed the order of entries. The
  tables of the scenarios keep their order.
- The lane invariant assertions (`dv/checkers/tkd_lane_flow_chk.sv`: sample
  tags from tkd_ddc to tkd_tim, ring and slot ownership, analysis waits,
  replay handover) were each shown to fire on a fault planted in a copy of
  the RTL, but those faults are not rows of the mutant table, so CI does
  not re-check them. The sample tags are checked up to tkd_tim, and reads
  of the analysis stream are outside the ring assertion. The cyclic and
  cumulant wait bounds add SCH_ANCHOR.SPACING and 512 cycles to seven job
  budgets, a reading of the pages.
- tkd_cyc alone gives 1 wrong rate in 300 roll-off 0.05 captures
  (`cyc_unknown_rate`, kept as the measure of the cyclic unit). tkd_sch
  takes a first rate whose line quality is 288 or more at once and confirms
  a weaker one with a second capture, which adds about R lane samples
  (about 2.3 ms at the reset PERIOD). The confirm level is a constant, not a
  register, and does not follow a changed CYC_THRESHOLD.RATE. The worst
  wrong line seen (quality 257) lies only 1.5 dB below it, spurious lines
  were tested only at roll-off 0.05 and 15 dB, and the 6 dB held-out model
  set reaches 95.7% against 95%. Through `tkd_top` all 9 roll-off 0.05
  captures came back unknown, so the known-rate path at roll-off 0.05 is
  not exercised there.
- tkd_psd takes the window spreading out of its widths and tkd_cyc widens
  its rate window by 4 bins, so a narrow carrier's rate now lies inside the
  window (`cyc_narrow_rate`). Through the tkd_ddc model at unity GAIN,
  narrow carriers at D = 128 and 256 are still reported with wrong rates
  (17 of 46 at 6 dB, 10 of 52 at 15 dB), because pass 1 of tkd_cyc rounds
  |x|^2 of the low lane level away without a block exponent; the model with
  GAIN 0x1000 gave none. 95% within 2.5e-4 at 6 dB is missed for these
  carriers (`cyc_narrow_accuracy`), and at 4 frames per period the remaining
  width error (up to +6 bins) exceeds the margin. Wide carriers at low SNR
  are reported 2 to 8 bins narrower than their occupied bandwidth. The
  floating-point prototype of tkd_cyc still uses the window without the
  margin. The new tkd_psd and tkd_cyc paths have not been synthesized.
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
- At D = 128 and 256 with unity GAIN, C42 of the acquisition block reads
  about -2.0 for 8PSK carriers at 26 dB in the block model, so the 8PSK
  decisions of those lanes in `top_eight_auto` rest on a degenerate feature.
  The equalizer output is about 0.024 rms there, so p4 underflows its Q5.11
  format and the tap gain saturates.
- The MER of use case 4 is measured on the bit-true model (`mer_*`). The
  top level is shown equal to the model on four points (`top_mer_*`) and
  does not measure MER itself. The floating-point chain loads omega from the
  block estimate for the APSK classes only, while tkd_car now loads it for
  every class, so the two chains differ on the 64QAM offset points. The
  sweep uses the ideal roll-off bank.
- Shares over 64 jobs per lane are not measured. `top_share_weights` covers
  the first 64 jobs of all lanes with the engine never saturated, and
  `top_share_busy`, with requests queued, reaches about 10 jobs per lane in
  its run, because R >= A for the weight-4 lane at D = 4 keeps the engine
  below about 45% load and 64 jobs of a weight-1 lane take about 29 million
  cycles. It found tkd_sch dropping bits 30 and up of PERIOD[15:0] x RW in
  the retry spacing, now fixed (`sch_retry_period_bits`); the top test was
  not rerun after the fix. The rule that shares follow the weights when
  R >= A ignores the reject distance x, so a rejected carrier at D = 8
  retries after x, not R (lane 7 of `top_share_busy`, -2.57%). AXI
  errors are injected only on a buffer write and a descriptor fetch. EVENT
  has no bit for an admission refusal.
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
- Not built: coverage and `make pnr`. The whole-block synthesis of `tkd_top`
  did not finish (see the synthesis rows).
- The lane count and the capture pool are build parameters
  (`TKD_BUILD_LANES`, `TKD_BUILD_POOL`), but the two-lane build is only
  linted, elaborated and proved, because the analysis units keep their
  transform sizes. The lane count must be a power of two, and nothing
  checks it.
- The capture ownership proof `tkd_cap_own` is bounded to depth 30, which
  does not reach the first wrap of a lane's write pointer. A planted fault
  that drops the wrap is found at step 43, and one run of the design passed
  steps 0 to 43 in about 27 minutes, too long for `make formal`. The proof
  relies on the quota rule of tkd_reg: with a ring only as long as the
  capture, the demod reader starts outside the ring. An analysis start in
  the same cycle as a RESTART of the same lane is not cancelled, so the
  analysis port reads the replaced ring, which stays reserved until the
  analysis ends. Whether tkd_sch can issue both in one cycle is not checked.
- `cyc_unknown_rate` fails and is listed. At the default rate threshold (11
  dB) one roll-off 0.05 capture in 300 is reported with a wrong rate. On
  held-out captures no threshold gives both no wrong rate and 95% within
  2.5e-4 at 6 dB (a threshold of 248 gives 1 wrong in 1,800 and 95.1%, 252
  gives none and 94.3%).
- A fixed-mode lane committed before PSD_FLOOR.VALID latches a floor of zero
  and reports an SNR of 96.38 dB. The interface page does not tell software
  to wait for the floor.
- The tkd_llr monitor threshold has a floor of 2^-9 (about 27 dB), taken from
  the prototype's implementation loss, not from hardware. With TE set below
  about 0.55 the floor no longer covers that loss.
- tkd_sch does not latch the claimed entry's band power, because no unit
  reads it. The reject distance and record timestamp at dcode 6 have no unit
  test. An expired DRAIN or RING wait shows only as a failed attempt
  (CNT_RETRY), not as an event of its own, and after a DRAIN expiry tkd_dma
  still holds the record fields of the burst whose token was lost. An
  overflow that meets a commit boundary that tkd_cap has read but not popped
  gives two records with ERROR set, which the unit bench cannot produce. The
  end of an overflow burst is formed from the tkd_cap word layout, checked
  only by the unit stand-in. The RING bound (1,024 refusals, about 36,000
  cycles) can expire during a long analysis job and then costs a failed
  attempt.
- The record rate rule of tkd_dma (three records of a lane back to back, then
  one per 33 cycles) is asserted at its inputs but not checked against
  tkd_sch and tkd_llr at the top level, and the delay from record fields to
  token is not checked.
- The block models and the RTL of each unit were written from the same pages
  by different engineers, so a misreading they share would not show.
  Functional coverage is not measured. Most top-level tests ran at seed 1
  only.
- The proofs leave out the sample order of tkd_cap's readers and writers.
  The slot allocator is proved to depth 10 only, which reaches no repack. The
  DRR start bound assumes the base quantum is constant after reset.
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
- Paths still wider than the per-stage rule: tkd_car compares 35-bit slicer
  distances and selects one of 17 products before an add in single stages,
  rounds the tap update in one stage, has single adds of 35 to 40 bits in the
  noise gain engine and the APSK lag chain, and multiplies and rounds
  d x 87381 in one stage. Another slicer stage would move the symbol token
  and fits the 31-cycle correction budget only once. tkd_cyc still counts
  leading signs of its 64-bit interpolation sums per 16-bit part. tkd_tim's
  correction queue became a flat vector after its last synthesis, because as
  an array synthesis put the 256-to-1 read back in front of the 34-bit add,
  and it has not been synthesized since.
- Below 20% slack before placement: tkd_dma +263 ps from the lane reset
  through the write grant into the 32-bit completion sequence count, tkd_llr
  +398 ps on the scale select and product and +438 ps on the 16 x 16
  coordinate products (`make synth TOP=tkd_dma`, `make synth TOP=tkd_llr`).
- Synthesis of tkd_car, tkd_cyc, tkd_psd and tkd_sch was not rerun after
  this round's changes (each waited behind the others on this machine), so
  their rows predate the changes named in them. The two x^n line stores of
  tkd_cyc add 64 regfile macros by the tiling rule of the RAM wrapper, not
  by the flow. No unit has been placed.
- In tkd_llr a record token now reaches tkd_dma two cycles later relative to
  its record fields. The block models are transaction-level and do not see
  this, and the delay from fields to token is not checked.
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
