Protocol models
===============

The coherence protocol, the swap and the bank pipeline are model-checked
with rumur. Four Murphi sources in models/ describe them at the smallest size
where requests collide: the message model (zl2_msg.m), the swap control model
(zl2_mig.m), the pipeline model (zl2_pipe.m) and the engine queue model
(zl2_equeue.m). models/Makefile builds
several checks from each by setting constants at the top of the source.
``make model`` generates, compiles (``gcc -O2 -mcx16``) and runs every check
on one thread, and fails when a check reports an error, misses one of its
cover points or does not finish within five minutes of CPU time. We limit CPU
time rather than wall time because the machine is shared and wall time
follows its load. The variants that must find a counterexample run with
``make -C models plan-cases``.

Message model
-------------

zl2_msg.m follows every message between two cores (core 0 in cluster 0,
core 1 in cluster 1), two banks (bank 0 at the stop of cluster 0, bank 1 at
the stop of cluster 1), the MSHRs at the OS homes and one memory bridge. There
are two pages of one line each. Page p has its OS home at bank p. A bank holds
one frame, so its tag array, directory and busy-line tracker each hold one
line, and evictions are offered at any time instead of being forced by
capacity.

The swap is modelled as the line mover runs it (doc/architecture.rst, Line
mover). When the presence exchange is switched on, the set of each frame's
line has WAYS ways, shared with lines of other frames that come and go as a
count, and each engine reserves a way where the partner has a line and its
own frame has none. What it contains:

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
* before the lock, the presence scan, the exchange and the way reservation,
  which may evict another frame's line. The way that an outgoing line
  vacates stays reserved for the incoming line, and an incoming line with
  neither that way nor a reserved one (a line filled into the partner frame
  after the scan) is evicted under the lock with back-invalidation. The
  frames unlock only after that eviction has its write acknowledgment
* one tag parity error in the set of a locked frame. The line stays in the
  quarantined set and a quarantine flag travels in its place, its
  pending-miss record moves with the frame, the partner quarantines its set
  of the same index, and a line that arrives for a quarantined set is
  evicted. Requests to a quarantined set are answered with the error flag, a
  fill that finds its record there answers its requesters with the error
  flag, and a writeback to it is acknowledged and its data dropped
* one double-bit error on a clean L2 line

