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
(`doc/verification.rst`, Measurement cases by modulation).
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
the row says otherwise. The targets are the requirements'.

| Target | Measured | Make target |
| --- | --- | --- |
| Detection: 99.5% of 4,000 bursts at Eb/N0 2 dB with offsets to 10% of the symbol rate, under 0.1% false detections | 4,000 of 4,000 detected (1,000 at each of the four rates), 0 false detections in 4,000 empty apertures | `make test-detection` |
| Accuracy: arrival and frequency RMS at most 1.25 times the model's | arrival 1.080, frequency 1.003, over 320 bursts of 240 symbols at 16 Msym/s and Es/N0 10 dB with offsets over plus and minus 10%; other lengths and rates are not measured yet | `make test-accuracy` |
| The model within 2 times its Cramér-Rao bound at Es/N0 10 dB | arrival 1.123, frequency 1.694 (RMS over the bound's RMS), on the same 320 bursts of 240 symbols | `make test-accuracy` |
| Accuracy per modulation at Es/N0 10 dB, 320 bursts of 128 and 240 symbols at 16 Msym/s with offsets over plus and minus 10% (block RMS over the model's; model RMS over the bound of the actual observation), with the placeholder `LOOP_GAINS` rows of the revision before the designed rows | QPSK 128: 1.082 and 0.977, model 1.032 and 1.311; QPSK 240: 1.080 and 1.016, model 1.123 and 1.682; 8PSK 128: 1.054 and 1.009, model 1.157 and 1.839; 8PSK 240: missed, frequency 1.345, model 3.815; 16QAM 128: 1.113 and 1.049, model 1.032 and 1.728; 16QAM 240: 1.090 and 0.884, model missed at 3.072 (arrival first, then frequency) | `make test-accuracy-qpsk`, `make test-accuracy-8psk`, `make test-accuracy-16qam` |
| Accuracy with the designed `LOOP_GAINS` rows of this revision | QPSK 512: block 1.115 and 1.061, model 1.113 and 1.575; 8PSK 240: block 1.115 and 1.173, the model missed at 3.032 times the frequency bound; 16QAM 240: block 1.090 and 1.002, the model missed at 2.843; the other accuracy cases are not run again with these rows | `make test-accuracy-qpsk`, `make test-accuracy-8psk`, `make test-accuracy-16qam` |
| Accuracy at 512 and 4,096 symbols, placeholder rows | QPSK 512: block 1.115 and 1.030, the model missed at 3.215 times the frequency bound; 8PSK 512: missed, block 1.098 and 1.850, model 1.127 and 12.450; 16QAM 512: block 1.072 and 1.241, model missed at 12.383, and two Es/N0 readings off the model's; the 4,096-symbol cases are not run | `make test-accuracy-qpsk`, `make test-accuracy-8psk`, `make test-accuracy-16qam` |
| Throughput in 8PSK and 16QAM: six rounds of 128-symbol bursts and two of 4,096 symbols on 32 bins at Es/N0 20 dB | 128 symbols: 8PSK MER 19.272 dB against the model's 19.321 dB, every packet complete, but 10 wrong hard decisions, all in the last data symbol of a burst (known issue); 16QAM 19.210 dB against 19.254 dB, 31 wrong hard decisions, all in the last data symbol. 4,096 symbols: 8PSK 19.877 against 19.878 dB, 16QAM 19.844 against 19.835 dB, every packet complete with no drop | `make test-throughput-8psk`, `make test-throughput-16qam` |
| Detection in 8PSK and 16QAM | rate code 3 alone: 8PSK and 16QAM each 1,000 of 1,000 detected, 0 false detections in 1,000 empty apertures; the other rates are not run | `make test-detection-8psk`, `make test-detection-16qam` |
| Throughput: 32 bins of back-to-back 16 Msym/s bursts, no symbol lost, MER within 0.2 dB of the model at 20 dB | every packet complete; MER of the loops' symbols against the sent ones 19.723 dB against the model's 19.757 dB over 96 bursts with offsets over plus and minus 10%; Es/N0 reading 0.079 dB below the model's on average | `make test-throughput` |
| The loops' symbol floor of 45 dB MER on noiseless bursts at every rate, 100 to 900 ADC steps, offsets to 10% and timing to half a symbol (specification, Signal levels and measurements) | missed: 30 of 32 bursts under 45 dB; worst and best 37.9 and 47.1 dB at 16 Msym/s, 37.9 and 43.1 at 8, 35.7 and 44.6 at 4, 36.8 and 41.3 at 2 (`symbol_floor`); 5 of 8 bursts with exact acquisition results under 45 dB after symbol 150 (`loops_floor`) | `make test-symbol_floor` |
| Record departure depends on the plan alone | every departure cycle equal to the control model's in every top-level case with the record sink always ready | `make test` |
| Capacity at the shortest legal length (128 symbols) at 16 Msym/s on 32 bins | met: six rounds of back-to-back 128-symbol bursts on all 32 bins with the default configuration, 192 of 192 detected and every packet complete (`capacity_min`); the same with the largest guard the rule admits, 1,260 ticks (`capacity_min_guard`), and at 1,261 ticks the specified two no-free-context records (`capacity_short`) | `make test-capacity_min` |
| Test list | 153 of 155 pass; `symbol_floor` and `loops_floor` fail as known issues. Every record's departure cycle and context number equal the control model's in every top-level case | `make test` |
| Control proofs | `context_once` (depth 24) and `atomic_swap` (16) with all four rate codes, `record_order` (20, rate codes 0 and 3), each with the arm queues, the record store and the drain-time release, and the unbounded soft-bit reader proof pass | `make formal` |
| Line and branch coverage of 90%, with the test plan's cover points | lines 98.4%, branches 98.3% over the 152 passing tests that simulate; all 22 cover points hit | `make coverage` |
| 30 one-line faults caught, proved equivalent or waived (at most two) | 26 killed, 2 proved equivalent (`M05`, `M16`, by `make mutants-eqy` on the files as they stand, their hashes checked in CI), 2 waived (`M39`, `M41`), no survivor | `make mutants` |
| 333 MHz in ASAP7 | missed: the whole build misses by 146.8 ps at the slow corner on ideal clocks before repair (72 endpoints, total -1,840.1 ps: the search's final product sums in its decision, the loops' Gardner error times squared gain, channelizer branch products, the generator's carrier products and smaller ones) and meets the clock with 14 ps by the synthesis layout estimate; 4,795,069 cells, 1.50 mm^2 (see `tools/README.rst`) | `make synth` |
| Layout with no negative setup or hold slack at both corners, every net routed, no DRC, routed netlist equal to the RTL, reset from unknown state | every unit is laid out, five at a reduced size (select, sob, loops and hold at one pipe of eight, out at 128 of 1,024 pages; see `tools/README.rst`). Met for report, select and hold, and for host, tbg, plan, demap and acq on an earlier revision; front, sob, loops and out changed since their last layout and were not laid out again. Missed: out misses hold at WC by 6.6 ps; the equivalence checks of chan and sob give no answer within their budgets of an hour and half an hour. Every unit routes with no DRC and leaves reset with its control outputs known | `make pnr` |
| One top-level test on the synthesized netlist, from unknown state | `rate3` passes on the netlist of the top at one pipe of eight contexts (`PIPES=1`, 1,122,299 cells), with every departure cycle exact: synthesis 188 s, simulation 299 s (`swap`, with `GL_TOP_CASE=swap`, also passes in 386 s); the whole build is not simulated at gate level (see `tools/README.rst`) | `make gl-top` |

The test, coverage, proof and mutant figures come from one `.ci/run` on a
clean clone of this revision with an empty HOME, which took 51.4 minutes of
wall time and 312.1 minutes of processor time on an otherwise idle
eight-core machine. That processor time misses the 150 minutes that a
two-core machine needs to finish within CI's limit (`ci_processor_time` in
the known issues). The details are in `doc/verification.rst` and
`dv/mutants/README.rst`.

## Release 1.0

Release 1.0 is this revision: the hub build on QPSK with all of its
features, its four proofs and their SVA, coverage, mutants, `make synth` and
`make pnr`. Every test of a feature's function passes, and no data
corruption or hang is known. The table above gives every target beside its
figure and the make target that measured it. These targets are missed, each
with its best figure:

- The loops' symbol floor of 45 dB MER on noiseless bursts: 30 of 32 bursts
  under it, 35.7 dB at worst and 47.1 dB at best (`make test-symbol_floor`;
  `loops_floor` on the loop engine alone). The Es/N0 readings of strong
  bursts stop near this floor, so the 30 dB step judges its strong burst's
  reading against that burst's own loop symbols.
- 333 MHz: `make synth` misses by 146.8 ps on ideal clocks before repair and
  meets the clock with 14 ps by its layout estimate. Alone, the search unit
  misses by 107.7 ps and the loops unit by 179.7 ps (`make synth-unit`).
- `make pnr`: the soft-bit buffer missed hold at WC by 6.6 ps in its last
  layout, and the equivalence checks of the channelizer and the search gave
  no answer within their budgets. Select, search, hold buffers and loops are
  laid out at one pipe of eight, and the soft-bit buffer at 128 of its 1,024
  pages. The front, search, loops and soft-bit buffer changed after their
  last layout and were not laid out again.

8PSK, 16QAM and the terminal build belong to later releases.

## Known issues

See [dv/known_issues.txt](dv/known_issues.txt).
