# Top-level test list
#
# Every test runs on both builds unless it is listed as large or small only.
# Seeds are fixed. Run lengths: random 300 descriptors (large) and 400 (small,
# some up to 1 MiB); random_init 100 descriptors; reset two hardware resets
# under about 200 descriptors each, then 150; dr2 and dr4 about 300 descriptors
# on one or every stream; dr3 200 descriptors of up to 4 KiB; throughput 30,000
# cycles of warm-up and 200,000 measured; quota_shrink about 200 descriptors of
# up to 8 KiB; split_rate_func 3,000 cycles of warm-up and 20,000 measured;
# split_rate_single and grant_rate_single a few hundred reads on one stream;
# rptq_events three rounds of about 100 short reads and 4 KiB reads for 4,000
# cycles each; abort_flush_slots two windows of 40,000 cycles and four 1 MiB
# descriptors; live_change_rate about 50,000 cycles of paced traffic on every
# stream; random_live 3,000 descriptors (large) and 1,500 (small) with function
# resets, quota and weight changes and expiries under both policies; every
# other test is a handful of descriptors.
#
# Design review coverage: DR-1 dr1_stall and dr1_race, DR-2 dr2, DR-3 dr3,
# DR-4 dr4 and edge_4k, DR-5 dr5, DR-7 reset, DR-8 dr8, DR-10 throughput,
# DR-11 latency, DR-13 late and abort_late_reissue, DR-14 abort_flush_slots,
# DR-16 errors_cpl, DR-44 skid_ready_low, DR-45 skid_reset and skid_reset_np,
# DR-46 skid_quota_pair.
#
# Function reset: func_reset_egress (DR-6) resets a function while the output
# is part way through one of its 4 KiB reads and its completions arrive;
# func_reset_idle (DR-9) resets an idle stream holding four queued descriptors
# and 200 credits; reset_reissue (DR-15) resets while a reissue waits for NP
# credit; reset_null_beat (DR-17) resets with the stream's window used up part
# way through a descriptor; reset_null_twice resets that function again while
# the first reset's null beat waits for credit; func_reset_64 measures the buffer return with 64
# reads outstanding and every other stream's rate over at least 12,000 cycles
# on each side of the write; func_reset_first_cycle writes a register and sends
# a descriptor in the first cycle after a reset ends; func_reset_stalled resets
# a function, whose consumer returns no credit, while the 4 KiB reads of the
# other functions fill the buffer and every read waits for blocks. reset_window
# runs three resets of one function with its completions sent at chosen cycles
# from the write's response, one of them with a request of the function held on
# the port for 500 cycles after it, under other traffic, 23,000 cycles (small)
# and 32,000 (large).
#
# Stream abort: abort_policy and abort_second halt a stream by policy and by a
# second expiry; halt_clear writes HALT_CLEAR before and after the old reads
# are gone; abort_flush_slots (DR-14) halts a stream with a stalled consumer.
# Live change: live_change_rate measures every other stream's rate across a
# quota change and a function reset; random_live mixes them under traffic.
#
# Sweeps and rates: sweep_latency times the first beat of another stream's
# read, sent alone at its stream's head, with no sweep, during an abort sweep
# of a stream with 256 reads outstanding (64 small) and during a function reset
# with 64 reads outstanding, in 4, 16 and 16 rounds of 16 probes (about 130,000
# cycles on the large build); throughput_mrrs128 runs the throughput case at
# MRRS 128, 30,000 cycles of warm-up and 200,000 measured.
#
# Output shares: drr_weights saturates seven streams of four functions with the
# output ready half the cycles and measures each function's share of three
# windows of 8,000 beats (weights 1, 2, 4, 8, then 8, 1, 2, 4 committed under
# traffic, then one stream out of credit), about 70,000 cycles in all.
# poison_abort poisons a completion in the middle of a read whose rest never
# comes, then aborts its stream by policy and, on a second stream, by the
# second expiry of its reissue, about 20,000 cycles (large) and 6,000 (small).
#
# Stress: func_reset_storm keeps every stream busy with descriptors of 1 byte
# to 64 KiB at any alignment, MRRS from 128 to 4,096 per function, split and
# reordered completions, 1.2 % of reads dropped and 1.5 % delayed past their
# expiry, through 40 (large) or 60 (small) rounds that each reset a random
# function, about 180,000 cycles on the large build and 410,000 on the small.
# After every reset it checks the function's CPL_ACCEPTED and CPL_LATE against
# the completions on the port and the buffer return against 1,000 cycles, with
# every tag quota below 64. abort_storm runs 200,000 cycles (large) or 400,000
# (small) of the same traffic with aborts under both policies, HALT_CLEAR at
# random moments, credits withheld and function resets. reset_corners runs
# about 12,000 cycles of traffic around one function reset, then a drain. It
# holds the reset open by stalling the output under a beat of the function, and
# checks that the beat stays at the port while the writes under the reset land.
# Before that it returns credits in every cycle of its hardware reset and of
# initialization, and watches the probe streams for 3,000 cycles.
#
# Reserved space: reserve_live runs 90,000 cycles (large) or 150,000 (small) of
# random traffic with expiries under both policies while two or three functions
# commit new quotas, limits and MRRS about every 5,000 cycles, then drains.
# reserve_reissue runs two reissues of a function at its tag quota, about
# 20,000 cycles.
# bank_bound runs 40,000 cycles (large) or 100,000 (small) of short reads with
# completions offered in every cycle, after 3,000 of warm-up, and prints each
# bank's write queue depths (+perf).
# quota_below_read runs two groups of six 16 KiB descriptors, one at a block
# quota of 1 and one at a stream limit of 1, beside another function's traffic,
# about 25,000 cycles in all (large) or 60,000 (small).
# flush_row fills the buffer with function 0's 512-byte reads, their
# completions held, up to six blocks below its block quota, starts a 4 KiB read
# of function 1 that cannot collect all its blocks and resets function 1 while
# it collects. Function 1's next reads then take the free blocks while function
# 0 still holds the rest, and both run 8,000 cycles of random traffic.
# reset_holder starts as flush_row, then raises function 0's quota so that its
# next reads wait behind function 1's read, and resets function 0, which holds
# the blocks that read lacks (DR-35). The same traffic follows.
#
# Request skid: skid_ready_low holds the controller's ready low three times for
# two timeouts plus the quarantine time (about 7,000 cycles small, 22,000
# large) under traffic on eight streams. skid_reset and skid_reset_np each run
# three function resets with a read waiting ahead of a blocked skid, about
# 20,000 cycles. skid_quota_pair runs 40 held-read rounds at a tag quota and 40
# at a block quota, skid_quota_lower four rounds of lowered quotas and limits.
# skid_abort halts a stream and resets a function with a read held in the skid
# for two timeouts each. skid_np_full runs 24 rounds of one to four credits.

