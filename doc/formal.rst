Formal proofs
=============

We prove four properties of the block with SymbiYosys at small sizes. Each proof puts a unit under
a harness in ``formal/``. The harness drives the unit's ports from free inputs, keeps them within
the assumptions listed below, and checks the property with immediate assertions, because Yosys
takes no SVA implication or sequence. The unit is read through ``read_slang`` with its own
assertion sections left out, since those use implications. A small shell module
(``imc_formal_*_shell.sv``), read together with the RTL, sets the small sizes and takes the struct
ports apart into plain fields for the harness, which Yosys reads as Verilog.

Each harness also holds cover statements, run by SymbiYosys in cover mode on the same script
with a define added. A cover run shows that the assumptions leave the property's scenario
reachable within the depth that the proof looks at, so the proof is not vacuous. ``make formal``
runs one per proof, named after the proof with ``-cover`` appended, and a cover run passes only
when every cover statement is reached.

Each property is also written as concurrent SVA on the real units at their shipped sizes, in
``formal/sva/``, and bound into the top-level tests (see `Assertions in simulation`_).

================ ============ ================================ ============== ==============
Property         Unit         Size                             Proof          Engine
================ ============ ================================ ============== ==============
Responses        imc_ingress  3 trackers, all shared, port 0,  Unbounded,     smtbmc yices
                              IDs 0 and 1, 2 pages             k-induction,
                                                               depth 5
Page locks       imc_ingress  3 trackers, all shared, port 0,  Unbounded,     smtbmc yices
                              2 pages, both hold slots         k-induction,
                                                               depth 8
Chunk ownership  imc_alloc    1 frame, 2 KB and 4 KB chunks,   Bounded,       smtbmc yices
                              4 tenants, 2-bit list counts,    depth 26 (the
                              1 cached node, 2 write entries   step tasks run
                                                               by hand)
Grant bound      imc_memport  Quantum of 1 beat per unit of    Unbounded      smtbmc
                 arbiter      weight, debt limit 2, bursts of  (k-induction,  bitwuzla
                              1 beat, 8 read and 4 write       depth 6)
                              requesters, every weight setting
================ ============ ================================ ============== ==============

``make formal`` runs the four proofs and their cover runs, and then the deliberate test bugs of
``formal/bugs.tsv`` (see `Deliberate test bugs`_), each run under its own time limit and the
longest limits first. Every proof and cover run must pass and every bug must give a
counterexample. A run that fails, stays undecided, hits its time limit or does not run fails the
target, unless it is listed in ``formal/known_issues.txt`` with its reason. A listed run still
runs and its outcome is printed, never as a pass. ``make
formal-proofs`` runs the proofs alone.

Responses
---------

On a tenant port every accepted AR gets exactly ARLEN + 1 R beats with RLAST on the last one only,
every accepted AW gets exactly one B, and responses of one ID come back in the order their
requests were accepted. This holds whatever the response (OKAY or SLVERR) and across dispatch,
parking and the jobs' completions.

We prove it on port 0 of an ``imc_ingress`` built with three trackers, none of them reserved
(``TRACKERS=3``, ``RESERVED=0``), so tenant 0 may take up to its cap of all three. Reads and writes
use IDs 0 and 1 and two pages. The shipped sizes are not changed, since both are parameters of
the unit already.

The harness does not keep a queue of every burst owed. It counts the requests owed per ID and
direction, and follows one request, the watched request, which is picked freely at its
handshake. It records the watched request's ID, ARLEN, whether acceptance must refuse it, and
how many requests of the same ID and direction were owed ahead of it. Each burst or B of that ID
that completes takes one off that count, and once none is left the next response of the ID must
be the watched one. Since the pick is free, every request is the watched one in some trace. The
harness checks that:

* every R beat and every B carries an ID with a request owed, and a W beat is taken only for an
  accepted AW,
* the watched read gets exactly ARLEN + 1 beats with RLAST on the last one only, and SLVERR if it
  was refused at acceptance (disabled tenant, FIXED burst, address at or above 64 GiB or outside
  the partition),
* the watched write gets its B only after every W beat owed up to and including its own, and
  SLVERR if it was refused,
* a read burst is not interleaved with another one,
* RVALID and BVALID stay up, with their ID, RLAST and response, until taken,
* while ``o_idle`` is high, nothing is owed but a last R beat or a B still on its channel,
* a request is dispatched only while neither the hot path nor a job has it, and only a parked
  request is handed to a job, once.

Note that ``o_idle`` is high while the last beat of a burst or a B waits for its READY, because
the tracker is freed when that beat leaves the buffer. The specification defines ``o_idle`` by the
trackers and port queues, so this is its specified behaviour. The harness has no data, so two
reads of one ID with the same length and response that swap places are not told apart.

Assumptions:

* Reset is held in the first cycle, and not again.
* The host keeps AXI handshakes: a raised ARVALID, AWVALID or WVALID stays with its payload until
  READY. Writes are single beats (AWLEN 0), reads have up to four beats, and AxSIZE and AxBURST
  are free. Address bit 36 is free, so requests at or above 64 GiB occur, bit 12 picks the page
  and bits 7 to 4 pick a 16-byte unit in the first four lines. The other bits are zero.
* Only port 0 carries requests, and tenants 1 to 3 are disabled. The ports are instances of one
  per-port design and never share a page or an ID chain, so port 0 stands for each of them.
* Tenant 0's enable, partition (base and limit from 0 to 3) and shared-tracker cap (0 to 3) are
  free constants.
* ``imc_hot`` completes only a request dispatched to it and not yet completed, with any response,
  replay or park reason and any park line. A job completes only a request handed to it, with any
  response or a replay. Dispatch and park READY are free, and so are holds, on either page and
  slot, released at any time after the grant.
* The buffer ports are idle, so the proof says nothing about data.
* The line reservation rings of the read and write buffers are cut: their registers take a free
  value in every cycle (the ``cutpoint`` command of the proof script), so acceptance may find
  buffer room or not in any cycle. This only adds behaviours, because the rings feed nothing but
  acceptance and buffer line numbers.

