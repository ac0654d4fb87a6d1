Memory port
===========

The memory port (``imc_memport``) is the block's one AXI4 master towards the DRAM controller.
Four units share it: the translation cache (``SRC_XLAT``), the allocator (``SRC_ALLOC``), the
migration engine (``SRC_MIGR``) and the hot unit (``SRC_HOT``). A unit hands its requests over on
one or more paths, each a requester of one channel with its own request signals. The allocator and
the migration engine have one read and one write path each. The translation cache has a read path
for job fills, a read path for the fills of each tenant (``SRC_FILL + t``) and a write path. The
hot unit has a read path (``SRC_HOT_RD + t``) and a write path (``SRC_HOT_WR + t``) for each
tenant. So the read channel has eleven requesters and the write channel seven. Each unit has one
write data stream, and read beats and write responses come back without backpressure. The port
keeps 64 read slots and 32 write slots, and the slot index is
the AXI ID, so a returning beat or response finds its requester and context by ID alone. A request
is issued only when a slot of its class (or a shared slot) is free, its tenant may spend in the
deficit round robin, and, for background traffic, the limiter has room for its beats. At most one
read and one write are issued per cycle.

The code is split into a top level and six modules:

============================ ==================================================================
Module                       Job
============================ ==================================================================
``imc_memport``              Wiring, AR and AW queues (two entries each), beat counters, idle
``imc_memport_pkg``          Slot classes, limiter and arbiter constants
``imc_memport_slot_pool``    Free slots of one channel, first free slot of each class
``imc_memport_issue``        Candidate checks and the choice of one request per channel
``imc_memport_drr``          Deficits, turn and refill, background turn, shared by both channels
``imc_memport_limiter``      Background beats in 256-cycle sub-windows, the room left and the claim
``imc_memport_rd_route``     Slot lookup by RID, beat numbers, hand-off register to requesters
``imc_memport_wr_path``      AW-order queue, W beats from the requesters, B lookup and hand-off
============================ ==================================================================

Requester interface
-------------------

All requesters use the same signals, indexed by path. The write data streams are indexed by unit
(``mem_src_e``). The paths are numbered as follows, with *t* the tenant:

========================== ============ ============
Path                       Read index   Write index
========================== ============ ============
Translation cache          0            0
Allocator                  1            1
Migration engine           2            2
Fills of tenant *t*        3 + *t*
Hot unit, tenant *t*       7 + *t*      3 + *t*
========================== ============ ============

The unit indices are ``SRC_XLAT`` = 0, ``SRC_ALLOC`` = 1, ``SRC_MIGR`` = 2 and ``SRC_HOT`` = 3, so
the first three paths of each channel carry their unit's index, ``SRC_FILL`` is 3, ``SRC_HOT_RD``
is 7 and ``SRC_HOT_WR`` is 3. The request payload is
``mem_req_t`` (address, ``len`` = beats - 1, tenant, class, background flag and a 16-bit context
that comes back with every beat and response).

================= ===== =============== ===========================================================
Signal            Dir   Type            Notes
================= ===== =============== ===========================================================
i_rd_valid[s]     in    1               Raised only when the requester can take every beat
o_rd_ready[s]     out   1               Grant, after which the next request may follow
i_rd[s]           in    ``mem_req_t``
o_rdata_valid[s]  out   1               No ready, one requester at a time
o_rdata           out   ``mem_rdata_t`` Context, beat number within the burst, last, resp, data
i_wr_valid[s]     in    1               Raised only when every beat can follow at once
o_wr_ready[s]     out   1
i_wr[s]           in    ``mem_req_t``
i_wdata_valid[u]  in    1               Write data stream of unit u
o_wdata_ready[u]  out   1               Asserted only for the burst at the head of AW order
i_wdata[u]        in    ``mem_wdata_t`` Data, strobes, last
o_b_valid[s]      out   1               No ready
o_b               out   ``mem_bresp_t`` Context and resp
i_weight[t]       in    4               DRR weight, where 0 counts as 1
i_bg_share        in    13              Background beats per 4,096 cycles, at least 16
o_idle            out   1               No slot busy and nothing queued
o_cnt_rd_beats[t] out   1               One pulse per R beat of tenant t
o_cnt_wr_beats[t] out   1               One pulse per W beat of tenant t
================= ===== =============== ===========================================================

Every burst is at most 16 beats (``MEM_BURST_MAX``), which an assertion checks at the request
inputs. After a write is granted, the port takes exactly ``len + 1`` beats from the data stream
of the path's unit, in grant order across all writes. The unit's ``last`` flag must agree with that
count (an assertion checks it). The hot unit's four write paths share the stream ``SRC_HOT``, so
the hot unit sends the beats of its bursts in the order in which the port granted its write paths.
Every burst it offers already has all its beats in a buffer, so they are ready when the port
asks for them. The AXI signals are listed in the interface specification.

Slots and classes
-----------------

Slots are grouped by class. A request first takes a free slot of its own group, and a shared slot
when its group is full. A request of class DATA has no group of its own and uses the shared slots
only. A request waits if neither is free. The groups are contiguous ranges of slot indices:

=========================== ================ ================= ================================
Group                       Read slots       Write slots       Taken by
=========================== ================ ================= ================================
Metadata of tenant t        2 per tenant     1 per tenant      META with ``bg = 0``, tenant t
                            (0 to 7)         (0 to 3)
Job metadata                4 (8 to 11)      2 (4 and 5)       META with ``bg = 1``
Migration                   8 (12 to 19)     4 (6 to 9)        MIGR
Shared                      44 (20 to 63)    22 (10 to 31)     Any class
=========================== ================ ================= ================================

The write split follows the read split at about half the size. Writes are rarer than reads on
the metadata path (a write-back or a list update per several lookups), and one reserved write
slot per tenant is enough to keep a tenant's mapping entries and list headers reachable while
tenant data fills the shared slots. The groups only guarantee reachability. Bandwidth is shared
by tenant in the deficit round robin below.

A read slot is freed by the last R beat of its burst, and a write slot by its B response.

Tenant arbitration
------------------

