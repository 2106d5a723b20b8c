Zarasai-L2 architecture
=======================

Zarasai-L2 is a shared, inclusive, 16-way L2 cache built from banks on a
bidirectional ring. Each cluster stop carries the agent of a two-core cluster
and two banks, and two more stops carry the AXI memory bridges. Cores only
ever see OS physical addresses. Inside the L2 every OS page lives in a frame
named by a cache address, and a swap exchanges the contents of two frames so
that a page can sit in a bank next to the cores that use it. The mechanism
follows "PageNUCA: Selected Policies for Page-grain Locality Management in
Large Shared CMP Caches" (slides "When to migrate a page", "Where to migrate a
page" and "How to locate a cache block in L2$"), without its whole-bank stall.

The ports and registers are specified in doc/interface.rst, the ring
messages, their fields and the credits in doc/messages.rst, and the protocol
rules found by model checking in doc/protocol_models.rst.

Block diagram
-------------

The full build has eight cluster stops and two memory stops on one ring. Every
stop has a clockwise and a counter-clockwise control ring and data ring.

::

          m_axi0                                           m_axi1
            |                                                |
       +---------+   +----------+          +----------+  +---------+
   +-->|   M0    |-->|    C0    |--> ... -->|    C3    |->|   M1    |--+
   |   | zl2_mem |   | zl2_ring |          | zl2_ring |  | zl2_mem |  |
   |   +---------+   +----------+          +----------+  +---------+  |
   |                  |    |    |                                     |
   |          zl2_agent  bank 0  bank 1                               |
   |         (cores 0, 1)                                             |
   |   +----------+                        +----------+               |
   +---|    C7    |<-------- ... <---------|    C4    |<--------------+
       +----------+                        +----------+

   zl2_bank:
     ingress slots -> scheduler -> tags, directory, remap, heat, lock
                         ^              |
     fill buffer --------+              v
     park buffer --------+        data array (SECDED)
     handoff buffer -----+              |
                                        v
     zl2_mshr (misses whose OS home     response, snoops,
     is this bank)                      forward queue, eviction buffer

   zl2_csr: APB on pclk, side-band star to every bank, irq
   zl2_mig_arb: migration permits, chip limit, rate cap, bank loads

The ring is drawn one way only. Every link exists in both directions, and a
flit always takes the shorter way.

Builds and parameters
---------------------

.. list-table::
   :header-rows: 1

   * - build
     - cluster stops
     - banks and cores
     - bank size
     - data ring
     - remap entries per bank
   * - full (default)
     - 8
     - 16
     - 2 MiB
     - 512
     - 1024
   * - migration performance
     - 4
     - 8
     - 256 KiB
     - 512
     - 512
   * - make pnr
     - 2
     - 4
     - 64 KiB
     - 512
     - 128
   * - sweeps
     - 2, 4, 8
     - 4, 8, 16
     - 64 to 256 KiB
     - 256, 512
     - 128 to 1024

The four top-level parameters are NUM_BANKS, BANK_BYTES, RING_DATA_W and
REMAP_ENTRIES. REMAP_ENTRIES defaults to the smaller of 1024 and
BANK_BYTES/512, which keeps the named builds inside the storage limit (see
Budgets). Everything else is derived in rtl/include/zl2_defs.vh. Core k sits
in cluster k/2, and banks 2c and 2c+1 sit at the stop of cluster c. The stops
go bridge 0, the first half of the clusters, bridge 1, then the rest, so the
full build reads M0 C0 C1 C2 C3 M1 C4 C5 C6 C7 around the ring.

