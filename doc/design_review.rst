Design review
=============

Every review is done by reviewers who see only the requirements and the
plan or change under review. A fault counts only when the reviewer shows it
by a concrete case, such as a sequence of requests, a load or a timing path.
The protocol models found some further faults in the plan (Protocol
models). Each table below keeps one review. A row gives the failing case,
its severity, the fix or the reason why none is needed, and the test or run
that covers it.

Tests are named by bench and cocotb test. The benches are "bank"
(dv/unit/bank), "tagdir" (dv/unit/tagdir), "data" (dv/unit/data), "remap"
(dv/unit/remap), "mig" and "arb" (dv/unit/mig), "xfer" (dv/unit/xfer),
"ring" (dv/unit/ring), "csr" (dv/unit/csr), "common" (dv/unit/common),
"storage" (dv/unit/storage) and "top" (dv/top, with the pytest entry in
parentheses). A model check is a rumur model or plan case of ``make
model``. A property is an assertion of a bound checker in dv/sva. The
entries that fail on a missed target are listed in Known issues (Failing
tests). A test still to be written is marked as planned.

The ids S1 to S4 and P1 occur in two tables, so they are cited together
with the title of their table.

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
     - A swap between stops five hops apart with a 4-line window moves 4
       lines per 15 to 17 cycles, so the lock alone passes 300 cycles.
     - requirement missed
     - A 16-line window each way, and commit and broadcast overlapped with
       the drain.
     - top test_r1_farthest_pair (test_mig_latency, and
       test_mig_latency_long at the migration build, the full build and 16
       banks), expected failure
   * - R2
     - A swap into a phantom frame of a warm bank needs a victim for up to
       64 incoming lines under the lock.
     - requirement missed
     - Presence vectors are exchanged and ways reserved before the lock.
     - xfer swap_late_line_and_errors, tagdir engine_reserve, model check
       msg_presence, top test_r2_warm_phantom_lock (test_review_r2_warm_lock)
   * - R3
     - After the unlock, 16 parked requests for the departed page go one by
       one through the OS home on one bank-to-bank credit.
     - requirement missed
     - Parked requests are handed to the partner and replayed from a
       16-entry handoff buffer.
     - top test_r3_sixteen_parked (test_mig_latency), expected failure,
       xfer swap_two_banks, model check msg_swap
   * - R4
     - Remap tables of 1,024 entries exceed 3 percent of the bank SRAM at
       256 KiB and smaller banks.
     - requirement missed
     - REMAP_ENTRIES defaults to min(1024, BANK_BYTES/512).
     - storage test_storage_within_limit and test_storage_sweep
   * - R5
     - A tag array in two single-port halves is nearly always busy at one
       request per cycle.
     - requirement missed
     - Four set-interleaved sub-banks with a write buffer and a read
       bypass.
     - bank back_to_back_hits, top test_bank_throughput
       (test_top_bank_throughput), and for the 8-cycle bound during a swap
       top test_swap_latency (test_mig_latency)
   * - R6
     - Two banks that home each other's pages deadlock when the MSHRs
       replay merged requests over the REQ lane.
     - deadlock
     - An MSHR sends only memory reads on REQ, and merged requests travel
       inside the fill.
     - top test_two_home_banks, bank random_traffic_own_mshr, model check
       msg_cross
   * - R7
     - A second miss behind the first fill opens a second MSHR entry and
       installs a stale or duplicate line.
     - data corruption
     - A pending-miss record at the live bank, MISS then MERGE, and late
       merges retried.
     - top test_second_miss_races_fill, model check msg_demand
   * - R8
     - A parity error read as an absent entry or a tag miss misplaces
       dirty data.
     - data corruption
     - The set is quarantined and requests to it get the error flag.
     - bank tag_parity, tagdir remap_errors and victim_without_address,
       remap parity_quarantine
   * - R9
     - A dirty line with an uncorrectable error, or a fill with an AXI
       error, is returned later without a flag.
     - data corruption
     - Poison travels with the line and fills with an AXI error are not
       installed. A poisoned line that a swap cannot place is written as it
       is and reported with cause 5, because the memory write carries no
       poison.
     - bank ecc_errors and fill_errors, top test_axi_read_error, xfer
       swap_late_line_and_errors, tagdir engine_extract_errors and
       engine_evict_poisoned
   * - R10
     - A page pinned away from home is sent home again by a remap
       eviction.
     - requirement missed
     - The pin bit is mirrored in the forward entry, and pinned mappings
       are never victims.
     - remap pin_and_full_set and homing_victims_skip_pinned_pages, mig
       homing_swap, model check mig (plan case mig_victim_plan), top
       test_r10_pinned_not_homed (test_mig_tables)
   * - R11
     - A phantom frame reused after its counter entry left still holds a
       real page.
     - data corruption
     - The occupant of every chosen frame is read and swapped normally.
     - mig random_moves, top test_r11_phantom_frame_reused
       (test_review_r11_phantom_reused). The related fault of a vacated
       phantom frame is B5.
   * - R12
     - Homing an inverse victim by sending its page home leaves the
       inverse set full.
     - livelock
     - The homing swap brings the frame's own page back.
     - remap pin_and_full_set, mig homing_swap, top
       test_r12_inverse_set_full (test_mig_tables_inverse_full)
   * - R13
     - A dirty line evicted through one bridge and refilled through the
       other reaches memory out of order.
     - data corruption
     - The bridge is chosen from the OS line address for every access.
     - top test_evict_and_reread and test_eviction_back_invalidate

