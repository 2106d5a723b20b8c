Protocol models
===============

The coherence protocol and the bank pipeline are model-checked with rumur
before their RTL is written. Two Murphi sources in models/ describe them at
the smallest size where requests collide, and models/Makefile builds several
checks from each by setting constants at the top of the source. ``make model``
generates, compiles (``gcc -O2 -mcx16``) and runs every check, and fails when
a check reports an error or does not finish within five minutes. The
plan-as-written variants run with ``make -C models plan-cases`` and each must
find its counterexample.

Message model
-------------

zl2_msg.m follows every message between two cores (core 0 in cluster 0,
core 1 in cluster 1), two banks (bank 0 at the stop of cluster 0, bank 1 at
the stop of cluster 1), the MSHRs at the OS homes and one memory bridge. There
are two pages of one line each. Page p has its OS home at bank p. A bank holds
one frame, so its tag array, directory and busy-line tracker each hold one
line, and evictions are offered at any time instead of being forced by
capacity.

What it contains:

* read shared, read unique, upgrade and writeback from each core, one request
  outstanding per core, silent drops of S and E lines, and stores that turn E
  into M
* the directory with a sharer bit per core and the owner flag, invalidate and
  downgrade snoops under one SNP credit per bank and agent, clean acks and
  dirty data, completion acks and the busy line until the ack
* WB_GO and WB_ACK, and a writeback buffer that answers snoops with its data
* the pending-miss record at the live bank, MISS and MERGE through the forward
  queue (one entry) on a bank-to-bank REQ credit of one, the MSHR at the OS
  home with one merged request, the memory read, the fill with its fill credit
  of one, FILL_ACK, FILL_NACK with a fresh forward lookup, RETRY of late or
  unmatched merges and RETRY when the forward queue is full
* stale requests: an agent may send a request to any bank, because a remap
  entry can be absent, current or stale. A stale request at the OS home is
  redirected through the forward table, and at any other bank it is forwarded
  to the OS home
* evictions with back-invalidation through a one-entry eviction buffer, the
  memory write with WR_ACK, and requests that wait on the eviction buffer
* one swap of the two frames: lock of both frames, the two table commits, the
  map broadcast with an ack from every agent, the drain, the line move with
  state, directory and pending-miss record, unlock, local replay of parked
  requests for the page that arrived, and handover of the others to the
  partner's handoff buffer
* one double-bit error on a clean L2 line

The model leaves out remap lookups and remap fills (an agent's choice of bank
stands for its remap cache), poison of dirty lines, AXI errors, parity
quarantine, maintenance operations, phantom frames, homing swaps, victim
choice by capacity, the second core of a cluster and more than one line per
page. Credits that come back in a CREDIT message are taken as returned at
once, because the RSP lane never blocks.

Data is tracked by freshness rather than by value. A store marks the writer's
copy current and every other copy of the line stale, whether cached, in a
buffer or in a message. This covers any data value with one bit.

Lanes keep order only between one source and one destination on one lane,
which is what a bidirectional ring with shortest-path routing and no transit
stalls gives. Between lanes, and between different sources, any order is
possible. A message that the receiving state does not expect stops the check
with an error.

The checks are:

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - single writer or many readers
     - invariant over the L1 states
   * - inclusion
     - invariant: every L1 copy has its sharer bit (and the owner flag for E
       and M) at the bank, in the eviction buffer or in a line transfer
   * - the value read is the last written
     - invariant: every L1 copy is current, and memory is current whenever no
       copy of the line exists anywhere
   * - no line in two banks
     - invariant: cached copies, eviction-buffer entries, pending-miss records
       and lines in transfer of one OS line add up to at most one
   * - forward and inverse tables agree
     - invariant, outside the window between the two commits of a swap, where
       both frames are locked
   * - deadlock freedom
     - rumur's deadlock check with a drain mode: once draining, no core starts
       a request and no eviction, error or swap starts, so a state that still
       has work and no enabled rule is reported. A livelock, where messages
       keep moving and nothing completes, is not caught

The two cores are a scalarset, so rumur's symmetry reduction treats a state
and its copy with the cores exchanged as one. The full source with every
feature switched on at once ran past five minutes (more than 4.5 million
states and still growing), so it is checked in three cut-down configurations.