A bank, an agent or a ring stop learns its own number from an input port
(bank_id, cluster_id, stop_id) that zl2_top ties to the loop index, not from
a parameter. All 16 banks are then one module, which is hardened once and
placed 16 times, and the same goes for the agents and the stops. It also
lets a simulator compile one bank for all of them. Every use of the number
(the own ring endpoint, "is this frame mine", the ring's routing mask) is
combinational logic on the port.

Addresses
---------

OS addresses are 44 bits, with 64-byte lines and 4 KiB pages. The OS page
number is PA[43:12], and its home bank is the BB = log2(NUM_BANKS) bits just
above the page offset, PA[12+BB-1:12].

Inside the cache a page lives in a frame named by a 33-bit cache page number
(CPN), which is the 32-bit page number with a phantom bit on top. The
identity CPN of page Q is {0, Q}, so a page that never moved sits at its own
home. The low BB bits of a CPN name the bank that holds the frame. A bank has
BANK_BYTES/1024 sets of 16 ways, and the set of a line is {page set, line in
page}, where the line in page is PA[11:6] and the page set is the next
log2(sets/64) CPN bits above the bank bits. The rest of the CPN, phantom bit
included, is the tag. The lines of one page therefore fill 64 consecutive
sets, and all frames with the same page set compete for the same ways.

A worked example in the full build (16 banks, 2048 sets, 5 page-set bits,
24 tag bits):

.. list-table::
   :header-rows: 1

   * - step
     - value
   * - OS address
     - 0x0_1234_5A40
   * - OS page, line in page
     - 0x12345, 0x29 (PA[11:6])
   * - OS home bank
     - 5 (PA[15:12])
   * - CPN before any move
     - 0x0_0001_2345 (identity), frame in bank 5
   * - page set, set, tag
     - 0x14 (CPN[8:4]), 0x529, 0x91 (CPN[32:9])
   * - after a swap into frame CPN 0x0_0004_567A
     - bank 10, page set 0x07, set 0x1E9, tag 0x22B

The forward table at bank 5 then maps page 0x12345 to CPN 0x0_0004_567A, and
the inverse table at bank 10 maps that frame back to page 0x12345. The page
that lived in frame 0x0_0004_567A before the swap now lives in frame
0x0_0001_2345 in bank 5, with the two opposite entries.

Every frame has at most one occupant page. Without an inverse entry a
frame holds its own page, and a phantom frame, whose own page no core ever
addresses, holds none. An inverse entry names the occupant, except that an
entry naming the frame's own page marks a non-phantom frame empty. Identity
is never stored, so that value is free for the purpose. A frame becomes
empty when a swap with an empty frame carries its page away. A phantom
frame's inverse entry is then removed, and a non-phantom frame is given the
empty entry, which takes table space like any other inverse entry and may be
named as a victim, whose homing swap brings the frame's own page back. A
request that names an empty frame is stale, like one that names a frame
holding another page.

Every message toward memory carries the OS line address, taken from the MSHR
entry or from the inverse table of the bank that evicts the line. The bridge
for a line is chosen by PA[12], for reads and writes alike, so all memory
traffic of one line goes through one bridge and its read-after-write hold.

Ring
----

Each direction has a control ring carrying the REQ, SNP and RSP lanes, and a
data ring carrying the DAT and MIG lanes. Both are slotted with one register
per hop. A flit in transit never stalls, and its destination always takes it
on arrival. A source sends each flit the shorter way round (clockwise on a
tie), and endpoints of one stop talk through a bypass inside the stop. At
RING_DATA_W = 256 a line takes two data flits, which the receiver reassembles
by source and transaction, in either order.

Every lane of every endpoint enters its stop through a two-entry injection
queue. The ready of an injection port is the room in that queue and nothing
else, so an endpoint's handshake never waits on the ring arbitration, which
looks at every lane of the stop. The queue heads then compete for the ring.
A flit spends one cycle in its queue before it can leave, so it reaches a
stop h hops away h + 1 cycles after its handshake.

A stop injects into an empty slot, and transit flits go first. Among its own
queue heads a stop prefers RSP, then SNP, then REQ on the control ring, and
DAT over MIG on the data ring, except that a MIG head that has waited four
cycles wins the next free slot. A stop that has waited STARVE_CYCLES (32) to
inject reserves the next slot freed by a downstream ejection, and no other
stop fills a reserved slot.

A head for an endpoint of its own stop skips the ring and leaves through one
of that endpoint's two ejection slots that no arriving flit uses in that
cycle, so at zero load it is delivered the cycle after its handshake. If both
directions deliver to that endpoint in every cycle, no slot is ever free. A
stop whose heads for one endpoint have waited STARVE_CYCLES without an
ejection therefore marks the next slot it sends in each direction, unless
another stop has reserved that slot. The mark works like a starvation
reservation: nobody fills the slot, it comes home empty NUM_STOPS cycles
later, and in that cycle every ejection slot of that direction is free. A
head that leaves through such a slot keeps the count, so while heads wait the
stop marks again as soon as a mark comes home, one slot per trip in each
direction. With at most three heads for one endpoint, a bypass head waits at
most STARVE_CYCLES + 1 + 3 (NUM_STOPS + 2) cycles.

Because nothing in the ring waits, every receiver must have room for every
flit that can reach it.

.. list-table::
   :header-rows: 1

   * - lane
     - carries
     - why the receiver always has room
   * - REQ
     - core requests, remap lookups, forwarded requests, MISS and MERGE,
       memory reads
     - end-to-end credits per sender and receiver, each backed by an ingress
       slot
   * - SNP
     - snoops and back-invalidations
     - one credit per bank and agent
   * - RSP
     - snoop answers, completion acks, grants, retries, remap fills, fill
       acks, write acks, credit returns
     - each answers an entry that the receiver already holds
   * - DAT
     - read data, writeback and snoop data, memory data, fills, memory writes
     - an entry reserved before the request went out, or a credit (fills and
       memory writes)
   * - MIG
     - swap control, map broadcasts and acks, line transfers, handed-over
       requests
     - one swap per bank and four per chip bound the control messages, and a
       window of SWAP_WINDOW lines bounds the transfers

The lanes are ordered REQ, MIG, SNP, then RSP and DAT. A unit that takes a
message from one lane may wait only on lanes later in that order, and RSP and
DAT are consumed into tracker state at once. In the banks this gives two
rules. A request never keeps its ingress slot while it waits for a REQ credit,
so a request that must go to another bank (stale, or a miss to its OS home)
moves to the four-entry forward queue, and the bank answers RETRY when that
queue is full. A MISS or MERGE whose OS home is the bank itself takes no REQ
credit. It moves to the four-entry home queue, which feeds the bank's own MSHR
directly, and the bank answers RETRY when that queue is full. A request that
waits on a locked frame moves to the park buffer (RETRY when it is full). A
request may keep its slot while it waits for a busy line, a tracker entry or
an MSHR, because those clear through later lanes only. It may also wait in
its slot behind an earlier request to the same line (Waiting requests),
since that request leaves its slot by the same rules. The MSHR sends nothing
on the REQ lane except memory reads.

We rely on one ordering property of the ring and no other. Messages on one
lane from one source to one destination arrive in the order they were sent,
because they take the same path and nothing overtakes in a slotted ring.
Between lanes, and between different sources, any order is possible.

Coherence protocol
------------------

The directory lives with each L2 line. It holds a sharer bit per core and an
owner flag that marks the single sharer as holding E or M. The L2 line keeps
its own dirty bit. A line with an action in flight is held in the busy-line
tracker (16 entries), and requests to it wait.

The normal sequences are below, with A the agent, L the bank where the page
lives and H the OS home of the page. Arrows are ring messages.

Read shared, hit, no owner::

   A  -- RD_SHARED -->  L        tags hit, no other core holds E or M
   A  <-- RD_DATA(E or S) -- L   E when no other core is a sharer
   A  -- COMP_ACK -->  L         line leaves the tracker

Read shared, hit, another core owns the line::

   A  -- RD_SHARED -->  L
   L  -- SNP_DOWN -->  owner
   owner -- SNP_DATA (dirty) or SNP_ACK (clean) --> L
   A  <-- RD_DATA(S) -- L        owner stays a sharer, owner flag cleared
   A  -- COMP_ACK -->  L

Read unique, and upgrade from a core that is no longer a sharer::

   A  -- RD_UNIQUE -->  L
   L  -- SNP_INV -->  every other sharer
   sharers -- SNP_ACK or SNP_DATA --> L
   A  <-- RD_DATA(M) -- L        sharers = {A's core}, owner flag set
   A  -- COMP_ACK -->  L

Upgrade from a core that still holds S::

   A  -- UPGRADE -->  L
   L  -- SNP_INV -->  every other sharer, answers as above
   A  <-- GRANT -- L
   A  -- COMP_ACK -->  L

Writeback::

   A  -- WRITEBACK -->  L
   A  <-- WB_GO -- L             core is still the owner
   A  -- WB_DATA -->  L          line written, dirty bit set, core removed

   A  <-- WB_ACK -- L            core is no longer the owner, no data follows

A grant leaves the line busy until the completion ack, so no snoop for the
line reaches the core before the data it refers to. The protocol also
depends on the cluster rules in doc/interface.rst, in particular that a
cluster answers a snoop within 16 cycles without waiting for its own
requests, does not request a line while its writeback of that line is
unanswered, and answers snoops from its writeback buffer with the data.

Miss::

   A  -- RD_* -->  L             tags miss, pending-miss record opened
   L  -- MISS -->  H             through L's forward queue
   H  -- MEM_RD -->  bridge      MSHR entry opened
   bridge -- MEM_DATA -->  H
   H  (forward lookup again)
   H  -- FILL -->  L'            L' is where the page lives now
   L' installs the line, requester in the directory
   A  <-- RD_DATA -- L'
   L' -- FILL_ACK -->  H         MSHR entry retires
   A  -- COMP_ACK -->  L'

Because the home bank and the live bank are the same for a page that never
moved, most misses stay inside one bank. The MISS goes from the tag block to
the bank's own MSHR through the home queue, and the FILL and FILL_ACK come
back to the bank's own endpoint through the stop bypass.

MSHR and pending-miss records
-----------------------------

At most one miss per OS line is in flight in the whole L2. The first miss to
a line at the live bank opens a pending-miss record in the busy-line tracker
and goes to the OS home as MISS. A later miss to that line, while the record
is open, goes as MERGE. A MERGE attaches to the MSHR entry (up to four per
entry) and never opens one. MISS and MERGE enter the MSHR through a two-entry
queue, whose ready depends on its count alone, and are handled at its head one
cycle after they are taken. The MSHR answers RETRY to the agent for a MERGE
that reaches the head after the fill has left, that finds no entry, or that
finds the entry full. A MISS for a line whose entry has already sent its fill
waits at the head of the queue until the entry retires, and the requests
behind it wait too.

When the memory data returns, the MSHR reads the forward table again and
sends the fill to the bank where the page lives now, under a fill credit of
one per home and live bank. The fill carries the first requester and the
merged requests. The live bank installs the line only if the frame is
unlocked, still holds that OS page, and has an open pending-miss record that
matches the fill. Otherwise it answers FILL_NACK, and the MSHR retries after a
fresh forward lookup. The MSHR keeps the entry and its data until the fill is
acked.

The merged requests wait in the fill buffer entry and enter the pipeline
straight from it, where they now hit. Two rules from the protocol models keep
this deadlock-free. FILL_ACK, and with it the fill credit, is sent only when
the last merged request has left the fill buffer entry. When the first
requester's completion ack retires the line's tracker entry while merged
requests still wait, the entry passes straight to the first of them instead
of returning to the free pool.

A pending-miss record is line state, so a swap moves it with the frame. The
receiving bank keeps the records that arrive in a record store of
TRACKER_ENTRIES (16) slots beside the tracker. Only the line mover reserves
a slot, and demand's records reach the store only by the trades below, so a
stream never waits under the lock for room that demand holds. Every lookup of the tracker searches the store as
well, and a later miss, a merge, a writeback, a maintenance command, a fill
and an engine operation see a record in the store exactly as they would see
it in the tracker. A line has at most one record, in one of the two places.
When a record leaves a slot, the slot's index retires like a tracker entry,
which wakes a maintenance command that waits on the record.

A fill that finds its record in the store still needs a tracker entry for
the completion ack and the merged requests. It takes a free entry, or, when
no entry is free for demand, an entry that holds another line's pending-miss
record, and that record moves into the fill's slot in the same cycle. The
two records only trade places, so no lookup sees a difference. The fill is
replayed only when every tracker entry is busy and none holds a record, and
such entries finish without the MSHR. We need the trade because demand's
records can fill the tracker while they wait for MSHR entries, and those
MSHR entries may belong to the moved records' own misses, which wait for
exactly these fills.

The store drains by itself into free tracker entries, one record a cycle,
beside any command that writes neither the entry nor the slot. The drain
takes the highest free entry and demand the lowest, and when only one entry
is free and a record waits, demand sees none, so demand cannot keep a record
in the store by taking every entry that frees. A record whose frame is
locked never drains. Its fill is refused until the unlock anyway, and in the
tracker it would hold an entry that demand needs for the whole lock.

A bank finishes XF_RESERVE only with its store empty. Both banks of a swap
reserve before the initiator locks, and after that only the swap's own
stream puts records into either store, because a trade needs a record in the
store and a bank takes part in one swap at a time. So each store is empty at
its own lock, the lock report counts every record of the frame from the
tracker, and a frame brings at most TRACKER_ENTRIES records to the partner,
which is what sizes the store. A one-bank swap moves at most that many
between its two frames. We size from this bound rather than from the 64
lines of a frame, because 64 slots would need four times the compares and a
wider count. The wait comes before either frame is locked, so no request
waits for it, but it delays the start of a swap that already holds its
permit and reservations. It ends once free entries have taken the records
of the earlier swap, or of trades, and the drain's priority bounds it by the
tracker's own retirements rather than by demand's new misses. XF_LOCK keeps
the same check as a guard.

The store is searched at stage B for the line of each lane, with a store
write of the same cycle taken into account, and the result is registered.
At C only that registered bit and the slot's fields join the tracker's own
compare, so the store adds no compare to the stage C decision.

The bridge acknowledges a memory write as soon as the line is in its write
buffer and holds any later read of the line until the write response. The
eviction buffer keeps the line, and requests to it wait, until that
acknowledgment. A held read is set aside in a park of one entry, so the
reads behind it that name other lines go to AXI first, while a read of the
parked read's own line waits behind it. The parked read and the queue head
take turns at the write side's one hold compare.

Bank pipeline
-------------

A bank's tag pipeline has two issue lanes that run side by side through
stages A to F and never stall after the pick. Lane D carries demand: repairs,
tracker passes, fills, replays of parked and handed-over requests, and
ingress slots. Lane E carries the line mover's engine operations. Each lane
has its own stage registers and its own stage C decision
(zl2_tagdir_decide for lane D, zl2_tagdir_engine_decide for lane E), and
the two share the tag array, the data array and the structures listed under
Shared structures below.

Stage A (zl2_tagdir_sched) picks the lane-D operation in the order repair,
tracker pass, fill, replay or ingress slot (the slot goes first while an
eviction entry is kept for a maintenance command that a full buffer sent
back), and in the same cycle one engine
operation for lane E. It starts the tag reads of both picks and the remap
read of the lane-D pick. Stage B reads the tag words and merges each with
the write buffer. Stage C decodes the ways, makes the decision, writes the
tag, tracker and queue entries in the same cycle, and starts the data read.
Stage D writes the data array. The data array registers every access in
front of its macro rows, so a read started at C reaches the macros at D and
its corrected line arrives at F, which sends the read data, the victim's
line or the engine answer. Stage E only carries the operation along. An
operation that C cannot finish goes back to its source (a slot action, a
fill code, a repair retry, or an engine answer with retry) and is offered
again later.

Three sources offer their operation from a register, so that their own
choice never runs into the stage A pick. The request slots (zl2_bank_ingress)
pick the next slot a cycle ahead into an offer register, which holds the
slot's number and a copy of its flit. The offer is loaded while it is empty
and in the cycle it is taken, from the round-robin pick over the other ready
slots, in which slots with a promised tracker entry go first (Waiting
requests), or, when none is ready, straight
from a request that arrives in that cycle with no earlier request to its
line held in a slot. A request to an idle bank is therefore offered in the
cycle after its ejection as before, and only a slot that waits behind
another one or becomes ready again after a wait loses a cycle. The slots also register the slot
action of stage C and act on it one cycle later, so a request sent back
at C is offered again three cycles after C at the earliest, and a finished
request returns its credit one cycle later. The fill buffer chooses the
next entry to pass a cycle ahead into a candidate register. The candidate
is offered while its entry still wants to pass (for a merged request, while
the line's tracker entry waits for the handoff), and a new one is chosen in
the cycle it is taken or drops out. A landed fill therefore reaches stage A
one cycle after it could be picked. Engine operations wait in a six-entry
queue in zl2_tagdir_engine, which takes a push from each of the mover's two
ports in a cycle. Its two readies depend on its free entries only, so the
mover loads its next operations without waiting for the pick. The queue
keeps its entries in fixed places with an age order, so lane E can take any
entry and not only the oldest.

Waiting requests
~~~~~~~~~~~~~~~~

A request that stage C cannot serve yet sleeps in its slot. It waits for
the tracker entry that holds its line, for the eviction entry that holds
its line, or for a tracker entry when none is available to it. If every
sleeper woke at the retire and raced for the line, the round-robin pick
would hand the line to whichever slot it reached first, and under a steady
load that can be the same slot every time. The slots therefore keep two
orders, the line order and the tracker queue, and only the requests whose
turn it is wake.

Requests to one line reach stage C one at a time, in the order in which
they were placed in their slots. When a request other than MISS or MERGE is
placed, its line address is compared with the last request of the same line
that is still held in a slot, and the new slot records that slot as the one
ahead of it. A slot with a request ahead of it stays out of the pipeline
pick and the park pick. It is released in the cycle after the request ahead
has left its slot (finished at C, parked, or moved to a queue). Requests
placed in one cycle are ordered port 0, port 1, then the local slot. Only
the first request of a line can therefore sleep on the line's tracker or
eviction entry, and a retire or a release wakes at most that one slot. A
request that arrives while an earlier request to its line is held is never
offered straight from the port.

This gives the bound for a busy line or eviction entry. While a request
waits in its slot, its line is granted to other slot requests at most once
for each request to that line that was held in the bank's slots when
it was placed, so at most the slot count less one times. With four
requesters looping on one line, a waiting request sees at most three grants
of the line to others. Merged requests of a fill, replays of parked or
handed-over requests and the line mover do not come from the slots and are
outside this count.

For example, take four requests to one line placed in slots 0 to 3 in the
order 1, 0, 2, 3. Slot 1 reaches C first and takes the line. Slot 0 then
passes C once and sleeps on the line's tracker entry, while slots 2 and 3
wait behind it without a pass. When the entry retires, slot 0 alone wakes
and takes the line, and a new request to the line placed in the freed slot
1 waits behind slot 3.

A request that stage C sends back for want of a tracker entry joins the
tracker queue and takes the next ticket. The queue counts the entries it
has promised (P), and the ingress counts the free entries (F) from the
tracker's busy vector. In every cycle in which F exceeds P and no member is
refused (below), the queue releases the members with the lowest tickets, as
many as F - P, and promises each of them an entry. A released member wakes
and is picked ahead of the slots without a promise, so several members
travel down the pipeline at once, each against its own entry. At stage C a
member may take any free entry, while a slot request without a promise may
take one only if F exceeds P and no member is refused. Requests that need
no tracker entry pass whatever the queue holds. F sees a take at C from the
next cycle, and P keeps a used promise for one cycle more, so the count
errs toward fewer spare entries.

We let a request without a promise take an entry that the queue promises in
the same cycle, because both decisions see the same count. A freed entry
then goes to the request already at C instead of idling while the released
member travels there, which test_bank_throughput needs. The member that
finds no free entry at C is refused. It keeps its ticket and promise and
wakes in every cycle in which an entry is free. While any member is
refused, the queue releases nobody and only promised requests take entries,
so every member already promised is served before anyone else. A take by the record
store of a swap can refuse a member in the same way. On any other outcome
at C, including a send-back for a busy line or a full response queue, and
when it parks, a member leaves the queue and its promise is returned. It
takes a new ticket if it later finds no entry.

With S slots and E tracker entries, other slot requests are given tracker
entries at most 3S + E + 3 times (118 in the full build) while a request
stays in the queue, from its send-back to the pass that takes an entry.
Before its release, entries go to the members ahead of it (at most S - 1)
and to at most one request without a promise in each cycle that releases
someone, or in the cycle of its join (at most S + 1). Once released, it is
picked within one round of the promised slots, behind at most four
requests already between the offer register and stage C (S + 3). After a
refusal only the members already promised take entries (E - 1), and one
request more in the cycle in which the refusal acts. A maintenance command
offered ahead of the pick (Maintenance), fills, replays and the record
store are not counted. For example, with F = 3, P = 1 and tickets 8 to 10
waiting, tickets 8 and 9 are released together. A read hit without a
promise that reaches C in that cycle takes an entry, so one of tickets 7 to
9 finds no entry at C. It is refused and takes the next free entry before
ticket 10 is released.

Picking the two lanes
~~~~~~~~~~~~~~~~~~~~~

Demand is picked exactly as if lane E did not exist, except for the
one-cycle data hazard below. Lane E then takes the oldest queued engine
operation that fits beside it and that no older entry holds back. An
operation fits when all of these hold:

* its tag sub-bank differs from that of the lane-D pick,
* its data sub-bank is not written at D by the operation of either lane now
  at stage B,
* it needs a shared port (below) only when lane D picks nothing,
* lane D picks no replay in the same cycle,
* the write buffer has room for three more writes behind those in flight,
* the lane-E holding register is empty and no repair pass waits,
* no demand source was held back in this cycle by an engine write at B.

Sub-banks are chosen by set bits 1:0 in both arrays, so the two picks of a
cycle are always in different sets. EOP_REPLAY is demand and only goes down
lane D, and lane E picks nothing beside a replay, so the two lanes never
answer the mover on one channel in the same cycle. Other engine operations
take lane D only as installs in a cycle without demand (Installs in lane
D). A replay takes a cycle in which no ingress slot is
ready, or goes ahead of a ready slot once it has waited REPLAY_WAIT_MAX
(4) cycles, and that wait starts over at every replay. A burst of 16
replays after an unlock therefore costs a request in an ingress slot at
most one cycle in every five that it waits, and even with a slot ready in
every cycle the 16 replays are done within 80 cycles, not counting the
cycles taken by repairs, tracker passes and fills, which go ahead of both.

An entry is held back by every older entry of the same line index (set bits
5:0) and by every older replay, and a replay is held back by every older
entry. Operations of one line index therefore leave the queue in the order
the mover gave them, and so do operations of one set, because a set lies in
a single line index. A replay leaves only as the oldest entry, and nothing
passes it. Operations of different line indices touch different sets, so
their order matters only for the shared ports and quotas, which answer
retry, and the mover already takes answers in any order because a retried
operation comes back after younger ones. The repair pass of
zl2_tagdir_engine_answer still goes ahead of every queued entry.

The order is kept in the queue's own flops. When an operation is queued it
records which valid entries are older than it and which of those hold it
back, so stage A only masks these bits with the valid bits. Stage A then
makes lane E's choice five times from flops, once for each sub-bank that
lane D may pick in and once for lane D picking nothing, and the demand pick
only selects one of the five. Lane E's tag read address therefore does not
wait for the demand pick to finish. For example,
with an extraction at index 4 waiting at the head because lane D's pick
uses sub-bank 0, an install at index 5 behind it goes down lane E in the
same cycle, while an exchange at index 4 behind both waits for the
extraction.

Three more things keep that address short. The demand pick that selects the
choice is the source order alone, without the write buffer, array and scrub
checks, because when those close stage A lane E needs more room and picks
nothing anyway. Whether an entry's frame has drained (no open record and no
busy entry in the lock report) is registered, one cycle behind the report.
This is safe because the mover queues no extraction of a frame in the
cycles around its lock and unlock, and because under the lock the report
turns busy again only through the swap's own work on an index whose line
has already left. For example, when a line that found no way goes to the
eviction buffer at index 3, an extraction at index 7 picked while the bit
still lags goes beside lane D without a tracker lookup, which is right,
since no tracker entry holds its line. And the pick drives only the
address and the write bit. The picked entry keeps its place until the end
of stage B, because a push only takes an entry that was free at A, so stage
B reads the entry's other fields through the registered select.

The data array is one single-port macro per sub-bank. A read started at C
reaches its macro at D, and a write issued at D reaches it at E, so an
operation that writes, picked at t, meets at its macro the read of an
operation picked at t+1 in the same sub-bank. For example, a lane-E install
picked at t writes sub-bank 1 at t+4, and a demand read of sub-bank 1 picked
at t+1 reaches the macro in the same cycle. Each lane's pick therefore masks
the data sub-bank that an operation of either lane at stage B may write. When
lane E's stage B write holds back a demand source, lane E picks nothing in
that cycle, so in the next cycle stage B has no lane-E write and demand goes
ahead. Demand waits at most one cycle for lane E.

Tracker lookups, the stage C compare of a line against the busy-line
tracker, go through the one look port of zl2_tracker, which lane D may use
for any operation. Lane E needs it for EOP_SCAN and EOP_RESERVE, which run
before the lock, and for an EOP_EXTRACT or EOP_EXCHANGE in a locked frame
whose lock report is not yet clear or still counts an open pending-miss
record. Such an operation is picked only in a cycle in which lane D picks
nothing, so the port is never given to both lanes. The lookup is what lets
the stream start before the drain ends. A line that a tracker entry holds
in any state but an open pending-miss record is answered retry with nothing
changed, and the mover offers it again later. Once a frame has drained, no
record can open on it, so the extractions of a frame without records never
need the port.

Installs in lane D
~~~~~~~~~~~~~~~~~~

A one-bank swap needs three engine operations per line index, and a single
engine port cannot issue them fast enough (Budgets). Lane D therefore runs an
engine install in a cycle that demand does not want, and the mover issues an
install beside its other operation.

In a cycle in which stage A is open and no demand source is offered at all
(no repair, tracker pass, fill candidate, replay at the front of the engine
queue or valid ingress slot, whether or not it could be picked), lane D may
take an EOP_INSTALL, but never the cycle of the entry that lane E would take
with lane D empty, the oldest ready one. When that entry needs a shared port
lane D stays empty. Otherwise lane D takes that entry if it is an install,
or else the oldest ready install in another sub-bank. Ready means the same
as for lane E: no older entry holds it back, no operation at B writes its
data sub-bank, the write buffer has room for three, the holding register is
empty and no repair pass waits. Lane E then takes its choice for the
install's sub-bank, exactly as beside a demand pick in that sub-bank, so the
two engine picks of a cycle are in different sub-banks and different line
indexes, and every cycle without demand takes the oldest ready entry. The
install's sub-bank selects lane E's choice without the room checks, as the
demand sub-bank does, which keeps the write buffer count off lane E's tag
read address.

For example, with an extraction at index 4 and an install at index 9 queued
and no demand offered, the install goes down lane D and the extraction down
lane E in the same cycle. An install at index 8 would stay, because it
shares sub-bank 0 with the extraction, which lane E could then not take. If
the extraction must close a pending-miss record, lane D stays empty and the
extraction takes lane E with the shared ports. Installs must not take the
idle cycles that such operations wait for, or a frame with a record open for
the whole stream would need about twice as many idle cycles.

The review also asked both engine picks to leave out the data sub-bank of
every demand source that is offered, picked or not (D2 in
doc/design_review.rst). That is not built, because it puts the sources'
addresses in front of lane E's whole choice and took lane E's tag read
address 268 ps past the cycle (``make synth-unit UNIT=zl2_tagdir_pipe``). A
source that lost lane D to a higher one can therefore meet a new engine
write at B in the next cycle and wait a second cycle.

Only installs take lane D. An install answers no line, so the mover's
outgoing queue and receive window still take at most one line a cycle. It
reads no data, so lane D's corrector keeps serving demand alone. And one
operation in three of a one-bank swap is an install.

zl2_tagdir_install carries an install in lane D from B to F. It uses lane
D's tag read port, its place in the write buffer and its data write port at
D, and lane D's demand stage registers carry nothing in that slot. It is
decided at C by a second zl2_tagdir_engine_decide with the kind tied to
EOP_INSTALL, with its own set word and victim decode (a second
zl2_tagdir_lane). At C it is lane D's operation, so it owns the tracker
command port (for a carried record) and the eviction allocation port (for a
line without a place). Lane E's operations that need those ports still wait
for a cycle in which lane D picks nothing at all, so a port never has two
users. LANE_E_EV_QUOTA and LANE_E_TRK_QUOTA count the engine's entries from
both lanes. The answer leaves at F on the second answer channel
(``eop2_rsp_*``), which carries only the kind, id, retry, ok, way and
quarantined fields. The lane chooses the channel and not the port, so an
install from either port may be answered on either channel. A replay is a
demand source, so it never runs beside an install in lane D, and the first
channel keeps one answer a cycle.

An install reads no data, so it can only meet a tag parity error, at C. Its
event goes to the holding register, which has nine entries, six for lane E
and three for installs in lane D at A, B and C. Both engine picks need the
register empty, and the register takes up to three events a cycle (lane E
at C and F, and an install at C).

The write buffer rule does not change. With an install in lane D and a
lane-E pick in one cycle, the room for three covers the two engine writes
and demand's write in the next cycle, because lane D picked no demand in
this one. The install at B is lane D's stage B writer, so both lanes' picks
mask its data sub-bank. A demand source that an engine write at B holds back
stops both engine picks, and it is offered, so demand still waits at most
one cycle.

The mover issues up to two operations a cycle. Its second port
(``eop2_*``) carries only the install at the head of the window, beside
whatever the first port issues (an extraction, an exchange, a retry or a
tracker reservation). Window slots still leave in sequence order, and an
exchange at the head still goes on the first port. The second port loads
only while the engine's second ready is high, and not in a cycle in which
the first port reads the window for a retry, because the window RAM has one
read port. Otherwise the install at the head goes on the first port, so a
queue kept one entry short of full by the first port cannot shut installs
out. The engine queue takes a push on each port in a cycle, with the first
port's entry counted as older. The first port is ready with one free entry
and the second with two, both from the registered valid bits. The mover
takes an answer on each channel in a cycle, its window frees up to two slots
and returns up to two credits a cycle, and each channel has its own retry
queue, of which the first channel's is served first.

Shared structures
~~~~~~~~~~~~~~~~~

Demand claims every shared structure first in every cycle. The tracker
lookup and command port and the eviction buffer's allocation port are lane
E's only in a cycle in which lane D has no operation at C. A lane-E
operation that needs one of them otherwise is answered retry at C before it
changes any state, and lane D never waits for lane E.

.. list-table::
   :header-rows: 1

   * - structure
     - lane D
     - lane E
   * - tag array
     - one read a cycle
     - one read in another sub-bank
   * - tag write buffer
     - one write a cycle, picked while the buffer has room for it
     - one write a cycle, picked only while the buffer has room for three
   * - data array
     - one read and one write a cycle
     - one read and one write in other sub-banks, own corrector
   * - tracker lookup
     - any operation
     - only in a cycle in which lane D picks nothing
   * - tracker command
     - any operation
     - only with lane D empty at C, at most LANE_E_TRK_QUOTA (2) reserved
       slots of the record store
   * - eviction buffer allocation and data
     - any operation
     - only with lane D empty at C, at most LANE_E_EV_QUOTA (2) entries
   * - error port
     - first
     - lane-E events wait in the holding register
   * - reservation table lookup, remap lookup, ring queues
     - only lane D
     - not used

The tag array takes two reads a cycle in different sub-banks. Each lane's
tag write is registered and then placed in the write buffer, which now has
WBUF_DEPTH = 12 entries and drains into every sub-bank that neither read
uses, up to four entries a cycle. The buffer cannot overflow, because a pick
is made only while the entries, the staged writes and the writes of both
lanes at B and C leave room for it. Lane E needs room for three, its own
write and demand's in this cycle and demand's in the next, so it never
takes a place that demand would need, and demand is never held back by
lane E's writes. A write to a set already buffered replaces that entry in
place, so the buffer never holds two versions of one set. With four writes
at B and C, lane E is held back only while more than five entries and
staged writes wait.

An engine operation that is known at A to need one of these ports (a scan,
a reservation, an eviction, a quarantine, a tracker reservation or release,
an operation that carries a record, and an extraction of a frame that still
has records) is picked only in a cycle in which lane D picks nothing, so it
finds the ports free at C. An install or exchange that turns out at C to
need an eviction entry is retried if lane D is busy at C. The eviction data
of a lane-E operation then comes at F in a cycle in which lane D sends
none, because both lanes take three cycles from C to F.

Lane E holds at most LANE_E_EV_QUOTA (2) eviction entries and at most
LANE_E_TRK_QUOTA (2) reserved slots of the record store, and an operation
that would pass its quota is answered retry. zl2_tagdir_lane counts its own
eviction entries from the allocation index and the buffer's busy vector, and
zl2_tagdir_engine the reserved slots from the store's reserved vector. The
quotas come from Budgets. A demand fill at the test load keeps six eviction
entries, which its own victims do not fill, and all 16 tracker entries,
because lane E writes records only into the store and records of a locked
frame stay there. The store's slots share the tracker's command port, so
lane E still writes them only with lane D empty at C.

Same-set rule
~~~~~~~~~~~~~

The two lanes meet only on the ways and the pseudo-LRU bits of a set, and
the rule is that each lane sees every change the other made to a set before
it decides on that set. The two operations in one stage are always in
different sets, because they were picked in different sub-banks, so no two
lanes write one set in the same cycle. An operation at B compares its set
with the stage C writes of both lanes and takes the matching one at C (the
bypass of the protocol models, now from two writers), and the write buffer
and its staged writes cover every earlier write. Ways that lane E reserved,
vacated or installed and that the mover's table does not show yet (the
operations in lane E's stages D, E and F and a line waiting for its repair
pass) are held from victim choice in both lanes. Lane D reads the mover's
table at B (Stage C timing), so its mask also holds the operation that
left F in the cycle before. A demand fill writes its
tag at C, so lane E sees it through the bypass in the next cycle. A demand
victim is therefore never a way that lane E reserved, installed or vacated
in this or the previous three cycles, and a lane-E reservation never takes
a way that demand filled. zl2_tagdir_checker asserts that the stage C
tag writes of the two lanes are never in one set, and that a demand victim
is never a way that lane E holds.

An install in lane D is lane D's writer at C, never beside a demand write,
so the bypass still has two writers. Its way is held from victim choice in
both lanes from D to one cycle after F, as for a lane-E install, and the
held ways of the two engine decisions are ORed. zl2_tagdir_checker also
asserts that an install enters lane D only in a cycle without an offered
demand source, that only one operation owns the tracker command and
eviction allocation ports at C, and that the second channel answers only
installs, which carry no line.

Stage C timing
~~~~~~~~~~~~~~

The lock frames are compared with the operation's frame at B, and stage C
receives one bit per frame, which it only ANDs with the frame's lock valid.
An operation at B in the cycle a lock is set is therefore treated as if it
had passed C before the lock, which the mover's eight-cycle settle after
the lock already covers, and an operation compared at B before an
unlock never parks after it. The match of a locked frame's set with the
operation's set, with the lock valid, and the frame's tag are registered at
B too, so stage C only compares way tags with flops, in parallel with the
hit compare. A victim in a frame locked while the operation was at B is
tracked like any eviction, so the drain waits for it. Lane E's stage C reads only the lane-E
registers and its own victim decode, so its decision does not pass through
lane D's.

The victim choice of both lanes also starts from flops. The tracker looks
up the busy ways of each lane's set at B, and zl2_tagdir_pipe registers
them together with the tracker command of the same cycle, because only a
command can make a line busy. A way freed in that cycle therefore stays
busy for one cycle more, which at worst sends a fill to another way or back
for a retry. The register sits in the pipe and not in the tracker so that
the path from it through the victim entry to the eviction buffer's
allocation (``ev_alloc_tag``, ``ev_alloc_sharers``) is timed inside the tag
pipeline's own cycle. zl2_bank_csr registers every event before its
counter, so a counter counts an event one cycle after it happens, and a
local hit, which the pipe registers too, two cycles after its stage C.
Lane D reads the mover's reserved ways of its set at B as well. The table
gains a way one cycle after lane E's answer at F, so the engine holds that
way from lane D's choice for one cycle after F (stage G of its held
mask), and C skips every way it skipped when both lookups were made at C.