Second review
-------------

This set of cases was raised later from a reading of the plan.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - Merged requests in a fill buffer wait for a tracker entry while
       every entry waits for a fill from the same home, whose one fill
       credit the buffer holds.
     - deadlock
     - The line's tracker entry passes to each merged request in turn, and
       FILL_ACK returns the credit only when the fill buffer entry is
       empty.
     - bank fill_credit_deadlock, model check cases (plan case
       cases_fill_plan)
   * - S2
     - A homing swap can need two frames of one bank, which the two-engine
       swap cannot do.
     - livelock
     - A one-bank swap under a single permit, with lines exchanged through
       a local buffer.
     - mig random_moves, xfer swap_one_bank, top
       test_one_bank_sixteen_parked and test_one_bank_full_frames
       (test_mig_latency), expected failures
   * - S3
     - Pending-miss records moved by a swap find the destination tracker
       full, and the line stream waits under the lock for REQ work.
     - deadlock
     - Moved records go to a record store beside the tracker, which demand
       never takes (Record store). Tracker entries reserved beside the
       stream, the first fix, still hung when demand held the tracker.
     - model check cases (plan case cases_record_plan), tagdir
       engine_tracker_and_quarantine and engine_records_tracker_full, xfer
       swap_two_banks, top test_swap_records_meet_full_tracker
       (test_hazard_full_tracker)
   * - S4
     - Dropping a clean L2 line with a double-bit error loses a modified L1
       copy and leaves two owners.
     - data corruption
     - The line is evicted with back-invalidation, the owner's dirty data
       replaces it, and the request retries.
     - bank ecc_errors and ecc_error_with_dirty_owner, model check
       msg_demand (plan case msg_dbe_plan)
   * - S5
     - Four swaps at once can share one ring link and pass the 300-cycle
       limit.
     - requirement missed
     - The arbiter refuses a permit for a pair whose path shares a directed
       link with a running swap.
     - arb shared_links
   * - S6
     - A tag parity error at the destination during a committed swap
       leaves a dirty line behind, and the new bank refills it from memory.
     - data corruption
     - The partner's matching set is quarantined too, and frames with a
       quarantined set are never swapped.
     - xfer swap_parity_quarantine and scan_quarantine_and_abort, model
       check msg_quarantine (plan case msg_quarantine_local), top
       test_tag_parity_source and test_directory_parity_partner
       (test_swap_parity)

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
     - The write-buffer bypass taken at the tag read misses the write of
       the operation one stage ahead, so a read after a write sees the old
       state.
     - data corruption
     - A bypass into the decide stage from the write buffer and from the
       next stage's write, compared by set.
     - model check pipe (plan case pipe_bypass_plan), bank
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
       misses to its own pages is answered with RETRY although every MSHR
       entry is free.
     - performance
     - A four-entry home queue in the tag block feeds the bank's own MSHR
       beside the ingress slots and takes no REQ credit. A request that
       finds the queue full is answered with RETRY.
     - bank own_home_miss_burst
   * - B2
     - A clean victim whose inverse entry fails parity is dropped from the
       eviction buffer with no snoop and no log while two cores still hold
       it in S, so a later reader can be granted E beside them.
     - inclusion lost
     - The line is logged, its inverse set is quarantined and requests to
       it get the error flag. Since K2 the eviction entry frees once the
       loss is logged.
     - tagdir victim_with_sharers_without_address and
       victim_without_address
   * - B3
     - The RAM models held read data until the next read, while the macros
       keep it for one cycle, so a unit that used read data late would pass
       every test and fail in silicon.
     - data corruption (latent)
     - The models give the word in the cycle after the read only, and a
       changing pattern after it.
     - common test_common_ram_sp and test_common_ram_1r1w
   * - B4
     - Every data-macro input was driven by one gate through 120 pins,
       far past the 2.5 ns clock.
     - requirement missed (400 MHz)
     - A register stage per macro row, and the extra read cycle carried in
       a new stage F of the bank pipeline.
     - ``make synth-unit UNIT=zl2_data``, bank zero_load_latency, top
       test_latency
   * - B5
     - A swap into an empty phantom frame removes the source frame's
       inverse entry, so the vacated frame still reads as holding the page
       that left, and a request that names it is served there as a miss.
     - data corruption
     - An inverse change to no occupant gives a non-phantom frame an entry
       that names its own page and reads as empty, so a request that names
       the frame is stale. Only a phantom frame's entry is removed.
     - remap empty_frame and random_traffic, mig empty_frames, pins and
       random_moves, model check mig (plan case mig_empty_plan), top
       test_mig_pins, test_mig_corners, test_mig_resets, test_mig_tables
       and test_mig_random

