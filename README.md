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

The top-level tests run on the large and small builds, and the smoke test also on the formal
configuration (8 tags, 2 streams). Which tool runs each step, and the versions, are listed in
the tool notes in `tools/`.

## Measured results

Each figure comes from the last run of the make target named beside it. Targets are those of the
requirements.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, large build, 64 streams, 512 B MRRS, 128 B completions, round trip 300 to 900 cycles, completions offered at 0.85 beats a cycle, 200,000 cycles | at least 0.84 full beats a cycle | 0.8496 | `make tb_throughput_large` |
| Latency, last completion beat to first output beat, read at its stream's head, credit available, egress idle | at most 16 cycles | 16 cycles on both builds, aligned and unaligned starts | `make tb_latency_large tb_latency_small` |
| Latency under load (no target) | none | large: mean 17.1, worst 20 cycles; small: mean 27.6, worst 51 cycles | `make tb_latency_large tb_latency_small` |
| Buffer returned after a quota shrink under full load | within 1,000 cycles | 1,285 cycles (large), 1,242 cycles (small): missed | `make tb_quota_shrink_large tb_quota_shrink_small` |
| Clock, large build whole, ASAP7 slow corner, by the synthesis estimate of the layout | 575 MHz (1,739 ps) | met with 3 ps to spare, 415,767 cells, 119 macros | `make synth` |

The clock figure is the synthesis tool's own estimate of wires, clock tree and port buffers. The
same netlist timed with ideal clocks and unbuffered nets shows a worst slack of -399 ps. No
layout has been run, and hold is not timed. See the synthesis and timing document in `doc/`.

## Known issues

- Function reset is only partly built. Quiesce, the commit-style hold of new reads, the reset
  event through the checker, the fence through the writer and the bulk free of the function's
  blocks exist. The request slots and tags of reads that were not released are not freed, the
  null beat that closes a stream is not built, and no top-level test runs a function reset.
- Stream abort is not built. An expiry under the abort policy, or a second expiry, quarantines
  the tag and marks the stream halted, but the stream's reads are never released, so the stream
  stops. Flush reads take a tag and a slot, with no limit of two per stream, and `HALT_CLEAR`
  takes effect at once.
- A quota shrink under full load returns the function's buffer in about 1,250 to 1,300 cycles,
  against 1,000 (`tb_quota_shrink_large`, `tb_quota_shrink_small`, listed in
  `dv/known_failures.txt`). The reads in flight when the commit is written still need a round
  trip and their share of the link.
- The rule that every other stream's egress rate stays within 5 % across a live change or a
  function reset is not measured.
- A function cannot be picked by the splitter in two cycles running, so with every stream on one
  function at most one read leaves every two cycles. A stream whose descriptors each make a
  single read gets about one read every six cycles, against the target of one every two cycles.
- In the small build, a completion of more than about 1,300 bytes with a timer event in nearly
  every cycle of it can fill the writer's 64-entry report queue. The bound is asserted in
  simulation.
- The idle latency meets its target of 16 cycles with no slack.
- Mutant M07 survives its test and is waived (see `dv/known_failures.txt`).
- Line and branch coverage, formal proofs, layout (`make pnr`), the equivalence check and the
  simulation of the synthesized netlist are not set up yet.
- Only the smoke and random top-level tests also run in the second simulator.