The tracker's line lookup is made at B too. For each lane, the tracker
compares the line at B with what each entry will hold in the next cycle,
counting the command, the drain and the acks of the same cycle, and
registers one hit bit per entry. Stage C only selects the hit of its lane,
so it sees exactly the answer of a compare at C. The eviction buffer
likewise registers its free vector a cycle ahead, so the free entry that
stage C and the ingress see is the same as before.

The tag write words of both lanes are registered in zl2_tagdir_pipe at the
end of stage C, and zl2_tagdir_array places them in the write buffer in the
next cycle, as before. The set word is the last thing C builds, and the
register keeps it inside the tag pipeline's own cycle.

Lane-E errors and answers
~~~~~~~~~~~~~~~~~~~~~~~~~

An extraction has invalidated its line by the time its data reaches F, so a
lane-E answer is never retried after C. The answer leaves at F on the
first answer channel, which only one lane uses in a cycle. An error event of
a lane-E operation (an uncorrectable data error or a tag parity error) goes
into the lane-E holding register in zl2_tagdir_lane, which has nine entries,
one for each lane-E operation that can be past stage A and three for
installs in lane D (Installs in lane D). The oldest entry
goes to the bank's error port in a cycle in which no demand event, remap
event or busy log takes it, so events are delayed but never dropped. Lane E
picks only while the register is empty, so its operations at B to F, the
new pick and the installs in lane D never bring more than nine events.

A line that is already poisoned is not a new error. It was logged when it
was poisoned, and the poison bit it carries is the record of that. An
extraction or exchange of a poisoned line answers poison and leaves
uncorrectable clear, logs nothing and counts no uncorrectable error, and the
line moves with its poison as before.

Modules
~~~~~~~

Each module below owns one part of this, and the signals named in the last
column are the only ones that cross its boundary.

.. list-table::
   :header-rows: 1

   * - module
     - owns
     - boundary
   * - zl2_tagdir_sched
     - stage A picks of both lanes, the sub-bank, write-buffer and
       shared-port rules, the lane-D stage B registers
     - ``slot_*``, ``trk_op_*``, ``fill_op_*``, ``ecc_*``, ``eng_*``,
       ``le_*``, ``b_*``
   * - zl2_tagdir_victim
     - way decode, hit way, tag parity, pseudo-LRU victim, held inverse
       sets, one instance per lane
     - tag word and tag in, ``victim_*``, ``hit*``, ``plru_next`` out
   * - zl2_tagdir_decide
     - lane-D stage C directory decision and message formation
     - stage C registers and lookups in, ``dec_*`` out
   * - zl2_tagdir_maint_decide
     - stage C decision of a maintenance command, instantiated in
       zl2_tagdir_decide
     - the same lookups in, ``maint_*`` out, of which zl2_tagdir_decide
       passes on the outcome and merges the rest into its ``dec_*``
   * - zl2_tagdir_engine
     - engine operations: their six-entry queue with a push from each port,
       its oldest-fit pick and the pick of an install in lane D, the replay
       stages beside lane D, the lane-E stage registers B and C, and the
       shared-port and quota retries
     - ``eop_*`` port, ``eng_*`` and ``le_*`` to the scheduler, the
       commit and the arrays
   * - zl2_tagdir_lane
     - lane-E stage C set word with the bypass from both lanes, its victim
       decode and lock compare, the set word it writes back, the
       eviction-entry count and the holding register
     - lane-E stage B and C fields in, lookups and ``wr_*``, ``err_*`` out
   * - zl2_tagdir_engine_decide
     - stage C decision of a lane-E operation, inside zl2_tagdir_engine
     - the operation's C fields and the stage C lookups in, ``dec_*`` out
   * - zl2_tagdir_engine_answer
     - lane-E stages D to F inside zl2_tagdir_engine: the data write, the
       eviction line and the answer at F, the repair pass of a clean line
       extracted with an uncorrectable error, and the ways held until the
       mover's table shows them
     - C outcome and ``dec_*`` in, ``eop_rsp_*``, ``le_wr_*``,
       ``le_ev_data_*``, ``fix_*`` and ``held_ways`` out
   * - zl2_tagdir_install
     - an install in lane D from B to F, with its own set word, victim
       decode, decision and answer stages, inside zl2_tagdir_engine
     - the entry's B fields and lane D's tag word in, ``ld_*`` ports of lane
       D and ``eop2_rsp_*`` out
   * - zl2_tagdir_pipe
     - stage C commit of both lanes: tag writes, quarantine, tracker,
       eviction and queue pushes, slot and fill outcomes
     - ports of the tag pipeline
   * - zl2_tagdir_readout
     - lane-D stages D, E and F, uncorrectable-error repair queue
     - ``c_*`` of a committed operation in, ``wr_*``, ``dat_push_*``,
       ``ev_data_*`` out
   * - zl2_tagdir_egress
     - snoop issue and credits, forward queue and REQ credits, home queue to
       the own MSHR, response and read-data queues
     - ``*_push_*`` in, ring injection out

