Design review
=============

The plan was reviewed before any design work by reviewers who saw only the
requirements and the plan, and a second set of cases was raised later from a
reading of the plan. The protocol models then found further faults in the
plan (doc/protocol_models.rst). Each row gives the failing case, how bad it
is, the fix taken into the design, and the test or run that covers it. Where
the unit that needs the fix is not built yet, the rule is in the
specification (doc/architecture.rst), the case is in the test plan
(doc/verification.rst), and the row says so.

Tests are named by their bench and cocotb test: "bank" is dv/unit/bank,
"tagdir" dv/unit/tagdir, "remap" dv/unit/remap, "top" dv/top, "storage"
dv/unit/storage. All of these run in ``make test``, except the top entries
marked slow, which run with ``ZL2_SLOW=1``. Model checks run in
``make model``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A swap between stops five hops apart with a 4-line window moves 4 lines
       per 15 to 17 cycles, so the lock alone passes 300 cycles.
     - requirement missed
     - 16-line window each way, commit and broadcast overlapped with the
       drain, lock budget about 170 cycles at zero load.
     - top test_r1_farthest_pair in test_mig_latency (4 banks), a strict
       expected failure: the page and its partner are answered in up to 310
       cycles and other pages gain up to 36. The full build and 16 banks of
       64 KiB are in doc/known_issues.rst
   * - R2
     - A swap into a phantom frame of a warm bank needs a victim for up to 64
       incoming lines under the lock.
     - requirement missed
     - Presence vectors exchanged and ways reserved before the lock.
     - line mover bench swap_late_line_and_errors (a line gained after the
       scan is evicted at the partner); tag block bench reserve with a dirty
       shared victim; model check msg_presence. The lock time in a warm bank
       is not measured at the top
   * - R3
     - After unlock, 16 parked requests for the departed page go one by one
       through the OS home on one bank-to-bank credit.
     - requirement missed
     - Parked requests handed to the partner and replayed from a 16-entry
       handoff buffer.
     - top test_r3_sixteen_parked in test_mig_latency (with lane E the last
       of a wave is answered within 229 cycles; the entry reports XPASS, as
       for R1); line mover bench (every parked request replayed once);
       model check msg_swap covers the handoff order
   * - R4
     - 1024-entry remap tables exceed 3 percent of bank SRAM at 256 KiB and
       smaller banks.
     - requirement missed
     - REMAP_ENTRIES defaults to min(1024, BANK_BYTES/512).
     - storage test_storage_within_limit (full 0.93, migration 2.87, make pnr
       2.98 percent) and test_storage_sweep (every point within the limit,
       one proximity table per chip)
   * - R5
     - A tag array in two single-port halves is near 100 percent busy at one
       request per cycle.
     - requirement missed
     - Four set-interleaved sub-banks with a write buffer and read bypass.
     - bank back_to_back_hits (1.000 per cycle); top test_bank_throughput
       (slow). The 8-cycle measure during a swap is test_swap_latency in
       test_mig_latency, which with lane E passes at 4 banks (other pages
       gain at most 1 cycle, the page is served within 272 cycles)
   * - R6
     - Two banks homing each other's pages deadlock when MSHRs replay merged
       requests over the REQ lane.
     - deadlock
     - An MSHR sends only memory reads on REQ; merged requests travel inside
       the fill.
     - top test_two_home_banks; bank random_traffic_own_mshr; model check
       msg_cross
   * - R7
     - A second miss behind the first fill opens a second MSHR entry and
       installs a stale or duplicate line.
     - data corruption
     - Pending-miss record at the live bank, MISS then MERGE, late merges
       retried.
     - top test_second_miss_races_fill; model check msg_demand
   * - R8
     - A parity error read as an absent entry or a tag miss misplaces dirty
       data.
     - data corruption
     - The set is quarantined and requests to it get the error flag.
     - bank tag_parity; tagdir remap_errors and victim_without_address;
       remap parity and quarantine tests
   * - R9
     - A dirty line with an uncorrectable error, or an AXI-error fill, is
       returned later without a flag.
     - data corruption
     - Poison travels with the line, AXI-error fills are not installed. A
       poisoned line that a swap cannot place is written as it is and
       reported with cause 5, as a flush of it would be, because the memory
       write carries no poison.
     - bank ecc_errors and fill_errors; top test_axi_read_error; line mover
       bench swap_late_line_and_errors and tag block bench extraction with
       uncorrectable errors for the swap part; tagdir engine_evict_poisoned
       (fails before the fix: no report)
   * - R10
     - A page pinned away from home is homed again by a remap eviction.
     - requirement missed
     - Pin bit mirrored in the forward entry, pinned mappings never victims.
     - remap pin protection test; swap engine bench homing_swap; model
       check mig (mig_victim_plan shows the failure without the rule); top
       test_r10_pinned_not_homed (test_mig_tables) passes
   * - R11
     - A phantom frame reused after its counter entry left still holds a
       real page.
     - data corruption
     - Every chosen frame has its occupant read and is swapped normally.
     - swap engine bench random_moves (phantom frames offered by the bench's
       counter model and their occupants read); no top test reuses a phantom frame
       yet. The vacated phantom frame fault of this area is B5
   * - R12
     - Homing an inverse victim by sending its page home leaves the inverse
       set full.
     - livelock
     - The homing swap brings the frame's own page back.
     - remap full-set refusal names the victim; swap engine bench
       homing_swap; top test_r12_inverse_set_full (test_mig_tables_inverse_full,
       slow) passes
   * - R13
     - A dirty line evicted through one bridge and refilled through another
       reaches memory out of order.
     - data corruption
     - The bridge is chosen from the OS line address for every access.
     - top test_evict_and_reread and test_eviction_back_invalidate

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Merged requests in a fill buffer wait for a tracker entry while every
       entry waits for a fill from the same home, whose one fill credit the
       buffer holds.
     - deadlock
     - The line's tracker entry passes to each merged request in turn, and
       FILL_ACK returns the credit only when the fill buffer entry is empty.
     - bank fill_credit_deadlock; model check cases (cases_fill_plan shows
       the plan's deadlock)
   * - S2
     - A homing swap can need two frames of one bank, which the two-engine
       swap cannot do.
     - livelock
     - One-bank swap under a single permit, lines exchanged through a local
       buffer.
     - swap engine unit bench (dv/unit/mig, random_moves asserts that a
       one-bank swap ran); line mover bench (dv/unit/xfer, swap_one_bank).
       Lock time not measured at the top (doc/known_issues.rst)
   * - S3
     - Pending-miss records moved by a swap find the destination tracker
       full, and the line stream waits under the lock on REQ work.
     - deadlock
     - Moved records go to a record store beside the tracker, which demand
       never takes (Record store below). Reserving tracker entries beside
       the stream, the first fix, still hung when demand held the tracker.
     - model check cases (cases_record_plan shows the plan's failure); tag
       block bench engine_tracker_and_quarantine and
       engine_records_tracker_full; line mover bench swap_two_banks (records
       moved, store reservations back to zero)
   * - S4
     - Dropping a clean L2 line with a double-bit error loses a modified L1
       copy and leaves two owners.
     - data corruption
     - The line is evicted with back-invalidation, the owner's dirty data
       replaces it, and the request retries.
     - bank ecc_errors (sharer in S); bank ecc_error_with_dirty_owner
       (owner in E and in M); model check msg_demand (msg_dbe_plan shows the plan's
       failure)
   * - S5
     - Four concurrent swaps can share one ring link and pass the 300-cycle
       limit.
     - requirement missed
     - The arbiter refuses a permit for a pair whose path shares a directed
       link with a running swap.
     - arbiter unit bench (dv/unit/mig, shared_links: four swaps C0-C2 and
       C1-C3 at the full build, one granted)
   * - S6
     - A tag parity error at the destination during a committed swap leaves a
       dirty line behind, and the new bank refills it from memory.
     - data corruption
     - The partner's matching set is quarantined too, and frames with a
       quarantined set are never swapped.
     - line mover bench (dv/unit/xfer, swap_parity_quarantine,
       scan_quarantine_and_abort); model check msg_quarantine
       (msg_quarantine_local shows the failure without the rule). No
       top-level test injects the error during a swap

Found by the protocol models
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - P1
     - The write-buffer bypass taken at the tag read misses the write of the
       operation one stage ahead, so a read after a write sees the old state.
     - data corruption
     - Bypass into the decide stage from the write buffer and from the next
       stage's write, compared by set.
     - model check pipe (pipe_bypass_plan shows the plan's failure); bank
       back_to_back_hits and random_traffic

Found in the bank pipeline
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - B1
     - A bank sends MISS and MERGE for its own pages to itself through the
       stop bypass on its single bank-to-bank credit, so a burst of 16
       misses to pages at their own home gets 35 RETRY answers although
       every MSHR entry is free.
     - performance
     - A four-entry home queue in the tag block feeds the bank's own MSHR
       directly, beside the ingress slots, and takes no REQ credit. A
       request leaves its slot when it enters the queue and is answered with
       RETRY when the queue is full, so the lane rules still hold.
     - bank own_home_miss_burst (fails before the fix with 35 RETRYs)
   * - B2
     - A clean victim whose inverse entry fails parity is dropped from the
       eviction buffer with no snoop and no error logged, while two cores
       still hold it in S. The L2 no longer tracks a line an L1 keeps, and a
       later reader can be granted E beside them.
     - inclusion lost
     - The eviction entry is held with the line and its sharers until a clk
       reset and logged with cause 2. Requests that find it get the error
       flag, the inverse set is recorded so no frame of it is chosen as a
       victim again, and fills that find no possible victim or no free
       eviction entry are answered with the error flag, so nothing hangs.
       Since K2 below the entry frees once the loss is logged, and the
       quarantined inverse set keeps the line's requests answered with the
       error flag.
     - tagdir victim_with_sharers_without_address (fails before the fix);
       tagdir victim_without_address
   * - B3
     - The behavioural RAM models held read data until the next read, while
       the macros keep it for one cycle, so a unit that used read data late
       would pass every test and fail in silicon.
     - data corruption (latent)
     - The models return the word in the cycle after the read only and a
       word scrambled by a changing pattern after it. No unit was found to
       use read data late.
     - common test_common_ram (fails on the old models); a late use planted
       in a copy of the bridge's write buffer failed the bridge tests
   * - B4
     - Every data-macro input was driven by one gate through 120 pins
       (-4.2 ns at 2.5 ns before placement).
     - requirement missed (400 MHz)
     - A register stage per macro row, and the extra read cycle carried in
       a new stage F of the bank pipeline.
     - ``make synth-unit UNIT=zl2_data`` (+1,041.2 ps); bank
       zero_load_latency (7 cycles); test_latency by hand at 4 banks (11
       cycles for a local hit)
   * - B5
     - A swap into an empty phantom frame removes the source frame's inverse
       entry, so the vacated frame reads as still holding the page that
       left, and a request that names it is served there as a miss.
     - data corruption
     - An inverse change to no occupant gives a non-phantom frame an entry
       naming its own page, which every lookup reads as empty, so a request
       that names the frame is stale. Only a phantom frame's entry is
       removed. The empty entry takes a way like any other, and a homing
       swap of it brings the frame's own page back.
     - remap empty_frame and random_traffic, mig empty_frames, pins and
       random_moves (all fail on the old RTL), model mig_empty_plan (must
       fail); top test_mig_pins, test_mig_corners, test_mig_resets,
       test_mig_tables and test_mig_random, which
       failed on it, now pass

Found in synthesis and in the ring bench
----------------------------------------

These cases came up after the RTL was written, the first from the unit
synthesis and the second from a reading of the bypass. Both changed the ring
stop, so they are held to the same standard as the rows above.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - The injection ready of a stop came out of the arbitration over every
       lane of the stop, so a request valid from one endpoint reached the
       response ready of another through about 30 cells (672 ps short of
       2.5 ns in the unit synthesis).
     - requirement missed (400 MHz)
     - Two-entry injection queue per lane and endpoint, whose ready is its
       own room. Bypass heads eject straight from the queue, so the local
       read hit keeps its latency, and a ring flit gains one cycle.
     - ring, every test (the bench models the queues); make synth (ring),
       where no path runs from a valid to a ready any more
   * - T2
     - A bypass flit waited without bound when both ring directions ejected
       to its endpoint in every cycle, because it may only use an ejection
       slot that no ring flit takes.
     - hang
     - After STARVE_CYCLES the stop marks a slot in each direction, which
       comes home empty and frees an ejection slot, once per trip while
       heads wait.
     - ring test_bypass_starvation (fails on the previous stop: no bypass
       flit delivered during the flood)

Faults closed from the known-issues list
----------------------------------------

These weaknesses were found after the RTL was written and stood in
doc/known_issues.rst until the test named here passed on the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - K1
     - Two error events of one bank in one cycle (a tag parity error at
       stage C and an uncorrectable data error at stage F, or a tag and a
       remap parity error) reached the error log and IRQ_STATUS as one
       event, so the second cause was lost.
     - error lost
     - The bank's error port carries the first event and a cause mask and
       count of all of them. ERR_INFO gains MULTIPLE and a count of the
       errors since the last clear, and zl2_tagdir takes a second input for
       the events of a second issue lane.
     - bank two_errors_one_cycle, csr test_two_events_of_one_bank, top
       test_irq_causes (MULTIPLE and count after two errors)
   * - K2
     - A victim whose inverse entry failed parity kept its eviction entry
       until a clk reset. With eight such victims every fill that needed an
       eviction was answered with the error flag.
     - resource leak
     - The victim is logged as lost (cause 0, cache address) and its entry
       frees at once. The quarantined inverse set keeps every request to the
       line answered with the error flag.
     - bank lost_victims_free_their_entries (ten such victims at four banks
       of 64 KiB), tagdir victim_with_sharers_without_address and
       victim_without_address
   * - K3
     - A read that hit a dirty line and then found an uncorrectable error
       left its core in the directory as owner, so a later clean or removal
       snooped a core that held nothing.
     - wrong state after an error
     - The repair pass that poisons the line clears the reader's sharer and
       owner bits, and a read of a poisoned line no longer adds its core.
       The reference model fails any snoop to a core whose last answer for
       the line carried the error flag.
     - top test_error_answer_directory and test_poisoned, bank by_address
       (poisoned lines)
   * - K4
     - A maintenance command refused for a full eviction buffer, forward
       queue or park buffer was offered again at every free scheduler slot,
       and could starve the slots behind it.
     - starvation
     - The local slot backs off for 15 cycles after a refusal, or until a
       tracker entry retires or an eviction entry frees.
     - bank full_eviction_buffer (45 passes in 800 cycles with the eviction
       buffer held full, 200 before)
   * - K5
     - A swap that took the page away between the probe passes of a command
       by set and way and its last pass ended the command with FOUND clear,
       although the line existed in the partner frame.
     - wrong outcome
     - The last pass that finds its frame stale is forwarded as a command by
       address and acts on the line where the swap put it. Probes that run
       while the frame is locked are covered by K9.
     - top test_setway_across_swap
   * - K6
     - A second clean line with a double-bit error found while a repair
       waited was answered with the error flag and never repaired, and a
       clean that found an error in a dirty line then reported POISONED for
       a line that stayed dirty and unpoisoned.
     - error not repaired, wrong report
     - A four-entry repair queue, with demand reads and clean copies held
       at stage C until it has an entry for them.
     - bank repairs_queued (fails on the single register with an error flag
       on the clean line)
   * - K7
     - A swap that extracted a line already poisoned, with its check bits
       still bad, logged a new uncorrectable error and counted it again.
     - false error report
     - A poisoned line is not a new error. An extraction or exchange of it
       answers poison with uncorrectable clear, logs nothing and counts
       nothing, and the line moves with its poison bit.
     - tagdir engine_extract_poisoned, data lane_e_poisoned_not_counted
   * - K8
     - Two clean lines extracted with uncorrectable errors back to back: the
       second overwrote the engine's single repair register, and a repair
       pass that had to retry sent a retry answer to the mover for an
       operation already answered.
     - error not repaired, protocol error
     - A repair backlog in the engine, and no answer for a retried repair
       pass.
     - tagdir lanes_clean_errors_back_to_back (seed SEED+30 gave "answer for
       an engine operation never taken" before the fix)
   * - K9
     - The probe passes of a command by set and way did not wait for a
       locked frame. A swap could take the line out of the way before the
       frame probe, or change the tables before it read the inverse entry,
       and the command ended with FOUND clear although the line was in the
       partner frame.
     - wrong outcome
     - Each probe reports the locks over its set, whether the mover holds
       its way and whether the locked frame still has a line in the set. A
       way of a locked frame sends the last pass after the page leaving that
       frame, which parks or is forwarded like any request to it.
     - top test_setway_during_lock (at seed 86 the first round ended DONE
       with FOUND clear before the fix), tagdir
       setway_probe_in_locked_frame

Second issue lane
-----------------

The change that gives the line mover its own issue lane in every bank
(doc/architecture.rst, Bank pipeline, Line mover and Budgets) was reviewed
in the same way, from the requirements, the plan of the change and the
architecture. Rows that name a test not yet run say so.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - L1
     - A one-bank swap of two full frames needs four lane-E picks per line
       index (two extractions, two installs), 256 in all, so the unlock
       comes at about 270 cycles and the 16th replay at the 50 percent load
       at about 325.
     - requirement missed
     - EOP_EXCHANGE extracts a line and installs the carried line into the
       vacated way in one pass, so a line index costs three operations, and
       a one-bank swap has its own row in the lock budget. That row still
       shows 376 cycles at the test load with the worst drain, because the
       engine port takes one operation a cycle, so the case is not closed.
     - tagdir engine_exchange (an exchange over a present line and into a
       given way, data through the lane-E port); top
       test_one_bank_sixteen_parked (test_mig_latency, 4 banks), a one-bank
       homing swap with 20 requests held at the test load, is a strict
       expected failure: the page is answered in up to 314 cycles (3 of 108
       requests over 300)
   * - L2
     - A two-bank swap at the full build's farthest pair is about 208 cycles
       at zero load and about 305 at the test load in the worst case: a
       drain that snoops a dirty owner five hops away, tracker reservations
       serialized before the stream, and an unlock that waits for the write
       acks of the swap's evictions.
     - requirement missed
     - Each bank streams from its own drain, partner-record reservations
       run beside the stream, the unlock does not wait for eviction acks,
       and the initiator extracts the even line indexes and the partner the
       odd ones, each taking the other's lines by exchange, 96 operations
       per bank. The phase table in Budgets gives 211 cycles at zero load
       and 291 at the test load, 269 with the oldest-fit pick that lane E
       now uses (Oldest-fit pick).
     - top test_r1_farthest_pair and test_swap_latency at 4 banks
       (test_mig_latency) answer the page within 310 and 281 cycles, and
       other pages gain up to 36 and 23 cycles, so both are strict expected
       failures. The full build's entries
       (test_mig_latency_long[full-...], slow) are listed in
       doc/known_issues.rst
   * - L3
     - A lane-E install picked at t writes sub-bank 1 at D, and a demand
       read of sub-bank 1 picked at t+1 reaches the same single-port macro
       in the same cycle, so one access is lost. A demand fill against a
       later lane-E extraction fails the same way.
     - data corruption
     - Each lane's pick masks the data sub-bank that the other lane's
       operation at B may write, and lane E picks nothing in a cycle in
       which that held back demand, so demand waits at most one cycle.
     - tagdir lanes_random (demand traffic beside a stream of extractions
       and installs of a locked frame, both lanes picking in one cycle,
       every line checked against the model), lanes_same_set (fills choose
       victims in the sets where lane E extracts, reserves and installs);
       data both_lanes_random; the
       properties a_sub_banks_differ (zl2_data_checker), a_data_subbanks and
       a_demand_waits_once (zl2_tagdir_checker)
   * - L4
     - A reservation evicts another page's line, which a core then misses
       on, and closed-loop L1 models let a parked request shift a core's
       later requests, so the request-by-request comparison pairs requests
       that met different traffic.
     - unsound test
     - Open-loop per-core schedules with the page's requests limited apart
       from the others. The 8-cycle bound applies to requests that take the
       same path in both passes, and requests to lines that the swap
       evicted are counted and reported separately.
     - top test_swap_latency and the other entries of test_mig_latency,
       with open-loop schedules: the passes without the swap agree cycle
       for cycle, and requests to evicted lines are counted apart (none at
       ZL2_SEED 25)
   * - L5
     - Lane E holds shared buffers without limit, so eight reservations
       that evict dirty victims fill the eviction buffer and a demand fill
       waits about 11 cycles. An extraction whose uncorrectable-error report
       meets a demand report at F is retried after it has invalidated its
       line, and the dirty line is lost.
     - requirement missed; data corruption
     - Lane E holds at most two eviction entries and two reserved tracker
       entries, and is answered retry past them. Its answers are never
       retried after C, and its error events wait in a holding register
       for a free cycle of the error port.
     - tagdir lanes_errors_same_cycle (uncorrectable extractions beside
       demand errors and a busy error port, every event logged once) and
       engine_tracker_and_quarantine (a reservation past the tracker quota
       waits, demand is served), lanes_evict_quota (eight evicting
       reservations with the write acks held take two entries and a demand
       fill is served beside them); the property a_lane_e_ev_quota. The
       tag write buffer is filled in lanes_write_buffer_full, where lane E
       waits for room and the properties a_wbuf_room and a_wbuf_room_lane_e
       hold

Oldest-fit pick
---------------

The change that lets lane E take any queued engine operation that fits
(doc/architecture.rst, Picking the two lanes) and moves the busy-ways
register into the tag pipeline was reviewed from the requirements and a
description of the change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - E1
     - A queue entry is reused while an older entry still has a hold bit
       for its last occupant. Two entries of one line index could then hold
       each other and never leave.
     - hang
     - None needed. A push clears the column of the new entry in both the
       age bits and the hold bits of every other entry. The description
       under review named only the age bits.
     - model check equeue (the oldest entry is never held, age bits follow
       the push order) and its plan case equeue_stale_plan, which keeps the
       stale bits and fails; the property a_queue_oldest_free
   * - E2
     - The oldest-fit pick alone leaves the one-bank swap of two full frames
       at about 333 cycles at the test load, because the engine port still
       takes one operation a cycle.
     - requirement missed
     - The second engine operation a cycle is built as installs in lane D
       with a second mover port (doc/architecture.rst, Installs in lane D,
       reviewed below as D1 to D5).
     - top test_mig_latency, one_bank_sixteen_parked and
       one_bank_full_frames at 4 banks (strict expected failures)
   * - E3
     - The pipe registers the busy ways but adds only a command that makes
       a way busy, so a way freed in the stage B cycle shows busy at C.
     - none
     - None needed. The tracker's register did the same, because its
       lookup read the entries before the command took effect, and a busy
       way only steers the victim choice. No request waits on a busy way.
     - tagdir and bank benches unchanged and passing
   * - E4
     - Lane E can now answer a younger operation first. A frame-wide
       operation that passes a line operation, or an answer matched by
       position, would lose data.
     - data loss
     - Every answer carries its operation's kind and identity, which the
       mover decodes. Lock and unlock are not engine operations. Tracker
       reservations and releases, whose effect is not bound to a set, are
       barriers like replays, so nothing passes them and they pass nothing.
     - tagdir lanes_oldest_fit; properties a_queue_lane_e_order and
       a_queue_replay_oldest; model check equeue and its plan case
       equeue_index_plan
   * - E5
     - The one lost cycle in ten is not derived.
     - missed bound if short
     - At the planning load of 0.6, lane E is stopped by lane D's stage B
       writes (about 0.6 x 1/4 x 0.3, the writing share of demand), its
       own stage B write (about 1/4 of the cycles after an install or
       exchange in the same sub-bank), and a queue whose entries all meet
       lane D's sub-bank or wait on an older entry. These add up to about
       one cycle in ten. The figure is a plan and is checked by the latency
       entries, not derived from them.
     - top test_mig_latency at 4 banks
   * - E6
     - Lane E's choice among the queued entries was made after the demand
       pick, so its tag read address (``tag_le_rd_set``) came 243.2 ps past
       the cycle in ``make synth-unit UNIT=zl2_tagdir_pipe``.
     - timing
     - The choice is made from flops for each of the five outcomes of the
       demand pick, which only selects one. Stage B reads the picked
       entry's wide fields through a registered select, the demand pick
       that selects the choice is the source order without the write
       buffer, array and scrub checks, and whether an entry's frame has
       drained is registered. The lane-E tag read address then met the
       clock, and the worst path of the unit is the eviction allocation tag
       at +38.8 ps.
     - ``make synth-unit UNIT=zl2_tagdir_pipe``; tagdir property
       a_queue_clear_current

Identity ports
--------------

The change that turns the bank, cluster and stop numbers from parameters
into input ports tied to constants in zl2_top (doc/architecture.rst, Builds
and parameters) was reviewed from the requirements and a description of the
change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - With one cluster, CLUSTER_W = log2(NUM_BANKS/2) is zero, and a port
       declared [CLUSTER_W-1:0] becomes [-1:0].
     - lint of a shipped build
     - No fix needed. zl2_defs.vh already clamps BANK_W and CLUSTER_W to at
       least one bit, and the smallest shipped build (make pnr) has four
       banks in two clusters, so cluster_id is one bit wide there.
     - ``make lint`` (all four builds)
   * - S2
     - In a flattened run of the whole top, the identity ports are gone and
       the false path would name no object.
     - none
     - The false path is set only where the ports exist (``get_ports
       -quiet`` and a guard in syn/synth_unit.sh, syn/time_stages.sh and the
       make pnr SDC). make synth keeps the banks, agents and stops as black
       boxes at the top, and make pnr lays out units alone, so neither
       flattens the ties into 16 different banks.
     - ``make synth-unit UNIT=zl2_bank_ingress``
   * - S3
     - A port that moves after reset, or two banks tied to one number, would
       pass every checker, since the checkers compare against the same port.
     - none
     - Each bound checker that takes an identity port asserts it known and
       stable out of reset (a_bank_id_static, a_cluster_id_static,
       a_stop_id_static). The numbers are distinct by construction, because
       each is the index of its own generate loop in zl2_top.
     - tagdir, agent and ring unit benches; every top-level test
   * - S4
     - A routing mask computed from stop_id with a modulo by NUM_STOPS would
       put a divider on a signal.
     - none
     - No fix needed. ccw_stop_mask compares the stop index with stop_id
       and subtracts, with no modulo or divide. Its output is a static
       mask, and only the selection by a flit's destination stop is timed,
       as before.
     - ring unit bench (every stop of the 4, 8 and 16-bank rings)


Installs in lane D
------------------

The design that lets lane D take an engine install in a cycle without
demand and gives the mover a second port (doc/architecture.rst, Installs in
lane D) was reviewed from the requirements and a description of the change,
before it was built.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - D1
     - A frame keeps a pending-miss record for the whole stream, so every
       extraction needs the shared ports and a cycle in which lane D picks
       nothing. Installs picked in lane D take those cycles, and the
       extractions would need about 123 idle cycles instead of 64, a
       stream of about 308 cycles.
     - requirement missed
     - Lane D takes an install only when the oldest ready engine entry
       needs no shared port. Otherwise lane D stays empty and lane E takes
       that entry. The engine queue model then showed that an install in
       the oldest entry's sub-bank keeps that entry out of lane E too, so
       the install must be the oldest entry or lie in another sub-bank.
     - model check equeue_lanes (a cycle without demand takes the oldest
       entry) and its plan cases equeue_lanes_ports_plan and
       equeue_lanes_sub_plan, which fail it; tag block bench,
       lanes_install_sub_bank_and_ports
   * - D2
     - Engine writes at B in two sub-banks mask a fill and an ingress slot.
       The slot then loses lane D to the fill and meets lane E's next write
       at B, so it waits two cycles in one pass. The same can happen today
       with a demand write and a lane-E write at B.
     - requirement missed
     - Both engine picks leave out the data sub-bank of every demand
       source that is offered and not picked in the cycle.
     - not built, because the fix failed make synth-unit
       UNIT=zl2_tagdir_pipe (doc/known_issues.rst, two lost cycles in one
       pass)
   * - D3
     - The homing swap's stream of about 80 cycles does not follow from the
       rates, because lane D can take at most 0.4 installs a cycle. It is
       about 101 cycles, and the last answer and unlock take 16 cycles as
       measured, not 10.
     - requirement missed if short
     - Budgets restated, about 227 cycles of lock and replay for the homing
       swap at the test load.
     - top test_mig_latency, one_bank_sixteen_parked at 4 banks (lock
       phases)
   * - D4
     - A request that still waits for its agent's credits when the lock is
       set parks, and its earlier wait adds to the lock. With the worst
       drain that is about 304 cycles for the homing swap and about 350 for
       two full frames.
     - requirement missed
     - Open. Only replaying a parked request once its own line has moved
       would bound it. Budgets states the miss.
     - top test_mig_latency, one_bank_sixteen_parked and
       one_bank_full_frames at 4 banks (strict expected failures)
   * - D5
     - The second port is ready only with two free entries. A first port
       that keeps the queue one short of full shuts installs out.
     - none on its own
     - The install at the window head goes on the first port when the
       second is not ready.
     - line mover bench, swap_one_bank_second_port_never_ready

Stream from the lock
--------------------

The change that starts each bank's stream eight cycles after its lock, with
the pipeline retrying the extraction of a line still in flight, and holds
the commits until both frames report xf_drained (doc/architecture.rst,
Migration, Bank pipeline and Line mover), was reviewed from the
requirements and a description of the change, together with the new
replay priority of Picking the two lanes (W3).

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - W1
     - A partner line that finds no place before the commit is evicted, and
       its write is addressed through the inverse table, which still names
       the page that is leaving, so the line overwrites the other page in
       memory.
     - data loss
     - None needed. The mover already gives the OS address with every line
       it evicts (EOP_EVICT, a carried line without a place, the repair
       pass), because lines already landed before the commits under the
       old order too. Demand victim choice skips every line of a locked
       frame, and a set and way command on a locked frame's way parks
       (Maintenance).
     - xfer swap_late_line_and_errors, in which a line without a place is
       evicted and checked by OS address and data, and top
       test_mig_latency at 4 banks
   * - W2
     - A fill for a record that has already left with its line reaches the
       old bank, whose frame is locked, and the record is no longer there.
     - hang if dropped
     - None needed. A fill for a locked frame is answered FILL_NACK and the
       MSHR retries after a fresh forward lookup, as before the change. It
       is accepted only after the unlock, at the bank that then holds both
       the page and the record. The number of refused fills does not
       change, because the lock is no longer than before.
     - top test_mig_latency at 4 banks (every answer checked against the
       model)
   * - W3
     - With the replay's wait counted from the unlock, all 16 replays have
       waited long enough at once and go ahead of a ready ingress slot in
       16 cycles in a row, so one request loses 16 cycles. Restarting the
       wait at every replay instead lets the last replay wait 16 x 9
       cycles with a slot ready in every cycle.
     - missed bound
     - The wait starts over at every replay, REPLAY_WAIT_MAX is 4, so at
       most one replay in five cycles goes ahead of a ready slot, and 16
       replays take at most 80 cycles when the slots never leave a cycle.
       Fills, tracker passes and repairs still rank above both, so the
       80 cycles hold only against the slots, which the specification now
       says.
     - property a_replay_forced_spacing (zl2_replay_checker, bound in the
       tagdir and bank benches), top test_mig_latency at 4 banks
   * - W4
     - The argument that no record changes between the settle and the drain
       is wrong once the stream runs in that time, because installs bring
       in the partner's records.
     - none
     - The specification now says that after the settle only the stream
       changes the records, and that nothing reads the settle count later.
     - xfer two-bank swaps, which compare the count at the end of XF_LOCK
       with the frame's records before any line moves

Ordered wake of waiting requests
--------------------------------

The change that sends the requests of one line through stage C in arrival
order and serves a full tracker's waiters by ticket (doc/architecture.rst,
Waiting requests) was reviewed from a description of the change.

Record store
------------

The change that puts the pending-miss records a swap brings in into a
record store beside the tracker, instead of reserved tracker entries
(doc/architecture.rst, MSHR and pending-miss records, Line mover, Shared
structures and Budgets), was reviewed from the requirements and a
description of the change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - A maintenance command at the head of the tracker queue is sent back
       for a full park buffer while its frame is locked. It kept its
       ticket, so no other slot of the bank was offered until the unlock,
       and requests to other pages of the swapping bank gained a lock
       time. A full eviction buffer or forward queue held the bank the
       same way.
     - bound not met
     - Only a send-back for a full tracker keeps the head's ticket. Every
       other outcome passes the ticket on, and the request takes a new one
       if it later finds the tracker full.
     - No test reaches a refused maintenance command at the head.
       a_tracker_queue_order (zl2_bank_checker) models the queue with the
       turn ended on every outcome but a full tracker, and bank
       full_tracker_turns fills the queue
   * - P1
     - The partner waited for an empty store at XF_LOCK, which comes after
       the initiator's MIG_LOCK, so a partner store still draining an
       earlier swap's 16 records (about 160 cycles at five hops) kept the
       initiator's frame locked and its parked requests waiting past the
       300-cycle limit.
     - bound not met
     - XF_RESERVE ends only with an empty store. Both banks reserve before
       the initiator locks, and nothing fills a store between its
       reservations and its stream, so no bank waits under a lock. XF_LOCK
       keeps the check only as a guard.
     - line mover bench reserve_waits_for_record_store (the partner's store
       held for 400 cycles, its XF_RESERVE waits, it never locks meanwhile
       and the swap ends with every line moved)
   * - P2
     - A fill that trades with a demand record leaves the store as full as
       before, and a demand miss could take each entry that retired before
       the drain did, so under a burst of misses the store never emptied and
       the wait for it had no end.
     - unbounded wait
     - The drain takes the highest free entry beside any command that
       writes neither its entry nor its slot, and when one entry is free and
       a record waits, demand sees none. The store then empties as entries
       retire, whatever demand asks for. The wait still has no cycle bound
       of its own, and comes before the lock (P1).
     - properties a_store_drains, a_drain_target and a_drain_kept
       (zl2_tracker_checker); tagdir
       engine_records_tracker_full, in which three of four fills trade
       with demand records and every request is answered. The wait is
       listed in doc/known_issues.rst
   * - P3
     - The drain moved a locked frame's records into free tracker entries,
       where their refused fills held them for the whole lock, so demand to
       other pages of the bank lost those entries, against the budget that
       demand keeps all 16.
     - bound not met
     - Records of a locked frame never drain. They leave the store under
       the lock only through a command on their own slot, and drain after
       the unlock like any open miss.
     - tagdir engine_records_stay_under_lock (records installed under a
       lock take no tracker entry and drain after the unlock); property
       a_store_locked_kept (zl2_tracker_checker)

