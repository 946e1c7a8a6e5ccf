Formal proofs
=============

The formal proofs run on the formal build (``BUILD`` = 2): 8 tags and request slots, 2 streams,
2 functions, 2 banks, a buffer of 2,048 bytes in 8 blocks, and an MRRS of up to 512 bytes. They are
run by SymbiYosys, which reads the RTL through Yosys's ``read_slang``. You start every proof with::

   make formal

Each property prints one ``PASS`` or ``FAIL`` line with its kind, depth and run time when its job
ends, and the run ends with the failures again and a line ``N passed, M failed``. A check that a
later step finds vacuous is printed a second time, as failed, and that verdict is the one counted. A
job that is undecided, times out, crashes or lacks one of its assertions fails every property it
holds. The logs and counterexample traces are written to ``build/work/formal/``.

Property modules
----------------

The properties live in property modules in ``dv/formal/``, which ``gfr_binds.sv`` binds into the
units that own the state. A module reads that state through its ports. The tag properties span the
checker's tag table and the tag manager, so their module is bound into ``gfr_top`` and its ports
reach both units by hierarchical names. No RTL file is changed.

Every property is written twice in its module. With ``FORMAL`` defined it is an immediate assertion,
the only form that the proofs accept. Otherwise it is a concurrent assertion, which is compiled
into the second simulator's top-level testbench builds (``tb_sim2_small`` and ``tb_sim2_large``)
and checked in the ``smoke``, ``random`` and ``random_live`` tests. A failed concurrent assertion
fails the test.

.. list-table::
   :header-rows: 1

   * - Module
     - Bound into
     - Properties
   * - ``gfr_pool_props``
     - ``gfr_free_pool`` (tag, slot and block pools)
     - ``p4_pool_owned_once``, ``p4_pool_queue_bound``, ``p4_pool_take_unowned``,
       ``p4_pool_release_owned``
   * - ``gfr_block_props``
     - ``gfr_buf_alloc``
     - ``p4_block_free_owned`` (each block that a read frees is in use and owned by the read's
       function), proved in the ``blocks`` job and checked in simulation
   * - ``gfr_bank_props``
     - ``gfr_bank``
     - ``p3_bank_no_overflow``, ``p3_bank_bound``, ``p3_bank_writer_rate``
   * - ``gfr_release_props``
     - ``gfr_release_seq``
     - ``p1_read_beats_once``, ``p1_read_order``, ``p1_grant_queue_order``,
       ``p5_head_grant_bound``, and the neighbour
       protocol ``p5_release_issue_free``, ``p5_release_zero_first``, ``p5_release_done_live``,
       ``p5_release_early_live``, ``p5_release_eg_done_last``, ``p5_release_credit_room``,
       ``p5_release_reset_quiesced``
   * - ``gfr_tag_props``
     - ``gfr_top`` (tag manager and the checker's tag table)
     - ``p2_live_tag_owned``, ``p2_issue_free_tag``, ``p2_reset_tags_doomed``, and the links
       between the two units ``p2_tags_release_linked``, ``p2_tags_free_linked``,
       ``p2_tags_quar_linked``, ``p2_tags_quar_end_linked``, ``p2_tags_quar_waiting``,
       ``p2_tags_issue_taken``, ``p2_tags_slot_free_done``, ``p2_tags_slot_free_owner``,
       ``p2_tags_reset_drained``, ``p2_tags_reset_doom_soon``, ``p2_tags_reset_issue_doomed``
   * - ``gfr_space_props``
     - ``gfr_check_verdict``
     - ``p3_write_in_read``, ``p3_progress_falls``, and the rule ``p3_space_progress_held``
   * - ``gfr_top_props``
     - ``gfr_top``
     - ``p3_cpl_ready_held``, ``p1_beat_framed``, ``p4_pool_release_read``
   * - ``gfr_egress_props``
     - ``gfr_egress``, in simulation and in the egress jobs only
     - ``p1_eg_beat_granted``, ``p1_eg_grant_framed``, ``p1_eg_byte_placed``
   * - ``gfr_split_props``
     - ``gfr_req_splitter``
     - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_address``, ``p1_cut_framed``,
       ``p1_cut_bounds``, ``p1_cut_queue_fit``, ``p1_cut_start_lane``, ``p1_cut_end_beat``,
       ``p1_cut_desc_off``, ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_issued``,
       ``p3_reserve_kept``, ``p3_reissue_same``
   * - ``gfr_writer_props``
     - ``gfr_top`` (the writer's ports, its rotate stage and report queue, and the banks' queues
       and memory ports), in the proof the harness ``gfr_writer_fv``, and in the ``top`` job for
       its free rules only
     - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands``,
       ``p3_writer_free_clean``, and the rules of its inputs ``p3_writer_in_frame``,
       ``p3_writer_in_live``, ``p3_writer_in_fits``, ``p3_writer_in_lane_once``,
       ``p3_writer_issue_owned``, ``p3_writer_end_idle``, ``p3_writer_free_reported``
   * - ``gfr_top_fv`` (proof harness only)
     - none
     - ``p1_byte_once``, ``p3_cpl_ready_kept`` and its helper ``ready_units_done``, and the
       initialization checks ``init_ports_closed`` and ``init_credits_ignored``
   * - ``gfr_init_fv`` (proof harness only)
     - none
     - ``init_state_planted``, ``init_read_planted``

``p1_eg_byte_placed`` follows one byte of a read through the egress. The proof picks the read and
the byte freely. In simulation the property module follows on every stream the next read issued
once the last followed byte has left, steps the byte's offset by 37 from one read to the next,
takes the byte's value as the bank returns it, and checks it in its output beat. At the end of a
run it prints how many bytes it checked, how many of them were zero filled or poisoned, and how
many waited for the read after their own.

``p1_byte_once`` follows a symbolic byte through a symbolic memory, which a simulation has no use
for, so it exists only in the proof harness. In simulation the bytes, their order and their error
marks are checked by the testbench's scoreboard against the reference model, and
``p1_beat_framed`` checks on every stream that only the last beat of a descriptor is partial and
that its bytes start at lane 0. The ``top`` job asserts ``p1_beat_framed`` through the binds, but
no beat leaves within its depth, and ``p1_byte_once`` checks the framing of the followed
descriptor's beats itself.

Proofs and checks
-----------------

A unit proof takes one unit, or a pair of units that share state, with its inputs free under the
assumptions below, and proves its invariant for every reachable state by k-induction or by ABC's
PDR. A unit check that PDR does not decide is run as a bounded check from reset instead. The whole
top is too large for induction on anything but its initialization flags, so the rules between
units are checked there by bounded model checking from reset, with the ABC ``bmc3`` engine.

An induction job runs at depth 2 or more. Its base case then checks the first step after the
harness's reset as well as the reset step, in which every property is switched off. At depth 1
the base case checks the reset step alone, and an early, wrong invariant of the splitter's cut
order passed the induction there and was caught only by a bounded run from reset. The jobs that
ran at depth 1 were moved to depth 2 and passed again, at about the same CPU time (``split_order``
8 s, ``split_front`` 18 s, ``split_reserve`` 25 s, ``release_order`` 27 s, ``egress`` 143 s and
``writer_free`` 231 s, each run alone on the loaded machine).

.. list-table::
   :header-rows: 1

   * - Job
     - Harness
     - Engine
     - Kind and depth
   * - ``pool``
     - ``gfr_pool_fv``, one ``gfr_free_pool`` of 8 entries and a queue of 4, as all three pools
       are built in the formal build
     - smtbmc with Yices
     - k-induction, depth 8
   * - ``blocks``
     - ``gfr_blocks_fv``, one ``gfr_buf_alloc`` of the formal build, with users that prefetch
       blocks, take them for a function and free only blocks that their reads hold
     - smtbmc with Yices
     - k-induction, depth 4
   * - ``bank``
     - ``gfr_bank_fv``, one ``gfr_bank`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 12
   * - ``tags``
     - ``gfr_tags_fv``, one ``gfr_tag_mgr`` and one ``gfr_check_tags`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 4
   * - ``space``
     - ``gfr_verdict_fv``, one ``gfr_check_verdict`` of the formal build
     - smtbmc with Yices
     - k-induction, depth 4
   * - ``release_order``
     - ``gfr_release_fv``, one ``gfr_release_seq`` of the formal build with its list store, and
       a shadow of every stream list
     - smtbmc with Bitwuzla
     - k-induction, depth 2
   * - ``egress``
     - ``gfr_egress_fv``, one ``gfr_egress`` of the formal build
     - smtbmc with Bitwuzla
     - k-induction, depth 2
   * - ``egress_byte``
     - ``gfr_egress_fv`` with the followed byte (``GFR_EGRESS_BYTE``), with ``p1_eg_byte_placed``
       only
     - ABC ``bmc3``
     - bounded, depth 10
   * - ``reach_egress_byte``
     - ``gfr_egress_fv`` with the followed byte, with an assertion that no followed byte read from
       the buffer leaves
     - ABC ``bmc3``
     - bounded, depth 10
   * - ``egress_byte_across`` (``make formal-full``)
     - As ``egress_byte``
     - ABC ``bmc3``
     - bounded, depth 11
   * - ``reach_egress_across`` (``make formal-full``)
     - As ``reach_egress_byte``, for a byte that leaves in the first beat of the read after its own
     - ABC ``bmc3``
     - bounded, depth 11
   * - ``egress_byte_induct`` (``make formal-full``)
     - ``gfr_egress_fv`` with the followed byte and its helper invariants
       (``GFR_EGRESS_BYTE_INDUCT``), assuming the ``egress`` job's invariants
     - smtbmc with Bitwuzla
     - k-induction, depth 4
   * - ``release_wait``
     - ``gfr_release_fv``
     - ABC ``bmc3``
     - bounded, depth 20
   * - ``top``
     - ``gfr_top_fv``, the whole ``gfr_top``, without ``p1_byte_once``, with the writer's free
       rules
     - ABC ``bmc3``
     - bounded, depth 40
   * - ``init``
     - ``gfr_init_fv``, two copies of ``gfr_top_fv`` with ``GFR_ENABLE_START``, compared at the
       start of ``byte_enable``
     - Boolector's ``btormc``
     - bounded, depth 32
   * - ``init_credits``
     - ``gfr_top_fv`` with ``init_credits_ignored`` only
     - Boolector's ``btormc``
     - bounded, depth 12
   * - ``init_read``
     - ``gfr_init_fv`` as in ``init``, with ``GFR_READ_START`` as well, compared at the start of
       ``byte_read``
     - Boolector's ``btormc``
     - bounded, depth 50
   * - ``reach_read``
     - ``gfr_top_fv`` from step 49, after the harness has sent the read of its own descriptor, with
       an assertion that the symbolic byte never leaves
     - Boolector's ``btormc``
     - bounded, depth 21
   * - ``byte_read``
     - ``gfr_top_fv`` from step 49, as ``reach_read``, with ``p1_byte_once`` only
     - Boolector's ``btormc``
     - bounded, depth 23 (72 from reset), last step only
   * - ``reach_request``
     - ``gfr_top_fv`` with an assertion that no read request is sent
     - ABC ``bmc3``
     - bounded, depth 40
   * - ``ready``
     - ``gfr_top_fv``, the whole ``gfr_top``, with ``p3_cpl_ready_kept`` only
     - smtbmc with Yices
     - k-induction, depth 2
   * - ``split``
     - ``gfr_split_fv``, one ``gfr_req_splitter`` of the formal build, without
       ``p1_cut_address`` and ``p3_reissue_same``. It reports the cut order properties only,
       because the jobs below prove the others
     - ABC ``bmc3``
     - bounded, depth 19
   * - ``reach_cut``
     - ``gfr_split_fv`` with an assertion that no descriptor of two or more reads ends at the
       issue port
     - ABC ``bmc3``
     - bounded, depth 19
   * - ``split_order``, ``split_track``, ``split_front``, ``split_cut``, ``split_reserve``,
       ``split_reissue``, ``split_bounds``
     - ``gfr_split_fv`` with the invariants of the splitter's state (see `Byte order by parts`_),
       one group of them proved in each job
     - smtbmc with Bitwuzla for ``split_track``, ``split_front`` and ``split_reissue``, with Yices
       for the others
     - k-induction, depth 2
   * - ``reach_reissue``
     - ``gfr_split_fv`` with an assertion that no reissue is sent
     - ABC ``bmc3``
     - bounded, depth 26
   * - ``split_lengths``, ``split_links``, ``split_count``, ``split_held``, ``split_stages``,
       ``split_queued``, ``split_backend``, ``split_tiling``, and ``split_held_address``,
       ``split_stages_address``, ``split_queued_address``, ``split_backend_address``,
       ``split_tiling_address`` (``make formal-full``)
     - ``gfr_split_fv`` with the cut order invariants of ``gfr_split_order_fv`` (see `Byte order
       by parts`_), one part of them proved in each job, and the cut properties in the tiling jobs
     - smtbmc with Bitwuzla, and with Yices for ``split_lengths``
     - k-induction, depth 2
   * - ``reach_enable`` (``make formal-full``)
     - ``gfr_top_fv`` from step 31, with an assertion that the symbolic byte never leaves
     - ABC ``bmc3``
     - bounded, depth 35
   * - ``byte_enable`` (``make formal-full``)
     - ``gfr_top_fv`` from step 31, with ``p1_byte_once`` only
     - Boolector's ``btormc``
     - bounded, depth 35 (66 from reset), last step only
   * - ``reach_deep`` (``make formal-full``)
     - ``gfr_top_fv`` from reset, with an assertion that the symbolic byte never leaves
     - ABC ``bmc3``
     - bounded, depth 56
   * - ``byte_deep`` (``make formal-full``)
     - ``gfr_top_fv`` from reset, with ``p1_byte_once`` only
     - ABC ``bmc3``
     - bounded, depth 53
   * - ``writer``
     - ``gfr_writer_fv``, one ``gfr_buf_writer`` and one ``gfr_buffer`` of the formal build, with
       its helper invariants, taking ``p3_writer_free_clean`` from ``writer_free``
     - smtbmc with Bitwuzla
     - k-induction, depth 4
   * - ``writer_free``
     - ``gfr_writer_fv`` with ``p3_writer_free_clean``, the two report lanes'
       ``p3_writer_report_written`` and ``p3_writer_report_lanes``, and the helper invariants of
       the writer's report queue, write tracking and release flags
     - smtbmc with Bitwuzla
     - k-induction, depth 2
   * - ``reach_write``
     - ``gfr_writer_fv`` with an assertion that the followed byte never lands from its bank's
       queue
     - ABC ``bmc3``
     - bounded, depth 8
   * - ``reach_write_bypass``
     - ``gfr_writer_fv`` with an assertion that the followed byte never lands in the cycle of its
       send
     - ABC ``bmc3``
     - bounded, depth 8

A bounded check that never reaches the stage it is about has checked nothing. The reach job
therefore asserts that no read request is sent, and passes only when the bounded run finds one.
The top-level checks on tag links, space and ownership count only when ``reach_request`` passes.
The byte check runs from three starts (see `Start of the byte check`_), the shortest in ``make
formal`` and the two deeper ones in ``make formal-full``. Each counts only when its reach job finds
the symbolic byte on the output within the same depth, and, for a planted start, only when the
init job of that start passes. The egress byte check counts only when ``reach_egress_byte`` finds a
followed byte, read from the buffer, on the output within its depth, which it first does at step 9.
A byte that passes through the residue first leaves at step 10, so ``make formal-full`` checks to
depth 11, with a reach job that finds a byte carried to the next read at step 10. The grant bound
and the grant order are
checked on the release sequencer alone instead.

The release harness drives both done lanes freely, with any error code on either lane. Its
assumptions take only that each done names a listed slot that is not yet done, that the two dones
of one cycle name different slots, and that no done arrives in its slot's issue cycle.

The release proof follows a symbolic stream and two symbolic slots, which are chosen freely at the
start and held. When the first slot is appended on the stream, its output beats are recorded, and
a second slot appended on the same stream while the first is open is recorded as well. Each grant
pushed to the output queue for either read must lie within the beats that the read has left and
must carry ``read_last`` exactly when it takes the last of them. A grant for the first slot is
allowed only while the read is open, so no read is granted after its last beat, and no grant for
the second read may come while the first is open. A function reset of the stream ends both reads.
A third check follows one grant, chosen freely as it is pushed, through the two-entry output
queue. It must leave the port unchanged, after the grants queued ahead of it and no others
(``p1_grant_queue_order``).

The order proof closes by induction in one step with the help of a shadow list. For every stream
the harness keeps the slots and remaining beats of its reads in append order, moved by the list's
own registered append, its registered grant and its function reset. The following invariants,
proved in the same job, tie the sequencer's state to the shadow:

* The window count plus the reads held in the link RAM equals the shadow's length, the window holds
  at most four reads, and reads sit in the RAM only behind a full window
  (``release_list_counted``).
* The window places from the head hold the shadow's first reads, slot and beats, except a place
  whose read is on its way from the RAM, and no place past the count is filled
  (``release_list_window``).
* A read in the fetch pipeline is the shadow's read at the place that it will land in, which is the
  fourth place while the RAM is read and the third or the fourth when it returns
  (``release_list_fetch``).
* The link RAM word of every read two places ahead of a read behind the window holds that read's
  slot and beats (``release_list_links``), and the tail registers hold the shadow's last two
  slots (``release_list_tail``).
* Every listed read is on one stream, once, is live in the property module's view and has not had
  its last grant, and the registered append names a live slot that is in no list
  (``release_list_apart``, ``release_list_append``).
* The registered grant names one stream, the current stream and the candidate are one-hot
  (``release_list_pop``, ``release_turn_onehot``).
* Each stream's registered head place is the one-hot of its head index, moved on by one when the
  registered grant takes the head out (``release_list_head``).
* The first followed read is open when, and only when, it is listed on the followed stream or about to be
  appended there, with the beats that the property module counts. The second one is listed while
  open, with its beats, and behind the first while both are open (``release_track_first``,
  ``release_track_second``, ``release_track_order``).
* The property module's queue count matches the output register and the spare, and the followed
  grant sits in the one that its place gives (``release_queue_placed``).

The order proof leaves the function weights, the beats of a read and the credit counts free. Only
the grant bound limits them.

The egress proof takes one ``gfr_egress`` with every input free under the rules in `Assumptions`_.
The property module counts, for every stream, the beats granted and not yet sent. A beat may
leave on a stream only while that count is not zero (``p1_eg_beat_granted``). It also follows one
grant on a symbolic stream, chosen freely when it is taken. At the take it records the beats owed
ahead of the grant, the grant's beats, and the framing that its read gives: the last beat of the
last grant of a descriptor's last read carries TLAST and the descriptor's remaining bytes
(counted from lane 0 of the output, from the read's place in the descriptor), a null beat carries
TLAST and no bytes, and every other beat is full with no TLAST. The grant's beats must then be the
next beats on its stream after those owed ahead of it, and each must be framed as recorded
(``p1_eg_grant_framed``). A beat that leaves early or late, a beat too many or too few in any
earlier grant of the stream, or a framing error moves a TLAST or a partial TKEEP off its place,
and the check fails. The bytes in a beat are not followed. In simulation the property module
keeps the beats and framing of every grant of every stream in a queue and checks each beat
against the oldest.

The byte check ``p1_eg_byte_placed`` follows one byte. At the issue of a read on the symbolic stream
the proof may pick that read and a byte offset k inside it, both chosen freely. The property module
works out, from the read's facts at issue, the buffer beat that holds the byte (host beat v = (start
lane + k) / DB at position v + start beat of the read's block row, and the bank that the position's
low bits select), the byte's lane in that beat, and its place in the output. Byte k of a
descriptor's first read is descriptor byte k, and a later read starts at lane -desc_off of the
output, so the byte's output lane is (out start + k) mod DB and it lies in output beat (out start +
k) / DB of the read, counted from the read's first output beat, where out start is 0 for a first
read and -desc_off mod DB otherwise. A byte in the beat after the read's last, which only a read
that does not end its descriptor has, leaves in the first beat of the next read of the stream. At
the read's done the module records its outcome. The first return of the byte's buffer beat after the
done, two cycles after a bank granted a read of it, gives the byte's value and its lane's poison
bit, and the harness assumes that every later return of that beat carries the same (a fixed memory).
When the read's first grant is taken the module counts, as for the followed grant, the beats owed
ahead and the stream's beats sent since. The byte's beat must then leave as the stream's beat at
that place, with TKEEP set in the byte's lane, and with the byte's value when it was received or
zero when it was not, and a TUSER error code no lower than the byte's own: the read's error code
when the byte was never received (at or past the error offset of a UR, CA or abort outcome, or any
byte of a read without blocks), the poison code when its lane was poisoned, and none otherwise. The
code is a lower bound because a beat carries the highest code among its bytes. A null beat or a new
descriptor taken on the stream before the byte's beat is granted drops the byte, as a function reset
drops the bytes that it cuts off, and a new byte may then be picked. The byte is followed through
the mask and mix stages, the stream's residue, the mixed-beat register, the output queue and the
output register, so the rotation from host to descriptor alignment, the residue carried from one
host beat and one read to the next, the zero fill and the error and poison marks are all checked on
it.