Found in synthesis and in the ring bench
----------------------------------------

Both cases changed the ring stop after the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - T1
     - The injection ready of a stop came from the arbitration over every
       lane of the stop, so a valid from one endpoint reached the ready of
       another through about 30 cells, past the 2.5 ns clock.
     - requirement missed (400 MHz)
     - A two-entry injection queue per lane and endpoint, whose ready is
       its own room. Bypass heads eject straight from the queue.
     - ring test_ring (every test), ``make synth`` (ring)
   * - T2
     - A bypass flit waited without bound when both ring directions
       ejected to its endpoint in every cycle.
     - hang
     - After STARVE_CYCLES the stop marks a slot in each direction, which
       comes home empty and frees an ejection slot, once per trip while
       heads wait.
     - ring test_bypass_starvation

Faults closed from the known issues
-----------------------------------

These weaknesses were found after the RTL was written and stayed in Known
issues until their test passed on the fix.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - K1
     - Two error events of one bank in one cycle reached the error log and
       IRQ_STATUS as one event, so the second cause was lost.
     - error lost
     - The bank's error port carries the first event with a cause mask and
       count of all of them, and ERR_INFO gains MULTIPLE and an error
       count.
     - bank two_errors_one_cycle, csr test_two_events_of_one_bank, top
       test_irq_causes
   * - K2
     - A victim whose inverse entry failed parity kept its eviction entry
       until a clk reset, so with eight of them every fill that needed an
       eviction got the error flag.
     - resource leak
     - The victim is logged as lost and its entry frees at once. The
       quarantined inverse set keeps the line's requests answered with the
       error flag.
     - bank lost_victims_free_their_entries, tagdir
       victim_with_sharers_without_address and victim_without_address
   * - K3
     - A read that hit a dirty line and then found an uncorrectable error
       left its core in the directory as owner, so a later clean snooped a
       core that held nothing.
     - wrong state after an error
     - The repair pass that poisons the line clears the reader's bits, and
       a read of a poisoned line no longer adds its core.
     - top test_error_answer_directory and test_poisoned, bank by_address
   * - K4
     - A maintenance command refused for a full eviction buffer, forward
       queue or park buffer was offered again at every free scheduler slot
       and could starve the slots behind it.
     - starvation
     - The local slot backs off for 15 cycles after a refusal, or until a
       tracker entry retires or an eviction entry frees.
     - bank full_eviction_buffer
   * - K5
     - A swap that took the page away between the probes of a command by
       set and way and its last pass ended the command with FOUND clear,
       although the line was in the partner frame.
     - wrong outcome
     - A last pass that finds its frame stale is forwarded as a command by
       address. K9 deals with probes during the lock.
     - top test_setway_across_swap
   * - K6
     - A second clean line with a double-bit error found while a repair
       waited was never repaired, and a clean that found an error in a
       dirty line reported POISONED for a line that stayed unpoisoned.
     - error not repaired, wrong report
     - A four-entry repair queue, with demand reads and clean copies held
       at stage C until it has an entry for them.
     - bank repairs_queued
   * - K7
     - A swap that extracted a line already poisoned logged and counted a
       new uncorrectable error.
     - false error report
     - An extraction or exchange of a poisoned line answers poison with
       uncorrectable clear, logs and counts nothing, and the line moves
       with its poison bit.
     - tagdir engine_extract_poisoned, data lane_e_poisoned_not_counted
   * - K8
     - Two clean lines extracted with uncorrectable errors back to back
       overwrote the engine's single repair register, and a retried repair
       pass answered an operation already answered.
     - error not repaired, protocol error
     - A repair backlog in the engine, and no answer for a retried repair
       pass.
     - tagdir lanes_clean_errors_back_to_back
   * - K9
     - The probes of a command by set and way did not wait for a locked
       frame, so a swap could move the line or change the tables under
       them and the command ended with FOUND clear.
     - wrong outcome
     - Each probe reports the locks over its set. A way of a locked frame
       sends the last pass after the page leaving that frame, which parks
       or is forwarded like any request to it.
     - top test_setway_during_lock and test_setway_ops_during_lock, tagdir
       setway_probe_in_locked_frame