One deficit round robin over the four tenants gates every request of every class on both
channels. Each tenant has a signed deficit counter in beats. The turn moves round the tenants
that are busy. A tenant is busy while it has a request pending on one of its paths or a burst
in flight at the port (a read until its last R beat, a write until its B). When the
turn arrives at tenant t, we add its quantum (``max(weight, 1) * 64`` beats) to its deficit,
capped at one quantum, so a tenant never banks more than one turn's worth. A granted request
subtracts its ``len + 1`` beats from its tenant, whichever channel it uses. The turn moves on when
the turn tenant's deficit is zero or below, or when it is no longer busy. A debt is kept, and so
is a positive deficit. The cap of one quantum applies in every cycle, not only at the refill, so
when software writes a weight lower, a credit kept from an earlier turn drops to the new quantum
in the next cycle. For example, at weights 15, 1, 1, 1 tenant 0 can leave its turn with about 900
beats of credit when its host stops. If WEIGHT0 is then written to 1, its deficit reads 64 in the
cycle after the new weight reaches the port, so it no longer ranks ahead of every borrower for up
to 900 beats. An assertion (``a_deficit_within_quantum``) checks that no deficit ever exceeds
the quantum of the weight it was computed from.

We count the bursts in flight because a unit refills a tenant's path only as its buffers come
back. A tenant with 16-line reads has at most four of them past the ingress (its 64-line read
buffer), so its path is empty for a while after its fourth grant even though its host keeps
asking. Holding the turn through that gap keeps the tenant's credit while the requests it will
send next are still on their way. A write counts until its B because the ingress frees its write
buffer lines only when the write completes. Counted only to its last W beat, a tenant with four
16-line writes had nothing in flight while its next writes were on their way, and at weights 1
to 4 with half the requests writes (``weighted_mixed``) the turn moved on that way at the end of
nearly every turn. The tenants then got 19.08, 24.76, 24.39 and 31.78 % of the beats, and get
10.24, 20.03, 29.65 and 40.08 % with the B (``make measure-weights``). The wflight phase of
``tb_memport`` shows the same with writes alone (Verification). The write slot table keeps each
write's tenant, and the B releases that tenant's count. Because the DRAM controller must be reset
with the block (interface specification, Reset), no B of a write issued before a reset can arrive
after it and release a count that the reset has already cleared. A count holds at most the 96
read and write slots, which ``a_flight_within_slots`` checks.

Per channel, the issue stage picks one request among the candidates of its requesters:

1. Tenants with a positive deficit come before tenants that borrow (below).
2. Within that, tenants with credit are taken from the turn tenant on in round robin order, and
   borrowers from the channel's borrow pointer on. Each channel has its own borrow pointer,
   which moves past the tenant that channel granted without credit, so the borrowers of one
   channel take turns. Ordered from the turn, the tenant after the turn tenant would take
   nearly every borrowed grant and carry the whole debt limit. With one pointer for both
   channels, a tenant that borrows reads in every cycle would keep moving the pointer past
   itself, and the write channel's order would never reach the borrowers behind it.
3. Within a tenant, foreground comes before background, except while the tenant's background
   turn is due (see `Background turn`_).
4. Among a tenant's foreground requests, metadata before migration and data, then the lower
   requester index. Among its background requests, a path not yet served in the current round
   before one that has been (see `Background turn`_), then metadata first and the lower index.

A tenant that is not at its turn but still has a positive deficit may use a channel the turn
tenant leaves idle. When no tenant with a positive deficit can use a channel, a tenant with a
deficit above ``-DEBT_MAX`` (512 beats) may borrow it, and repays the debt out of its next turns.
Borrowing is what keeps the port busy when the turn tenant is blocked or waiting for its bursts
in flight. For example, when the turn tenant only has data reads waiting for a shared slot,
another tenant's metadata read still goes out at once through its reserved slot. If the turn
tenant has nothing ready and some tenant with a ready request cannot even borrow, the turn moves
on, so the turn tenant cannot stall the others for long.

A tenant that borrows while another tenant holds the turn without using the port can leave that
hold with up to D - 1 + 4L = 575 beats of debt (D is ``DEBT_MAX``, L the longest burst of 16 beats),
which it repays out of its next turns. For example, at weights 1, 1, 1, 1 tenant 0 holds the turn
with 64 beats of credit, nothing pending and four writes whose B the DRAM holds back for 5,000
cycles, while tenant 1 sends one 16-line read every 100 cycles. Tenant 1 is served at once, but
it borrows every read and reaches the debt limit after 32 reads (about 3,200 cycles), and only
then does the turn move on. If the port later becomes the bottleneck, tenant 1 gets about 512
beats fewer than the others while it repays the debt. Reads in flight already allowed this.

Weights give shares of all beats, reads and writes together. With weights 1, 2, 3 and 4 and
every tenant saturating both channels, the tenants get 10 %, 20 %, 30 % and 40 % of the beats.
That needs each tenant to keep its paths valid while the port is busy, and with one-line reads the
stages in front of the port bound what a tenant can offer.

The hot unit's 64 request slots are one. A tenant that waits for its turn holds about five slots
with reads that are not yet in flight, so even with every tenant waiting at least 44 slots are
left for reads in flight, as many as this port's 44 shared read slots. Each one-line read holds
its request slot for about R + 8 cycles, so the slots carry up to about 44 / (R + 8) beats per
cycle (0.92 at R = 40, more when fewer tenants wait). The hot unit lends its 48 shared slots only
to tenants whose requests are in flight, so the weight-4 tenant gets the slots it needs.

The ingress dispatch and the translation cache's hand-over to the hot unit are the others. Each
passes one request per cycle, and only tenants with room in the next unit take turns there. The
cache offers an answer only for a tenant that the hot unit would have admitted in the cycle
before, and the ingress offers a dispatch only to a tenant with fewer than three lookups in the
cache. A tenant whose reads wait for its turn here fills its four own slots, its answers then
wait in the cache and its dispatches stop, so the turns at both stages go to the tenants that the
port serves. Each tenant is also held to three lookups in the cache, and a lookup takes at least
five cycles from its dispatch to the next dispatch of its tenant (three to the answer, one for the
room flag and one for the dispatch register), which allows 0.6 reads per cycle.

Near the port's full rate the turns themselves limit. Once the slots are plentiful every tenant
has room, so the hand-over gives the tenants equal turns, and so does the one burst per cycle that
enters the hot unit's read request stages, where each generator also spends a load and an issue
cycle on a one-line read. The weight-4 tenant then waits for its turns at both stages, its three
lookups stay in the cache longer, and it cannot reach its 40 % above about 0.9 beats per cycle.

At weights 1 to 4 with forty reads outstanding per tenant, read latency 24 to 40 cycles and every
page HOT, ``make measure-weights`` (seed 1) gave these shares of the beats:

========================= ================= ========= ===================================
Test                      Reads, ARREADY    Beats per Shares of tenants 0 to 3
                          high              cycle