``make formal-full`` also tries the byte check by k-induction (``egress_byte_induct``), which does
not close yet (see `Limits`_). It assumes the egress job's invariants and ``p1_eg_*``, as that job
proves them, and adds helper invariants in the harness (``GFR_EGRESS_BYTE_INDUCT``). The data in
the token and mix stages is left to the induction depth of 4, and the helpers tie the rest of the
state to the followed byte:

* The byte's facts are those of its read while the read is live: slot, stream, lanes, host and
  output beat, bank and bank row, outcome and grants. While the read still has beats to be granted,
  the stream owes the beats it owed at the read's first grant, plus the read's beats granted since,
  less the beats sent since. Once its beat is granted it is among the beats owed, and after its
  read has ended the byte's beat is granted and the byte sits in a mixed beat or waits in the
  residue for the next read. A byte in the first host beat of a read that pairs its first two
  host beats leaves in a beat of its own read. The count of the stream's beats granted from the
  read's first grant stops at most one grant past the byte's beat (``eg_byte_read_kept_a``).
* Every job holds the block row, start beat, addresses and outcome of its read, the sequencer's
  position and address are the head job's and lie past its first host beat, the grant lookup's
  outcome word is its read's, and the residue RAM holds the residue written last. A done read's
  error offset lies inside the read, and a read without blocks ends with the abort code at offset
  0. On the followed stream the jobs of one read follow each other from the mix stage to the grant
  lookup, with at most a null beat cutting them short, and the last of them leaves its read open
  exactly while the release sequencer holds the stream in that read (``eg_byte_jobs_kept_a``).
* The token and mix registers hold the stored facts, outcome and bank of their read, and a token
  reads a host beat exactly when it writes the residue or emits a beat and the beat lies below the
  read's received bytes (``eg_byte_token_kept_a``).
* Every job, grant lookup, token and mix stage of the byte's read sits at the place that its first
  output beat gives, and a job or lookup of another read that holds the byte's place is the first
  of the read that continues the descriptor (``eg_byte_placed_a``).
* In the mixed-beat register, the output queue and the output register the byte's beat holds the
  byte, at its host lane before the rotation and at its own lane after it, kept and with an error
  code no lower than the byte's (``eg_byte_out_kept_a``).
* A byte above the offset sits in the stream's residue word, with its code, from the cycle after
  its host beat is mixed until the beat that it completes is mixed, and nothing else of the stream
  is between the mixed beats and that beat. Meanwhile the next token or mix stage that writes the
  stream's residue is the one that completes the byte's beat, and every job or grant lookup of
  another read at or before the byte's place is the first of the read that continues the
  descriptor, also once the byte's read has ended. A null beat never counts as a reader of the
  byte's host beat. A byte of a read's first host beat waits in the residue as well when that
  beat leaves without its pair, which the sequencer does when a write holds the second beat's
  bank (``eg_byte_residue_kept_a``).
* The token and mix registers that take the byte's host beat for its read were preceded by a
  read of the byte's buffer beat in the bank that the token names, one and two cycles earlier
  (``eg_byte_fetch_kept_a``).
* On the followed stream, from the mix stage to the grant lookup, a job of a read starts at the
  host beat where the read's previous job ended, and a grant lookup that follows an open read is
  not its first. After a read's end or a null beat, the next job starts at host beat 0 and its
  lookup is the read's first, of a read that starts a descriptor or continues the one that the
  ended read left open, at the same offset. The descriptor left open by the newest read that
  ended is the one that the harness records for the stream, and a null beat leaves none. While
  the byte's beat is not yet granted, and up to the byte's place once it is, no job or grant
  lookup behind the byte's read is a null beat or starts a descriptor, because either would have
  dropped the byte (``eg_byte_order_kept_a``).
* The intake's next host beat of every stream is the end of the stream's newest queued job, or
  0 when that job ends its read or is a null beat. It is also 0 when the stream's last grant
  ended its read or closed the stream (``eg_byte_intake_kept_a``).

The egress proof closes by induction in one step with the following invariants, proved in the
same job:

* The stored facts of every live read have the shape that the splitter gives them, and agree with
  the release sequencer's output beats and the property module's record. The intake writes a
  read's facts a cycle after its issue, from a register copy of the broadcast, so while that write
  is pending the facts are taken from the copy, and the read is not yet done or granted
  (``eg_info_kept_a``). The harness reads the stored word field by field in the intake's own
  layout, guard check bits included. The guard bits themselves are left free, because the egress
  job checks framing and beat counts, not TUSER. The bits kept for a token taken in the lookup
  cycle (lag read, lag read of one host beat that does not end its descriptor, read with blocks)
  agree with the facts they stand for.
* An open read in the harness is live and granted and has beats left (``eg_reads_kept_a``).
* Every read ends once, after its last grant, and no job of it follows its end in the grant
  lookup, the job queue, the token register, the release stage or ``eg_done``
  (``eg_ends_kept_a``).
* Every job in the queue matches the stored facts of its read, with its first and end host beats
  inside the read, and the head's sequencer position inside its job (``eg_jobs_kept_a``).
* The grant lookup holds a taken grant of a live read whose stored facts were read, with the beats
  that the harness left it, and each stream's next host beat is where the beats granted so far
  leave it (``eg_lookup_kept_a``, ``eg_next_kept_a``).
* The beats between the sequencer and the port match ``pending_out``, stay within the output queue
  and register, and the data and sideband queues move together (``eg_out_counted_a``).
