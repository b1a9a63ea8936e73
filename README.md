# Storsjon-ICE

Storsjon-ICE is an inline XTS-AES-128/256 encryption engine for the data path
of an NVMe SSD controller. It sits between the host DMA and the controller's
data buffer, encrypts writes and decrypts reads as they stream through, and
resolves a key slot for every data unit from per-namespace key scopes.

```
                 descriptors          APB4        root-of-trust KEK
                      |                 |                 |
                +-----v-----+     +-----v-----+     +-----v------+
                |  sj_ctx   |<--->|  sj_regs  |---->| sj_keymgr  |
                | intake,   |     +-----+-----+     | slot RAMs, |
                | planners  |           |           | unwrap,    |
                +--+-----+--+     +-----v-----+     | zeroize    |
                   |     |        | sj_scope  |     +--+---+---+-+
                   |     |        +-----+-----+        |K  |K_T|rev
                   |     |              |              |   |   |
                   |     |       +------v-------+      |   |   |
                   |     +------>| sj_tweak_gen |<-----+---+   |
                   |             +---+------+---+      |       |
  write  +-------+ |  segments    tweaks|      |tweaks  |       |
  in --->|ingress|<+  +------------+    |      |        |       |
         |repack |--->| sj_xts_seq |<---+      |        |       |
         +-------+    | AES lanes  |<----------+--------+       |
                      +--+------+--+           |                |
                  pieces |  ^   | held blocks, |                |
                         |  |   v tails        |                |
                         | ++----------+       |                |
                         | |  sj_cts   |       |                |
                         | +-----+-----+       |                |
                         v       v C_m         |                |
                      +-----------+            |                |
  write  <------------| sj_egress |            |                |
  out                 +-----------+            |                |
                                               |                |
  read   +-------+    +------------+           |                |
  in --->|ingress|--->| sj_xts_seq |<----------+                |
         |repack |    | AES lanes  |<---------------------------+
         +-------+    +--+------+--+
                  pieces |  ^   | held blocks,
                         |  |   v tails
                         | ++----------+
                         | |  sj_cts   |
                         | +-----+-----+
                         v       v C_m
  read   <------------+-----------+
  out                 | sj_egress |
                      +-----------+
```

## Builds

| build | lanes per direction | beat | key slots | contexts | namespaces | file list |
|---|---|---|---|---|---|---|
| small | 1 | 128 bits | 32 | 64 | 8 | `rtl/sj_small.f` |
| large | 2 | 256 bits | 256 | 256 | 32 | `rtl/sj_large.f` |

`make pnr` lays out the design a unit at a time. The sizes below add up the
entries of each build in the layout table of `doc/implementation.rst`
("Layout"), with cells counted without fill, tap and decap cells. The AES
rounds are one module in both builds and count in neither build's total.
The whole `sj_top`, rounds 3 to 13 and the large build's other units are
synthesized only, so these are the sizes of the laid-out entries, not of a
chip.

| build | entries laid out | cells | macros | area (um2) |
|---|---|---|---|---|
| small | 11: `sj_ingress`, `sj_egress`, `sj_ctx`, `sj_regs`, `sj_scope`, `sj_xts_seq:enc`, `sj_xts_seq:dec`, `sj_cts`, `sj_tweak_gen`, `sj_tweak_jump`, `sj_keymgr` | 278,375 | 40 | 45,580 |
| large | 4: `sj_ingress`, `sj_egress`, `sj_ctx`, `sj_regs` | 130,408 | 31 | 23,812 |
| both | 6: rounds 1, 2 and 14 of the encrypt and the decrypt lane | 75,113 | none | 9,253 |

## Features

What works today, in both builds unless a line says otherwise:

- XTS-AES-128 and XTS-AES-256 per data unit, one 28-stage AES lane per
  direction in the small build and two in the large build, with the key
  expanded beside the data so that every block can carry another slot's key
- AXI4-Stream ingress and egress with the chunk sideband, chunks from 1 to
  4096 bytes ending on any byte, up to 64 (small) or 256 (large) interleaved
  I/O contexts, and the exact egress byte accounting of `doc/interface.rst`