The data array (zl2_data) has four set-interleaved sub-banks on the tag's
set bits, each a single-port RAM with its inputs registered in front of
every macro row. It takes a lane-D read and write and a lane-E read and
write in one cycle in four different sub-banks, and a scrub write in a
sub-bank that none of them uses. Lane E's read has its own corrector, and
its line goes to zl2_tagdir_engine only, never to the ring. The lane-D read
path keeps its register stages, so the local read hit stays at 12 cycles.

Maintenance
~~~~~~~~~~~

A maintenance command runs through the tag pipeline as a MAINT request, so
it meets the same checks as a core request: the stale check and forwarding,
the park buffer when its frame is locked, and a wait in its ingress slot
while the line has an entry in the tracker or the eviction buffer. Besides
the credited slots, every bank has one local slot without a credit, which
zl2_maint fills with a command from zl2_csr or with one that must run again
in this bank. One command runs at a time on the chip, so that slot, one
tracker entry, one eviction entry and a few registers in zl2_maint are all
it ever holds. Stage C only adds the MAINT case to its decision, and the
outcome reaches zl2_maint one cycle later through a register.

By address, zl2_csr hands the command to the line's OS home bank, which puts
it in its local slot with the page's identity frame as cpn. A stale command
is forwarded like a stale request, from the home to the live bank or from a
bank that lost the page back to the home, and it waits or acts where the page
lives. Stage C then decides as below.

.. list-table::
   :header-rows: 1

   * - line found at stage C
     - stage C
     - the command ends
   * - remap parity error
     - nothing
     - at once, cause 3
   * - set quarantined
     - nothing
     - at once, cause 2
   * - not in the set
     - nothing
     - at once, FOUND clear
   * - clean of a poisoned line, or of a clean line that no L1 owns
     - nothing
     - at once
   * - clean, an L1 owns the line
     - takes a tracker entry that snoops the owner down (SNP_DOWN) and
       clears the owner flag. The entry's pass stores dirty snoop data and
       sets the dirty bit, and the command runs again from the local slot
     - on a later pass
   * - clean of a dirty line that no L1 owns
     - copies the line into an eviction entry with no sharers to snoop, and
       holds the line in a tracker entry (T_MAINT) meanwhile
     - when the eviction entry frees. The tracker entry then makes a pass
       that clears the dirty bit, or keeps it after an error
   * - invalidate or flush
     - removes the line into an eviction entry with its sharers, which are
       back-invalidated (SNP_INV). A flush writes the line if it or a snoop
       answer is dirty, and an invalidate drops everything without reading
       the line
     - when the eviction entry frees

A command that finds no free eviction entry, a full forward queue or a full
park buffer goes back to its slot, which then stays out of the pipeline pick
for 15 cycles, or until a tracker entry retires or an eviction entry frees.
The command therefore takes at most one pass in 16 cycles while it cannot
proceed, and the slots behind it keep their share of the pipeline.

A full eviction buffer needs one more rule, because fills are offered again
as soon as they are sent back and rank above the slots at stage A, so they
would take every entry that frees first. While a maintenance command waits
in one of the bank's slots, and from a pass that a full buffer sent back
until the command's next pass, every other operation of either lane sees a
free eviction entry only when two are free, so the next entry that frees
stays for the command. A command that stage C sent back to its slot for a
full buffer is also put first once an entry is free, until its next pass.
Its slot skips its backoff and is offered before the other slots without
moving the round-robin pointer, and stage A takes the offered slot ahead of repairs, tracker
passes, fills and replays. The command therefore waits for at most one
eviction entry to free, and after such a refusal its next pass reaches C
within 16 cycles of the release, counting only the cycles in which stage A
is open and the read-data queue has room. zl2_tagdir_checker asserts both. A
command replayed from the park or handoff buffer keeps the entry as well,
but its retry is offered as any replay, and a command before its first pass
has no priority, so only the kept entry waits for it. For example, a flush
is sent back while all eight entries wait for their write responses. When
entry 3 frees, a fill that needs a victim entry is sent back too, and the
flush passes C a few cycles later and takes entry 3.

A write is a MEM_WR with aux[0] set, so the bridge sends WR_ACK only after
the AXI write response, and the eviction entry frees on it. WR_ACK with
aux[2] ends the command with cause 4 and WRITTEN clear. The bank where the
command ends sends MAINT_DONE to the line's OS home, and the home bank (or
the bank that ends the command when it is the home) raises m_maint_done.

By set and way, zl2_maint first runs two probe passes through the local slot.
The first reads the named way of the set, and the second reads the inverse
entry of the frame that the way's tag and the set name, and checks that the
way still holds that frame. The command then runs by address with the frame
as cpn and the occupant's PA. A pass that finds the frame stale (a swap took
the page away after the probes) is forwarded like a stale command by address,
with the set-and-way bit cleared, so the command follows its line to the new
frame and ends where the line is, reported through the OS home as any command
by address. A locked frame parks the last pass like any other.

Probes themselves are never parked, because a probe carries no line address
that the park buffer could sort at the unlock. Instead each probe outcome
tells zl2_maint where its way stands in a swap, from flops that the
pipeline loads at stage C beside the outcome:

* the locks whose frame covers the probe's set, taken from the lock compare
  at B and ANDed with the lock valid at C,
* whether the mover holds the named way, from its reserved ways and the
  pipeline's own held ways (the same vector that victim choice skips),
* whether a locked frame still has a line in the set, the OR of the locked
  ways that victim choice already computes.

zl2_maint counts the way as a locked frame's when it holds a line under that
frame's tag, or when it is empty, the mover holds it and the frame has no
line left in the set, which is what an extraction leaves behind. Such a way
sends the frame probe to the lock frame and the last pass after the page
that leaves that frame. zl2_maint copies that page number from the line
mover's command port (xf_cmd_page_out, and xf_cmd_page_in for the second
frame of a one-bank swap) each time the mover takes a command. The last
pass is an ordinary command by address with the lock frame as cpn. Before
the tables change it parks and is handed to the partner at the unlock, and
after that it is stale and is forwarded through the OS home to the new
frame, where it may park again. Either way it acts on the line in its new
frame, and it waits no longer than a request to the page being swapped, or
one that the full park buffer refused.

For example, in a swap of bank 1's frame F to bank 3, the mover extracts
line 2 of F from way 0 of set 2 a few cycles before a flush of that way
arrives. The way probe finds way 0 empty and held, and no line of F left
in set 2, so the frame probe goes to F and the last pass is a flush of line
2 of the page leaving F, with F as cpn. It parks, is handed to bank 3 at
the unlock and writes the line from there.

A way that the mover reserved for an arriving line before the lock was empty
when the lock was set. Under the lock it looks like an emptied way, and once
the arriving line is in it, like a way holding the frame's line, so following
the leaving page's line of that index would act on a line that never sat
there (a parked load can bring that line in at its new frame). The mover's
line table therefore marks a way taken by EOP_RESERVE until the swap ends,
and an extraction of that index clears the mark. zl2_maint looks the named
set and way up in that table and registers the answer, so it arrives with
the probe outcome. A probe of a marked way under the lock ends the command at
once with FOUND clear.

An unmarked empty held way in a set that both frames of a one-bank swap
cover could have held the line of either frame. zl2_maint then holds that
probe back until both locks drop and sends it again, so the command acts on
the way as the swap left it. A lock set while a probe is at B is missed, as
for any operation, and the probe then reads the set as it was before the
lock, because the mover waits eight cycles before it moves anything. Stage
C's decision does not change, and the new logic at C is a 16-to-1 select of
the held-way bit and the OR of the locked ways, both ending at the outcome
flops. zl2_maint compares the way tag with the lock frames' tags from flops
one cycle later.

The clean's read of its line is checked like a demand read, and it starts
only when the repair queue has an entry for it. A dirty line with an
uncorrectable error is then not written, the command ends with cause 1 and
POISONED set, the tracker's pass keeps the dirty bit, and the line's repair
pass poisons it, so the line holds what the command reported. A flush writes such a line as it is, with the
same cause and flags, and logs the error as any read does. A flush or an invalidate that removes a line already
poisoned reports POISONED and logs cause 5 with the line's PA through the
bank's error port.

Remapping and stale forwarding
------------------------------

The forward table at an OS page's home maps the page to its frame, and the
inverse table at a frame's bank maps the frame to its occupant. Both hold
REMAP_ENTRIES entries per bank, 8-way set associative, with parity on every
entry, and the forward entry also mirrors the page's pin bit. Both are indexed
by the log2(REMAP_ENTRIES/8) bits of the page number (of the CPN for the
inverse table) just above the bank bits. An absent entry
means identity. Outside a swap's commit window, Q maps to P at HOME(Q) exactly
when P maps to Q at bank(P).

The agent keeps a 64-entry remap cache per core, looked up in the cycle the
request is accepted, so a hit adds no cycle. A miss uses the identity CPN,
which sends the request to the OS home. A TLB-fill hint that misses the remap
cache sends REMAP_LOOKUP to the OS home, which answers with REMAP_FILL. A map
broadcast rewrites the page's entry in both remap caches of the cluster, and
installs it where the page is absent, taking a free way or the set's
round-robin victim. Without that install every request of a core that never
hinted the page would go to its home and be forwarded from there over the
single bank-to-bank REQ credit, and at a few requests per ten cycles that
path backs up into RETRY loops that last as long as the traffic. A mapping
back to identity removes the entry. A map broadcast that arrives while a
lookup for the same page is outstanding makes the agent drop that lookup's
answer.

Each remap cache has a read port for the cluster's requests and a second
probe port. In a yield cycle the cluster's requests are held off, so that
none reads a mapping being written, and the second ports go to the lookup of
a request that was answered RETRY, then a write (an install from
REMAP_FILL, or a map update, which probes both caches at once), then a hint.
A yield cycle follows every cycle in which one of them waits, and it repeats
while one still waits and no request is presented. A stream of requests
therefore cannot keep the others out, and a retried entry is not issued
until its new CPN is written.

Every request carries its OS line address and the CPN it was sent to. The
receiving bank compares the frame's occupant with the OS page, and on a
mismatch the request is stale. A stale request never touches cache state. If
the bank is also the OS home, it reads its forward table in the same pass and
sends the request on to the live bank. Any other bank forwards it to the OS
home, which redirects it. A stale entry therefore costs at most two extra
trips and never data.

For example, core 3 holds a remap entry that sends page 0x12345 to bank 10,
but the page has since been swapped back to bank 5. Bank 10 finds a different
occupant in the frame, is not the home, and forwards the request to bank 5.
Bank 5 is the home and also holds the page, so the request is served there,
and the next map broadcast fixes core 3's entry.

Migration
---------

The counters (zl2_heat), the placement logic (zl2_place), the swap engine
(zl2_mig) and the line mover (zl2_mig_xfer) sit in every bank, and the
migration arbiter (zl2_mig_arb) and the proximity table (zl2_prox) once in
the top. The tag pipeline reports its accesses to the counters, whose
triggers reach the swap engine through placement.

Each bank keeps a counter table with one set per page set (32 in the full
build) and 16 ways. An entry holds the valid bit, the frame tag, a 6-bit
saturating counter per cluster, the maximum and second maximum, the maximum
cluster, the cluster sharer vector, the accesses since the last sharer
joined, and a pin bit. Every demand request served at the live bank updates
its frame's entry. When the bank is not local to the requesting cluster, the
triggers are checked. The sharer-mode trigger fires when the page has more
than one sharer, the maximum less the second maximum is below T1 and the
accesses since the last sharer joined exceed T2. The solo-mode trigger fires
when the page has one sharer or the maximum less the second maximum is at
least T1, and the requester is the maximum cluster.

A solo page goes to the less loaded of the requester's two local banks. For a
shared page, the chip's proximity table indexed by the cluster sharer vector
(2^clusters entries, built by a Verilog constant function) gives the four
banks with the lowest summed ring distance to the sharers. The migration is
cancelled if the page's current bank is among them, and otherwise goes to the
least loaded of the four. A bank's load is its number of valid counter
entries, and the arbiter broadcasts every bank's load.

The arbiter grants a permit for a bank pair when migration is enabled,
neither bank is in a swap, fewer than four swaps run and the rate cap allows
another start. It checks every waiting bank's pair against these rules at
once, and a round-robin pick chooses the one bank that is answered in each
cycle. A refusal cancels the migration and is counted. With B
holding frame P (occupant Q) and D the destination, the swap runs as follows.

1. B asks D for a frame. D takes an invalid counter entry, naming a phantom
   frame, or else the LRU entry of an LFSR-picked set that is not the most
   recently used one. It skips pinned and locked entries, reserves the frame,
   reads its occupant Q' from the inverse table and answers with P' and Q'.
   A pinned occupant refuses the swap.