TB_TESTS_BOTH := \
	smoke \
	random \
	random_init \
	errors_cpl \
	errors_desc \
	reset \
	final_first \
	edge_4k \
	poison_mid \
	quota_shrink \
	late \
	dr1_stall \
	dr1_race \
	dr2 \
	dr3 \
	dr4 \
	dr5 \
	dr8 \
	latency \
	sweep_latency \
	split_rate_func \
	split_rate_single \
	grant_rate_single \
	abort_policy \
	abort_second \
	halt_clear \
	abort_flush_slots \
	abort_late_reissue \
	abort_late_copy \
	live_change_rate \
	random_live \
	func_reset_egress \
	func_reset_stalled \
	func_reset_idle \
	reset_reissue \
	reset_null_beat \
	reset_null_twice \
	func_reset_64 \
	func_reset_first_cycle \
	drr_weights \
	poison_abort \
	func_reset_storm \
	abort_storm \
	reset_corners \
	reset_window \
	reserve_live \
	reserve_reissue \
	bank_bound \
	quota_below_read \
	flush_row \
	reset_holder \
	skid_ready_low \
	skid_reset \
	skid_reset_np \
	skid_quota_pair \
	skid_quota_lower \
	skid_abort \
	skid_np_full

TB_TESTS_LARGE := throughput throughput_mrrs128

TB_TESTS_SMALL := rptq_events

# Protection-information guard check. guard_lanes fails a block at every 8-byte lane of the
# output beat for both intervals. guard_intervals runs about 40 checked descriptors of 1 to 64
# blocks and the longest of each interval. guard_errors places poison, UR and CA inside checked
# blocks, in a PI field and in the block after a failing one (DR-49). guard_abort_reset aborts a
# stream and resets a function part way through checked descriptors. throughput_guard runs the
# throughput case twice with every descriptor checked, at 16 blocks of 520 bytes and at 4 of
# 4,104 (DR-48), each with 30,000 cycles of warm-up and 200,000 measured. latency_guard times
# checked descriptors (DR-47).
TB_TESTS_BOTH += \
	guard_lanes \
	guard_intervals \
	guard_escape \
	guard_errors \
	guard_abort_reset \
	guard_streams \
	guard_malformed \
	latency_guard

TB_TESTS_LARGE += throughput_guard

