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
  tag and block quotas and per-stream block limits. A read waiting for its reissue's tag counts
  against its quota, and a function or stream whose block quota or limit is below one read takes
  one read at a time. Tags, slots and blocks are prefetched two deep, and reads leave through a
  two-entry request skid, so no decision waits on a pool or on the controller's ready. A read's
  deadline starts when the controller accepts it.
- Completion checks for unexpected, wrong-requester, mis-sized and out-of-order completions, UR
  and CA with error offsets, and poison, with counters, captures and interrupts. A late
  completion shortens the quarantine of its tag only if it passes the late checks of the interface
  specification. A malformed one fails them, unless its byte count is too large by a multiple of
  128 and its lower address is the true one.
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
  `HALT_CLEAR` acts once no read from before the abort is left. The sweep ends at least one read
  in every 9 cycles, also under a completion beat in every cycle, and its ends take nothing from
  the completions' reports, function resets or expiries, so other streams keep their latency.
- Function reset under traffic: the function's reads are cancelled or quarantined, its buffer,
  slots and tags are freed in one cycle once its writes and grants are finished, and each of its
  streams that was part way through a descriptor is closed by one null beat against one credit.
  The function's tags stop accepting completions a few cycles after the reset write, whatever
  the splitter still holds, and a read of the function already in the request skid is sent and
  ended at issue. The reset waits for nothing that only other functions' traffic can end: a read
  collecting blocks stops, and the function's reads still queued in the splitter are dropped at
  its head.
- Live reconfiguration through shadow registers committed at a safe point.
- T10 protection-information guard check, chosen per descriptor with 512- or 4,096-byte
  intervals: the CRC-16 of each block is tested as it leaves, with no added latency and no held
  beat, and a failure sets TUSER bit 11 on the beat with the block's PI field and is counted,
  captured and raised as an interrupt. Blocks with the escape tag or with bytes that carry an
  error code are skipped.

The documents are in `doc/`: the interface specification (ports, registers, errors and every
rule that verification needs), the architecture as built, synthesis, timing and layout, the
design review, the verification plan and the formal proofs. The register header for software is
`include/gfr_regs.h`, and the Murphi models are in `doc/model/`. Which tool runs each step, and
the versions, are listed in `tools/README.rst`.

## Release 1.0