- descriptors with every check of the specification, and I/Os that start in
  the middle of a unit through the alpha jump (j up to 2^20 - 1)
- per-namespace key scopes in linear and rotation mode, with a first and a
  last unit, the 2^36 or 2^44 block limit checked at commit, and every unit
  checked again as it starts (range, enable and epoch)
- key slots loaded only through RFC 3394 unwrap under the root-of-trust key,
  with the integrity, K equal to K_T and size checks, and zeroize under
  traffic
- data units of any size from 16 bytes to 2^24 bytes, with ciphertext
  stealing for units that are not a whole number of blocks (`sj_cts`, one
  per direction): a held block waits in a per-context steal record for its
  tail, which may arrive in a later chunk after chunks of any number of
  other contexts
- failed I/Os and units leave as zeros with the error flag, with an error
  code per context, the APB4 register file (one wait state per access) and
  a level interrupt
- namespace and slot commands may meet the traffic they affect, with the
  outcome the specification gives for every timing
- once a zeroize is acknowledged, no flop, latch or RAM output holds any
  part of the slot's keys or round keys

An I/O that the host cannot finish is ended by sending its remaining bytes
with any data, or by a reset.

## Release status

Release 1.0 is commit 3d7047d. Its runs were made on the RTL of commit
03f475d and are kept in `doc/implementation.rst`. The present RTL is not a
release. It differs from release 1.0 in two mends of the 40-cycle latency,
and one of its layout entries misses sign-off:

- A chunk of an I/O whose unit size is not a multiple of 16 sends its
  first segment at once. When it ends inside its unit its egress header, if
  it has one, goes with that segment, and when it runs past the unit's end
  the header follows once the planner has worked out the chunk's egress
  count (`sj_planner`, design review DR25 and DR27).
- In the small build every tweak encryption takes a slot of write lane 0
  that the write port has kept free with a one-cycle bubble (`sj_tweak_gen`,
  `sj_ingress`, `sj_xts_seq`, design review DR26).

Every stage of `make ci` passes on the present RTL, both builds meet 575
MHz in `make synth`, and both netlists pass `make gate` (see the
measured results for the runs). Of the seven layout entries the mends
changed, both builds of `sj_ingress` and `sj_ctx` and both directions of
the small `sj_xts_seq` pass sign-off on this RTL. The small `sj_tweak_gen`
routes but misses hold at the fast corner by 4.0 ps (see the known
issues).

Formal verification stands as in release 1.0, with the egress and planner
proofs extended to headers that follow their chunk's first segment. The
planner proof, the repacker's tracked byte and the two-lane sequencer and
egress proofs are bounded, and the composition of the unit proofs has gaps.
The known issues list them.

## Measured results

The test, coverage, mutant, formal, synthesis and `.ci/run` figures come
from the present RTL (commit b959a91 and later, which change no RTL), as
does the netlist test, and the layout row says which entries ran on which
RTL.
The large build's key-clearing scan was run by hand on commit 8bcbd15,
whose RTL differs from release 1.0 only in intake's descriptor copy.

