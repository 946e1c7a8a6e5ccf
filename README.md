# Guardafui-ROB

Guardafui-ROB is a PCIe read-completion reassembly engine written in SystemVerilog. It takes
descriptors on an AXI4-Stream port, cuts them into reads at the maximum read request size, sends
the reads to the PCIe controller's transaction layer, checks the completions that come back in
any order, writes them into a tag-indexed reorder buffer and releases every stream's bytes in
descriptor order on one AXI4-Stream output, with per-stream consumer credits, for up to 16
tenant functions.

```
                 +-------------+   +--------------+   read requests
 descriptors --->| desc_intake |-->| req_splitter |--------------------> controller
   (AXI4-S)      +-------------+   +--------------+
                    |  slot return     |  tag_mgr   buf_alloc   timeout
                    v                  v  (tags)    (blocks)    (wheel)
                                    issue broadcast
 completions --->+-----------+   +------------+   +---------+   +------------+
   (header+data) | cpl_check |-->| buf_writer |-->| buffer  |   | scoreboard |
                 +-----------+   +------------+   | 4 banks |   +------------+
                                        |         +---------+         |
                                        +--- reports ---------------->|
                                                       |  done        v
 credits ------------------------------------> +-------------+   +--------+
                                               | release_seq |-->| egress |---> streams
                                               +-------------+   +--------+    (AXI4-S, TDEST)
 AXI4-Lite <---> regs, stats, irq, reconfig                                  interrupts
```

## Features

- Two builds from one configuration struct: large (1024-bit data, 512 tags, 128 KiB buffer, 64
  streams, 16 functions) and small (256-bit data, 128 tags, 32 KiB, 16 streams, 4 functions).
- Cuts at MRRS-aligned addresses and at the descriptor end, at any byte alignment, so no read
  crosses 4 KiB. Reserves slot, tag, buffer blocks and NP credit before issue, under per-function
  tag and block quotas and per-stream block limits.
- Completion checks for unexpected, wrong-requester, mis-sized and out-of-order completions, UR
  and CA with error offsets, and poison, with counters, captures and interrupts. A malformed late
  completion never shortens the quarantine of its tag.
- Rotation of completion data by lower address, carry merge of bus beats and lane-masked writes
  into a banked buffer of ASAP7 SRAM macros, with a write queue per bank. Each read is placed at a
  start beat inside its blocks, so reads of one bus beat spread over every bank. An output read
  keeps its bank against a write that can wait, and the output sends a one-beat read of another
  stream while its head waits for a bank.
- In-order release per stream by deficit round-robin weighted per function, in one rotation over
  every stream, grants from one beat up, and TKEEP, TLAST and error codes in TUSER on the output.
- A timer wheel with per-function timeouts, reissue under a new tag, and quarantine of old tags
  until their bytes are accounted for.
- Stream abort: the stream's reads end with the abort code from their received offset, queued and
  new descriptors leave as zero-filled, abort-marked bytes through at most two flush reads, and
  `HALT_CLEAR` acts once no read from before the abort is left. The sweep that ends the reads
  takes only report slots that no completion needs, so other streams keep their latency.
- Function reset under traffic: the function's reads are cancelled or quarantined, its buffer,
  slots and tags are freed in one cycle once its writes and grants are finished, and each of its
  streams that was part way through a descriptor is closed by one null beat against one credit.
  The reset waits for nothing that only other functions' traffic can end: a read collecting
  blocks stops, and the function's reads still queued in the splitter are dropped at its head.
- Live reconfiguration through shadow registers committed at a safe point.

The documents are in `doc/`: the interface specification (ports, registers, errors and every
rule that verification needs), the architecture as built, synthesis, timing and layout, the
design review, the verification plan and the formal proofs. The register header for software is
`include/gfr_regs.h`, and the Murphi models are in `doc/model/`. Which tool runs each step, and
the versions, are listed in `tools/README.rst`.

## Release 1.0

Release 1.0 is not marked. Every feature listed above runs in top-level tests on both builds, but
the release is held by these:

- A function reset can leave its active tags accepting completions for up to about 230 cycles
  after the reset write, while the reset waits for the splitter to drain before it sends the
  reset event through the checker (see Known issues). The writes land in the function's own
  blocks before they are freed, so no other tenant's data is touched, but the counters and the
  reset's timing disagree with the interface specification.
- Under the port budgets between units, `gfr_buffer` and `gfr_req_splitter` miss the clock (see
  Known issues).
- The small build's layout and netlist simulation were last run on RTL before this round's
  changes to the splitter, scoreboard, release sequencer, egress and checker.

## Running the tests

```
make ci
```

runs, in this order: lint (Verilator -Wall and slang on each build), the elaboration check of
synthesis (no latch, loop, undriven or multiply driven net), the unit and top-level tests, the
coverage judgement of the counts that the tests left, the formal proofs and the mutants. `.ci/run`
installs what is missing and runs the same command. Other targets: `make lint`, `make elab`,
`make test`, `make coverage`, `make formal`, `make mutants`, `make model` (the Murphi models,
outside CI), and outside CI `make regress` (the random and stress tests over ten further seeds),
`make formal-full` (the proofs too deep for CI), `make coverage-large-only`, `make synth`,
`make synth-unit UNIT=name`, `make gls` (the small build's netlist in simulation), `make pnr` and
`make equiv` (layout and equivalence).

Each top-level testbench is built once per build and shared by its tests, and its generated C++
is compiled as separate files on every core. The small, formal and unit builds count lines and
branches. The large build counts cover points only, and `make coverage-large-only` lists the lines
and branches that only the large build's tests reach (none, on its last run). The tests start
longest first.

The top-level tests run on the large and small builds, except the two throughput tests (large
only) and the report-queue test (small only). Every top-level test fails a read that expires
although its completions were all sent well before its deadline. The function reset and stream
abort storms mix resets, aborts, `HALT_CLEAR` writes, expiries, reissues and withheld credits at
random moments under random traffic, judged byte for byte by the reference model, and compare the
model's view of a reset still in progress at a status read. A probe bound into the top-level
builds prints where output cycles go when a test is run with `+perf=N` (see the verification
plan). The smoke test also runs on the formal configuration (8 tags, 2 streams), and smoke, random
and random_live (small) also run in the second simulator with the formal property modules bound
in.

## Measured results

Each figure comes from the last run of the make target named beside it. Targets are those of the
requirements or, where the requirements give none, of the architecture's budgets.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, large build, 64 streams, 512 B MRRS, 128 B completions, round trip 300 to 900 cycles, completions offered at 0.85 beats a cycle, 200,000 cycles | at least 0.84 full beats a cycle | 0.8502 | `make tb_throughput_large` |
| The same with MRRS 128, every aligned read one output beat | at least 0.84 full beats a cycle | 0.7063: missed | `make tb_throughput_mrrs128_large` |
| Latency, last completion beat to first output beat, read at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds, aligned and unaligned starts | `make tb_latency_large tb_latency_small` |
| Latency under load (no target) | none | large: mean 16.9, worst 20 cycles; small: mean 28.2, worst 36 cycles | `make tb_latency_large tb_latency_small` |
| Latency of another stream's read during an abort sweep (256 reads large, 64 small) and during a function reset of 64 reads | at most 16 cycles | 16 cycles on both builds in both cases; the sweeps end within 306 cycles (large) and 101 (small) | `make tb_sweep_latency_large tb_sweep_latency_small` |
| Buffer returned after a function reset with 64 reads outstanding | within 1,000 cycles | 85 cycles (large), 90 (small) | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Buffer returned after function resets at random moments under random traffic, with expiries, reissues and aborts | within 1,000 cycles | worst 267 cycles (large), 238 (small) | `make tb_func_reset_storm_large tb_func_reset_storm_small` |
| Other streams' egress rate across a function reset, against an equal window before | within 5 % | worst stream 1.1 % (large), 2.0 % (small), over 16,000 cycles each side | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a quota change and a function reset, paced credits | within 5 % | quota change 0.10 % (large), 0.10 % (small); reset 0.03 % (large), 0.10 % (small) | `make tb_live_change_rate_large tb_live_change_rate_small` |
| Buffer back under a shrunk quota under full load | within 1,000 cycles | 1,180 cycles (large), 1,401 cycles (small): missed | `make tb_quota_shrink_large tb_quota_shrink_small` |
| Function shares of a saturated output, weights 1, 2, 4, 8, then changed under traffic, then a stream out of credit | within 2 quanta of the function's share over the window, as the specification states | every function within 9.7 beats of its share (large) and 7.7 (small), against limits of 16 to 128 | `make tb_drr_weights_large tb_drr_weights_small` |
| Read issue, every stream on one function, one-beat reads (splitter alone) | 1 read a cycle | 1.000 on both builds | `make unit_splitter unit_splitter_small` |
| Read issue, one stream of 512 B single-read descriptors | 1 read every 2 cycles | 0.500 on both builds | `make tb_split_rate_single_large tb_split_rate_single_small` |
| Grants to one stream of done one-beat reads | 1 a cycle | 1.000 output beats a cycle on both builds | `make tb_grant_rate_single_large tb_grant_rate_single_small` |
| Grants with only two streams ready, single-grant turns, weights 1:1 and 1:3 | 1 a cycle | 1.000 on every build | `make unit_release_rate unit_release_rate_small` |
| Grants across 64 streams (16 small) of done one-beat reads, banks always granting | 1 a cycle | 1.000 on every build | `make unit_release unit_release_small` |
| Read issue at the top level, every stream on one function, one-beat reads, completions after 40 to 80 cycles | 1 read a cycle (the test fails below 0.99) | large 1.0000 requested and 0.9947 leaving; small 0.9908 and 0.9908 | `make tb_split_rate_func_large tb_split_rate_func_small` |
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 57 ps to spare, 612,291 cells, 121 macros | `make synth` |
| Clock, large build whole, under ideal clocks on unbuffered nets | 575 MHz (1,739 ps) | worst slack -342 ps, on the checker's cancel pick and the splitter's pick: missed | `make synth` |
| Layout of each large-build unit and the small build whole under the port budgets between units, 575 MHz at the slow and fast corners, every net routed, no router DRC violation | every run passes | under the port budgets every run passes except `gfr_buffer` (setup -374 ps at the slow corner, -300 ps at the fast) and `gfr_req_splitter` (-519 ps and -349 ps), both missed and listed; the small build's run was made on RTL before this round's changes; figures per run in the synthesis and timing document | `make pnr UNIT=name`, `make pnr BUILD=1` |
| Equivalence of each routed netlist with its RTL | proved | proved for every routed netlist above | `make equiv`, a step of `make pnr` |
| Synthesized small-build netlist: smoke and random tests, and every control output known after reset from X | pass | pass (5 of 5 checks) on RTL before this round's changes; not run since | `make gls` |
| Line and branch coverage over `rtl/`, macro models excluded, small, formal and unit builds | at least 90 % each | lines 99.7 %, branches 99.1 % | `make coverage` |
| Cover points of the verification plan | every point hit | 34 of 35 hit; the report-queue hold is not reached (known issues) | `make coverage` |
| Mutants | every mutant killed, at most two waived | 29 of 30 killed, M07 waived | `make mutants` |
| Formal proofs on the formal build | every property proved | 35 checks pass, of them full proofs by k-induction and bounded runs at stated depths (see Known issues); the 3 checks of byte order and byte-once are not proved | `make formal` |
| Random and stress tests over ten seeds other than CI's (random, random_init, random_live, func_reset_storm, abort_storm, reset_corners, both builds) | every run passes | 116 of 120 runs passed on the commit of 2026-12-21 before the abort storm's timing fix; every failure is listed under Known issues: missed | `make regress` |
| `make ci` time, clean clone, empty HOME | within 30 minutes on 8 cores, within 90 on 2 | 15.8 minutes on 8 idle cores (commit 3398c8a of 2026-12-21: test 661 s, formal 242 s, mutants 20 s); 41 minutes on 2 cores under `taskset -c 0,1` (commit 28743aa of 2026-12-21, a few commits earlier with the same tests: test 2,071 s, formal 322 s, mutants 45 s) | `.ci/run` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
synthesis and timing document gives the port budgets between units, the synthesis and layout
figures of each unit and build, and the netlist simulation.

## Known issues

- A function reset waits for the splitter to drain before it sends its reset event through the
  checker, and until that event the function's active tags accept completions as usual. On seed
  108 of `func_reset_storm` (small build, before the egress fix of DR-38 changed its course) the
  wait took about 230 cycles, a flush read of the function was issued during it, and 8
  completions that arrived 157 cycles after the reset write were accepted where the specification
  counts them late. The writes land before the free step, in the function's own blocks. The same
  fault makes `tb_abort_storm_large` fail its counter checks of function 12 after a reset
  (CPL_ACCEPTED above and CPL_LATE below the testbench's range), and seeds 106 and 109 of
  `func_reset_storm` (small) fail with CPL_LATE one short. `tb_abort_storm_large` passed before
  its checks were made exact in this round, and is listed in `dv/known_failures.txt`. A fix that
  treats the function's active tags as doomed from the reset write made the CI seed of
  `func_reset_storm` hang, and was not kept.
- `make regress` (120 runs, seeds 101 to 110, both builds) passed 116. Besides the two seeds
  above, seed 103 of `func_reset_storm` (small) fails because it does not reach every reset moment
  it aims at (none with a reissue waiting), and seed 105 of `abort_storm` (large) failed on a
  testbench fault, fixed since (design review DR-39), and now passes. The sweep has not been run
  again on the final commit.
- Under the port budgets between units, the bank handshake is a loop through three units in one
  cycle: the writer's bank write sets the bank's busy flag, the egress turns the busy flags into
  its read request, and the bank's write done follows that request back into the writer's report
  logic. It is about 90 ps longer than one period less the wire allowances, so `gfr_buffer`
  misses in synthesis and layout (`make synth-unit UNIT=gfr_buffer`, `make pnr UNIT=gfr_buffer`).
  A register on the write done would cost a cycle of the idle latency, which has none to spare.
  `gfr_req_splitter` misses by 212 ps in synthesis on its tag, slot and block take valids, which
  follow the quiesce and halt flags in the same cycle (`make synth-unit UNIT=gfr_req_splitter`).
  Two budget splits were tried.
- The large build is laid out unit by unit, as planned, and not whole. Under ideal clocks its
  synthesis shows -342 ps, from the checker's cancel pick into its cancel function RAM, from the
  function and stream settings registers into the splitter's pick stage (-232 ps) and from the
  checker's event tag into its context RAM (-199 ps). The synthesis estimate of the layout, which
  buffers these nets, meets the clock with 57 ps to spare. The issue broadcast, which set the
  earlier figure of -860 ps, now has one register copy for each unit that takes it, and the
  scoreboard decodes its slot a cycle later from a register of its own. The egress still decodes
  the slot of its copy into its per-slot done bits in the issue cycle. This is the third attempt
  at the figure. The whole-design run predates the checker's late-completion rule, which took the
  checker's verdict-stage quarantine end from 125 ps to 7 ps of slack under ideal clocks
  (`make synth-unit UNIT=gfr_cpl_check`).
- The interface specification lets an exact duplicate of a well-formed completion for a
  quarantined tag count twice against the tag's expected bytes, so such a duplicate can end a
  quarantine early. The engine relies on the completer never sending a completion twice.
- The small build's layout, equivalence proof and netlist simulation were run on RTL before the
  issue broadcast copies, the unit splits, the checker's late-completion rule and the egress fix of
  function resets.
- The fast-corner hold slack of the small build's layout was 13 ps in its last run, and the macro
  placer does not keep the 2 um halo between macros. Every run still routes with no violation.
- The equivalence proofs take X values in the reference as don't-care. The proof of the top also
  runs with the control rule off, so glitches on its clears are not checked. The split of the
  release sequencer and the egress into smaller units was checked by synthesizing the old and new
  RTL to the same netlist and by the unit and top-level tests. An RTL-to-RTL equivalence run ran
  out of its budget, and the routed netlists of both units are proved equal to the new RTL.
- With every stream busy on one-beat reads the top level requests 1.0000 reads a cycle and sends
  0.9947 output beats a cycle on the large build, and 0.9908 on the small one. The test passes
  above 0.99, but the output is under one a cycle. The rest is lost when a bank already holds two
  writes, a third arrives, and no one-beat read of another stream is queued behind the head. A
  deeper write queue per bank would be needed. This was the second attempt at the figure.
- With MRRS 128 under the throughput test's conditions the output reaches 0.7063 beats a cycle
  against 0.84 (`tb_throughput_mrrs128_large`, listed in `dv/known_failures.txt`). About 500 of
  the 512 tags are in flight, each held about 700 cycles, so at the 600-cycle mean round trip the
  tag count bounds the rate whatever the bank rule (design review row DR-32).
- A quota shrink under full load returns the function's buffer in 1,180 cycles (large) and 1,401
  cycles (small), against 1,000 (`tb_quota_shrink_large`, `tb_quota_shrink_small`, listed). The
  commit waits for the reads already picked, and the reads in flight at the write need a round
  trip of up to 900 cycles. Two attempts have not brought the figure under the target.
- Formal proofs are partial (`make formal`, Formal proofs document). Full proofs by k-induction:
  ownership and queue bound of the free pools, the bank write-queue bound, the tag lifecycle on
  the tag manager and the checker's tag table (no tag issued again while a completion for it can
  be accepted), that an accepted completion writes inside its read in the checker's verdict
  stage, and that the completion ready stays high once initialization ends. The tag proof rests
  on nine link rules between the two units, which are checked to depth 40 at the top and in the
  second simulator's tests. The grant bound (a done head with credit is granted within 14 cycles)
  holds to a bounded depth of 20 on the release sequencer. The splitter's cuts (each descriptor's
  bytes once and in order, no read across an MRRS or 4 KiB boundary) and its block reservation
  hold to a bounded depth of 19, where the first descriptor of two reads ends at step 18; PDR on
  the splitter was stopped undecided after 35 minutes. Outside CI, `make formal-full` checks a
  reissue's request to depth 26 and the symbolic byte at the top to depth 53 (it first leaves at
  step 52); the splitter's full 64-bit request address holds only to depth 18, one short of the
  first cut, so it checks nothing. Not proved: byte order and byte-once by parts (the writer's
  placement of bytes, the release sequencer's ordering and beat count, where PDR is undecided in
  240 s, and the egress), and byte-once at the top in CI (vacuous at depth 40). The three P1
  checks are listed in `dv/known_failures.txt`. Their composition is written out in the Formal
  proofs document.