The model leaves out remap lookups and remap fills (an agent's choice of bank
stands for its remap cache), poison of dirty lines, AXI errors, parity errors
outside a swap and the scan's refusal of a quarantined set, maintenance
operations, phantom frames, victim choice by capacity (other than the count
of other frames' lines when the presence exchange is on), a double-bit error
found while a line moves, the window credits of the line stream, the second
core of a cluster and more than one line per page. The table reservations,
pins, homing swaps and one-bank swaps are in the swap control model below,
which takes the line stream of a one-bank swap (its loopback and the
alternating extractions) as given. Credits
that come back in a CREDIT message are taken as returned at once, because the
RSP lane never blocks.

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
       copy of the line exists anywhere (unless a quarantined set has dropped
       a writeback of the line, which is logged as an error)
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
       keep moving and nothing completes, is not caught in general. The one
       livelock we know of, a fill sent back for ever to the frame that holds
       its page, is an error of its own
   * - a swap ends with nothing lost
     - the invariants above hold through the swap, the tracker of the
       receiving bank is free for a moved record, and a set never holds more
       than its ways

Each check must also reach its cover points (a fill that reaches a frame its
page has left, a writeback parked on a locked frame and handed to the
partner, a reserved way, an arriving line evicted under the lock, a line left
in a quarantined set, an error answer from one), or rumur reports an error.
A cover point of a feature that the check switches off counts as reached.

The two cores are a scalarset, so rumur's symmetry reduction treats a state
and its copy with the cores exchanged as one. The full source with every
feature switched on at once runs far past five minutes (more than 4.5
million states before the swap steps were added), so it is checked in six
cut-down configurations.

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
       read unique from I only
     - swaps, read shared, upgrades, read unique from S, core writebacks,
       evictions, silent drops, the double-bit error, and so any miss after
       the first one on each line
   * - msg_swap
     - one swap, cores use page 0 only, both pages starting at their own home,
       read shared and read unique from I
     - core writebacks, evictions, upgrades, read unique from S, silent drops,
       the double-bit error, traffic on page 1 during the swap (its frame
       moves empty), a second swap, the presence exchange and quarantine
   * - msg_wbrace
     - msg_swap with core writebacks on and read shared off, so a writeback
       of an M line races the lock, the line move and the handover
     - read shared and what msg_swap leaves out
   * - msg_presence
     - msg_swap with the presence exchange and way reservation on, one way
       per set (WAYS = 1) shared with other frames' lines
     - core writebacks, evictions of the frame's own line between the scan
       and the lock, two ways in a set, and what msg_swap leaves out
   * - msg_quarantine
     - msg_swap with one tag parity error in the set of either locked frame,
       at any point of the swap
     - core writebacks (so a writeback whose data a quarantined set drops),
       a parity error before the lock (the scan refuses the swap) or outside
       a swap, and what msg_swap leaves out

A page living at its own home, with MISS and FILL going from a bank to
itself, is covered by msg_swap before its swap.

Swap control model
------------------

zl2_mig.m follows the control side of swaps (zl2_mig and zl2_mig_arb) over
the remap tables, where the message model has a single swap with its table
commits taken as given. There are two banks with three frames and one
phantom frame each. Frame f (0 to 5) sits in bank f / 3, and page p has
frame p as its own frame and that frame's bank as its OS home. The phantom
frames 6 and 7 start empty, so a swap into one of them leaves the other
frame empty, and an empty non-phantom frame keeps an inverse entry naming
its own page. Each bank has a forward and an inverse table of two entries in
one set, so a third mapping at a bank is refused. The lines of a
frame are one token, which the stream moves across at once, because the
message model follows the lines themselves.

What it contains:

* migrations asked for by the placement logic (three in a run), for any
  unpinned frame and the other bank, and software pins of any unpinned page
  to either bank (one in a run), where a pin to the bank that already holds
  the page only writes its forward entry with the pin bit
* the arbiter's permits: one swap per bank, a migration may be refused at any
  time (rate cap, enable), a pin and a homing swap wait for theirs. The
  frame's occupant is read once the permit is held
* the destination's frame choice among frames that are neither pinned nor
  locked, and a fixed frame for a homing swap, refused when its occupant is
  pinned or is no longer the page to bring home
* the four table changes, reserved one holder at a time. A change that needs
  a new entry in a full set is refused, and the holder names a victim
  mapping that is neither pinned nor locked, or none. A change that moves a
  pinned page is refused. A refused swap releases everything it holds
* one kept victim per holder and its homing swap, forward and inverse, which
  can be a one-bank swap
* lock of both frames, commit of all four changes, the move, unlock and the
  release of the permit

It leaves out the line stream, the presence exchange, parked requests and
the map broadcast (all in the message model), the rate cap's timing, the
ring-link rule of the arbiter (a two-bank build has one link each way),
counter entries, unpins and the retry delay of a refused homing permit. Deadlock freedom uses the same drain mode as the message
model.

The checks are that the forward and inverse tables agree with the frames'
contents wherever a frame is not locked, empty frames included, that no set holds more entries than
its ways (with reservations counted), that no frame is held by two swaps,
that commits start only with both frames locked and only write new entries
that were reserved, that a homing swap never needs a new entry, and that no
swap other than its own pin moves a pinned page. Cover points make sure a
refused change names a victim and that a homing swap, a one-bank swap and a
pin swap each run, that a swap leaves a non-phantom frame empty and that a
homing swap fills an empty frame.

.. list-table::
   :header-rows: 1

   * - check
     - configuration
     - what it leaves out
   * - mig
     - three frames and a phantom frame per bank, two ways per table, three
       migrations and a pin
     - what the model leaves out
   * - mig_victim_plan
     - two frames and one way per table, victims as the plan says and no
       refusal of a change that moves a pinned page
     - must fail: a homing swap moves a pinned page
   * - mig_homing_plan
     - two frames and one way per table, a homing swap that reads its frames
       before its permit
     - must fail: a homing swap needs a new table entry
   * - mig_no_pair_rule
     - two frames and one way per table, permits without the rule that a
       bank is in one swap at a time
     - must fail: two swaps pick the same frame
   * - mig_empty_plan
     - two frames, a phantom frame and one way per table, an inverse change
       to no occupant that removes the entry of a non-phantom frame
     - must fail: the tables disagree with the frames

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

Engine queue model
------------------

zl2_equeue.m follows the engine operation queue of zl2_tagdir_engine and the
stage A picks that take from it, one rule firing per clock cycle. The queue
has three entries, three line indices and two sub-banks, so two line indices
share a sub-bank. In any cycle lane D picks demand in either sub-bank or
nothing, takes the oldest replay when it picks nothing else, lane E takes
the oldest entry that fits beside lane D when it is open, and the mover may
push one operation (a line operation, a replay, or a tracker reservation
that needs the shared ports). The age and hold bits are updated as the RTL
updates them, stale bits of free entries included, and a ghost rank per
entry records the push order.

The checks are that the age bits follow the push order, that no operation
leaves past an older one of its line index or an older barrier, that no
barrier leaves past any older entry, that lane E never passes an older entry
that fits, and that the oldest entry is never held. In a drain mode demand
and the mover stop and every cycle must take an entry, so a queue that
cannot empty is reported as a deadlock. Four entries did not finish within
five minutes, and the rules do not depend on the depth.

equeue_lanes adds the installs in lane D of Bank pipeline (Installs in
lane D), which the RTL does not have yet. An entry may be an install, and in
a cycle in which lane D picks no demand and no replay it may take one, after
which lane E takes its choice for the install's sub-bank. It also checks
that two engine picks of a cycle are in different sub-banks and that a
cycle without demand always takes the oldest entry, unless that entry is a
replay that lane D did not take. The mover's second port is left out,
because with it the check ran past five minutes. Its entries only join the
age order behind the first port's entry of the same cycle.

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
     - 147 s
     - no error
   * - msg_cross
     - 379,622
     - 36 s
     - no error
   * - msg_swap
     - 211,708
     - 18 s
     - no error
   * - msg_wbrace
     - 862,316
     - 85 s
     - no error
   * - msg_presence
     - 1,517,472
     - 120 s
     - no error
   * - msg_quarantine
     - 1,340,548
     - 116 s
     - no error
   * - mig
     - 2,707,958
     - 1,380 s (208 s CPU)
     - no error
   * - pipe
     - 167,338
     - 28 s
     - no error
   * - cases
     - 621,232
     - 121 s
     - no error
   * - equeue
     - 29,886
     - 93 s (18 s CPU)
     - no error
   * - equeue_lanes
     - 93,390
     - 221 s (112 s CPU)
     - no error
   * - msg_dbe_plan
     - 2,837
     - 1 s
     - inclusion fails (case 4)
   * - msg_quarantine_local
     - 236,449
     - 21 s
     - a line in two banks
   * - msg_quarantine_record
     - 161,544
     - 15 s
     - a fill refused for ever
   * - msg_quarantine_fill
     - 160,497
     - 13 s
     - a fill refused for ever
   * - mig_victim_plan
     - 12,931
     - 1 s
     - a pinned page moves
   * - mig_homing_plan
     - 13,292
     - 1 s
     - a homing swap needs table space
   * - mig_no_pair_rule
     - 385
     - under 1 s
     - a frame in two swaps
   * - mig_empty_plan
     - 4,264
     - under 1 s
     - the tables disagree with an empty frame
   * - pipe_bypass_plan
     - 3,400
     - under 1 s
     - read after write sees an old state
   * - cases_fill_plan
     - 137,674
     - 19 s
     - deadlock (case 1)
   * - cases_record_plan
     - 392
     - under 1 s
     - swap stream waits under lock (case 3)
   * - equeue_index_plan
     - 381
     - under 1 s
     - a barrier leaves past an older entry
   * - equeue_stale_plan
     - 501
     - under 1 s
     - the age bits disagree with the push order
   * - equeue_lanes_ports_plan
     - 1,658
     - under 1 s
     - an install takes the cycle of an older entry that needs the ports
   * - equeue_lanes_sub_plan
     - 984
     - under 1 s
     - an install keeps an older entry of its sub-bank out of lane E

Run times were measured with ``make model`` and ``make -C models plan-cases``
on a shared eight-core machine with a load average around 50, one check at a
time on one thread. The mig check was run again alone once phantom frames
were added, at a load average around 30. The CPU time of each check is below its run time, and
the targets print both. For a plan case the states are those explored until
the error was found. Before the swap steps were added, msg_swap (then with core
writebacks) took 4,388,396 states and msg_cross (then with read shared)
5,380,488 states, which ran past five minutes on one thread, so they were
cut down to the configurations above and the writeback race moved to
msg_wbrace.

An earlier version of msg_demand reported a deadlock. A request waiting on a
clean line with a double-bit error stalled for good once nothing else evicted
the line, which is why the rule below makes that eviction mandatory.

Counterexamples
---------------

Each plan-as-written variant below fails, and the rule after it is what the
passing checks assume. Each trace should become a directed test. Four more
variants take out a rule that the design already has, to show that the rule
is needed. In msg_quarantine_local the partner's set is not quarantined, and
a miss at the new live bank refills a line that stayed in the bad set, so
the line is in two banks. In mig_no_pair_rule a bank may be in more than one
swap, and two swaps pick the same frame: bank 0 migrates frame 0 to bank 1
while bank 1 migrates frame 2 to bank 0, and bank 1 gives bank 0 frame 2,
which its own swap already holds. In equeue_index_plan only the line index
holds an entry back, so a replay behind a line operation of another index
leaves first. In equeue_stale_plan a push leaves the age bits that older
entries keep for the reused entry, so an entry queued later counts as older.
The RTL keeps both rules, and tagdir lanes_oldest_fit with the
properties a_queue_lane_e_order, a_queue_replay_oldest and
a_queue_oldest_free (zl2_tagdir_checker) cover them in simulation.

The two equeue_lanes plan cases pick an install in lane D by a weaker rule.
In equeue_lanes_ports_plan lane D takes an install although the oldest
entry needs the shared ports, which lane E can then not take. In
equeue_lanes_sub_plan a line operation at index 0 is queued first and an
install at index 2 second, both in sub-bank 0. In the next cycle without
demand lane D takes the install, and lane E, which must stay out of sub-bank
0, leaves the older operation waiting. The rule that passes lets lane D take
only the oldest entry itself or an install in another sub-bank, and stay
empty when the oldest needs a port. Both traces become bank bench cases
once installs take lane D in the RTL.

Read after write in the pipeline (pipe_bypass_plan, 3,400 states). The plan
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
137,674 states). The fill credit is one, so the fill buffer entry keeps the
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

