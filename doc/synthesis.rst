Synthesis and timing
====================

The large build is synthesized whole for the ASAP7 kit at 575 MHz (a period of 1,739 ps) and timed
at the slow corner. Standard cells come from the RVT libraries at the slow corner (SS, 0.63 V,
100 C), and the buffer and the tables over 4,096 bits map to the kit's ``fakeram7`` and
``fakeregfile`` macros through the RAM wrappers. The cells that the platform bars from synthesis
(the ``xp`` and ``x1p`` sizes, scan flip-flops and clock gates) are not used. The synthesis tool is
named in ``tools/README.rst``.

Running synthesis
-----------------

You synthesize the whole design, top ``gfr_top`` with ``BUILD`` = 0, with::

   make synth

You synthesize one unit as its own top with ``UNIT``, and you can pick another build with
``BUILD``::

   make synth-unit UNIT=gfr_cpl_check BUILD=0

A unit takes its configuration from ``build_cfg(BUILD)``. The run prints its steps and ends with
``PASS synth`` when the clock is met, or ``FAIL synth`` and exit status 1 when it is missed. The
netlist and reports are written even when the clock is missed.

The results go to ``build/syn/<top>_build<BUILD>/``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``<top>.v``
     - Gate netlist, every register in its own polarity, ready for the equivalence check
   * - ``stages/``
     - Inner stages of synthesis, which guide the equivalence check
   * - ``area.rpt``
     - Cells by type with their area, memories built from registers, and the total area
   * - ``timing.rpt``
     - Worst paths by the layout estimate, then the worst endpoints of the netlist under ideal
       clocks and the ten worst of them in full, then the worst endpoints under ideal clocks of
       the paths from register to register
   * - ``summary.txt``
     - Cells, registers, area and the slack by the layout estimate
   * - ``synth.log``
     - Everything that the run printed

Constraints
-----------

The constraints are in ``syn/gfr.sdc`` and are shared with the layout flow. They define one clock,
``clk``, and give every data port a maximum and a minimum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock period
     - 1,739 ps
   * - Input delay, maximum and minimum
     - 30 % and 5 % of the period, on every input but the clock
   * - Output delay, maximum and minimum
     - 30 % of the period and -20 ps (an external hold time of 20 ps)
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 4 fF
   * - ``rst_n`` of ``gfr_top``
     - Not timed, because it enters through the reset synchronizer
   * - ``rst_n`` of a unit
     - Timed like a data input, because it stands for the synchronizer's output
   * - Asynchronous reset pins
     - Not timed before placement, because the reset net is not yet buffered. The layout times
       recovery and removal from clock tree synthesis on.

How the slack is judged
-----------------------

The pass criterion is the slack by the estimate of the layout that synthesis makes: it adds wire
loads from the kit's LEF, the clock tree and the buffers that placement will put on large nets and
at the ports. Synthesis trades spare time for area, so a met clock shows only a few picoseconds of
slack. The summary therefore also gives the time that a build for speed would have to spare, which
is the real margin of a unit.

The list of endpoints under ideal clocks in ``timing.rpt`` times the netlist as it stands. Nets
that layout will buffer still have their full fan-out there, so that list is pessimistic and can
show negative slack where the estimate meets the clock. Use it to find the logic behind a path,
and the estimate to decide whether the path fails. Hold time is checked after layout.

A unit's input paths start at its input delay, so in a unit run they usually head the list. The
last list of ``timing.rpt`` leaves the ports out and shows the paths inside the unit. Note that
synthesis trades a path's spare time for area once the clock is met, so the slack of a path that
is not the worst says little about its depth.

Measured results
----------------

The figures below were measured with the make target named in each row, on the large build
unless the row says otherwise. Area is in square microns and includes the macros. Slack is by the
layout estimate, and the margin is the time that a build for speed would have to spare. A dash
marks a build that synthesis did not find loose, so it has no margin beyond its slack. A unit is
timed against the port budgets of the constraints, which are stricter than most of its neighbours
in the whole design, so a unit that misses alone can meet the clock at the top. The row of
``gfr_top`` (large) was measured once after every change named under `Tightest paths`_, and that of
``gfr_top`` (small) with the netlist simulation. The rows of ``gfr_req_splitter`` and
``gfr_tag_mgr`` were measured after the changes in the first two rows of the second table under
`Tightest paths`_. The rows of ``gfr_cpl_check`` and ``gfr_release_seq`` were measured after the
timing changes named there, ``gfr_release_seq`` again after its issue, credit and candidate
changes, ``gfr_buf_writer`` after the start beat of each read was added, and ``gfr_egress`` and
``gfr_buffer`` after the bank rule and the egress's second job were added.
The other rows come from earlier runs of the same targets and have not been taken again since.

