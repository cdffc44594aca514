# Jinhua-MCDD

Jinhua-MCDD is a 32-bin MF-TDMA burst demultiplexer-demodulator for the
return links of a regenerative satellite payload. It takes 666.67 Msps of
complex baseband (two 12-bit complex ADC samples per 333.33 MHz cycle),
splits it into 32 bins, and demodulates up to 64 scheduled bursts at a time.
Every planned burst gets a record of its arrival time, frequency error,
power and Es/N0, and every detected burst leaves as a packet of soft bits.

This repository holds the hub build, for QPSK, 8PSK and 16QAM bursts. The
terminal build (direct tuner and burst modulator) is not built yet.

## Block diagram

```
 adc_pair ──► jh_front ──► jh_chan ──► jh_tbg ──► jh_select ──┬─► jh_sob ──► jh_acq ──┐
 amp_gain ◄──┘  DC, power,   32-bin     test      bin frame    │   preamble    open-loop │
               AGC          PFB, FFT   bursts    buffer, NCO,  │   search      estimates │
                                                 half-bands,   │                         │
                                                 RRC to 2 sps  │ wideband samples        ▼
                                                               └─► hold buffer ──► jh_loops
                                                                                  matched filter at
                                                                                  the acquired carrier,
                                                                                  Gardner, Costas, gain
                                                                                        │
                                                              jh_out ◄── jh_demap ◄─────┘
                                                              paged      LLRs, Es/N0
                                                              buffer ──► m_axis_llr

 frame_strobe ──► jh_plan ──► arm / drain-time release to every unit
 s_axil ◄──► jh_host          jh_report ──► m_axis_rec
              registers, plan window, readback and refresh of the units' configuration copies
```

## Features

- Front: DC removal that never holds (a leak long against any burst),
  windowed wideband power and clip count, and gain control of the external
  amplifier with attack, decay and hold inside apertures. Every gain step is
  compensated digitally at the sample where the amplifier applies it.
- Channelizer: 32-bin, 2x-oversampled polyphase filter bank with a 512-tap
  prototype (generated table, about 94 dB designed stopband), a 32-point
  transform every 8 cycles and four bin samples per cycle.
- Select: 64 contexts on 8 pipes in a fixed 8-slot schedule, each with a
  32-bit NCO for the per-burst hop, zero to three half-band decimators and a
  64-phase interpolating root-raised-cosine filter to two samples per
  symbol for the search. A second output per pipe carries the half-band
  (wideband) samples to the hold buffer. Each rate is armed at its own
  lookahead (2,688 ticks at 2 Msym/s down to 176 at 16 Msym/s), which gives
  it its full filter history at the aperture open.
- Start-of-burst search: 64-symbol preamble correlation in eight segments,
  three frequency hypotheses, two 8-point DFTs per hypothesis (48 cells),
  and a max and double-threshold decision that only accepts arrivals within
  the guard. The acquisition sums are formed under the hypothesis nearest
  the winning cell, derotated inside each segment.
- Hold buffer: 512 wideband samples per context, enough for the longest
  legal max search with all 64 contexts detecting together.
- Acquisition: open-loop phase, frequency, fractional timing, amplitude and
  noise estimates, calibrated for the pulse of a carrier up to 10% of the
  symbol rate off its plan.
- Loops: per pipe a matched filter that derotates the wideband samples by
  the acquired frequency and phase and applies select's interpolating RRC
  design, with its own 256-phase table, at the acquired timing (one output
  per cycle at its peak), then 8
  interleaved contexts with a fine interpolator, Gardner timing, a
  decision-directed carrier loop, a quadricorrelator aid and digital gain.
  Each burst takes three gain stages that switch at fixed fractions of its
  data symbols, with stage 0 shifts from a host table by modulation and
  length class, and a slicer and detectors for QPSK, 8PSK and 16QAM.
- Demapper: exact max-log 6-bit LLRs for QPSK, 8PSK and 16QAM (two, three
  and four a symbol) scaled by the burst's noise estimate, and a
  decision-directed Es/N0 for every modulation.
- Soft-bit buffer: 65,536 words in 64-word pages, reservation at arming,
  whole drops, packets in completion order.