2. B reserves the four table changes at HOME(Q), HOME(Q'), B and D. A new
   entry in a full set is refused, the holder names a victim mapping that is
   neither pinned nor locked, and its engine later runs a homing swap for it.
   A forward victim Q to P sends page Q back to frame Q. An inverse victim F
   to X brings page F back into frame F. A homing swap only replaces or
   removes entries, so it never needs table space.
3. Before anything is locked, B and D read their frames' 64 sets and exchange
   presence vectors. Each reserves one way in every set where the partner has
   a line and its own frame has none, evicting through the eviction buffer if
   needed. Both pages are still served during this step.
4. B and D lock P and P'. New requests to either frame park. Transactions
   already in flight on their lines finish (the drain). Each engine
   reserves a slot of its record store for every pending-miss record of the
   partner frame, in parallel with the stream of step 5. In
   parallel the four table changes are committed and the new mappings go to
   every agent, and B waits for every commit and every agent ack. The
   commits start only once both frames have drained, so nothing that reads
   the remap tables sees the new mapping while a transaction of the old one
   is in flight.
5. Both engines move the 64 lines of their frame with state, dirty and poison
   bits, directory and pending-miss records, through lane E of each bank's
   pipeline under a window of SWAP_WINDOW (32) lines each way. An incoming
   line takes the way its outgoing partner left or the reserved way, and a
   line that still has no place is evicted. The counter entries travel with
   their pages. Each bank starts its stream eight cycles after its own
   lock, while the drain, the commits and the broadcast of step 4 are
   still on their way, because nothing in it reads the remap tables and
   each line waits only for its own transaction (Bank pipeline). A page's
   requests wait for the whole lock, so the lock must not also wait for the
   drain or the table round trips.
6. Once the stream has ended and B has every commit and agent ack, both
   frames unlock and unused reservations are released. Parked requests
   for the page that arrived replay locally. The others go to the partner
   engine on the MIG lane behind the last line and replay there from a
   16-entry handoff buffer. The permit is released.

Four more rules cover cases that the steps above leave open.

* Both frames can sit in one bank. A homing swap of page Q that lives in
  frame Z of its own home bank, or a displaced occupant going back to its
  home, exchanges two frames of the same bank. The engine runs such a
  one-bank swap under a single permit, locks both frames, and exchanges the
  lines through a local buffer with EOP_EXCHANGE (Line mover). Its lock time
  has its own row in Budgets.
* Two swaps never stream over the same ring link. The arbiter refuses a
  permit for a pair whose shortest path shares a directed data-ring link with
  a running swap, so the four swaps that may run at once use disjoint links,
  and the MIG aging rule of the ring gives each its share of slots under
  demand traffic. Four swaps between C0 and C2 and between C1 and C3 in the
  full build would otherwise all cross the link from C1 to C2 and pass the
  300-cycle limit.
* A parity error in a set of a frame being swapped quarantines that set in
  both banks. The engine marks the partner's set with the same index as
  quarantined too, so that a line left behind in the bad set can never be
  refilled from memory at the other bank. A frame whose page set holds a
  quarantined set is never chosen for a swap.
* A pin or unpin claims its page's bank from the moment it reaches that
  bank's swap engine until its permit is answered. The arbiter gives a
  claimed bank to no other bank's swap and, while any bank is claimed,
  grants others only while at least two of the four slots are free. The
  register block runs one pin command at a time, so one kept slot is
  enough. Without the claim the round-robin arbiter could hand the bank to
  one triggered swap after another while an unpin waited. With it an
  unpin waits for at most the swap that held the bank when it came. A pin
  asks for its permit once, so it waits only for a swap that its bank has
  started, and a refused permit ends it with cause 1. For
  example, if bank 5 is the destination of a swap from bank 2 when an unpin
  of a page of bank 5 arrives, a trigger at bank 7 that picks bank 5 is
  refused until the unpin has its permit, which follows within NUM_BANKS +
  2 cycles of the end of the swap from bank 2.

Line mover
~~~~~~~~~~

The swap's data side is zl2_mig_xfer, one per bank. zl2_mig sends it one
command at a time (doc/messages.rst, Migration unit ports), and it reaches the
cache only through engine operations, which the tag pipeline runs in lane E
beside demand (Bank pipeline) and answers once each. An answer may come back
in any order, and an operation that the pipeline cannot finish is answered
with retry and offered again. The mover issues up to two operations a cycle,
the second only an install (Installs in lane D), and keeps at most 16
outstanding, taken from several line indexes, so an
operation that waits for a busy sub-bank does not stop the stream. Demand
never waits for the mover and the mover never throttles itself for demand,
so the port has no demand-wait signal.

The mover is split into the modules below. zl2_mig_xfer keeps the command,
its phase and the item sequencer, chooses the source of the next operation
(a retry, a window slot, the sequencer, a fix-up extraction, a tracker
reservation or a replay), and counts credits, outstanding operations and
tracker entries.

.. list-table::
   :header-rows: 1

   * - module
     - owns
     - boundary
   * - zl2_mig_xfer
     - command and phase, item sequencer, choice of the next operation,
       window credits, outstanding operations and the tracker-entry counts
     - ports of the line mover
   * - zl2_mig_xfer_lines
     - per-line state of both frames (present, vacated, quarantined,
       reserved way and whether EOP_RESERVE took it), the own lines to
       extract on their own, the reserved ways of a set for the tag pipeline
     - answer strobes, the head slot and a retried slot in, lookups of
       both, ``present``, ``rsv_ways`` and ``probe_reserved`` out
   * - zl2_mig_xfer_eop
     - engine operation register, built from the chosen source, and the
       window line held while the operation waits, one for each port
     - source strobes and fields in, ``eop_*`` out
   * - zl2_mig_window
     - receive window, slots in sequence order, credits owed to the sender
     - received flits in, the head slot, a retried slot and the line of
       either out
   * - zl2_mig_xfer_send
     - outgoing line queue and flit register, credits, handoffs and the
       closing marker, the loop back of a one-bank swap
     - extracted lines in, ``m_mig_*``, ``s_mig_*``
   * - zl2_mig_xfer_park
     - park and handoff buffers and their drain at unlock
     - ``park_*``, handed-over flits and replay answers in, replays out

The pipeline decides an operation at stage C from its own tag read and the
stage C lookups of Bank pipeline, and answers it at stage F,
where an extraction's data arrives from the data array already corrected.
Every answer therefore leaves exactly three cycles after its stage C, except
for one case. When an extraction reads an uncorrectable error in a clean
line, the pipeline holds the answer, runs a repair pass of its own that
puts the line's sharers into the eviction buffer for back-invalidation, and
answers after that pass with uncorrectable set and present clear. Up to
four operations picked before the first such error reached F can meet one
too, so their repair passes wait in a four-entry backlog behind it, with
their ways held, and no new operation is picked until the backlog is
empty. The
eviction buffer gets the OS address with every line that an operation
evicts for the mover (EOP_EVICT, a carried line of EOP_INSTALL or
EOP_EXCHANGE that finds no place, and the repair pass), because after the
commit the inverse table names the arriving page. A victim chosen by
EOP_RESERVE is addressed through the inverse table as usual, since the
reservations end before the lock.

.. list-table::
   :header-rows: 1

   * - operation
     - the pipeline
     - answers
   * - EOP_SCAN
     - reads the set and the tracker
     - line of the frame present, open pending-miss record, set quarantined
   * - EOP_RESERVE
     - takes an invalid way that no reservation holds, or else evicts the
       pseudo-LRU line through the eviction buffer
     - ok and the way, or not ok when the set is quarantined or every way is
       reserved or poisoned, or retry while the only candidates are busy in
       the tracker or the eviction buffer is full
   * - EOP_EXTRACT
     - invalidates the frame's line and reads its data, directory, dirty and
       poison bits, and closes its pending-miss record (in a quarantined set
       too)
     - ok and the way it vacated, the line, the record, uncorrectable (only
       for a new error, so a line already poisoned answers poison alone), or
       retry when it must close a record and lane D takes the tracker
   * - EOP_INSTALL
     - writes a line into the given way, or a pending-miss record into a
       reserved slot of the record store. A line whose set was quarantined meanwhile, or
       whose way is no longer free, is evicted instead
     - ok, or retry when the eviction buffer is full, lane D takes the
       eviction buffer or the tracker in the same cycle (for an install in
       lane E), or the engine holds its quota of eviction entries. Only this
       operation comes on the second port too, and its answer comes on the
       channel of the lane that ran it
   * - EOP_EXCHANGE
     - extracts the frame's line of the set exactly as EOP_EXTRACT, and in
       the same pass installs the carried line, as EOP_INSTALL would, into
       the way it vacated, or into the given reserved way when the frame had
       no line there
     - as EOP_EXTRACT for the extracted line, with the way that the carried
       line took, or retry under the conditions of both operations, with
       nothing changed
   * - EOP_EVICT
     - puts a line that has no place into the eviction buffer, with
       back-invalidation of its sharers. A poisoned line is reported with
       cause 5 (Errors)
     - ok
   * - EOP_QUARANTINE
     - quarantines the set, and installs the pending-miss record it carries
       into a reserved slot of the record store
     - ok
   * - EOP_TRK_RESERVE, EOP_TRK_RELEASE
     - reserves or frees one slot of the record store for an incoming record
     - ok, or retry when lane D writes the tracker in the same cycle or
       LANE_E_TRK_QUOTA slots are already reserved
   * - EOP_REPLAY
     - runs a parked or handed-over request in lane D as if it came from an
       ingress slot
     - ok, or retry with the request when it meets a busy line or a full
       resource

EOP_EXCHANGE uses the fields of the engine port as below. Only
eop_install_addr is its own, because the exchange needs the OS addresses of
two lines.

.. list-table::
   :header-rows: 1

   * - field
     - EOP_EXCHANGE
   * - eop_cpn, eop_set
     - the frame and the line index to extract, as for EOP_EXTRACT. The
       carried line goes into the same set under the same frame tag
   * - eop_addr
     - OS line address of the extracted line, for its error log and its
       repair pass
   * - eop_install_addr
     - OS line address of the carried line, for its eviction when it finds
       no place
   * - eop_way
     - reserved way for the carried line, used when the frame has no line
       in the set
   * - eop_sharers, eop_owner, eop_dirty, eop_poison
     - directory and state of the carried line
   * - eop_record_valid, eop_record_kind, eop_record_core, eop_record_txn
     - pending-miss record of the carried line, installed into a reserved
       slot of the record store
   * - eop_line_valid, eop_line
     - the carried line. With eop_line_valid clear the operation only
       extracts and installs the record

.. list-table::
   :header-rows: 1

   * - answer field
     - EOP_EXCHANGE
   * - eop_rsp_retry
     - set when nothing was changed (tracker or eviction port taken by lane
       D, quota reached, eviction buffer full for a carried line without a
       place)
   * - eop_rsp_ok
     - set when both halves are done
   * - eop_rsp_present
     - the frame had a line in the set
   * - eop_rsp_way
     - the way that the carried line took, the vacated way or eop_way
   * - eop_rsp_line, eop_rsp_sharers, eop_rsp_owner, eop_rsp_dirty,
       eop_rsp_poison, eop_rsp_record_*
     - the extracted line and its record, as for EOP_EXTRACT
   * - eop_rsp_uncorrectable
     - the extracted line had a new uncorrectable error
   * - eop_rsp_quarantined
     - the set is quarantined. A parity error leaves the old line in place
       and the carried line is evicted

The tag entry of the carried line is written at C with the frame's tag in
the vacated way, and its data goes to the data array at D. The old line's
read reaches the macro at D and the new line's write at E, so the answer
carries the old line. eop_way is only used when the frame had no line, and
if that way is no longer free the carried line is evicted, as for
EOP_INSTALL. A clean old line with an uncorrectable error gets the repair
pass of EOP_EXTRACT, which only allocates its eviction entry for the
back-invalidation, so the carried line in the way is left alone. A carried
record takes the tracker entry or store slot of the record that the
extraction closes, or a reserved slot when the line had none, so the pass
writes the tracker once.

Besides the operations, the mover and the pipeline share four signals. The
lock frames are compared with the frame of every request at stage C. A
request to a locked frame moves to the park buffer, or is answered RETRY when
the buffer has no room, and a fill for a locked frame is answered FILL_NACK.
The ingress slots compare their core requests (RD_SHARED to WRITEBACK) with
the lock frames too, one cycle after the request arrives, and while the park
buffer has room such a request is kept from the scheduler and goes from its
slot to the park buffer in a cycle in which stage C parks nothing. Its slot
then owes its credit as if the pipeline had parked it. A request to the page
being swapped therefore takes no pipeline slot while the frames are locked.
The slot in the offer register (Bank pipeline) is the exception. It was
picked from the compare and the park room of the cycle before, so it stays
with the pipeline even if its frame has locked since, and stage C parks it
or answers RETRY like any request to a locked frame. This is safe because
stage C compares every request with the lock frames of its own cycle (Stage
C timing), so the slots' compare only saves pipeline slots and never decides
whether a request may pass a lock.
The pipeline reports, per lock, whether any tracker or eviction-buffer entry
still holds a line of the frame (an open pending-miss record does not count),
and how many open pending-miss records of the frame the tracker holds. Once
the lock has settled, demand can no longer open or close a record on the
frame, because a request that reaches stage C parks and a fill is refused.
Only the stream changes the records after that (an extraction takes one
out, an install brings in one of the partner's), so the count read at the
settle is the number of records the frame sends. Nothing reads the count
later. A second scan of the 64
sets under the lock would give the same count, but it costs 64 pipeline slots,
about 100 cycles of lock time at the four-bank build under the traffic of
test_mig_latency, while the page's requests are parked.
The mover waits eight cycles after setting a lock before it trusts that
report, because a request that passed stage C before the lock can still open
an entry. The tracker counts the records from a mark per entry and lock that
it registers, so the count follows a record that opens or closes, and a new
lock frame, one cycle late, which those eight cycles cover. Finally the pipeline looks up the ways reserved in the set at stage C, and
victim choice and fills skip them. An answer reaches the mover's table three
cycles after its stage C, so the pipeline must itself treat the way of each
of its last three EOP_RESERVE, EOP_EXTRACT and EOP_EXCHANGE answers as
reserved, and it does so for the ways of the lane-E operations in stages D,
E and F and of a line waiting for its repair pass. Only lane D looks up the
mover's table. The mover reserves at most one way in each set of its frame,
so the set of an EOP_RESERVE holds no reservation yet, apart from the ways
that the pipeline itself holds. Victim choice also skips every line of a
locked frame, because after the commit such a line would be written back
under the arriving page's address.

A record that moves with its frame goes into the receiver's record store
(MSHR and pending-miss records). EOP_TRK_RESERVE moves a free slot to a
reserved state, in which it matches no line, and EOP_INSTALL, EOP_EVICT or
EOP_QUARANTINE with a record turns a reserved slot into an open pending-miss
record. EOP_TRK_RELEASE frees a reserved slot that no record used. The store
is empty at the lock and a frame brings at most TRACKER_ENTRIES records, so a
reservation always finds a free slot. The moved records stay in the store
until the unlock and drain afterwards (MSHR and pending-miss records).

XF_SCAN issues one EOP_SCAN per line and returns the presence vector.
XF_RESERVE issues EOP_RESERVE where the partner's vector has a line and the
own vector has none, and it ends only once the bank's record store is
empty. XF_LOCK sets the lock, waits the eight cycles and
takes the frame's count of open records from the lock report, without
waiting for the drain. The mover then raises xf_drained once the lock
report of every frame it has locked has been clear for two cycles, and
holds it until the unlock. Each bank's XF_STREAM starts its extractions as
soon as its XF_LOCK is done, whatever the partner's state or its own drain.
A line still in flight is retried by the pipeline while the other lines
move. XF_STREAM reserves a store slot for each of the partner's
records in parallel with the stream, at most LANE_E_TRK_QUOTA ahead of the
installs,
each before the line that carries the record is installed, because records
arrive with their lines. A record that an exchange carries into a set whose
own record it closes takes that record's entry or slot, and the reserved
slot then waits for a later record or is released at the unlock. When both frames hold
a page, the bank with the
lower endpoint number extracts the even line indexes and the other bank the
odd ones, each in order, and the other bank takes each such line with
EOP_EXCHANGE, which answers its own line of that index, so every bank issues
32 extractions, 32 exchanges and at most 32 installs, 96 operations in all
instead of 128. The exchanges of a bank that drained late find their lines
already waiting in its window. An exchange answers its line as an
extraction would, and that line travels back as a MIG_LINE. In such a split
stream every extraction and every exchange sends a MIG_LINE, empty or not,
because the partner counts on one for each index, and the receiver frees an
empty one without an operation. A partner line is not exchanged when it is
quarantined, or when it carries a line for which the own frame had no line
at the scan and has no reserved way. The own line of that index is then
extracted on its own, and the partner line is quarantined, installed or
evicted as it would be without the exchange. A frame that the engine found empty (an empty inverse
entry, or a phantom frame without one) holds no line and no record, so
XF_STREAM marks it and the mover skips all 64 extractions of that frame and
only installs. In a swap of a page into an empty frame this halves the
partner's pipeline work under the lock. An extraction that finds a line, a record or a
quarantined set becomes one MIG_LINE, and a frame with nothing in a set
sends nothing for it. A last MIG_LINE without data closes the direction.
Every MIG_LINE takes one of the SWAP_WINDOW credits before its extraction is
issued, and an extraction that sends nothing gives its credit back at once.
A split stream keeps half of each window for the answers to the receiver's
own extractions. An extraction takes one of the other SWAP_WINDOW/2 credits,
an exchange's answer takes none, and each bank keeps at most SWAP_WINDOW/2
of its extractions waiting for their answers, so an answer always finds a
slot and an exchange never waits for a credit. The receiver returns a credit
only for a freed slot that held one of the partner's extractions or its
closing MIG_LINE, which it tells by the parity of the line index. The
closing MIG_LINE goes out once every own line has left the frame, so it
follows the answer of the last exchange.

The receiver keeps each MIG_LINE in the window slot named by the sequence
number in its aux field, so the two beats of a line at RING_DATA_W = 256 may
arrive in any order. Both ends number a swap's lines from 0, and the window
starts over at the end of every swap. Slots are installed in sequence order, each one only
after the own line of the same index has been extracted or together with
it by an exchange, and they are freed in the same order, each freed slot
returning one credit. A line goes into the
way that the outgoing line vacated or into the way reserved for it. A line
with neither, such as a line filled into the partner frame after the scan,
is evicted through the eviction buffer. XF_STREAM finishes when both
directions are closed and every credit is back. It does not look at the
lock report, which demand entries and the swap's own evictions both hold,
and it does not wait for their write acknowledgments. An eviction of the
swap made before the frame has drained keeps xf_drained low until its write
is acknowledged, which delays the commits. Only a line without a place is
evicted under the lock, so this is rare.
Such an entry still holds its line, so a request that meets the line after
the unlock waits for the entry's release as any request does.

At XF_UNLOCK the locks drop and the mover empties the park buffer in order.
A request for the page that left the frame goes to the partner as
MIG_HANDOFF with the partner's frame as its cpn, and every other request
replays here, with the own frame as cpn if it is for the page that arrived.
MIG_XFER_END follows the last handoff. The partner replays handoffs from its
handoff buffer as free slots allow, and a handoff that finds the frame still
locked simply parks again there. The frame is often still locked, because the
initiator unlocks once its own stream is done while the partner may still be
installing the last lines. The partner's engine keeps the MIG_UNLOCK until its
own XF_STREAM has finished and only then unlocks. The command finishes when
the park buffer is empty and the partner's MIG_XFER_END has arrived. XF_ABORT drops the locks and
the reservations, releases any store reservation and replays parked
requests here.

In a one-bank swap the mover runs both frames, P and P', itself, and its
MIG_LINE flits loop back into its own window instead of the ring. For each
line index it extracts the line of P' (EOP_EXTRACT), exchanges the line of
P for it (EOP_EXCHANGE carrying the line of P', answered with the line of
P), and installs that line into P' (EOP_INSTALL into the way that the first
extraction vacated, or into the reserved way). A line index costs three
lane-E operations instead of four, and two where P has neither a line nor a
record at that index. The extraction of P' sends its MIG_LINE even when it
finds nothing, because the exchange is what takes the line of P out, and it
waits for two free credits, so the line that its exchange answers always has
a slot. The exceptions of a split stream apply here too, with an extraction
of the line of P instead of the exchange.

An exchange without a reserved way carries way 0. The pipeline uses the way
only when the own line has left the set since the scan (evicted by demand
before the lock), and then places the carried line in way 0 if that way is
free and evicts it otherwise. No line is lost, but a line placed there can
take a way that a later install of the same swap expected, which that
install then evicts.

Errors during a swap follow the bank's usual rules. A parity error found by a
scan fails the scan (xf_done_ok = 0). A parity error found while extracting
leaves the line in its set, which is quarantined, and the MIG_LINE for that
index carries a quarantine flag instead of data. It still carries the
line's pending-miss record, because a record travels with its frame whatever
the state of its set. Otherwise the fill would find no record at the new live
bank and be refused there for ever. The partner installs the record with the
quarantine, and the fill for it is then answered with the error flag. The partner quarantines its
set of the same index once its own line has left it, and a line that arrives
for a quarantined set is evicted. A dirty line with an uncorrectable data
error moves with its poison bit set. A clean line with an uncorrectable error
is evicted by the extraction itself, with back-invalidation, and the
partner's line takes the vacated way. In both cases the bank that held the
line logs the error, with the OS address that the mover gave the extraction,
as a demand read would. A line that was already poisoned is not a new error
and is not logged again (Bank pipeline).

A clk reset clears the mover with the rest of the bank, including locks,
reservations, parked and handed-over requests and the window.

A software pin runs the same swap with a fixed destination and sets the pin
bit, which keeps the page out of triggers, replacement, destination choice
and remap victim choice. A pin that cannot complete is reported in
IRQ_STATUS. L1 copies keep their state across a swap, because the L1s only
see OS addresses.

Swap engine
~~~~~~~~~~~

Each bank's zl2_mig has three parts that share its ports. The initiator side
(zl2_mig_source) runs the steps above as B, the partner side (zl2_mig_dest)
runs them as D, and the holder (zl2_mig_holder) applies the table changes
that any swap reserves in this bank's tables. zl2_mig_receive queues the MIG
control flits and hands them to the parts one a cycle, zl2_mig_home serves
pins and page queries at a page's OS home, and zl2_mig_start chooses the
initiator's next swap. In a one-bank swap both sides are active in the same
engine and still talk by MIG messages, which the stop's bypass delivers back
to the bank, and only the initiator drives the line mover.

The initiator's state machine stays in zl2_mig_source, and four modules
inside it keep the rest.

.. list-table::
   :header-rows: 1

   * - module
     - owns
     - boundary
   * - zl2_mig_source_msg
     - destination and fields of each outgoing message
     - the message to send and the swap description in, ``tx_*`` out
   * - zl2_mig_source_changes
     - which table changes are reserved, committed and released, the
       TBL_DONE and MAP_ACK counts, the map broadcast position
     - state strobes, ``sent`` and the answers in, the next change and the
       completion flags out
   * - zl2_mig_source_mailbox
     - one flag per kind of answer from the partner and the holders, and
       the fields of the last answer
     - ``msg_*`` and the take strobes in, flags and fields out
   * - zl2_mig_source_mover
     - line mover command handshake, the own presence vector and record
       count, the partner's vector and count
     - command states in, ``xf_cmd_*``, ``xf_done_*``

The initiator gives its mover XF_STREAM as soon as XF_LOCK is done, and
sends MIG_STREAM and then the commits once its mover reports xf_drained and
the partner's MIG_LOCKED has arrived. The partner gives XF_STREAM right
after its own XF_LOCK, and sends MIG_LOCKED once its mover reports
xf_drained, without waiting for MIG_STREAM. The commits and both unlocks
therefore still follow both drains. The record counts of
MIG_LOCKED and MIG_STREAM are still sent, but the movers do not use them,
because they reserve store slots as the records arrive.

A pin goes from zl2_csr to the page's OS home, which reads the forward entry
and sends MIG_PIN to the bank that holds the page. That bank's initiator side
asks for a forced permit even when the page stays where it is, and reads its
frame's occupant only under the permit. No other swap can change the bank's
frames then, so a page that moved while the pin was on its way is caught
there (cause 1). The occupant of a placement request is read the same way.

Every reservation, commit and release goes to its holder as a message, the
initiator's own tables included, and every one is answered. A cancelled swap
keeps its permit until the answers to its releases and the partner's
MIG_FINISH are in, so a late release can never drop a reservation of the next
swap at that holder. A holder that refuses a reservation with a victim keeps
one victim and runs its homing swap as a forced swap when its initiator side
is free, retrying after 255 cycles when the permit is refused. A forward
victim Q to P makes the holder (HOME(Q)) the initiator for its own frame Q
and the fixed partner frame P. An inverse victim F to X first reads where
page F lives and swaps that frame with F, which also serves the empty entry
of a non-phantom frame F. The remap unit never names an inverse victim in a
phantom frame, because such a frame has no own page to bring back, and a
full set that holds only such entries names no victim at all.

A homing swap is the only swap that starts from an empty frame. The frame
of a forward victim Q to P can be empty too, when page Q left it for an
empty frame. No page leaves the initiator's frame then, so the swap has no
forward change for it and broadcasts one mapping, and MIG_FRAME_REQ tells
the partner that its frame becomes empty. A placement request whose frame
is found empty under the permit is dropped. A pin that finds its frame
empty fails with cause 1, because its page left the frame on the way.

A homing swap checks its victim again under the permit. The initiator drops
it when its own frame already holds the page, and the partner refuses it when
the fixed frame no longer holds the page, so a page that came home or moved
while the homing swap waited is left alone. A homing swap also moves the
occupant of the page's own frame, and that page may be pinned. The forward
change of a pinned page is refused by its holder unless it keeps the frame,
so such a homing swap is cancelled before anything is locked. In every case
except a refused permit the victim is dropped, and the next refusal in that
set names a victim again.

To avoid such cancelled attempts, the remap unit never names an inverse
victim F to X whose own page F is pinned, which its forward table shows
because frame F and page F share a home bank and a set index. An inverse
reservation therefore reads the forward row of the same index with the
inverse row, and the fwd port waits for that read. An empty entry of a frame
whose page is pinned elsewhere is skipped in the same way. A forward row with
a parity error shows no pins, and then any inverse entry may be named.

The other page a homing swap moves is the occupant of the frame it brings a
page home to, which is X in frame F for an inverse victim F to X, and the
occupant of frame Q for a forward victim Q to P. Its pin bit lives at its own
home, which may be another bank, but both frames sit in the holder's bank,
and that bank's counter table holds a pinned entry for every frame whose
occupant is pinned there. So a reservation that must name a victim first
sends the set's eight candidate frames to the counter table (pq_valid), which
reads their page set's row in a free slot and answers which of them hold a
pinned entry (pq_rsp_pinned). The remap unit waits in its decision for that
answer and names none of them. A way of the counter row with a parity error
shows no pin. A frame pinned while every entry of its counter set was pinned
already has no entry, so its homing swap can still be named and refused.

Each remap table has one read port. The pipeline lookup has the first claim
on it, then the fwd and inv ports, then the table change in progress. The
pipeline offers a lookup in every cycle it picks a request, so a table
change could otherwise wait as long as requests keep coming. A table change
that has waited eight cycles for its read therefore raises lk_hold for one
cycle. The tag pipeline then picks nothing, as it does for a scrub, and both
ports are refused, so the read goes ahead in that cycle. Every table change
is answered within 14 cycles of being taken, plus the counter table's answer
time for a reservation that asks it for pins.

Counter table and placement
~~~~~~~~~~~~~~~~~~~~~~~~~~~

This part settles what the steps above leave open for zl2_heat and zl2_place.

The counter table keeps one RAM row per page set with the 16 entries side by
side, and the valid, pin and pseudo-LRU bits of every set in flops beside it.
Every operation takes one slot of a three-stage pipeline. The issue stage
reads the row and the set's flags, the decide stage compares the tags and
builds the new entry, and the write stage adds the entry's parity and writes
the row back. The decide stage takes the row (and the flags) from the
operation ahead of it, or from the row written one cycle earlier, when either
has the same page set, so one entry can be updated in every cycle. The valid
bits are flops cleared by rst_n, so the table needs no clearing pass after
reset. In the full build the RAM is 32 rows of 1,664 bits, which
the wrapper builds from 37 register-file macros, and the unit meets the
2.5 ns clock at the slow corner with 0.21 ns to spare in about 5,900 flops
(``make synth-unit UNIT=zl2_heat``). Two row registers of the forwarding
paths account for 3,328 of those flops. The decide stage compares the tag
in each of the three rows it may take (the RAM row and the two forwarded
ones) and updates every way of the chosen row side by side, so the hit only
selects a finished entry. This keeps the 1,664-bit row select and the
counter arithmetic off the path of the tag compare.

An access is registered on arrival, because the tag pipeline raises it late
in its stage C cycle, and it takes the issue slot in the next cycle. It is
never held back, with one exception below. Counter commands (hx_rd, hx_wr, hx_pin) wait
in a four-entry queue and are issued in order in cycles without an access. A
frame choice is taken (fc_ready) only in a cycle with no access and an empty
queue. During a swap the engine takes tag pipeline slots for its own
operations, and those cycles carry no access, so the commands of a swap
usually find free slots at once.

The hx ports have no ready, so the wait is bounded instead. When the queue's
head command or a frame choice has waited eight cycles in a row behind
accesses, it takes the ninth cycle's slot and the access of that cycle is
dropped from the counts. A dropped access only delays a trigger by one
access, so the counters need no replay. A command is therefore issued at
most nine cycles after it reaches the head of the queue, and with the queue
full a frame choice waits at most 45 cycles. For example, with an access in
every cycle an hx_rd issued in cycle 0 takes the slot in cycle 8 and is
answered in cycle 10.

The entry has the layout below, from bit 0 up, on the hx ports and in MIG_HEAT
payloads alike. The RAM keeps every field except valid and pin. Parity is even
parity over the tag through the accesses since the last sharer joined.

.. list-table::
   :header-rows: 1

   * - field
     - bits
   * - valid
     - 1
   * - frame tag
     - TAG_W
   * - counter of cluster 0, 1, ... NUM_CLUSTERS-1
     - 6 each
   * - maximum, second maximum
     - 6, 6
   * - maximum cluster
     - CLUSTER_W
   * - cluster sharer vector
     - NUM_CLUSTERS
   * - accesses since the last sharer joined
     - 8
   * - pin, parity
     - 1, 1

An access from core k counts for cluster k/2, and hits and misses count
alike. An access that misses takes the lowest invalid way of its set, or else
the pseudo-LRU way among the unpinned entries, and starts from an entry of
zeros. If all 16 entries of the set are pinned, the access is not counted.
A phantom frame is the exception. Its entry always goes into the way that
its CPN names, replacing any unpinned entry there, and it gets no entry while
that way is pinned. We keep it there because the frame choice names phantom
frames by their invalid way. An entry in another way would let the choice
name a phantom frame that already holds a page, which may be pinned.
The requester's counter saturates at 63. The maximum cluster changes only
when another cluster's counter passes the maximum, so of two equal counters
the one that got there first stays the maximum. A cluster that is not yet a
sharer joins and sets the accesses since the last sharer joined to 0, and
every later access adds one, up to 255. The triggers are checked on the
updated entry, and a trigger reaches zl2_place three cycles after the access.

For example, with T1 = 4 at bank 0, cluster 2 reads a page once and cluster 1
then reads it five times. After the fifth read the counters are 5 and 1, the
gap of 4 reaches T1 and the solo trigger fires for cluster 1. Note that a
page with a single sharer fires the solo trigger at its first access from a
remote cluster.

.. list-table::
   :header-rows: 1

   * - port (zl2_heat to zl2_place)
     - width
     - meaning
   * - trig_valid
     - 1
     - a trigger, one-cycle pulse
   * - trig_shared
     - 1
     - 1 for the sharer-mode trigger, 0 for solo mode
   * - trig_frame
     - CPN_W
     - the frame whose entry fired
   * - trig_cluster
     - CLUSTER_W
     - the requesting cluster
   * - trig_sharers
     - NUM_CLUSTERS
     - the cluster sharer vector after the access

The counter commands behave as follows.

* hx_rd answers two cycles after it is issued with the frame's entry (valid
  bit 1) and invalidates it. A frame without an entry, or an entry with a
  parity error, is answered with all zeros.