# Latency and quarantine at the ports. latency_shapes times the first beat of about 330
# descriptor shapes (1 byte to a bus beat and more, at offsets across the beat, single-read,
# multi-read and checked one-block descriptors), each alone at its stream's head with its last
# read held until the bytes ahead of it have left. sweep_cpl_latency times 12 probe reads in
# each of 8 rounds (12 small) while an abort sweep of 32 reads (20 small) and a function reset
# with 64 reads outstanding (16 small) run under a completion beat in every cycle.
# late_short_copy sends copies one DW short ahead of an expired read's late completions, cycles
# the tag pool, then holds a 32-byte read on every free tag before the last late completion
# comes, and runs 240 random descriptors (160 small) with a fifth of the first issues late
# behind a short copy. latency_late_first times descriptors whose first beat holds the bytes of
# the first read, which ends in the last host beat below an MRRS boundary, and of the next one,
# one completion a read: 155 shapes (large) and 126 (small), each with the first read's
# completion sent 150 cycles after the others and again in issue order, and 18 random unaligned
# descriptors with their completions last read first.
TB_TESTS_BOTH += \
	latency_shapes \
	sweep_cpl_latency \
	late_short_copy \
	latency_late_first

# Control at the ports. abort_reissue_wait aborts a stream while the reissue of its second read
# waits, once for the only NP credit and once for room in a skid that another function's two
# requests fill, about 14 timeouts each. policy_clamp writes every ranged shadow register of two
# functions and two streams below, at, inside and above its range, in full and with byte
# strobes, commits them, then halts a stream whose policy was written as 2. reset_write_desc
# sends one descriptor of a function per reset, from 7 cycles before the reset write's
# handshake to 12 after it, from 12 cycles before the end of a reset held open by the output to
# 3 after it, and around the enable write that follows, 45 resets in all. reset_traffic_asserts
# runs 40 rounds (large) or 60 (small) from a hardware reset, each resetting a function whose
# first reads hold the lowest tags while the other functions' traffic goes on, with a share of
# its reads dropped or slowed past their expiry.
TB_TESTS_BOTH += \
	abort_reissue_wait \
	policy_clamp \
	reset_write_desc \
	reset_traffic_asserts

# Saturated completion port. sweep_saturated takes a whole one-beat completion of a live read in
# every cycle of windows of a few thousand cycles (512-byte reads in four 128-byte completions on
# the large build, 64-byte reads from offset 32 in two 32-byte completions on the small one).
# Inside each window a stream with 128 or 136 reads outstanding (16 to 24 small) aborts on an
# expiry, another function with 64 reads outstanding is reset, a third stream's read expires and is
# reissued, and four probe reads of a fourth stream are timed against the latency target. Two
# rounds of about 17,000 cycles on the large build and three of 6,000 on the small one.
TB_TESTS_BOTH += sweep_saturated

# Completion floods at the ports. flood_reset_expiry keeps seven streams of two functions busy with
# aligned 4 KiB descriptors (64-byte reads from offset 32 on the small build), so that a one-beat
# completion is accepted in every cycle, at a tick of 128 cycles. Inside the flood a stream with
# 32 lost reads of 512 bytes (16 of 128 small) aborts on a 16 us expiry, a function with 64 reads
# outstanding is reset at once, a read of the aborting function is reissued about 300 cycles
# later, and probe reads of one bus beat are timed before the halt and during the sweep (after the
# sweep, reset and reissue on the small build, whose flood cannot absorb a probe's output pause).
# Descriptors stop 3,000 cycles after the reset write (2,000 small). flood_short_reads does the
# same with reads of one completion beat that each finish a read (128 bytes at MRRS 128, 32-byte
# descriptors on the small build), 32 lost reads (16 small), 64 reads at the reset (16 small) and a
# tick as long as the tag count. Each runs 9,000 to 12,000 cycles on the large build and about
# 5,000 on the small one.
TB_TESTS_BOTH += \
	flood_reset_expiry \
	flood_short_reads

# Completion floods. cpl_flood_orders takes a completion beat in nearly every cycle through 8 rounds
# of at least 12,000 cycles (large) or 14 of 3,500 (small). Its phases alternate runs of one read's
# one-beat completions with rotations over 8 to 32 reads, and feed one-completion reads, one-beat
# runs and multi-beat completions in changing shares. Each round has UR and CA at every completion
# in turn, poison, final completions first, first issues held until their reissue or their stream's
# abort, an abort and its HALT_CLEAR, a function reset, credit held on a few streams, bursts of held
# one-completion reads sent one a cycle, and five probe reads timed with every other stream's credit
# held, about 100,000 cycles (large) and 65,000 (small) in all.
TB_TESTS_BOTH += cpl_flood_orders