Release 1.0 is commit 8f52eb4 ("Mark release 1.0 with its release checks, and bring the measured
results and known issues up to date"). When it was marked, every feature it had ran in top-level
tests on both builds, `make ci` passed with every failure it reported listed, and no data
corruption or hang was known. The figures that missed their targets were the splitter's unit
layout under the port budgets, the output rate at MRRS 128, the buffer return after a quota
shrink and the whole large build under ideal clocks.

Two faults were found in release 1.0 after it was marked, and both are fixed on main. A function
whose block quota, or a stream whose block limit, is below the blocks of one read at its MRRS
stopped forever, with nothing reported (design review row DR-43), and a function could pass its
tag quota while a read waited for its reissue's tag (DR-42). Main also holds the timing cuts, the
prefetch queues and request skid of the splitter, the guard check and the tests and proofs added
since, none of them in a release yet. Faults found at the ports since are also fixed on main: a one-beat read at
an unaligned start took 17 cycles to its first beat, an abort sweep's forced end delayed the
completion reports behind it, a late completion that broke the 64-byte rule shortened its tag's
quarantine, a halted stream's reissue that waited for NP credit or skid room was still sent, a
design assertion fired during function resets, the expiry policy was not clamped, and a descriptor
that met a function reset write was dropped as disabled. Two more are fixed since: a descriptor
whose first read lies inside one host beat at an unaligned offset sent its first beat 17 cycles
after its completion when that read finished after the next one (DR-57), and under an accepted
one-beat completion in every cycle an abort's ends, the function resets and expiries behind them
and probe reads of other streams waited for the first gap in the completions (DR-58, DR-59).
A bank also refused an output read whenever two writes were queued, although no third came, so
with every stream busy on one-beat reads the output lost cycles (DR-60); that is fixed too.
The release checks below were run on the RTL of the release,
and the checks run since are given under Measured results.

| Check | Result | Make target |
| --- | --- | --- |
| Random and stress tests over seeds 101 to 110 on both builds | 120 of 120 runs passed | `make regress` |
| Layout and equivalence of the units whose RTL or port budgets changed (`gfr_req_splitter`, `gfr_buffer`, `gfr_egress`, `gfr_reconfig`, `gfr_cpl_check`, `gfr_release_seq`) | every run routed with no DRC violation and proved equal to its RTL; `gfr_req_splitter` misses setup (listed), the others pass | `make pnr UNIT=name` |
| Layout and equivalence of the small build | routed with no DRC violation, setup met by 173 ps at the slow corner and 476 ps at the fast, hold by 52 and 9.2 ps, proved equal to its RTL | `make pnr BUILD=1` |
| Netlist simulation of the small build | 5 of 5 checks pass | `make gls` |
| Synthesis of the large build whole | the layout estimate meets the clock with 47 ps to spare | `make synth` |

The other units (`gfr_irq`, `gfr_timeout`, `gfr_desc_intake`, `gfr_regs`, `gfr_stats`,
`gfr_tag_mgr`, `gfr_buf_alloc`, `gfr_buf_writer` and `gfr_scoreboard`) have the same RTL as at
their last layout, which passed, and were not laid out again. The port budget of `bwr_done` into
`gfr_buf_writer` was loosened since its run.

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

The top-level tests run on the large and small builds, except the three throughput tests (large
only) and the report-queue test (small only). Every top-level test fails a read that expires
although its completions were all sent well before its deadline, and compares every completion
counter exactly with the classes that the reference model gives the completions it sent. The function reset and stream
abort storms mix resets, aborts, `HALT_CLEAR` writes, expiries, reissues and withheld credits at
random moments under random traffic, judged byte for byte by the reference model, and compare the
model's view of a reset still in progress at a status read, and the function reset storm reaches a
reset written while a reissue waits for NP credit on every seed. The reset window test sends a
reset function's completions at set delays after the write's response, also while a request of
the function is held on the port, and checks which are accepted and which count as late. The
reset corners test returns consumer credits in every cycle of a hardware reset and of
initialization, and checks that only those returned from the cycle in which the readies rise are
counted, in `ST_CREDITS` and in the beats that leave. The reserve tests commit lowered and
raised tag and block quotas, stream limits and MRRS under traffic with dropped and delayed
completions, expiries, reissues and aborts, and check the use registers and every new read at the
request port against the committed values. Another runs a function and a stream whose block quota
and limit are below one read, and another offers a completion beat in every cycle while the
output reads continuously and checks that the completion ready never drops. The skid tests hold
the controller's ready low past two timeouts, reset functions and abort streams while reads wait
in the request skid or ahead of it, fill the skid against the NP limit, and judge every read of a
function near its quotas at the port. The guard tests write extended blocks with correct guards
into host memory, damage chosen data, guard and tag bytes at every PI lane position and both
intervals, mix in poison, UR, CA, aborts and resets, and check the guard bit of every beat and
the counters, capture and interrupt, and the random and storm tests check a fifth of their
descriptors. A probe bound into the top-level builds prints where output cycles go when a test is run with `+perf=N` (see the verification
plan). The smoke test also runs on the formal configuration (8 tags, 2 streams), and smoke, random
and random_live (small) also run in the second simulator with the formal property modules bound
in.

## Measured results

Each figure comes from the last run of the make target named beside it. Targets are those of the
requirements or, where the requirements give none, of the architecture's budgets.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, large build, 64 streams, 512 B MRRS, 128 B completions, round trip 300 to 900 cycles, completions offered at 0.85 beats a cycle, 200,000 cycles | at least 0.84 full beats a cycle | 0.8497 | `make tb_throughput_large` |
| The same with MRRS 128, every aligned read one output beat; the run sends descriptors of 16,384 B at 4 KiB-aligned addresses, with 2,048 beats of consumer credit a stream and 30,000 cycles of warm-up | at least 0.84 full beats a cycle | 0.7046: missed | `make tb_throughput_mrrs128_large` |
| Latency, last completion beat to first output beat, read at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds, aligned and unaligned starts, and over 328 descriptor shapes (large) and 286 (small) of 1 byte to more than a bus beat at offsets across the beat | `make tb_latency_large tb_latency_small tb_latency_shapes_large tb_latency_shapes_small` |
| Latency of a first beat that holds bytes of two or more reads, timed from the completion that finishes the later of them, in every order of the reads' completions | at most 16 cycles | 16 cycles on both builds over 328 shapes (large) and 270 (small) with the first read's completion last, and over every completion order of 1,484 (large) and 1,566 (small) descriptor orders of two to four reads; beats that waited for a later read also 16 at worst | `make tb_latency_late_first_large tb_latency_late_first_small tb_latency_orders_large tb_latency_orders_small` |
| Latency of a one-beat read at its stream's head, credit available, output quiet, beside a read of another stream whose bytes all go into its descriptor's next read and that finishes 6 cycles before to 12 after it | at most 16 cycles | 17 cycles when the timed read finishes 7 cycles after the other (large alone and behind held heads, small behind held heads), 16 at every other offset: missed | `make tb_latency_neighbours_large tb_latency_neighbours_small` |
| Reads of 2 to every stream finishing in consecutive cycles, one completion beat a cycle | first beat within 16 cycles with no other read's beat between (the interface specification's rule); in rounds where no bank read meets a write, no idle output cycle while a read waits at its head more than 16 cycles after its finish (the architecture's budget of one output beat a cycle with no gap) | 16 cycles at worst on both builds; in such rounds 24 of 147 reads (small) and 11 of 91 (large) waited through idle output cycles: missed | `make tb_finish_trains_large tb_finish_trains_small` |
| Latency under load (no target) | none | large: mean 16.4, worst 18 cycles; small: mean 29.2, worst 52 cycles | `make tb_latency_large tb_latency_small` |
| Throughput with every descriptor checked, under the throughput conditions above, descriptors of 16 blocks of 520 B and of 4 blocks of 4,104 B | at least 0.84 full beats a cycle for each | 0.8499 (520 B blocks), 0.8435 (4,104 B blocks) | `make tb_throughput_guard_large` |
| Latency of a checked one-block descriptor at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds at four starts | `make tb_latency_guard_large tb_latency_guard_small` |
| Latency of a checked descriptor under checked load (no target) | none | large: mean 18.4, worst 27 cycles; small: mean 44.9, worst 63 cycles | `make tb_latency_guard_large tb_latency_guard_small` |
| Latency of another stream's read during an abort sweep (256 reads large, 64 small) and during a function reset of 64 reads | at most 16 cycles | 16 cycles on both builds in both cases; the sweeps end within 306 cycles (large) and 101 (small) | `make tb_sweep_latency_large tb_sweep_latency_small` |
| The same with a completion beat in every cycle of the sweeps, completions of one and more beats | at most 16 cycles | 16 cycles over 92 probes inside the sweeps (large) and 46 (small); the sweeps end within 300 cycles (large) and 140 (small) | `make tb_sweep_cpl_latency_large tb_sweep_cpl_latency_small` |
| Abort sweep, function reset, expiry and probe latency under an accepted one-beat completion in every cycle | sweep at most 9 cycles a read, buffer back within 1,000 cycles, expiry at most two ticks late, latency at most 16 cycles | large: sweeps of 128 to 136 reads within 1,290 cycles (bound 1,340), buffer back in 85 cycles, reissue within its bound, probes 16 cycles at worst; small: sweeps within 285 cycles (bound 304), 85 cycles, within its bound, 16 cycles | `make tb_sweep_saturated_large tb_sweep_saturated_small` |
| The same under the input of 512-byte reads in four one-beat completions from seven busy streams, and under one-beat reads that each finish on their completion | as above | sweeps of 31 reads within 356 cycles (bounds 419 and 399, large) and 15 reads within 211 and 156 cycles (bounds 235 and 191, small); buffer back in 84 cycles (37 small with 16 reads); reissue 519 and 601 cycles after its deadline (bounds 704 and 1,088, large) and 150 and 244 (bound 320, small); probes 16 cycles at worst | `make tb_flood_reset_expiry_large tb_flood_reset_expiry_small tb_flood_short_reads_large tb_flood_short_reads_small` |
| Probe latency under completion beats in 99.8 % (large) and 98.9 % (small) of cycles, with runs of one read's completions, rotations over 8 to 32 reads, errors, expiries, aborts and resets | at most 16 cycles | 16 cycles at worst over 36 probes (large) and 66 (small) | `make tb_cpl_flood_orders_large tb_cpl_flood_orders_small` |
| Buffer returned after a function reset with 64 reads outstanding | within 1,000 cycles | 90 cycles (large), 85 (small) | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Buffer returned after function resets at random moments under random traffic, with expiries, reissues and aborts | within 1,000 cycles | worst 285 cycles (large), 240 (small) | `make tb_func_reset_storm_large tb_func_reset_storm_small` |
| Other streams' egress rate across a function reset, against an equal window before | within 5 % | worst stream 1.1 % (large), 2.4 % (small), over 16,000 cycles each side | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a quota change and a function reset, paced credits | within 5 % | quota change 0.03 % (large), 0.10 % (small); reset 0.03 % (large), 0.10 % (small) | `make tb_live_change_rate_large tb_live_change_rate_small` |
| Buffer back under a shrunk quota under full load | within 1,000 cycles | 1,292 cycles (large), 1,403 cycles (small): missed | `make tb_quota_shrink_large tb_quota_shrink_small` |
| Function shares of a saturated output, weights 1, 2, 4, 8, then changed under traffic, then a stream out of credit | within 2 quanta of the function's share over the window, as the specification states | every function within 5.3 beats of its share on both builds, against limits of 16 to 128 | `make tb_drr_weights_large tb_drr_weights_small` |
| Read issue, every stream on one function, one-beat reads (splitter alone) | 1 read a cycle | 1.000 on both builds | `make unit_splitter unit_splitter_small` |
| Read issue, one stream of 512 B single-read descriptors | 1 read every 2 cycles | 0.500 on both builds | `make tb_split_rate_single_large tb_split_rate_single_small` |
| Grants to one stream of done one-beat reads | 1 a cycle | 1.000 output beats a cycle on both builds | `make tb_grant_rate_single_large tb_grant_rate_single_small` |
| Grants with only two streams ready, single-grant turns, weights 1:1 and 1:3 | 1 a cycle | 1.000 on every build | `make unit_release_rate unit_release_rate_small` |
| Grants across 64 streams (16 small) of done one-beat reads, banks always granting | 1 a cycle | 1.000 on every build | `make unit_release unit_release_small` |
| Read issue at the top level, every stream on one function, one-beat reads, completions after 40 to 80 cycles | 1 read a cycle (the test fails below 0.99) | large 1.0000 requested and 0.9992 leaving; small 0.9980 and 0.9975 | `make tb_split_rate_func_large tb_split_rate_func_small` |
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 53 ps to spare, 685,798 cells, 143 macros | `make synth` |
| Clock, large build whole, under ideal clocks on unbuffered nets | 575 MHz (1,739 ps) | worst slack -99.0 ps with the clock uncertainty counted, from the completion port's valid into the timer wheel's output event: missed, no worse than the -100.2 ps listed before, so the run reports `MISS` | `make synth` |
| Layout of each large-build unit and the small build whole under the port budgets between units, with 30 ps of setup and 10 ps of hold uncertainty, a 30 ps skew allowance between unit trees and derated macros, 575 MHz at the slow and fast corners, every net routed, no router DRC violation | every run passes | every run passes on the present RTL; the tightest setup at the slow corner is `gfr_tag_mgr` (+11.2 ps) and the tightest hold `gfr_buf_alloc` (+6.4 ps at the fast corner); the small build has setup +90.5 ps at the slow corner and hold +11.4 ps at the fast; figures per run in the synthesis and timing document | `make pnr UNIT=name`, `make pnr BUILD=1` |
| Equivalence of each routed netlist with its RTL | proved | proved for every routed netlist above | `make equiv`, a step of `make pnr` |
| Synthesized small-build netlist: smoke and random tests, and every control output known after reset from X | pass | pass (5 of 5 checks) on the netlist of the present RTL | `make gls` |
| Line and branch coverage over `rtl/`, macro models excluded, small, formal and unit builds | at least 90 % each | lines 99.4 % (4,674 of 4,703), branches 98.9 % (1,375 of 1,390) | `make coverage` |
| Cover points of the verification plan | every point hit | 55 of 55 hit | `make coverage` |
| Mutants | every mutant killed, at most two waived | 50 of 52 run in CI killed, M07 and M45 waived; M32 to M37 are drawn over the guard check's unit, M38 to M45 over the units of the two report and done lanes and M46 to M53 over the units of the report-lane, bank and pick timing changes | `make mutants` |
| Formal proofs on the formal build | every property proved | 122 of 122 checks pass: full proofs by k-induction and bounded runs at stated depths (see Known issues); of byte order, the writer's placement, the splitter's reservation and read lanes and the release and egress order and framing are proved, the splitter's cut order is proved outside CI (`make formal-full`) and bounded in it, the bytes inside an egress beat and byte-once at the top are bounded | `make formal`, `make formal-full` |
| Random and stress tests over seeds other than CI's | every run passes | on the present RTL, seeds 701 to 703 of `random`, `random_init`, `random_live`, `func_reset_storm`, `abort_storm`, `reset_corners`, `reset_traffic_asserts`, `late_short_copy`, `sweep_cpl_latency`, `sweep_saturated`, `flood_reset_expiry`, `flood_short_reads` and `cpl_flood_orders` on both builds: 77 of 78 runs passed. `cpl_flood_orders` large at seed 703 fails: a one-completion read at its stream's head, with credit and the output quiet, sent its first beat 18 cycles after its completion, 7 cycles after a read of another stream of 30 bytes that ends at a bus-beat boundary finished, the case of DR-62. Seeds 617, 657 and 683 of `cpl_flood_orders` small, found in a sweep of seeds 603 to 700 on an earlier integration of this RTL, fail the same way on the present RTL (17 cycles). A full sweep of ten seeds has not been run on the present RTL | `make regress REGRESS_SEEDS=... REGRESS_TESTS=...` |
| `make ci` time, clean clone, empty HOME | within 30 minutes on 8 cores, within 90 on 2 | 9.1 minutes on 8 cores (commit ffa5a85, whose later commits change documents only: lint 11 s, elab 0 s, test 336 s, coverage 2 s, formal 177 s, mutants 16 s; exit status 0, 486 passed, 9 failed, all listed), on a free machine; 25.2 minutes on 2 cores (the same commit, held to two cores with `taskset -c 0,1`: lint 12 s, elab 1 s, test 1,140 s, coverage 2 s, formal 323 s, mutants 33 s; exit status 0, 486 passed, 9 failed) | `.ci/run` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
synthesis and timing document gives the port budgets between units, the synthesis and layout
figures of each unit and build, and the netlist simulation.

## Known issues

- The large build is laid out unit by unit, as planned, and not whole. Under ideal clocks its
  synthesis shows -99.0 ps with the 30 ps of clock uncertainty counted (`make synth`), from the
  completion port's valid, which is timed from the ideal edge and fans out to about 300 loads on
  its way through the checker's accept into the timer wheel's output event. The figure listed
  before was -100.2 ps, and `make synth` fails below it. Paths of units that did not change move
  by tens of picoseconds between runs, and by up to about 200 ps on nets of high fan-out that
  synthesis leaves unbuffered for layout, so a small change anywhere can take the figure past
  -100 ps again. Four attempts at the figure have been made. The first two rewrote the round-robin
  arbiter as prefix ORs from a registered turn mask, cut the checker's picks, the release turn and
  the splitter's pick, and selected the guard state a cycle ahead. The third split the report
  lanes' live-value lookup in the scoreboard across the read register, kept the writer's head
  entries in registers, took the splitter's first cuts through registered one-hot streams and
  worked out the egress lookup's facts at the grant. The fourth kept the checker's picks' group
  one-hot, took the tag manager's quarantine owner from the request and gave the writer's report
  indices behind the head registers of their own. The synthesis estimate of the layout,
  which buffers these nets, meets the clock with 53 ps to spare, and every unit's layout meets
  setup and hold at both corners.
- Reads of several streams that finish in consecutive cycles can wait at their heads through one
  to five idle output cycles (`tb_finish_trains_large`, `tb_finish_trains_small`, listed, design
  review row DR-61). The release sequencer loads an early-noticed stream as its candidate in
  rotation order and keeps it until a done pick displaces it, and a done read's pick request is
  registered two cycles after its done. The interface specification's latency rule holds, and
  the architecture's budget of one output beat a cycle with no gap is missed. It has not been
  mended.
- A one-beat read at its stream's head, with credit and the output quiet, that finishes 7 cycles
  after a read of another stream whose bytes all go into its descriptor's next read sends its
  first beat 17 cycles after its completion, against 16 (`tb_latency_neighbours_large`,
  `tb_latency_neighbours_small`, listed, DR-62, and seeds 617, 657 and 683 of
  `tb_cpl_flood_orders_small`). It has not been mended.
- The interface specification does not say from when the quarantine deadline counts for a tag
  quarantined by a function reset or an abort sweep rather than by its own expiry, nor whether
  the release of a read that completes no beat of its own counts as another grant at the output.
- The interface specification lets an exact duplicate of a well-formed completion for a
  quarantined tag count twice against the tag's expected bytes, so such a duplicate can end a
  quarantine early. The engine relies on the completer never sending a completion twice.
- The fast-corner hold slack of the small build's layout is 14.3 ps (`make pnr BUILD=1`), and
  the macro placer does not keep the 2 um halo between macros. Every run still routes with no
  violation.
- The equivalence proofs take X values in the reference as don't-care. The proof of the top also
  runs with the control rule off, so glitches on its clears are not checked. The split of the
  release sequencer and the egress into smaller units was checked by synthesizing the old and new
  RTL to the same netlist and by the unit and top-level tests. An RTL-to-RTL equivalence run ran
  out of its budget, and the routed netlists of both units are proved equal to the new RTL.
- With every stream busy on one-beat reads the top level requests 1.0000 reads a cycle and sends
  0.9992 output beats a cycle on the large build, and requests 0.9980 and sends 0.9975 on the
  small one. The output is still under one a cycle. Each lost cycle is a read refused by a bank
  that holds two writes and receives a third, with no one-beat read of another stream queued
  behind the head.
- With MRRS 128 under the throughput conditions the output reaches about 0.70 beats a cycle
  against 0.84 (0.7046 in `tb_throughput_mrrs128_large`, listed in `dv/known_failures.txt`).
  About 500 of the 512 tags are in flight, each held about 700 cycles, so at the 600-cycle mean
  round trip the tag count bounds the rate whatever the bank rule (design review row DR-32).
- A quota shrink under full load returns the function's buffer in 1,292 cycles (large) and 1,403
  cycles (small), against 1,000 (`tb_quota_shrink_large`, `tb_quota_shrink_small`, listed). The
  commit waits for the reads already picked, and the reads in flight at the write need a round
  trip of up to 900 cycles. Two attempts have not brought the figure under the target.
- Formal proofs are partial (`make formal`, 122 checks, Formal proofs document). Full proofs by
  k-induction on the formal build: ownership and queue bound of the free pools, that a freed block
  is in use and owned by the freeing function, the bank
  write-queue bound, the tag lifecycle on the tag manager and the checker's tag table, that an
  accepted completion writes inside its read in the checker's verdict stage, that the completion
  ready stays high once initialization ends, the splitter's reservation (the blocks charged and
  taken at issue cover every byte a read, or its reissue, can receive from its start beat, under
  any quota or limit change), its read lanes, cut bounds and reissue rule, and three links of byte
  order: the writer and banks, the release sequencer and the egress's beats and framing. Every
  induction job runs at depth 2 or more, because at depth 1 the base case checks only the reset
  step. The splitter's cut order (each descriptor's bytes cut once, in order) is proved by
  k-induction in `make formal-full` only, which takes about 1,500 s of CPU without the full
  address and 2,700 s more with it, and `make formal` checks it to depth 19. Bounded only: the
  grant bound to depth 20, the link rules between units at the top to depth 40, the bytes inside
  an egress beat to depth 10 in `make formal` and 11 in `make formal-full` (their induction does
  not close after twenty-seven runs and nine helper invariants, `formal_egress_byte_induct`,
  listed), and byte-once at the top. `make formal` follows
  the byte from the state after one fixed descriptor's read request (step 49, proved by
  `init_read`) to depth 23, where the byte leaves at step 20 behind the request skid: one descriptor of 40 bytes on one
  stream, with no other traffic before the start. From the state after the enables the byte first
  leaves at step 34, and the check to depth 35 was not decided in 68 minutes
  (`formal_byte_enable`, listed). From reset (`byte_deep`, depth 53) the check has not been run
  since its fault register was added. The block pool's release at a read's end or its function's
  free is checked at the top only to depth 40, where no read ends, and otherwise in simulation.
  The writer proofs assume that its report queue never overflows, which only its own simulation
  assertion checks. The init jobs compare the planted start states with the RAMs mapped to
  registers, and the byte jobs simulate them with the RAMs kept whole, so the two planted states
  are not compared word for word. The proofs of the front, reissue and cut order groups close with
  Bitwuzla and not with Yices.