* The followed stream's beats in the output register, the output queue, the mixed-beat and mix
  registers, the token register, the job queue (counted from each job's position) and the grant
  lookup add up to the count that the property module keeps (``eg_owed_counted_a``), and the
  followed grant sits just after the beats owed ahead of it, framed as recorded, wherever its
  beats are (``eg_follow_placed_a``).

The grant bound counts, for every stream, the cycles in which its head read is done, its credit
count is not zero, its function is not quiesced and ``grant_ready`` is asserted, and resets the
count on a grant of the stream at the output or when any of these ends. The count must stay below
14 cycles. This is the longest turn that the other stream can hold at a weight of 1 (a quantum of
4 beats), which is 8 grants when each one-beat grant follows a read of zero output beats, plus the
cycles in which the turn is handed over. The head read counts as done from the dones that the
property module has seen on either lane, from the cycle after the done, in which the sequencer's
own mark would appear. A done that the sequencer loses therefore holds its head past the bound.
With lane 1 left out of the sequencer's done compares, ``release_wait`` fails at step 18.

The tag proof joins the tag manager, with its tag and slot pools, to the checker's tag table, and
proves that a tag that is active or quarantined in the table is in use in the tag pool
(``p2_live_tag_owned``) and that the table is given a new read only on a tag that is neither
(``p2_issue_free_tag``). Together they state P2, because the checker accepts a completion only for a
tag that is active, and a quarantined tag takes its late completions until the quarantine ends.

Three rules on a function reset are checked in the ``top`` job only, because with them the ``tags``
job's induction did not finish within 2,700 s. A function's reset doom reaches the tag table within
functions + 3 cycles of the start of its reset (``p2_tags_reset_doom_soon``). From the doom to the
function's free, every read of the function reaches the table doomed or with all its bytes
(``p2_tags_reset_issue_doomed``). After the doom, every active tag of the function that still
expects bytes is doomed, so it takes no completion (``p2_reset_tags_doomed``). Together they show
that a function in reset takes completions only in the first few cycles after its reset starts,
well inside the 64 cycles that the interface specification allows, whatever the splitter still
holds. The
harness leaves every input of both units free. The pipeline registers between them, in the
checker's event stage and its output stage, are not in the harness. Instead their behaviour is
assumed as the link rules below, and the same rules are asserted at the top, where those registers
are present. The pool invariants that the ``pool`` job proves are assumed in this job, and the
pool's release rule is proved here as ``p4_pool_release_owned``, which the ``pool`` job assumes.
This is sound because a pool invariant in one cycle depends only on the releases of earlier cycles.
Further invariants of the harness, proved in the same job, strengthen the induction:

* A table entry is never both active and quarantined.
* A tag charged to a function is in use.
* An active tag is charged to the function that the table records, and a tag taken for issue is
  charged to the function it was taken for, in use, and neither active nor quarantined.
* A quarantined tag is uncharged once its quarantine has reached the manager.
* A slot in use that owns a tag holds that tag in the manager's slot map, the tag is charged to
  the slot's function and is taken or active, and no two such slots own the same tag. A slot that
  the splitter has prefetched again after a function free is left out until a read takes it.
* A tag or slot that the splitter has prefetched is in use, owned by no function and unknown to
  the table, every slot in use is prefetched or owned, and an owned slot is in use.
* The pools' offers equal what their counts give, because they are registers loaded from the next
  counts.

The harness keeps its own record of the tags and slots that the splitter has prefetched, and
assumes that a read takes only a prefetched one and that a slot free or a reissue never names one.

The tag manager registers an allocation before it writes the slot's function and clears its
reissue bit, and in the cycle after the allocation its readers take the function and the map
choice from that register. The harness reads a slot the same way, in these invariants and in the
rules on reissue and slot free. Read directly, ``slot_func`` and ``reissued`` still hold the slot's
previous owner in that cycle, which made the slot map invariant false and failed the induction
step.

The space proof takes the checker's verdict stage alone. It proves that the writer item of an
accepted or ended completion covers only bytes of the read, counted from the lane of the read's
first host beat (``host_off`` plus ``bytes`` is at most that lane plus the read length), which is
``p3_write_in_read``, and that a completion never raises the count of bytes that its read still
expects (``p3_progress_falls``). It assumes that the stored count of an active tag that is not
fresh is at most its read length, and the two properties keep that rule true from one completion
to the next. The splitter reserves blocks for the host beats of the read from that lane, and its
own simulation assertion in ``gfr_split_issue`` and ``p3_reserve_covers`` (see `Byte order by
parts`_) check that the read's start beat and host beats fit in them, so an accepted byte always
lands in a block that its read owns.

Byte order by parts
-------------------

The first invariant (every descriptor byte leaves exactly once, in stream order, equal to memory)
is split into five links, each checked on the unit that owns it.

.. list-table::
   :header-rows: 1

   * - Link
     - Unit
     - Properties
     - Status
   * - The cuts of each descriptor tile its bytes in order, no cut crosses the MRRS or a 4 KiB
       boundary, and each read has the lanes that the egress frames it by
     - Splitter
     - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_address``, ``p1_cut_framed``,
       ``p1_cut_bounds``, ``p1_cut_queue_fit``, ``p1_cut_start_lane``, ``p1_cut_end_beat``,
       ``p1_cut_desc_off``, ``p3_reissue_same``
     - ``p1_cut_bounds``, ``p1_cut_start_lane``, ``p1_cut_end_beat`` and ``p3_reissue_same``
       proved in ``make formal``. ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_framed``,
       ``p1_cut_queue_fit`` and ``p1_cut_address`` proved by k-induction in ``make formal-full``,
       and all but ``p1_cut_address`` bounded, depth 19, in ``make formal``. ``p1_cut_desc_off``
       bounded, depth 19 (see
       `Limits`_)
   * - The blocks of a read cover its host beats from its start beat, and an accepted completion
       writes only bytes of its read
     - Splitter, checker
     - ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_issued``, ``p3_reserve_kept``,
       ``p3_write_in_read``
     - Proved
   * - An accepted byte is written once, to its read's address for its offset, and no write is
       lost
     - Writer and banks
     - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands``,
       ``p3_writer_free_clean``, ``p3_bank_no_overflow``, ``p3_bank_bound``
     - Proved, under assumptions that simulation checks, and the free rule also in the ``top`` job
       to depth 40 (see `Assumptions`_)
   * - The reads of a stream are granted in issue order, and each beat once
     - Release sequencer
     - ``p1_read_order``, ``p1_read_beats_once``, ``p1_grant_queue_order``
     - Proved
   * - Bytes leave in grant order, each once, in their beat and lane, with TKEEP and TLAST
       framing them
     - Egress
     - ``p1_eg_beat_granted``, ``p1_eg_grant_framed``, ``p1_eg_byte_placed``, ``p1_beat_framed``
     - Proved for the beats of each grant, their place on the stream and their framing
       (``p1_eg_beat_granted``, ``p1_eg_grant_framed``). The byte in its beat and lane is bounded,
       depth 10 in CI and 11 outside it (``p1_eg_byte_placed``), and ``p1_beat_framed`` is
       bounded at the top

The links compose as follows. Take byte k of descriptor d on stream s. The splitter's properties
place it in exactly one read r of d, at offset k minus the bytes of the earlier reads of d, and
issue r after every read of earlier descriptors of s and before every read of later ones. A reissue
of r asks for the same bytes. The completer returns the byte in a completion for r's tag, the
checker accepts it only inside r, and the reservation properties give it a place in a block that r
owns. The writer sends the byte to the bank address that r's block row and start beat give for its
offset, once, and no other write reaches that byte of the buffer while r holds the block. The bank
performs the write within 10 cycles, with the byte's value, so the byte sits at r's offset when r is
done. The release sequencer grants r's beats once each, in issue order, and the egress sends the
granted beats of each grant, no more and no fewer, after those of earlier grants on the stream and
framed by r's place in d. The egress reads the byte's buffer beat and puts the byte in lane k mod DB
of the stream's beat that r's first grant and k's output beat within r give, which is beat k / DB of
d, or zero with r's error code when it was never received (``p1_eg_byte_placed``), so the byte
leaves once, at its place in the stream. Every link is needed, so the invariant holds only when all
five are proved. Today the chain is broken at two links. The splitter's cut order is proved in
``make formal-full`` only, and ``make formal`` checks it to depth 19. The egress's placement of
bytes within their beats is checked to depth 10 in ``make formal`` (11 in ``make formal-full``),
and byte for byte in simulation. The splitter's reissue rule, cut bounds, read lanes and
reservation are proved in ``make formal``. The byte check at the top (`Start of the byte check`_)
follows one byte through all of them, bounded.

The third invariant (reserved space always covers what a read can still receive) rests on the second
link and on the block pool. At the splitter, every read is charged and given the blocks that its
host beats need from its start beat, and a reissue asks for the same bytes, so its completions land
in the same blocks. This is proved by k-induction in ``make formal``. The checker accepts only
bytes inside the read, so no accepted byte needs a block that the read does not own. The read keeps
those blocks to its end because the block pool frees a block only when its read ends or its function
is freed, which is the assumption listed for the ``split_reserve`` job below.

The splitter harness ``gfr_split_fv`` leaves every input of one ``gfr_req_splitter`` free, apart
from the rules below. The reach job ``reach_cut`` shows that a descriptor of two reads is cut and
issued at step 18, within the depth of the bounded check.

* A pop is answered two cycles later on the same stream, as the intake does, with a descriptor of
  1 byte to 1 MiB whose end does not pass 2^64.
* The MRRS code of every function is at most that of 512 bytes, and the stream to function map is
  held.
* The slot pool hands out only slots that are not held, and a reissue names a slot whose read was
  issued with a tag and not yet reissued.
* A slot is freed only after its read was issued and any reissue of it was sent, and never in the
  cycle of a reissue of the same slot. Without this rule the check failed at step 25 on a reissue
  sent for a slot that had been freed, which the engine cannot do, because an expiry of a read
  that has ended is dropped.
* No function is quiesced or freed.

The splitter must reserve, at issue, blocks that cover every byte that the read can receive from its
start beat, a reissue included, and no quota or limit change may leave a live read short of its
blocks. The proved properties state this in five parts. For every read broadcast with a tag, its
host beats are the beats that its bytes span from their lane (``p3_reserve_beats``), its block count
is the number of blocks that its collection took (``p3_reserve_issued``), and its start beat plus
its host beats fit in those blocks (``p3_reserve_covers``). A read takes no block past its charge
and leaves collection only with every block it was charged (``p3_reserve_kept``). A reissue requests
exactly the address and length of its slot's read while that read is live (``p3_reissue_same``), so
its completions fall in the same host beats and the same blocks. Settings, quotas, limits, halts,
pool levels, NP credits and the controller's ready are free in every cycle, so all five hold across
a quota or limit change at any time. Quotas and limits are read only when a stream is picked, so a
change can only hold back reads that are not yet charged, and the splitter has no path that returns
a block. That a live read keeps its blocks after issue rests on the block pool's release rule (see
`Assumptions`_). A read whose collection stops for a function reset leaves short and is broadcast as
a flush, and that path is not covered, because the harness never quiesces a function.

``gfr_split_props`` keeps, for every stream, the descriptors popped whose last read has not been
issued (16 at most, which ``p1_cut_queue_fit`` checks) and the bytes issued of the oldest. Each
issued read that is not a reissue must start at the next byte of that descriptor, by its page
offset in the broadcast (``p1_cut_in_order``) and by its full address in the request
(``p1_cut_address``), be 1 byte or longer, fit in what is left, and carry ``desc_first`` and
``desc_last`` exactly on the first and the last read. A function reset drops what its streams
hold, and reads already cut may still be issued, so a stream is followed again from its next pop.
For every read with a tag, the broadcast's host beats must equal the beats that its bytes span from
their lane, and its start beat plus those beats must fit in its blocks. A reissue must request the
address and length that its slot's read requested.

The egress frames its output from the shape of each read, so the splitter asserts that shape for
every read that is not a reissue, flush reads included. A descriptor's first read starts at the
lane of the descriptor's address within the bus beat (``desc_off``, which must lie inside the
beat), and every other read starts at lane 0 (``p1_cut_start_lane``). A read ends on a whole bus
beat unless it is its descriptor's last read (``p1_cut_end_beat``). The ``desc_off`` that every
read of a followed descriptor carries is the lane of that descriptor's address
(``p1_cut_desc_off``).

The reservation, read lane, reissue and bound properties are proved by k-induction in ``make
formal``, on the same harness with the same rules and the same property module. The proof adds
invariants of the splitter's state, which the harness asserts when ``GFR_SPLIT_INDUCT`` is defined,
so what is proved is not weakened. The invariants fall into groups. Each group is proved in one job
and assumed in the jobs that rest on it, and no group rests on itself through another, so the seven
jobs together make one induction proof. A property is reported as passed only when every group it
rests on has passed, and only when ``reach_cut`` (for the reissue rule, ``reach_reissue``) shows that
its stage is reached.

The track and front groups are proved for one descriptor store entry of one stream, both chosen
freely at the start and held, which covers every entry of every stream, and the jobs that rest on
the front assume it for all of them. Their jobs also leave the outputs of the issue stages, the
headroom logic and the held-read counts free in every cycle, which only widens what the front can
see. The harness keeps a shadow of the followed entry's next read: its page offset and the bytes
that the descriptor has left from it. The shadow is loaded with the descriptor and stepped by the
read's length in the cycle that the splitter picks the read, so the track invariants compare the
splitter's registers with two shadow registers and tie the shadow to the descriptor store once.
The front invariants, which compare the same registers with the store directly, follow from the
track invariants in the same cycle.

.. list-table::
   :header-rows: 1

   * - Group (job)
     - Invariants
     - Rests on
   * - Order (``split_order``)
     - The output register and the checker's copy of the broadcast agree. The cut queue and the
       ready queue keep their pointers and counts. A step of the current descriptor, finished one
       cycle after its pick, is on a stream with a descriptor and not picked again meanwhile. Each
       stream holds and loads at most three descriptors, its loads are counted from the pop to the
       first cut, and its descriptors sit in consecutive entries of the descriptor store. One cut
       again is in flight at a time, on a stream that waits for it
     - Nothing
   * - Track (``split_track``)
     - The shadow start equals the descriptor's address plus the bytes before the shadow's bytes
       left, which are no more than the descriptor's length. Wherever the entry's next read is (a
       held place with its step, the first cut or a cut again, and every stage of a cut again), its
       bytes left are the shadow's, and it lies in one window of the MRRS it was cut with from the
       shadow start, ends on the window's edge unless it is the last read, is 1 byte or longer and
       has the block count of its bytes from the shadow's lane. A first read has all the
       descriptor's bytes left and every other read starts at lane 0. A descriptor loaded has a
       legal length and MRRS code
     - Order
   * - Front (``split_front``)
     - For every descriptor a stream holds, the next read, as its store entry and its bytes left
       place it, lies in one window of the MRRS it was cut with, ends on the window's edge unless it
       is the last read, is 1 byte or longer, has the block count of its bytes from its start lane,
       and leaves no more bytes than the descriptor has. A descriptor loaded and its first cut obey
       the same, and every stage of a cut again carries the start and bytes left of its stream's
       next read. The current read of every stream has all the descriptor's bytes left if it is the
       first, and starts at lane 0 otherwise (``split_inv_front_lanes``)
     - Order, track
   * - Cut (``split_cut``)
     - A read in the three cut stages lies in one window of 512 bytes, is 1 byte or longer and has
       the block count of its bytes from its start lane. It starts at its descriptor's lane if it is
       the first read and at lane 0 otherwise, and ends on a whole beat unless it is the last read
       (``split_inv_cut_lanes``)
     - Order, front
   * - Queues (``split_reserve``)
     - Every read in the cut queue, in collection and in the ready queue has the host beats and
       block count of its bytes from its lane (none for a flush read), collection has taken no more
       blocks than the read was charged, and the broadcast's start beat and host beats fit in its
       blocks. Every read from the cut queue to the broadcast has the lanes above
       (``split_inv_queue_lanes``). Every read in the ready queue and the output register that is
       not a flush carries the block count that the property module recorded for its slot when it
       left collection, and collection never stops for a function reset (``split_inv_issued``)
     - Order, front, cut, slots
   * - Slots (``split_reissue``)
     - The harness's slot records agree with each other and with the property module. The request
       record of every live slot holds the address and length that its read was issued with. Every
       read between its slot take and its broadcast holds a slot of its own that is held and not
       yet sent, with its request recorded. A reissue pending, being read, holding its new tag or
       in the output register is on a live slot and carries that slot's request
     - Order
   * - Bounds (``split_bounds``)
     - The request of every live slot and of every read not yet broadcast lies in one window of 512
       bytes
     - All the others