The proof is unbounded. It closes by k-induction with smtbmc and Yices at depth 5, so the base
case covers cycles 0 to 4 and the induction step has length 5. An induction of length 3, run by
hand, closes as well. We take 5 so that the base case reaches the counterexample of deliberate
test bug F1 (see `Deliberate test bugs`_). The checks above are not inductive by themselves, so the
harness also asserts invariants that tie its own state to the design's. It records the acceptance
order of the trackers and where the watched request is, which is a slot of the port queue, a
tracker, or the R or B register once its tracker has been freed. The invariants say that:

* each owed count equals the requests of that ID and direction in the port queue, in the trackers
  and in the R or B register, and the W beats owed equal the writes in the queue and the write
  trackers still waiting for their beat,
* the watched request's count of older requests equals the same-ID requests ahead of its queue
  slot or older than its tracker, plus a last beat or B of its ID still on the channel,
* the trackers of one ID and direction form one chain in acceptance order through the successor
  links, the tail flags and the wait flags, and the search stage holds the youngest tracker with
  its match or bypass pointing at the tail of its chain,
* the burst in the R register, a tracker about to be freed and the successor the response path
  holds all belong to trackers with no older tracker of their ID,
* the W burst queue and the park queue hold exactly the writes still owed a beat and the parked
  requests not yet at a job, oldest first.

The tracker, hold, port-queue and response-path invariants of the page-lock proof (see `Page
locks`_) are asserted here as well. They read design registers through the shell by hierarchical
name. Every invariant is checked from reset in the base case, so none of them is assumed.

``formal/run.py``, the script of ``make formal``, ran this proof and its bug F1 alone
(``--only responses``) on a shared machine. The proof passed in 102 s of wall clock, most of it
for reading the design, and F1 failed the search-stage invariant at cycle 4 in 82 s. Run through
SymbiYosys by hand on the same harness, the base case and the induction step took 50 s of solver
time with Yices and 44 s with Bitwuzla, and ABC's PDR had not finished after 9 minutes, so we
kept smtbmc with Yices.

The cover task (``responses-cover``) reaches a park handed to a job at cycle 7, a write answered
behind an older write of its ID at cycle 8, a read of two or more beats answered behind an older
read of its ID at cycle 9, a request taken while all three trackers were busy and then answered at
cycle 10, and a request that a job sent back for replay completed by the hot path at cycle 13. So
the assumptions leave same-ID ordering, refusals, dispatch, parking and replay reachable, and
the induction covers them at every length.

Page locks
----------

While a job holds a page, from the grant until the release, no request on that page is ACTIVE,
in the dispatch register or at the hot path, so nothing on it is answered from DRAM. Every
request that was ACTIVE on the page when the hold was requested has therefore finished its
access, parked or gone back to waiting before the grant. The harness checks, in every cycle in
which hold *j* is granted:

* hold *j* was requested and has not been released,
* no tracker on its page is ACTIVE,
* the dispatch register holds no request on its page,
* no request on its page has been dispatched and not yet completed by the hot path,

and that the two holds are never granted together on one page.

The size and environment are those of the responses proof. Here a job may complete any parked
request, handed over or not, which only widens the environment. Hold requests name either page
and either job slot at any time, and a slot releases its hold at any time after the grant.

Page release jobs are part of this environment. ``imc_migrate_release`` queues each page of a
release as a job of the migration queue, and the job slot that runs it requests the hold through
the same hold interface as every other job, with its own slot number and the page, waits for the
grant and releases it once (``imc_migrate_job``, from ``J_HOLD_REQ`` to ``J_RELEASE``). A release
job completes no parked request. Since the harness lets any slot take and drop a hold on any page
in any order the hold handshake allows, release jobs are covered together with demotions,
rewrites and promotions, and so are a release and another job on one page.

The proof is unbounded, by k-induction at depth 8. The induction step closes at a length of 4,
and the base case runs 8 cycles so that the deliberate test bug F2 reaches its counterexample
(at cycle 5). The induction closes only because the harness also asserts the invariants below.
They are read from the tracker table, the holds, the port queues and the response paths through
hierarchical names in the shell, and are proved together with the property, never assumed:

* a tracker is valid exactly when its state is not FREE, and a valid tracker belongs to tenant 0
  and lies on one of the two pages, as does every request in port 0's queue,
* a request at the hot path is ACTIVE, not pending dispatch, not parked and not in the dispatch
  register, and the harness has its page right,
* a request pending dispatch or in the dispatch register is ACTIVE, and the register holds its
  page, and a parked request is PARKED,
* the hold slots hold what was requested, and the search stages of the tracker table and the
  lock table hold the same request, which is valid and neither ACTIVE nor PARKED,
* a same-ID link never points at its own tracker,
* on each port, a read burst in progress and a read free name a valid, finished read, a write
  free names a valid, finished write, and a successor kept for the next burst or B is never the
  tracker being freed,
* ports 1 to 3 hold no request, burst, free or successor.

The induction needs the response-path invariants because a response path that frees a tracker
while it is still in use would let a new request take it in mid-access.

The cover task (``locks-cover``) reaches both slots granted at once at cycle 4, a request on a
page dispatched after its hold was released at cycle 5, and, for each slot, a grant that waited
for a request on its page to leave the hot path at cycle 7.

Chunk ownership
---------------

A chunk handed out is never handed out again, never on a free list and never inside or around
another chunk held, until it is freed. A merge takes only free buddies, and the free bytes plus
the bytes held equal the data area. The harness keeps a shadow map of the chunks held, with their
class and tenant, and a small DRAM behind the allocator's memory port that holds the frame record
and the first 16 bytes of every chunk. It checks that:

* a chunk handed out lies in the data area, is aligned to its size and overlaps no held chunk,
* no write that waits for its B lies in that chunk or on its frame's record beat,
* every header write and every header read goes to a chunk that nobody holds, so a pop or a
  merge takes only a free chunk,
