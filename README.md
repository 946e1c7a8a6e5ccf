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
| Throughput, large build, 64 streams, 512 B MRRS, 128 B completions, round trip 300 to 900 cycles, completions offered at 0.85 beats a cycle, 200,000 cycles | at least 0.84 full beats a cycle | 0.8500 | `make tb_throughput_large` |
| The same with MRRS 128, every aligned read one output beat | at least 0.84 full beats a cycle | 0.7056: missed | `make tb_throughput_mrrs128_large` |
| Latency, last completion beat to first output beat, read at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds, aligned and unaligned starts | `make tb_latency_large tb_latency_small` |
| Latency under load (no target) | none | large: mean 17.2, worst 22 cycles; small: mean 28.2, worst 40 cycles | `make tb_latency_large tb_latency_small` |
| Latency of another stream's read during an abort sweep (256 reads large, 64 small) and during a function reset of 64 reads | at most 16 cycles | 16 cycles on both builds in both cases; the sweeps end within 306 cycles (large) and 101 (small) | `make tb_sweep_latency_large tb_sweep_latency_small` |
| Buffer returned after a function reset with 64 reads outstanding | within 1,000 cycles | 85 cycles on both builds | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a function reset, against an equal window before | within 5 % | worst stream 1.1 % (large), 2.5 % (small), over 16,000 cycles each side | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a quota change and a function reset, paced credits | within 5 % | quota change 0.13 % (large), 0.09 % (small); reset 0.12 % (large), 0.10 % (small) | `make tb_live_change_rate_large tb_live_change_rate_small` |
| Buffer back under a shrunk quota under full load | within 1,000 cycles | 1,218 cycles (large), 1,316 cycles (small): missed | `make tb_quota_shrink_large tb_quota_shrink_small` |
| Function shares of a saturated output, weights 1, 2, 4, 8, then changed under traffic, then a stream out of credit | within 2 quanta of the function's share over the window, as the specification states | every function within 9.7 beats of its share (large) and 7.7 (small), against limits of 16 to 128 | `make tb_drr_weights_large tb_drr_weights_small` |
| Read issue, every stream on one function, one-beat reads (splitter alone) | 1 read a cycle | 1.000 on both builds | `make unit_splitter unit_splitter_small` |
| Read issue, one stream of 512 B single-read descriptors | 1 read every 2 cycles | 0.500 on both builds | `make tb_split_rate_single_large tb_split_rate_single_small` |
| Grants to one stream of done one-beat reads | 1 a cycle | 1.000 output beats a cycle on both builds | `make tb_grant_rate_single_large tb_grant_rate_single_small` |
| Grants across 64 streams (16 small) of done one-beat reads, banks always granting | 1 a cycle | 1.000 on every build | `make unit_release unit_release_small` |
| Read issue at the top level, every stream on one function, one-beat reads, completions after 40 to 80 cycles | 1 read a cycle | large 0.988 requested and 0.972 leaving; small 0.972: missed | `make tb_split_rate_func_large tb_split_rate_func_small` |
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 32 ps to spare, 604,381 cells, 121 macros | `make synth` |
| Clock, large build whole, under ideal clocks on unbuffered nets | 575 MHz (1,739 ps) | worst slack -229 ps: missed | `make synth` |
| Layout, each large-build unit and the small build whole, 575 MHz at the slow and fast corners, every net routed, no router DRC violation | every run passes | 13 of 15 units pass, laid out before the last changes to the checker, splitter, release sequencer and writer; `gfr_cpl_check` and `gfr_buffer` not laid out; the small build whole fails with 406 DRC violations (laid out before the macro pin settings): missed | `make pnr UNIT=name`, `make pnr BUILD=1` |
| Equivalence of each routed netlist with its RTL | proved | proved for every routed netlist (13 units and the small build) | `make equiv`, a step of `make pnr` |
| Synthesized small-build netlist: smoke and random tests, and every control output known after reset from X | pass | pass | `make gls` |
| Line and branch coverage over `rtl/`, macro models excluded | at least 90 % each | lines 99.7 %, branches 99.0 % | `make coverage` |
| Cover points of the verification plan | every point hit | 34 of 35 hit; the report-queue hold is not reached (known issues) | `make coverage` |
| Mutants | every mutant killed, at most two waived | 28 of 29 killed, M07 waived | `make mutants` |
| `make ci` time | within 30 minutes on 8 cores, well within 120 on 2 | 35 minutes on 6 cores and 72 minutes on 2 cores, each run sharing the machine with the other | `.ci/run` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
synthesis and timing document lists the worst paths under ideal clocks with their fixes, the
layout runs with each figure, and the netlist simulation.