# Completion orders. latency_orders times descriptors of two to four reads at MRRS 128, 256 and
# 512, with first and last reads of 1 byte, inside one host beat, of one host beat and at offsets
# across it, some ending in the last read's first beat and some with reads split in two
# completions at 64 or 128 bytes, each alone at its stream's head in every order of its
# completions (about 1,500 orders, 100 to 150 cycles apart). It times the first beat and every
# later beat that waited for a read from the finish of the latest read whose bytes it holds.
TB_TESTS_BOTH += latency_orders

# Finishing trains. finish_trains holds the reads of 2 to every stream until all are requested,
# then sends their completions back to back, one completion beat a cycle, so that reads finish in
# consecutive cycles: one-beat reads aligned and unaligned, two or three reads of one stream
# together, reads in two one-beat completions grouped by read and interleaved, and reads of one
# and two output beats mixed. Six patterns of eight rounds and four short rounds (2 to 4 streams)
# each, the streams and orders drawn from the seed. It fails a read whose first beat left more than
# 16 cycles after its finish with no other read's beat on the output in between, and, in a clear
# round (last completion beat 10 or more cycles before the first output beat, so that no bank read
# meets a write), a read that waited at its head through an idle output cycle past 16 cycles after
# its finish. It prints each read's delay past max(finish + 16, previous output beat + 1) and the
# idle output cycles of every read, which fail the run in every round with +trains_strict.
TB_TESTS_BOTH += finish_trains

# Latency beside other streams. latency_neighbours times a one-beat read at its stream's head while
# a read of another stream, whose bytes all go into its descriptor's next read, finishes 6 cycles
# before to 12 after it: alone, among one-beat reads that take every remaining cycle of the
# completion port behind held heads of their streams, and among such reads of streams whose credit
# is used up. latency_no_credit runs the last sweep with streams that have had no credit since the
# reset.
TB_TESTS_BOTH += \
	latency_neighbours \
	latency_no_credit

# The formal configuration runs the main path end to end
TB_TESTS_FORMAL := smoke

# Seeds
TB_SEED_DEFAULT := 1
TB_SEED_random := 11
TB_SEED_random_init := 23
TB_SEED_reset := 5
TB_SEED_dr1_race := 7
TB_SEED_random_live := 31
TB_SEED_reserve_live := 41
TB_SEED_reset_traffic_asserts := 2
TB_SEED_cpl_flood_orders := 3

# Extra run-time arguments
TB_ARGS_random_init := +verilator+rand+reset+2 +verilator+seed+23
TB_ARGS_bank_bound := +perf=10000

# A fifth of the descriptors of the random, reset and storm tests are checked, with 5 % of
# their blocks damaged and 2 % escaped
TB_GUARD_MIX := +guard_share=0.2 +guard_damage=0.05 +guard_escape=0.02
TB_ARGS_random += $(TB_GUARD_MIX)
TB_ARGS_func_reset_storm += $(TB_GUARD_MIX)
TB_ARGS_abort_storm += $(TB_GUARD_MIX)
TB_ARGS_random_init += $(TB_GUARD_MIX)
TB_ARGS_reset += $(TB_GUARD_MIX)
TB_ARGS_random_live += $(TB_GUARD_MIX)

# Subset also run under the second simulator
TB_SIM2_TESTS := smoke random

# The second simulator runs the large build at about 200 cycles a second, too slow for
# random_live's 3,000 descriptors, so random_live runs there on the small build only
TB_SIM2_TESTS_SMALL := random_live

# Tests that start first, longest first, so that the run does not end on one of them. The rest
# follow in the order of the fragments. The order is that of their wall time, build and run, on
# two cores.
TESTS_FIRST := \
	unit_splitter \
	tb_sim2_random_small \
	tb_sim2_random_large \
	unit_release \
	unit_release_close \
	unit_check \
	unit_pools \
	tb_sim2_random_live_small \
	unit_splitter_small \
	unit_check_small \
	unit_release_close_small \
	unit_regs \
	unit_release_small \
	tb_quota_shrink_large \
	unit_pools_small \
	tb_random_live_large \
	tb_throughput_mrrs128_large \
	unit_pools_formal \
	tb_func_reset_storm_large \
	tb_throughput_large \
	unit_writer \
	unit_release_formal \
	unit_egress \
	unit_writer_small \
	unit_egress_small \
	unit_regs_small \
	tb_abort_storm_large \
	unit_splitter_formal