* every record write leaves no free bit set on a node that covers a held chunk,
* the head of every non-empty list is a chunk that nobody holds,
* free bytes plus held bytes equal the data area whenever the allocator is idle with no request
  open,
* DRAM accesses are single beats to a header or a record,
* nothing outside the control block is written while the image flag is set,
* a close request hands out nothing and is answered ``ok`` with the image flag clear,
* whenever the allocator rests, its state is one of the rest states below.

The data area is one frame, and requests are for 2 KB and 4 KB chunks, so the shadow map has two
bits. For the proof ``imc_alloc`` is built with list counts of 2 bits (``LIST_COUNT_W``), one
cached next node per list (``NEXT_DEPTH``) and two entries in its table of writes waiting for a B
(``WRITE_TABLE_DEPTH``), where the shipped values are 32, 3 and 8. All four tenants, both jobs
and all 25 lists are in the build.

Rest states
~~~~~~~~~~~

The allocator rests when ``o_idle`` is high and no access command, access or list update is under
way. No allocation is then open and no write waits for its B. With one frame, every rest state
is one of these:

====================================== ================================= ============ ==========
Frame                                  Lists                             Free nodes   Free bytes
                                                                         in record
====================================== ================================= ============ ==========
Beyond the frontier                    All empty                         (not read)   4,096
Held whole                             All empty                         None         0
Free whole                             Shared list holds the frame       Node 0       4,096
Split, one half held                   Other half alone on its tenant's  Other half   2,048
                                       2 KB list
Split, both halves held by one tenant  All empty                         None         0
====================================== ================================= ============ ==========

Once the frame is carved, its record has the carved bit set and no free bit below 2 KB, and the
header of a listed chunk has ``next`` and ``prev`` at 0. A response may be on its way in the rest
cycle. The table is then read with that chunk already held.

Proof
~~~~~

The proof is meant as an induction over the rest points, in three tasks of ``formal/alloc.sby``.
``make formal`` runs only the ``reset`` task as ``ownership``, because the two step tasks take
longer than its time limit (see `Status of the step`_):

============== =============================== ============== ======= =========================
Task           Start                           Memory         Depth   Shows
============== =============================== ============== ======= =========================
``reset``      Reset                           Free delays    26      The first rest state is
                                                                      in the table, and the
                                                                      checks hold for 26 cycles
``step_alloc`` Any rest state of the table,    Fixed latency  59      Every check holds until
               with an allocation or nothing                          the next rest, which is
               offered in the first cycle                             in the table again
``step_free``  Any rest state of the table,    Fixed latency  59      The same, for a free
               with a free offered in the
               first cycle
============== =============================== ============== ======= =========================

The two step tasks also assert that an operation started in the first cycle ends within 58 cycles,
so their depth holds every operation whole. Requests offered while the allocator works are ignored
until it rests, and a request offered at a rest starts the next step, so one request per step loses
no trace. Together the tasks show that every check holds on every trace from reset that rests
between its operations, with the fixed-latency memory, at any length.

The fixed-latency memory takes every request at once, answers a read in the next cycle and sends
the B of a write five cycles after it. That is late enough for the hand-out check to find the
record write of its own allocation still waiting for its B. In the reset task the memory takes
requests with free READY, answers a read after a free delay and each write's B after a free delay
and in any order. Its contents start free, so the allocator may never rely on DRAM starting
clean.

Assumptions:

* Every DRAM response is OKAY. An error response loses a chunk by design (the allocator
  specification, Errors), so the balance does not hold after one.
* A job has one allocation or close request open at a time, and frees only chunks that its
  tenant holds, with their class. Allocations are for 2 KB and 4 KB chunks only. A close request
  may be offered at any time, also with the image flag clear, which a job never does.
* No reservation, flush, restore or init command is issued. Reset leaves the allocator as init
  does, with the image flag set, so the first operation writes the magic word of the control
  block to 0 before it starts. That write (beat 0, bytes 0 to 3, data 0) is the only one the
  harness allows outside the headers and the record.

The proof does not reach chunks below 2 KB, so splits and merges of more than one level, or a
second frame, so lists of more than one chunk, pops that take the next node from a header or from
the cache, unlinks from the middle of a list and pushes in front of another chunk. Nor does it
reach error responses, commands, or free memory delays past the first 26 cycles. These are left
to ``tb_alloc`` and to the concurrent assertions in the top-level tests.

Status of the step
~~~~~~~~~~~~~~~~~~

Both step tasks passed at depth 45, with an operation limit of 44 cycles, when run by hand with SymbiYosys on the shared machine, at a
load average of 20 to 90 on its 8 cores. ``step_free`` took 2,985 s of wall clock
(1,050 s of processor time) and ``step_alloc`` 3,439 s (1,497 s). That is past the limit of
``make formal``, which therefore runs the ``reset`` task alone. An earlier version of the step
found a counterexample in the harness, not in the allocator (a free of the chunk handed out in
the first cycle, before the shadow map held it), which the first-cycle assumption now excludes.
Those runs predate the closing write of the control block. The first operation of a step whose
image flag is set now takes up to about a dozen cycles more, so the limit is 58 cycles and the
depth 59, and the step tasks have not been run at these values.

The induction still has a gap, which these passes do not close. The allocator takes a new request as
soon as its FSM is idle, while the last B of the previous operation may still be outstanding, and
``o_idle`` is low until that B arrives. Operations that follow each other this closely never pass
through a rest state, so the step does not cover them. The rest states have to admit writes that
wait for their B, with the table entries, the B pipeline and the beats they name, before the
proof can be called unbounded.

Cover
~~~~~

``ownership-cover`` runs the ``reset_cover`` task of ``formal/alloc.sby`` in cover mode, in the
environment of the ``reset`` task and at its depth. It passes when a chunk is handed out and a
close request is answered within the 26 cycles, so the bounded proof is not vacuous. The first
hand-out is reached at step 23, after the closing write that follows reset, and the first close
answer at step 10.