| figure | target | small build | large build | measured by |
|---|---|---|---|---|
| throughput, 512-byte units, both directions busy | 90% (small), 88% (large) of the lanes' width | enc 93.94%, dec 100.0% | enc 99.96%, dec 99.31% | `make test` (`top-small-throughput_small`, `top-large-throughput_large_512`) |
| throughput, 4 KiB I/Os of one 4 KiB unit, 512-byte chunks, 64 contexts | 95% (large) | | enc 100.00%, dec 99.65% | `make test` (`top-large-throughput_large_4k`) |
| throughput, I/Os of one 512-byte unit, 64 contexts, both directions busy | none (below the targets, which assume 4 KiB I/Os) | enc 88.55%, dec 87.55% | enc 74.04%, dec 69.02% | `make test` (`top-*-throughput_short_io`) |
| throughput, 520-byte units (a tail in every unit), both directions busy | none | enc 49.00%, dec 49.22% | enc 33.17%, dec 32.77% | `make test` (`top-*-cts_throughput`) |
| latency, last ingress beat to egress beat, tweak ready, for every block that `doc/interface.rst` holds to it | at most 40 cycles | 40 in `latency`, `latency_units` (520-, 100- and 4104-byte units, chunks inside a unit and into the next), `latency_shared` (a chunk beside a new unit of the other direction or of its own) and `latency_after_short` (a chunk right behind a chunk of 8 to 64 bytes inside a 520-byte unit) | the same as the small build | `make test` (`top-*-latency`, `top-*-latency_units`, `top-*-latency_shared`, `top-*-latency_after_short`) |
| zeroize acknowledged under full traffic on the zeroized slot | at most 96 cycles | 41 | 41 | `make test` (`top-*-zeroize_in_flight`) |
| synthesis at 1739 ps, slow corner, every path including ports | worst slack 0 ps or better | +270 ps, TNS 0, 529,659 cells, 83,024 um2, 51 macros | +284 ps, TNS 0, 1,149,537 cells, 176,031 um2, 97 macros | `syn/synth.tcl` and `syn/sta.tcl` of `make synth` (`BUILDS=small`, `BUILDS=large`) |
| words of a zeroized slot's keys or round keys left in any signal | none | 0 | 0 (5,989 checks, run by hand, not in `make test`) | `make test` (`top-small_public-key_clear`), and `+test=key_clear` on `build/top_large_public/Vtb` |
| mutants killed | 30 drawn, at most 2 waived | 34 of 34 rows killed, none waived (30 drawn across the units, 3 drawn from `sj_cts`, 1 placed by hand that drops the clear of the key RAM outputs) | | `make mutants` |
| line and branch coverage of `rtl/` | 90% | 674 of 677 lines (99.6%), 932 of 932 branches, with 11 waived points | | `make coverage` |
| cover points of the test plan | every point hit | 139 of 140 hit, 1 waived (a full tweak queue, which cannot occur) | | `make coverage` |
| order and no plaintext at 4 contexts and 2 slots, proved unit by unit at the interfaces and composed | proved, a bounded proof at a depth that reaches two interleaved I/Os with a stealing tail | unbounded: descriptor intake (at narrowed byte counts), port and chunk buffer, sequencer (both directions, one lane), stealing unit (one and two lanes), egress (one lane), tweak generator, and the repacker's group contract (one lane). Bounded: the repacker's tracked byte at 7 cycles, which reach two interleaved I/Os with a stealing tail (cover at step 6), the planner at 9 cycles (two interleaved I/Os with a stealing tail need 10), and at two lanes the sequencer at 15 cycles (both directions, reaching the interleaved stealing pair) and egress at 7 (reaching pieces on both lanes, a stealing pair and a piece ahead of its header, not the RAM path). The composition has gaps, listed in the known issues. The whole-block order task stays undecided and is not a default task | | `make formal` (jobs `intake`, `ingress`, `planner`, `repack`, `seq`, `cts`, `egress`, `tweak`) |
| zeroize progress at 4 contexts and 2 slots | proved | proved unbounded (`abc pdr`), its cover reached at step 41 | | `make formal` (job `top`) |
| synthesized netlist: reset from unknown state, then a key unwrap and one chunk each way against OpenSSL | pass | pass (1,411 checks, 1,155 cycles) on the small netlist of the `make synth` run above | pass (1,681 checks, 1,373 cycles) on the large netlist of its `make synth` run above, 12.2 minutes, at most 11.9 GB | `make gate` (`GATE_BUILD=large` for the large build) |
| layout sign-off (routed, no DRC, no negative setup or hold at WC and BC) | every entry of the default list | on the present RTL: the small `sj_ingress` (setup +171.8 ps at WC, hold +17.5 ps at BC), the large `sj_ingress` (+80.3 ps, +17.6 ps), both directions of the small `sj_xts_seq` (encrypt +68.8 ps, +0.8 ps, decrypt +121.2 ps, +17.4 ps), the small `sj_ctx` (+58.4 ps, +9.5 ps) and the large `sj_ctx` (+74.1 ps, +13.7 ps) pass. The small `sj_tweak_gen` fails: routed with no DRC and +70.1 ps of setup at WC, but hold at BC is -4.0 ps (see the known issues). The other 14 entries pass on earlier commits with the same sources and settings | | `make pnr` |
| `.ci/run`, clean clone, empty `HOME` | within the CI limit of two hours | passed in 95.1 minutes (5,706 s) on commit 1400c26 on two cores (`taskset -c 0,1`) beside a detailed route: `make formal` 55.3 minutes (the `planner` job 20, `egress` 14), `make coverage` 29.8 and `make mutants` 7.2. CI's own machine ran the same commit in 121.2 minutes (7,270 s). With the planner job beside the formal jobs after egress, commit 678e3b6 passed in 85.8 minutes (5,150 s) on two cores, `make formal` 42.0 of them | | `.ci/run` |