Second issue lane
-----------------

The change that gives the line mover its own issue lane in every bank
(architecture description, Bank pipeline, Line mover and Budgets).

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
       index, 256 in all, so the 16th replay at the test load comes at
       about 325 cycles.
     - requirement missed
     - EOP_EXCHANGE extracts a line and installs the carried one in the
       vacated way in one pass, three operations per index. The case stays
       open (E2, D4).
     - tagdir engine_exchange, top test_one_bank_sixteen_parked
       (test_mig_latency), expected failure
   * - L2
     - A two-bank swap at the full build's farthest pair takes about 305
       cycles at the test load in the worst case, from a drain that snoops
       a dirty owner five hops away, serialized reservations and an unlock
       that waits for eviction acks.
     - requirement missed
     - Each bank streams from its own drain, partner reservations run
       beside the stream, the unlock does not wait for eviction acks, and
       the two banks split the line indexes.
     - top test_r1_farthest_pair and test_swap_latency (test_mig_latency
       and test_mig_latency_long), expected failures
   * - L3
     - A lane-E install and a demand read picked one cycle apart reach the
       same single-port data macro in one cycle, so one access is lost.
     - data corruption
     - Each lane's pick masks the data sub-bank that the other lane's
       operation at B may write, and lane E picks nothing in a cycle in
       which that held back demand.
     - tagdir lanes_random and lanes_same_set, data both_lanes_random,
       properties a_sub_banks_differ, a_data_subbanks and
       a_demand_waits_once
   * - L4
     - A reservation evicts another page's line, and closed-loop L1 models
       let a parked request shift later requests, so the request-by-request
       comparison pairs requests that met different traffic.
     - unsound test
     - Open-loop schedules per core, with the page's requests limited
       apart. The 8-cycle bound applies to requests that take the same
       path in both passes, and requests to evicted lines are reported
       apart.
     - top test_mig_latency, dv/model/test_traffic.py
   * - L5
     - Lane E holds shared buffers without limit, so a demand fill waits
       for the eviction buffer, and an extraction whose error report meets
       a demand report at F is retried after it invalidated its line.
     - requirement missed, data corruption
     - Lane E holds at most two eviction entries and two reserved tracker
       entries, its answers are never retried after C, and its error
       events wait in a holding register.
     - tagdir lanes_errors_same_cycle, engine_tracker_and_quarantine,
       lanes_evict_quota and lanes_write_buffer_full, properties
       a_lane_e_ev_quota, a_wbuf_room and a_wbuf_room_lane_e