Pending-miss records moved by a swap (case 3, cases_record_plan, 392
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
2,837 states). The plan drops a clean line with an uncorrectable error so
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

A homing swap moves a pinned page (mig_victim_plan, 12,931 states). The plan
names as victim any mapping that is neither pinned nor locked, which looks
only at the page of the victim entry. A homing swap moves two pages, page Q
home and the occupant of frame Q to where Q was.

1. Software pins page 2 to bank 0. Bank 1 runs the pin swap and bank 0 gives
   frame 1, so page 2 (pinned) sits in frame 1 and page 1 in frame 2. Both
   banks' forward and inverse sets are full.
2. Bank 0 migrates frame 0 (page 0) to bank 1, which gives frame 2.
3. The forward change for page 0 at bank 0 is refused, and bank 0 names the
   victim 1 to 2, because page 1 is not pinned.
4. The homing swap for page 1 exchanges frames 1 and 2 and moves the pinned
   page 2 out of bank 0.

The fix, as the swap engine now has it, is that the holder of a pinned
page's forward entry refuses any change that moves the page, other than the
page's own pin swap. Such a homing swap is then cancelled before anything is
locked, and its victim is dropped.

A homing swap from a mapping that has changed (mig_homing_plan, 13,292
states). This is the remap eviction that forces home a page that is itself a
migration candidate.