A longer cover, the ``cover`` task, runs from reset with the fixed-latency memory and one schedule
of requests: tenant 0 takes a 2 KB chunk from a new frame and frees it, which merges it with its
free buddy, and tenant 1 then takes the merged 4 KB chunk. It reaches, within 110 cycles, the
first hand-out at step 29, the merge's read of the buddy's header at step 45, the next allocation
taken at step 66 and the hand-out of the merged chunk at step 94. It took 1,471 s, so it is not
part of ``make formal``. It was run once through ``formal/run.py``, which ran it as
``ownership-cover`` at the time.

Grant bound
-----------

The interface specification (Tenant isolation) states that while a request of tenant *t* stays
ready, some request of *t* is granted within N\ :sub:`t` cycles, and the memory port specification
(Grant bound) derives N\ :sub:`t` from the weights, the quantum, the debt limit and the longest
burst. The harness watches one tenant (a free constant, so any of the four), counts the cycles in
which a request of that tenant is ready and none of its requests is granted, and asserts that the
count stays below N\ :sub:`t`. It computes N\ :sub:`t` with the specification's formula from the
weights, quantum, debt limit and burst of the run. A request is ready when a slot of its group or a
shared slot is free, its AR or AW queue has room, and a background request fits its channel's
limiter room and finds no other path holding the claim. The queue's room is what a ready DRAM port
gives the arbiter, since a granted request goes into the two-entry AR or AW queue.