.. list-table::
   :header-rows: 1

   * - check
     - configuration
     - what it leaves out
   * - msg_demand
     - no swap, cores use page 0 only, which lives in bank 1 with its OS home
       at bank 0, evictions and the double-bit error on
     - traffic on two pages at once, a page living at its own home, swaps,
       silent drops of clean lines and read unique from S
   * - msg_cross
     - no swap, both pages in use, each living in the other page's bank,
       read shared and read unique from I only
     - swaps, upgrades, read unique from S, core writebacks, evictions,
       silent drops, the double-bit error, and so any miss after the first
       one on each line
   * - msg_swap
     - one swap, cores use page 0 only, both pages starting at their own home,
       read shared, read unique from I and writeback
     - evictions, upgrades, read unique from S, silent drops, the double-bit
       error, traffic on page 1 during the swap (its frame moves empty), a
       second swap

A page living at its own home, with MISS and FILL going from a bank to
itself, is covered by msg_swap before its swap.

Pipeline model
--------------

zl2_pipe.m advances the bank pipeline of the plan by one clock cycle per rule
firing. One tag sub-bank holds one set of two ways, and three lines compete
for it. An operation is scheduled in S0, reads the sub-bank together with its
write buffer in S1, decides against the busy-line tracker and the set in S2,
and hands its tag and directory write to a two-entry write buffer in S3. The
write buffer drains into the sub-bank in a cycle without a read. The
directory is reduced to a version number that every hit and fill changes, so a
decision taken on an old state shows up as a mismatch against the state the
earlier operations left behind.

The scheduler picks, in any cycle, one of: two ingress slots, the fill buffer
(install or merged request), a completion ack for either of the two tracker
entries, or the swap engine, or it leaves a bubble. The environment delivers,
in any cycle, a new request, a completion ack, a fill (with or without a
merged request) for a line with a pending-miss record, the eviction-buffer
write acknowledgment, or the start of a swap that brings one pending-miss
record into the bank. A request to a busy line sleeps in its slot and is woken
when the entry retires, a request that finds no free tracker entry sleeps
until one retires, and a request to a line in the eviction buffer sleeps until
the buffer frees.

The checks are a read after a write sees the new state, no line in two ways,
no line both cached and in the eviction buffer, one tracker entry per line, no
cached copy while a pending-miss record is open, and deadlock freedom through
the same drain mode as the message model (idle cycles are not offered while
draining, so nothing can hide a stuck state).

.. list-table::
   :header-rows: 1

   * - check
     - configuration
     - what it leaves out
   * - pipe
     - cycle timing, no merged requests and no swap
     - merged requests and the swap stream (a request on a pending-miss record
       leaves as MERGE and is not followed further)
   * - cases
     - every operation completes in the cycle it is scheduled, one way,
       merged requests and the swap stream on
     - pipeline timing and way choice, which the pipe check covers

Results
-------

.. list-table::
   :header-rows: 1

   * - check
     - states
     - run time
     - result
   * - msg_demand
     - 1,869,170
     - 60 s
     - no error
   * - msg_cross
     - 5,380,488
     - 138 s
     - no error
   * - msg_swap
     - 4,388,396
     - 68 s
     - no error
   * - pipe
     - 167,338
     - 10 s
     - no error
   * - cases
     - 621,232
     - 50 s
     - no error
   * - msg_dbe_plan
     - 1,319
     - under 1 s
     - inclusion fails (case 4)
   * - pipe_bypass_plan
     - 203
     - under 1 s
     - read after write sees an old state
   * - cases_fill_plan
     - 101,623
     - 6 s
     - deadlock (case 1)
   * - cases_record_plan
     - 257
     - under 1 s
     - swap stream waits under lock (case 3)

Run times were measured with ``make model`` on a shared eight-core machine
with other jobs running, one check at a time, and vary with that load. One
complete run of ``make model`` and ``make -C models plan-cases`` from a clean
build folder took 568 s, generation and compilation included. Under the heaviest load msg_swap and msg_cross took up to about
240 s, so any feature added to them needs another cut elsewhere.

