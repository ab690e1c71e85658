# Tackle-IRS

Tackle-IRS is an interleaved Reed–Solomon codec over GF(2^8) for the outer
code of an optical crosslink modem, written in SystemVerilog. It takes 16
symbols per clock and decodes frames of one to eight rows of a shortened
length from 32 to 255, each row with its own dimension, with errors and
erasures. All rows of a frame share one error locator, found by
varying-length multi-sequence shift-register synthesis, so column bursts are
corrected past half the minimum distance of the rows (up to 28 columns for
eight rows of RS(255,223)). A systematic encoder on its own pair of streams
produces the frames that the decoder takes.

Release 1.1 is the tag `v1.1` (`BUILD.VERSION` 0x0101). It adds in-band
profile headers to release 1.0, the tag `v1.0` (`BUILD.VERSION` 0x0100).
This tree also holds reliability-driven trial erasures, planned for release
1.2: a frame that fails its first decode is decoded again with its least
reliable columns erased in every row, in up to three trials, from a 3-bit
reliability per symbol that the inner decoder supplies. They are built and
tested, but the release is not yet tagged and `BUILD.VERSION` still reads
0x0101, because the equivalence check of the tracker's layout is not
decided (see the known issues).

```
 dec_in ─► ingress ─┬─► syndrome and erasure ◄──── trial rows ◄────┐
                    │     ▲          └─► context store             │
                    ├─► selection unit (trial lists)               │
                    │                                              │
                    │     syndrome descriptors ─► frame tracker ◄─►┴─ synthesis engines, root search (passes and trials)
                    │                                   └─► error evaluator ─► egress ─► dec_out
                    │                                                            └─► status
                    └─► frame store (ring) ◄─────── read ahead, release ───────────┘
 apb ─► registers and profiles ─┬─► statistics ─► irq
                                └─► generator banks ─► encoder ◄─ enc_in
                                                          └─► enc_out
```

## Features

| Feature | State |
|---|---|
| 128-bit AXI4-Stream decoder ingress and egress, 64-bit status stream | built |
| 16 run-time profiles: l = 1 to 8, N = 32 to 255, K per row, radius cap, erasure enable, failure policy | built |
| Collaborative error location with the validity checks of the specification, ambiguous locators failed | built |
| Heterogeneous rows (N - K from 1 to 32 per row) | built, tested against galois row by row and the model frame for frame |
| Erasure decoding: flags per symbol, per-row limit and overflow, modified syndromes, errata values with the least common multiple, consistency check | built (`ERASURE_EN`), tested against reedsolo row by row and the model |
| Forney evaluation per row with the row's own K | built |
| Frame store as a ring of 1,024 beats in SRAM macros, 16 decode slots apart from it, read ahead of the verdict | built |
| Failure policies: forward raw, forward marked, drop | built |
| Short, long and uncommitted-profile frames closed and reported | built |
| APB4 registers, profile staging and commit with validation, generator expansion into two banks per profile | built |
| Statistics counters, histogram of t, level interrupt | built |
| Three synthesis engines of two frame contexts each, full rate at N = 255 | built |
| Systematic encoder, lookahead LFSR per row, 16 output symbols per clock | built (`ENCODER_EN`) |
| Commit rules defined once (`tk_profile_check`), for the register unit and later the header decoder | built |
| In-band profile headers: a two-beat RS(32,8) header per frame, corrected up to 12 symbol errors in the ingress, checked by the commit rules, receiver settings in HDR_CFG, the profile sent as one egress beat ahead of the data, headers emitted by the encoder (`doc/interface.rst`, section 9) | built, tested at the top level in all four builds |
| Reliability-driven trial erasures: a 3-bit reliability per symbol (REL in the ingress tuser), columns ranked per frame by the selection unit, up to three trials per profile and for header frames (trial words, HDR_TRIAL, commit rule 9) that erase the least reliable columns after a failed pass, status TRIAL and two counters (`doc/interface.rst`, section 10; `doc/architecture.rst`, section 10) | built (`ERASURE_EN`), tested at the top level against the model frame for frame in all four builds, and at l = 1 against reedsolo decoding with the same erasures |

The build options `ENCODER_EN` and `ERASURE_EN` are set by the file lists
(`rtl/tk_irs.f` has both, `rtl/tk_irs_enc0_era1.f`, `rtl/tk_irs_enc1_era0.f`
and `rtl/tk_irs_enc0_era0.f` leave one or both out). All four lint, elaborate
and pass their tests.