.. list-table::
   :header-rows: 1

   * - Top
     - Target
     - Cells
     - Registers
     - Macros
     - Area
     - Slack (ps)
     - Margin (ps)
   * - ``gfr_top`` (large)
     - ``make synth``
     - 608,043
     - 114,129
     - 121
     - 162,788
     - 73
     - 371
   * - ``gfr_top`` (small)
     - ``make synth BUILD=1``
     - 222,507
     - 52,681
     - 21
     - 48,155
     - 18
     - 455
   * - ``gfr_desc_intake``
     - ``make synth-unit UNIT=gfr_desc_intake``
     - 7,223
     - 1,216
     - 4
     - 2,142
     - 38
     - 376
   * - ``gfr_req_splitter``
     - ``make synth-unit UNIT=gfr_req_splitter``
     - 109,360
     - 18,106
     - 12
     - 19,864
     - 31
     - --
   * - ``gfr_tag_mgr``
     - ``make synth-unit UNIT=gfr_tag_mgr``
     - 40,556
     - 7,352
     - 8
     - 8,276
     - 7
     - 656
   * - ``gfr_buf_alloc``
     - ``make synth-unit UNIT=gfr_buf_alloc``
     - 29,347
     - 4,419
     - 0
     - 4,174
     - 19
     - 811
   * - ``gfr_timeout``
     - ``make synth-unit UNIT=gfr_timeout``
     - 6,365
     - 1,187
     - 8
     - 3,140
     - 210
     - 885
   * - ``gfr_cpl_check``
     - ``make synth-unit UNIT=gfr_cpl_check``
     - 87,464
     - 14,013
     - 12
     - 15,274
     - 11
     - 399
   * - ``gfr_buf_writer``
     - ``make synth-unit UNIT=gfr_buf_writer``
     - 25,807
     - 5,621
     - 12
     - 7,223
     - 15
     - 868
   * - ``gfr_buffer``
     - ``make synth-unit UNIT=gfr_buffer``
     - 78,602
     - 20,768
     - 16
     - 56,141
     - 39
     - 379
   * - ``gfr_scoreboard``
     - ``make synth-unit UNIT=gfr_scoreboard``
     - 3,773
     - 707
     - 8
     - 2,759
     - 27
     - 856
   * - ``gfr_release_seq``
     - ``make synth-unit UNIT=gfr_release_seq``
     - 88,451
     - 14,429
     - 4
     - 14,251
     - 8
     - 589
   * - ``gfr_egress``
     - ``make synth-unit UNIT=gfr_egress``
     - 50,844
     - 10,392
     - 37
     - 16,941
     - 4
     - --
   * - ``gfr_regs``
     - ``make synth-unit UNIT=gfr_regs``
     - 15,152
     - 2,882
     - 0
     - 2,315
     - 15
     - 569
   * - ``gfr_stats``
     - ``make synth-unit UNIT=gfr_stats``
     - 28,470
     - 8,170
     - 0
     - 5,497
     - 656
     - 857
   * - ``gfr_irq``
     - ``make synth-unit UNIT=gfr_irq``
     - 817
     - 149
     - 0
     - 124
     - 699
     - 894
   * - ``gfr_reconfig``
     - ``make synth-unit UNIT=gfr_reconfig``
     - 8,173
     - 1,610
     - 0
     - 1,194
     - 332
     - 435

Of the 591,195 cells of the large build, 121 are macros: 16 ``fakeram7_256x256`` for the buffer,
88 ``fakeregfile_128x64`` and 17 ``fakeregfile_64x64``. The macros take 72,145 square microns of
the 160,728. The build grew by about 180,000 cells with function reset and stream abort, the
splitter's three pre-cut descriptors per stream and the release sequencer's four reads per stream
in flops.

Tightest paths
--------------

``make synth`` on the large build, run once after the fixes below, meets the clock with 32 ps to
spare by the layout estimate (604,381 cells, 113,670 registers, 121 macros, 162,442 square microns,
378 s). Its tightest path there runs from the splitter's function headroom registers through the
pick into the P1 registers. Under ideal clocks its worst slack is -229 ps. The run before the fixes
showed -231 ps, with the four paths of the first table at its top.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack before (ps)
     - Fix in the RTL
   * - ``u_cpl_check.u_progress_ram`` read data
     - ``u_cpl_check.u_tags.tag_doomed``, ``tag_abort``, ``tag_active``
     - -231
     - The abort doom compared the stream of all 512 tags with the expired tag's stream, read
       from the event context in the same cycle, behind the completion verdict. The doom request is
       now registered and applied one cycle later from the tag registers, and the tags it hits are
       shown doomed on both read ports in that cycle.
   * - ``u_release_seq.u_list.head_index``
     - ``u_release_seq.u_list.fetch_req_valid``, ``normal_reads``
     - -214
     - The grant's stream selected the list update of every stream in the same cycle. The grant is
       registered before the list store updates its per-stream counts, and the registered grant
       addresses the link fetch.
   * - ``u_req_splitter.p1_valid``
     - ``u_req_splitter.u_room.func_fit_q``, ``tag_ok_more_q``
     - -204
     - The headroom registers were loaded from the reservation counts with the pick of the same
       cycle added in. The counts are now kept as registers less the reservations handed over in
       the cycle, the headroom is worked out with and without the read in P1, and the P1 function
       match only picks which one is loaded.
   * - ``u_egress.u_pack.mx``
     - ``u_egress.u_pack.u_out_data_fifo`` entries
     - -174
     - The coarse rotation and the error zeroing fed the output queue write directly. The mixed
       beat is registered before the rotation and the queue, and passes the queue while it is
       empty.

