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
       clocks and the ten worst of them in full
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
     - 30 % and 5 % of the period
   * - Output delay, maximum and minimum
     - 30 % of the period and -20 ps (an external hold time of 20 ps)
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 4 fF
   * - ``rst_n``
     - Not timed, because it enters through the reset synchronizer
   * - Asynchronous reset pins
     - Not timed before placement, because the reset net is not yet buffered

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

Measured results
----------------

The figures below were measured with the make target named in each row, on the large build
unless the row says otherwise. Area is in square microns and includes the macros. Slack is by the
layout estimate, and the margin is the time that a build for speed would have to spare. A dash
marks a build that synthesis did not find loose, so it has no margin beyond its slack. A unit is
timed against the port budgets of the constraints, which are stricter than most of its neighbours
in the whole design, so a unit that misses alone can meet the clock at the top. The rows of
``gfr_top`` (large), ``gfr_req_splitter`` and ``gfr_cpl_check`` were measured after function reset
and stream abort were built, and those of ``gfr_release_seq`` and ``gfr_egress`` after their grant
and mixed beat registers were added. The other rows come from earlier runs of the same targets and
have not been taken again since. The register and macro counts of ``gfr_req_splitter`` were not
read again (a dash).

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
     - 591,195
     - 112,349
     - 121
     - 160,728
     - 86
     - --
   * - ``gfr_top`` (small)
     - ``make synth BUILD=1``
     - 182,480
     - 45,042
     - 19
     - 41,620
     - 27
     - 443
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
     - 106,331
     - --
     - --
     - 19,637
     - 14
     - --
   * - ``gfr_tag_mgr``
     - ``make synth-unit UNIT=gfr_tag_mgr``
     - 26,055
     - 4,768
     - 8
     - 6,334
     - 16
     - 665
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
     - 88,038
     - 13,991
     - 12
     - 15,278
     - 13
     - 390
   * - ``gfr_buf_writer``
     - ``make synth-unit UNIT=gfr_buf_writer``
     - 18,653
     - 3,956
     - 12
     - 6,023
     - 28
     - 878
   * - ``gfr_buffer``
     - ``make synth-unit UNIT=gfr_buffer``
     - 78,115
     - 20,736
     - 16
     - 56,120
     - 43
     - 439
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
     - 84,342
     - 14,273
     - 4
     - 13,911
     - 1
     - 539
   * - ``gfr_egress``
     - ``make synth-unit UNIT=gfr_egress``
     - 49,784
     - 10,333
     - 37
     - 16,832
     - 7
     - 396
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

``make synth`` on the large build meets the clock with 86 ps to spare by the layout estimate. Its
tightest paths there run from the checker's event stage into the event context RAM's read address
(86 ps) and from the splitter's registered headroom into the P1 registers (95 ps). Under ideal
clocks its worst slack is -231 ps. The worst endpoints under ideal clocks are listed below, grouped
by the logic behind them, with the change in the RTL that will fix each before layout.

.. list-table::
   :header-rows: 1

   * - Start
     - End
     - Slack (ps)
     - Fix in the RTL
   * - ``u_cpl_check.u_progress_ram`` read data
     - ``u_cpl_check.u_tags.tag_doomed``, ``tag_abort``, ``tag_active``
     - -231
     - The abort doom compares the stream of all 512 tags with the expired tag's stream, read from
       the event context in the same cycle. Register the doom request and apply it one cycle later,
       with the tag of the event stage forwarded.
   * - ``u_release_seq.u_list.head_index``
     - ``u_release_seq.u_list.fetch_req_valid``, ``normal_reads``
     - -214
     - The grant's stream selects the list update of every stream in the same cycle. The grant is
       registered before the list store updates its per-stream counts, and the registered grant
       addresses the link fetch.
   * - ``u_req_splitter.p1_valid``
     - ``u_req_splitter.u_room.func_fit_q``, ``tag_ok_more_q``
     - -204
     - The headroom registers are loaded from the reservation counts with the pick of the same
       cycle. Load them from the registered pick and forward the one pick in flight, as the pick
       already does.
   * - ``u_egress.u_pack.mx``
     - ``u_egress.u_pack.u_out_data_fifo`` entries
     - -174
     - The coarse rotation and the error zeroing fed the output queue write directly. The mixed
       beat is registered before the rotation and the queue, and passes the queue while it is
       empty.

The ideal-clock list is pessimistic because nets that layout will buffer still carry their full
fan-out there, but these paths must be fixed before layout. The slack figures of the table were
taken before the fixes of the release sequencer and the egress packer, and ``make synth`` has not
been run since.

The two units were synthesized alone after their fixes. ``make synth-unit UNIT=gfr_release_seq``
shows a worst slack of -9 ps under ideal clocks, on the path from the registered credit take
through the grant sizing into the spare grant register, where the take result fans out to the
credits of all 64 streams. This figure was taken after the candidate pick became one rotation
over all streams, and the pick's own paths into the candidate register keep at least 37 ps under
ideal clocks. The release sequencer also takes each grant's beats off the deficit and the credits in
the cycle after the grant, which took the subtractions and their fan-out to every stream off the
sizing path. ``make synth-unit UNIT=gfr_egress`` shows a worst slack of 51 ps under ideal clocks,
from the lookup stage into the job queue, and 101 ps into the mixed beat register.
