Synthesis and timing
====================

The design is synthesized for the ASAP7 kit at 575 MHz (a period of 1,739 ps) and timed at the
slow corner (SS, 0.63 V, 100 C) with the RVT standard cells. The buffer and every table over
4,096 bits map to the kit's ``fakeram7`` and ``fakeregfile`` macros through the RAM wrappers. The
cells that the platform bars from synthesis (the ``xp`` and ``x1p`` sizes, scan flip-flops and
clock gates) are not used.

The large build is synthesized whole, and laid out unit by unit, each unit of ``gfr_top`` at its
full large-build size. The small build is synthesized and laid out whole. Every run reads the same
constraints (``syn/gfr.sdc``) and the same layout settings (``pnr/config.mk``). Which tool runs
each step, and its version, is listed in ``tools/README.rst``.

Running synthesis
-----------------

You synthesize the whole large build (``gfr_top`` with ``BUILD`` = 0) with::

   make synth

and one unit as its own top with ``UNIT``::

   make synth-unit UNIT=gfr_cpl_check

``BUILD=1`` selects the small build in both targets. A unit takes its configuration from
``build_cfg(BUILD)``. The run ends with ``PASS synth``, or with ``FAIL synth`` and exit status 1
when the clock is missed. The netlist and reports are written in both cases.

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
     - Worst paths by the layout estimate, the worst endpoints under ideal clocks, those from
       register to register, those from the inputs and the worst outputs
   * - ``summary.txt``
     - Cells, registers, area and the slack by the layout estimate
   * - ``synth.log``
     - Everything that the run printed

The pass criterion is the slack by the estimate of the layout that synthesis makes. It adds wire
loads from the kit's LEF, the clock tree and the buffers that placement will put on large nets and
at the ports. Synthesis trades spare time for area, so a met clock shows only a few picoseconds of
slack. Where the clock is loose, ``summary.txt`` also gives the time that a build for speed would
have to spare.

The lists under ideal clocks time the netlist as it stands. Nets that layout will buffer still
carry their full fan-out there, so these lists are pessimistic and can show negative slack where
the estimate meets the clock. Use them to find the logic behind a path, and the estimate to decide
whether it fails. When one path misses by far, synthesis relaxes the whole clock, so other paths of
the same run then look worse than they are. Mend the worst path first.

On the large build ``make synth`` also judges the worst slack under ideal clocks. It passes at zero
or more, prints ``MISS`` while the slack is negative but no worse than the figure that the README's
known issues list as missed (``SYN_IDEAL_LISTED_PS`` in ``syn/synth.mk``, -100.2 ps), and fails
below that figure, so that a listed miss cannot grow unnoticed. The small build is judged by its
layout.

Running the layout
------------------

You lay out the small build whole with::

   make pnr BUILD=1

and one unit of the large build with::

   make pnr UNIT=gfr_irq

Without ``BUILD``, ``make pnr`` takes the small top and ``make pnr UNIT=<unit>`` the large build.
``make pnr-units`` lays out every unit of the large build in turn. Each run synthesizes its top
when the netlist is missing or older than the RTL or the constraints, runs the stock
OpenROAD-flow-scripts for ASAP7 from floorplan to GDS on three cores (``LAYOUT_CORES``), proves the
routed netlist equal to the RTL and prints one row of the results table. The results go to
``build/pnr/<top>_build<BUILD>/`` and the proof to ``build/equiv/<top>_build<BUILD>/``.

You can repeat the proof of a finished layout with ``make equiv`` and the same ``UNIT`` and
``BUILD``, and print the table of every run with ``make pnr-summary``, which fails on a run that is
missing. Where the final extraction finds shorts left by the router, the run ends without its
sign-off report, and ``make pnr-route-timing`` (same ``UNIT`` and ``BUILD``) times the routed
database by wire estimates. Those figures are a guide and never pass a run.

A run passes when every check below holds. ``pnr/signoff.tcl`` writes the figures after the final
extraction, and ``pnr/summary.py`` reads them with the router's DRC report and the verdict of the
proof. It fails on a missing report or section, on a line that it cannot parse, and on a proof
older than the routed netlist.