- Plan and report: 48-bit free timebase, double-buffered plan of 4,096
  entries per bank swapped at the frame strobe, a walk in tick order that
  feeds an arm queue per rate, contexts armed at their rate's lookahead and
  released a drain time after their aperture closes, a record store of 512
  slots, and one
  record per entry at a departure cycle that depends on the plan alone.
- Host: AXI4-Lite registers and plan window, interrupt, readback of the
  units' operational configuration copies with a periodic refresh that
  counts and corrects mismatches, and the register header `sw/jh_regs.h`
  generated from the specification.
- Test burst generator: a QPSK, 8PSK or 16QAM burst (preamble, then a PRBS or a fixed
  pattern) shaped to the bin rate and added into one bin of the bin frame at
  a host-set tick, with a bit-error checker on that burst's soft-bit signs.
  A host-set flip word inverts chosen payload bits as they are sent, so a
  burst carries a known count of bit errors, and the checker gives up with
  a status bit when no plan entry covers the burst.

The terminal build is not built.

## Building and testing

The test command is:

```
make check
```

It starts `make formal` (the SymbiYosys proofs of the control logic) first,
runs `make lint` (Verilator `-Wall` and slang on the hub build) and
`make elab` (synthesis lint of the whole design: no latch, combinational
loop, undriven or multiply driven net) beside the rest, and runs as jobs of
one make pool the coverage builds, the whole test list once on them (every
self-checking unit and top-level test on fixed seeds, with the bound
checkers, the longest first) and every row of `make mutants` (the one-line
faults of `dv/mutants/table.tsv`, each on a copy against its test). The test
results stand for `make test` and the coverage files for `make coverage`
(line and branch coverage and the test plan's cover points). A failing test
that is listed in `dv/known_issues.txt` is reported without failing the
run. Each phase prints a `PHASE` line, and the log ends with the wall and
processor times of the longest tests, builds and mutant rows, the processor
time of each kind of job and, last, that of the whole `make check`
(`mk/ci.mk`). `.ci/run` installs the compiler cache (`ccache`) and the
Python packages the model uses (`dv/requirements.txt`) and runs
`make check`, with `JOBS` from the environment as the size of the pool. The
builds share the cache in `build/ccache`, and the coverage builds leave out
the points of the files that the coverage report excludes whole. The
equivalence proofs of the mutant rows listed as equivalent run in
`make mutants-eqy`, outside CI. Each proof records the sha256 of its row's
file, and CI fails a listed row whose file has changed since. `make synth`
(the whole build), `make pnr` (layout unit by unit at both corners) and
`make gl-top` (one top-level case on the synthesized netlist of the top at
one pipe) also run outside CI.

The targets are measured for every modulation on its own. The test list
holds one throughput and one accuracy case per modulation and the QPSK
detection set. The accuracy cases at 128, 512 and 4,096 symbols, the
throughput cases of 8PSK and 16QAM at 4,096 symbols and the 8PSK and
16QAM detection sets take longer than CI can spend, so they run outside
CI, by `make test-accuracy-qpsk`, `make test-accuracy-8psk`,
`make test-accuracy-16qam`, `make test-throughput-8psk`,
`make test-throughput-16qam`, `make test-detection-8psk` and
`make test-detection-16qam`, or all together by `make test-measure`
(`doc/verification.rst`, Measurement cases by modulation). The model test
checks the model on the cases of the test list alone, and
`make test-model-measure` gives the measurement cases outside CI the same
checks.
The commands of the synthesis, layout, simulation and equivalence tools,
their versions and which step each runs are in [tools/](tools/README.rst).

## Documents

- [doc/interface.rst](doc/interface.rst): ports, timing, plan, records,
  packets and registers, complete enough to verify from.
- [doc/units.rst](doc/units.rst): the rules between units.
- [doc/verification.rst](doc/verification.rst): the test plan.
- [doc/design_review.rst](doc/design_review.rst): faults found in the plan
  and what covers them.
- [sw/jh_regs.h](sw/jh_regs.h): the register header.

## Measured results

Figures from the runs named in the last column, on this revision unless
the row says otherwise. The targets are the requirements', and they hold
for every modulation on its own. Accuracy cases run 320 bursts (128 at
4,096 symbols) at 16 Msym/s and Es/N0 10 dB with offsets over plus and
minus 10% of the symbol rate; the block is judged against the model on the
same bursts, and the model against its bound (arrival against the
preamble's, frequency against that of the actual observation: the known
preamble and equiprobable unknown data of the burst's modulation).

| Target | Measured | Make target |
| --- | --- | --- |
| Detection, QPSK: 99.5% of 4,000 bursts at Eb/N0 2 dB with offsets to 10% of the symbol rate, under 0.1% false detections | 4,000 of 4,000 detected (1,000 at each of the four rates), 0 false detections in 4,000 empty apertures | `make test-detection` |
| Detection, 8PSK and 16QAM: the same at Eb/N0 2 dB of their own modulation, at least 1,000 bursts each | 8PSK and 16QAM each 4,000 of 4,000 detected (1,000 of 1,000 at each of 2, 4, 8 and 16 Msym/s), 0 false detections in 4,000 empty apertures (0 of 1,000 at each rate) | `make test-detection-8psk`, `make test-detection-16qam` |
| Accuracy: arrival and frequency RMS at most 1.25 times the model's | QPSK: 1.082 and 0.977 at 128 symbols, 1.080 and 1.016 at 240, 1.115 and 1.061 at 512, 1.129 and 0.693 at 4,096 (run again this round on the case's present bursts; 1.133 and 26.0 on its bursts before); 8PSK: 1.054 and 1.040, 1.115 and 1.173, 1.098 and 1.188, 1.046 and 1.028; 16QAM: 1.113 and 1.065, 1.090 and 1.002, 1.072 and 1.036, missed at 4,096 (1.135 and 5.90) | `make test-accuracy-qpsk`, `make test-accuracy-8psk`, `make test-accuracy-16qam` (240 symbols: `accuracy`, `accuracy_8psk_240`, `accuracy_16qam_240` in `make test`) |
| The model within 2 times its Cramér-Rao bound at Es/N0 10 dB | arrival within 1.20 everywhere; frequency: QPSK 1.311, 1.682 and 1.575 at 128, 240 and 512 symbols, missed at 4,096 (55.9 on the present bursts, from one burst that block and model both lose, and 3.31 on the bursts before); 8PSK 1.836 at 128, missed from 240 on (3.03, 10.3, 6.33); 16QAM 1.695 at 128, missed from 240 on (2.84, 7.36, 13.4) | as above |
| Throughput: 32 bins of back-to-back 16 Msym/s bursts, no symbol lost, MER within 0.2 dB of the model at 20 dB | every packet complete in every case. QPSK: 19.719 dB against the model's 19.767 dB at 240 symbols, and 19.875 against 19.873 at 4,096 on an earlier revision of this round; 8PSK: 19.263 against 19.306 at 128 symbols, 19.895 against 19.898 at 4,096; 16QAM: 19.201 against 19.246 at 128, 19.851 against 19.867 at 4,096. At 128 symbols the next burst on a carrier can overlap a burst's last symbol, which the plan allows, so these cases hold the hard decisions to the model's on the same samples: 8PSK gets the same 10 of 36,864 wrong as the model and passes, 16QAM 31 of 49,152 against the model's 30, one of them wrong in the block alone (`throughput_16qam_128`, a known issue) | `make test-throughput`, `make test-throughput_long`, `make test-throughput-8psk`, `make test-throughput-16qam` |
| The loops' symbol floor of 45 dB MER on noiseless bursts at every rate, RMS levels of 100 to 900 steps both at the ADC and after the front, offsets to 10% and timing to half a symbol (specification, Signal levels and measurements) | missed; listed at 29 dB over the whole range, a figure that rests on measurement at `GAIN_REF` 512 with the amplifier at 0 dB, where the two levels are the same, and not on a proof. The lowest of 6,615 noiseless QPSK bursts measured over the range is 31.85 dB (a 149-symbol 4 Msym/s burst, in a draw of 1,600 bursts of 128 to 160 symbols at babd33d), and fits to the low tail of the 3,200 bursts of 128 to 160 symbols on this revision give 1.5e-6 to 9.5e-6 per burst under 29 dB, an extrapolation and not a bound. By set: 128 to 160 symbols, 3,105 of 3,200 under 45 dB, 32.25 dB at worst, 40.49 on average (`symbol_floor_short`); the whole range, 1,154 of 1,504 under 45 dB, 34.13 at worst, 42.62 on average, 38.79 at worst over 768 symbols (`symbol_floor_wide`); variants of its lowest bursts, 33.49 at worst (`symbol_floor_search`); a 204-symbol 16 Msym/s burst beside a burst two bins away, 34.30 (`symbol_floor_close`, in the test list); 32 bursts of 192 to 512 symbols, 37.50 at worst (`symbol_floor`, in the test list). The loss is the loops' timing, which locks early over the whole burst; it is largest at 128 to 255 symbols at every rate and moves mostly with each burst's data and carrier phase. On the loop engine alone 5 of 8 bursts read under 45 dB after symbol 150, 42.25 to 46.15 dB (`loops_floor`), and 1 of 8, 44.81 to 49.19 dB, with the reset gain rows (`loops_floor_reset_rows`), and the timing path's arithmetic is ruled out as the cause | `make test-symbol_floor_short`, `make test-symbol_floor_wide`, `make test-symbol_floor_search`, `make test-symbol_floor_close`, `make test-symbol_floor`, `make test-loops_floor`, `make test-loops_floor_reset_rows`, `make loops-timing-bisect` |
| LLR scale: the max-log ratio over the burst's noise estimate (specification, Modulations), held within 15% at Es/N0 8 dB | QPSK 1.058 and 1.060 of the ratio with the channel's N0, 8PSK 0.972 to 0.985; 16QAM missed, 0.784 to 0.811 (`llr_scale`, a known issue). On bursts that keep the sent carrier phase the LLRs follow the ratio less the gain loop's settle point: over 80 bursts of each modulation those read 1.003 (QPSK), 1.015 (8PSK) and 0.959 (16QAM). The shortfall comes from the bursts that lose the carrier phase for part of the burst at this Es/N0 (8PSK 37 and 16QAM 23 of 80, QPSK none), whose LLRs are true to the wrong symbols and for which no figure is given; pooled over all 80, 8PSK b2 reads 0.795 and 16QAM 0.846 to 0.854 (`llr_scale_wide`, outside CI, a known issue) | `make test-llr_scale`, `make test-llr_scale_wide` |
| Record departure depends on the plan alone | every departure cycle and context number equal the control model's in every top-level case that ran with the record sink always ready | `make test` |
| Capacity at the shortest legal length (128 symbols) at 16 Msym/s on 32 bins | met: `capacity_min`, `capacity_min_guard` (1,260 ticks of guard) and `capacity_short` (1,261 ticks, two no-free-context records) pass | `make test-capacity_min` |
| Test list | one `.ci/run` on a clean clone of 874cf6f: 180 passed and 10 failed as known issues (`loops_floor`, `loops_floor_16qam`, `loops_floor_reset_rows`, `loops_gain_settle`, `symbol_floor`, `symbol_floor_close`, `throughput_16qam_128`, `accuracy_8psk_240`, `accuracy_16qam_240`, `llr_scale`), and the run passed | `make test` |
| Control proofs | `context_once` (depth 24) and `atomic_swap` (16) with all four rate codes, `record_order` (20, rate codes 0 and 3), each with the arm queues, the record store and the drain-time release, and the unbounded soft-bit reader proof, whose bursts take 2, 3 and 4 bits per symbol at every length up to 4,096 symbols (1 to 16 pages), pass | `make formal` |
| Line and branch coverage of 90%, with the test plan's cover points | lines 98.6%, branches 98.4%; all 68 cover points hit over 128 passing top-level cases, among them every modulation in the loops' slicer and detectors, the demapper, the packing, the reservation and the generator, and all 18 gain-table rows | `make coverage` |
| One-line faults caught, proved equivalent or waived (at most two) | 48 distinct faults in 49 rows (`M09` and `M37` are one fault): 39 killed, 7 proved equivalent (`M05`, `M16`, `M21`, `M39`, `M49`, `M58`, `M59`, by `make mutants-eqy` on the files as they stand, their hashes checked in CI), 2 waived (`M30`, `M41`), no survivor. `M20`, `M21`, `M25` and `M30` came back with their own faults after leaving the table while they survived, and `M44` to `M59` were drawn from the lines of 8PSK and 16QAM (`dv/mutants/README.rst`) | `make mutants` |
| 333 MHz in ASAP7 | missed. The whole build after 8PSK and 16QAM misses by 72.8 ps on ideal clocks before repair over 47 endpoints and meets the clock with 81 ps by the synthesis layout estimate (4,911,851 cells); release 1.0 missed by 146.8 ps. Alone: loops -159.3 ps (layout estimate +20 ps) on interpolator and loop-filter paths, generator +252.1 ps (+406 ps), demapper +125.0 ps (+4 ps), soft-bit buffer +335.0 ps (see `tools/README.rst`) | `make synth`, `make synth-unit` |
| Layout with no negative setup or hold slack at both corners, every net routed, no DRC, routed netlist equal to the RTL, reset from unknown state | met for the units whose RTL this round changed, each on the revision its row names with the RTL of this one: host, tbg, front, plan, out (128 of 1,024 pages, hold at WC met by 30.1 ps) and report; demap and loops (one pipe of eight) as laid out after 8PSK and 16QAM. On earlier revisions the other units were laid out, select, sob and hold at one pipe (see `tools/README.rst`): met for select, hold and acq, and the equivalence checks of chan and sob gave no answer within their budgets. The search changed since and was not laid out again, and the top and its reset synchronizers were never laid out | `make pnr-unit` |
| One top-level test on the synthesized netlist, from unknown state | `rate3` passed on the netlist of the top at one pipe of eight contexts (`PIPES=1`) on this revision (synthesis 100 s, simulation 190 s); `swap` passed on release 1.0 and was not run again | `make gl-top` |

The test, coverage, proof and mutant figures come from that `.ci/run`, on a
clean clone with an empty HOME on an eight-core machine that also built and
ran one copy of the testbench during it. It took 31.8 minutes of wall time
and 214.3 minutes of processor time (proofs 51.8, top-level cases 81.3,
mutant rows 37.8, unit coverage builds 21.7), over the 150 minutes that a two-core machine needs to finish inside CI's
limit (`ci_processor_time`). The proofs, which this round did not change,
took 51.8 minutes of processor time against 24.9 on f7db0e8, so the
machine ran about half as fast as it did then; the cause was not found.
After 874cf6f only notes changed: the comments and documents of
`tbg_full_scale`, whose generated files are the same as in that run, these
figures, and the specification's statement of the levels, both at the ADC
and after the front, over which the record's power figures and the loops'
symbol floor apply. The details are in `doc/verification.rst` and
`dv/mutants/README.rst`.

## Releases

Release 1.0, the hub build on QPSK, was made before 8PSK and 16QAM were
added. Its misses were the loops' symbol floor of 45 dB, 333 MHz in the
whole build (-146.8 ps before repair, +14 ps by the layout estimate) and
three layout checks (the soft-bit buffer's hold at WC
by 6.6 ps, and the equivalence checks of the channelizer and the search).

Release 2.0, release 1.0 plus 8PSK and 16QAM with the accuracy targets at
every modulation and length measured, was made on ffc5742. This revision
is that release with the datapath reset asserted on a clock edge and
every system-side capture of the datapath gated by its hold bit, entries
taken just after a datapath reset aborted, reads that meet writes
returning the old value, `CTX_BUSY` showing a context from its take
cycle, the walk keeping two waiting frames, and the hold buffer's checker
guarding only what the loops still read. Every test of a feature's
function passes, and no data corruption or hang is known. The tests that
fail are listed in the known issues: the loops' symbol floor
(`symbol_floor`, `symbol_floor_close`, `loops_floor`, `loops_floor_reset_rows`,
`loops_floor_16qam`), the model's frequency bound at 8PSK and 16QAM
(`accuracy_8psk_240`, `accuracy_16qam_240`), one hard decision of
`throughput_16qam_128` that the block gets wrong where the model's
quantized LLR is zero, the 16QAM LLR scale at Es/N0 8 dB (`llr_scale`),
and two bursts that lose carrier lock in the gain settle case
(`loops_gain_settle`). The targets by modulation, with block against model
as arrival and frequency RMS ratios and the model against its bound as the
frequency ratio (the arrival ratio is within 1.20 everywhere):

| Target | QPSK | 8PSK | 16QAM | Make target |
| --- | --- | --- | --- | --- |
| Detection at Eb/N0 2 dB, 99.5% with under 0.1% false detections | 4,000 of 4,000, 0 of 4,000 | 4,000 of 4,000, 0 of 4,000 | 4,000 of 4,000, 0 of 4,000 | `make test-detection`, `make test-detection-8psk`, `make test-detection-16qam` |
| Block within 1.25 times the model, 128 symbols | 1.082, 0.977 | 1.054, 1.040 | 1.113, 1.065 | `make test-accuracy-qpsk`, `-8psk`, `-16qam` |
| Same, 240 symbols | 1.080, 1.016 | 1.115, 1.173 | 1.090, 1.002 | `accuracy`, `accuracy_8psk_240`, `accuracy_16qam_240` in `make test` |
| Same, 512 symbols | 1.115, 1.061 | 1.098, 1.188 | 1.072, 1.036 | as for 128 |
| Same, 4,096 symbols | 1.129, 0.693 | 1.046, 1.028 | missed: 1.135, 5.90 | as for 128 |
| Model within 2 times the bound, 128 symbols | 1.311 | 1.836 | 1.695 | as above |
| Same, 240 symbols | 1.682 | missed: 3.032 | missed: 2.843 | as above |
| Same, 512 symbols | 1.575 | missed: 10.3 | missed: 7.36 | as above |
| Same, 4,096 symbols | missed: 55.9 (3.31 on the case's earlier bursts) | missed: 6.33 | missed: 13.4 | as above |
| Throughput MER within 0.2 dB of the model at 20 dB, no symbol lost | 19.719 against 19.767 dB (240 symbols), 19.875 against 19.873 (4,096) | 19.263 against 19.306 (128), 19.895 against 19.898 (4,096) | 19.201 against 19.246 (128), 19.851 against 19.867 (4,096) | `make test-throughput`, `make test-throughput_long`, `make test-throughput-8psk`, `make test-throughput-16qam` |
| Loops' symbol floor of 45 dB MER on noiseless QPSK bursts (specification, Signal levels and measurements) | missed: listed at 29 dB over the whole range, 31.85 dB the lowest of 6,615 bursts | no floor specified; not measured | no floor specified; the loop engine alone gives 36.51 dB at worst over 8 bursts (`loops_floor_16qam`, held to 45 dB and listed) | `make test-symbol_floor_short`, `make test-loops_floor_16qam` |

Figures at 240 symbols and the QPSK throughput at 240 come from this
revision's CI run. The QPSK case at 4,096 symbols was run in this round;
the other accuracy and throughput figures come from runs earlier in the
8PSK and 16QAM round, before this round's changes to the loops and the
generator, which leave their outputs cycle for cycle the same. The misses,
each with its best figure:

- The model within 2 times the frequency bound of the actual observation:
  8PSK and 16QAM from 240 symbols on, and QPSK at 4,096 symbols, where
  one burst that the model and the block both lose sets the ratio. A study
  of the switch points gave QPSK 1.65 at every length with stage 1 from
  6/16 of the data symbols, and soft decisions did not give 8PSK and 16QAM
  the margin.
- The block within 1.25 times the model's frequency RMS at 16QAM and 4,096
  symbols (5.90, from three bursts whose phase walks or slips; at the
  model's level without them).
- The loops' symbol floor, listed at 29 dB over the whole range. The
  figure rests on 6,615 noiseless bursts, the lowest at 31.85 dB, and on
  fits to their low tail, not on a proof. The loops' timing locks early
  over the whole burst, most on the shortest bursts, and the timing path's
  arithmetic is ruled out by a bit-true model.
- The 16QAM LLR scale at Es/N0 8 dB, 0.784 to 0.811 of the
  specification's ratio. On bursts that keep the sent carrier phase the
  LLRs follow the ratio less the gain loop's settle point (`doc/units.rst`,
  Gain settle point). The shortfall comes from the bursts that lose the
  carrier phase for part of the burst at this Es/N0, whose LLRs are true
  to the wrong symbols and for which no figure is given.
- 333 MHz in the whole build (-72.8 ps before repair, +81 ps by the layout
  estimate) and in the loops alone (-159.3 ps).

The terminal build belongs to a later release.

## Known issues

See [dv/known_issues.txt](dv/known_issues.txt).