None of these endpoints is among the 200 worst of the new run. The worst endpoints under ideal
clocks of that run are the ones below. Each needs its change in the RTL before the large build is
laid out whole. The first two rows have been changed in the RTL since, as their last column says.
``make synth`` run after these changes meets the clock by the layout estimate with 45 ps to spare
(604,624 cells, 113,801 registers, 162,486 square microns, 475 s on one thread), and no endpoint of
the first two rows is among its 200 worst under ideal clocks. Its worst under ideal clocks is -334
ps, from the egress job queue's read pointer into its count, which this change does not touch, and
its worst in the splitter is -140 ps, on the pick path from ``u_room.st_func_q`` into the P1
registers. A run before the pools compacted their queues ahead of the takes showed the queue head
into the tag pool's prefetch queue at -109 ps, which led to that part of the change.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Logic behind it, and the fix
   * - ``u_req_splitter.p1_stream``
     - ``u_req_splitter.st_next`` (the pre-cut read of every stream), ``u_cut.p2_rem``
     - -229
     - The P1 stream selected its pre-cut read out of 64 (a net of 157 loads), the next cut was
       added up in the same cycle, and the result fanned out to every stream's register. Changed:
       P1 now works out only the next read's block count and last flag, by a compare with the
       MRRS, and P2 writes its length and the bytes after it from registers. The offset stage
       adds the read's length in P2, so ``u_cut.p2_rem`` is replaced by ``u_cut.p2_after``.
   * - ``u_req_splitter.u_issue.u_cut_fifo.read_ptr``
     - ``u_tag_mgr.u_slot_pool.in_use``, ``u_tag_mgr.slot_func``,
       ``u_req_splitter.u_room.func_blk_infl_base``
     - -218
     - The cut queue's head decided the cancel and the slot taken in the same cycle in which the
       slot's bits in the tag manager and the function's in-flight block count (an 8-bit ripple
       add) were written. Changed: each pool registers its takes before its in-use map, the tag
       manager registers the allocation before the slot's owner, and the kept reservation counts
       take a cancel from the registered cancel. Each pool also compacts its prefetch queue for
       every pattern of takes from registers, and the takes only select one. The head still
       reaches the tag counts in its own cycle.
   * - Port ``rd_req_ready``
     - ``u_release_seq.u_list.behind``
     - -217
     - The request handshake reached the release list's per-stream counts in the same cycle, under
       the input budget of 30 % of the period. The list now registers the issue and appends the
       read one cycle later, so no port reaches the counts. One ``make synth`` run after this
       change no longer lists the path, and meets the clock by the layout estimate with 74 ps to
       spare, but its ideal-clock list is filled by ``u_scoreboard.slot_func`` at -765 ps from
       ``u_req_splitter.u_issue.out_issue``, which the run before the change did not show.

The ideal-clock list is pessimistic because nets that layout will buffer still carry their full
fan-out there.

``make synth`` was run on the merged RTL with all three changes and the function reset fixes. It
met the clock by the layout estimate with 17 ps to spare, and under ideal clocks showed -827 ps on
``u_scoreboard.slot_func`` from the issue broadcast. The scoreboard now writes each slot's function
from a local copy of the issue one cycle later, and its free step looks at the write still on its
way. The run after that change met the clock by the layout estimate with 73 ps to spare (608,043
cells, 114,129 registers, area 162,788, 412 s) and showed -860 ps under ideal clocks. Every one of
the 400 worst endpoints of that run was a bit of the scoreboard's per-slot state (``slot_fresh``,
``flush_pending``) decoded from the slot field of ``u_req_splitter.u_issue.out_issue``. That register
fed every unit that takes the issue broadcast and, in the scoreboard alone, three 512-way decodes,
so the figure was the delay of one unbuffered net of some thousands of loads.

Two changes followed. The splitter's output register now has one copy for each unit that takes the
broadcast, loaded in the same cycle from the same logic and held apart by the ``keep`` attribute.
The netlist of the run below holds all six copies, 258 bits each (1,548 registers), and six copies
of the valid bit, while ``out_issue`` keeps only the 9 bits that the splitter itself reads. The
scoreboard registers its copy, and writes its length RAM, fresh bits, pending flush bits and slot
functions from that register one cycle after the issue. The run after these changes gives the
figures of the table above and below:

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Area
     - Slack by the layout estimate (ps)
     - Worst slack under ideal clocks (ps)
     - Run time
   * - ``make synth``, large build, final RTL
     - 612,291
     - 115,493
     - 163,508
     - 57
     - -342
     - 1,741 s

The run time was taken on a machine shared with other heavy jobs. By the layout estimate the worst
path runs from ``u_release_seq.cur_onehot`` to ``u_release_seq.take_result``. No endpoint of the
three rows above, no scoreboard per-slot bit and no broadcast copy is among the 200 worst endpoints
under ideal clocks. These remain, by source and endpoint net:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Worst slack under ideal clocks (ps)
   * - ``u_cpl_check.u_events.u_cancel_pick`` member pointers
     - ``u_cpl_check.u_events.u_cancel_func_ram.rdata``
     - -342
   * - ``u_reconfig.blk_quota_q``, ``u_req_splitter.u_room.st_func_q``
     - ``u_req_splitter.u_pick.p1_*`` (the P1 pick registers)
     - -232
   * - ``u_cpl_check.u_events.ev_tag``
     - ``ev_tag`` and the address pins of ``u_event_ctx_ram``
     - -199
   * - ``u_regs.st_func_q``
     - ``u_req_splitter.u_room.mrrs_ok_q``, ``u_req_splitter.st_next``
     - -149
   * - ``u_scoreboard.u_flush_pick.u_group_arb.pointer``
     - the same pointer
     - -38

The first and third rows are the checker's cancel pick and event stage, the second and fourth the
splitter's pick from the headroom and settings registers, and the last the group pointer of the
scoreboard's flush pick, which ``make synth-unit UNIT=gfr_scoreboard`` shows at -95 ps before the
change and -90 ps after it. The large build is laid out unit by unit, so these figures are those of
unbuffered nets, and the ideal-clock figure is still listed as missed in the README.

The units were also synthesized alone after their fixes. ``make synth-unit UNIT=gfr_release_seq``
shows a worst slack of -2.8 ps under ideal clocks, at a single endpoint, on the path from the
deficit registers through the grant sizing into the registered credit take. Before the release
sequencer's last changes the same target showed -72 ps, from the registered grant in the list
through the grant choice into the owed null-beat flags of every stream, and -25 ps from the
registered credit take through the grant sizing into the grant register. The credit take now holds
the credits that the grant leaves, the current stream's bypass is selected by one registered bit,
and the null-beat flags, the function reset decode and the credit return decode are registered.
Intermediate versions of these changes gave between -25 and -103 ps under ideal clocks, each with
the layout estimate met, so a figure of this list can move by tens of picoseconds with small
changes to the logic. ``make synth-unit UNIT=gfr_egress`` shows a worst slack of 38 ps under ideal
clocks, from the lookup stage into the job queue, and 43 ps from the bank grant into the job queue.
The second job is taken on ``brd_busy`` alone, not on its grant, which took the grant through the
take into every entry of the job queue and missed by 25 ps. ``make synth-unit UNIT=gfr_buffer``
shows 68 ps under ideal clocks.
``make synth-unit UNIT=gfr_cpl_check`` shows -4 ps after the event item slots were added, on the
cancel pick tree's group pointer, a net that layout will buffer.