- Mutants M07 and M45 survive every test and are waived, the two waivers that the requirements
  allow (see `dv/known_failures.txt`). M45 marks a close grant's null-beat job as a flush job too,
  which no port shows, and its equivalence run did not finish. The other rows are killed by their
  tests.
- The writer's report-queue hold (50 entries) is reached only in the writer's unit test, whose
  hold run pauses inside completions. No top-level test reaches it, because the checker gives
  event items only the report slots that no completion needs, or one in 9 cycles, and two reports
  leave the writer a cycle.
- `reset_holder` resets a function that holds the blocks another function's read waits for,
  the case of the hang that DR-35 removes. Reads of the reset function queued behind that read
  are not visible at the ports, and no cover point shows one dropped after the free step, so the
  test cannot show that such a read was queued.
- The interface specification leaves free whether a descriptor that reaches a stream before its
  null beat is transferred is taken or dropped, so the storms do not feed a stream in that time. It
  does not say at which cycle a read's received offset is taken for the abort code (the abort
  check allows any offset received within 64 cycles before the stream's earliest possible abort).
- The unit layouts assume that the clock trees of the units are balanced within the 30 ps skew
  allowance of the constraints, which only a layout of the whole large build could check. The
  30 ps of setup uncertainty is a chosen figure, not a measured jitter. The macro derates (1.50
  late, 0.71 early, from the kit's flip-flop delays at the slow and fast corners against typical)
  apply at both corners, because the router has no derate for one corner, and they scale the
  macros' delays and setup checks but not their hold checks.
- A function reset write that arrives in the last cycle of a reset of the same function is
  ignored, as a second reset write is, although its response comes after reset busy reads zero.
  The specification does not say what a write with both `COMMIT` and `RESET` set does. The reset
  then starts a cycle before the commit is pending.
- A halted stream's reissue that took its new tag in the first cycle of the halt is still sent.
  That it enters the request skid within two cycles of the halt is checked in the splitter's unit
  testbench only, not by a proof.
- The release sequencer keeps four reads of every stream in flops for one grant a cycle, which
  doubled its size (`make synth-unit UNIT=gfr_release_seq`).
- The idle latency meets its target of 16 cycles with no slack.
- `random_live` runs in the second simulator on the small build only, because the large build
  runs there at about 200 cycles a second. The netlist simulation runs the C++ testbench in the
  second simulator's Verilator-compatible build, because Verilator's own build of the netlist did
  not finish in 40 minutes.
- The specification gives no minimum length for the hardware reset; the netlist reset check holds
  it for 16 cycles.
- The interface specification now counts as late every completion of a reset function's read
  whose header arrives more than 64 cycles after the reset write's response, including those of a
  request that was already presented and is accepted after the write. The earlier text let the
  acceptance of such a request open another 64-cycle window. The engine and the reset window test
  follow the narrower rule.
- The egress proofs assume that a read's error offset is at most its length and that a read with
  no blocks ends with the abort code from offset 0, which only the intake's simulation assertions
  check, and in their harness the slot of a read dropped by a null beat is never issued again.
  The splitter's rules on a read's shape that they also assume are now proved at the splitter,
  except each read's descriptor offset (`p1_cut_desc_off`), which is bounded to depth 19.
- `flush_row` resets a function while its read collects blocks, with another function holding
  every other block, and checks every byte after it. The block numbers are not visible at the
  ports, so the test cannot show that the other function holds block 0 itself. The block pool's
  rule that a freed block is in use and owned by the freeing function is proved (`make
  formal-blocks`) and asserted in every simulation.
- At a function reset, a read of the function that holds a tag, slot or blocks but has not entered
  the request skid is turned into a flush that sends no request, and its tag, slot and blocks go
  back with the function's free step, not at once. Its tag is never quarantined, and the free step
  waits until the splitter holds no such read.
- A reissue takes its tag straight from the tag pool through a registered offer, not from the
  prefetch queue. The pool's reserve for reissues can fall below two tags (or a sixty-fourth of the
  tags) when a reissue takes from it while two tags sit in the prefetch queue. New reads never take
  from the reserve.
- The interface specification does not say whether a read takes its tag and blocks while NP
  credit is at its limit. The engine does not, so the cancel of such a read at a function reset is
  not reached at the top level (`skid_reset_np` reports it). A quota commit does not wait for the
  function's reads in the request skid, and the quota tests do not judge reads for 64 cycles after
  a lowering commit.
- The top-level testbench takes an abort-marked zero byte that equals the host byte as data, so a
  damaged guard block whose PI field starts at such a byte would be expected to fail. No test has
  met this case.
- A completion that meets an expiry, a stream abort or a function reset within the window that
  the specification leaves open may count as accepted or late. The top-level tests check every
  counter against the completions of known class and these, and print how many were sure of
  their class (all but 56 of 49,990 in `func_reset_storm_small` and 770 of 39,129 in
  `abort_storm_small` on their CI seeds).
- `reserve_live` never saw a block count above its committed quota or limit after it had fallen
  under it, on its CI seed and on seeds 101 to 110 of both builds, so the exception for one read
  larger than the quota is exercised only by `quota_below_read`.