The interface is specified in `doc/interface.rst`, the microarchitecture and
the mathematics in `doc/architecture.rst`, the test plan in
`doc/verification.rst` and the review findings in `doc/design_review.rst`.
The register header is `sw/tk_irs_regs.h`.

## Build and test

```
make lint         # Verilator -Wall and slang on the four builds, module size
make test         # unit and top-level tests, the target measurements at reduced counts
make elab         # elaboration check of the four builds
make formal       # proofs at reduced sizes, and their properties in five top-level tests
make coverage     # line, branch and cover point coverage of rtl/ over the test list
make mutants      # the mutant table, each fault applied to a copy of the tree
make synth        # synthesis and timing of the default build (outside CI)
make pnr          # synthesis, then a layout of each unit with the router (outside CI)
make equivalence  # each routed netlist against its RTL (outside CI, after make pnr)
make gls          # top-level test store_wrap on the synthesized netlist (outside CI)
make measure-trial-miscorrect  # trial miscorrections, 20,000 frames per t (outside CI)
make formal-tracker-pdr        # unbounded proof of the tracker with retries (outside CI, undecided)
make reset-x      # synthesized netlist from unknown state through reset (outside CI)
```

CI runs `.ci/run`, which installs what the tests use and runs `make lint test
elab formal` with the longest proofs first, then `make coverage` and `make
mutants` side by side, and prints one line of passed and failed checks.
The tool-specific commands and versions are kept in `tools/`
(`tools/README.rst`). Verilator runs the unit and top-level tests and the
coverage. The simulator named in `tools/` runs the properties of the proofs
on five top-level tests and the netlist runs.

## Measured results

Figures are from the default build (three synthesis engines), measured by
the make targets named in the table. The rows of synthesis, layout,
equivalence, netlist runs, coverage, mutants and formal were measured on
release 1.0 (tag `v1.0`). The header frames and the figures measured on
release 1.1 follow in the second table, and the trial erasures in the
third. The latency rows of all tables were measured on this tree. A latency
is counted in clock cycles from the edge that transfers a frame's last
ingress beat to the edge that transfers its last egress data beat, so a
header frame's header beats and profile beat and the status record do not
change it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| last ingress beat to last egress beat, l = 8, RS(255,223), no backpressure | ≤ 1,000 cycles | 750 cycles worst | test-measure-latency |
| the same under full load, every frame of the 2,000-frame run | ≤ 1,000 cycles | 750 worst, 749.4 mean (l = 8); 119 worst (l = 1, 28 column errors, beyond its radius of 16) | test-measure-rate-l8, test-measure-rate-l1 |
| ingress stall, 2,000 frames of l = 8, RS(255,223), 28 column errors, egress ready | none | none (256,000 beats in 256,000 cycles) | test-measure-rate-l8 |
| the same at l = 1 | none | none (32,000 beats in 32,000 cycles) | test-measure-rate-l1 |
| l = 4, RS(255,223), cap 25, decoded at each t from 17 to 25, 1,000 frames per t | ≥ 99% | 1,000 of 1,000 at every t | measure-decode-full |
| same profile, miscorrections at each t from 26 to 32, 20,000 frames per t | < 1 in 20,000 | 0 at every t (every frame failed) | measure-decode-full |
| mutants killed | 30, at most 2 waived | 42 rows: 40 killed, 2 waived (a reset value that every load writes first, and a queue bound that one entry per decode slot leaves unreachable) | mutants |
| frame order and count, and the engine bound, by SymbiYosys at l ≤ 2 and N − K ≤ 4 | proved | order and count proved link by link from ingress to egress (ingress, store, syndrome unit, tracker, root search, evaluator, egress), with the engine bound and context ownership. 14 of 15 proofs are unbounded, and the tracker's run at four slots is bounded at 10 clocks (`doc/verification.rst`, section 7). What the reduced sizes leave to simulation (progress through the erasure build of the syndrome unit, the evaluator and the egress, a few neighbour assumptions, the ring at the shipped base queue of 32) is listed in section 7.5 | formal |
| line and branch coverage of rtl/ | ≥ 90% each | 761 of 761 line points and 1,260 of 1,260 branch points after the exclusions of `doc/verification.rst` (section 8.4), every cover point (49) and covergroup bin (80) hit | coverage |
| clock at the slow corner, ASAP7, after synthesis | 425 MHz (2,353 ps) | met, worst slack +61.7 ps, no failing endpoint, 946,189 cells, 143,573 um² (+5.9 ps by the layout estimate) | synth |
| layout at WC and BC with every net routed and no DRC violation | no negative setup or hold slack | met in all 14 unit layouts of the release RTL, worst setup +38.6 ps at WC (encoder intake), worst hold +6.6 ps at BC (context store), 0 DRC; the egress was laid out again by make pnr-tk_egress after its register changes (`doc/synthesis.rst`, section 5.4) | pnr |
| each routed netlist equal to its RTL | proved | 14 of 14 units proved with the reset named (the egress in 20 s) | equivalence |
| synthesized netlist passes a top-level test with every outcome and backpressure | pass | pass, store_wrap (640 frames of every outcome, 45,452 cycles in 103 s) | gls |
| netlist from unknown state leaves reset with every control output known | pass | pass, every tvalid, tready and tlast, pready, pslverr and irq_o known from the first clock | reset-x |