.. list-table::
   :header-rows: 1

   * - Check
     - Passes when
   * - Setup slack at WC and at BC
     - 0 ps or more on every path group, recovery included
   * - Hold slack at WC and at BC
     - 0 ps or more on every path group, removal included
   * - Unrouted nets
     - No net with two pins or more is without wires
   * - Router DRC
     - ``5_route_drc.rpt`` lists no violation
   * - Equivalence
     - The checker exits with status 0 within ``EQUIV_BUDGET`` seconds (3,600 by default)

The routed netlist (``6_final.v``, without fill, tap and decap cells) is proved against a
reference written from the RTL with the same parameters as synthesis. The macros are black boxes,
compared at their pins. The proof of ``gfr_top`` runs without the checker's rule on clock and clear
pulses, because the reset synchronizer's output register, which drives every asynchronous clear,
has no partner of its own in the reference and the proof then ends with no answer. Glitches on the
clears of the small build are therefore not checked. The units keep the rule.

Constraints
-----------

The constraints define one clock, ``clk``, and give every data port a maximum and a minimum delay.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock period
     - 1,739 ps
   * - Clock uncertainty
     - 30 ps for setup and 10 ps for hold
   * - Input drive and output load
     - ``BUFx2_ASAP7_75t_R`` and 4 fF
   * - Top's ports, input delay
     - 30 % of the period (maximum) and 5 % (minimum), from the ideal edge
   * - Top's ports, output delay
     - 30 % of the period (maximum) and -20 ps, an external hold time of 20 ps (minimum), from
       the ideal edge
   * - Ports between units
     - See `Port budgets`_
   * - Memory macros
     - Delays and setup checks derated by 1.50 late, delays by 0.71 early

The block runs on one clock that it shares with the controller interface. This is read as a clock
whose edge reaches the controller and the rest of the chip at the block's clock port, so the top's
ports are timed from the ideal edge, and the block's own clock tree counts inside its budget. A
unit that carries top ports keeps the ideal edge at those ports when it is laid out alone, just
as the small build does when it is laid out whole.

The setup uncertainty covers the period jitter of the clock, about 1.7 % of the period, and the
error of the extracted wires. The hold uncertainty covers variation between two clock pins that
the tree model does not show, and it leaves out jitter because both ends of a hold check see the
same edge.

The memory macros have one Liberty file each, characterized at the typical corner, and the same
file is read at both corners. To time them at the slow and fast corners, their delays and setup
checks are derated late by 1.50, and their delays early by 0.71. The factors are the ratios of the
clock-to-output delay of ``DFFHQNx1_ASAP7_75t_R`` in the kit's SS and FF libraries to the same
delay in its TT library, at an input slew of 20 ps and a load of 2.88 fF (1.497 and 0.713), rounded
away from one. Inverters, buffers and simple gates of the same libraries gave 1.31 to 1.45 and
0.72 to 0.79 at the same points, so the flip-flop's ratios are the widest. The router cannot limit a
derate to one corner, so both factors apply at both corners. The late factor at the fast corner
makes only its setup checks more pessimistic, and the early factor at the slow corner only its
hold checks. The macros' hold time, a flat 50 ps in their Liberty files, is not scaled. Under the
late factor a ``fakeram7`` read takes 327 ps from the clock instead of 218 ps.

Port budgets
~~~~~~~~~~~~

A port of a unit that is also a port of ``gfr_top`` keeps the top's budget. A port between two
units shares one period with the unit at the other end of its net: the launching unit's share
before its output, a wire allowance and the capturing unit's share after its input add up to
one period. A path that crosses from one unit into another is then checked against one period in
the whole design, although each unit is laid out alone.

.. list-table::
   :header-rows: 1

   * - Share of the period
     - Default
     - Output delay of the launching unit
     - Input delay of the capturing unit
   * - Launching unit, clock to output
     - 30 %
     - 70 % of the period
     - --
   * - Wire between the units
     - 10 %
     - --
     - --
   * - Capturing unit, input to register
     - 60 %
     - --
     - 40 % of the period

Most unit outputs leave a register or a shallow decode, so the capturing unit takes the larger
share. In the synthesis runs below, an output took from about 130 ps (a register alone, with its
port buffer) to 470 ps (a register behind a decode) of the launching share.