The proof runs on the arbiter of ``imc_memport``: both channels' request selection
(``imc_memport_issue``, with the product's eleven read and seven write paths) and the deficit
round robin (``imc_memport_drr``) with the background turn and the served set, wired as in
``imc_memport``. Free slots, queue room, the limiter's room of each channel and the limiter's
claim (whether one is held, and by which of the eighteen paths) are free inputs every cycle. That
covers every behaviour of the slot pools, the queues and the limiter, so the proof holds at every
background share and every sequence of claims, which enter the property only through readiness.
The ends of bursts in flight (``i_rd_done`` and ``i_wr_done`` with their tenants) are free inputs
too, with no assumption at all, so a read's last beat or a write's B can come in any cycle or
never, even for a tenant with nothing in flight. The proof therefore holds with a write counted in
flight until its B, whatever the DRAM's write latency, and also if a count is released twice.
The requests of all eighteen paths are free, of any class and length, and those of the three
shared paths also of any tenant and background flag. A per-tenant path carries foreground
requests of its own tenant only, and a request that is not granted stays unchanged in the next
cycle, as the requester interface requires (and ``imc_memport`` asserts both). The issue stages keep registered copies of the
held background requests for the turn and the served set, and those copies stand for the request
at the input only under that rule.

The derivation holds for any quantum unit, debt limit and burst length, so we prove it at a small
size through the arbiter's parameters: one beat per unit of weight, a debt limit of 2 beats and
single-beat bursts, which puts the deepest debt at 5 beats. In ``make formal`` the four weights
are free constants from 0 to 15 (task ``small_any``), so the one run covers every weight setting
and every watched tenant. The other tasks of ``formal/memport.sby`` are run by hand, and their
outcomes were:

=============== ============================== ========= ======== ===================================
Task            Weights (tenants 0 to 3)       t         N(t)     Outcome
=============== ============================== ========= ======== ===================================
``small_any``   Free constants, 0 to 15        any       32 to    Proved (``make formal``)
                                                         381
``small_equal`` 1, 1, 1, 1                     any       87       Proved by hand
``small_mixed`` 1, 15, 15, 15                  0         381      Proved by hand
                                               1 to 3    88
``equal``       1, 1, 1, 1 at the shipped      any       3,720    Proved by hand
                quantum, debt limit and burst
``mixed``       1, 15, 15, 15 at the shipped   0         30,600   Proved by hand
                sizes                          1 to 3    5,704
``small_bound`` Free constants, 0 to 15        any       32 to    Bound alone, BMC to depth 40, for
                                                         381      F4 (below), not run on the product
                                                                  RTL
=============== ============================== ========= ======== ===================================

The proof tasks use the bitwuzla solver, the cover task yices, and ``small_bound`` ABC's
``bmc3``. With yices, ``small_any`` stayed undecided for 15 minutes at depth 6 and again at depth
2, and ``equal`` for 14 minutes, while ``small_equal`` and ``small_mixed`` closed with either
solver. Because the lemmas do not depend on the size, the induction closes at the shipped
quantum, debt limit and burst as well. We ran it there for the two fixed weight settings only,
because free weights would need the harness's loop for k\ :sub:`t` over a deepest debt of 575
beats.

A counter compared against N\ :sub:`t` cannot be proved by BMC or by induction on its own,
because both would have to look at least N\ :sub:`t` cycles deep. The harness therefore keeps
ghost counters that follow the derivation, all cleared whenever the watched tenant is not
waiting: the cycles in which each other tenant was granted, the cycles without such a grant, the
refills of each tenant and the turn arrivals. It asserts the steps of the derivation as lemmas,
with *t* the watched tenant and *v* any other:

======================== =============================================================================
Lemma                    Statement
======================== =============================================================================
Deficit cap              Every deficit is at most its tenant's quantum.
Deficit floor            Every deficit, less the charges still in the charge registers, is at least
                         -(D - 1 + 4L).
Charges                  Each charge register holds 1 to L beats.
Cycles                   The wait is at most the cycles with a grant to some *v* plus the cycles
                         without one.
Grants of *v*            The cycles with a grant to *v*, plus its deficit less its charges in flight,
                         are at most (refills of *v* + 1) Q\ :sub:`v`.
Refill order             Refills of *v* are at most the refills of *t*, plus one once the turn has
                         passed *v* since the last refill of *t*.
Cycles without a grant   At most the turn arrivals plus the refills, and the refills plus a pending
                         refill are at most the arrivals plus one.
Turn arrivals            At most 4 times the refills of *t*, plus the place of the turn in the round
                         that ends with the next refill of *t*.
Deficit of *t*           Never charged while it waits, so its deficit less its charges in flight is
                         positive or at least r Q\ :sub:`t` - (D - 1 + 4L) after r refills.
Refills of *t*           At most k\ :sub:`t`, and after the k\ :sub:`t`-th the turn is at *t*
                         with its refill done, so *t* is granted in that cycle.
======================== =============================================================================

The background turn and the served set add these lemmas, asserted for every tenant:

======================== =============================================================================
Lemma                    Statement
======================== =============================================================================
Held copy                A registered copy of a background request that checks ready belongs to a
                         request that is ready at the input.
Turn                     While ``bg_first`` of a tenant is set and a held background request of the
                         tenant is ready, no foreground request of the tenant is granted.
Served set               No served background path of a tenant is granted while an unserved path of
                         the tenant has a held background request ready.
Streak                   The streak never passes K - 1 (it is two bits wide at K = 4, so this holds
                         by its width).
Background bound         A background request of *t* on a watched path (a free constant) that stays
                         ready is followed by a background grant of *t* within (K + 1) N\ :sub:`t` + 1
                         cycles.
Foreground cycles        While it stays ready, *t* has at most K foreground grant cycles, and while
                         the streak is below K - 1 at most the streak plus the foreground grant still
                         in the charge register.
Waits between them       The cycles it has stayed ready are at most the foreground grant cycles times
                         N\ :sub:`t` plus the present wait of *t*.
Held from its second     From its second cycle on, the watched request is the held copy of its path,
cycle                    so the turn holds the foreground of *t* back once the streak is full.
======================== =============================================================================

Together the lemmas bound the wait below N\ :sub:`t` in every state that satisfies them, and each
lemma holds after a cycle in which all of them held, so the set is inductive. SymbiYosys proves it
by k-induction in ``make formal`` (``grant``, task ``small_any`` of ``formal/memport.sby``). The
lemmas were written to close in one step, and the induction also closed at a depth of 2 when we
tried it by hand. The depth is 6 so that the base case, a BMC over the first six cycles, is deep
enough to catch F4 (below).

Assumptions:

* Reset is held in the first cycle, and not again.
* The weights are constant for the whole run. A weight written during a wait is not covered, and
  the specification states the bound for unchanged weights.
* Every request has a class of the three defined and at most L beats.
* A request that is not granted is raised again in the next cycle with the same tenant, class,
  background flag and length. The claim names one of the eighteen paths.
* A request on a per-tenant path carries that path's tenant and no background flag.

With a write counted in flight until its B, ``python3 formal/run.py --jobs 2 --only grant
grant-cover`` proved ``small_any`` by k-induction at depth 6 in 58 s (closed at step 5), reached
every cover of ``small_cover`` in 39 s, and F4 and F6 gave their counterexamples in the base case
after 26 s (step 4) and 36 s (step 5), with two runs at a time on a loaded machine. The rest of
``make formal`` and the other tasks of the table above were not run again after the background
turn was added. F6 saturates the streak one short of K - 1, so the turn never comes, and breaks the lemma on foreground cycles in cycle 5. A copy with
``bg_first`` tied low instead breaks the same lemma only in cycle 6, beyond the base case's depth
of 6, and its failed induction ended without a counterexample trace, so that form is not used.
At a depth of 8 the proof ran out of its 600 s.

The proof does not cover these parts of the memory port specification (Background bound), which
are checked in simulation only:

* that between two background grant cycles that the flag forces the tenant has at least K - 1
  foreground grant cycles,
* the limiter's claims: that a claimed burst fits within max(R, W) + H and that no other path is
  admitted while a claim is held, which needs a second harness with the limiter at a reduced
  window. The limiter asserts the second (``a_claim_only``) in simulation, and the checker
  asserts C\ :sub:`v` and G\ :sub:`t` (Assertions in simulation).

Its deliberate test bug F4 keeps the turn with a blocked tenant while a tenant that cannot borrow
waits. The base case finds it in cycle 4 as a failure of the lemma on cycles without a grant: the
watched tenant is in debt below -D, the turn tenant holds credit but has nothing ready, and a
cycle passes without a grant and without a move of the turn. The trace breaks a lemma, not the
bound itself, which would fail only after N\ :sub:`t` cycles. To see the bound itself fail, we
ran the task ``small_bound`` by hand on the copy with F4. It checks only the bound, with free
weights, by BMC to a depth of 40 with ABC's ``bmc3``. It gave a counterexample at cycle 34 after
399 s: with weights 1, 1, 0 and 14, tenant 3 (N = 32) waits 32 cycles while the turn stays with a
blocked tenant.

The cover task ``small_cover`` (``grant-cover`` in ``make formal``, cover mode, depth 24) checks
that the harness is not vacuous. It reaches a wait of at least 12 cycles through two refills of the
watched tenant that ends in its grant, a waiting cycle in which both channels are granted to
other tenants, a waiting cycle in which the turn leaves a blocked tenant that still holds credit,
and the watched tenant at the deepest debt of -(D - 1 + 4L) while it waits. By hand, with the
first cover raised to a wait of at least 24 cycles through three refills and a depth of 32,
bitwuzla reached it at cycle 27 after 11 minutes, too long for ``make formal``.

Assertions in simulation
------------------------

``formal/sva/props.f`` adds three checker modules to the top-level testbench, each bound into
every instance of its unit. ``dv/tb/files.f`` reads it, so every build of ``make test-top``,
``make test-top-verilator`` and ``make coverage`` runs all three in every top-level test, with
assertions on (Verilator gets ``--assert``, and the simulator checks assertions unless told not
to). The checkers work at the shipped sizes and use implications and local state, which both
simulators take. Unit testbenches do not read ``props.f``, but ``tb_memport`` reads
``imc_memport_props.sv`` alone, so the memory port checker also runs in every phase of
``make test-memport``.

=============================== =========== ===============================================
File                            Bound into  Assertions
=============================== =========== ===============================================
``imc_ingress_props.sv``        imc_ingress ``a_r_owed``, ``a_r_length``, ``a_r_whole_burst``,
                                            ``a_r_refused``, ``a_r_held``, ``a_b_owed``,
                                            ``a_b_refused``, ``a_b_held``,
                                            ``a_idle_owes_nothing``, ``a_accept_in_order``,
                                            ``a_r_in_order``, ``a_b_in_order``,
                                            ``a_b_after_data``, ``a_park_once``,
                                            ``a_dispatch_once``,
                                            ``a_hold_requested``, ``a_hold_no_dispatch``,
                                            ``a_hold_none_at_hot``, ``a_hold_none_active``,
                                            ``a_hold_one_per_page``
``imc_alloc_props.sv``          imc_alloc   ``a_handout_clear``, ``a_handout_unlisted``,
                                            ``a_free_held``, ``a_header_not_held``,
                                            ``a_header_read_free``, ``a_record_not_held``,
                                            ``a_bytes_balance``, ``a_chunk_bytes``
``imc_memport_props.sv``        imc_memport ``a_grant_bound``, ``a_bg_bound``,
                                            ``a_bg_grant_bound``, ``a_claim_bound``
=============================== =========== ===============================================

Response checks
~~~~~~~~~~~~~~~

The ingress checker follows every port at the AXI level. Per port and ID it keeps the reads owed
in handshake order with their ARLEN, and for reads and writes whether the request is refused. It
decides a refusal from the handshake alone, by the rules of the interface specification (Host
address space): a disabled tenant, a burst the block does not serve, or an address outside the
partition. It then checks that

* an R beat or a B carries an ID that is owed one, and a B follows the last W beat of a write,
* RLAST is high exactly on beat ARLEN + 1 of the oldest read owed for that ID,
* a burst is not interleaved with another one and keeps its RRESP on every beat,
* a refused request is answered SLVERR,
* RVALID and BVALID stay up with their ID, RLAST and response until taken,
* while ``o_idle`` is high nothing is owed but a last R beat or a B still on its channel.

Order is also checked inside the unit, by tracker. Each request must enter its tracker in the
order of its port's handshakes, with the same ID, direction, length and refusal. Every read burst
and every B that a port's response path starts must then come from the oldest tracker of that
port, ID and direction not yet answered, and a B may start only once the last W beat of its own
write has been taken (W data follows AW order on a port). A tracker starts its response once. So
two reads of one ID and one length that swap places are caught, which the AXI-level check alone
would miss. Finally, a tracker is never dispatched again while the hot path holds it, and a
request is handed to a job only after the hot path has parked it, and once until the job
completes it.

Hold checks
~~~~~~~~~~~

The same checker follows the hold port. While a job's hold is granted, no request on its page is
in the dispatch register, dispatched and not yet completed, or completed by the hot path, and no
ACTIVE tracker lies on the page. A grant follows a request for that job, and two holds on one page
are never granted together. The page release command runs its pages as migration jobs, which take
and release their holds on this port like a demotion, so release jobs are checked as well.

Ownership checks
~~~~~~~~~~~~~~~~

The allocator checker keeps a shadow map of the chunks held (class and tenant by first granule)
over the whole data area and checks that

* a chunk handed out lies in the data area, is aligned to its size, and overlaps no chunk held,
* no list head and no cached next node lies inside a chunk when it is handed out,
* a free names a chunk held by that tenant with that class,
* every header write goes to a granule that nobody holds, and every header read (a pop or the
  unlink of a buddy for a merge) reads a granule that nobody holds, so a merge takes only a free
  buddy,
* no record write leaves a free bit set on a node that covers a held granule,
* free bytes plus held bytes equal the data area, and each tenant's chunk bytes equal the bytes
  it holds, whenever the allocator is idle with no request open.

The checker stops after a RESTORE, whose chunks it never saw. It drops the byte balance after a
metadata error, and skips the chunk bytes from an INIT until the INIT is done.

Grant bound check
~~~~~~~~~~~~~~~~~

The memory port checker follows all eleven read paths (the three shared paths, the fill path of
each tenant and the hot read path of each tenant) and the seven write paths. A tenant is ready in a cycle when one of its requests
is ready as the interface specification (Tenant isolation) defines it. The checker works this out
on its own, from the slots' busy bits by class, the room in the AR or AW queue, and the
background limiter's room and claim, not from the arbiter's flags. It counts the cycles in which
a tenant stays ready without a grant and asserts that the count stays below N\ :sub:`t`, computed
from the programmed weights in every cycle (3,720 cycles at equal weights).

It checks the background bounds of the interface specification (Tenant isolation) the same way,
with R and W taken as 4,096 cycles, a round figure above the longest latency the testbench's DRAM
model is set to (1,500 + 1,500 cycles for a write):

* ``a_bg_bound``: the cycles in which the background request of a path stays ready and no
  background request of its tenant is granted stay below (K + 1) N\ :sub:`t` + 1,
* ``a_bg_grant_bound``: the cycles in which a tenant has a background request valid and none of
  its background requests is granted stay below G\ :sub:`t`, with C the largest C\ :sub:`v`,
* ``a_claim_bound``: a claim is held for fewer than C\ :sub:`v` cycles, with *v* the tenant of
  the claimed request.

Signals inside the units
~~~~~~~~~~~~~~~~~~~~~~~~

The bind statements connect a few signals below the unit's ports: the tracker allocation, the
tracker table and its ACTIVE flags of ``imc_ingress``, the burst and B starts of each port's
``imc_ingress_rsp``, the list heads, counts and cached next nodes of ``imc_alloc_lists``, and the
slot busy bits, queue room, limiter room and claim of ``imc_memport``. A renamed signal makes the
testbench fail to build, never pass silently.

Limits
~~~~~~

The checkers see which tracker answers but not the data it returns, which is left to the
testbench's reference model. The grant bound is checked per tenant, as the specification states
it, not per request. The allocator checker says nothing after a RESTORE, and nothing about the
byte balance after a metadata error. The hold checks follow the page, so a job that works on
DRAM before its grant or after its release is outside them. The order and hold checks read
signals inside ``imc_ingress`` (see above), so they check the unit's own view of which request is
answered.

Deliberate test bugs of the checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each row below is a deliberate test bug, kept in ``formal/sva/bugs.tsv``. No row is a switch in
the product. ``dv/scripts/sva_bugs.py`` applies a row to a copy of ``rtl/`` under
``build/sva_bugs/``, runs the named top-level test on that copy in the simulator, and passes the
row only if the named assertion of the checker fails in it. Other assertions may fail as well.
The script is not part of CI. We ran it once by hand on this tree, with the simulator command of
``make test-top`` as its ``--sim`` argument, and it caught all four rows.

=== ========= =========================== ======================= ====================== =================================
Bug Property  File                        Test (seed 1)           Assertion              Fault
=== ========= =========================== ======================= ====================== =================================
S1  Responses ``imc_ingress_trackers.sv`` ``model_same_id_reads`` ``a_r_in_order``       A finished read answers before an
                                                                                         older read of its ID
S2  Locks     ``imc_ingress_lock.sv``     ``release_queued``      ``a_hold_none_active`` A hold is granted while a request
                                                                                         on its page is ACTIVE
S3  Ownership ``imc_alloc_ctrl.sv``       ``overflow_reads``      ``a_header_read_free`` A free merges with its buddy
                                                                                         whether or not the record shows
                                                                                         the buddy free
S4  Grant     ``imc_memport_drr.sv``      ``fair_miss``           ``a_grant_bound``      Tenant 3 is never refilled at its
                                                                                         turn, so it stops once its debt
                                                                                         reaches the limit
=== ========= =========================== ======================= ====================== =================================

Each of the four tests passes with the checkers on the real RTL (see below).

The background bounds (``a_bg_bound``, ``a_bg_grant_bound`` and ``a_claim_bound``) have no
deliberate test bug yet. A copy of the RTL with ``bg_first`` tied low ran two top-level tests
without firing them: ``err_memory_two_paths``, and a test in which tenant 0 kept 16 reads of a
hot page in flight on a DRAM model answering in 4 cycles while one of its writes parked, where
the relayout still ended within 380 cycles. At the top level a tenant's own reads leave gaps at
the memory port (at most 10 of them were in flight), so its background gets through without the
turn. ``tb_memport`` shows the fault, since its requesters keep a request up in every cycle:
with ``bg_first`` tied low its turn phase fails at once on more than K foreground grant cycles.

Regression with the checkers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We ran the 64 tests of ``make test-top`` once in the simulator on this tree, with the checkers
bound, through ``dv/scripts/run_tests.py`` with the target's simulator command and test list
(in two halves, three tests at a time). 59 passed, and the five tests of the known-issues list
(``dv/tests/known_issues.txt``) failed as listed, for their own reasons. No assertion of a
checker failed in any test, the five known issues included. ``a_park_once`` was added after
this run. It has run in ``model_repeated_parking``, ``cold_read``, ``cold_write``,
``cold_queued_reads``, ``overflow_reads``, ``release_queued``, ``release_migrating``,
``reset_mid_job``, ``flush_cold``, ``job_error``, ``flush_during_relayout`` and
``promote_preloaded`` (seed 1 each), which all passed, and not in the rest of the regression.

=========================== ==== ======= ============================ ==== ============
Test                        Seed Outcome Test                         Seed Outcome
=========================== ==== ======= ============================ ==== ============
``smoke``                   1    Pass    ``quota_refusal``            1    Pass
``partition``               1    Pass    ``space_exhausted``          1    Pass
``fixed_exclusive``         1    Pass    ``low_space_irq``            1    Pass
``wrap_narrow``             1    Pass    ``class_empty``              1    Pass
``wrap_narrow``             2    Pass    ``fg_behind_bg``             1    Pass
``random``                  1    Pass    ``update_hol``               1    Pass
``random``                  2    Pass    ``err_memory_two_paths``     1    Pass
``random``                  3    Pass    ``alloc_error_exact``        1    Pass
``back_to_back``            1    Pass    ``quota_race``               1    Pass
``hot_spot``                1    Pass    ``cold_read``                1    Pass
``hot_spot``                2    Pass    ``cold_write``               1    Pass
``withheld_wdata``          1    Pass    ``cold_queued_reads``        1    Pass
``tenant_isolation``        1    Pass    ``demote_write_phase``       1    Fail, listed
                                                                           known issue
``mem_error``               1    Pass    ``relayout_behind_demotion`` 1    Fail, listed
                                                                           known issue
``mem_error``               8    Pass    ``demote_tokens``            1    Pass
``job_error``               1    Pass    ``epoch_skip``               1    Fail, listed
                                                                           known issue
``reset_traffic``           1    Pass    ``both_buffers``             1    Pass
``reset_traffic``           2    Pass    ``flush_cold``               1    Pass
``random_init``             1    Pass    ``cold_job_error``           1    Fail, listed
                                                                           known issue
``random_init``             2    Pass    ``marks_during_scan``        1    Pass
``overflow_reads``          1    Pass    ``bg_window_cold``           1    Fail, listed
                                                                           known issue
``zero_page``               1    Pass    ``quota_demotion``           1    Pass
``slow_writes_reuse``       1    Pass    ``reset_mid_job``            1    Pass
``flush_during_relayout``   1    Pass    ``promote_preloaded``        1    Pass
``flush_restore``           1    Pass    ``promotion_skipped``        1    Pass
``bg_window``               1    Pass    ``release_quota``            1    Pass
``fair_miss``               1    Pass    ``release_queued``           1    Pass
``model_read_after_write``  1    Pass    ``release_migrating``        1    Pass
``model_same_id_reads``     1    Pass    ``release_zero_range``       1    Pass
``model_back_to_back_jobs`` 1    Pass    ``release_flush_reset``      1    Pass
``model_repeated_parking``  1    Pass    ``release_refused``          1    Pass
``min_bg_share``            1    Pass    ``release_buffers``          1    Pass
=========================== ==== ======= ============================ ==== ============

Since then, one clean-clone run of ``.ci/run`` ran the whole top-level regression (68 tests,
``a_park_once`` and the four tests of traces beyond the proofs included) with all three checkers
bound, in the simulator (``make test-top``) and in Verilator (``make test-top-verilator``, whose
runs also give ``make coverage``). In each simulator 63 tests passed and the five listed known
issues failed as listed. No checker assertion failed. The testbench lint of
``make lint`` (Verilator ``-Wall`` and slang on ``tb_top``) passes with all three checkers. By
hand, each unit testbench also ran (seed 1) with its own checker bound, read from the command line
as the unit's file lists do not include it. ``tb_memport``, ``tb_alloc`` and ``tb_ingress``
passed in Verilator and in the simulator with them.

Cost
~~~~

The checkers run in every top-level test, so their cost falls on the whole regression. We compared
the processor time of each simulator run (user plus system time of the simulator process, which
the load of other jobs on the machine disturbs less than the wall clock) with and without
``props.f`` in the file list, on ten tests of the regression, the two runs side by side under the
same load. Each figure includes the simulator's compile, which every test repeats.

================== ==== =========== ======== =====
Test               Seed Without (s) With (s) Added
================== ==== =========== ======== =====
``back_to_back``   1    13          26       +96 %
``class_empty``    1    12          8        -32 %
``cold_read``      1    29          32       +11 %
``fair_miss``      1    63          87       +37 %
``hot_spot``       1    40          57       +42 %
``mem_error``      1    35          38       +9 %
``overflow_reads`` 1    12          18       +42 %
``random``         1    59          62       +6 %
``release_quota``  1    28          31       +12 %
``reset_traffic``  1    24          43       +82 %
All of the above        315         402      +28 %
================== ==== =========== ======== =====

The checkers add about 28% to the simulator's processor time over these ten tests, but a single
test varies widely between runs (a second pair of ``back_to_back`` runs took 28 s without and
30 s with the checkers), so only the total is meaningful. Three runs of ``random``
(seed 1) each way, side by side, took 54 to 65 s without the checkers (60 s on average) and 60 to
76 s with them (71 s on average), which puts the cost nearer 20%. Either way it is more than we
would like, and the checkers have not been tuned for speed yet. The wall clock of the ten
tests grew by about 30% (600 s to 782 s). The cost in Verilator has not been measured, for the
reason above.

Deliberate test bugs
--------------------

Each row below is a deliberate test bug. ``formal/run.py`` applies it to a copy of ``rtl/`` under
``build/formal/bugs/`` and runs its proof there, which must fail with a counterexample. No bug is
a switch in the product.

==== ============ =============================== ===============================================
Bug  Proof        File                            Fault
==== ============ =============================== ===============================================
F1   responses    ``imc_ingress_trackers.sv``     A request does not link behind the same-ID
                                                  request still in the search stage
F2   locks        ``imc_ingress_lock.sv``         A hold is granted while a request on its page
                                                  is ACTIVE
F3   ownership    ``imc_alloc_ctrl.sv``           A chunk is handed out while a write into it or
                                                  onto its record still waits for its B
F4   grant        ``imc_memport_drr.sv``          The turn stays with a blocked tenant while a
                                                  tenant that cannot borrow waits
F5   ownership    ``imc_alloc_ctrl.sv``           A free merges with its buddy whether or not the
                                                  record shows the buddy free
F6   grant        ``imc_memport_drr.sv``          The streak stops one short of K - 1, so the
                                                  background turn never comes
==== ============ =============================== ===============================================

Results
-------

One run of ``make formal`` inside ``.ci/run`` on a clean clone of this tree (before its last
change, which only moved a testbench helper), sharing the machine's eight cores with the rest of
CI, gave the figures below. The step is the last one the log names
(for an induction, the step at which it closed).

================= ============================== ====== ==========
Run               Outcome                        Step   Wall clock
================= ============================== ====== ==========
responses         Pass, k-induction              4      86 s
locks             Pass, k-induction              7      54 s
ownership         Pass, bounded at depth 26      25     341 s
grant             Pass, k-induction              5      99 s
responses-cover   Pass, every cover reached             106 s
locks-cover       Pass, every cover reached             59 s
ownership-cover   Pass, every cover reached             42 s
grant-cover       Pass, every cover reached             54 s
F1                Counterexample                 4      60 s
F2                Counterexample                 5      47 s
F3                Counterexample                 23     171 s
F4                Counterexample                 4      39 s
F5                No counterexample, known issue 25     306 s
================= ============================== ====== ==========

The target passed with F5 as its one known issue: 13 runs, none failed. The rows of
``ownership``, ``ownership-cover``, F3 and F5 are from a later run of those four alone
(``formal/run.py --jobs 2 --only ownership ownership-cover``), after the close request was added,
on the shared machine. It passed with F5 as its known issue.

Known issues
------------

* The chunk-ownership proof in ``make formal`` is bounded at 26 cycles from reset, which holds one
  allocation with the closing write before it. Its step tasks, which carry it over allocations and frees between rest states, ran
  only by hand (about 50 minutes each), and their induction misses operations that start before
  the previous one's last B has arrived (see `Status of the step`_). Its deliberate test bug F5
  (a merge of a held buddy) is therefore not caught in ``make formal`` and is listed in
  ``formal/known_issues.txt``. It was caught by ``step_free`` by hand.
* The ownership proof's size does not reach chunks below 2 KB, a second frame, error responses
  or commands.
* The responses and page-lock proofs drive port 0 only, with two IDs and two pages. The responses
  proof checks order through the trackers and burst lengths, not data, and its bug F1 is caught
  by an invariant of the search stage rather than by an order check, which would need six cycles
  of base case.
* The grant bound is proved for weights that do not change during a wait, at the small size for
  every weight setting and at the shipped sizes for two fixed settings only.
* The ingress and allocator harnesses read design registers through hierarchical names in their
  shells, so renaming those registers breaks the proofs until the shells follow.