``make synth-unit UNIT=gfr_req_splitter`` shows -190 ps under ideal clocks after the changes of
the first two rows above, against -233 ps in a run of the same target just before them. Both are
set by the unit's input budget on paths from its ``func_cfg`` and ``func_blks_used`` ports, which
are registers in the whole design. The list from register to register in its report shows -59 ps
after the changes (-109 ps in the netlist before them, timed as described below), on the pick
path from ``u_room.st_func_q`` through the headroom bits and the round-robin grant into the P1
registers, which is also the unit's tightest path by the layout estimate. Three paths that failed inside the splitter were fixed before this round: the group pick
of the reissue tree, which now takes groups of 16 (-171 ps before), the per-stream busy count, which
now counts a cancel one cycle late, and the first cut, which now looks up the function's MRRS one
stage early (-145 ps before).
After the broadcast copies were added and the pick and the per-stream counts moved into
``gfr_split_pick`` and ``gfr_split_count``, the same target meets the clock by the layout estimate
with 16 ps to spare and shows -204 ps under ideal clocks, -68 ps from register to register on the
same pick path, now into ``u_pick.p1_kind``.

``make synth-unit UNIT=gfr_tag_mgr`` shows 37 ps under ideal clocks after the changes, on the
per-function tag counts from the ``alloc_valid`` port, and 41 ps before, on the same counts from
``return_tag``.

In the units alone the paths of the first two rows met the clock before the changes as well, so the
gain shows in their logic rather than in the units' worst slack. The table below gives these paths
in the netlists that the runs of ``make synth-unit`` wrote before and after the changes. They were
timed one by one with the synthesis tool's own timing, which no make target runs.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack before (ps)
     - Slack after (ps)
   * - ``p1_stream``
     - ``st_next``
     - 69
     - 42, through the block count and last flag only
   * - ``p1_stream``
     - ``u_cut.p2_rem``, after the change ``u_cut.p2_after``
     - 44
     - 477, a plain register
   * - ``u_issue.u_cut_fifo.read_ptr``
     - ``u_room.func_blk_infl_base``
     - 43
     - No path
   * - Port ``alloc_valid`` of ``gfr_tag_mgr``
     - ``u_slot_pool.in_use``, ``slot_func``
     - 639, 595
     - No path

Netlist simulation
------------------

You simulate the synthesized netlist of the small build with::

   make gls

The target synthesizes the small build first when ``build/syn/gfr_top_build1/gfr_top.v`` is
missing. An existing netlist is used as it is, and a note is printed when some RTL is newer than
it, so run ``make synth BUILD=1`` after a change of the RTL. The netlist is simulated with the
ASAP7 standard cell models in ``verilog/stdcell`` of the flow's ``asap7`` platform, read where
they are installed, and with the macro models of ``rtl/sim_models.f``. Cell delays and timing
checks are off, so the run checks the logic of the netlist and not its timing.

Synthesis keeps every port of ``gfr_top`` with its name and width and turns each struct into a
vector of the same width, so the testbenches connect to the netlist unchanged. The reset bench
compares the width of every port with its type and fails on any difference.

.. list-table::
   :header-rows: 1

   * - Check
     - What runs
     - Passes when
   * - ``gls_smoke``, ``gls_random``
     - The C++ testbench and reference model of the top-level tests, built around the netlist,
       with random start values and the seeds of the RTL runs
     - The test passes as it does on the RTL
   * - ``gls_reset_x``
     - ``dv/gls/tb_reset_x.sv`` on the netlist, four-state, with every register unknown at the
       start
     - Every port has the width of its type, the readies and valids are low while reset is held,
       and every control output is 0 or 1 from the first cycle after reset through initialization
       and 64 idle cycles after it
   * - ``gls_reset_x_rtl``
     - The same bench on the RTL of the small build
     - As for ``gls_reset_x``
   * - ``gls_reset_x_broken``
     - The same bench on a copy of the netlist in which the register behind ``s_axil_bvalid``
       has its asynchronous reset tied off
     - The bench fails and reports ``s_axil_bvalid`` unknown in the first cycle after reset

The control outputs are ``s_desc_tready``, ``desc_ret_valid``, ``rd_req_valid``, ``cpl_ready``,
``m_axis_tvalid``, ``m_axis_tlast``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
``s_axil_arready``, ``s_axil_rvalid``, every bit of ``irq_func`` and ``irq_global``. While reset is
held the bench expects the five readies and the five valids low. Until ``cpl_ready`` rises, it
expects ``s_desc_tready``, the three AXI4-Lite readies, ``rd_req_valid`` and ``m_axis_tvalid`` low.
Reset is held for 16 cycles, because the specification gives no minimum. Every input is held at 0.

The run prints PASS or FAIL for each check and ends with a line of the form "N passed, M
failed". You can pick other top-level tests with ``GLS_TESTS``, such as
``make gls GLS_TESTS=smoke``.

The figures below come from ``make gls BUILD_DIR=build/fresh SYN_THREADS=3 TB_BUILD_JOBS=2``,
run from an empty build folder on a machine shared with other jobs, so the target first
synthesized the small build (222,507 cells, 52,681 of them registers). The whole run took 6 min
12 s. Initialization ended 9 cycles after the release of reset in the bench, on the netlist and
on the RTL alike.