An earlier version of msg_demand reported a deadlock. A request waiting on a
clean line with a double-bit error stalled for good once nothing else evicted
the line, which is why the rule below makes that eviction mandatory.

Counterexamples
---------------

Each plan-as-written variant below fails, and the rule after it is what the
passing checks assume. Each trace should become a directed test.

Read after write in the pipeline (pipe_bypass_plan, 203 states). The plan
gives the tag sub-banks a write buffer with a read bypass, but a bypass taken
at the read in S1 cannot see the write of the operation one stage ahead.

1. A miss on line 1 opens a pending-miss record, and its fill arrives.
2. The fill is scheduled, and in the next cycle a request for line 0, which
   maps to the same set, is scheduled behind it.
3. The request reads the sub-bank in S1 while the fill decides in S2, so it
   reads the set before the fill has put line 1 into way 0.
4. In S2 the request sees way 0 still empty. Any way choice or directory
   update it makes now rests on an old set, and a second fill behind it
   would put its line into the same way.

The fix is to bypass into S2 from the write buffer and from the S3 write.

Merged requests in the fill buffer (case 1, cases_fill_plan, deadlock,
101,623 states). The fill credit is one, so the fill buffer entry keeps the
credit until its merged requests have left.

1. A miss on line 0 opens a pending-miss record in tracker entry 0. A second
   request for line 0 finds the record and leaves as MERGE, and a miss on
   line 1 takes entry 1.
2. The fill for line 0 arrives carrying the merged request, installs, and
   changes entry 0 to wait for the first requester's completion ack.
3. The completion ack frees entry 0, and before the merged request is
   replayed, a swap reserves it for an incoming pending-miss record (line 2).
   A new miss on another line would take it the same way.
4. The merged request finds no free tracker entry and sleeps in the fill
   buffer. The fills for lines 1 and 2 need the fill buffer, which it holds.

The fix is to hand the retiring entry straight to the merged request.

Pending-miss records moved by a swap (case 3, cases_record_plan, 257
states). The plan moves pending-miss records with the frame but does not say
where they go when the destination tracker is full.

1. Two misses fill both tracker entries with pending-miss records.
2. A swap locks the frames, and the partner sends a line with an open record.
3. No tracker entry is free, so the line stream stops under the lock until a
   fill returns from memory, and the lock bound can no longer be kept.

The fix is to reserve the entries when both frames are locked, before the
stream starts. No new record can open on a locked frame, so the count is
exact at that point.

Double-bit error on a clean line whose L1 holds M (case 4, msg_dbe_plan,
1,319 states). The plan drops a clean line with an uncorrectable error so
that the next access refetches it.

1. Core 1 reads unique on page 0, misses, and gets the line in M from bank 0.
   The L2 copy is clean, because core 1 holds the only current data.
2. A double-bit error hits the L2 copy.
3. Core 0 reads unique on page 0. Bank 0 reads the bad line, answers core 0
   with the error flag and drops the line.
4. Core 1 still holds M with no L2 copy, so inclusion is broken, and the
   next miss would fetch the old data from memory next to core 1's M copy.

The fix is to evict the bad clean line with back-invalidation instead of
dropping it.

Decisions
---------

These points are not settled by the plan. The models assume the rule given
for each, and the RTL must follow it.

* Lane order. We assume order only between one source and one destination on
  one lane. Every injection queue and the stop bypass must keep that order,
  and no unit may rely on any other order.
* Lock before stale. A request that reaches a locked frame parks, whatever
  page it names. The stale check comes after the lock check.
* Writeback answers. WB_GO is sent only when the directory shows the core as
  a sharer with the owner flag. In every other case (line absent, an open
  pending-miss record, another owner) the bank answers WB_ACK at once. A
  writeback waits only while its line is busy with a snoop, a grant or
  another writeback.
* Reads on an open record. Read shared, read unique and upgrade that find an
  open pending-miss record all leave as MERGE, whatever their kind.
* Upgrade on a miss. An upgrade that misses in the L2 goes out as MISS with
  kind upgrade, and the fill answers it with RD_DATA in M.