========================= ================= ========= ===================================
``weighted_lines``        One line, 20 %    0.20      9.68, 19.09, 29.18 and 42.05 %
``weighted_short``        Four lines, 10 %  0.40      9.82, 19.53, 30.30 and 40.35 %
``weighted_lines_port``   One line, 55 %    0.55      9.98, 19.96, 30.26 and 39.80 %
``weighted_lines_port70`` One line, 70 %    0.70      10.70, 19.85, 29.91 and 39.53 %
``weighted_lines_port90`` One line, 90 %    0.90      10.27, 20.32, 30.84 and 38.56 %
``weighted_lines_port95`` One line, 95 %    0.95      11.41, 22.62, 33.73 and 32.24 % (fails)
========================= ================= ========= ===================================

Seeds 2 and 3 give the weight-4 tenant 40.17 and 40.12 % in ``weighted_lines_port``, 39.64
and 39.70 % in ``weighted_lines_port70`` and 38.10 and 38.24 % in ``weighted_lines_port90``
(``make test-top``). In every one of these tests the port takes an address in every cycle in
which ARREADY is high. So one-line reads keep their weights up to about 0.9 beats per cycle.
``weighted_lines_port95`` is a listed known issue.

The weights give their shares only while the tenants keep requests waiting at the port. Tenants
that are limited by their own requests in flight get shares in proportion to what they keep in
flight, not to their weights. Take weights 1, 2, 3 and 4, reads only, every tenant with four
16-line reads in flight, and the DRAM's read data channel as the bottleneck, so a burst takes
about 256 cycles to come back. Tenant 3 holds the turn with its four reads in flight and nothing
pending, and tenant 0 borrows each of its returned bursts down to the debt limit. Its next
returned burst makes it ready while it cannot borrow and tenant 3 has nothing ready, so the turn
moves on, and it passes the other tenants in a few cycles each. Every tenant keeps four
bursts in flight and gets about 25 % of the beats (the flight phase of ``tb_memport`` measures
this). We keep the rule because a turn tenant that waits for its own returns must not stall the
port. A tenant whose requests wait at the port because the AR or AW channel or the slots are the
bottleneck gets its weighted share, as the drr and hot_paths phases show.

The choice is made in two levels, so that eleven read requesters need no deeper logic than
eight did. The per-tenant paths (the fill path and the hot read path of each tenant on the read
channel, the hot write path of each tenant on the write channel) belong to one tenant each and
carry foreground requests only. Between two of them rules 1 and 2 alone decide, and within one
tenant the fill path comes first by rule 4. So the first level picks one per-tenant candidate in
a fixed order of the tenants that depends only on flops: the positive-deficit flags, the turn and
the channel's borrow pointer. Tenants in credit come first, from the turn on, and borrowers
follow from the borrow pointer on.
The second level is a tree of pairwise compares over that winner and the paths of ``SRC_XLAT``,
``SRC_ALLOC`` and ``SRC_MIGR``, which can carry requests of any tenant, so the tree has four
leaves on either channel. Every rank is unique and the first level orders its paths as the full
rank does, so the result is the one a single tree over all paths would give.

For example, with tenant 2 at its turn and tenants 0 and 3 also in credit, the first level looks
at the per-tenant candidates in the order 2, 3, 0, 1. If tenant 2 has only a hot read and tenant 3
a fill ready, tenant 2's hot read goes on to meet the shared paths' candidates in the tree. With
tenant 2 at its turn and alone in credit, tenants 0 and 1 borrowing, tenant 3 idle and the read
borrow pointer at 1, the order is 2, 1, 0, so when tenant 2 has nothing ready, tenant 1's hot read goes on ahead of
tenant 0's.

Background turn
~~~~~~~~~~~~~~~

Rule 3 alone lets a tenant that saturates its own foreground traffic hold its jobs back for as
long as it keeps doing so. A parked write has been seen waiting about 20,000 cycles that way, and
since the two migration buffers are shared, other tenants' parked requests then wait behind those
jobs too. So each tenant's background gets one grant cycle in every ``BG_EVERY`` (K = 4, in
``imc_memport_pkg``) of the tenant's grant cycles while it has background work waiting. A grant
cycle of tenant *t* is a cycle in which at least one request of *t* is granted on either channel.
It is a background grant cycle if one of those grants is background, and a foreground grant cycle
otherwise.

The arbiter keeps three figures per tenant, all in flops and updated from the registered grants
(the same register that carries the deficit charges):

* The streak counts the foreground grant cycles of *t* in which *t* had a background request
  valid on either channel, and saturates at K - 1. A background grant cycle of *t* clears it, and
  so does a cycle in which *t* has no background request valid.
* The flag ``bg_first[t]`` is set while the streak is K - 1, except in the cycle right after a
  background grant cycle of *t*, which has not reached the streak yet.
* The served set has one bit per requester path of each channel. Only the background paths (the
  read paths of ``SRC_XLAT``, ``SRC_ALLOC`` and ``SRC_MIGR`` and the write paths of
  ``SRC_ALLOC`` and ``SRC_MIGR``) ever set theirs. A path granted a background request of *t*
  counts as served from the next cycle on, because the registered grant is ORed into the set
  until the set itself holds it. When no unserved path of *t* has a background request valid,
  the set is cleared.

While ``bg_first[t]`` is set, rule 3 is turned round for *t*, so its background requests rank
before its foreground ones, and in a cycle in which a background request of *t* that was already
waiting in the cycle before is ready on either channel, no foreground request of *t* is a
candidate on either channel. Without the second
part *t* could keep spending its deficit on foreground writes while its background read waits on
the other channel. A background request that is not ready (no room, no slot or no queue room)
never holds back the tenant's foreground. A served path of *t* is not a candidate in a cycle in
which an unserved path of *t* has a background request ready that was already waiting in the
cycle before, so a background path that stays
ready is granted before any other path of its tenant is granted twice.

Both checks look at the other channel, and we keep them off the request inputs. Each issue stage
registers the background request of every path that was not granted, with its tenant, slot group
and beats. A requester must hold a request that is not granted, unchanged, so the copy is the
request at the input in the next cycle. The copy is checked against the present slots, queue
room, limiter room and claim, which all come from flops, and the checks of the two channels are
ORed per tenant into ``fg_hold`` (``bg_first`` and a ready background request) and
``served_hold`` (a ready unserved path). So a background request counts in these checks from the
cycle after it is raised. In its first cycle the rank alone puts it first on its own channel
while the flag is set, and a foreground request of its tenant can still be granted on the other
channel. That cycle is one of the K counted below when the flag was not yet set, and the only
one when it was. Note that the bound below is for one request that stays ready. While the
tenant's ready background requests take turns being ready (16-beat bursts see the whole room
every other cycle), each request that is new in such a cycle can let one more foreground grant
cycle through. An assertion in each issue stage checks that a copy found ready belongs to
a ready request of the same tenant.