The 520-byte figures have no target. Each unit with a tail sends its
recombined block through the cipher after the held block has left it, so it
costs its direction about one cipher latency of idle slots.

## Known issues

- The small `sj_tweak_gen` misses layout sign-off on the present RTL, after
  three attempts with a 15 ps hold margin. The first two stopped in global
  routing on congestion at the die corner where the request ports enter
  (21 overflowed edges at 45% utilization, 27 at 35% with a placement
  density of 0.55). With the routing layer adjustment at 20% instead of the
  platform's 25% the third routed with no DRC and +70.1 ps of setup at WC,
  but missed hold at BC by 4.0 ps on the result RAM's write data. A fourth
  run with the present 25 ps margin had no overflow, +38.3 ps of setup at
  WC and every hold path repaired to 25 ps after global routing, with
  11,633 hold buffers from the clock tree step and 156 from that repair.
  Its detailed route did not converge: after 44 iterations and three and
  a half hours on six cores it still had 7 violations, and it was
  stopped. The 15 ps run's route had ended clean in 113 minutes on two
  cores.
- The 14 layout entries that the latency mends did not change ran on
  earlier commits. The small `sj_cts` and rounds 1, 2 and 14
  of both AES lanes ran on sources and flow settings equal to those of
  commit 4f5dac7 and every later commit, and the small `sj_egress`,
  `sj_scope`, `sj_regs`, `sj_tweak_jump` and `sj_keymgr` and the large
  `sj_egress` and `sj_regs` on earlier commits, on all of which their
  sources and flow settings are the same as now. `doc/implementation.rst`
  lists every run with its figures.
- `make equiv`'s check of the sequencer against its one-module form
  (`SEQ_BASE`) no longer applies, because the sequencer gained the bubble
  input and the small encrypt direction plans around it. `make equiv` is
  outside CI.
- Because of intake's registered namespace entry, a descriptor takes one
  cycle more than before, and `desc_ready` rises five cycles after
  `desc_valid` at the earliest (39 cycles when the namespace's unit size is
  not a multiple of 16).
- `.ci/run` takes far longer than the half hour that CI aims at, and is at
  the CI limit of two hours. On commit 1400c26 it took 95.1 minutes here
  on two cores (`taskset -c 0,1`, beside a detailed route) and 121.2
  minutes on CI's own machine, just over the limit. `make formal` took
  55.3 minutes of the run here. Its two longest tasks vary from run to
  run: the planner's bounded proof takes about 20 minutes, and the egress
  job's two-lane proof took 8 minutes there but reached the job's earlier
  limit of 900 s in three runs here, two of them beside detailed routes,
  so that limit is now 1,800 s. The planner job now runs beside the formal
  jobs after egress, and the run of commit 678e3b6 took 85.8 minutes
  (5,150 s) here on two cores beside the same route, `make formal` 42.0
  of them. The formal limits are wall-clock, so a slow or loaded machine
  can still fail a run.
- The hold misses of the ingress unit and the decrypt sequencer on their
  register-file macros' write data are closed by a hold repair margin of 15
  ps (ingress) and 20 ps (sequencer) with a higher hold buffer cap. The
  margin costs setup slack, and the large ingress unit went from +145.9 to
  +74.8 ps at WC. The small key manager and context unit get a 15 ps
  margin too, the small tweak generator 25 ps, the encrypt sequencer 20 ps
  and the decrypt sequencer 30 ps, after its first route on the present
  RTL missed hold at BC by 2.3 ps. The egress and
  stealing units pass without a margin, with only 1.8 and 7.8 ps of hold at
  BC, so they should get one when their logic next changes.