Oldest-fit pick
---------------

The change that lets lane E take any queued engine operation that fits and
moves the busy-ways register into the tag pipeline (architecture
description, Picking the two lanes).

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
       for its last occupant, so two entries of one line index could hold
       each other forever.
     - hang
     - None needed. A push clears the new entry's column in the age and
       hold bits of every other entry. The description named only the age
       bits.
     - model check equeue (plan case equeue_stale_plan), property
       a_queue_oldest_free
   * - E2
     - The oldest-fit pick alone leaves the one-bank swap of two full
       frames at about 333 cycles at the test load, because the engine port
       takes one operation a cycle.
     - requirement missed
     - The second engine operation a cycle is built as installs in lane D
       with a second mover port (architecture description, Installs in lane D,
       reviewed below as D1 to D5).
     - top test_mig_latency, one_bank_sixteen_parked and
       one_bank_full_frames at 4 banks (strict expected failures)
   * - E3
     - A way freed in the stage B cycle still shows busy at C.
     - none
     - None needed. A busy way only steers the victim choice and no request
       waits on it.
     - tagdir test_zl2_tagdir, bank test_zl2_bank_full_ring
   * - E4
     - Lane E can answer a younger operation first, and a frame-wide
       operation that passes a line operation, or an answer matched by
       position, would lose data.
     - data loss
     - Every answer carries its operation's kind and identity. Tracker
       reservations and releases are barriers like replays.
     - tagdir lanes_oldest_fit, properties a_queue_lane_e_order and
       a_queue_replay_oldest, model check equeue (plan case
       equeue_index_plan)
   * - E5
     - The one lost cycle in ten of lane E is not derived.
     - missed bound if short
     - At the planning load of 0.6 the stops from lane D's writes, lane
       E's own writes and a blocked queue add up to about one cycle in ten.
       The figure is checked by the latency tests, not derived from them.
     - top test_mig_latency
   * - E6
     - Lane E's choice was made after the demand pick, so its tag read
       address came too late for the clock.
     - timing
     - The choice is made from flops for each of the five outcomes of the
       demand pick, which only selects one.
     - ``make synth-unit UNIT=zl2_tagdir_pipe``, property
       a_queue_clear_current

Identity ports
--------------

The change that turns the bank, cluster and stop numbers from parameters
into input ports tied to constants in zl2_top (architecture description,
Builds and parameters).

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - S1
     - With one cluster, CLUSTER_W is zero and a port declared
       [CLUSTER_W-1:0] becomes [-1:0].
     - lint of a shipped build
     - None needed. zl2_defs.vh clamps BANK_W and CLUSTER_W to at least one
       bit, and the smallest shipped build has two clusters.
     - ``make lint``
   * - S2
     - In a flattened run of the whole top the identity ports are gone, and
       the false path would name no object.
     - none
     - The false path is set only where the ports exist. make synth keeps
       banks, agents and stops as black boxes, and make pnr lays out units
       alone.
     - ``make synth-unit UNIT=zl2_bank_ingress``
   * - S3
     - A port that moves after reset, or two banks tied to one number,
       would pass every checker, which compares with the same port.
     - none
     - Each checker that takes an identity port asserts it known and stable
       out of reset. The numbers are distinct because each is the index of
       its own generate loop.
     - properties a_bank_id_static, a_cluster_id_static and
       a_stop_id_static in the tagdir, agent and ring benches and every
       top-level test
   * - S4
     - A routing mask computed from stop_id with a modulo would put a
       divider on a signal.
     - none
     - None needed. ccw_stop_mask compares and subtracts, without modulo or
       divide.
     - ring test_ring (every stop of the 4, 8 and 16-bank rings)