For hold, an output between units is held 40 ps past the launching unit's own tree edge, and the
input at the other end is timed as changing 10 ps after the capturing unit's own tree edge. The
30 ps between the two is the allowance for skew between unit trees: a capturing tree up to 30 ps
later than the launching one still sees its hold met. Each unit builds its own tree, and the top
can balance the unit trees against one another only to within its own skew target, which is some
tens of picoseconds for trees of 50 ps to 500 ps of insertion delay. No minimum wire delay is
counted. A setup path between two units meets the setup uncertainty in both runs, so it keeps
30 ps more than a path inside one unit, which covers the same skew.

Nets on which one side is known to be long get a split of their own. They are listed in
``syn/net_budgets.txt`` with the reason for each, and every row adds up to one period. A row with a
short launching share is checked in the synthesis of the driving unit, so a row cannot hide logic
in front of a port.

.. list-table::
   :header-rows: 1

   * - Nets
     - Launch, wire, capture
     - Reason
   * - ``sh_func_cfg``
     - 25 %, 2 %, 73 %
     - Launched from registers and passed through the reconfiguration controller into
       ``func_cfg`` and ``stream_cfg``, with at most one gate on the way. The controller lies on
       the route from the drivers to the readers, so the two legs share one wire allowance and the
       controller keeps 7 % between them.
   * - ``sh_stream_cfg``
     - 22 %, 2 %, 76 %
     - As ``sh_func_cfg``, but each bit passes an inverter and a gate with its stream's close flag,
       so the controller keeps 10 %. The register file launches from registers and gives up the
       difference.
   * - ``stream_closing``
     - 24 %, 2 %, 74 %
     - As ``sh_stream_cfg``, through the gate alone, so the controller keeps 8 %
   * - ``func_cfg``, ``stream_cfg``
     - 34 %, 2 %, 64 %
     - The second leg of the same routes
   * - ``stream_in_reset``
     - 50 %, 5 %, 45 %
     - A pick by each stream's function among the controller's reset states, behind the shadow
       settings
   * - ``tmo``
     - 25 %, 5 %, 70 %
     - Timer events leave a register of the timer wheel and decide the checker's ready
   * - ``tmo_ready``
     - 60 %, 10 %, 30 %
     - The checker's ready is worked out in the cycle from its pending event picks, and the timer
       wheel only steps its output queue on it.
   * - ``bwr_valid``, ``bwr``
     - 14 %, 3 %, 83 %
     - Bank writes leave registers of the buffer writer. Each bit leaves a flip-flop with
       asynchronous reset, which the kit has in one size only, through an inverter and the port
       buffer, about 185 ps at WC.
   * - ``brd_busy``
     - 17 %, 3 %, 80 %
     - Each bank's busy flag leaves a register, and the egress turns the flags into its read
       request in the same cycle.
   * - ``brd_valid``, ``brd_addr``
     - 45 %, 3 %, 52 %
     - The egress read request, behind the busy flags
   * - ``brd_gnt``
     - 70 %, 3 %, 27 %
     - The grant follows the read request through a gate. The egress takes its tokens on the busy
       flags and only checks the grant, so the grant has no path in the egress.
   * - ``bwr_done``
     - 15 %, 3 %, 82 %
     - The write done leaves a register of the bank.

The bank nets once formed a loop over three units in one cycle. The writer's bank write decided
the bank's busy flag, the egress turned the flags into its read request, and the bank's write done
followed that request back into the writer's report logic. The loop was about 90 ps longer than one
period less the wire allowances, and a register on the write done alone would have added a cycle to
the idle latency. It is cut in the bank, with no cycle added on that path. The busy flag is decided
a cycle ahead from the queue's count and ages, so no push of the cycle reaches it, and the write
done is registered. A lone push that finds its bank's queue empty and unread is written to the
macros in its own cycle, which saves the cycle that the register on the write done costs. The
path that is left runs from the busy registers through the egress read request into the bank's
macros and queue, in two units.

