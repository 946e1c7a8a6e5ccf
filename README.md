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
  and CA with error offsets, and poison, with counters, captures and interrupts.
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

Release 1.0 is not yet marked. Its final RTL has passed the release checks:

- layout of the small build whole and of each of the 15 units of the large build at 575 MHz, at
  the slow and fast corners, with every net routed and no router DRC violation (`make pnr`);
- equivalence of every routed netlist with its RTL (`make equiv`, a step of `make pnr`);
- simulation of the small build's synthesized netlist, and every control output known after a
  reset from X (`make gls`).

Every feature listed above runs in top-level tests on both builds, and no data corruption or hang
is known. The release is held because the large build's `random_live` test fails on one completion
counter, with its cause not yet found (see Known issues). The targets that the design misses, the
large build's clock under ideal clocks, the output rate with MRRS 128 and the buffer return after
a quota shrink, are named with their best figures under Known issues, as are the formal proofs
that are bounded or not proved and the time of `make ci` on 8 cores, which is not yet measured. The measured results below come from the
last run of each make target.

## Running the tests

```
make ci
```

runs, in this order: lint (Verilator -Wall and slang on each build), the elaboration check of
synthesis (no latch, loop, undriven or multiply driven net), the unit and top-level tests, the
coverage judgement of the counts that the tests left, the formal proofs and the mutants. `.ci/run`
installs what is missing and runs the same command. Other targets: `make lint`, `make elab`,
`make test`, `make coverage`, `make formal`, `make mutants`, `make model` (the Murphi models,
outside CI), and outside CI `make synth`, `make synth-unit UNIT=name`, `make gls` (the small
build's netlist in simulation), `make pnr` and `make equiv` (layout and equivalence).

The top-level tests run on the large and small builds, except the two throughput tests (large
only) and the report-queue test (small only). The function reset and stream abort storms mix
resets, aborts, `HALT_CLEAR` writes, expiries, reissues and withheld credits at random moments
under random traffic, judged byte for byte by the reference model. A probe bound into the
top-level builds prints where output cycles go when a test is run with `+perf=N` (see the
verification plan). The smoke test also runs on the formal
configuration (8 tags, 2 streams), and smoke, random and random_live (small) also run in the
second simulator with the formal property modules bound in.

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
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 73 ps to spare, 608,043 cells, 121 macros | `make synth` |
| Clock, large build whole, under ideal clocks on unbuffered nets | 575 MHz (1,739 ps) | worst slack -860 ps, every listed endpoint on the scoreboard's decodes of the issue broadcast's slot: missed | `make synth` |
| Layout, each large-build unit and the small build whole, 575 MHz at the slow and fast corners, every net routed, no router DRC violation | every run passes | every run passes on the final RTL: the small build whole and each of the 15 units (`gfr_req_splitter` with a setup repair margin of 20 ps); figures per run in the synthesis and timing document | `make pnr UNIT=name`, `make pnr BUILD=1` |
| Equivalence of each routed netlist with its RTL | proved | proved for every routed netlist (15 units and the small build) | `make equiv`, a step of `make pnr` |
| Synthesized small-build netlist: smoke and random tests, and every control output known after reset from X | pass | pass (5 of 5 checks) | `make gls` |
| Line and branch coverage over `rtl/`, macro models excluded | at least 90 % each | lines 99.7 %, branches 99.1 % | `make coverage` |
| Cover points of the verification plan | every point hit | 34 of 35 hit; the report-queue hold is not reached (known issues) | `make coverage` |
| Mutants | every mutant killed, at most two waived | 28 of 29 killed, M07 waived | `make mutants` |
| Formal proofs on the formal build | every property proved | 25 checks pass (full proofs and bounded runs, see known issues), 3 of byte order and byte-once not proved | `make formal` |
| `make ci` time | within 30 minutes on 8 cores and 90 on 2 | 56 minutes on 2 cores (`.ci/run` under `taskset -c 0,1`, clean clone, empty HOME, commit of 2026-12-21); 8 cores not yet measured on an idle machine | `.ci/run` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
synthesis and timing document lists the worst paths under ideal clocks with their fixes, the
layout runs with each figure, and the netlist simulation.

## Known issues

- The large build is laid out unit by unit, as planned, and not whole. Under ideal clocks its
  synthesis shows -860 ps, and every endpoint listed is a bit of the scoreboard's per-slot state
  decoded from the slot field of the issue broadcast, one register that feeds every unit that
  takes the broadcast and three 512-way decodes in the scoreboard. The synthesis estimate of the
  layout, which buffers that net, meets the clock with 73 ps to spare, but no layout run holds the
  net whole. The scoreboard's function write was moved a cycle later to take one of the three
  decodes off it (-827 ps before, with 17 ps by the estimate). This is the second attempt at the
  figure.
- `gfr_req_splitter` meets setup at the slow corner in layout only with a setup repair margin of
  20 ps in `pnr/config.mk`. Without it the path from its `func_cfg` port through the P1 pick
  missed by 5.7 ps, under the unit's input budget of 30 % of the period. In the whole design
  `func_cfg` comes from registers.
- The fast-corner hold slack of the small build's layout is 3.5 ps, the thinnest of every run,
  and the macro placer does not keep the 2 um halo between macros (two `gfr_cpl_check` macros
  stand 0.28 um apart). Every run still routes with no violation.
- The equivalence proofs take X values in the reference as don't-care. Two of them report one
  such value each, an index in `gfr_buf_writer` and a constant in the small build's top, and both
  proofs pass. The proof of the top also runs with the control rule off, so glitches on its clears
  are not checked.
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
  be accepted), and, of reserved space, only that an accepted completion writes inside its read
  in the checker's verdict stage. The tag proof rests on nine link rules between the two units,
  which are checked to depth 40 at the top and in the second simulator's tests. The grant bound
  (a done head with credit is granted within 14 cycles) holds to a bounded depth of 20 on the
  release sequencer, and its concurrent form asserts the same 14 cycles on the large build, where
  a longer wait is legitimate with more streams contending. Not proved: byte order and byte-once
  at the top (vacuous at depth 40), the release sequencer's ordering and beat count (PDR
  undecided in 240 s), the splitter's block reservation and the writer's placement of bytes. The
  three P1 checks are listed in `dv/known_failures.txt`.
