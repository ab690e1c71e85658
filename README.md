# Tackle-IRS

Tackle-IRS is an interleaved Reed–Solomon decoder over GF(2^8) for the outer
code of an optical crosslink modem, written in SystemVerilog. It takes 16
symbols per clock and decodes frames of one to eight rows of a shortened
length from 32 to 255. All rows of a frame share one error locator, found by
varying-length multi-sequence shift-register synthesis, so column bursts are
corrected past half the minimum distance of the rows (up to 28 columns for
eight rows of RS(255,223)).

```
 dec_in ─► ingress ─┬─► syndrome ─► frame tracker ─► synthesis engine ─► frame tracker ─► root search ─► error evaluator ─► egress ─► dec_out
                    │       └─► context store ◄──────────────────────────────────────────────────────────────┘              │    └─► status
                    └─► frame store (8 slots) ◄──────────────────────────────── read ahead, release ───────────────────────┘
 apb ─► registers and profiles ─► irq
```

## Features

| Feature | State |
|---|---|
| 128-bit AXI4-Stream decoder ingress and egress, 64-bit status stream | built |
| 16 run-time profiles: l = 1 to 8, N = 32 to 255, K per row, radius cap, failure policy | built |
| Collaborative error location with validity checks (doc/architecture.rst, 5.3) | built |
| Forney evaluation per row with the row's own K | built |
| Frame store of 8 slots in SRAM macros, read ahead of the verdict | built |
| Failure policies: forward raw, forward marked, drop | built |
| Short, long and uncommitted-profile frames closed and reported | built |
| APB4 registers, profile staging and commit with validation, interrupt | built |
| One synthesis engine (two frame contexts) | built |
| Three synthesis engines for full rate | not yet |
| Heterogeneous rows (different K per row) | built, not yet tested |
| Erasure decoding | not yet |
| Statistics counters and histogram of t | see known issues |
| Systematic encoder | not yet |

The interface is specified in `doc/interface.rst`, the microarchitecture and
the mathematics in `doc/architecture.rst`, the test plan in
`doc/verification.rst` and the review findings in `doc/design_review.rst`.
The register header is `sw/tk_irs_regs.h`.

## Build and test

```
make lint    # Verilator -Wall and slang on the four builds
make test    # unit and top-level tests, the reduced decode-rate run
make elab    # elaboration check of the four builds
```

CI runs `.ci/run`, which installs what the tests use and runs `make lint test
elab`. The tool-specific commands and versions are kept in `tools/`
(`tools/README.rst`).

## Measured results

Figures are from the default build with one synthesis engine.

| Target | Required | Measured | Make target |
|---|---|---|---|
| last ingress beat to last egress beat, l = 8, RS(255,223), no backpressure | ≤ 1,000 cycles | 736 cycles worst | measure-latency |
| sustained ingress rate, l = 8, RS(255,223), 16 errors, egress ready | 1 beat per cycle | 0.569 beats per cycle | measure-rate |

## Known issues

Failing tests listed in `dv/known_issues.txt` stay in the suite and do not fail CI.

| Item | Reason |
|---|---|
| Ingress stalls at l = 8 and l = 1 with decodable frames | one synthesis engine is built, three are needed for full rate |
| Erasure decoding | not built; flags are stored and forwarded for failed frames only |
| Encoder | not built; its ports hold tready and tvalid low |
| Heterogeneous rows | accepted by the commit, but not yet covered by the top-level tests |
| Simulation speed | about 4,500 simulated cycles per second at the top level |