``syn/unit_ports.tcl`` lists, for each unit, its ports that are ports of ``gfr_top`` and its ports
on nets with a split of their own. It is generated by ``syn/unit_ports.py`` from the instances in
``rtl/gfr_top.sv`` and from ``syn/net_budgets.txt``, and must not be edited. ``make synth``, ``make
synth-unit`` and ``make pnr`` refuse to run when the table no longer matches the top, so after a
change of the top's ports or instances, or of a row, you regenerate it with::

   python3 syn/unit_ports.py

A path from an input of a unit straight to an output is checked against what both budgets leave,
which for two ports between units is less than nothing under the defaults. Such a path is found by
its failing synthesis run and gets a register or a row of its own.

Exceptions
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - ``rst_n`` of ``gfr_top`` is not timed.
     - It is asynchronous and enters through the reset synchronizer. A unit's ``rst_n`` stands for
       the synchronizer's output and is timed like a data input.
   * - Asynchronous reset pins are not timed before placement.
     - The synchronized reset net is not yet buffered, so its recovery time would only measure the
       missing tree. ``pnr/reset_timing.tcl`` lifts the exception before clock tree synthesis, so
       recovery and removal are timed from then on.
   * - The delays of a unit's ports between units are given from the clock at one of its own
       flip-flops (``-reference_pin``). Its ports that are ports of ``gfr_top`` keep the ideal
       edge.
     - A unit laid out alone clocks its registers through its own tree, about 500 ps after the
       ideal edge, while its neighbours in the whole design sit on the same balanced tree and
       launch and capture its ports as late as its own registers. The top's ports meet the
       controller at the ideal edge. Synthesis estimates the tree itself and reads no reference
       pin, so the synthesis script asks for the delays between units on a virtual clock of the
       same period, which it times from the edge at the registers, and keeps the top's ports on
       ``clk``. The log of every run lists each port group with its clock and edge.
   * - Hold is not checked on a path from a port between units straight to another port
       between units.
     - Every unit tree lies within the skew allowance of every other, so the output hold of the
       unit that launches such a path already covers the unit that captures it, and the unit in
       between needs no delay of its own. Checked in that unit alone, the path would pay the
       allowance twice. In ``gfr_reconfig`` this forced hold buffers into the pass-through from
       ``sh_stream_cfg`` to ``stream_cfg``, and that path then missed setup.
   * - ``gfr_req_splitter`` repairs setup to 20 ps past zero (``SETUP_SLACK_MARGIN``).
     - Repair to zero left its paths from ``func_cfg`` into the P1 registers a few picoseconds
       short once the wires were routed.

Layout settings
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - Corners
     - WC (SS, 0.63 V, 100 C) for the flow's own steps, WC and BC (FF, 0.77 V, 0 C) for repair
       and sign-off
     - The standard cell libraries give these operating conditions (``PVT_0P63V_100C`` and
       ``PVT_0P77V_0C``). The macros have one Liberty file each, characterized at 0.7 V and 25 C
       (operating conditions ``tt_1.0_25.0``), which is read at both corners and derated (see
       `Constraints`_).
   * - Core
     - 40 % utilization, square, 2 um margin
     - Leaves room for buffers, the clock tree and hold repair
   * - Macro halo
     - 2 um on every side
     - Wider halos left more router DRC violations at the macro pins, not fewer.
   * - Macro pins
     - Each macro is moved by less than one track so that its pins are centred on M4 tracks and
       the outer pin edge lies on an M5 track, and M5 is blocked over the pin column from 0.2 um
       outside the macro to 0.1 um inside it (``pnr/macro_grid.tcl``, ``MACRO_PIN_KEEPOUT``).
     - The 24 nm pins are smaller than the M4 minimum area. A via dropped inside a pin makes the
       router patch the pin toward the macro's power straps, which gave every macro-pin fault seen
       without this setting. With M5 blocked, every pin is reached by an M4 wire from outside.
   * - Buffer macros
     - Placed by hand for ``gfr_buffer`` (``pnr/buffer_macros.tcl``): two columns of back-to-back
       pairs, four pairs high, the free width shared 1:2:1. A die too narrow for two columns takes
       one.
     - Every pin column of 523 pins faces at least 60 um of open rows. The macro placer put some
       pin columns 2 um from the back of another macro, and its global route overflowed by 271
       tracks against 4.
   * - Pins
     - M4 and M6 horizontal, M5 and M7 vertical, one track apart
     - Some units have more port bits than their die has places at the usual spacing
       (``gfr_irq`` has 1,530 on a die of 22 um).
   * - Hold margin
     - 10 ps
     - Covers the change from placement estimates to extracted wires