- The detailed routes need 4 to 18 GB each on a 23 GB machine and
  from 15 minutes (an AES round) to about 2 hours each on two to seven
  cores, so at most two can run at once beside the other work, and the
  large `sj_ctx` and small `sj_tweak_gen` only beside small ones.
- Only units are laid out. The whole `sj_top`, rounds 3 to 13 of the lanes
  (round 2's logic with other key schedule constants) and the large build's
  units other than its four entries are timed by `make synth` alone, which
  has ideal clocks and so checks no hold.
- Two small pieces of logic sit in `sj_top` between units and belong to no
  layout entry: the lanes' input multiplexer (`sj_lane_feed`) and the
  return of a tweak encryption to the generator. Their delay comes out of
  the half-cycle budgets of their neighbours, which the unit layouts do not
  see. `make synth` times them with the whole design.
- The netlist test of `make gate` sends one XTS-AES-128 chunk each way.
  Stealing, XTS-AES-256, zeroize, backpressure and errors were not run on a
  netlist, and no run used SDF timing. Both builds' netlists pass it.
- The head select flop of each tweak generator queue has no reset, because
  the reset flop is too slow for its path to the ports. It loads in every
  cycle, also during reset, and the push that fills an empty queue sets it,
  so no earlier value is used.
- The test plan's cover point for a full tweak queue is waived, because a
  stalled sequencer has at most 7 units reserved ahead of it against 8
  entries, so the queue's last entry is never used.
- Order and no plaintext are proved unit by unit, each internal interface
  of one direction having a contract checker that the driving unit's proof
  asserts and the receiving unit's proof assumes (`doc/formal.rst`,
  "Composition"). Descriptor intake, the port and chunk buffer, the
  sequencer, the stealing unit, egress, the tweak generator and the
  repacker's group contract are proved without a bound, intake at narrowed
  byte counts (12-bit I/O and unit sizes). The planner is proved only for
  9 cycles from reset, because no solver tried finished the next step and
  two attempts at an induction did not close. Its cover takes the tail of a
  stealing I/O after another context's chunk at step 9, so the release
  target's bounded form needs 10 cycles there. From frame 8 on each frame
  costs about ten times the one before, also with two contexts, narrowed
  values and ready inputs held high, so a narrower harness does not close
  the gap. The repacker's tracked byte (every window byte leaves once, in
  its piece and at its place) is checked for 7 cycles, which its cover
  shows to reach two interleaved I/Os with a stealing tail, and its
  induction lacks helpers for the byte in the window and the carry record.
  The segment contract is checked as an assertion in every top-level test.
- The composition has gaps, which the formal document lists. The planner
  and repacker harnesses write plan records by rules of their own instead
  of assuming intake's plan record contract, which no job assumes yet and
  which leaves out intake's first-tweak request and its refusal and error
  reports. The repacker keeps its own rules for headers and window
  addressing. The egress proof assumes a chunk framing contract that only
  the top-level tests assert, and the stealing unit's proof assumes that a
  tail follows its held block. The sequencer takes every tweak as zero (the
  tweak generator's own contract is proved, on narrowed values, but assumed
  nowhere), and the key manager's read port is in no job. At two lanes the
  sequencer is proved only for 15 cycles from reset and egress for 7,
  because their helper assertions follow one piece a cycle, and the
  repacker for 5 in a task that is not default.
- The whole-block order tasks (`order` and `order_cover` of
  `formal/top/top.sby`) stay undecided after three attempts (no
  counterexample in frames 0 to 28, every solver stuck in frame 27 to 29),
  so they are not default tasks of `make formal`.
- A descriptor whose checks meet a disable or commit of its namespace may
  fail (code 1, no block held) or run, and the scoreboard follows both byte
  counts until the egress tells them apart. It cannot follow an overrun or a
  framing fault on such an I/O, nor two entries with the same byte counts but
  different key scopes, and stops with a test-setup failure when a test sends
  one. No test does so today.