Between two background grant cycles that the flag forces, *t* has at least K - 1 foreground grant
cycles. A background request of *t* that stays ready sees at most K foreground grant cycles of
*t* before the flag is set (K - 1 to fill the streak and one whose count is still on its way).
The streak is ``clog2(K)`` bits wide and K is a power of two, so it cannot pass K - 1.
Every grant is still charged to its tenant's deficit, and every background beat to the limiter, so
the turn only changes the order within one tenant. A tenant without background work waiting is
not affected, and neither are the shares between tenants.

For example, tenant 0 saturates its fills and data reads at weight 1 while its promotion has a
16-beat migration read ready. Tenant 0's foreground goes first for three or four grant cycles,
then the migration read is granted before any other request of tenant 0, and then the foreground
goes first again.

Note that a requester must hold its valid signal high back to back while it has work. A
requester that drops valid for a cycle between bursts has nothing pending in that cycle, so its
tenant loses its turn when it also has no burst in flight, and other tenants use the channel
before it in that cycle.

Timing
~~~~~~

The charges of a grant reach the deficit counters one cycle later, so the decision in any cycle
works from registered deficits and registered flags (deficit above zero, deficit above the debt
limit). A tenant can overdraw by the bursts granted in that cycle, and the debt carries into its
next turn, which keeps the long-run shares exact. The refill on a turn change takes its own
cycle, during which the new turn tenant issues only from deficit it had left or by borrowing. The counters
are 13 bits and stay within -2,048 to 1,023 beats, which an assertion checks.

Grant bound
~~~~~~~~~~~