The cut order properties ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_framed``,
``p1_cut_queue_fit`` and ``p1_cut_address`` are proved by k-induction in ``make formal-full``, on
the same harness with the same rules and property module, with the invariants of the harness module
``gfr_split_order_fv``. It carries a mark with every read from the pick to the output register, in
registers that are loaded with the enables of those that hold the read: the cut stages P2 to P4,
the entries of the cut queue, collection, the entries of the ready queue and the output register. A
mark names a descriptor in the queue that ``gfr_split_props`` keeps for the stream, by its entry,
and a byte offset in that descriptor. It is the followed stream's next read as the pick of the
marked read left it, so for a read of the followed stream it is where the read starts. The proof
follows one stream, chosen freely at the start and held, which covers every stream, because no
invariant of one stream rests on those of another. The tiling jobs assume the invariants for every
stream.

The invariants fall into parts, each proved in a job of its own. The lengths part rests only on the
order group, which its job proves again with it, and no part rests on the front group, so the proof
does not wait for that group's verdict. Every other part assumes the others only as they were one
cycle earlier, through a register that holds their value, so the step of each job proves its part in
one cycle from every part in the cycle before, and no part rests on itself. The jobs therefore count
only together, and a property is reported as passed only when every job has passed. The parts that
compare addresses compare the page offset in the jobs for the first four properties, and run a
second time with the full request address (``_address``) for ``p1_cut_address``. The walk and the
count compare no address, and what their jobs assume from the cycle before follows from the
full-address parts, so the same jobs serve both sets.

.. list-table::
   :header-rows: 1

   * - Part (job)
     - Invariants
     - Rests on
   * - Lengths (``split_lengths``)
     - The next read of every held descriptor is 1 byte or longer, is the descriptor's last
       exactly when no byte follows it, and leaves at most 1 MiB, and every MRRS code held is
       legal. A first cut is 1 byte or longer and no longer than its descriptor, and every stage
       of a cut again carries the bytes left and the first flag of its stream's next read. The
       reads from the pick to the cut queue fit in it. No function reset reaches the issue stages
       or the property module, and a descriptor on its way from the queue names a stream of the
       build
     - Order
   * - Stages, queue, back end (``split_stages``, ``split_queued``, ``split_backend``)
     - Every read of the followed stream in the cut stages, in the cut queue, or in collection,
       the ready queue and the output register is the piece of its descriptor that its mark
       gives: it starts at the descriptor's address plus the offset, is 1 byte or longer and ends
       inside the descriptor, is first exactly at offset 0 and last exactly at the descriptor's
       end, and the descriptor is still in the property module's queue
     - Lengths, and every part one cycle earlier
   * - Walk (``split_links``)
     - The oldest read's mark is the next byte that the property module expects. Every other
       read's mark is what the read just older than it leaves, which is that read's end for a
       read of the followed stream and its own mark for any other, and an entry of a queue other
       than its head follows the entry below it. The youngest read leaves the stream's next read
       to be cut
     - Lengths, and every part one cycle earlier
   * - Held (``split_held``)
     - The property module's queue holds the stream's descriptors whose last read has been
       picked and not issued, then those held, the one in its first cut and the one being
       loaded. The descriptor store holds the address and length of every held descriptor and of
       the one in its first cut, the load register those of the one being loaded, and the
       stream's next read starts at the offset that its bytes left give
     - Lengths, and every part one cycle earlier
   * - Count (``split_count``)
     - The descriptors whose last read has been picked and not issued are the last reads of the
       stream between the pick and the issue port, and the property module's queue, with the
       descriptors popped and not yet answered, holds fewer than 16
     - Lengths, and every part one cycle earlier
   * - Tiling (``split_tiling``, ``split_tiling_address``)
     - The cut order properties themselves
     - All the others

``p3_cpl_ready_kept`` is proved on the whole top. ``cpl_ready`` is the top's end of initialization,
a register loaded with the AND of every unit's own initialization flag, each of which stays set
until reset. The helper invariant ``ready_units_done`` states that every unit's flag is set while
the top's is, and with it the induction closes in two steps. The ready does not depend on the
banks, so it holds with their write queues at any level, and ``p3_bank_bound`` bounds those levels.

The writer harness ``gfr_writer_fv`` joins one ``gfr_buf_writer`` to the ``gfr_buffer`` of the
formal build. The issue broadcast, the checker's writer items, the event port, the egress reads and
the block frees are free apart from the rules under `Assumptions`_. ``gfr_writer_props`` keeps the
block row, start beat and block count of the last read issued on every slot, and whether that read
still holds its blocks. At the issue of a new read, while no read is followed, the proof may choose
to follow it, with a byte offset inside the read. A simulation follows the next read issued after the
last one has freed its blocks, and steps the offset from one read to the next. The followed item is
the one item of the read whose lanes hold the byte. Its value is taken from the item's payload, whose
first DW is that of ``host_off``, so in the proof it is a symbolic byte. Its address is position
p = v + s of the read's block row, where v is the byte's host beat and s the start beat, that is beat
p mod 8 of row entry p div 8, and the byte keeps its place in the beat. While the read holds its
blocks, until they are freed or a reissue resets the read, three properties are checked.

* ``p3_writer_byte_place``: two cycles after the item's beat for the byte's host beat reaches the
  writer, the writer sends the write that carries the byte (that beat's write, or the spill of the
  item's last beat) to the followed address, with the byte's lane and value.
* ``p3_writer_byte_once``: no other write from the writer covers that lane of that address, and the
  banks perform exactly one memory write there, in the cycle of the send or later.
* ``p3_writer_byte_lands``: the bank performs the followed write within 10 cycles of the send, with
  the byte's value.

A bank writes a lone push in the cycle of its send when its queue is empty and no read is
requested, and queues every other push. The properties therefore take a memory write in the cycle
of the send as the followed write's landing, and otherwise expect the write to wait in the queue.
Both paths are reached within 8 steps: ``reach_write_bypass`` finds the followed byte written in the
cycle of its send, and ``reach_write`` finds it written later from the queue, so neither branch of
``p3_writer_byte_lands`` holds vacuously. The bank's done follows a cycle after its write and is not
checked here.

The harness reads the banks at their memory wrappers, so a bank that loses, delays or changes the
write fails the same properties. The bank properties are bound into both banks of the harness, and
there ``p3_bank_writer_rate`` is asserted against the real writer rather than assumed. The
k-induction adds seven helper invariants, each proved with the properties:

* The writer's block map holds the row and start beat of every read that holds blocks
  (``writer_map_kept``).
* Every such read has 1 or 2 blocks, none twice, and no two such reads share a block
  (``writer_blocks_owned``).
* Between the beats of an item, the writer's held row, next host beat and next position are those of
  the item's read and next beat (``writer_open_kept``).
* The followed item is open at the writer's input from its first beat until its byte's write is
  due, the byte's value is held exactly once the item's beat that carries it has passed, the
  followed place lies inside the read's blocks, and before the item's first beat no item of the
  read that covers the byte's lane is open (``writer_follow_kept``).
* A byte that waits for the next beat of its item is held in the writer's carry
  (``writer_carry_kept``).
* The writer's rotate stage addresses the followed place only with the byte's due write, and that
  write carries the byte (``writer_stage_kept``).
* A bank queue holds a write to the followed place only between its send and its landing, once, at
  the age of the send and with the byte, every queued entry i has an age of at most 8 - i, and the
  bank's busy register is set exactly when its queue passes the mark with the cycle's writes or
  holds an urgent entry (``writer_queue_kept``).

A followed read must find no write of an earlier owner of its blocks still on its way. The harness
frees a read's blocks only when no item of the read is open or arriving and the writer has reported
every completion of the read, so none waits in the writer's rotate stage or its report queue. The
``writer_free`` job proves from this rule that no write waits in the rotate stage, the writer's
output register or a bank queue for a block that no live read holds (``p3_writer_free_clean``).
The ``writer`` job takes that fact as given instead of the rule, and the fact covers the blocks of
every read it may follow. The writer sends a completion's report only when none of its writes is
tracked in any bank, and the induction of ``writer_free`` ties that tracking to the writes
themselves with two helper invariants, proved with ``writer_map_kept``, ``writer_blocks_owned``
and ``writer_open_kept``:

* The rotate stage writes only blocks of its item's read, which is live. Its beats after the first
  belong to the open report entry, which is not closed while beats of its completion are still to
  come, and the report queue's tail is its head plus its count (``writer_report_kept``).
* Each bank's write tracking lists, in order, the write whose done is due, the writes in the bank's
  queue and the write on its way from the writer, and nothing else. Each entry names a completion
  that still waits in the report queue, in queue order and no younger than the open entry, and a
  queued or arriving write goes to a block of that completion's read. A bank queue holds at most
  two of the writer's writes, and its busy register follows its level and ages
  (``writer_track_kept``).

The writer releases the head of its report queue and the entry behind it in one cycle, from flags
worked out a cycle ahead, and ``writer_free`` proves two properties of that release:

* ``p3_writer_report_written``: an entry leaves, on either lane, only once it is closed and none of
  its writes is tracked in any bank, a write performed in the same cycle aside.
* ``p3_writer_report_lanes``: lane 1 is valid only with lane 0, the two lanes name different slots
  unless one of them is a fence, they never carry two fences, and two entries are merged only when
  both are completions of one slot.

A third helper invariant closes their induction: the release flags and entry copies of the head and
of the entry behind it stand for those entries, every waiting entry behind the head keeps the pair
code of the entry ahead of it, the writer's record of its last push is the tail's entry, and each
position of a bank's tracking queue is live exactly inside its count, with flags that tell whether
its id is the head's or the next entry's (``writer_release_kept``).

``writer_free`` also assumes that the writer's report queue never overflows (see
`Assumptions`_). Its properties count only if ``reach_write`` passes under the same rules, and the
``writer`` job's properties count only if ``p3_writer_free_clean`` is proved.

Assumptions
-----------