Results
-------

Synthesis of the units
~~~~~~~~~~~~~~~~~~~~~~

Each unit of the large build was synthesized alone under the present constraints, on the RTL of
this document, with the target named in its row. For every unit but ``gfr_regs`` that run was the
synthesis step of the unit's ``make pnr`` in `Layout`_. Area is in square microns and includes the
macros. Slack is in picoseconds by the layout estimate and counts the clock uncertainty, and the
ideal-clock column gives the worst slack of the netlist under ideal clocks, which is pessimistic
(see `Running synthesis`_). The last column names the tightest path by the layout estimate.

====================  =========================================  =======  =========  ======  =====  ============  ============================================================================
Unit                  Target                                     Cells    Registers  Area    Slack  Ideal clocks  Tightest path
====================  =========================================  =======  =========  ======  =====  ============  ============================================================================
``gfr_irq``           ``make synth-unit UNIT=gfr_irq``           842      165        133     263    278           ``abort_stream`` to ``func_status_q``
``gfr_timeout``       ``make synth-unit UNIT=gfr_timeout``       11,192   2,224      3,938   6      -0.4          ``accept_tag`` to ``write_accept_span``
``gfr_desc_intake``   ``make synth-unit UNIT=gfr_desc_intake``   7,216    1,266      2,167   9      44            ``pop_rd_stream`` to ``pop_rd_desc``
``gfr_reconfig``      ``make synth-unit UNIT=gfr_reconfig``      8,930    1,706      1,288   0      -1.4          ``stream_closing`` to ``stream_cfg``
``gfr_regs``          ``make synth-unit UNIT=gfr_regs``          16,245   3,133      2,495   15     48            ``st_func_q`` to ``sh_stream_cfg``
``gfr_stats``         ``make synth-unit UNIT=gfr_stats``         30,613   8,737      5,879   243    343           ``read_q`` to ``select_high_q``
``gfr_buf_alloc``     ``make synth-unit UNIT=gfr_buf_alloc``     28,638   4,505      4,160   4      49            ``u_pool.queue`` to ``blk_head``
``gfr_buf_writer``    ``make synth-unit UNIT=gfr_buf_writer``    27,716   5,902      7,555   0      -29.5         block map read data to ``g_track`` head match flags
``gfr_tag_mgr``       ``make synth-unit UNIT=gfr_tag_mgr``       41,757   7,871      8,442   -28    -12           ``u_tag_pool.queued`` to ``realloc_tag_head``
``gfr_scoreboard``    ``make synth-unit UNIT=gfr_scoreboard``    26,014   4,468      10,305  25     70            ``sc_slot`` to ``write_progress``
``gfr_buffer``        ``make synth-unit UNIT=gfr_buffer``        87,795   20,776     57,221  6      -108          ``brd_valid`` to ``g_bank[1].u_bank.poison_stage1``
``gfr_cpl_check``     ``make synth-unit UNIT=gfr_cpl_check``     119,290  24,686     21,437  19     -3.4          ``u_tags.reset_doom_func_q`` to ``u_tags.tag_doomed``
``gfr_egress``        ``make synth-unit UNIT=gfr_egress``        80,300   14,593     22,798  28     -45           ``u_intake.slot_lo`` to ``brd_valid``
``gfr_release_seq``   ``make synth-unit UNIT=gfr_release_seq``   92,528   15,114     14,845  2      -98           ``u_list.append_stream`` to ``stream_reads_left``
``gfr_req_splitter``  ``make synth-unit UNIT=gfr_req_splitter``  106,519  21,460     19,980  36     -184          ``tag_avail`` to ``tag_fetch``
====================  =========================================  =======  =========  ======  =====  ============  ============================================================================

