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
  into a banked buffer of ASAP7 SRAM macros, with a write queue per bank.
- In-order release per stream by deficit round-robin weighted per function, grants from one beat
  up, and TKEEP, TLAST and error codes in TUSER on the output.
- A timer wheel with per-function timeouts, reissue under a new tag, and quarantine of old tags
  until their bytes are accounted for.
- Stream abort: the stream's reads end with the abort code from their received offset, queued and
  new descriptors leave as zero-filled, abort-marked bytes through at most two flush reads, and
  `HALT_CLEAR` acts once no read from before the abort is left.
- Function reset under traffic: the function's reads are cancelled or quarantined, its buffer,
  slots and tags are freed in one cycle once its writes and grants are finished, and each of its
  streams that was part way through a descriptor is closed by one null beat against one credit.
- Live reconfiguration through shadow registers committed at a safe point.

The documents are in `doc/`: the interface specification (ports, registers, errors and every
rule that verification needs), the architecture as built, synthesis and timing, and the design
review. The register header for software is `include/gfr_regs.h`, and the Murphi models are in
`doc/model/`.

## Running the tests

```
make ci
```

runs lint (Verilator -Wall and slang on each build), the elaboration check of synthesis (no
latch, loop, undriven or multiply driven net), the unit and top-level tests, and the mutants of
the units whose tests pass. `.ci/run` installs what is missing and runs the same command. Other
targets: `make lint`, `make elab`, `make test`, `make model` (the Murphi models and their
variants, outside CI), `make synth` and `make synth-unit UNIT=name` (outside CI).

The top-level tests run on the large and small builds, except the throughput test (large only)
and the report-queue test (small only), and the smoke test also runs on the formal configuration
(8 tags, 2 streams). Which tool runs each step, and the versions, are listed in
the tool notes in `tools/`.

## Measured results

Each figure comes from the last run of the make target named beside it. Targets are those of the
requirements or, where the requirements give none, of the architecture's budgets.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, large build, 64 streams, 512 B MRRS, 128 B completions, round trip 300 to 900 cycles, completions offered at 0.85 beats a cycle, 200,000 cycles | at least 0.84 full beats a cycle | 0.8498 | `make tb_throughput_large` |
| Latency, last completion beat to first output beat, read at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds, aligned and unaligned starts | `make tb_latency_large tb_latency_small` |
| Latency under load (no target) | none | large: mean 17.1, worst 20 cycles; small: mean 28.2, worst 40 cycles | `make tb_latency_large tb_latency_small` |
| Buffer returned after a function reset with 64 reads outstanding | within 1,000 cycles | 80 cycles (large), 85 cycles (small) | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a function reset, against an equal window before | within 5 % | worst stream 1.1 % (large), 2.0 % (small), over 16,000 cycles each side | `make tb_func_reset_64_large tb_func_reset_64_small` |
| Other streams' egress rate across a quota change and a function reset, paced credits | within 5 % | quota change 0.19 % (both builds); reset 0.38 % (large), 0.57 % (small) | `make tb_live_change_rate_large tb_live_change_rate_small` |
| Buffer back under a shrunk quota under full load | within 1,000 cycles | 1,218 cycles (large), 1,316 cycles (small): missed | `make tb_quota_shrink_large tb_quota_shrink_small` |
| Read issue, every stream on one function, one-beat reads (splitter alone) | 1 read a cycle | 1.000 on both builds | `make unit_splitter unit_splitter_small` |
| Read issue, one stream of 512 B single-read descriptors | 1 read every 2 cycles | 0.500 on both builds | `make tb_split_rate_single_large tb_split_rate_single_small` |
| Grants to one stream of done one-beat reads | 1 a cycle | 1.000 output beats a cycle on both builds | `make tb_grant_rate_single_large tb_grant_rate_single_small` |
| Grants across 64 streams (16 small) of done one-beat reads, banks always granting | 1 a cycle | 1.000 on every build | `make unit_release unit_release_small` |
| Read issue at the top level, every stream on one function, one-beat reads | 1 read a cycle | 0.787 (large), 0.500 (small): missed, bound by buffer bank conflicts | `make tb_split_rate_func_large tb_split_rate_func_small` |
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 86 ps to spare, 591,195 cells, 121 macros | `make synth` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
same netlist timed with ideal clocks and unbuffered nets shows a worst slack of -231 ps. No
layout has been run, and hold is not timed. The worst paths and their fixes are listed in the
synthesis and timing document in `doc/`.

## Known issues

- The large build meets the clock only by the synthesis estimate of the layout (`make synth`).
  Under ideal clocks on unbuffered nets its worst slack is -231 ps, in the checker's doom
  decision, the release list store's fetch and count update, the splitter's headroom update and
  the egress output queue. The synthesis and timing document names each path and its fix.
- A quota shrink under full load returns the function's buffer in 1,218 cycles (large) and 1,316
  cycles (small), against 1,000 (`tb_quota_shrink_large`, `tb_quota_shrink_small`, listed in
  `dv/known_failures.txt`). The test prints the parts: the commit waits 48 cycles for the reads
  already picked, and the last completion arrives about 1,045 cycles after the write, because the
  reads in flight at the write need a round trip of up to 900 cycles and their share of the link.
  Two attempts have not brought the figure under the target.
- With every stream busy and every read one output beat long, the output reaches 0.787 beats a
  cycle on the large build and 0.50 on the small one, so the top-level read rate stays below one a
  cycle (`tb_split_rate_func_large`, `tb_split_rate_func_small`, listed in
  `dv/known_failures.txt`). The splitter alone issues one read a cycle, and the release
  sequencer and egress grant and send one beat a cycle across 64 streams in their unit test. The
  loss is in the buffer banks: a one-beat read always sits at beat 0 of its block, so the large
  build uses only banks 0 and 2 and the small build only bank 0, and each beat needs a write and a
  read of that single-port bank. Spreading such reads over the banks changes the buffer's bank
  rule and waits for a design review.
- The release sequencer keeps four reads of every stream in flops for one grant a cycle, which
  doubled its size (82,458 cells, `make synth-unit UNIT=gfr_release_seq`).
- No test combines poison with a stream abort in one read.
- While an abort sweep holds the writer's report queue near its mark, completion reports of other
  streams wait behind it, so their latency can exceed 16 cycles.
- `make ci` took 21 minutes on 8 cores, against an aim of ten.
- The idle latency meets its target of 16 cycles with no slack.
- Mutant M07 survives its test and is waived (see `dv/known_failures.txt`).
- Line and branch coverage, formal proofs, layout (`make pnr`), the equivalence check and the
  simulation of the synthesized netlist are not set up yet.
- Only the smoke and random top-level tests also run in the second simulator.