The unit proofs assume what the neighbours guarantee, and each assumption is itself asserted where
the neighbour is present: in the top-level check and in simulation.

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumption
     - Where it is asserted
   * - ``pool``
     - A release names only entries in use, a take needs a queued entry, and two takes need two
     - ``p4_pool_release_owned`` in the ``tags`` job and at the top, and the pool's own assertions
       in simulation
   * - ``blocks``
     - A fetch needs an offered block, a take names a prefetched block, and a read frees only
       blocks it took for its own function, never in the cycle of its function's free
     - The block allocator's own assertions in simulation, and ``p4_pool_release_read`` at the top
   * - ``bank``
     - Over any run of cycles the bank receives at most one write more than there are cycles
     - ``p3_bank_writer_rate`` at the top
   * - ``release_order``, ``release_wait``
     - A read is appended on a slot only when the slot is not in a list, on a stream whose list is
       not being dropped by a function reset. A read of no output beats is the first read of its
       descriptor and not its last, and never follows another read of no output beats on its
       stream. A done names a listed slot that is not yet done, and never the slot appended in the
       same cycle. An early notice names a listed slot. The egress finishes a read only after its
       last grant. A credit return never overflows the stream's credit count. A function is reset
       only while quiesced.
     - ``p5_release_*`` in the second simulator's top-level builds and in the ``top`` job
   * - ``release_order``, ``release_wait``
     - The stream to function map is held and a read carries its stream's function
     - Not asserted
   * - ``release_wait``
     - Every function weight is 0 or 1, a read has at most 3 output beats, and the consumer holds
       at most 7 credits per stream
     - Not asserted. These bound the state of the proof and are limits of it.
   * - ``egress``
     - A read is issued on a slot only when the egress has finished with the slot's last read
       (``eg_done``). Its stored facts have the splitter's shape: 1 to 512 bytes, a first host
       lane equal to the descriptor offset for a descriptor's first read and 0 for the others, an
       end on a whole bus beat unless it is the descriptor's last read, host beats as its bytes
       span them, and output beats as the list counts them. A done, on either done lane, names a
       live slot once, after its issue, and the two dones of one cycle name different slots
     - The host beats by ``p3_reserve_beats``, the first lane by ``p1_cut_start_lane`` and the
       whole-beat end by ``p1_cut_end_beat``, proved by k-induction at the splitter
       (``split_reserve``). The length of 1 to 512 bytes by ``p1_cut_bounds`` and the queue group's
       ``split_inv_copy``, proved. That ``desc_off`` is the lane of the read's own
       descriptor by ``p1_cut_desc_off``, bounded. These are checked on the checker's copy of the
       broadcast, which the splitter's own assertion keeps equal to the egress's copy in
       simulation. The output beats by the release list's own assertion in simulation. The done by
       ``p5_release_done_live``
   * - ``egress``
     - A grant is held until taken. A grant of a read names a live, done slot of its stream. The
       first grant of a read carries ``read_first`` and comes only when the stream has no read
       open. Later grants name the open read. Each grant is at most the beats the read has left,
       not zero unless the read has no output beats, and carries ``read_last`` exactly when it
       takes the last of them. A null beat is a grant of one beat with neither flag, and drops
       the stream's open read
     - ``p1_read_beats_once``, ``p1_read_order`` and ``p1_grant_queue_order`` in the
       ``release_order`` job. The handshake, done reads and one-beat null beats by the
       sequencer's and the intake's own assertions in simulation
   * - ``egress``
     - A bank grants a read when it is asked and not busy, and only then
     - The banks' and the egress's own assertions in simulation
   * - ``egress_byte`` and the other byte jobs of the egress
     - The reads of a stream come in descriptor order: a first grant of a read that is not its
       descriptor's first follows, with no null beat between, a read of the same stream that did
       not end its descriptor, and has that read's descriptor offset. A first read may come at any
       time, as it does after a function reset. A read ends with an error offset of at most its
       length unless its outcome is good, and a read without blocks ends with the abort code from
       offset 0. A read with blocks has at most two, and its host beats from its start beat fit in
       them. A return of the followed byte's buffer beat after the first carries the same byte and
       poison bit
     - The descriptor order by ``p1_cut_in_order`` (bounded) and ``p1_read_order``. The outcome
       and the blocks by the intake's own assertions in simulation and ``p3_reserve_covers``. The
       fixed memory is not asserted as such. ``p3_writer_byte_once`` shows that no other write
       reaches the byte while its read holds its blocks, and simulation takes the value from the
       banks themselves
   * - ``tags``
     - The table's release and function free are the manager's, one cycle later, and the manager's
       quarantine and quarantine end are the table's, one cycle later. A tag is quarantined only
       while it is active and waits for bytes. A read is issued to the table only on a tag that was
       taken from the tag pool and has been neither issued nor returned since, with the function
       it was taken for. A slot free returns a tag only if the slot still owns it (the tag has not
       been quarantined since the slot took it) and the tag is active with all its bytes. A slot
       free names the function that owns the slot. A function is freed only when none of its
       active tags waits for bytes, and none of its reads is issued in the cycle of the free or
       the next.
     - ``p2_tags_*`` in the second simulator's top-level builds and in the ``top`` job
   * - ``tags``
     - The table's own rules: a quarantine end names a quarantined tag, bytes reach only an active
       tag that is not doomed, a reset doom and an abort doom never come together, and a function
       is freed only after its sweep. The manager's own rules: a take needs the heads it takes, a
       reissue names a live slot of its own function, a slot free names a slot in use, and no tag
       of a function is on its way back when the function is freed.
     - The assertions of ``gfr_check_tags``, ``gfr_cpl_check`` and ``gfr_tag_mgr`` in simulation
   * - ``split``, ``reach_cut`` and the ``split_*`` induction jobs
     - The rules of the splitter harness (see `Byte order by parts`_): a pop is answered two
       cycles later with a legal descriptor, every MRRS code is at most 512 bytes, the stream to
       function map is held, the slot pool hands out only free slots, a reissue names a live slot
       not yet reissued, a slot is freed only after its read and any reissue were sent, and no
       function is quiesced or freed
     - The slot pool's takes by ``p4_pool_take_unowned``. The reissue and slot free rules by the
       tag manager's own assertions in simulation. The others are not asserted, and the last is a
       limit of the proofs
   * - ``split_links``, ``split_count``, ``split_held``, ``split_stages``, ``split_queued``,
       ``split_backend``, their ``_address`` forms and the tiling jobs
     - The lengths group in every cycle, every part of the cut order invariants as it was one cycle
       earlier, and in the tiling jobs every part in the same cycle, for every stream
     - Proved by ``split_lengths`` and the part jobs themselves (see `Byte order by parts`_)
   * - ``split_reserve`` (the argument that a live read keeps its blocks)
     - The block pool frees a block only when the read that holds it ends or its function is
       freed
     - ``p4_pool_release_read`` in the ``top`` job, to depth 40, and in the second simulator's
       top-level builds. Every block that the pool releases must, one cycle earlier, belong to the
       live read whose end the egress reports (the free that the release sequencer passes on to
       the tag manager), or to the function being freed: the function of the read that holds it,
       or for a block not yet in a read, the function that took it. A read holds the blocks of its
       row that were taken and that no other read holds, from its broadcast on, and a read
       broadcast as a flush holds them too. ``p4_pool_release_owned`` checks that the block was in
       use. No read ends and no function is freed within the depth of the ``top`` job, so only
       simulation checks the rule on real frees
   * - ``space``
     - The stored byte count of an active tag that is not fresh is at most its read length. A read
       is 1 to 512 bytes long, and the tag state is one of free, active and quarantined.
     - ``p3_space_progress_held`` in the second simulator's top-level builds and in the ``top``
       job. The tag states are exclusive by ``tags_state_exclusive`` in the ``tags`` job. The read
       length is not asserted.
   * - ``writer``, ``writer_free``, ``reach_write``, ``reach_write_bypass``
     - Writer items come as packets. A data item opens on its first beat, its later beats repeat its
       slot, offset, byte count and poison mark, and its last beat is beat
       ceil((``host_off`` mod 4 + ``bytes``) / 32) of the packet. An end item is one beat outside a
       packet, and the event port carries no data. A data item names a read that holds its
       blocks and was issued in an earlier cycle, and its last host beat plus the read's start
       beat lies inside the read's blocks. A new read takes a slot that holds no blocks, 1 or 2
       blocks that no live read holds, none twice, and room for its host beats from its start
       beat. Blocks are freed only when no item of their read is open or arriving and, except in
       the ``writer`` job, when the writer has reported every completion of the read. At most one
       item of the followed read covers the followed lane until the read is reset, which follows
       from the checker's rule that a completion which does not end its read ends on a 64-byte
       boundary (Guardafui-ROB interface specification, Errors).
     - ``p3_writer_in_frame``, ``p3_writer_in_live``, ``p3_writer_in_fits``,
       ``p3_writer_issue_owned``, ``p3_writer_end_idle`` and ``p3_writer_in_lane_once`` in the
       second simulator's top-level builds, the last for the followed read only, and
       ``p3_writer_free_reported`` there too. ``p3_writer_end_idle`` and
       ``p3_writer_free_reported`` also in the ``top`` job, to depth 40. They restate for the
       writer what ``p3_write_in_read``, ``p3_reserve_covers``, ``p4_pool_owned_once`` and
       ``p4_pool_take_unowned`` check at their own units.
   * - ``writer``
     - No write waits in the writer or a bank for a block that no live read holds
     - ``p3_writer_free_clean``, proved by ``writer_free`` and asserted in the second simulator's
       top-level builds
   * - ``writer_free``, ``reach_write``, ``reach_write_bypass``
     - The writer's report queue never overflows
     - The writer's own assertion in simulation. The checker holds its events while the writer
       asks it to, but no proof shows that this keeps the queue within its 64 entries

The top-level harness starts in reset for two cycles and then leaves reset high. Every input is
free apart from the protocol rules below.

* A descriptor, an AXI4-Lite address or write, and a completion beat presented without ready are
  held, unchanged, until ready.
* A completion header has a byte count of 1 to 4,096 and a DW length of 0 to 1,024, and the packet
  has exactly the beats that its DW length needs (one beat for a length of zero). The tag, status,
  poison, requester ID and lower address are free, so the checker's rejections are exercised.
* The NP credit limit is a cumulative count that rises by at most one a cycle and is never more
  than 128 ahead of the requests sent.
* Credit returns are of 1 to 255 beats, on any stream.

For ``p1_byte_once`` the harness follows one symbolic byte. A stream, a byte offset and a byte value
are chosen freely at the start and held. The descriptor followed is the first one that the intake
queues on that stream, and the offset is assumed to lie inside it. The host memory is a free but
fixed function, which is modelled by assuming that every completion payload byte at the followed
address carries the chosen value. The address of a payload byte is found from the request last
issued under the completion's tag, its byte count and its lower address. Register writes stop once a
descriptor for the followed stream is offered, so no reset or disable can drop the descriptor. This
restriction holds for every check of the top-level run, so no path in it writes a register after
descriptors have been offered on both streams. The byte must then leave on its stream in the first
descriptor, in its beat and lane, with TKEEP set and the chosen value, unless the beat is marked
with UR, CA, abort or reset. Every beat of that descriptor must have full TKEEP except the last,
which must carry TLAST and the descriptor's remaining bytes, and no beat may leave on the stream
before a descriptor is queued.

From the start at step 49 (``GFR_READ_START``) the followed stream is stream 0 and the followed
descriptor is the one that the harness offered. The offset is assumed to lie below its 40 bytes in
every step (``offset_kept``), because the planted state leaves the offset free. From reset the
same rule follows from the assumption made when the descriptor is queued.

The reach jobs ``reach_deep``, ``reach_enable`` and ``reach_read`` narrow their own search for the
output beat with further assumptions: no register reads, writes with every byte strobe and their
responses taken at once, the controller and the consumer always ready, descriptors only on the
followed stream and of at most one bus beat, completions of one beat with successful status and no
poison, and, from a planted start, no register writes. These hold in the reach jobs only. From
its start on, the byte check keeps every input free under the protocol rules above, so its verdict
covers any register writes, descriptors and completions within its depth.

Start of the byte check
-----------------------

From reset the bounded run spends its first 11 steps in reset and initialization: two in the
harness's reset, two in the reset synchronizer, six while the tag, slot and block pools fill their
queues of four entries one find a cycle, and one to register the top's end of initialization. The
byte then needs two AXI4-Lite writes (function and stream enable, five cycles each in the register
block), its descriptor, the splitter's pick, cut and reservation, the read request, one completion,
the buffer write, the scoreboard's done, a grant and the egress. It first leaves at step 52. The
register writes and initialization take 20 of these steps, and every step from the descriptor on is
costly to check. The byte check therefore runs from three starts.

* ``byte_read`` and ``reach_read`` (``make formal``) start at step 49, once the harness itself has
  enabled the functions and streams, returned credits and sent the read request of one fixed
  descriptor. From there the byte first leaves at step 20 (69 from reset).
* ``byte_enable`` and ``reach_enable`` (``make formal-full``) start at step 31, after the enables
  only. From there the byte first leaves at step 34 (65 from reset).
* ``byte_deep`` and ``reach_deep`` (``make formal-full``) start from reset with every input free.