One unit misses the clock by the layout estimate: ``gfr_tag_mgr`` by 28 ps, from its tag pool's
queue to the ``realloc_tag_head`` port, which the estimate charges with both port budgets. Its
synthesis run ends with ``FAIL synth``, and its layout in `Layout`_ meets setup and hold at both
corners. The figures of the units move by tens of picoseconds from run to run, because synthesis
spends the time that the estimate leaves on area. Under ideal clocks the worst path of
``gfr_buffer`` (-108 ps) runs from the ``brd_valid`` input to the enables of a bank's queue data,
that of ``gfr_egress`` (-45 ps) from its bank sequencer to the ``brd_addr`` output, and that of
``gfr_req_splitter`` (-184 ps) from its reissue slot register to the ``ri_cancel`` outputs, a
register that drives about 20 loads through the smallest inverter.

The row of ``gfr_egress`` includes the guard check. The guard's paths run from the group rotation
of the mixed beat through the CRC shares and the combine to the state register of the next beat,
which the forward of a back-to-back beat of one stream reaches. The stream's state is selected a
cycle ahead, from a registered one-hot of the stream, together with its distance to the PI field
and the group masks, and the write back lands a cycle later from a registered one-hot, so the
fan-out to every stream's state is not on the combine.

The residue forward of the mix stage registers the compare of the RAM read's stream with the stream
written in that cycle together with the RAM read, because its select drives every residue bit and,
through it, the error code of the mixed beat.

Whole design
~~~~~~~~~~~~

Both runs were made under the present constraints, on the RTL of this document, each on a machine
loaded with other jobs. The large run was made with four threads, and the small run is the
synthesis step of ``make pnr BUILD=1`` with two. Area is in square microns and includes the macros, and slack is in picoseconds,
with the clock uncertainty counted.

.. list-table::
   :header-rows: 1

   * - Build
     - Target
     - Cells
     - Registers
     - Macros
     - Area
     - Slack
     - Ideal clocks
     - Run time
   * - Large
     - ``make synth``
     - 685,798
     - 136,506
     - 143
     - 182,852
     - 53
     - -99
     - 90 s
   * - Small
     - ``make synth BUILD=1``
     - 255,095
     - 58,824
     - 24
     - 53,898
     - 34
     - -73
     - 26 s

The macros of the large build are 16 ``fakeram7_256x256`` for the buffer, 108
``fakeregfile_128x64`` and 19 ``fakeregfile_64x64``, and those of the small build 4
``fakeram7_256x256``, 9 ``fakeregfile_128x64``, 7 ``fakeregfile_32x46`` and 4
``fakeregfile_64x64``. The large run's worst endpoints under ideal clocks, by source and endpoint
net, are these:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Worst slack under ideal clocks (ps)
   * - the completion port's ``cpl_valid``, timed from the ideal edge
     - ``u_timeout.out_event`` and ``out_count``
     - -99
   * - ``u_timeout.write_now``
     - rows of ``u_timeout.u_quar_deadline`` and ``u_active_deadline``
     - -79
   * - ``u_release_seq.u_list.seen_copy_slot``
     - ``u_release_seq.u_list.head_pick`` and ``pop_q_leave``
     - -75
   * - ``u_reconfig.blk_quota_q``
     - ``u_req_splitter.u_room.two_reads_q``
     - -74

The first row is the completion port's valid, which reaches the checker's accept and, through
it, the timer wheel's output event in the same cycle, and fans out to about 300 loads on the way.
The estimate, which buffers these nets, meets the clock. The report lanes' slot into the
scoreboard's progress array, the writer's report head into its lanes, the splitter's first cut
into its stream table and the egress's lookup into its job queue, the worst paths of the RTL
before, are not among the run's 200 worst endpoints from register to register, the last of which
has -24 ps. Paths of units that did not change
move by tens of picoseconds between runs, and by up to about 200 ps on nets of high fan-out that
synthesis leaves unbuffered for layout, so the ideal-clock figure is not a stable measure.

Layout
~~~~~~

The runs below were made under the present constraints, with the target in each row, on the RTL of
this document, two or three at a time with two or three cores each. Each run laid out a netlist synthesized under
the same constraints. Cells include the macros and leave out fill, tap and decap cells, area is in
square microns, slack is in picoseconds and counts the clock uncertainty, and the last two columns
give the run times of the layout and the proof in seconds. The runs of ``gfr_irq``,
``gfr_timeout``, ``gfr_stats`` and ``gfr_buf_alloc`` were made before the rows of ``bwr``, ``sh_stream_cfg`` and ``stream_closing`` changed and before hold
was left unchecked from one port between units to another. Neither change reaches them, because
none of their ports is on those nets and a timing run of their netlists finds no path from a port
between units to another.