* hx_wr with valid bit 1 writes the entry under the frame's tag, into the
  frame's own way if it has one, or else into a way chosen as for an access.
  Counters and pin bit are kept. With valid bit 0 it removes the frame's
  entry.
* hx_pin sets or clears the pin bit. Pinning a frame without an entry
  allocates an entry of zeros with the pin bit set in a way chosen as for an
  access, if there is one to give up.
* A pin query from the remap unit (pq_valid) names eight candidate frames of
  one page set and changes nothing. It is answered two cycles after it
  issues with one bit per candidate that matches a valid, pinned entry
  without a parity error. It issues after a frame choice, in a cycle with no
  access, no queued command and no frame choice waiting, and waits with
  them for the forced slot.

A parity error found on an access restarts the entry from zeros. The
counters are statistics only, so the error is not logged.

The frame choice answers two cycles after the fc handshake. While any entry
of the table is invalid, it names the phantom frame of the lowest page set
with an invalid entry and of the lowest invalid way there, {1, zeros, way,
page set, bank}. At bank 5 of the full build, way 3 of page set 2 gives CPN
0x1_0000_0625. When every entry is valid, the set is taken from the low
page-set bits of a 16-bit LFSR (x^16 + x^14 + x^13 + x^11 + 1, seed 0xACE1,
shifted once per frame choice) and moved to the next set when it equals the
set of the last access, which is the MRU set. The answer is the pseudo-LRU
entry among the unpinned entries of that set, named by its tag, page set and
bank. If all 16 are pinned, or the entry has a parity error, the answer is no
frame. The choice reserves nothing, because the swap engine locks the frame.