## Known issues

- Layout is not complete. With the macro pin settings now in `pnr/`, 13 of the 15 large-build
  units pass `make pnr UNIT=name` (12 laid out with those settings and `gfr_buf_alloc` with the
  first ones). `gfr_cpl_check` and `gfr_buffer` have not been laid out, and the small build whole
  was laid out only with the first settings, where it failed on 406 router DRC violations at the
  macro pins. These runs were made before the last changes to the checker's event path, the
  splitter's flush limit, the release sequencer's pick and the writer, so their figures predate
  them. The equivalence proof of the top runs with the control rule off, so glitches on its clears
  are not checked.
- The large build meets the clock only by the synthesis estimate of the layout. Under ideal clocks
  its worst slack is -229 ps, on three paths named with their fixes in the synthesis and timing
  document: the splitter's step of the pre-cut read of the P1 stream into every stream's
  register, the cut queue head into the tag manager's slot bits and the in-flight block counts,
  and `rd_req_ready` into the release list's counts. The four paths named before are fixed.
- With every stream busy on one-beat reads the top level issues 0.988 reads a cycle and sends
  0.972 output beats a cycle on the large build, and 0.972 on the small one, against one
  (`tb_split_rate_func_large`, `tb_split_rate_func_small`, listed in `dv/known_failures.txt`). The
  start beat of each read raised them from 0.787 and 0.50. The rest is lost to bank conflicts
  between egress reads and writes. This is the first attempt at the figure.
- With MRRS 128 under the throughput test's conditions the output reaches 0.7056 beats a cycle
  against 0.84 (`tb_throughput_mrrs128_large`, listed). About 500 of the 512 tags are in flight,
  each held about 700 cycles, so at the 600-cycle mean round trip the tag count bounds the rate
  whatever the bank rule. By the same count the 512 blocks bound one-beat reads near 0.85 a cycle
  (design review row DR-32).
- A quota shrink under full load returns the function's buffer in 1,218 cycles (large) and 1,316
  cycles (small), against 1,000 (`tb_quota_shrink_large`, `tb_quota_shrink_small`, listed). The
  commit waits 48 cycles for the reads already picked, and the last completion arrives about
  1,045 cycles after the write, because the reads in flight at the write need a round trip of up
  to 900 cycles. Two attempts have not brought the figure under the target.
- Formal proofs are partial (`make formal`, Formal proofs document). Fully proved: ownership and
  queue bound of the free pools (one 8-entry pool) and the bank write-queue bound, by k-induction.
  At the top, on the formal build, the tag, ready and pool-release properties hold to a bounded
  depth of 40 cycles only, which reaches no expiry, reissue or buffer write. The byte-once check
  at the top is vacuous at that depth, the release sequencer's ordering and beat-count proofs are
  undecided by PDR in their time limit, and its grant bound fails in a bounded run whose harness
  allows zero-beat reads back to back, which the splitter never sends; all four are listed in
  `dv/known_failures.txt`. Reserved space covering what a read can still receive has no proof.
- Mutant M07 survives every test, including the new share test, and is waived (see
  `dv/known_failures.txt`). M28 left the mutant table because its line was rewritten when reads
  were given a start beat. The other 28 rows are killed by their tests.
- The checker's unit test reaches its same-tag race (an expiry in the cycle of its tag's last late
  completion) only one to four times a run, so another seed could miss it.
- With only two streams ready and each turn a single grant, the one-rotation release pick leaves
  one cycle in three without a grant. The grant-rate tests, with more streams ready, reach one a
  cycle.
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
- The cover point of the writer's report-queue hold is no longer reached by any test, since event
  items take only report slots that no completion needs (largest queue seen 40 entries, against a
  hold level of 47). It is listed in `dv/known_failures.txt` as `cover_c_report_hold`.
- `make ci` took 35 minutes on 6 cores (`taskset`) while a 2-core run and other builds shared the
  machine, against an aim of 30 on 8 cores. The 2-core run (two jobs) took 72 minutes, within the
  120-minute limit. Both runs were made on the commits before the last fixes to the tests and
  lint named in this list, which do not change the run time.
- The small build's test of a function reset during an output read fails
  (`tb_func_reset_egress_small`, listed): the reset is done 665 cycles after its write, and about
  230 completions of the function that arrive after the write are accepted instead of being
  discarded as late. The test passed before the start-beat placement and the later changes were
  merged. The cause has not been found, so it is not known whether a completion can reach a block
  after the function's free.