1. Bank 0 migrates page 0 to frame 2 of bank 1 (page 2 comes to frame 0).
2. Bank 1 asks to migrate frame 2 (page 0) back to bank 0 and waits for its
   permit.
3. A pin of page 1 in place needs a forward entry at bank 0, is refused, and
   names the victim 0 to 2. Bank 0 starts the homing swap of frames 0 and 2
   and waits for its permit.
4. Bank 1's migration runs first and sends both pages home.
5. The homing swap then exchanges frames 0 and 2 as it read them, moves two
   pages away from home and needs new table entries.

The fix, as the swap engine now has it, is to check the victim again under
the permit. The initiator drops the homing swap when its own frame holds the
page already, and the partner refuses it when the fixed frame no longer
holds the page.

A frame emptied by a swap (mig_empty_plan, 4,264 states). An inverse
change to no occupant removed the entry, which is right for a phantom frame
only.

1. Bank 0 migrates frame 0 (page 0) to bank 1, which gives its phantom
   frame 5, empty.
2. The swap maps page 0 to frame 5 and frame 5 to page 0, and removes the
   inverse entry of frame 0, because no page arrives there.
3. Frame 0 now reads as holding its own page 0, which lives in frame 5, so
   a request that still names frame 0 would be served there.

The fix is the empty entry. An inverse change to no occupant writes an entry
naming the frame's own page for a non-phantom frame, which every lookup
reads as empty, and removes the entry only of a phantom frame.