With ``GFR_ENABLE_START`` the harness holds every input idle until step 31, apart from four
register writes that it drives itself, back to back and five cycles apart, as fast as the register
block takes them: the enables of function 0, function 1, stream 0 and stream 1. From step 31 on
every input is free again, so further register writes, a disable and a new setting included, are
allowed until the followed descriptor is offered. This run covers fewer paths than the one from
reset: no credit is returned and no descriptor is offered before the enables, and a setting that is
written only while its function or stream is disabled (the requester ID and the stream's function)
must be written after a disable within the depth.

With ``GFR_READ_START`` as well, the harness goes on after the enables. In the cycle after the last
write response (step 31) it returns 2 credits on stream 0, and it offers one descriptor on stream 0
until it is taken: host address 0x2A5, 40 bytes, function 0, user field 0 and no interrupt. From
reset on it holds ``rd_req_ready`` high and the NP credit limit at 1, and it keeps completions,
other credit returns and register reads idle. The descriptor is taken at step 31, the intake queues
it at step 33, and its single read request is sent at step 48. From step 49 on every input is free
again under the rules in `Assumptions`_, so completions of any shape for the read, further
descriptors on either stream, credit returns and the consumer's ready are all open. The followed
stream is stream 0, and the followed offset stays free below 40, so the byte can lie in either of
the descriptor's two host beats and either of its two output beats, and the value is free. What this
leaves out is listed in `Limits`_.

Both start states are made by the proof script itself. After the harness is read and flattened,
the script converts the asynchronous resets into synchronous ones, as the proof engines see them,
lets Yosys simulate 31 or 49 cycles from reset with every input unknown, and writes the final state
back as the initial state. Without the conversion the simulation releases each reset one cycle
early, and the state it wrote back was not the one reached from reset. A bit that the simulation
fixes has that value at the start for any inputs. A bit that it leaves unknown, a data register or
a RAM word that no reset reaches, or a harness register that holds the followed offset, is free in
the first step of the check, which only adds start states. The followed byte's address is therefore
kept as the descriptor's address plus the offset, computed in every cycle, so the free offset
cannot part from it.

The ``init`` and ``init_read`` jobs prove that each planted state is the state reached from reset.
Their harness ``gfr_init_fv`` exposes every register of two copies of ``gfr_top_fv``: one runs
from reset and one is frozen at the planted values. A miter compares them and ignores the bits that
the planted state leaves free. ``init_state_planted`` asserts that the two agree at step 31 for any
inputs, ``init_read_planted`` the same at step 49 with ``GFR_READ_START``, and
``init_ports_closed`` that no port takes a transfer and no request or output beat is sent before
initialization ends. With the comparison moved one step earlier, to step 30 or 48, each job fails
at that step, so it does compare. A change in the length of initialization, of the register writes
or of the path to the read request fails the state check, and the step must then be changed
together in ``init.sby``, ``byte_enable.sby`` and ``reach_enable.sby``, or in ``init_read.sby``,
``byte_read.sby`` and ``reach_read.sby``, with the depth of the init job.

The byte check keeps a fault in a register, so the ``byte_enable`` and ``byte_read`` jobs check only
their last step (``skip``) and still see a fault of any earlier step. This is sound because every
harness assumption can be met in every later step: a held valid can be held, a completion or a
credit return can be left out, and the NP credit limit can be kept. A copy of the harness that
expects any value but the chosen one at the byte's place fails ``byte_read`` at step 17 of the run before the request skid, with a
trace in which the completion carries the byte and its beat leaves, so the check does reach the
output and can fail there.

The interface specification (Reset and initialization) says that credit returns are ignored until
initialization ends. ``init_credits_ignored`` checks from reset that the stream's credit registers
stay clear until then. It found that the release sequencer counted every return from the release
of its synchronized reset (design review DR-41), and passes since the top gates the returns with
its end of initialization. It runs in a job of its own, so a failure cannot leave the state check
undecided.

The jobs from a planted start, apart from ``reach_enable``, and the init jobs use Boolector's
``btormc``, which keeps the RAMs as arrays. ABC's ``bmc3`` needs the bit-level model, whose
conversion alone takes about 100 s of CPU for the whole top, but from reset and from step 31 it
finds the output far sooner, so ``reach_deep`` and ``reach_enable`` use it. From step 49 ``btormc``
finds the output in 76 s of CPU, where ``bmc3`` took 162 s, most of it in the conversion. The
planted values survive the conversion: in the model of the start at step 31 the AIGER file keeps
them as latch initial values, with the reset counter at 2 and the enable count at 4 in the first
frame, and only the bits that the simulation left unknown are free. For the same start, smtbmc with
Yices had not finished the assumption check of step 25 of the reach job after 6 minutes of wall
time, where ``bmc3`` found the output at step 34.

Results
-------

The figures below were measured on a shared machine under heavy load, a load average of 13 to 57
on 8 cores, so the wall times are several times what an idle machine needs, and the CPU times are
given beside them where they were taken. The earlier properties were measured with ``make
formal`` running two jobs at once, in a run of 6 minutes 2 seconds that ended with 25 checks
passed and 3 failed, all three listed as known failures. With the ``ready``, ``split`` and
``reach_cut`` jobs added, ``make formal`` runs four jobs at once. Its last run took 528 s of wall
time and 591 s of CPU and ended with 33 checks passed and 5 failed: the three known failures, and
``p2_live_tag_owned`` and ``p2_issue_free_tag``, whose ``tags`` job, unchanged, ran past its limit
of 480 s under that load. Run alone, ``tags`` took 228 s (140 s of CPU) and passed. Four jobs at
once should finish within the 6 minutes that CI gives on 8 cores and the 12 minutes on 2 cores,
since the CPU times add up to about 600 s, but no run on an idle machine was made. Three jobs
were then added, each measured in a whole run of its own branch on the loaded machine. With the
splitter's seven induction jobs and ``reach_reissue``, ``make formal`` with three jobs at once
(``FORMAL_PARALLEL=3``) took 1,834 s of wall time and 1,261 s of CPU and ended with all 102 checks
passed. With the byte check from step 49 (``init_read``, ``reach_read`` and ``byte_read``, together
about 345 s of CPU), ``make formal FORMAL_PARALLEL=2`` took 40 minutes of wall time and 1,419 s of
CPU at a load average of 21 to 31 and ended with 83 checks passed. In that run ``reach_read``
still used ABC's ``bmc3`` (162 s of CPU), and it passed again alone after the move to ``btormc``.
The ``writer_free`` job takes about 290 s of CPU alone, the ``writer`` job 94 s, and with the
writer's free rules and the pool's release rule the ``top`` job took 195 s of CPU alone (680 s of
wall time). With all of them together, the egress byte check and every induction job at depth 2,
``make formal`` with four jobs at once took 621 s of wall time and 2,069 s of CPU, with two of the
machine's eight cores taken by another run, and ended with all 115 checks passed. The pool, bank,
tag, space, ready, release order, egress, writer and splitter induction proofs are full proofs, and so is the splitter's cut order in ``make formal-full``. "Holds to depth N" means that no counterexample exists within N
cycles of reset under the assumptions above, and nothing beyond.

.. list-table::
   :header-rows: 1

   * - Property
     - Statement
     - Kind
     - Depth
     - Run time
     - Result
   * - ``p4_pool_owned_once``
     - Every pool entry is in exactly one of the free map, the prefetch queue and the in-use set
     - k-induction
     - 8
     - 3 s
     - Proved
   * - ``p4_pool_queue_bound``
     - The prefetch queue never holds more than its depth
     - k-induction
     - 8
     - 3 s
     - Proved
   * - ``p4_pool_take_unowned``
     - A take never hands out an entry that is in use
     - k-induction
     - 8
     - 3 s
     - Proved
   * - ``p3_bank_no_overflow``
     - A bank's write queue never overflows, so no write is lost
     - k-induction
     - 12
     - 2 s
     - Proved
   * - ``p3_bank_bound``
     - A bank's write queue never holds more than the mark plus the writer's excess (at most 3)
     - k-induction
     - 12
     - 2 s
     - Proved
   * - ``p2_live_tag_owned``
     - A tag that is active or quarantined in the checker is in use in the tag pool
     - k-induction
     - 4
     - 149 s
     - Proved
   * - ``p2_issue_free_tag``
     - A tag is issued to the checker only while it is neither active nor quarantined
     - k-induction
     - 4
     - 149 s
     - Proved
   * - ``p3_write_in_read``
     - An accepted or ended completion writes only bytes of its read
     - k-induction
     - 4
     - 2 s
     - Proved
   * - ``p3_progress_falls``
     - A completion never raises the byte count that its read still expects
     - k-induction
     - 4
     - 2 s
     - Proved
   * - ``p3_space_progress_held``
     - The stored byte count of an active tag is at most its read length
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p4_pool_release_owned``
     - No tag, slot or block is freed unless in use
     - k-induction (``tags`` job, tag and slot pools), and bounded (``top``)
     - 4, and 40
     - 149 s, and 178 s
     - Proved for the tag and slot pools under the link rules. Holds to depth 40 at the top
   * - ``p4_pool_release_read``
     - The block pool releases a block only a cycle after the end of the live read that holds it
       or the free of its function
     - bounded
     - 40
     - 680 s (195 s of CPU), ``make formal-top`` alone
     - Holds to depth 40, in which no read ends and no function is freed
   * - ``p3_writer_end_idle``, ``p3_writer_free_reported``
     - A read's blocks are freed only when no item of the read is open or arriving and the writer
       has reported every completion of the read
     - bounded
     - 40
     - 680 s (195 s of CPU), ``make formal-top`` alone
     - Hold to depth 40, in which no read ends and no function is freed
   * - ``p2_tags_*`` (9 link rules)
     - The links between the tag manager and the checker's tag table (see `Assumptions`_)
     - bounded
     - 40
     - 178 s
     - Hold to depth 40
   * - ``p2_tags_reset_doom_soon``, ``p2_tags_reset_issue_doomed``, ``p2_reset_tags_doomed``
     - A function's reset doom reaches the tag table within functions + 3 cycles of the reset's
       start, a read of the function issued between the doom and the free is doomed or has all
       its bytes, and after the doom every tag of the function that expects bytes is doomed
     - bounded
     - 40
     - 824 s, in one ``make formal-top`` run with the other top-level checks on a shared machine
     - Hold to depth 40. No reach check shows that a function reset lies within that depth
   * - ``p5_release_zero_first``
     - A read of no output beats is a first read and never follows another one on its stream
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p3_cpl_ready_held``
     - ``cpl_ready`` never drops once initialization has ended
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``p3_bank_writer_rate``
     - The writer gives a bank at most one write more than there are cycles, over any run
     - bounded
     - 40
     - 178 s
     - Holds to depth 40
   * - ``init_state_planted``
     - At step 31 every register holds the planted start value that the simulation fixed
     - bounded
     - 32
     - 173 s (77 s of CPU)
     - Holds for any inputs
   * - ``init_ports_closed``
     - No port takes a transfer, and no request or output beat is sent, before initialization
       ends
     - bounded
     - 32
     - 173 s (77 s of CPU)
     - Holds to depth 32, past the end of initialization at step 11
   * - ``init_credits_ignored``
     - A credit return before the end of initialization is not counted
     - bounded
     - 12
     - 106 s (24 s of CPU)
     - Holds to depth 12, past the end of initialization at step 11. It failed at step 5 before
       the fix of DR-41
   * - ``init_read_planted``
     - At step 49, after the harness's own descriptor and read request, every register holds the
       planted start value that the simulation fixed
     - bounded
     - 50
     - 300 s (86 s of CPU), ``make formal-init_read``
     - Holds for any inputs
   * - ``reach_read``
     - The symbolic byte leaves on its stream, from step 49
     - reach
     - 21
     - 58 s on a loaded machine, ``make formal-reach_read``
     - Reached at step 20
   * - ``p1_byte_once``
     - The symbolic byte leaves once, in its place, with its value or its error marking, from
       step 49 (see `Limits`_ for what this start leaves out)
     - bounded
     - 23, last step only
     - 174 s on a loaded machine, ``make formal-byte_read``
     - Holds to depth 23, past the byte's first output at step 20
   * - ``reach_enable`` (``make formal-full``)
     - The symbolic byte leaves on its stream, from step 31
     - reach
     - 35
     - 483 s (258 s of CPU), run alone with ``run_proof.sh``
     - Reached at step 34
   * - ``byte_enable`` (``make formal-full``)
     - ``p1_byte_once`` from step 31
     - bounded
     - 35, last step only
     - Stopped after 68 minutes of wall time (18 minutes of CPU) in its last step
     - Undecided, so it fails. ABC's ``bmc3`` on the same start, checking every step, had not
       decided step 34 after 60 minutes of wall time (about 17 minutes of CPU), and steps 0 to 33
       held. A copy of the harness without the fault register, whose every step ``bmc3`` checks,
       had not decided step 34 after 33 minutes of CPU either
   * - ``p1_read_beats_once``
     - A read's grants add up to its output beats, none goes past them, and none comes after its
       last
     - k-induction
     - 2
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_read_order``
     - Reads of one stream are granted in the order they were appended
     - k-induction
     - 2
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_grant_queue_order``
     - A grant leaves the output queue unchanged, after exactly the grants pushed before it
     - k-induction
     - 2
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``release_list_*``, ``release_turn_onehot``, ``release_track_*``,
       ``release_queue_placed`` (13 helpers)
     - The release sequencer's lists, link RAM, fetch pipeline, turn and output queue against the
       shadow list (see `Proofs and checks`_)
     - k-induction
     - 2
     - 50 s alone (30 s of CPU), 200 s in ``make formal``
     - Proved
   * - ``p1_eg_beat_granted``
     - A beat leaves on a stream only while the stream has granted beats not yet sent
     - k-induction
     - 2
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``p1_eg_grant_framed``
     - A grant's beats are the next on its stream after those granted before it, with TLAST and
       TKEEP as its read's place in the descriptor gives
     - k-induction
     - 2
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``eg_*_a`` (9 helpers)
     - The egress's stored read facts, intake, job queue, token stages and output queue against the
       beats owed (see `Proofs and checks`_)
     - k-induction
     - 2
     - 736 s in ``make formal``, 897 s alone (148 s of CPU), at a load average of about 30
     - Proved
   * - ``p1_eg_byte_placed``
     - A followed byte of a read leaves in the output beat and lane that its place in the
       descriptor gives, kept, unchanged or zero filled, with an error code no lower than its own
     - bounded
     - 10
     - 87 s (88 s of CPU), ``make formal-egress_byte`` alone, at a load average of about 5, and
       348 s (107 s of CPU) at about 27
     - Holds to depth 10
   * - ``reach_eg_byte``
     - A followed byte read from the buffer leaves
     - reach
     - 10
     - 29 s, ``make formal-reach_egress_byte`` alone, at a load average of about 5, and 135 s
       (34 s of CPU) at about 27
     - Reached at step 9
   * - ``reach_eg_byte_across``
     - A followed byte read from the buffer leaves in the first beat of the read after its own
     - reach
     - 11
     - 116 s, ``reach_egress_across.sby`` alone
     - Reached at step 10
   * - ``egress_byte_across``
     - ``p1_eg_byte_placed`` to depth 11
     - bounded
     - 11
     - 5,356 s (2,055 s of CPU), ``egress_byte_across.sby`` alone, at a load average of about 27
     - Holds to depth 11
   * - ``egress_byte_induct``, ``eg_byte_*_a`` (9 helpers)
     - ``p1_eg_byte_placed`` for every reachable state, with the helper invariants of the byte
       proof (see `Proofs and checks`_)
     - k-induction
     - 4
     - 1,428 s of CPU in its last run, ``egress_byte_induct.sby`` alone, at a load average of
       9 to 13
     - Not proved. The induction step fails on ``eg_byte_residue_kept_a`` (see `Limits`_)
   * - ``p5_head_grant_bound``
     - A done head read with credit, on a live function, at an egress that takes grants, is
       granted within 14 cycles
     - bounded
     - 20
     - 30 s
     - Holds to depth 20 (see `Limits`_)
   * - ``reach_request``
     - A read request is sent
     - reach
     - 40
     - 93 s
     - Reached at step 36
   * - ``p3_cpl_ready_kept``
     - ``cpl_ready`` never drops once it is high, with the banks' write queues at any level
     - k-induction
     - 2
     - 212 s (23 s of CPU) alone, 66 s in ``make formal``
     - Proved
   * - ``reach_cut``
     - A descriptor of two or more reads ends at the splitter's issue port
     - reach
     - 19
     - 127 s (37 s of CPU) alone, 102 s in ``make formal``
     - Reached at step 18
   * - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_framed``, ``p1_cut_queue_fit``,
       ``p1_cut_desc_off``
     - The splitter's cuts follow their descriptors in order, and each read carries its
       descriptor's lane (see `Byte order by parts`_)
     - bounded
     - 19
     - 334 s (89 s of CPU) alone, with the proved properties also in the model
     - Hold to depth 19
   * - ``p1_cut_owned``, ``p1_cut_in_order``, ``p1_cut_framed``, ``p1_cut_queue_fit``
       (``make formal-full``)
     - A read is issued only for a descriptor that its stream holds, starts at the descriptor's
       next byte, is framed by its place in it, and no stream holds more than 16 descriptors
     - k-induction
     - 2
     - 42 s of CPU (``split_tiling``), with the parts below
     - Proved
   * - ``split_inv_lengths``, ``split_inv_links``, ``split_inv_count``, ``split_inv_held``,
       ``split_inv_stages``, ``split_inv_queued``, ``split_inv_backend`` (``make formal-full``)
     - The parts of the cut order invariants (see `Byte order by parts`_)
     - k-induction
     - 2
     - 16, 252, 36, 613, 96, 280 and 130 s of CPU, in that order, in runs of three jobs at once
       (17, 214, 32, 216, 78, 263 and 142 s at depth 1)
     - Proved
   * - ``split_inv_held_address``, ``split_inv_stages_address``, ``split_inv_queued_address``,
       ``split_inv_backend_address`` (``make formal-full``)
     - The parts that compare the full request address
     - k-induction
     - 2
     - 817, 226, 1,094 and 514 s of CPU, in that order, in runs of three jobs at once (844, 199,
       942 and 700 s at depth 1)
     - Proved
   * - ``split_inv_order``
     - The order group of the splitter's invariants
     - k-induction
     - 2
     - 42 s (10 s of CPU) alone
     - Proved
   * - ``split_inv_track``
     - The track group of the splitter's invariants, for the followed entry's shadow
     - k-induction
     - 2
     - 133 s (33 s of CPU) alone
     - Proved
   * - ``split_inv_front``, ``split_inv_front_lanes``
     - The front group of the splitter's invariants
     - k-induction
     - 2
     - 86 s (21 s of CPU) alone
     - Proved
   * - ``split_inv_cut``, ``split_inv_cut_lanes``
     - The cut group of the splitter's invariants
     - k-induction
     - 2
     - 64 s (15 s of CPU) alone
     - Proved
   * - ``p3_reserve_beats``, ``p3_reserve_covers``, ``p3_reserve_issued``, ``p3_reserve_kept``
     - A read's host beats are those of its bytes from its lane, it is broadcast with the blocks
       that its collection took, its start beat and host beats fit in them, and it collects exactly
       the blocks it was charged
     - k-induction
     - 2
     - 113 s (29 s of CPU) alone, with the queue group
     - Proved
   * - ``p1_cut_start_lane``, ``p1_cut_end_beat``
     - A descriptor's first read starts at the descriptor's lane and every other read at lane 0,
       and a read that is not the descriptor's last ends on a whole beat
     - k-induction
     - 2
     - 113 s (29 s of CPU) alone, with the queue group
     - Proved
   * - ``split_inv_queues``, ``split_inv_collect``, ``split_inv_ready``, ``split_inv_copy``,
       ``split_inv_queue_lanes``, ``split_inv_issued``
     - The queue group of the splitter's invariants
     - k-induction
     - 2
     - 113 s (29 s of CPU) alone
     - Proved
   * - ``p3_reissue_same``, and the slot group ``split_inv_slots``, ``split_inv_flight``,
       ``split_inv_reissue``
     - A reissue requests the address and length of its slot's read
     - k-induction
     - 2
     - 78 s (21 s of CPU) alone
     - Proved
   * - ``p1_cut_bounds``, and its helper ``split_inv_bounds``
     - No read or reissue crosses a window of the largest MRRS or a 4 KiB page
     - k-induction
     - 2
     - 55 s (14 s of CPU) alone
     - Proved
   * - ``reach_reissue``
     - A reissue is sent
     - reach
     - 26
     - 133 s (39 s of CPU), ``make formal-reach_reissue`` alone
     - Reached at step 25
   * - ``p1_cut_address`` (``make formal-full``)
     - Every read requests the full address of the next byte of its descriptor
     - k-induction
     - 1
     - 71 s of CPU (``split_tiling_address``), with the parts above
     - Proved
   * - ``reach_deep`` (``make formal-full``)
     - The symbolic byte leaves on its stream, from reset
     - reach
     - 56
     - 745 s (403 s of CPU), before the reach assumptions were added
     - Reached at step 52
   * - ``byte_deep`` (``make formal-full``)
     - ``p1_byte_once``, checked from reset past the step at which the byte first leaves
     - bounded
     - 53
     - 2,968 s (429 s of CPU), before the fault register was added
     - Holds to depth 53, past the byte's first output at step 52
   * - ``reach_write``
     - The followed byte, with its value, is written by its bank from the queue
     - reach
     - 8
     - 49 s (17 s of CPU), ``make formal-reach_write`` alone
     - Reached at step 5
   * - ``reach_write_bypass``
     - The followed byte, with its value, is written by its bank in the cycle of its send
     - reach
     - 8
     - 48 s (16 s of CPU), ``make formal-reach_write_bypass`` alone
     - Reached at step 4
   * - ``p3_writer_byte_place``, ``p3_writer_byte_once``, ``p3_writer_byte_lands`` and the seven
       ``writer_*_kept`` helpers
     - The writer sends the followed byte once, at its beat, to its read's address for its offset,
       nothing else writes that place while the read holds its block, and the bank performs the
       write within 10 cycles with the byte's value
     - k-induction
     - 4
     - 184 s (94 s of CPU), ``make formal-writer`` alone. Not timed in ``make formal``
     - Proved, resting on ``writer_free``
   * - ``p3_writer_free_clean``, ``p3_writer_report_written``, ``p3_writer_report_lanes``,
       ``writer_report_kept``, ``writer_track_kept``, ``writer_release_kept``
     - No write waits in the writer's rotate stage, its output register or a bank queue for a
       block that no live read holds. A report leaves only once its writes are performed, and the
       two lanes of a cycle keep their pairing rules
     - k-induction
     - 2
     - 180 s of wall time, ``make formal-writer_free`` beside ``make formal-writer`` and the two
       reach jobs. Not timed in ``make formal``
     - Proved

Two faults were planted in copies of the writer. A writer that keeps the position of a packet's
first beat for its next beat, instead of the next position, failed ``p3_writer_byte_once`` at step
5 of a bounded run to depth 6, and one that leaves out the start beat of the read failed
``p3_writer_byte_place`` at step 4 of the same run. That run was an earlier form of the ``writer``
job, without the helper invariants. In the ``writer`` job the second fault fails the base case on
``writer_open_kept`` at step 3. The first passes the base case, which reaches only step 3, and
fails the induction step on ``writer_open_kept``, so the job reports no proof. Both results were
the same after the bank's busy and done became registers. A writer whose entry behind the head
leaves without waiting for its tracked writes passes the base case of ``writer_free`` and fails
its induction step on ``p3_writer_report_written``, so that job reports no proof.

Two faults were planted in copies of the bank. A bank that queues a lone push as well as writing
it in the cycle of its send fails ``p3_writer_byte_once`` at step 5 of a bounded run of the byte
properties alone to depth 10, and one that writes the other port's data for a lone push fails
``p3_writer_byte_lands`` at step 5 of the same run. In the ``writer`` job both pass the base case
and fail the induction step, the first on ``p3_writer_byte_once`` and ``writer_queue_kept``, the
second on ``p3_writer_byte_lands``. These writer and bank faults were planted before the
``writer`` job took ``p3_writer_free_clean`` in place of its assumption at the followed read's
issue, and were not run again since.

A writer that sends a completion's report as soon as the completion is closed, without waiting
for the banks to perform its writes, fails ``p3_writer_free_clean`` at step 6 of a bounded run of
the ``writer_free`` harness without its helper invariants, with ABC's ``bmc3`` to depth 12 (109 s,
39 s of CPU).