The interface specification (Tenant isolation) states the bound N\ :sub:`t` within which a tenant
*t* with a ready request is granted. We derive it here from the arbiter's rules. Take a request of
*t* that is ready from cycle 0 on (a slot of its class or a shared slot is free, the AR or AW queue
has room, and a background request fits the limiter's room), and suppose that no request of *t* is
granted before cycle N. Then *t* is never charged in that time, so its deficit never falls, and
at each of its turns it grows by Q\ :sub:`t` (or up to Q\ :sub:`t`).

First, the deepest debt. A tenant is granted only while its registered deficit is above -D, and a
grant reaches the counter two cycles after the flags it was checked against, so at most four
bursts (two cycles, two channels) land on a deficit of -(D - 1). No deficit is ever below
-(D - 1) - 4L = -575 beats. After k\ :sub:`t` = floor(575 / Q\ :sub:`t`) + 1 refills the deficit of
*t* is positive. In the cycle after that refill *t* holds the turn with a positive deficit, and
its best ready request has the lowest rank on its channel, so it is granted. Before that point
every other tenant *v* is refilled at most k\ :sub:`t` times, once per round.

Second, every cycle before that grant is one of two kinds:

* A cycle in which another tenant is granted. Tenant *v* enters the interval with at most
  Q\ :sub:`v` (the cap, which holds in every cycle), gains at most k\ :sub:`t` Q\ :sub:`v` and
  ends no lower than -575, and every grant costs at least one beat. So there are at most
  (k\ :sub:`t` + 1) Q\ :sub:`v` + 575 such cycles per other tenant.
* A cycle without a grant to another tenant. While *t* may borrow or has credit it is a candidate,
  so some request is granted on its channel, and that is one of the cycles above. Otherwise the
  turn tenant is granted (it holds credit and is ready), or the turn moves on because it has no
  credit, is no longer busy, or has nothing ready while *t* is ready and cannot borrow. So each turn has
  at most two cycles without a grant, the one that moves the turn and the refill cycle that
  follows. The interval holds the turn in progress and at most four turns per round of *t*.

The last reason for moving the turn does not depend on why the turn tenant is busy. A turn
tenant whose only work is writes waiting for their B, which the DRAM can hold back for any time,
keeps the turn only until a ready tenant cannot borrow, so N\ :sub:`t` holds at any write
latency.

Adding the two kinds and the grant itself gives

  N\ :sub:`t` = 1 + 2(4k\ :sub:`t` + 1) + sum over v != t of ((k\ :sub:`t` + 1) Q\ :sub:`v` + 575)

=================================== ======== ============
Weights (t first, then the others)   k(t)     N(t)
=================================== ======== ============
1, 1, 1, 1                          9        3,720
4, 4, 4, 4                          3        4,824
9, 9, 9, 9                          1        5,192
15, 15, 15, 15                      1        7,496
1, 15, 15, 15                       9        30,600
=================================== ======== ============

The background share enters N\ :sub:`t` only through readiness. A background request of *t* is
ready only while its beats fit the limiter's room, so a share that holds it back delays the start
of the wait, and the wait itself is bounded as above. Background requests of the other tenants
are charged to their deficits like any other grant and are counted in the first kind of cycle.
N\ :sub:`t` therefore holds at every share and has no term of its own for it. The weights are
taken as constant during the wait. A weight written while *t* waits is not covered by the bound.
A weight written before the wait reaches every deficit in the next cycle through the cap, so the
bound of the new weights holds from then on.

Each step of this derivation is a lemma of the grant proof (``formal.rst``, Grant bound), which
proves the bound by induction at a small quantum, debt limit and burst for every setting of the
four weights, and at the sizes above for weights 1, 1, 1, 1 and 1, 15, 15, 15.

The background turn leaves N\ :sub:`t` as it is. While ``bg_first[t]`` holds a foreground request
of *t* back, a held background request of *t* is ready and is a candidate in its place, so *t*
still has a candidate whenever it has a ready request and may spend. The served set also only
holds a request back in favour of a ready request of the same tenant. The claim of the limiter
(below) only makes the background requests of other paths not ready.

The bound is per tenant, not per request. A tenant's reads and writes draw on one deficit, so its
own write grants can hold its reads back. Outside its background turn the rank puts a tenant's
foreground before its background and metadata before data, so a tenant without writes at the
port is granted its metadata reads first, and each of its foreground requests finds at most one
background grant cycle of its tenant ahead of it in every K - 1 foreground grant cycles.

Background bound
~~~~~~~~~~~~~~~~

A job's requests are background, so they also wait for the limiter's room, which all tenants
share. Take a background request of *t* that is valid from cycle 0 on, and let ``R`` be the DRAM
latency of the interface specification (Tenant isolation). Some background request of *t* is
granted within

  G\ :sub:`t` = (K + 1) N\ :sub:`t` + 1 + 5 C,
  with C\ :sub:`v` = max(R, W) + H + (K + 1) N\ :sub:`v` + 2, H = 17 x 256 = 4,352

cycles, where C is the largest C\ :sub:`v` of the tenants with background requests. The steps
are these:

* While the request stays ready, each foreground grant cycle of *t* follows the one before
  within N\ :sub:`t`, because *t* has a ready request all the time. After at most K of them the
  flag is set. From the next cycle on *t* has no foreground candidate while its background request
  is ready, so *t* is not charged until a background request of it is granted, and N\ :sub:`t`
  bounds that wait. This gives (K + 1) N\ :sub:`t` + 1.
* If the request stops fitting the room, finds no slot or is held back by another path's claim
  at some point, its path becomes waiting (see `Claims`_). The claim goes round the waiting
  paths, and there are five background paths, so at most four other claims come before the
  claim of its path. A claim of a path whose request belongs to tenant *v* lasts at most
  C\ :sub:`v`. Within max(R, W) every background burst admitted before the claim has crossed the
  port and its slot is free (a write slot is freed by its B, so W counts), within H more it has
  dropped out of ``used``, and since nothing but the claimed path is admitted in between, a burst
  of up to 16 beats then fits at every share. The claimed request then stays ready and is granted
  within (K + 1) N\ :sub:`v` + 1 as above, and the claim register takes one cycle at each end.

BG_SHARE enters only through H. Because every background burst is at most 16 beats and the share
is at least 16, the drain bound holds at every share, and a larger share shortens the typical wait
but not the worst case.

A background path of *t* that stays ready is granted within five background grant cycles of *t*,
its own included, because of the served set. A request that stops being ready for lack of room,
a slot or the claim makes its path waiting and claims the room like any other, which G\ :sub:`t`
already counts. So a single access of a job is answered within

  P\ :sub:`t` = 5 G\ :sub:`t` + max(R, W)

cycles (W is the write latency). Note that this is per request on the path. Two jobs share the
read and write paths of ``SRC_MIGR`` (one per buffer), and a job shares the job-fill path of
``SRC_XLAT`` with the epoch scanner, so an access on one of those paths can first wait for the
other user's request on the same path. The job bounds of the interface specification therefore
count such an access as 2P. With all weights at 1, K = 4 and any share:

======================== =============================== ==========================
Figure                   Formula                         R = W = 64
======================== =============================== ==========================
C\ :sub:`v`              max(R, W) + 22,954              23,018
G\ :sub:`t`              133,371 + 5 max(R, W)           133,691
P\ :sub:`t`              666,855 + 26 max(R, W)          668,519
======================== =============================== ==========================

The three figures are computed from the formulas, not measured. They are worst cases with every
tenant saturating both channels and every background path claiming the room in turn. The longest
waits seen in ``make test-memport`` are far below them (Verification).

The grant proof (``formal.rst``, Grant bound) shows N\ :sub:`t` with the background turn, the
served set and the claim in place, for every setting of the weights at its small sizes, with the
claim a free input. It also proves that a background request that stays ready is followed by a
background grant of its tenant within (K + 1) N\ :sub:`t` + 1 cycles, that while ``bg_first[t]``
is set and a held background request of *t* is ready, *t* is granted no foreground request, that
no served background path of *t* is granted while an unserved path of *t* has a held request
ready, and that a held copy found ready belongs to a ready request. The count of foreground grant
cycles between two forced background grant cycles and the claims are not proved. The concurrent
checker (``imc_memport_props``) carries the bounds in simulation: a counter per path of the
cycles in which its background request stays ready and no background request of its tenant is
granted, asserted below (K + 1) N\ :sub:`t` + 1, a counter per tenant of the cycles with a
background request valid and none granted, asserted below G\ :sub:`t`, and a counter of the
cycles a claim is held, asserted below C\ :sub:`v`. R and W are taken there as 4,096 cycles,
above the longest latency of the testbench's DRAM model.

Background limiter
------------------

A request with ``bg = 1`` (any class) is background. The limiter counts background beats when
they cross the R or W channel, in sub-windows of 256 cycles, and keeps the counts of the last
sixteen complete sub-windows. Its figure ``used`` is the sum of those sixteen counts, the count of
the current sub-window and the beats of background requests issued but not yet transferred. A
background request is admitted only if ``used`` plus its own beats stays within ``i_bg_share``
and no other tenant holds the claim (see `Claims`_).

In practice ``used`` grows by a burst's beats in the cycle after the burst is admitted and
shrinks only when a sub-window drops out of the window. A beat that crosses moves from "issued" to
"current sub-window" without changing the total. Any 4,096-cycle window at the port lies within
seventeen consecutive sub-windows, and every beat that crosses in it was admitted while those
sub-windows were counted, so no 4,096-cycle window ever carries more than the share.

The add to ``used`` is registered because the grant that admits a burst settles late in its
cycle. The room offered in a cycle is therefore the share less ``used`` less the bursts admitted
in the cycle before, all taken from flops (the share is registered too, so a new share takes
effect one cycle after it is written). One read and one write can be admitted in the same cycle.
To keep the pair within the room, one channel is offered the whole room and the other the room
less 16 beats, and the two swap every cycle. A channel therefore waits at most one cycle for the
whole room, and with room to spare both channels admit a background burst in every cycle. The
``bg_rate`` phase of the testbench checks this with one-beat bursts on a fast DRAM (2.00
admissions per cycle, ``make test-memport``).

Background bursts are at most 16 beats (``BG_BURST_MAX``). This is asserted at the request
inputs. The register block keeps the share at 16 or more, so a waiting background burst is always
admitted once old sub-windows drop out.

For example, with a share of 128 and a slow DRAM, a migration read of 16 beats admitted in cycle
100 counts in ``used`` from cycle 101, whether its beats come back in cycle 170 or in cycle 1,500,
and it leaves ``used`` only when the sub-window in which its beats crossed is seventeen sub-windows
old.

Claims
~~~~~~

One room serves the background of all paths, so the bursts that happen to fit first each time
the room opens could keep another burst out for good. That holds within one tenant too: a stream
of one-beat scanner lookups on the job-fill path can keep the room from ever draining far enough
for the same tenant's 16-beat migration read. We therefore hand the room round the background
paths when it runs short. A path is one requester on one channel, eighteen in all, and only the
five background paths ever claim:

* Path *p* becomes waiting (``wait_r[p]``) in a cycle in which it has a background request valid
  whose beats do not fit the whole room (the larger of the two figures offered to the channels),
  which finds neither a free slot of its group nor a free shared slot, or which is held back
  only by another path's claim. It stays waiting until it is granted.
* When no claim is held and some path is waiting, the claim goes to the first waiting path in
  round robin order after the last claimed path.
* While path *c* holds the claim, no background request of any other path is ready, the other
  paths of its own tenant included, so the room and the free slots of the job metadata and
  migration groups only grow until *c* is granted.
* The claim ends only when *c* is granted, or if *c* has no background request valid (after
  reset).

The waiting flags, the claim and its pointer are registers in ``imc_memport_limiter``, updated
from the registered grants, so the room offered still comes from flops. A claim never lets the
background exceed the share. While claims follow one another the background is admitted one
path at a time, and each claim takes a cycle to start and one to end, so background throughput
drops while the share is used up or slots run short. The bound that follows is given in
`Background bound`_.

Requesters and traffic classes
------------------------------

A requester that issues foreground and background requests on one path would let a background
burst held by the limiter stand in front of its foreground requests. We keep the classes on
separate paths instead, so no foreground request ever waits behind a background one between a
unit and the AXI master.

======================= ================================== =====================================
Requester               Traffic                            How the classes are kept apart
======================= ================================== =====================================
Translation cache       Tenant fills, job fills (bg),      Each tenant's fills on its own read
                        write-backs and initialization     path (``SRC_FILL + t``), job fills
                        writes                             alone on ``SRC_XLAT``'s read path,
                                                           writes always foreground
Allocator               List and record accesses for jobs  Background only
Hot unit                Tenant data                        Foreground only, each tenant's reads
                                                           and writes on their own paths
                                                           (``SRC_HOT_RD + t``,
                                                           ``SRC_HOT_WR + t``)
Migration engine        Job data                           Background only
======================= ================================== =====================================

The per-tenant paths also keep one tenant's fill or data burst, waiting for its tenant's turn,
from standing in front of another tenant's. They are also what lets the weights act on tenant
data at all, because the round robin can only choose between requests that are offered at the
same time. Within the port the rank puts a tenant's foreground
requests before its background ones, except for one grant cycle in every K while its background
turn is due (see `Background turn`_). So a foreground request of a tenant waits behind at most one
background grant cycle of its own tenant, and a job's request behind at most K foreground grant
cycles of its tenant.

Read and write data
-------------------

The RID of an R beat selects its slot as the beat crosses the port, which gives the requester,
context, tenant and background flag, and a per-slot beat counter gives the beat number. The beat
is handed to its requester from a register, so read data reaches a requester in the cycle after
it crosses the port. The last beat frees the slot in the cycle it crosses. The lookup is a 64-way
mux and an 8-bit increment behind the port's input budget. RREADY is 1 from the second cycle after
reset, as every requester asks only for reads it can take. Beats of different bursts may
interleave, and each one is routed on its own.

====================================================== ==========================================
Path                                                   Cycles
====================================================== ==========================================
Read request granted, AR queue empty, to ARVALID       1
R beat accepted to ``o_rdata_valid``                   1
====================================================== ==========================================

Both figures are checked on every read by ``make test-memport``, which fails on any read that
takes longer. An idle read therefore spends 2 cycles in the memory port, one on its way to AR
and one on the way back.

Granted writes enter an AW-order queue (32 entries, one per write slot). Each entry holds the
write's path and its unit's data stream. The burst at the
head takes its beats from that stream into a two-entry W queue, so ``o_wdata_ready[SRC_HOT]`` is
asserted only while a hot write of some tenant is at the head. W data can go out before
its AW has been accepted, as AXI4 allows, because a DRAM controller may wait for WVALID before it
raises AWREADY. B responses are registered, looked up by BID in the write slot table, which gives
the path, and handed on, and they free the slot. The hot unit's four write paths get their
responses on their own ``o_b_valid`` bits.
Responses pass through unchanged, so an SLVERR or DECERR reaches the requester with the context
of its burst.

Reset
-----

Reset clears the slots, queues, deficits and limiter. During reset no READY is asserted towards
the requesters or the DRAM controller, and nothing is issued. The DRAM controller is reset with
the block, so nothing returns for the discarded slots. The arbiter leaves reset in this state:

============================== =============================================================
State                          Value after reset
============================== =============================================================
Deficits                       0 for every tenant
Turn                           Tenant 0, with its refill due in the first cycle
Borrow pointers                Tenant 0 on both channels
Bursts in flight               0 for every tenant
Streak                         0 for every tenant, so ``bg_first`` is clear
Served sets                    Empty
============================== =============================================================

A request can be granted in the first cycle after reset. No tenant has credit then, but a
deficit of 0 is above the debt limit of -512 beats, so every tenant may borrow until its first
refill.

Read ceiling
------------

With random single-line reads spread far beyond the translation cache, every read first needs a
fill of its mapping entry. Sixteen miss registers, each held for about 200 ns (64 cycles) per
fill, let about 16 / 70 = 0.23 reads start per cycle. Each costs one fill beat and one data beat,
so the port carries roughly 0.46 beats per cycle in that case, and the tenant shares apply to
that total.

Verification
------------

``tb_memport`` (``make test-memport``, seeds 1 to 3, in the simulator and in Verilator) drives the
eleven read and seven write paths and the four write data streams with random requests, each
per-tenant path with requests of its own tenant, and an AXI slave model that reorders
across IDs, interleaves beats of different bursts, applies random backpressure on AR, AW and W,
returns error responses for addresses with bit 34 set, and may hold AWREADY until the W data of the
burst has arrived. It checks every R beat against its requester, context, beat number, data, last
flag and response, every B against its requester, context and response, and W data against the write
in its place. The hot unit's write paths push their beats onto the one ``SRC_HOT`` stream in the
order of their grants, as the hot unit does, so a W beat taken from the wrong stream or in the wrong
order fails the data check. A sliding 4,096-cycle window counts background beats at the port every cycle and fails
if the share is exceeded. The phases are:

============= =====================================================================================
Phase         What it checks
============= =====================================================================================
random        All requesters, all classes, background traffic, errors, W ahead of AW, counters
reserve       Data reads fill the 44 shared slots (600 to 800 cycle latency) while metadata of
              every tenant is still issued. No metadata read may wait over 64 cycles.
drr           Shares with weights 1/2/3/4 (reads), 2/0/5/1 and 3/3/3/3 (reads and writes)
background    Shares of 128 and 16 beats under heavy tenant traffic and a slow DRAM for
              background bursts. At least half the share must be used.
blocked       Tenant 0 sends only background reads against a share of 16, so the limiter blocks it
              at almost every turn. The other three must keep the port above 0.9 beats per cycle
              in the ratio of their weights (1/2/3, within 3 points).
bg_rate       One-beat background reads and writes on every cycle against a fast DRAM and a large
              share. Both channels together must admit at least 1.5 bursts per cycle.
bg_stream     One requester streams 16-beat background writes. Its W beats must cross the port at
              0.99 per cycle or more, so no cycle is lost between bursts (2,000 beats in 2,000
              cycles). The old limiter passed this too, because 16-beat bursts need an admission
              only every sixteenth cycle.
turn          Tenant 0 saturates its foreground reads and writes while its own 16-beat migration
              reads and writes wait, and the other tenants saturate their fills, at weights 1 and
              at 1, 15, 15, 15. Each burst must be granted within (K + 1) N\ :sub:`0` + 1.
stream        Tenant 0 streams one-beat background reads on the ``SRC_XLAT`` path at the share
              of 16 while its 16-beat migration reads wait. At least one migration read per
              two drain times H must be granted.
all_bg        Every tenant has background requests of 1 to 16 beats waiting on its own
              background paths at the share of 16, under saturating foreground traffic, at
              weights 1 and 2, 7, 0, 3. Every tenant must be granted background.
hot_paths     Only the hot paths of the four tenants saturate, with 16-beat reads and writes at
              weights 1/2/3/4, while the other units' writes (1 to 4 beats) interleave on W. Each
              tenant's share of all beats must be within one point of 10/20/30/40 %, and hot W
              bursts of several tenants must alternate with other streams' bursts.
flight        Weights 1/2/3/4, reads only, every tenant's hot read path with at most four 16-beat
              reads in flight and the R channel as the bottleneck. Each tenant's share must be
              within 3 points of 25 %, and R must carry at least 0.95 beats per cycle.
wflight       Weights 1/2/3/4, writes only, 16 beats each on the four hot write paths. Each
              tenant's requester holds at most four writes and gets a write's room back only with
              its B, as the ingress does. AWREADY is high in 4 % of cycles, so AW is the
              bottleneck, and the write latency is 24 to 40 cycles. Each share must be within
              3 points of 10/20/30/40 %, and AW must be taken in at least 95 % of the cycles
              with AWREADY high.
wlong         As wflight with a write latency of 480 to 520 cycles, so every tenant is limited by
              its four writes in flight. Each share must be within 3 points of 25 %.
mixed15       Weights 15/1/1/1, 16-beat reads and writes on the hot paths, at most four of each
              in flight per tenant, ARREADY and AWREADY high in 4 % of cycles, latency 24 to 40.
              The shares are printed, not checked.
clamp         Weights 15/1/1/1. Tenant 0 is stopped in its turn with more than 128 beats of
              credit, and once it has lost the turn its weight is written to 1. Its deficit must
              be at most 64 two cycles after the write.
reset         Reset in mid-traffic, then a read and a write in the first cycle after reset
============= =====================================================================================

In every phase, each R beat must reach its requester in the next cycle, each read granted
while the AR queue is empty must be offered on AR in the next cycle, and no background request
may be granted while a foreground request of its tenant is a candidate on the same channel, except
while ``bg_first`` of the tenant is set (the random phase must meet that case at least once, and
on the RTL before the rank change it failed 55 times). No deficit may exceed the quantum of the
weight of the cycle before. The bound checker of the top-level tests (``imc_memport_props``,
``formal.rst``, Grant bound check) is bound into the port, so in every phase no tenant may have a
request ready for N\ :sub:`t` cycles in a row without a grant (``a_grant_bound``), at the weights
of the cycle. This is the check of the wlong and mixed15 phases that no tenant is starved. The
clamp phase writes a weight under traffic, for which the specification states no bound, and the
checker passes there too. Every background request must be granted
within G\ :sub:`t` of the interface specification, computed from the phase's weights with R and
W taken as the slave's longest latency plus 200 cycles, and no tenant may have more than K
foreground grant cycles while one of its background requests stays ready.

Two assertions in each issue stage guard the two-level choice in every phase.
``a_two_level_equal`` compares the granted path with a linear search for the lowest rank over all
candidates, the rank rebuilt from the request fields with borrowers ordered from the channel's
borrow pointer as in rule 2, and ``a_path_tenant`` requires every request
on a per-tenant path to carry that path's tenant and no background flag.

The hot_paths phase was also run on a copy of the testbench that sends every tenant's hot reads
and writes through one shared path in arrival order, as the hot unit did before it had a path
per tenant. There the tenants got 25.23, 25.23, 25.81 and 23.73 % at weights 1/2/3/4 (seed 1),
and the phase failed.

The stream and turn phases were also run against copies of the RTL: with no claim ever given, the
stream phase granted one migration read in 40,000 cycles and failed, and with ``bg_first`` tied
low, the turn phase failed on five foreground grant cycles of tenant 0 while its background was
ready. The clamp phase was run against a copy that caps the deficit only at the refill. Tenant 0
kept 942 beats of credit after its weight was written to 1, and the phase failed.

The wflight phase was run against a copy of the RTL that counts a write in flight only until its
last W beat. On seeds 1 to 3 in the simulator the tenants got 14.79/25.15/29.58/30.48 %,
14.16/24.18/29.58/32.08 % and 12.99/23.49/31.63/31.88 %, and the phase failed every time. The
other phases, wlong and mixed15 included, passed on that copy. With the grant proof's
deliberate test bug F4 (the turn stays with a blocked tenant) applied to a copy and five phases
run alone (seed 1), ``a_grant_bound`` failed in the blocked phase, flight and wlong failed on
their shares, and wflight and mixed15 passed.

Results of ``make test-memport`` (seed 1, simulator), with the per-tenant hot paths, the turn
kept while a tenant is busy, a write counted in flight until its B and the deficit cap in every
cycle. In the drr phase tenants 0 to 2 use the three shared paths and tenant 3 its hot paths.

=============================== ========== ========== ========== ==========
Case                            Tenant 0   Tenant 1   Tenant 2   Tenant 3
=============================== ========== ========== ========== ==========
Weights 1/2/3/4, reads          10.06 %    20.24 %    29.93 %    39.76 %
Weights 2/0/5/1, reads+writes   22.33 %    11.18 %    55.37 %    11.11 %
Weights 3/3/3/3, reads+writes   25.13 %    24.99 %    24.93 %    24.95 %
Weights 1/2/3/4, hot paths      9.96 %     19.94 %    30.15 %    39.95 %
Weights 1/2/3/4, in flight      24.70 %    25.22 %    25.06 %    25.02 %
Weights 1/2/3/4, wflight        10.15 %    20.17 %    30.44 %    39.24 %
Weights 1/2/3/4, wlong          24.27 %    25.33 %    25.33 %    25.07 %
Weights 15/1/1/1, mixed15       67.60 %    10.74 %    10.79 %    10.87 %
=============================== ========== ========== ========== ==========

Each case ran 20,000 cycles after 2,000 cycles of warm-up, except wlong, which ran 40,000. The
port carried 20,000 beats in the two read-only cases, 39,998 at weights 2/0/5/1, 40,000 (both
channels full) in the other reads and writes cases, 12,614 in wflight, 18,192 in wlong and 27,120
in mixed15. The in-flight row is the in-flight-limited case of `Tenant arbitration`_, where the
shares follow the four bursts that each tenant keeps in flight and not the weights, and wlong is
the same case with writes. In the hot_paths case
1,157 hot write bursts crossed W, the stream changed 1,120 times and the hot tenant 257 times. In
the background phase the busiest 4,096-cycle window carried exactly the share (128 of 128, and 16
of 16), and background traffic used 1,118 beats in 40,000 cycles at a share of 128. In the
reserve phase 433 metadata reads were issued while all 44 shared slots were busy, and no metadata
read waited more than 53 cycles. In the blocked phase tenants 1 to 3 carried 3,415, 6,494 and
10,039 beats in 20,000 cycles, and the blocked tenant 52. In the bg_rate phase 2,000 background
reads and 2,000 background writes were admitted in 2,000 cycles. In the clamp phase tenant 0 left
its turn with 938 beats of credit, and its deficit read 64 after the weight write. Across all
phases the turn moved past a tenant with nothing ready 2,534 times, 16,049 read grants were
borrowed, and the deficits were checked against their quanta in 527,581 cycles. The latency
checks covered 394,148 R beats and 67,518 grants to an empty AR queue. The longest wait of a
tenant with a request ready was 60 cycles, at a bound of 3,720.

In wflight AW was taken in all 788 cycles with AWREADY high. In mixed15 tenant 0 keeps at most
four reads and four writes (128 beats) in flight against its quantum of 960 beats, so it is
limited by its own requests in flight and gets 67.60 % instead of the 83.33 % of its weight,
which the interface specification (Shares) allows. Over seeds 1 to 3 in both simulators wflight
stayed within 0.8 points of its weights' shares, wlong within 1.2 points of 25 %, and tenant 0
of mixed15 got 67.60 to 70.12 %. In these three phases no tenant waited more than 7 cycles with
a request ready, because a request whose AR or AW queue is full is not ready, and the queues are
full most of the time.

The background waits, from a request's valid to its grant:

=============================== ========== ============ =========== ========================
Phase and weights               Grants     Mean wait    Longest     Bound checked
=============================== ========== ============ =========== ========================
turn, 1/1/1/1 (tenant 0)        290        117.1        1,851       18,601 ((K + 1) N + 1)
turn, 1/15/15/15 (tenant 0)     290        118.2        1,548       153,001 ((K + 1) N + 1)
stream, 1/1/1/1 (tenant 0)      12         7,615.0      8,703       134,571 (G)
all_bg, 1/1/1/1 (all tenants)   22         9,168.5 to   17,663      134,771 (G)
                                           14,676.3
=============================== ========== ============ =========== ========================

In the stream phase 6 of the 12 background grants were 16-beat migration reads, about one per 4,352
cycles of drain at the share of 16. Across all phases 702 background requests were granted in their
tenant's turn, and no tenant had more than 4 foreground grant cycles while one of its background
requests stayed ready. The longest waits are those of the smallest share, where each 16-beat burst
waits for the window to drain.

Timing
~~~~~~

``make synth-unit UNIT=memport`` synthesizes the unit at the slow corner with the 3,125 ps clock
and a third of the cycle taken at every port. It was run with the eleven read and seven write
paths, the two-level choice, the deficit cap in every cycle and a borrow pointer per channel, at
3 threads (28,009 cells, 5,856 registers), once with the target's default derate of 10 % on
register-to-register paths while the netlist is built and once with ``SYNTH_DERATE=0``:

====================================================== ================= ==================
Figure                                                 Derate 10 %       No derate
====================================================== ================= ==================
Worst setup slack, wires estimated by fan-out          +249.5 ps         +14.6 ps
Failing endpoints                                      0 of 7,151        0 of 7,151
Worst setup slack, without wires                       +398.7 ps         +212.3 ps
Estimate with layout wires, clock tree and buffers     +2 ps             +18 ps
====================================================== ================= ==================

The derate makes synthesis work harder on the long paths, so the netlist built without it is
slower (26,968 cells). With the derate the longest paths run from a read request input through
the candidate checks and the choice to the charge registers of the deficits and the limiter (for
example ``i_rd[599]`` to ``u_drr.rd_beats_r[7]``), and next from a write request input through
the choice to the write slot table (``i_wr[343]`` to ``u_wr_path.slot_r[3][18]``, +257.7 ps).
Without the derate the longest run from a read request input to the read slot table
(``i_rd[210]`` to ``u_rd_route.slot_r[44][27]``). The first level of the choice needs only the
tenant order, which comes from flops, and the candidate bits of the per-tenant paths, so the tree
over the remaining four leaves is one compare level shorter than the old tree over eight. The
deficit cap compares the registered deficit after the registered charges, so it adds nothing to
the grant path. The slot tables are still written at the grant edge.

Not covered yet
~~~~~~~~~~~~~~~

* The testbench does not start from a random initial state.
* The testbench counts how often the turn moves past a blocked tenant and how many grants were
  borrowed, and prints both. Only the blocked and flight phases check the outcome of those moves.
* No phase holds a B back for thousands of cycles while another tenant borrows, so the debt of
  up to D + 4L that a tenant can carry out of such a hold (`Tenant arbitration`_) is derived,
  not measured.
* No phase checks the order of the borrowers on each channel directly. ``a_two_level_equal``
  checks the rank built from each channel's pointer in every phase, but no phase has two
  tenants borrowing on one channel while a third borrows on the other in every cycle.
* The grant proof keeps the weights constant (``anyconst``), so a weight written before the wait
  is checked in simulation only, by the clamp phase and the per-cycle deficit check.
* The grant proof covers N\ :sub:`t` and (K + 1) N\ :sub:`t` + 1 with the turn, the served set
  and free claims (``formal.rst``, Grant bound). The claims of the limiter and G\ :sub:`t` are
  checked in simulation only. The second harness for the claims has not been written.
* The layout estimate of the unit is met by only 2 ps with the default derate (Timing). Netlists
  of nearly the same RTL have differed by more than that, so the margin is not a settled pass.
* No top-level test holds a tenant's own foreground at the port long enough to show its jobs
  starving without the turn, so the checker's background bounds have no deliberate test bug
  there (``formal.rst``, Deliberate test bugs of the checkers). The turn phase of
  ``tb_memport`` and the bug F6 of the grant proof show that fault.
* ``stream`` and ``all_bg`` check that the bursts get through and stay within G\ :sub:`t`, but
  they were not run against a copy whose claim belongs to a tenant and ends on any of its
  background grants, only against one with no claim at all.