.. list-table::
   :header-rows: 1

   * - Step or check
     - Result
     - Run time
   * - Synthesis of the small build
     - Netlist written, clock met with 18 ps to spare
     - 2 min 34 s
   * - Testbench build around the netlist
     - Built
     - 1 min 4 s
   * - ``gls_smoke``
     - Pass, 1 descriptor of 4 KiB, 8 reads
     - 3 s
   * - ``gls_random``
     - Pass, 400 descriptors, 18,290 reads, 183 reissues, over 500,000 cycles
     - 2 min 3 s
   * - ``gls_reset_x``
     - Pass
     - 8 s
   * - ``gls_reset_x_rtl``
     - Pass
     - 2 s
   * - ``gls_reset_x_broken``
     - Pass, the bench failed and named ``s_axil_bvalid``
     - 18 s

The large build and routed netlists are not simulated, and no delays are back-annotated.

Layout and equivalence
----------------------

The small build is laid out whole. The large build is laid out unit by unit, each unit of
``gfr_top`` at its full large-build size, because the whole large build (591,195 cells) is past
the size that one layout run takes here. Every run starts from the synthesis netlist of its top
and runs the stock OpenROAD-flow-scripts for ASAP7 from floorplan to GDS, with the settings in
``pnr/config.mk`` and the constraints in ``syn/gfr.sdc``. The router, and the equivalence checker
that proves the routed netlist equal to the RTL, are named in ``tools/README.rst``.

Running the layout
~~~~~~~~~~~~~~~~~~

You lay out the small build whole with::

   make pnr BUILD=1

and one unit of the large build with ``UNIT``::

   make pnr UNIT=gfr_irq BUILD=0

Without ``BUILD``, ``make pnr`` takes the small top and ``make pnr UNIT=<unit>`` the large build.
``make pnr-units`` lays out every unit of the large build in turn, smallest first. Each run
synthesizes first when its netlist is missing or older than the RTL or the constraints, lays out
on three cores (``LAYOUT_CORES``), proves the routed netlist equal to the RTL and prints one row of
the results table. It ends with exit status 1 when any of these fails. You can repeat the proof on
a finished layout with ``make equiv`` and the same ``UNIT`` and ``BUILD``, and print the table of
all runs with ``make pnr-summary``, which fails on every run that is missing.

The results go to ``build/pnr/<top>_build<BUILD>/`` in the flow's own folders (``logs/``,
``reports/``, ``results/``), with the log of the whole run in ``flow.log``. The proof goes to
``build/equiv/<top>_build<BUILD>/``.

Layout settings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Corners
     - WC (SS, 0.63 V, 100 C) for the flow's own steps, WC and BC (FF, 0.77 V, 25 C) for
       repair and sign-off
     - The macros have one Liberty file each, which is read at both corners.
   * - Core
     - 40 % utilization, square, 2 um margin
     - Leaves room for buffers, the clock tree and hold repair
   * - Macro halo
     - 2 um on every side
     - Wider halos were tried on ``gfr_scoreboard`` (5 um, and 10 um by 4 um) and left more
       router DRC violations at the macro pins, not fewer.
   * - Macro pins
     - Each macro is moved by less than one track after macro placement, so that its pins are
       centred on M4 tracks and the outer pin edge lies on an M5 track. M5 is blocked over the
       pin column, from 0.2 um outside the macro to 0.1 um inside it (``pnr/macro_grid.tcl``,
       ``MACRO_PIN_KEEPOUT``).
     - The router then reaches every pin by an M4 wire from outside the macro (see `Macro pin
       access`_).
   * - Buffer macros
     - Placed by hand for ``gfr_buffer`` alone (``pnr/buffer_macros.tcl``): two columns of
       back-to-back pairs, four pairs high, banks 0 and 1 on the left and 2 and 3 on the right.
       The columns share the free width 1:2:1, and the rows share the free height evenly. A die
       too narrow for two columns (``gfr_buffer`` of the small build) takes one.
     - Every pin column of 523 pins faces at least 60 um of open rows (see `Buffer floorplan`_).
   * - Unit port delays
     - Counted from the clock at the unit's first flip-flop (``-reference_pin`` in
       ``syn/gfr.sdc``), for every unit but not for ``gfr_top``
     - In the whole design the neighbours of a unit sit on the same balanced clock tree, so its
       ports are launched and captured as late as its own registers.
   * - Pins
     - M4 and M6 horizontal, M5 and M7 vertical, one track apart
     - Some units have more port bits than their die has places at the usual spacing
       (``gfr_irq`` has 1,530 on a die of 22 um).
   * - Hold margin
     - 10 ps
     - Covers the change from placement estimates to extracted wires
   * - Setup margin
     - 20 ps for ``gfr_req_splitter`` (``SETUP_SLACK_MARGIN``), none for the other tops
     - Repair to zero left the splitter's paths from ``func_cfg`` into the P1 registers a few
       picoseconds short once the wires were routed (see `Failing paths`_).
   * - Reset pins
     - Timed from clock tree synthesis on (``pnr/reset_timing.tcl``)
     - The exception in the constraints only holds while the reset net is unbuffered.

What a run checks
~~~~~~~~~~~~~~~~~

A run passes when all of the following hold. ``pnr/signoff.tcl`` writes the figures after the
final extraction into ``6_signoff.rpt`` and the worst paths at each corner into
``6_signoff_paths.rpt``, and ``pnr/summary.py`` reads them with the router's DRC report and the
verdict of the proof. The script fails on a missing report, a missing section or a line that it
cannot parse, and it counts a proof that is older than the routed netlist as missing. Its table
also gives the run time of the layout and of the proof in seconds.

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - Setup slack at WC and at BC
     - 0 ps or more, on every path group, recovery included
   * - Hold slack at WC and at BC
     - 0 ps or more, on every path group, removal included
   * - Unrouted nets
     - No net with two pins or more is without wires
   * - Router DRC
     - ``5_route_drc.rpt`` lists no violation
   * - Equivalence
     - The checker exits with status 0