zl2_place takes a trigger only when it holds no other, that is from the
trigger until its cancellation or until the swap engine has taken its
request. It drops any other trigger and counts it as a cancellation, with a
cancel_valid pulse in the next cycle. A dropped trigger that meets the
cancellation of the held one is counted one cycle later, which is always
free, because no trigger is dropped in the cycle after a cancellation. A
later access to the page triggers again. A solo page needs no table, so its candidates are known in
the cycle after the trigger, the destination is picked from the loads of
that cycle and mv_valid rises two cycles after the trigger. It holds until
mv_ready. On a tie in load, a solo page goes to the even bank of the pair and
a shared page to the earlier candidate of the table entry, which lists the
four banks by summed distance and then by bank number. A cancelled migration
raises cancel_valid for one cycle instead, which counts in BANK_CANCELS
beside the swap engine's own cancellations.

The chip has one proximity table (zl2_prox in zl2_top), and every bank's
zl2_place looks its shared pages up there. The table is a registered ROM,
built by the same kind of constant function from ring distance and indexed
by the sharer vector. A bank raises prox_req_valid with the sharer vector
and holds both until prox_rsp_valid returns the four candidates on the
shared prox_rsp_entry bus. zl2_prox registers every bank's request as it
arrives, grants one per cycle round-robin, reads the table in the next
cycle and registers the answer, so no path crosses the chip in one cycle.
A granted bank stays masked until its request has dropped. Without
contention a shared page's cancellation or request comes six cycles after
the trigger, and each other bank asking at the same time can add a cycle,
so the wait is at most NUM_BANKS + 5 cycles. Triggers are rare next to
accesses, so we accept that latency for one table per chip.

.. list-table::
   :header-rows: 1

   * - port (bank side)
     - width
     - meaning
   * - prox_req_valid
     - 1
     - a lookup, held until answered
   * - prox_req_sharers
     - NUM_CLUSTERS
     - the sharer vector, stable while prox_req_valid is high
   * - prox_rsp_valid
     - 1
     - the answer to this bank, one-cycle pulse
   * - prox_rsp_entry
     - PROX_ENTRY_W
     - four candidate banks, BANK_W bits each, the nearest in the low bits,
       shared by all banks

For example, in the full build sharers C0 and C7 give banks 0, 1, 14 and 15
(summed distance 2 each), and sharers C1 and C4 give banks 2 to 5 (distance
4, which banks 2 to 9 share, so the lower banks win). In the four-bank build
all four banks are candidates for every sharer vector, so every sharer-mode
migration is cancelled there.

Errors
------

The data array corrects single-bit errors in line, counts them and writes the
corrected line back when scrub on correct is enabled. A double-bit error is
logged and raises the interrupt. A dirty line with a double-bit error is
poisoned. Poison travels with the line, every read of it returns the error
flag, victim choice skips it, and software removes it only through a
maintenance flush, which writes it back, or an invalidate, which drops it.
Both log its address with cause 5.

A swap can still evict a poisoned line, when the line arrives for a set that
has no way left for it or that was quarantined meanwhile. The engine then
hands the poison bit to the eviction entry along with the OS address, and
the entry reports cause 5 with that address through the bank's error port
before its snoops and its write start, so the line is logged as a flushed
poisoned line would be. We need the report because MEM_WR and the AXI write
carry no poison, and without it the error would be lost at the memory
boundary. The report waits in its entry for a cycle in which neither the tag
pipeline nor the remap unit reports an error, so that its address is the one
logged when the log is empty.

The bank's error port carries every event of a cycle: the first in full
(cause and line) and all of them as a cause mask and a count, which zl2_csr
adds to IRQ_STATUS and to the count in ERR_INFO. In zl2_tagdir the port
takes the tag pipeline's events (tag parity at stage C and an uncorrectable
error at stage F, with the lane-E events from their holding register) and
the eviction buffer's. The error port of a memory bridge has the same form
and carries the AXI read and write errors of a cycle, the read error first.

zl2_csr_error registers every source's port on arrival. In the next cycle
it picks the lowest source and adds up the counts of each group of six
sources, and in the cycle after that it updates ERR_INFO, ERR_ADDR and
IRQ_STATUS from those registers. The sum is split because 18 counts and the
running total do not fit in one 2.5 ns cycle at the full build. An event
raised at the port in cycle t is therefore visible in the registers from
cycle t + 3.

Each line found with a double-bit error at stage F takes an entry of a
four-entry repair queue in zl2_tagdir_readout, with its way, address and
reader, so that every such line gets its repair pass. The queue offers one
pass at a time at the top of the stage A pick. A pass that cannot finish (the
line has another tracker entry, no eviction entry is free, or the reader's
RETRY finds the response queue full) keeps its entry and is offered again
once a tracker or eviction entry frees. The queue must never be full when an
error arrives, so stage C sends a request's data read (a demand hit or the
copy of a clean command) back to its slot unless the queue has an entry for
it and for every read that checks ECC in stages D to F. A read that finishes
a transaction already in the tracker (a snoop's completion, a merged fill)
waits the same way, as a tracker pass that goes back to T_DONE or as a
replayed fill. The exception is a line whose repair is already queued,
because that repair can be waiting for this very transaction. If that line
is dirty, the read is answered with the error flag without reading the data,
and the reader leaves the directory as it would for a poisoned line, so the
queued repair poisons a line that names only the cores that hold it. A clean
line is read as usual. If that read finds an error and no entry, its line
is still evicted with back-invalidation by the queued repair.

The directory took the reader in at stage C, before the data showed the
error. The repair pass that poisons a dirty line therefore also clears the
reader's sharer bit (and the owner bit with it), and a read that finds a line
already poisoned leaves the directory without the reader as well.

A clean line with a double-bit error is never dropped in place, because an
L1 may hold the line in M while the L2 copy is clean. The bank evicts it
through the eviction buffer with back-invalidation, the owner's dirty data (if
any) replaces the bad data and goes to memory, and the request that found the
error waits and then misses. The protocol models show that dropping the line
in place breaks inclusion while a core holds M (doc/protocol_models.rst).

A fill whose AXI read failed is not installed, and its requesters get the
error flag. AXI write errors are logged. A tag or remap parity error is never
read as an invalid entry or as identity, because either reading can misplace
dirty data. The bank logs it, raises the interrupt and quarantines the set.
Requests that index a quarantined set are answered with the error flag, and
nothing in it is filled, evicted or swapped until a clk reset.

The eviction buffer learns a victim's OS page from the inverse table only
after the victim has left the tag array. If that lookup fails parity, the
bank can address neither the writeback nor the back-invalidation snoops, yet
cores may still hold the line. The line is then lost. Its entry logs the loss
as an uncorrectable error (cause 0) with the line's cache address and frees at
once, so no parity error keeps an entry. Dropping the line is safe for
coherence because the remap unit has quarantined the inverse set: every
request to a page of that set fails the stale check and is answered with the
error flag, so no core can take the line again while another may still hold
it, and a writeback of it is acknowledged with the error flag and dropped.
The tag pipeline records the inverse set and never picks a victim in a frame
of that set again. A fill that finds no possible victim (every way poisoned
or held, none busy) is answered with the error flag instead of waiting.

Register block
--------------

zl2_csr decodes every APB access and holds the global configuration
registers. The rest of the block sits in the three modules below it, and the
signals named in the last column are the only ones that cross their
boundaries.

.. list-table::
   :header-rows: 1

   * - module
     - owns
     - boundary
   * - zl2_csr
     - address decode on both clocks, CTRL, THRESH and RATE_CAP, register
       write strobes, read value of every global register
     - ports of the register block
   * - zl2_csr_cross
     - APB slave on pclk, request and acknowledge handshake into clk,
       side-band star to every bank
     - ``s_apb_*``, ``request_*`` out, ``serve``, ``global_value`` and the
       refusals in, ``m_sb_*`` and ``s_sb_*``
   * - zl2_csr_command
     - PIN, MAP and MAINT registers, each command to one bank and its answer
     - write strobes in, register contents out, ``m_pin_*``, ``m_query_*``,
       ``m_maint_*`` and their answers
   * - zl2_csr_error
     - ERR_INFO and ERR_ADDR log, IRQ_STATUS, IRQ_ENABLE and irq
     - ``s_err_*``, IRQ and log write strobes, pin failure and maintenance
       done events

Clocks and resets
-----------------

Agents, ring, banks, bridges and the AXI ports run on clk with the
synchronous reset rst_n. The APB port runs on pclk with presetn, and zl2_csr
crosses between the two through wrapped synchronizers with a request and
acknowledge handshake. After rst_n is released each bank clears the valid
bits of its tag, counter and remap arrays, one set per cycle, and the agents
hold their cluster ports not ready until every bank has finished. What each
reset does alone is specified in doc/interface.rst.

The APB side takes a clk-domain access on its first access cycle, also
while the previous handshake is still returning to idle, and keeps it
(as the raised request, or as an access waiting to raise it) across a pclk
reset. We need this because a MAP_QUERY write cut by presetn must still run
its lookup. The access is dropped only when the clk side is not alive. That
status is read through a second synchronizer without reset, so it is valid
while presetn is low, and it also clears the kept access at power-on, where
presetn and rst_n must overlap. An access taken but not yet sent (waiting
behind the previous handshake or behind the recovery from presetn) is
dropped as soon as the clk side is seen not alive, and completes with
PSLVERR if its master still waits, because a clk reset holds the handshake
busy until the reset ends.

Both sides pick the handshake up again after a reset by a ping round trip.
After presetn the APB side drops ping and raises it again once the clk side
has echoed it low (pong). A clk reset sets a notice flag in the status. The
APB side answers it as it answers presetn, after failing the access it holds,
and the clk side takes no request, and reports neither ready nor alive,
until it has seen ping fall and rise again with no request up. Without this,
a request raised in the few pclk cycles before the APB side sees the reset
could reach clk after the reset, be served after its master got PSLVERR, and
hand its answer to the next access. The clk side's answer has no reset, so
an access acknowledged just before a clk reset still reads its own answer.

Budgets
-------

The clock is 400 MHz (2.5 ns) on ASAP7 at the slow corner. The latencies below
are counted at zero load in the full build, from the cluster port's request
handshake to the first read-data beat.

.. list-table::
   :header-rows: 1

   * - path
     - planned cycles
     - limit
   * - local read hit: agent 1, stop bypass 1, slot and scheduler 2, tags 2,
       data 3, response and stop 2, agent 1
     - 12
     - 12
   * - farthest bank, 5 hops and an injection queue each way, data 3
     - 24
     - 28
   * - request to a page being swapped, two banks five hops apart, zero load
     - about 174
     - 300
   * - the same at the test load
     - about 263
     - 300
   * - request to another page of the two banks, added latency
     - at most 1 per lane-E write hazard, plus replays
     - 8

Other pages of a swapping bank share nothing with lane E but the cycle in
which lane E's stage B write holds back a demand source, and lane E then
picks nothing, so no demand operation waits more than one cycle for it. The
replays after an unlock are demand and take the cycles that the ingress
slots leave, and at most one cycle in five from them.

The latency tests still measure gains of tens of cycles, because a cycle or
two that the swap moves a request can change its place in a queue that is
full without the swap. A bank sends each cluster one snoop per credit
return, about one every 13 cycles at 4 banks, and the tracker chooses the
next snoop round robin over its entries, so a store that reaches its pick a
few cycles later can find several other snoops to its cluster ahead of it.
Requests of several cores to one line go in the order they reach
their slots, so a shift of one cycle can also hand the line to another
core's RD_UNIQUE first and add that core's snoop and completion ack. With
two REQ credits the remote agent's queue for each bank of the pair does the
same, and most gains over 8 cycles fall on requests that took more than 40
cycles without the swap.

Swap lock
~~~~~~~~~

