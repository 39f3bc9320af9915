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

The block is not complete. There is no `tkd_top` yet, so nothing runs end to
end and none of the use cases is demonstrated. The specification in `doc/`
covers every unit. The units below have RTL and unit tests on main.

| Unit | RTL | Unit tests (`make test`) |
|---|---|---|
| common modules (RAM wrappers, FIFO, reset synchronizer, reciprocal, DRR arbiter) | yes | `dv/unit/common` |
| FFT core, one and two samples a cycle | yes | `dv/unit/fft` |
| tkd_ddc | yes | `dv/unit/ddc` |
| tkd_psd | yes | `dv/unit/psd` |
| tkd_reg | yes | `dv/unit/reg`, register header check in `dv/unit/regmap` |
| tkd_dma | yes | `dv/unit/dma` |
| tkd_llr | yes | `dv/unit/llr` |
| tkd_cap | specified, ring protocol model-checked (`make model`) | none |
| tkd_cyc, tkd_sch, tkd_tim, tkd_car, tkd_cum, tkd_top | specified only | none |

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
make ci      # lint, elab and test, as run by .ci/run
make lint    # Verilator -Wall and slang on every build list and common module
make elab    # Yosys: no latch, combinational loop, undriven or multiply driven net
make test    # every dv/unit/*/Makefile, summary as "N passed, M failed"
make model   # Murphi models of the capture ring, outside CI
make synth TOP=tkd_psd   # OpenROAD synthesis and slow-corner timing of one build
```

Unit logs are in `build/unit/<area>.log`. Expected failures are listed with a
reason in `dv/known_issues.list` (empty at present).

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
| tkd_psd synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 138,390 cells (95 regfile macros), worst slack +425 ps | `make synth TOP=tkd_psd` |
| tkd_ddc synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 454,094 cells, worst slack +572 ps | `make synth TOP=tkd_ddc` |
| tkd_llr synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 250,123 cells, worst slack +289 ps (run before its log2 table moved to `rtl/common`, table unchanged) | `make synth TOP=tkd_llr` |
| tkd_dma synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 109,088 cells (17 regfile macros), worst slack +382 ps | `make synth TOP=tkd_dma` |
| tkd_reg synthesis, slow corner, before placement, ideal clock | no negative slack at 2.222 ns | 64,201 cells, worst slack +943 ps | `make synth TOP=tkd_reg` |

No layout has been run. The synthesis figures time data pins only, with ideal
clocks and no wire load, so they say little about the routed design.

## Known issues

- Not built: tkd_cap, tkd_cyc, tkd_sch, tkd_tim, tkd_car, tkd_cum and
  tkd_top, the bit-true model of the whole block, the top-level harness and
  tests, coverage, formal proofs, mutants and `make pnr`.
- The floating-point prototypes behind the demodulator pages miss three
  figures. The cyclic rate estimate reaches 94.0% within 2.5e-4 at Es/N0 6 dB
  and C = 8,192 against 95% (`make -C dv/model/py cyc`). The MER loss at 2.4
  samples per symbol is 0.35 dB for 32APSK against 0.25 dB, because of the
  cubic Farrow's own error (`make -C dv/model/py mer`). The APSK offset
  estimate needs blocks of at least 4,096 symbols and 32APSK at 16 dB or more
  (`make -C dv/model/py apsk`). 8PSK below about 13 dB and 16QAM at 6 dB give
  the cyclic unit no offset line.
- The tkd_cap page disagrees with other pages on points that must be settled
  before tkd_cap and tkd_sch are written: whether a lane reset closes its burst
  by a token through tkd_cap (model-checked) or straight from tkd_sch to
  tkd_llr (built in tkd_llr), the command set and epoch handling between
  tkd_sch and tkd_cap, whether tkd_cyc reads a capture once or twice, the
  ports `cap_reg_overflow` and `cap_reg_release` that tkd_reg uses, and
  whether a retry without a retune may keep the tuning epoch.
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
  minimum chain and compare in one stage. tkd_psd, tkd_ddc and tkd_llr have
  been timed before placement, tkd_reg and tkd_dma not at all.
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
- Reset values of CYC_THRESHOLD.HINT and of the CMA and LMS step shifts are
  placeholders until tkd_cyc and tkd_car are designed.
- The Verilator waiver for unused parameters applies to the whole design,
  because Verilator reports an include file's localparams against the
  module that includes it.