- Mutant M07 survives every test, including the share test, and is waived (see
  `dv/known_failures.txt`). The other 28 rows are killed by their tests.
- The cover point of the writer's report-queue hold is not reached by any test, since event items
  take only report slots that no completion needs (largest queue seen 40 entries, against a hold
  level of 47). It is listed as `cover_c_report_hold`.
- No test reaches the hang that the function reset fixes of this release remove (design review
  DR-35: a function in reset holding the blocks that another function's read waits for), and no
  cover point shows a queued read of a reset function dropped after the free step.
- The reset and abort storms pass on one seed per build. Their resets mostly end before the
  test's first status read, so they bound the buffer return but do not check the busy window.
  In the reference model a stream that owes its null beat is enabled again once the output stage
  takes the beat, a few cycles before it leaves the port, so the storms feed no such stream and
  the specification's cause-6 rule for it is not checked. The abort check lets a read that had
  all its data be marked abort from any offset, and is exact only for descriptors accepted after
  the halt was read.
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
- `make ci` has not been timed on 8 cores since the testbench builds were reworked, because the
  machine was shared. On 2 cores it took 56 minutes from a clean clone (lint 26 s, elab 2 s, test
  2,919 s, coverage 4 s, formal 329 s, mutants 55 s), on the commit of 2026-12-21 before the list
  of large-build lines was added, so its coverage step failed on the missing list. Before the
  rework the large build's testbench alone took 37 minutes to build on 8 cores.
- The large build's `random_live` fails at its final counter check (`tb_random_live_large`, listed
  in `dv/known_failures.txt`): the totals bank counts one completion more as unexpected and one
  fewer as mis-sized than the testbench expects. Every output byte matched the reference model. The
  test passed before the function reset fixes of this round, which free a reset function's tags
  sooner, and it is not yet known whether the engine or the testbench classifies that completion
  wrongly. The release is held until the cause is found.