Faults planted in copies of the RTL were caught by the splitter checks at depth 20. A cut stage
that marks every read but a descriptor's first as its first fails ``p1_cut_framed`` at step 16
(34 s of solving). A cut stage that rounds a read's host beats down instead of up fails
``p3_reserve_beats`` at step 16 (47 s). A stream step that leaves one byte too few after each read
of a full MRRS fails ``p1_cut_in_order`` and ``p1_cut_bounds`` at step 18 (130 s). An issue stage
that requests one byte less for a reissue fails ``p3_reissue_same`` at step 25 of a bounded run to
depth 26 (5 s), which the induction job has since replaced. The cut stage that rounds host beats
down also fails the induction of ``split_reserve``, on its invariant of the cut queue
(``split_inv_queues``). The stream step that leaves one byte too few fails the
induction step of ``split_links`` on ``split_inv_links`` (23 s of CPU), because the stream's next
read no longer starts where its last read ended. With the
followed queue cut to 4 descriptors a stream, ``p1_cut_queue_fit`` failed at step 13, so the
queue of 16 is not a bound that the check takes on trust. The first fault also made
``tb_sim2_smoke_small`` fail on ``p1_cut_framed`` at the first read. The other two passed that
test, whose reads do not reach them, and were not run in the longer tests. A checker whose ready
drops on the last beat of a completion fails the induction step of the ``ready`` job on
``p3_cpl_ready_kept``.

Four more faults were planted after the shadow of the front and the read lanes were added. A cut
stage that adds one to the descriptor lane of every first read fails the induction step of
``split_cut`` on ``split_inv_cut_lanes``. A first cut that stops 16 bytes short of its MRRS edge,
and a stream step that leaves one byte too few after each read of a full MRRS, fail the induction
step of ``split_track`` on ``split_inv_track``. An issue stage that broadcasts a read of one block
with three fails ``p3_reserve_issued`` at step 16 of the bounded ``split`` job. ``p3_reserve_covers``
alone lets that fault through, because more blocks only widen the room.

Two more faults planted in copies of the RTL were caught by the release harness, with ABC's
``bmc3`` to depth 20. A list that keeps a read's beat count when part of it is granted fails
``p1_read_beats_once`` at step 6 (12 s), and a current stream that never yields its turn to a
ready candidate fails ``p5_head_grant_bound`` at step 16 (16 s). The second figure was measured
with the earlier bound of 12 cycles and without the zero-beat rule, and was not measured again.

The release order proof was checked against three more faults in copies of the RTL, by bounded
runs of smtbmc with Bitwuzla to depth 12 or 14. With the helper invariants left out, the list
fault above fails ``p1_read_beats_once`` at step 7 (44 s), and an output register that takes each
new grant even while the spare holds an older one fails ``p1_grant_queue_order`` at step 8 (96 s).
With the helpers in, the list fault fails ``release_list_window`` at step 7 (66 s), and a fetch
that follows the link of the read one place ahead of the new window place, instead of two, fails
``release_list_fetch`` at step 8 (101 s).

Three faults in copies of the egress were caught by bounded runs of the egress harness without its
helper invariants, with ABC's ``bmc3`` to depth 16. A grant intake that adds the lead-in host beat
of a descriptor to every grant of its first read, not only the first grant, fails
``p1_eg_beat_granted`` at step 11 (173 s). An egress that lets the second job go ahead of a job of
its own stream fails ``p1_eg_grant_framed`` at step 10 (77 s). A mask stage that leaves the final
bytes out of the TKEEP of a descriptor's last beat fails ``p1_eg_grant_framed`` at step 9 (68 s).

Three faults in copies of the egress's datapath were run against ``egress_byte`` at its depth of
10. A mix stage that passes bank data without clearing the bytes never received fails
``p1_eg_byte_placed`` at step 9 (110 s, 37 s of CPU), and so does a coarse rotation that drops the
top bit of the descriptor offset (105 s, 34 s of CPU). A mix stage that no longer forwards the
residue written in the cycle before passes, because within 10 steps no output beat that takes
bytes from the residue can leave: the first such beat, the second of a read or the first of the
next read, leaves at step 10. That fault was not run at the depth of ``egress_byte_across``.

Three faults planted in copies of the RTL were caught by the unit proofs. A pool that keeps a
released entry in its in-use set fails ``p4_pool_owned_once``, and a bank that performs a queued
write only above its mark, instead of at it, fails ``p3_bank_no_overflow`` at step 3. A tag
manager whose function free also returns a tag that the checker quarantined two cycles earlier
fails the ``tags`` proof: its induction step fails on ``p4_pool_release_owned``, and a bounded run
of the same harness to depth 14 fails ``p2_live_tag_owned`` at step 9. A verdict stage that places
a completion 4 bytes past its offset fails ``p3_write_in_read`` at step 1. These faults were planted
before the pools and the tag manager registered their takes and were not run again since.

The concurrent forms were run in the second simulator with ``make tb_sim2_<test>_<build>``. A
copy of ``gfr_top_props`` with ``p3_cpl_ready_held`` inverted made ``tb_sim2_smoke_small`` fail at
the first cycle after initialization, with the property named in the message. A copy of
``gfr_tag_props`` whose release link check fails on any release of an owned tag made the same test
fail at its first release, so the bound ports of that module reach both units. A copy with
``p2_tags_slot_free_owner`` inverted made the same test fail at its first slot free. The table
gives the runs with the tag link rules and the zero-beat rule in place, except where it says
otherwise. The ``smoke`` tests of both builds and ``random_live`` of the small build were run again
after the registered allocation of the tag manager, the registered issue of the release list and
the slot free owner rule, and passed. The ``random`` tests were not run again since those
changes. With ``gfr_split_props`` bound into the splitter, ``tb_sim2_smoke_small``,
``tb_sim2_random_small`` (1,722 s of wall time on the loaded machine, 372 s of CPU),
``tb_sim2_random_live_small`` (207 s, 133 s of CPU) and ``tb_sim2_smoke_large`` passed. The
``random`` and ``random_live`` tests of the large build were not run with it. With
``gfr_writer_props`` bound into the top as well, ``tb_sim2_smoke_small``,
``tb_sim2_random_small`` (856 s of wall time, 441 s of CPU) and ``tb_sim2_random_live_small``
(414 s, 200 s of CPU) passed, and followed 1, 234 and 135 bytes to their banks. The large build
was not run with it. After the bank's busy and done became registers, ``tb_sim2_smoke_small``
(``COVERAGE=0``) passed again and followed 1 byte to its bank.

With ``gfr_egress_props`` bound into the egress and its grant tracker, ``tb_sim2_smoke_small``,
``tb_sim2_random_live_small`` (181 s, 135 s of CPU) and ``tb_sim2_random_small`` (795 s, 361 s
of CPU) passed. The simulation form was then changed to check every grant against a queue, and
``p1_grant_queue_order`` was added. With both, ``tb_sim2_smoke_small`` passed, and
``tb_sim2_random_live_small`` passed in 998 s (224 s of CPU) with its limit raised to 2,700 s. Its
first run under the usual limit of 900 s timed out at cycle 176,000, with 148 s of CPU, on a
machine with a load average of about 30. ``tb_sim2_random_small`` passed again in 326 s (322 s of
CPU). The large build was not run with either module. A copy of ``gfr_egress_props`` that
expects one byte less in a descriptor's full last beat made ``tb_sim2_smoke_small`` fail on ``p1_eg_grant_framed`` at the descriptor's
end.

With ``p3_reserve_kept`` added, ``tb_sim2_smoke_small`` and ``tb_sim2_random_live_small`` (1,043 s of
wall time, 235 s of CPU, run with a time limit of 3,600 s because the limit of 900 s was passed on
the loaded machine), ``tb_sim2_random_small`` (1,855 s, 436 s of CPU, 186 reissues) and
``tb_sim2_smoke_large`` passed.

With ``p1_cut_start_lane``, ``p1_cut_end_beat``, ``p1_cut_desc_off`` and ``p3_reserve_issued``
added, ``tb_sim2_smoke_small``, ``tb_sim2_random_small`` (1,612 s of wall time, 490 s of CPU, 169
reissues) and ``tb_sim2_random_live_small`` (1,264 s, 296 s of CPU) passed, run with
``COVERAGE=0`` and a time limit of 3,600 s. ``tb_sim2_smoke_large`` passed as well, and the
``random`` and ``random_live`` tests of the large build were not run with them.

With ``p3_writer_free_clean``, ``p3_writer_free_reported`` and ``p4_pool_release_read`` added,
``tb_sim2_smoke_small`` passed. ``tb_sim2_random_live_small`` failed twice on
``p4_pool_release_read``, and both times the property's shadow of the blocks was wrong, not the
RTL. It had left out reads broadcast as a flush, which keep their blocks until their end or their
function's reset, and it then took the row of a read that its function's reset had killed before
the read collected its blocks. That row named block 0 twice with a block count of 2, while block 0
belonged to another live read. A read in the shadow now holds only blocks that were taken and that
no other read holds. With that shadow, ``tb_sim2_smoke_small`` and ``tb_sim2_random_live_small`` (1,034 s of wall time,
264 s of CPU) passed, the second with function resets under traffic, and followed 175 bytes to
their banks, 150 of them through the bypass. ``tb_sim2_random_small`` (1,610 s, 447 s of CPU) passed and followed 275 bytes,
249 of them through the bypass. Of the large build, ``tb_sim2_smoke_large`` was run with these
properties and passed. A copy of ``gfr_top_props`` that leaves out the end of a read as a
reason to release made ``tb_sim2_smoke_small`` fail at the first block that a read's end released.
In the same test, a copy of ``gfr_writer_props`` that fails the free rule at every free while any
completion waits in the writer's report queue failed on ``p3_writer_free_reported``, and one that
counts only even blocks as held failed on ``p3_writer_free_clean``, so both checks see real frees
and real writes.

With ``p1_eg_byte_placed`` added, ``tb_sim2_smoke_small`` passed with 1 byte checked.
``tb_sim2_random_live_small`` passed in 1,315 s (344 s of CPU, with a time limit of 2,700 s) with
2,726 bytes checked, 1,118 of them zero filled, 1 poisoned and 115 carried in the residue to the
read after their own. ``tb_sim2_random_small`` passed in 2,348 s (551 s of CPU, with a time limit
of 3,500 s) with 1,981 bytes checked, 27 zero filled, 8 poisoned and 186 carried to the next read.
The large build was not run with it.

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``smoke``
     - Pass
     - Pass
   * - ``random``
     - Pass (488 s), before the changes above
     - Pass (277 s), before the changes above
   * - ``random_live``
     - Pass (150 s)
     - Timed out after 900 s at cycle 155,000 before those rules were added, not run since