The routed netlist (``6_final.v``, without fill, tap and decap cells) is proved against a
reference written from the RTL with the same parameters as synthesis. The macros are black boxes,
compared at their pins. Registers are matched freely, because layout resizes, buffers and merges
logic, and the stages folder of synthesis guides the search. A proof that does not finish within
``EQUIV_BUDGET`` seconds (3,600 by default) fails.

Where the final extraction finds shorts left by the router, it keeps no parasitics and the run
ends without ``6_signoff.rpt``. You can then time the routed database by wire estimates with::

   make pnr-route-timing UNIT=gfr_scoreboard BUILD=0

which writes ``route_timing.rpt`` into the run's folder. These figures are only a guide and never
pass a run.

Layout results
~~~~~~~~~~~~~~

The figures below were measured with the make target named in each row, on the large build for
the units and on the small build for ``gfr_top``. Area is in square microns and includes the
macros, cells include the macros and leave out fill, tap and decap cells, and slack is in
picoseconds. Where the final extraction refused the layout, the cell count, area and unrouted
nets are not known (a dash), and the slack in parentheses is the estimate of
``make pnr-route-timing`` with the same ``UNIT`` and ``BUILD``. A unit that is not listed was not
laid out.

The Settings column names the settings of each run. The first settings are those of the table
above without the macro pin placement, the unit port delays and the splitter's setup margin. The
second settings are the current ones, in which only ``gfr_buffer`` has its macros placed by hand
and only ``gfr_req_splitter`` has a setup margin. The first row of the small build is kept to
show the faults that the macro pin placement removed.

The RTL column tells whether the unit's files were the same at the run as they are now
(Current) or have changed since (Earlier). An earlier row shows how the unit laid out then and
says nothing about its present RTL. The rows of the small build and ``gfr_scoreboard`` were taken
again after the scoreboard's function write was moved a cycle later. The small build took
1,245 s to lay out and 318 s to prove, and ``gfr_scoreboard`` 181 s and 17 s. The run of the small
build before that change passed as well (263,216 cells, setup 86 ps and hold 55 ps at the slow
corner, setup 448 ps and hold 6.4 ps at the fast corner). Its hold slack at the fast corner,
3.5 ps in the last run, is the thinnest of every run.

The rows of the small build, ``gfr_scoreboard`` and ``gfr_req_splitter`` became earlier when the
issue broadcast was copied per unit, the scoreboard took its issue from a register and the
splitter's pick and read counts moved into ``gfr_split_pick`` and ``gfr_split_count``. These
three have not been laid out since. The package constants added for the copies change no other
unit.

.. list-table::
   :header-rows: 1

   * - Top
     - Target
     - Settings
     - RTL
     - Cells
     - Macros
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted
     - DRC
     - Equivalence
   * - ``gfr_top`` (small)
     - ``make pnr BUILD=1``
     - First
     - Earlier
     - --
     - --
     - --
     - (42)
     - (50)
     - (393)
     - (11)
     - --
     - 406
     - proved
   * - ``gfr_top`` (small)
     - ``make pnr BUILD=1``
     - Second
     - Earlier
     - 262,253
     - 21
     - 52,241
     - 53
     - 54
     - 429
     - 3.5
     - 0
     - 0
     - proved
   * - ``gfr_irq``
     - ``make pnr UNIT=gfr_irq``
     - Second
     - Current
     - 1,464
     - 0
     - 172
     - 720
     - 92
     - 973
     - 40
     - 0
     - 0
     - proved
   * - ``gfr_scoreboard``
     - ``make pnr UNIT=gfr_scoreboard``
     - Second
     - Earlier
     - 22,673
     - 8
     - 5,343
     - 317
     - 72
     - 831
     - 36
     - 0
     - 0
     - proved
   * - ``gfr_timeout``
     - ``make pnr UNIT=gfr_timeout``
     - Second
     - Current
     - 7,977
     - 8
     - 3,298
     - 535
     - 78
     - 884
     - 34
     - 0
     - 0
     - proved
   * - ``gfr_desc_intake``
     - ``make pnr UNIT=gfr_desc_intake``
     - Second
     - Current
     - 8,881
     - 4
     - 2,288
     - 208
     - 84
     - 454
     - 15
     - 0
     - 0
     - proved
   * - ``gfr_reconfig``
     - ``make pnr UNIT=gfr_reconfig``
     - Second
     - Current
     - 13,141
     - 0
     - 1,604
     - 344
     - 63
     - 523
     - 35
     - 0
     - 0
     - proved
   * - ``gfr_regs``
     - ``make pnr UNIT=gfr_regs``
     - Second
     - Current
     - 23,519
     - 0
     - 3,000
     - 551
     - 79
     - 622
     - 36
     - 0
     - 0
     - proved
   * - ``gfr_buf_writer``
     - ``make pnr UNIT=gfr_buf_writer``
     - Second
     - Current
     - 32,626
     - 12
     - 7,824
     - 447
     - 81
     - 839
     - 28
     - 0
     - 0
     - proved
   * - ``gfr_tag_mgr``
     - ``make pnr UNIT=gfr_tag_mgr``
     - Second
     - Current
     - 46,154
     - 8
     - 8,767
     - 221
     - 59
     - 755
     - 36
     - 0
     - 0
     - proved
   * - ``gfr_stats``
     - ``make pnr UNIT=gfr_stats``
     - Second
     - Current
     - 30,915
     - 0
     - 5,716
     - 804
     - 67
     - 1054
     - 35
     - 0
     - 0
     - proved
   * - ``gfr_buf_alloc``
     - ``make pnr UNIT=gfr_buf_alloc``
     - Second
     - Current
     - 32,815
     - 0
     - 4,549
     - 640
     - 86
     - 951
     - 36
     - 0
     - 0
     - proved
   * - ``gfr_egress``
     - ``make pnr UNIT=gfr_egress``
     - Second
     - Current
     - 66,162
     - 37
     - 18,293
     - 216
     - 50
     - 463
     - 34
     - 0
     - 0
     - proved
   * - ``gfr_release_seq``
     - ``make pnr UNIT=gfr_release_seq``
     - Second
     - Current
     - 101,939
     - 4
     - 15,303
     - 160
     - 60
     - 732
     - 21
     - 0
     - 0
     - proved
   * - ``gfr_req_splitter``
     - ``make pnr UNIT=gfr_req_splitter``
     - Second
     - Earlier
     - 131,133
     - 12
     - 21,962
     - 42
     - 42
     - 388
     - 20
     - 0
     - 0
     - proved
   * - ``gfr_cpl_check``
     - ``make pnr UNIT=gfr_cpl_check``
     - Second
     - Current
     - 101,755
     - 12
     - 16,510
     - 160
     - 59
     - 451
     - 29
     - 0
     - 0
     - proved
   * - ``gfr_buffer``
     - ``make pnr UNIT=gfr_buffer``
     - Second
     - Current
     - 103,978
     - 16
     - 58,929
     - 162
     - 72
     - 413
     - 10
     - 0
     - 0
     - proved