Installs in lane D
------------------

The design that lets lane D take an engine install in a cycle without
demand and gives the mover a second port (architecture description,
Installs in lane D) was reviewed from the requirements and a description of the change,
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
     - Installs in lane D take the idle cycles that the extractions of a
       frame with a pending-miss record need for the shared ports, which
       stretches the stream to about 308 cycles.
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
     - Engine writes at B in two sub-banks mask a fill and an ingress slot,
       so the slot waits two cycles in one pass.
     - requirement missed
     - Both engine picks leave out the data sub-bank of every demand
       source that is offered and not picked in the cycle.
     - not built, because the fix failed make synth-unit
       UNIT=zl2_tagdir_pipe (Known issues, two lost cycles in one pass)
   * - D3
     - The homing swap's stream of about 80 cycles does not follow from
       the rates, because lane D takes at most 0.4 installs a cycle.
     - requirement missed if short
     - Budgets restated at about 227 cycles of lock and replay for the
       homing swap at the test load.
     - top test_one_bank_sixteen_parked (test_mig_latency)
   * - D4
     - A request that still waits for its agent's credits when the lock is
       set parks, and its wait adds to the lock, about 304 cycles for the
       homing swap and 350 for two full frames.
     - requirement missed
     - Open. Only replaying a parked request once its own line has moved
       would bound it.
     - top test_one_bank_sixteen_parked and test_one_bank_full_frames
       (test_mig_latency), expected failures
   * - D5
     - The second port is ready only with two free entries, so a first port
       that keeps the queue one short of full shuts installs out.
     - none on its own
     - The install at the window head goes on the first port when the
       second is not ready.
     - line mover bench, swap_one_bank_second_port_never_ready

Stream from the lock
--------------------

The change that starts each bank's stream eight cycles after its lock,
retries the extraction of a line still in flight and holds the commits
until both frames report xf_drained, with the new replay priority of
Picking the two lanes (architecture description, Migration, Bank pipeline
and Line mover).

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - W1
     - A partner line without a place before the commit is evicted through
       the inverse table, which still names the leaving page, so it
       overwrites the other page in memory.
     - data loss
     - None needed. The mover gives the OS address with every line it
       evicts, and demand never picks a line of a locked frame as victim.
     - xfer swap_late_line_and_errors, top test_mig_latency
   * - W2
     - A fill for a record that has left with its line reaches the old
       bank, whose frame is locked.
     - hang if dropped
     - None needed. A fill for a locked frame is answered FILL_NACK and the
       MSHR retries after a fresh forward lookup.
     - top test_mig_latency
   * - W3
     - Replays whose wait counts from the unlock all go ahead of a ready
       ingress slot at once, and a wait restarted at every replay lets the
       last replay wait 16 times 9 cycles.
     - missed bound
     - The wait starts over at every replay and REPLAY_WAIT_MAX is 4, so
       16 replays take at most 80 cycles against the slots.
     - property a_replay_forced_spacing (tagdir and bank benches), top
       test_mig_latency
   * - W4
     - The claim that no record changes between the settle and the drain
       fails once installs bring in the partner's records.
     - none
     - The specification now says that after the settle only the stream
       changes the records and nothing reads the settle count later.
     - xfer swap_two_banks and the other two-bank swaps, which compare the
       record count at XF_LOCK with the frame's records

Ordered wake of waiting requests
--------------------------------

The change that sends the requests of one line through stage C in arrival
order and serves a full tracker's waiters by ticket (architecture
description, Waiting requests) was reviewed from a description of the
change. No failing case is recorded for it.

Record store
------------