- In the first egress beat of a chunk with the error flag, the port checker
  checks only the bytes from the start of the beat's last piece on, or the
  whole beat once an earlier chunk of the I/O has failed. The ports do not
  show which piece of that beat failed first, so the bytes ahead of its last
  piece are not checked. The piece layout is not known at the ports for an
  I/O whose descriptor waited while a command ran on its namespace, whose
  context still had stray chunks leaving at its handshake, or that received
  a chunk with a bad byte count. There only the top byte of the beat, or on
  a chunk's last beat its last 16 bytes, is checked.
- The key-clearing scan and `key_commands_meet` run on the large build by
  hand only. The scan needs a model with every signal public, which takes
  about 18 CPU minutes to build (`make build/top_large_public/Vtb`, then
  `+test=key_clear`), so CI runs it on the small build alone
  (`top-small_public-key_clear`). `key_commands_meet` took 4 to 8 minutes
  on the large build without coverage, too close to the 10-minute limit of
  a test in the coverage run. On the RTL of commit 8bcbd15 both passed by
  hand, with 5,989 and 51,159 checks.
- A mid-unit start whose first chunk follows its descriptor at once holds
  that direction's planner for the setup time (up to about 440 cycles behind
  three other long jumps).

## Documents

- `doc/interface.rst`: ports, stream rules, byte accounting, errors, reset and registers
- `doc/architecture.rst`: the microarchitecture and the interfaces between units
- `doc/design_review.rst`: faults found in the plan, their fixes and the tests that cover them
- `doc/verification.rst`: the test plan
- `doc/implementation.rst`: memories, synthesis and layout
- `doc/formal.rst`: the SymbiYosys proofs
- `sw/sj_ice_regs.h`: the register map for software

## Test command

```
make ci
```

`make ci` runs `lint` (Verilator -Wall and slang on both builds), `elab`
(Yosys reads both builds and fails on a latch, a combinational loop, an
undriven or a multiply driven net, and `syn/port_paths.py` fails on any
path from an input port of `sj_top` to an output port that passes no flop),
`unit-paths` (the same path check on every layout entry of `make pnr`, read
from the RTL with its parameters),
`mutants-check` (every row of the mutant table still finds its old text on
its line), `formal` (every default task, which leaves out the top-level order tasks, see the known
issues), `coverage` and `mutants`. `coverage` builds every unit testbench and the top-level builds
once, with line and user coverage, and runs the 17 unit tests and the 107
top-level tests of `dv/top/tests.mk` on fixed seeds with assertions on.
That one run is both the test result and the coverage result, and it fails
on a failing test, when lines or branches of `rtl/` fall below 90%, or when
a cover point of the test plan is never hit.
`mutants` applies each deliberate test bug of `dv/mutants/mutants.tsv` to a
copy of the design and rebuilds only the testbench its test needs, built
like the coverage run so that the compiler cache (`ccache`, when installed)
serves every file the change does not touch. `make
test` runs the same tests on builds without coverage, `make soak` runs the
random soak test on more seeds for longer, and `make formal` runs the
SymbiYosys proofs in `formal/`. Outside CI, `make synth` synthesizes and
times both builds, `make gate` runs a build's synthesized netlist
(`GATE_BUILD`, small unless set) through a reset from unknown state and a
short top-level test in Icarus, and `make pnr` lays out the units, all with
the OpenROAD flow's ASAP7 platform in `FLOW_HOME`.

The flow needs Verilator 5, slang, Yosys with read_slang, SymbiYosys with
yices and bitwuzla, Verible (`verible-verilog-format`), and OpenSSL's
libcrypto (`libssl-dev`). `.ci/run` installs the Debian packages
(with `ccache`) and calls `make ci`. Builds, tests and mutants run `nproc` at a time.
Verilator's `_Slow` files (constructors and initial values) are compiled at
-O0 and the rest at -O1 (`COPT`), which roughly halves a top-level build
without slowing the tests.

The mutant table lists deliberate test bugs. They are applied to copies of
the design only, never to the product, and a mutant counts as killed when its
test fails, an assertion fires or the testbench's cycle watchdog stops it.