Limits
------

The top-level bounded run spends 11 cycles in initialization and needs AXI4-Lite writes to enable
a function and a stream before the first descriptor is taken, so the first read request is sent at
step 36. A run of the same harness that asserted that no buffer write occurs found none within 40
steps. The ``top`` job therefore sees the first requests and the completions that arrive for
them, but no completion that is written, no finished read and no freed tag or block.

The order proof follows two reads of one stream and one grant through the output queue. The
symbolic choice makes this cover every pair of reads and every grant, but each run of the proof
checks only the pair that it follows, so the order of three reads is shown by the pairs it
contains. ABC's PDR had not decided the same properties in 600 s, and ``bmc3`` reached depth 9 in
133 s. Induction with the shadow list proves them for every reachable state.

The egress proof follows the beats of every grant and the framing of each beat for every reachable
state, but the bytes in a beat only to a fixed depth. ``p1_eg_byte_placed`` holds to depth 10 in
``make formal``. Within that depth only the first output beat of a read can leave, at step 9, so the
check covers the rotation, the pairing of a descriptor's first two host beats, zero filling and
error and poison marks, but no byte that passes through the stream's residue: that byte first leaves
at step 10, in the second beat of a read or the first beat of the next read. ``make formal-full``
checks to depth 11, which reaches it. Such short runs cover the first reads after reset only, with
the output queue barely filled. Deeper runs were not tried: the run to depth 11 took 34 minutes of
CPU, most of it in its last step. The induction of the byte check (``egress_byte_induct``) does not
close. Twenty-seven runs, of 2 to 24 minutes of CPU each, failed the induction step on one helper
invariant or another, each time from a start state that no run from reset reaches, and each
failure was answered with a stronger helper. One of the failures came from a helper that was
false: it held every beat of the byte's read granted once the read had ended, where only the beats
up to the byte's own are counted, and it was corrected. Another showed a path that the helpers had
not followed: a read's first host beat leaves without its pair when a write holds the second
beat's bank, and a byte of it then waits in the residue. The failures of the sixteenth run and of
the five runs after it were answered with the token and mix facts, the error offset bound, the
grouping of a read's jobs, the bound on the granted count and the sequencer's position, as listed
above.

The run before the host beat order was added (663 s of CPU) failed ``eg_byte_residue_kept_a``. A
job of another read, with a lag beat, starting at host beat 6 and making no output beat, sat
behind the byte's read at the byte's place, and no placement helper covers a job without output
beats. The order of host beats on the stream (``eg_byte_order_kept_a``) and the tie of the
intake's next host beat (``eg_byte_intake_kept_a``) were added for it. The first run with them
failed the order helper after 141 s of CPU, from a start in which the harness still recorded an
open descriptor for the stream after a read that had ended its own, so the record was tied to
the newest read that ended. The next run (751 s of CPU) failed ``eg_byte_residue_kept_a`` again. In its counterexample
the byte's read (16 host beats, a lag beat, offset 31) leaves its descriptor open, and the byte
waits for the first beat of the next read. The job behind it on the stream is the first job of a
read that starts a new descriptor, with a lag beat and one host beat, so it makes no output beat
and no placement helper covers it. No run from reset reaches that state, because the property
module drops the byte when a new descriptor or a null beat is granted on the stream before the
byte's beat. That drop was added to the order helper for the jobs and grant lookups behind the
byte's read while the byte's beat is not yet granted. The next run (1,073 s of CPU) failed ``eg_byte_residue_kept_a`` with a byte whose beat was
already counted as granted, behind whose read sat the first job of a new descriptor without output
beats, so the drop was extended to every job and grant lookup up to the byte's place. The last
run (1,428 s of CPU) fails ``eg_byte_residue_kept_a`` once more, so the helpers are not proved
either, and ``make formal-full`` reports the job as a known failure. Its byte lies in the first
host beat of a read of two host beats with a lag beat, which left without its pair, and the
read's last token, which completes the byte's beat from the residue, is in the token stage with a
null beat queued behind the read. That counterexample has not been worked out further. The helpers were also checked from reset by bounded runs of the same harness with smtbmc and Bitwuzla,
outside the make targets, before the token and mix facts were added: they held to depth 8 (697 s), and with the
helper fact added then they held to depth 7 (the run to depth 8 was stopped). Runs of that kind with
all nine helpers held to depth 8, before the order helper was tied to the recorded descriptor
(781 s of CPU), after it (708 s), and with the drop of the byte in the order helper in both of its forms (780 s and 817 s). Beyond depth 11
the rotation, the residue, zero filling and error marking are checked by ``p1_eg_byte_placed`` and the
testbench's scoreboard in simulation. The byte check also rests on assumptions that the egress proof
does not make (see `Assumptions`_): the reads of a stream come in descriptor order, a read's outcome
and blocks have the shape that the scoreboard and the splitter give them, and the memory under the
followed byte does not change while its read is done. Its harness never reissues the slot of a read
that a null beat dropped, because the release sequencer's free of such a slot waits for the function
reset, which the harness does not model. Bank read data, poison and the done outcome are otherwise
free, so they take any value. The grants follow the rules in `Assumptions`_, which the
``release_order`` job proves on the release sequencer alone, so the two proofs meet at the grant
port. No property checks that a granted beat leaves at all, which would be a progress bound.

The grant bound holds to depth 20 only, which is the depth of ``release_wait``, and is not proved. A
wait of 14 cycles can first be seen at about step 18, so the run covers little more than the first
turns after reset. PDR did not decide it within 600 s without the rule and was not run for long with
it, and k-induction would need invariants of the arbiter's turn and candidate state that have not
been written. It is not listed as a known failure, because its bounded check passes.

A read whose bytes complete no output beat is granted without taking credit or deficit, so the
current stream keeps its turn while such reads reach its head. Without the rule that such a read
never follows another one on its stream, the bound failed at step 16 with four of them in a row, and
the wait has no limit while they keep coming. The rule holds for the splitter because a descriptor
is cut at every multiple of the MRRS (Guardafui-ROB interface specification, Read requests), so
every read but the first and the last is at least 128 bytes long and completes a beat, and the last
read completes the descriptor's last beat. With the rule and the bound of 12 cycles that the check
used before, the run failed at step 16 again, with eight grants of one stream (four one-beat reads,
each behind a zero-beat read) while the other waited from step 4. That wait ends at 12 cycles, and
the bound of 14 leaves a margin of two.

The neighbour protocol that the release proofs assume was checked as concurrent assertions in the
second simulator's ``smoke``, ``random`` and ``random_live`` tests of the small build, which passed,
with the credit rule then also requiring a stream number below the build's stream count. The
protocol is also asserted in the ``top`` job, where it holds to depth 40, although only the first
appends at step 36 and later are seen there. The zero-beat rule was added later and has been run in
simulation only in the tests of the table above. A rule that a read carries its stream's function
failed in the ``top`` job at step 36, so it was dropped from the protocol and the release harness
builds that field itself. The trace of that failure could not be written, and its cause was not
found. The limits of the release harness on weights, beats and credits apply to the grant bound
only, are not asserted anywhere and restrict what that check covers.

The ``tags`` proof covers expiry, reissue, quarantine and its end, stream abort and function reset
as far as the tag table and the tag manager see them, because every input of both is free. It
rests on the link rules, which the top-level run checks only to depth 40. No read can expire within
the 4 cycles between the first request and the end of that run, because a timeout is at least 10
ticks, and no tag is released and no slot freed, so the link rules for release, quarantine, slot
free and function free are checked there only in their idle form, and otherwise in simulation.
The function free rule in particular states what the reset sequence must achieve before the free
(every read of the function that waits for bytes has been swept into quarantine), and no proof
covers the reset sequence.

The pool proof assumes that a release names only entries in use, which is the half of exclusive
ownership that says nothing is freed twice. The ``tags`` job proves this rule for the tag pool and
the slot pool under the link rules. The block pool's releases, with ``p4_pool_release_owned`` and
``p4_pool_release_read``, are checked on real frees only in simulation, because no read finishes
and no function is freed within the 40 steps of the top-level run.

The space proof covers the verdict stage only. The rule that the stored byte count stays within
the read length rests on the checker's progress store and its forwarding returning the last count
written for the same tag. That is checked in simulation and in the top-level run, whose 40 steps
end a few cycles after the first request, and is not proved. The splitter's reservation (enough
blocks for the read's start beat and host beats) is proved by ``p3_reserve_covers``, but the
writer's mapping of ``host_off`` to a beat of the block row is checked only by the simulated
tests. ``p3_cpl_ready_kept`` is proved, and the ``bank`` proof
shows that a bank's write queue never overflows.

The splitter's cut order is proved by k-induction in ``make formal-full`` only. At depth 2 its jobs
took 1,469 s of CPU together for the first four properties: 16 s for the lengths, 252 s for the
walk, 36 s for the count, 613 s for the held descriptors, 96 s for the cut stages, 280 s for the cut
queue, 130 s for the back end and 42 s for the cut properties themselves (1,004 s at depth 1). That
is far more than ``make formal`` can spare, so ``make formal`` keeps the bounded check of depth 19
in the ``split`` job. The bounded run reaches the end of a descriptor of two reads at step 18 and
covers little more than the first descriptors of each stream. The figures were measured with three
jobs at once on a machine with a load average of 6 to 30 on 8 cores. The proof covers the formal
build's 2 streams, a descriptor store of four entries per stream and a cut queue of 8 reads, and no
function reset, which the harness does not make. For ``p1_cut_address`` the parts that compare the
full address took 817 s (held descriptors), 226 s (cut stages), 1,094 s (cut queue), 514 s (back
end) and 71 s (the property itself) of CPU at depth 2, 2,722 s in all, and share the lengths, walk
and count jobs with the other properties. The cut queue part is close to the 20 minutes of CPU that
one job should take at most.

Before the parts were split, an earlier form of the walk as one job ran for more than 9 minutes of
CPU (27 minutes of wall time) with Yices without a verdict, and ABC's PDR on the walk as one job
was stopped after 4 minutes, with every output timing out in its first frame. With Yices, the
part for the cut stages had no verdict after 4.5 minutes of CPU, and Bitwuzla proved it in 103 s.
The earlier run of ABC's PDR on the harness without invariants was stopped undecided after 35
minutes, with every output timing out from frame 13 to frame 25.

The reservation, read lane, reissue and bound properties do not depend on that queue, and the seven
induction jobs prove them. Run one by one on the loaded machine, the jobs took 143 s of CPU in all
(571 s of wall time), and ``reach_reissue``, which gates the reissue rule, took 39 s, so they run in
``make formal`` and add about 180 s of CPU to it. The front group was not decided in earlier forms
that compared every held descriptor's next read with the descriptor store directly. Yices ran for 25
minutes on one such form, and Yices, Boolector and ABC's PDR for 25 minutes each on a form that read
the store once for every held descriptor. The shadow of the followed entry's next read removes that
arithmetic from the induction step, so the track group closes in one step (53 s of CPU with Yices,
33 s with Bitwuzla, which the job uses), and the front group follows from it in the same cycle. With
the track assumed, Yices still had not decided the front job after 16 minutes of wall time, and
Bitwuzla proved it in 21 s of CPU. The reissue job is run with Bitwuzla as well, because Yices took
1,466 s of wall time on it before and had not finished after 432 s in this run. ``p1_cut_desc_off``
rests on the descriptor queue that ``gfr_split_props`` follows and is bounded, as the other cut order
properties are.

The harness never quiesces or frees a function, so the drop of a stream's descriptors in a function
reset is checked only in simulation. ``p1_cut_bounds`` checks the build's largest MRRS, not the
function's live one, because the code that a read was cut with is not seen at the splitter's ports.
The MRRS rule for a live code is the RTL's own concern, checked in the splitter's unit test.

The writer proof covers the formal build, whose beat holds one 32-byte lane, so the lane masks of
the larger builds' four lanes are checked only in simulation. It follows one read at a time, from
its issue until its blocks are freed or a reissue resets it, and a write still in flight at that
point is not followed into the bank. That no write of an earlier owner is left for the followed
read's blocks is proved by ``writer_free`` from the free rule, which says that the writer has
reported every completion of a read before its blocks are freed. The rule is asserted where the
scoreboard, the release sequencer and the egress are present, but the ``top`` job ends before any
read does, so only simulation checks it on real frees. ``writer_free`` also assumes that the
writer's report queue never overflows, which rests on the checker's event hold and is checked only
by the writer's own assertion in simulation. The rule that at most one item covers the followed
lane is checked in simulation for the followed reads only.

The byte check of ``make formal`` (``byte_read``) starts once the harness has sent the read
request of its own descriptor, so it covers far fewer paths than the deeper runs:

* The followed stream is stream 0, and the followed descriptor is fixed: host address 0x2A5, 40
  bytes, function 0, user field 0 and no interrupt. It is cut into one read of two host beats and
  leaves in two output beats. Other lengths and alignments, descriptors of several reads, and
  stream 1 as the followed stream are checked only by the deeper runs and in simulation.
* Before the start no other descriptor, completion, credit return or register access is made. The
  consumer has returned exactly 2 credits on stream 0, the read request is taken at once, and the
  NP credit limit is 1. After the start every input is free, but no register is written, as in
  every top-level run once the followed descriptor is offered.
* Its depth of 23 steps covers the paths on which the byte leaves by step 22, at most two steps
  behind the quickest, on which it leaves at step 20. A completion that comes later, or an output
  beat that waits longer for ``m_axis_tready`` or for credits, is not covered. Before the request skid, when the
  byte first left at step 17, the job took 58 s of CPU to depth 18, where only the quickest path
  reached the output, and to depth 22 it was stopped undecided after 230 s of CPU.

Where the byte check passes, it covers the first output beats of the followed descriptor only, with
the completions, writes and grants that the depth allows, so it is no proof of byte order, and
simulation checks every byte with the testbench's scoreboard against the reference model. From
reset the byte first leaves at step 52, and ``byte_deep`` held to depth 53 in 50 minutes of wall
time (429 s of CPU) before its fault register was added. It has not been run since. From step 31
the byte first leaves at step 34, which ``reach_enable`` finds in 258 s of CPU, but ``byte_enable``
did not decide that step (see `Results`_), so the byte check with every input free after the
enables has no verdict at a depth that reaches the output.