Header frames were measured on release 1.1 by the targets in the next table.

| Target | Required | Measured | Make target |
|---|---|---|---|
| ingress stall, 2,000 header frames of l = 8, RS(255,223), 28 column errors, header symbols in error at 28/255, egress ready | none | none, worst latency 770 cycles (2,000 frames, and the 500 of make test) | measure-hdr-rate, test-measure-hdr-rate-l8 |
| the same at l = 1 (18 beats per frame) | none | none, worst latency 139 cycles | test-measure-hdr-rate-l1 |
| header correction | every header with up to 12 symbol errors corrected | 6,700 headers against galois, every error count to 32, corrected up to 12 and detected or decoded as the model predicts past it | test-hdr_decoder, test-top-hdr_correct |
| header loss at a symbol error rate of 32/255 | stated from the code, confirmed by a run | 6.42e-5 from the code (more than 12 of 32 symbols in error); 9 of 100,000 headers lost, a count with probability 0.20 of being reached or passed | measure-hdr-loss |
| a new random code on every header frame (l 1 to 8, N 32 to 255, K per row), alone and mixed with committed-profile frames | every frame matches the model, period within 10% of the formula | every frame matches; 41.15 cycles per frame against 41.20 alone, 36.68 against 36.85 mixed | test-measure-hdr-period-random, test-measure-hdr-period-mixed |
| header frames of l = 1 at N = 32 and at N = 64, random K | every frame matches the model, period within 10% of the formula | every frame matches; 7.74 cycles per frame against 7.7 at N = 32, 7.88 against 8.1 at N = 64 | test-measure-hdr-period-l1_n32, test-measure-hdr-period-l1_n64 |
| encoder with HEADER on every frame, all 16 profiles in turn at N = 255 | no empty output clock | no empty output clock | test-top-enc_header |
| mutants, release 1.1 | 30, at most 2 waived | 67 rows: 64 killed, 1 proved equivalent by eqy (a function that only an assertion calls), 2 waived as in release 1.0 (`doc/verification.rst`, sections 6.5 to 6.7) | mutants |
| line and branch coverage of rtl/, release 1.1 | ≥ 90% each | 899 of 899 line points and 1,527 of 1,527 branch points after the exclusions of `doc/verification.rst` (section 8.4), every cover point (74) and covergroup bin (80) hit | coverage |
| clock at the slow corner after synthesis, release 1.1 | 425 MHz (2,353 ps) | met, worst slack +67.2 ps (error evaluator), no failing endpoint, 1,090,549 cells, 165,245 um², ten macros (+9 ps by the layout estimate). Results vary between runs (known issues) | synth |
| layout of every unit changed for release 1.1 at WC and BC, every net routed, no DRC violation | no negative setup or hold slack | met in all eight (encoder, syndrome unit, error evaluator, ingress, egress, root search, registers, statistics), worst setup +115.4 ps at WC (syndrome unit), worst hold +13.3 ps at BC (error evaluator), 0 DRC (`doc/synthesis.rst`, section 8.2) | pnr-<unit> |
| each of those routed netlists equal to its RTL | proved | 8 of 8 proved (the error evaluator in 2,191 s) | equivalence-<unit> |
| release netlist passes top-level tests with header frames | pass | pass, store_wrap (640 frames of every outcome), hdr_random (600 header frames of random codes) and enc_header (72 encoder header frames) | gls, gls GLS_TEST=<test> |
| release netlist from unknown state leaves reset with every control output known | pass | pass | reset-x |
| order, ownership and bounds by SymbiYosys, header frames in | proved | 17 of 18 proofs unbounded (the tracker's four-slot run bounded at 10 clocks), with header frames in every link from the ingress to the egress | formal |

`measure-decode-full` (149,000 frames in 74 shards) runs outside CI. It was
run again on the RTL of release 1.1 and gave the figures above, in about
20 minutes with five jobs on a shared machine (about 10 minutes on seven
free cores before). `make test` runs the same measurement with
500 frames per t (`test-measure-decode`), which decoded every frame at t 17
to 25 and failed every frame at t 26 to 32, but is too short for the
miscorrection target.

Trial erasures were measured on this tree by the targets in the next
table. Ideal reliability gives the error symbols REL 0 or 1 and the others 2
to 7, uninformative reliability gives every symbol REL 0 to 7 whatever its
errors. The trial words are (e_k, c_k) for k = 1 to 3.

| Target | Required | Measured | Make target |
|---|---|---|---|
| ingress stall and latency, 2,000 frames of l = 8, RS(255,223), 28 column errors, trials (8, 21), (16, 14), (24, 7) | no stall, ≤ 1,000 cycles | no stall (128.0 cycles per frame), latency 756 worst | test-measure-trial-rate-l8 |
| the same at l = 1 with 1 to 16 errors, trials (8, 8), (16, 4), (24, 0) | no stall, ≤ 1,000 cycles | no stall (16.0 cycles per frame), latency 144 worst | test-measure-trial-rate-l1 |
| l = 1, RS(255,223), trials (8, 8), (16, 4), (24, 0), ideal reliability, decoded at each t from 17 to 24, 1,000 frames per t | ≥ 99% | 1,000 of 1,000 at every t (t 17 to 20 by trial 2, t 21 to 24 by trial 3) | test-measure-trial-decode-l1 |
| l = 4, RS(255,223), cap 25, trials (8, 19), (16, 12), (24, 6), ideal reliability, decoded at each t from 26 to 30, 1,000 frames per t | ≥ 99% | 1,000 of 1,000 at every t (t 26 and 27 by trial 1, 28 by trial 2, 29 and 30 by trial 3) | test-measure-trial-decode-l4 |
| both profiles, uninformative reliability, t 26 to 32 (l = 4) and 25 to 32 (l = 1), 20,000 frames per t | < 1 miscorrection in 20,000 | 0 at every t (300,000 frames, every frame failed) | measure-trial-miscorrect (outside CI) |
| l = 8, one frame in 32 with 31 column errors (every trial runs), the rest 28 | ingress ≥ 75% of one beat per clock, period within 10% of the formula, latency of the 31-error frame ≤ 2,000 | 0.827 beats per clock (17,122 stall cycles in 640 frames); 154.8 cycles per frame against 153.3 by the formula (+1.0%); the 20 frames of 31 errors decoded by trial 3, latency 1,773 worst | test-measure-trial-period-l8 |
| l = 1, one frame in 32 with 24 errors, the rest 1 to 16 | ingress ≥ 75%, period within 10% of the formula | 0.799 beats per clock; 20.0 cycles per frame against 19.1 (+4.7%); the 40 frames of 24 errors decoded by trial 3, latency 390 worst | test-measure-trial-period-l1 |
| the same two runs with header frames and HDR_TRIAL (design review DR-30) | as above | l = 8: 0.828 beats per clock counting the header beats (0.816 data beats), 156.9 against 155.4 cycles per frame (+1.0%), latency of the 31-error frames 1,792 worst; l = 1: 0.831 (0.739 data beats), 21.7 against 20.9 cycles per frame (+3.8%) | test-measure-trial-hdr-rate-l8, -l1 |
| every declared success a codeword within the applied radius plus the flags and trial columns, l = 1 trials equal to reedsolo with the same erasures, every frame equal to the model, TRIAL included | pass | pass, in every trial test above and the 26 directed trial tests of `doc/verification.rst` (section 3) | test-top-trial_*, test-top-hdr_trial* |
| mutants on the units trial erasures added or changed | killed, at most 2 waived in all | 27 new rows: 25 killed, 2 proved equivalent (a function only assertions call, by eqy; the reset value of the syndrome unit's list write hold, which no output shows, by a sequential equivalence check from reset at the reduced sizes of the syndrome proofs, mutant-reset-equiv-tk_syndrome, 317 s); the whole table of 94 rows in `.ci/run`: 89 killed, 3 proved equivalent, 2 waived (those of release 1.0) | mutants |
| line and branch coverage of rtl/, with trial erasures | ≥ 90% each, every cover point | 1,137 of 1,137 line points and 1,902 of 1,902 branch points after the exclusions of `doc/verification.rst` (section 8.4), every cover point (102) and covergroup bin (80) hit, in `.ci/run` of the tree before the timing changes of `doc/synthesis.rst` (section 10.1). An earlier run, before three unreachable arms and `trial_rules_ok` of `tk_pkg` (then called by the header decoder, now only by an assertion) were excluded, gave 99.7% of lines and 99.4% of branches | coverage |
| frame order and count with the retry loop, by SymbiYosys at reduced sizes | proved, unbounded or at a stated depth | the selection unit unbounded (one list per close, in close order), the tracker with retries bounded at 17 clocks (two slots), 28 clocks (one frame at a time, through a first trial's engine load) and 10 clocks (four slots), the root search's outcomes unbounded; the tracker's unbounded run is undecided (known issues) | formal |
| clock at the slow corner after synthesis, with trial erasures | 425 MHz (2,353 ps) | met on the present RTL, worst slack +68.9 ps (tracker fit flags), no failing endpoint, 1,269,201 cells, 193,321 um² (+17.0% on release 1.1), +4 ps by the layout estimate. The wide loads whose selects came late in the clock now take them from registers (`doc/synthesis.rst`, section 10.1) | synth |
| layout of every unit changed for trial erasures at WC and BC, every net routed, no DRC violation | no negative setup or hold slack | met in all ten (error evaluator, syndrome unit, ingress, egress, tracker, selection unit, root search, context store, registers, statistics), worst setup +49.8 ps at WC (syndrome unit), worst hold +12.2 ps at BC (context store), 0 DRC. The evaluator, ingress, egress and root search are laid out from the present RTL (`doc/synthesis.rst`, section 10.2) | pnr-<unit> |
| each of those routed netlists equal to its RTL | proved | 9 of 10 proved, from 3 s (context store) to 848 s (evaluator), the ingress in 752 s. The tracker's check ended undecided after 2,887 s of its 3,600 s budget, with 273 registers of the reference that have no partner in the routed netlist (`doc/synthesis.rst`, section 10.2) | equivalence-<unit> |
| netlist passes top-level tests with trials | pass | pass on the netlist of the present RTL: trial_causes (36 frames, 30 of them corrected by trials 1 to 3), store_wrap (640 frames of every outcome) and hdr_random (600 header frames) | gls GLS_TEST=<test> |
| netlist with trial erasures from unknown state leaves reset with every control output known | pass | pass, on the same netlist | reset-x |

The uninformative-reliability run shows that trials which do not decode add
no miscorrection. No frame in it decoded, so it says nothing of how often
noisy reliabilities still decode.

The budgets of the design review are measured too, with no ingress stall in
any of these runs:

| Run | Measured | Make target |
|---|---|---|
| l = 1, N = 255, 1 to 16 errors per frame, 2,000 frames | no stall, latency 131 worst | test-measure-rate-l1_dec |
| l = 8, N = 255, slack between a frame's release and the admission deadline of the store, 2,000 frames | 144 cycles at least | test-measure-rate-l8 |
| l = 8, N = 255 frames with input gaps and the data output held | exactly 8 frames admitted (1,024 beats) | test-top-ring_full |
| l = 4, N = 192 frames with the data output held from the first data beat | 18 frames accepted, then all 40 match the model | test-top-egress_held |
| l = 8 and l = 3 at N = 250 | no stall | test-measure-rate-l8_n250, test-measure-rate-l3_n250 |
| l = 8, N = 255, every row at 32 erasures, 500 frames | no stall, latency 317 | test-measure-rate-l8_era |
| l = 1, N = 255, 32 erasures per frame, 1,000 frames | no stall, latency 93 | test-measure-rate-l1_era |
| l = 8, N = 255, 16 erasures per row, one frame at a time | latency 522 | test-measure-latency-era |
| encoder, 16 output symbols per clock at l = 1, 2, 3 and 8 | no empty output clock | test-top-enc_rate |
| encoder, all 16 profiles in turn at N = 255, l and K changing on every frame | no empty output clock (2,976 beats in 2,976 clocks) | test-top-enc_rate |
| encoder frame period with a new profile on every frame, against the formula of `doc/architecture.rst` (section 8.4) | within 10% at nine l and N (11.00 to 16.00 cycles, each equal to the formula) | test-top-enc_rate |
| one l = 8 and five l = 1 frames in turn, N = 255, 600 frames | stalls as the corrected formula gives: 47.2 cycles per frame and 7,543 stall cycles against 47.5 and 7,722 | test-measure-depths-l8_5l1 |
| N = 255 with l drawn from 1 to 8 for every frame, and l alternating 8 and 1 or 1 and 8, egress ready | no stall, 71.7 and 72.0 cycles per frame as the formula gives, latency 757 worst | test-measure-depths-random, -l8_l1, -l1_l8 |
| frame period of shorter frames against the formula of `doc/architecture.rst` (section 6) | within 10% at l = 8 and l = 4, N = 128, and l = 2 and l = 1, N = 64 (84.9, 42.8, 22.5 and 11.8 cycles) | test-measure-rate-l8_n128 and others |

`.ci/run` on a clean clone of the tree before the timing changes of
`doc/synthesis.rst` (section 10.1), with an empty HOME and an empty
compiler cache, passed 311 checks in 53.8 minutes on eight cores: 1,180 s for
`make -k -j8 test lint elab formal` with the longest proofs first, then
2,046 s for `make coverage` and `make mutants` side by side. It measured the
coverage and mutant figures of the trial erasure table above. With a warm
compiler cache and no other jobs the tree before the syndrome unit's reset
change passed in 31.8 minutes. On release 1.1 the same
script took 68.5 minutes cold and 36.7 minutes with a warm compiler cache.
`.ci/run` installs ccache
and keeps its cache in `/tmp/tackle-irs-ccache`, so a later run on the same
machine recompiles only changed sources, and each mutant copy recompiles
only the files its fault
changes. On the present tree `.ci/run` was not completed. Its first phase (`make -k -j6 test lint elab formal`) ran in a clean clone with an empty HOME on the eight cores shared with the layouts and proofs of `doc/synthesis.rst` (section 10.2), at a load of 15 to 24: 295 checks passed, formal-error-eval-rows ran past its 1,200 s limit, and six proofs were still running when this was written. The rows proof's model is byte-identical to that of the tree before the timing changes, which passed in 289 s, and it passed in 616 s and 1,142 s with a longer limit on the loaded machine. Coverage and the whole mutant table were not run on this tree. The mutant rows of every changed unit were, and end as the table says. `make summary` lists the ten longest checks. The top-level
simulation runs at about 1,900 to 5,300 cycles per second, by test and
load. Nearly all of that time is in the Verilated model, and two
Verilator threads made it slower, so the tests run single-threaded and in
parallel.

## Known issues

A failing test listed in `dv/known_issues.txt` stays in the suite and does
not fail CI. No test is listed there now. The open items are these.

| Item | Reason |
|---|---|
| Header decoder in the proofs | the ingress proofs read the header decoder as a black box under its contract. That its `start_ready` stays high until a beat 0 is proved (formal-hdr-decoder), but its results (one per header, in order, within `HDR_LATENCY` clocks, with a profile that passes the commit checks) are checked by test-hdr_decoder only. The ingress proofs build the delay buffer with 0 or 1 spare entries (`DELAY_SPARE`, 42 as shipped) at two slots (`doc/verification.rst`, section 7.5) |
| Encoder commit behind a waiting frame | a frame that waits in the encoder intake for a vector buffer holds the generator bank it captured, so a second commit of the same profile waits until the frame two ahead has left the output. With the encoder's sink stalled that wait has no bound. The first beat is taken early so that header beats leave on time (`doc/architecture.rst`, section 8.3) |
| Root search of failing frames | a job with an outer pass (a failing frame whose locator has roots beyond N or a coefficient above L) takes 8 to 11 clocks, and the rate rule of `doc/architecture.rst` (section 6) leaves such jobs out. A bypass job is taken only while the search is idle or on its last group, so decoded and bypass frames in turn at N = 255 take 6 clocks each, far below the 16 beats of such a frame |
| Synthesis margin | make synth meets the clock with +68.9 ps, but the layout estimate of the same run leaves +4 ps, in the encoder's LFSR state. The slack of a unit moves between runs whose RTL of that unit did not change, by up to 830 ps where a select decided late in the clock fans out to hundreds of flops and by up to about 200 ps elsewhere, so one run is a sample of that spread. The wide loads of `doc/synthesis.rst` (section 10.1) take their selects from registers. The layouts of every changed unit meet timing at WC |
| Encoder vector buffers | after a commit of one profile, its new derivation may take the buffer holding the other profile's live tag while a buffer with a dead tag is free, so the other profile derives once more. The specification asks only for a buffer that no frame uses, and the extra derivation costs T(l) cycles once |
| Deep frames followed by many shallow ones | one l = 8 and five l = 1 frames in turn at N = 255 stall the ingress 27% of clocks (47.2 clocks per frame against 34.7 beats, 7,543 stall cycles in 600 frames, test-measure-depths-l8_5l1), because a frame keeps its decode slot until the verdicts ahead of it are taken. 32 slots clear it but cost 7.4% more area by make synth (`doc/synthesis.rst`, section 2.5), more than the 5% allowed for the change |
| Layout | unit by unit, because the whole block had not started global placement after 7 minutes and would run well past an hour. Paths between units are timed only against the port budgets, the top level's own cells and clock tree are not laid out, and the fakeram Liberty files have one corner, used at WC and BC |
| Failure causes capacity and zero | not reachable at the ports as far as coverage and a model probe found (no capacity in 820,000 sequence sets, no zero column in 60,000 frames with erasures), so both are reached only in the unit tests (test-root-search, test-eval) |
| Counter saturation | reached in the statistics unit test only; 2^32 events are out of reach at the top level |
| CI time | `.ci/run` on a clean clone with an empty HOME passed 311 checks in 53.8 minutes with an empty compiler cache (1,180 s for lint, tests, elaboration and proofs, then 2,046 s for coverage and the 94 mutant rows side by side), and in 31.8 minutes with a warm compiler cache on the tree before the syndrome unit's reset change, against the half hour the requirements aim at. Most of the time is compiling Verilated models: four top-level builds, four instrumented ones for coverage, the mutant copies of the top level and the unit models of every unit test and unit mutant |
| Trial radius and flags | a trial's cap `c_k` leaves no margin for the frame's flags. With 8 flags and 22 errors at l = 1 and the trials (8, 8), (16, 4), (24, 0), trial 2 keeps 8 syndromes and radius 4, and the model miscorrected 2.6% of 20,000 such frames (1.3% more failed with cause consistent, which ends the frame before trial 3). Frames without flags gave none (`doc/architecture.rst`, section 10.4) |
| Tracker layout equivalence | make equivalence-tk_frame_tracker ended undecided after 2,887 s of its 3,600 s budget: 273 registers of the reference have no partner in the routed netlist (79 constant, 2 merged, 175 on which no output depends), and no relation between the registers was found. The nine other changed units are proved, so release 1.2 is not tagged yet |
| Tracker proof with the retry loop | the tracker's properties are proved bounded only: at 17 clocks with two slots, 28 clocks with one frame at a time (which reaches the engine load of a first trial) and 10 clocks with four slots. Unbounded PDR at two slots proves the order and bounds but leaves the load, locator and trial-row properties open after 21 minutes (make formal-tracker-pdr, outside CI). No proof reaches the outcome of a trial pass; simulation covers it (`doc/verification.rst`, sections 7.3 and 7.5) |
| Decode slot before an empty trial list | a frame without trials in use, or a close without beats, does not wait for its empty trial list, so the rule that a slot is not reused before its list is taken is kept by timing, not by construction. test-top-trial_slot_reuse drives bypass frames behind trial frames with both outputs ready, and the earliest reuse it saw came at least 6 clocks after the list, by the selection unit's pipeline (`doc/architecture.rst`, section 10.2). The selection unit's assertions would catch a break in simulation |
| Header rate at l = 1 with trials | the 75% rate of test-measure-trial-hdr-rate-l1 counts the two header beats of a frame as ingress beats (0.831). Data beats alone give 0.739 |
| Descriptor delay with trials | a frame with trials in use waits for its trial list, which is written 7 + ceil(N/32) clocks after its last beat, so its descriptor leaves 17 clocks after the last beat at N = 255 (6 clocks more than without at l = 8, 13 at l = 1), one clock past the syndrome budget of `doc/architecture.rst` (section 6) at l = 8 (test-syndrome) |