====================  ==================================  =======  ======  ======  ========  =======  ========  =======  ========  ===  ===========  ======  =====
Top                   Target                              Cells    Macros  Area    Setup WC  Hold WC  Setup BC  Hold BC  Unrouted  DRC  Equivalence  Layout  Proof
====================  ==================================  =======  ======  ======  ========  =======  ========  =======  ========  ===  ===========  ======  =====
``gfr_irq``           ``make pnr UNIT=gfr_irq``           1,530    0       185     300.3     26.9     404.5     9.6      0         0    proved       40      1
``gfr_scoreboard``    ``make pnr UNIT=gfr_scoreboard``    31,546   24      10,846  266.9     29.7     388.2     9.2      0         0    proved       60      3
``gfr_timeout``       ``make pnr UNIT=gfr_timeout``       13,557   8       4,151   159.3     35.4     292.5     14.4     0         0    proved       81      5
``gfr_desc_intake``   ``make pnr UNIT=gfr_desc_intake``   9,332    4       2,350   107.7     25.5     135.9     10.9     0         0    proved       41      1
``gfr_reconfig``      ``make pnr UNIT=gfr_reconfig``      15,150   0       1,778   16.2      22.2     62.9      7.9      0         0    proved       61      4
``gfr_buf_writer``    ``make pnr UNIT=gfr_buf_writer``    37,861   12      8,453   14.1      28.5     121.0     9.4      0         0    proved       81      5
``gfr_tag_mgr``       ``make pnr UNIT=gfr_tag_mgr``       47,751   8       8,948   11.2      28.4     102.3     7.2      0         0    proved       80      4
``gfr_stats``         ``make pnr UNIT=gfr_stats``         33,481   0       6,126   294.5     23.5     399.9     8.3      0         0    proved       81      7
``gfr_buf_alloc``     ``make pnr UNIT=gfr_buf_alloc``     33,415   0       4,552   29.7      18.9     110.7     6.4      0         0    proved       80      14
``gfr_buffer``        ``make pnr UNIT=gfr_buffer``        122,927  16      60,863  31.9      19.2     126.4     11.2     0         0    proved       240     9
``gfr_release_seq``   ``make pnr UNIT=gfr_release_seq``   106,384  4       15,951  50.4      40.6     228.2     14.0     0         0    proved       220     30
``gfr_regs``          ``make pnr UNIT=gfr_regs``          24,950   0       3,166   72.1      23.0     217.4     7.7      0         0    proved       80      5
``gfr_egress``        ``make pnr UNIT=gfr_egress``        104,017  43      24,829  37.8      23.1     225.6     8.9      0         0    proved       140     16
``gfr_req_splitter``  ``make pnr UNIT=gfr_req_splitter``  133,749  12      22,380  82.3      13.7     153.8     9.2      0         0    proved       160     35
``gfr_cpl_check``     ``make pnr UNIT=gfr_cpl_check``     154,273  12      24,538  42.6      37.7     179.0     13.6     0         0    proved       180     26
``gfr_top`` (small)   ``make pnr BUILD=1``                290,544  24      57,288  90.5      45.6     425.7     11.4     0         0    proved       241     36
====================  ==================================  =======  ======  ======  ========  =======  ========  =======  ========  ===  ===========  ======  =====

Every unit in the table meets setup and hold at both corners, with every net routed, no router
DRC violation and its proof. The worst setup paths at WC end at output ports: ``slot_head`` of
``gfr_tag_mgr`` (11.2 ps), ``bwr`` of ``gfr_buf_writer`` (14.1 ps), ``stream_cfg`` of
``gfr_reconfig`` (16.2 ps), ``blk_head`` of ``gfr_buf_alloc`` (29.7 ps), ``bwr_done`` of
``gfr_buffer`` (31.9 ps), ``brd_addr`` of ``gfr_egress`` (37.8 ps, from the ``brd_busy`` input)
and ``cpl_ready`` of ``gfr_cpl_check`` (42.6 ps). The checker's ``cpl_ready`` is
``all_init_done`` passed through two buffers to a top port. The tightest hold is 6.4 ps at BC, in
``gfr_buf_alloc``, and 7.2 ps in ``gfr_tag_mgr``. The top input ``credit_count`` of
``gfr_release_seq`` is timed from the ideal edge. At BC its earliest change (87 ps after the edge)
comes before the clock reaches the unit's registers through its tree (about 140 ps), so layout
puts hold buffers on it. A ``fakeram7`` or ``fakeregfile`` read takes 327 ps from the clock at WC
under the macro derate.