* Snoop answers. Every snoop carries whether it comes from the tracker or the
  eviction buffer (the txn kind), and the answer returns it, because both
  share one SNP credit per bank and agent.
* MSHR on MISS. A MISS waits only behind an entry that has sent its fill. A
  MISS that finds an entry which has not yet sent its fill is an error and is
  asserted against.
* Fill acceptance. The live bank installs a fill only when the frame is
  unlocked, the occupant is the fill's OS page and an open pending-miss
  record matches the fill's first requester and kind. Anything else gets
  FILL_NACK, including a fill that reaches a locked frame.
* FILL_ACK timing. The fill credit goes back (FILL_ACK) only when the fill
  buffer entry is empty: at install when nothing was merged, otherwise once
  the last merged request has left the entry (replayed, parked, sent on as
  MERGE or answered with RETRY).
* Tracker entry handoff (case 1). When a completion ack retires the tracker
  entry of a line whose merged requests still wait in the fill buffer, the
  entry passes to the first merged request and never returns to the free
  pool in between.
* Swap order. The table commits start only once both frames are locked. The
  map broadcast may go before or after the commits. The line move starts
  after both commits and every agent ack.
* Drain. A frame's line moves only when it has no tracker entry other than a
  pending-miss record and no eviction-buffer entry holds a line of the frame.
* Handover. At unlock, parked requests for the arriving page replay locally
  and every other parked request goes to the partner's handoff buffer. The
  partner replays them only after it has received our last line.
* Records in a swap (case 3). Each engine reserves one tracker entry for
  every pending-miss record of the partner frame once both frames are locked
  and before the line stream starts.
* Double-bit error on a clean line (case 4). The line is never dropped in
  place. The bank evicts it through the eviction buffer with
  back-invalidation, an owner's dirty data replaces the bad data and is
  written to memory, and the request that found the error waits on the
  eviction buffer and then misses. This eviction is not optional and must go
  ahead even when nothing else would evict the line.
* Pipeline bypass. The decide stage (S2) must see the sub-bank content with
  the write buffer and the write of the operation in S3 laid over it, newest
  first, compared by set index. A bypass taken only at the S1 read is not
  enough.
* Write buffer. The scheduler issues nothing to a sub-bank while its writes
  in flight plus its buffered writes would not fit the write buffer. The
  write buffer drains in any cycle without a read of that sub-bank.
* Wake-ups. A request that sleeps on a busy line wakes when that entry
  retires, one that found the tracker full wakes when any entry retires, and
  one that waits on the eviction buffer wakes when that entry frees. The
  tracker is read in S2, in the cycle it is updated, so no wake-up is lost.

Rules for the RTL
-----------------

1. Keep per-lane order between one source and one destination, and rely on
   nothing else.
2. Check the frame lock before the stale check.
3. Send WB_GO only to the owner, and answer every other writeback with WB_ACK
   at once.
4. Turn every read that finds an open pending-miss record into MERGE.
5. Send an upgrade that misses as MISS of kind upgrade and answer it with
   data in M.
6. Tag snoops with their source (tracker or eviction buffer) and return the
   tag in the answer.
7. Let a MISS wait only behind an MSHR entry that has sent its fill, and
   assert that no second MISS meets an entry before its fill.
8. Install a fill only into an unlocked frame that holds the page and has a
   matching pending-miss record, and NACK it otherwise.
9. Return the fill credit only when the fill buffer entry is empty.
10. Hand a retiring tracker entry to the merged requests of its line.
11. Commit the tables only after both frames are locked, and move lines only
    after every commit and agent ack.
12. Move a frame's line only when it has no tracker entry other than a
    pending-miss record and no eviction-buffer entry.
13. Replay parked requests for the arriving page locally, hand the others to
    the partner, and let the partner replay them only after our last line.
14. Reserve tracker entries for the partner frame's pending-miss records at
    lock, before the line stream.
15. Evict a clean line with a double-bit error through the eviction buffer
    with back-invalidation, never drop it.
16. Bypass into the decide stage from the write buffer and the S3 write.
17. Stall issue to a sub-bank whose write buffer could overflow, and drain it
    in cycles without a read.