The change that puts the pending-miss records a swap brings in into a
record store beside the tracker (architecture description, MSHR and
pending-miss records, Line mover, Shared structures and Budgets).

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - F1
     - A maintenance command at the head of the tracker queue sent back for
       a full park buffer kept its ticket, so no other slot of the bank was
       offered until the unlock.
     - bound not met
     - Only a send-back for a full tracker keeps the head's ticket.
     - property a_tracker_queue_order, bank full_tracker_turns, top
       test_f1_refused_head_of_tracker_queue (test_review_f1_refused_head)
   * - P1
     - The partner waited for an empty store at XF_LOCK, after the
       initiator's MIG_LOCK, so a store still draining an earlier swap's
       records kept the initiator's frame locked past 300 cycles.
     - bound not met
     - XF_RESERVE ends only with an empty store, so no bank waits for it
       under a lock.
     - xfer reserve_waits_for_record_store
   * - P2
     - Demand could take every entry that retired before the drain did, so
       under a burst of misses the store never emptied.
     - unbounded wait
     - The drain takes the highest free entry, and demand sees no free
       entry while one is free and a record waits. The wait has no cycle
       bound of its own (Known issues).
     - properties a_store_drains, a_drain_target and a_drain_kept, tagdir
       engine_records_tracker_full
   * - P3
     - The drain moved a locked frame's records into free tracker entries,
       where refused fills held them for the whole lock.
     - bound not met
     - Records of a locked frame never drain, and leave the store under the
       lock only through a command on their own slot.
     - tagdir engine_records_stay_under_lock, property
       a_store_locked_kept

Kept eviction entry for maintenance
-----------------------------------

The change that keeps the next free eviction entry for a waiting
maintenance command and puts a refused command first (architecture
description, Maintenance) was reviewed from a one-page description of the
change.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - K1
     - The command is put first only after a refusal for a full buffer.
       With one entry free and kept, fills that need a victim are sent back
       and offered again at once ahead of the slots, so a command that has
       not yet passed stage C waits while six more entries free and go to
       fills.
     - bound not met
     - None in this version. The kept entry goes to no fill, so the command
       takes the first entry it meets, but its first pass has no cycle bound
       (Known issues).
     - bank kept_eviction_entry, top test_maint_refused_under_fills
       (test_weak_maint_refused)
   * - K2
     - A command parked or handed over by a swap leaves its slot, so
       nothing was kept for it, and its replay met a full buffer with fills
       ahead of it.
     - unbounded wait
     - The entry stays kept for a command replayed after a swap. Its
       retries are ordinary replays, so no cycle bound holds for them
       (Known issues).
     - xfer swap tests with the kept mark checked against the bench model
   * - K3
     - While the command waits for a busy line, for example under a swap's
       lock, one entry stays kept, and fills that find only that entry are
       sent back and offered again at once, taking stage A from read hits
       of other pages until a second entry frees.
     - bound not met
     - None in this version (Known issues, maintenance slot and free
       eviction entries).
     - none

Tracker queue with promised entries
-----------------------------------

The change that lets the tracker queue release several members at once,
each with a promised free entry (architecture description, Waiting
requests), was reviewed from the requirements and a one-page description
of the change, which did not describe the line order of requests to one
line.

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - Q1
     - A member released for a store to a busy line leaves the queue and
       sleeps on the line. When the line frees, the next entry is already
       promised, so it joins again behind a later store to the same line,
       which takes the line first, and so on without end.
     - unbounded wait
     - None needed. The later store was placed after the member and waits
       behind it in the line order, so it cannot reach stage C first. A
       member sent back for another resource still takes a new ticket
       (Known issues, tracker queue).
     - bank checker a_queue_wait (count per stay), top
       test_top_tracker_queue
   * - Q2
     - A take by the record store leaves a promised member without an
       entry, and later members and requests without a promise keep
       taking entries while it waits, so the grants to others pass the
       stated bound.
     - bound not met
     - A member that finds no entry is refused. While any member is
       refused nobody is released and only promised requests take entries.
     - bank checker a_queue_wait and a_spare_take
   * - Q3
     - A member parks in the cycle of its release, so its promise is
       never returned and the promise count drifts until nothing is
       released.
     - hang
     - None needed. Only a ready slot parks, and a released member becomes
       ready one cycle after its release. The promise count equals the
       number of promise bits.
     - bank checker a_promise_count
   * - Q4
     - Sixteen entries held about 20 cycles each leave little margin for
       0.8 hits per cycle once sent-back requests and idle promised
       entries are counted.
     - target missed
     - Promised members are picked first, and a request already at C may
       take an entry promised in the same cycle.
     - bank ring_hit_throughput (0.848), top test_top_bank_throughput
       (0.812), test_top_bank_throughput_full (0.807)
   * - Q5
     - A refused member sleeps until the next retire, so an entry that
       frees in the cycle of its refusal stays idle.
     - throughput
     - A refused member wakes in every cycle in which an entry is free.
     - bank ring_hit_throughput
   * - Q6
     - The free count and the promise count see a take at stage C in
       different cycles, so the queue can release a member against an
       entry already taken.
     - bound not met
     - The free count sees a take one cycle before the promise count
       drops it, so the error leans toward fewer spare entries, and a
       member that still finds no entry is refused as in Q2.
     - bank checker a_queue_wait