On three cores of a shared machine a unit took from 81 s (``gfr_irq``) to 27 minutes
(``gfr_req_splitter``) to lay out with the first settings, and the small build 34 minutes. The
proof of a unit took at most 375 s (``gfr_req_splitter``), and that of the small build 338 s.
With the second settings the router converges faster, and ``gfr_release_seq`` took 886 s against
906 s, ``gfr_egress`` 523 s against 1,191 s, ``gfr_tag_mgr`` 483 s against 544 s, ``gfr_buf_writer``
322 s against 686 s, ``gfr_timeout`` 141 s against 626 s, ``gfr_scoreboard`` 221 s against 322 s
and ``gfr_req_splitter`` 1,045 s against 1,632 s. Their proofs took from 11 s to 186 s.

The runs on the current RTL were made with ``LAYOUT_CORES=2``, two runs at a time, on a machine
loaded by other jobs. Each target synthesized its top first. The table gives the synthesis
figures by the layout estimate and the run times of the layout and the proof.

.. list-table::
   :header-rows: 1

   * - Top
     - Target
     - Cells
     - Registers
     - Area
     - Slack (ps)
     - Layout (s)
     - Proof (s)
   * - ``gfr_top`` (small)
     - ``make pnr BUILD=1``
     - 230,713
     - 53,354
     - 49,048
     - 10
     - 1,165
     - 212
   * - ``gfr_req_splitter``
     - ``make pnr UNIT=gfr_req_splitter``
     - 109,943
     - 18,235
     - 20,015
     - 39
     - 1,546
     - 263
   * - ``gfr_release_seq``
     - ``make pnr UNIT=gfr_release_seq``
     - 88,432
     - 14,429
     - 14,240
     - 26
     - 623
     - 103
   * - ``gfr_tag_mgr``
     - ``make pnr UNIT=gfr_tag_mgr``
     - 40,556
     - 7,352
     - 8,276
     - 7
     - 422
     - 33
   * - ``gfr_egress``
     - ``make pnr UNIT=gfr_egress``
     - 50,844
     - 10,392
     - 16,941
     - 4
     - 422
     - 66
   * - ``gfr_buf_writer``
     - ``make pnr UNIT=gfr_buf_writer``
     - 25,740
     - 5,622
     - 7,220
     - 4
     - 321
     - 19
   * - ``gfr_reconfig``
     - ``make pnr UNIT=gfr_reconfig``
     - 8,845
     - 1,722
     - 1,287
     - 314
     - 161
     - 5
   * - ``gfr_buf_alloc``
     - ``make pnr UNIT=gfr_buf_alloc``
     - 29,065
     - 4,514
     - 4,209
     - 6
     - 220
     - 28
   * - ``gfr_buffer``
     - ``make pnr UNIT=gfr_buffer``
     - 78,602
     - 20,768
     - 56,141
     - 39
     - 742
     - 43

The first run of ``gfr_req_splitter`` on this RTL repaired setup to zero and missed setup at WC
by 5.7 ps (see `Failing paths`_). Its layout took 1,326 s, and its routed netlist was proved
equal in 250 s. The table gives the run with the setup margin, which used the same netlist.

``gfr_cpl_check`` was laid out earlier on RTL that has not changed since, with the same
settings and ``LAYOUT_CORES=2``. Its target synthesized it first (86,207 cells, 14,017 registers,
15,198 square microns and 39 ps of slack). The layout took 966 s and the proof 782 s.

Macro pin access
~~~~~~~~~~~~~~~~

The signal pins of the ``fakeregfile`` and ``fakeram7`` macros are 24 nm squares on M4 at one
edge of the macro, one every 0.144 um. The macro's M4 power straps are 96 nm wide and are exposed
from 48 nm behind the pin column up to the macro's M4 blockage at 0.1 um, and some pins lie 24 nm
or less from a strap in y. A pin alone is smaller than the M4 minimum area, so the router adds a
patch to every pin it connects.

With the first settings the router landed a V4 via in each pin on the nearest M5 track and placed
the patch on the far side of the via. Where that track fell inside the pin, the patch reached
toward the macro and met the power straps and the blockage. This gave every fault of the first
settings at the macros (``Metal Spacing``, ``Short``, ``Lef58SpacingEndOfLine`` and
``Lef58EolKeepOut`` on M4). Which pins were hit depended on where the macro placer had put each
macro against the M5 tracks, which is why ``gfr_desc_intake`` passed and why neither wider halos
nor a shift of the macros helped.