Two settings follow from the pass-throughs of ``gfr_reconfig``. Hold is not checked from a port
between units straight to another, because such a path would pay the skew allowance twice, once
at each end, and the launching unit's output hold and the capturing unit's input minimum already
cover it. The rows of ``sh_stream_cfg`` and ``stream_closing`` give the controller 10 % and 8 %
of the period between its inputs and ``stream_cfg``. The row of ``bwr`` gives ``gfr_buf_writer``
14 % of the period, because its path to that port is a flip-flop, an inverter and a port buffer
with no size left to change.

The worst setup path of ``gfr_req_splitter`` at WC runs from its registered pick to the
``func_busy`` output.

Netlist simulation
------------------

You simulate the synthesized netlist of the small build with::

   make gls

The target synthesizes the small build first when its netlist is missing. An existing netlist is
used as it is, with a note when some RTL is newer, so run ``make synth BUILD=1`` after a change of
the RTL. The netlist runs with the ASAP7 standard cell models of the flow's ``asap7`` platform and
the macro models of ``rtl/sim_models.f``, with cell delays and timing checks off, so the run checks
the logic and not the timing. Synthesis keeps every port of ``gfr_top`` with its name and width, so
the testbenches connect to the netlist unchanged.

.. list-table::
   :header-rows: 1

   * - Check
     - What runs
     - Passes when
   * - ``gls_smoke``, ``gls_random``
     - The C++ testbench and reference model of the top-level tests around the netlist, with
       random start values and the seeds of the RTL runs
     - The test passes as it does on the RTL
   * - ``gls_reset_x``
     - ``dv/gls/tb_reset_x.sv`` on the netlist, four-state, every register unknown at the start,
       reset held for 16 cycles and every input at 0
     - Every port has the width of its type, the readies and valids are low during reset, and
       every control output is 0 or 1 from the first cycle after reset through initialization
       and 64 idle cycles
   * - ``gls_reset_x_rtl``
     - The same bench on the RTL of the small build
     - As for ``gls_reset_x``
   * - ``gls_reset_x_broken``
     - The same bench on a copy of the netlist in which the register behind ``s_axil_bvalid``
       has its asynchronous reset tied off
     - The bench fails and names ``s_axil_bvalid``

The control outputs are ``s_desc_tready``, ``desc_ret_valid``, ``rd_req_valid``, ``cpl_ready``,
``m_axis_tvalid``, ``m_axis_tlast``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_bvalid``,
``s_axil_arready``, ``s_axil_rvalid``, every bit of ``irq_func`` and ``irq_global``. Until ``cpl_ready`` rises, the bench also expects
``s_desc_tready``, the three AXI4-Lite readies, ``rd_req_valid`` and ``m_axis_tvalid`` low. You can
pick other top-level tests with ``GLS_TESTS``, such as ``make gls GLS_TESTS=smoke``.

The figures below come from ``make gls`` on the RTL of this document, on the netlist that the
synthesis step of ``make pnr BUILD=1`` wrote (255,095 cells, 58,824 of them registers). The checks
ran side by side and their run times were not kept.

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - ``gls_smoke``
     - Pass, 1 descriptor, 8 reads
   * - ``gls_random``
     - Pass, 400 descriptors, 2,534 reads, 16 reissues, a fifth of the descriptors checked
   * - ``gls_reset_x``
     - Pass
   * - ``gls_reset_x_rtl``
     - Pass
   * - ``gls_reset_x_broken``
     - Pass, the bench failed and named ``s_axil_bvalid``

The large build and the routed netlists are not simulated, and no delays are back-annotated.