- Mutant M07 survives every test, including the share test, and is waived (see
  `dv/known_failures.txt`). The other 29 rows are killed by their tests.
- The cover point of the writer's report-queue hold is not reached by any test, since event items
  take only report slots that no completion needs (largest queue seen 40 entries, against a hold
  level of 47). It is listed as `cover_c_report_hold`.
- No test reaches the hang that DR-35 removes (a function in reset holding the blocks that another
  function's read waits for), and no cover point shows a queued read of a reset function dropped
  after the free step. `func_reset_storm` does not reach every reset moment it aims at on every
  seed (on some seeds none with a reissue waiting).
- The interface specification does not say at which port event the output stage has taken a null
  beat (so the storms do not feed a stream between that and the beat leaving the port), nor at
  which cycle a read's received offset is taken for the abort code (the abort check allows any
  offset received within 64 cycles before the stream's earliest possible abort).
- The checker's unit test reaches its same-tag race (an expiry in the cycle of its tag's last late
  completion) only one to four times a run, so another seed could miss it.
- While an abort or reset sweep runs under continuous completions, a sweep item is forced into a
  report slot after 8 cycles without a free one, and that can delay the reports behind it by one
  cycle.
- The release sequencer keeps four reads of every stream in flops for one grant a cycle, which
  doubled its size (`make synth-unit UNIT=gfr_release_seq`).
- The idle latency meets its target of 16 cycles with no slack.
- `random_live` runs in the second simulator on the small build only, because the large build
  runs there at about 200 cycles a second. The netlist simulation runs the C++ testbench in the
  second simulator's Verilator-compatible build, because Verilator's own build of the netlist did
  not finish in 40 minutes.
- The specification gives no minimum length for the hardware reset; the netlist reset check holds
  it for 16 cycles.