The M5 blockage over the pin column removes that choice. Every pin is reached by an M4 wire from
outside the macro, which meets the minimum area by its length, and the via is dropped at least
0.2 um away. Two runs of ``gfr_scoreboard`` were made side by side before the unit port delays
were added. The run that only moved the macros onto the track grid still had 655 violations after
the sixth round of the router and was stopped there. The run with the blockage went from 1,714
violations after the first round to none after the sixth.

With the second settings the small build routed with no violation (``make pnr BUILD=1``), against
406 with the first.

Buffer floorplan
~~~~~~~~~~~~~~~~

``gfr_buffer`` holds the 16 ``fakeram7_256x256`` macros of the 128 KiB buffer, one for each of the
four 256-bit lanes of each of the four banks. A macro is 33.25 um wide and 84 um high and carries
its 523 signal pins in one column along a long edge. The macros take 44,688 of the unit's 58,929
square microns, on a die of 380.82 um square.

The macro placer set the pin columns of four macros 2.1 um to 2.8 um from the back of another macro,
and by its own estimate the passages between macros were short of tracks. That arrangement was laid
out once for comparison, on an earlier version of the buffer's RTL, with ``make pnr-layout
UNIT=gfr_buffer MACRO_PLACEMENT_TCL=`` in a build folder of its own, without the proof. It also
routed with no violation and met timing (setup 226 ps at WC, hold 11 ps at BC), and the global route
was 11 % shorter, but it still overflowed by 271 tracks against 4 with the hand placement. The hand
placement is kept because it leaves the router that margin and does not depend on where the placer
puts the bank logic.

``pnr/buffer_macros.tcl`` places the macros before the macro placer runs, which then finds none
left to place. The two lanes of a pair stand back to back, 1 um apart, with their pin columns
facing out. Each bank takes two pairs, one above the other, and the pin columns face 60 um of rows
at the die side and 121 um between the two columns of pairs. The report after macro placement
(``macro room`` in ``2_2_floorplan_macro.log``) gives the clear width in front of every pin column.
With this placement the global route overflowed by 4 tracks, and the router finished with no
violation.

The small build places its four buffer macros with the macro placer, and three of their pin
columns face another macro at 2.5 um to 3 um. That run still routed with no violation, so the hand
placement is kept to ``gfr_buffer``.

Equivalence of the small build
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset synchronizer of ``gfr_top`` drives every asynchronous clear. With the checker's rule on
clock and clear pulses, the proof of the small build ends with no answer, because the rule finds
no partner of its own for the synchronizer's output register in the reference. The proof of
``gfr_top`` therefore runs without that rule, so glitches on its clears are not checked. The
units keep the rule.

Failing paths
~~~~~~~~~~~~~

The failing paths below were found with the first settings by ``make pnr-route-timing`` on the
routed databases of ``gfr_egress`` and ``gfr_req_splitter`` (``UNIT`` as named, ``BUILD=0``), by
wire estimates. The two of ``gfr_egress`` run through ports and come from a clock tree whose
insertion delay (276 ps at the macros, about 500 ps at the flip-flops) is large against port
delays that were then counted from the ideal clock edge.

.. list-table::
   :header-rows: 1

   * - Check
     - Start
     - End
     - Slack (ps)
     - Logic behind it
   * - ``gfr_req_splitter``, setup at WC
     - ``u_room.start_q[1]``
     - ``u_room.tag_ok_more_q[0]``
     - -1
     - The headroom check of the tag quota: a decode of the start register, a chain of five full
       adders and a compare in majority cells, 26 cells of logic. Eight hold buffers at the
       end take 218 ps, because a short path meets the same register. The synthesis list above
       already names this register as one to load from the registered pick.
   * - ``gfr_egress``, hold at WC
     - Input ``issue[39]``
     - ``u_info_ram`` macro, ``wdata_in[39]``
     - -177
     - An input buffer straight into the macro's write data, which has a 50 ps hold time and
       its clock 276 ps late. Hold repair padded the reset input but not these pins.
   * - ``gfr_egress``, setup at WC
     - ``u_job_fifo.read_ptr[1]``
     - Output ``brd_addr[31]``
     - -26
     - The job queue's read pointer through the buffer read address mux, 13 cells, launched
       498 ps late by the clock tree

In the whole design the ports of ``gfr_egress`` face registers on the same tree, so its two paths
were artifacts of laying the unit out alone. With the second settings a unit's port delays are
counted from the clock at one of its own flip-flops, and ``make pnr UNIT=gfr_egress`` meets setup
with 415 ps and hold with 38 ps at WC (the worst setup path now ends at ``brd_addr[3]``). The
hold path into ``u_info_ram`` assumes that the register driving ``issue`` in the whole design is
clocked as late as the flip-flops of ``gfr_egress``, which a balanced tree of the whole design
must hold to. The constraints of ``gfr_top`` are unchanged.

The ``gfr_req_splitter`` path lies in the RTL, and the splitter's headroom logic
(``gfr_split_room``) has changed since the first run. ``make pnr UNIT=gfr_req_splitter`` with the
second settings meets setup at WC with 13 ps, on a path from the ``func_cfg`` port into
``p1_pop``, and the path into ``u_room.tag_ok_more_q`` is not the worst of that run.

On the current RTL, with repair to zero, ``make pnr UNIT=gfr_req_splitter`` missed setup at WC
by 5.7 ps, from ``func_cfg[937]`` into ``p1_nblocks[4]``. The path takes 522 ps of input delay
and 34 cells of the P1 pick, and repair after global routing had left it at -2.6 ps. With the
setup margin of 20 ps the same netlist met setup at WC with 42 ps. In the whole design
``func_cfg`` is driven straight from registers of ``gfr_reconfig`` and ``gfr_regs``, so there the
path starts at a flip-flop and not 522 ps into the cycle.