Register crossing after a clk reset
-----------------------------------

Two faults of the register block's clock crossing were found by simulation
reviews of the RTL (R1, R2). The change that mends them, a notice and ping
round trip after every clk reset (architecture description, Clocks and
resets), was then reviewed from the requirements and a one-page
description of the change (R3 to R5), and the RTL once more by a
randomized bench with a scoreboard outside the project (R6).

.. list-table::
   :header-rows: 1
   :widths: 5 33 10 28 24

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R1
     - A short clk reset. The APB side raises request A before it sees the
       reset, the clk side comes out of reset, sees the request still low,
       reports ready and serves A after the APB side gave it PSLVERR. The
       APB side takes the ready as the end of the handshake, and the next
       access B gets A's answer (a write B never done, a read B with A's
       data).
     - wrong data
     - The clk side takes no request and reports neither ready nor alive
       until the APB side has answered its notice with a ping that fell
       and rose again with no request up.
     - csr test_one_cycle_clk_reset_in_wait,
       test_clk_reset_random_traffic (five clock ratios)
   * - R2
     - A clk reset right behind an acknowledge clears the answer while
       the APB side, still seeing the old acknowledge, reads it (OKAY with
       data zero). A request left over from before the reset is answered
       with an error that rewrites the answer while it may be read.
     - wrong data
     - The answer has no reset and is held in reset. No request is taken
       before the round trip, so nothing rewrites it meanwhile.
     - csr test_clk_reset_after_answer,
       test_second_clk_reset_after_short_one
   * - R3
     - A presetn during a clk reset with a write in flight. Its request is
       kept across presetn, so the clk side, which arms only with no
       request up, never arms, and every access fails until the next reset.
     - hang
     - None needed. The kept request is raised again after the presetn
       recovery, and its wait ends at once because alive is low until the
       clk side arms, so the request falls and the clk side arms.
     - csr test_clk_reset_random_traffic (presetn pulses),
       test_presetn_pulse_in_clk_reset_window
   * - R4
     - An access taken while the APB side recovers from presetn, then a
       long clk reset. The description dropped only an access waiting
       behind the handshake, so this one waits for the whole reset.
     - long wait
     - An access taken but not yet sent is dropped with PSLVERR as soon as
       alive is seen low, in every state (the RTL already did this, the
       description now says so).
     - csr test_clk_reset_meets_back_to_back (after presetn)
   * - R5
     - The bound for an access in flight at a clk reset was stated only
       for resets of two pclk cycles or more, which the round trip makes
       needless, and "dropped" did not say the access ends with PSLVERR.
     - wording
     - Interface and architecture worded so.
     - none (documents)
   * - R6
     - A presetn pulse that ends inside the window after a clk reset
       starts the round trip again, so service comes back up to 15 pclk
       cycles after rst_n rises, past the window of twelve pclk and eight
       clk cycles.
     - bound not met
     - The interface counts the window from presetn's rise when the pclk
       reset ends later.
     - csr test_presetn_pulse_in_clk_reset_window