A request to a page being swapped waits for the whole lock, the handoff and
its replay, so its latency is the lock budget below plus its own response.
We plan it at the full build's farthest pair, banks 0 and 8, five hops
apart, where a flit takes 6 cycles on the ring and 1 into its endpoint, 7
per trip. At the test load each bank of the pair takes a demand operation in
40 to 60 percent of its cycles, and we plan at 60 percent. There a flit
waits about 3 cycles a trip for a slot (a MIG head at most 4), lane E loses
about one cycle in ten, when every queued operation meets the lane-D pick's
sub-bank or a write at B or is held back by an older one, and the 16
replays take the cycles that the ingress slots leave. A head-only pick
would lose about one cycle in four (0.6 x 1/4 for the sub-bank alone).

The worst drain is a read unique that passed C just before the lock and
snoops a dirty owner five hops away. Its snoop goes out (2 cycles to issue,
a trip), the owner's L1 answers (3) and the data comes back (a trip), the
line lands and its tracker pass goes through A to F (6), the data goes to a
requester five hops away (2, a trip), and the completion ack comes back (a
trip) and clears the lock report (4). That is four trips and 17 cycles in
the bank and the agents, 45 cycles at zero load and about 60 at the test
load. Each bank starts its stream eight cycles after its lock, and the drain
runs beside it. Only the line that the read unique holds waits for it, but
until the lock report clears, every extraction and exchange needs the
tracker's look port, which lane E gets only in cycles in which lane D picks
nothing. Two of every three operations of a split stream are extractions or
exchanges, so at the planning load of 0.6 a worst drain costs the stream
about 0.6 x 2/3 x 60, 24 cycles. The commits follow the later drain, and
at 4 banks the last of them was acknowledged 25 cycles after it, well
inside the stream. With the even and odd split of
Line mover each bank issues 96 operations through the one-a-cycle engine
port.

.. list-table::
   :header-rows: 1

   * - phase, two-bank swap, worst drain at the partner
     - zero load
     - test load
   * - MIG_LOCK reaches the partner, which locks
     - 7
     - 10
   * - lock settle at the partner
     - 8
     - 8
   * - partner's 96 lane-E operations (extractions, exchanges, installs),
       with the worst drain beside them
     - 96
     - 131
   * - last line to the initiator (answer at F 5, a trip), its install
       through A to F (6) and its credit back (a trip)
     - 25
     - 32
   * - unlock, and the handoff of parked requests to the partner's handoff
       buffer
     - 8
     - 11
   * - 16 replays in lane D, the last one's pipeline (6) and response to a
       core five hops away (8)
     - 30
     - 50
   * - lock, handoff and replay
     - 174
     - 242

The swap latency tests probe each phase (doc/verification.rst, Swap latency
measurement). At 4 banks of 64 KiB the pair is two hops apart, so the trips
are shorter than planned above, but the same phases dominate. The table
gives one swap of test_mig_latency[b4_64k-swap_latency] in ``make test`` at
the test load, in cycles. The partner's frame is empty in this test, so the
initiator only extracts and the partner only installs.

.. list-table::
   :header-rows: 1

   * - phase, measured at 4 banks
     - initiator (bank 0)
     - partner (bank 2)
   * - lock to the end of the settle
     - 9
     - 9
   * - settle to the first lane-E pick
     - 4
     - 10
   * - first to last lane-E pick
     - 118
     - 116
   * - last pick to the end of the stream
     - 28
     - 12
   * - stream end to unlock
     - 2
     - 14
   * - lock time
     - 161
     - 161
   * - drain, beside the phases above
     - 37
     - 10
   * - unlock to the last replay
     -
     - 19

The initiator's drain ended 24 cycles into its stream, so it added nothing
to the lock beyond what the look port cost, and the slowest request to the
page was answered in 251 cycles. Lane E lost 54 cycles of the initiator's
stream to the sub-bank rule and the look port, which the extractions need
until the drain ends, and the movers found their window heads empty in 31
and 42 cycles. In the other four tests the drains took 10 to 17 cycles, so
the stream itself sets the lock (139 to 210 cycles).

The same swap runs in the migration build on banks 0 and 4, three hops
apart, and in the full build on banks 0 and 8, five hops apart (``make
test-long``, test_mig_latency_long[b8_256k-swap_latency] and
test_mig_latency_long[full-swap_latency]). Both were measured before the
streams started at the settle, so each stream there began at its own bank's
drain. The full-build run fails the load check, because bank 8 picks lane D
in 0.620 of the cycles without the swap, so its phases are at a load just
above the test load.

.. list-table::
   :header-rows: 1

   * - phase
     - migration build, bank 0
     - migration build, bank 4
     - full build, bank 0
     - full build, bank 8
   * - lock to drained
     - 32
     - 9
     - 18
     - 9
   * - drained to first lane-E pick
     - 4
     - 33
     - 5
     - 19
   * - first to last lane-E pick
     - 109
     - 111
     - 132
     - 138
   * - last pick to the end of the stream
     - 36
     - 11
     - 41
     - 11
   * - stream end to unlock
     - 2
     - 19
     - 2
     - 20
   * - lock time
     - 183
     - 183
     - 198
     - 197
   * - unlock to the last replay
     -
     - 71
     -
     - 69

Bank 0 is the initiator in both. The drains are short here and the streams
set the lock. Lane E lost 46 and 68 of the initiator's stream cycles to the
demand pick, against 16 at either partner. The slowest request to the page
was answered in 261 cycles in the migration build and 353 in the full
build.

When both banks meet a worst drain at once, the partner's phase starts at
the same point and the total stays the same, because the initiator's 96
operations run beside the partner's. Without the even and odd split each
bank would issue 128 operations, about 32 cycles more at zero load and 40
more at the test load, so the split is part of the plan and not an option.

A one-bank swap has no ring phase and no handoff, but its mover issues
three operations per line index (extraction, exchange, install), 192 for two
full frames, and a homing swap issues 64 extractions and 64 installs.
Through one engine port the 192 alone would take 192 cycles, 213 at the test
load. Installs in lane D take the installs beside the extractions and
exchanges of lane E, which run in about 0.87 of the cycles, in cycles
without demand, about 40 percent of the cycles at the test load. x installs
in lane D over a stream of T cycles give T = (192 - x) / 0.87 with x at most
0.4 T, about 151 cycles and 59 installs for two full frames, and about 101
cycles for a homing swap. The worst drain adds about 24 cycles beside the
stream at the test load.

.. list-table::
   :header-rows: 1

   * - phase, one-bank swap of two full frames, worst drain
     - zero load
     - test load
   * - lock settle
     - 8
     - 8
   * - 192 operations, installs in lane D beside lane E
     - 128
     - 175
   * - last install's answer and unlock
     - 8
     - 16
   * - 16 replays, the last one's pipeline and response
     - 30
     - 50
   * - lock and replay
     - 174
     - 249

Three operations per line index is the least that single-set operations
allow, and what is left of the worst drain is the look port that it needs
for two thirds of the operations, which a per-line busy report would not.

A request that was still waiting for its agent's request credits when the
lock was set parks as well, and its earlier wait adds to these figures. At 4
banks of 64 KiB the remote cluster of each bank of the pair cannot deliver
the test load with two REQ credits per agent and bank. Its requests take 109
to 122 cycles on average without any swap, with 10 to 15 of them
outstanding, against 37 to 45 from the local cluster. In
test_mig_latency[b4_64k-one_bank_full_frames] a page request of cluster 1
had waited 92 cycles when the lock came, parked for the lock of 210 cycles
and was answered 35 cycles after the unlock, 337 in all. Only replaying a parked request as soon as its own line has
moved, rather than at the unlock, would bound this wait, and the design does
not do that.

The latency tests give these figures at 4 banks of 64 KiB and the test
load (``make test``, test_mig_latency). The stream of two full frames took
186 cycles with 41 of the 64 installs in lane D, against the 151 planned,
because lane E picked in 0.84 of the cycles with an operation offered and
the window head was empty in 14 cycles.

.. list-table::
   :header-rows: 1

   * - entry
     - lane-E picks
     - installs in lane D
     - drain
     - stream
     - lock time
     - slowest request to the page
   * - one_bank_sixteen_parked (homing swap)
     - 92
     - 36
     - 10
     - 115
     - 139
     - 263
   * - one_bank_full_frames
     - 151
     - 41
     - 13
     - 186
     - 210
     - 337

The window of each direction must cover the stream's round trip, or the
stream waits for credits. A credit is taken when an extraction is queued,
which then waits for its pick (1) and goes through A to F (5), the mover
sends the MIG_LINE (2) over five hops (6) into the partner's window (1),
the partner's install or exchange is queued (1) and goes through A to F
(6), which frees the slot, and the MIG_LINE_CREDIT goes back (2 and 6) and
is counted (1). That is 31 cycles at zero load and about 40 at the test
load. With the even and odd split a bank sends 64 lines in 96 operations,
two lines every three cycles, so the window must hold 40 x 2/3, about 27
lines. SWAP_WINDOW is 32, the next power of two, so sequence numbers take
five bits. The window of 16 used before would hold the stream to 16 lines
per 40 cycles, 0.4 lines a cycle. A bank that drains late finds up to 32
lines of the partner waiting, which its exchanges take one a cycle.

The mover splits each window into halves (Line mover), and each half must
cover its own flow. A bank's extractions leave at one every three cycles and
their credits come back after the 31 to 40 cycles above, so about 13 of the
16 credits are in use. An extraction's answer frees its slot at the
extracting bank after its pick and pipeline (6), its MIG_LINE (2 and 6), the
partner's exchange (1, 1 and 5), the answer's MIG_LINE (2 and 6) and the
install (1 and 6), 36 cycles at zero load and about 48 at the test load. At
one extraction every three cycles that is 12 and 16 extractions waiting for
answers, so SWAP_WINDOW/2 = 16 leaves no margin at the test load.

The MIG lane shares the data ring with DAT, which a stop prefers, except
that a MIG head that has waited four cycles wins the next free slot. A split
stream sends two lines every three cycles in each direction, so the stream
row above assumes that the path toward the partner leaves MIG a slot in two
cycles of three. The aging rule alone guarantees one slot in five, 0.2 lines
a cycle, at which the 64 lines of a direction take about 320 cycles instead
of 96. The lock budget at the test load therefore holds only while the DAT
flits of the two banks' stops and the transit flits on the path leave MIG
about two thirds of the slots. The swap latency tests check that share at
the test load on every link that carries the swap's MIG flits. At 4 banks
DAT left MIG at least three quarters of the slots.

Lane E's quotas keep the shared buffers for demand. An eviction entry lives
about 60 cycles at the full build (the back-invalidation snoops, the write
to a bridge up to five hops away and its ack). At the test load a bank
misses about one request in ten, so demand holds about three entries, with
bursts to six, and a quota of two for lane E leaves it six of the eight.
Demand's misses, snoops and completion acks hold about eight of the 16
tracker entries at the test load, and a swap takes none of them while its
frames are locked, because a moved record stays in the record store until
the unlock. Afterwards the moved records drain into free entries, as any
open miss holds one. Two of each quota are enough for lane E. Reservations that evict
run before the lock, and two entries let them go on at one per 30 cycles.
Under the lock the stream evicts only lines without a place and reserves a
store slot only for a record that is about to arrive.

The counter, remap and placement tables must stay within 3 percent of a
bank's SRAM bits. We count a bank's SRAM as its data bits without check bits,
plus its tag entries and pseudo-LRU bits, and the tables per bank as below.
The proximity table exists once per chip, so each bank carries
1/NUM_BANKS of it.
The entry widths are the TAG_ENTRY_W, FWD_ENTRY_W, INV_ENTRY_W, HEAT_ENTRY_W
and PROX_ENTRY_W localparams of zl2_defs.vh.

.. list-table::
   :header-rows: 1

   * - bits per entry
     - formula
   * - tag entry
     - valid + TAG_W + NUM_CORES sharers + owner + dirty + poison + parity
   * - forward entry
     - valid + FWD_TAG_W + 33 (CPN) + pin + parity
   * - inverse entry
     - valid + INV_TAG_W + 32 (page) + parity
   * - counter entry
     - valid + TAG_W + 6 per cluster + 6 + 6 + CLUSTER_W + NUM_CLUSTERS
       + 8 + pin + parity, with 15 pseudo-LRU bits per counter set
   * - proximity entry
     - 4 candidates x BANK_W, 2^NUM_CLUSTERS entries per chip

The counter table keeps all its fields but valid and pin in RAM, and the
valid, pin and pseudo-LRU bits in flops, which the count includes. The
proximity table is a registered ROM in zl2_prox and is counted like a
stored table all the same. The storage test of ``make test``
(dv/unit/storage, test_storage_within_limit and test_storage_sweep)
computes these from the parameters with the same localparams, prints them
and fails above 3 percent. It gave these figures.

.. list-table::
   :header-rows: 1

   * - build
     - bank SRAM bits
     - tables per bank
     - of which proximity
     - share
   * - full
     - 18,282,496
     - 170,720
     - 256
     - 0.934 %
   * - migration performance
     - 2,268,928
     - 65,172
     - 24
     - 2.872 %
   * - make pnr
     - 566,208
     - 16,871
     - 8
     - 2.980 %
   * - sweep, 4 banks of 64 KiB
     - 566,208
     - 16,871
     - 8
     - 2.980 %
   * - sweep, 4 banks of 256 KiB
     - 2,256,640
     - 65,284
     - 8
     - 2.893 %
   * - sweep, 8 banks of 64 KiB
     - 569,280
     - 16,855
     - 24
     - 2.961 %
   * - sweep, 16 banks of 64 KiB
     - 576,448
     - 17,279
     - 256
     - 2.997 %
   * - sweep, 16 banks of 128 KiB
     - 1,150,848
     - 33,758
     - 256
     - 2.933 %
   * - sweep, 16 banks of 256 KiB
     - 2,297,600
     - 66,172
     - 256
     - 2.880 %

The make pnr build and the 16-bank build of 64 KiB banks are only just inside
the limit, so any field added to these tables must be costed there first. A
proximity table in every bank would put the three 16-bank sweep points at
small banks over the limit (3.66, 3.27 and 3.05 percent), which is why the
chip keeps a single copy.

The smaller buffers use these default sizes.

.. list-table::
   :header-rows: 1

   * - resource
     - size
   * - REQ credits agent to bank, bank to bank, bank to bridge
     - 2, 1, 4
   * - SNP credits bank to agent, fill credits, writeback credits
     - 1, 1, 1
   * - MSHR, busy-line tracker, record store, eviction buffer, park buffer,
       forward queue
     - 16, 16, 16, 8, 16, 4
   * - merged requests per MSHR entry
     - 4
   * - outstanding requests per core
     - 16
   * - swap window each way (SWAP_WINDOW), handoff buffer
     - 32, 16
   * - tag write buffer (WBUF_DEPTH), engine operation queue
     - 12, 4
   * - lane-E quota of eviction entries, of reserved store slots
       (LANE_E_EV_QUOTA, LANE_E_TRK_QUOTA)
     - 2, 2
   * - lane-E holding register
     - 6