A fill for a record in a quarantined set (msg_quarantine_fill, 160,497
states, and msg_quarantine_record, 161,544 states). The plan says that
nothing in a quarantined set is filled, and that a fill which does not match
an open pending-miss record in an unlocked frame that holds its page gets
FILL_NACK.

1. Core 0 reads page 0 and misses at bank 0, which opens a pending-miss
   record and sends MISS to the MSHR.
2. The swap of frames 0 and 1 locks both frames, and a tag parity error hits
   the set of frame 0. The record moves to bank 1 with the quarantine flag,
   and bank 1 quarantines its set.
3. The MSHR's fill goes to bank 1, the page's new live bank, which refuses
   it because the set is quarantined. The MSHR looks up the forward table
   again and sends the fill to bank 1 for ever, and core 0 never gets an
   answer.

When the record instead stays behind in the bad set with its line
(msg_quarantine_record), bank 1 has no record and refuses the fill the same
way. The fix is to move the record with the frame whatever the state of its
set, and to let a fill that finds its record in a quarantined set close it:
the requesters get the error flag and the MSHR gets FILL_ACK.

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
* Arriving lines. The way that an outgoing line vacates stays reserved for
  the incoming line of the same index until it is installed, so a fill of
  another frame cannot take it. An incoming line with neither that way nor a
  reserved one is evicted with back-invalidation, and the frames unlock only
  after every such eviction has its write acknowledgment. A line that the
  partner frame gains after the scan arrives this way (msg_presence).
* Quarantine in a swap. A line found in a quarantined set stays there and a
  quarantine flag travels in its place, the partner quarantines its set of
  the same index once its own line has left, and a line that arrives for a
  quarantined set is evicted. A pending-miss record moves with its frame
  whatever the state of its set (msg_quarantine_record).
* Quarantined sets. A read is answered with the error flag through a tracker
  entry and waits for its completion ack, and a writeback is answered with
  WB_ACK and its data is dropped and logged. A fill that finds its record in
  a quarantined set answers the requesters with the error flag and returns
  FILL_ACK (msg_quarantine_fill).
* Refused fills. A FILL_NACK from an unlocked frame that holds the fill's
  page means the MSHR will send the fill there again for ever. The model
  stops with an error on it, and the RTL must assert against it.
* Occupant under the permit. A placement request, a pin and a homing swap
  read their frame's occupant, and a homing swap where its page lives, only
  once the permit is held, because until then another swap can move the
  page.
* Pinned pages (mig_victim_plan). A victim is any mapping that is neither
  pinned nor locked, but a homing swap moves a second page, which can be
  pinned. The holder of a pinned page's forward entry therefore refuses every
  change that moves the page, other than its own pin swap, and the swap is
  cancelled. A holder keeps one victim and names none while it has one.
* Homing swaps (mig_homing_plan). A homing swap checks its victim once it
  holds the permit: it is dropped when its own frame already holds the page,
  and refused when the fixed frame no longer does.
* One swap per bank. The permit rule that keeps a bank in one swap at a time
  is what keeps every frame in at most one swap, so the destination's frame
  choice need not look at other swaps (mig_no_pair_rule).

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
18. Keep the way an outgoing line vacates reserved for the incoming line,
    evict an incoming line that has no vacated or reserved way, and unlock
    only after those evictions are acknowledged.
19. Move a pending-miss record with its frame even when its set is
    quarantined, and quarantine the partner's set of the same index.
20. Answer a fill whose record sits in a quarantined set with the error flag
    to its requesters and FILL_ACK to the MSHR, and assert that no unlocked
    frame that holds a fill's page refuses it.
21. Read a frame's occupant for a placement request, a pin or a homing swap
    only under the permit.
22. Refuse, at its holder, every forward change that moves a pinned page,
    except the page's own pin swap.
23. Check a homing swap's victim under its permit, and drop the swap when
    the page is already home or has moved.
24. Grant a permit only to a pair of banks that are both out of any swap.
25. Mark a non-phantom frame that a swap leaves without an occupant with an
    inverse entry naming its own page, and treat a request to it as stale.
