Formal proofs
=============

We prove four properties of the block with SymbiYosys at small sizes. Each proof puts a unit under
a harness in ``formal/``. The harness drives the unit's ports from free inputs, keeps them within
the assumptions listed below, and checks the property with immediate assertions, because Yosys
takes no SVA implication or sequence. The unit is read through ``read_slang`` with its own
assertion sections left out, since those use implications. A small shell module
(``imc_formal_*_shell.sv``), read together with the RTL, sets the small sizes and takes the struct
ports apart into plain fields for the harness, which Yosys reads as Verilog.

The harnesses also hold cover statements under the ``COVER`` define. They are not part of ``make
formal``. We ran them by hand, with SymbiYosys in cover mode on the same scripts and the define
added, to find the depths that the sections below quote.

Each property is also written as concurrent SVA on the real units at their shipped sizes, in
``formal/sva/``, and bound into the top-level tests (see `Assertions in simulation`_).

================ ============ ================================ ============== ==============
Property         Unit         Size                             Proof          Engine
================ ============ ================================ ============== ==============
Responses        imc_ingress  6 trackers (1 reserved per       Bounded,       smtbmc yices
                              tenant, 2 shared), port 0, IDs   depth 9
                              0 and 1, 4 pages
Page locks       imc_ingress  6 trackers, port 0, 4 pages,     Bounded,       smtbmc yices
                              both hold slots                  depth 12
Chunk ownership  imc_alloc    1 frame, 2 KB and 4 KB chunks,   Bounded,       smtbmc yices
                              4 tenants, 2-bit list counts,    depth 20 (the
                              1 cached node, 2 write entries   step tasks run
                                                               by hand)
Grant bound      imc_memport  Quantum of 1 beat per unit of    Unbounded      abc pdr
                 arbiter      weight, debt limit 2, bursts of  (PDR), not
                              1 beat, equal weights            decided
================ ============ ================================ ============== ==============

``make formal`` runs the four proofs and then the deliberate test bugs of ``formal/bugs.tsv``
(see `Deliberate test bugs`_), four runs at a time, each under its own time limit. Every proof
must pass and every bug must give a counterexample. A proof that fails, stays undecided, hits its
time limit or does not run fails the target, unless it is listed in ``formal/known_issues.txt``
with its reason. A listed run still runs and its outcome is printed, never as a pass. ``make
formal-proofs`` runs the proofs alone.

Responses
---------

On a tenant port every accepted AR gets exactly ARLEN + 1 R beats with RLAST on the last one only,
every accepted AW gets exactly one B, and responses of one ID come back in the order their
requests were accepted. This holds whatever the response (OKAY or SLVERR) and across dispatch,
parking and the jobs' completions.

The harness keeps, per ID, the bursts owed in acceptance order with their ARLEN, and checks on
every beat and B:

* the ID has a burst or write owed, and a B comes only after the last W beat of a burst,
* RLAST is high exactly on beat ARLEN + 1 of the oldest burst owed for that ID,
* a read burst is not interleaved with another one,
* a burst refused at acceptance (disabled tenant, FIXED burst, address above 64 GiB or outside
  the partition) is answered SLVERR,
* RVALID and BVALID stay up with their ID until taken,
* while ``o_idle`` is high, nothing is owed but a last R beat or a B still on its channel,
* a request is never dispatched again while the hot path holds it, and a park only hands over a
  request that the hot path parked.

Note that ``o_idle`` is high while the last beat of a burst or a B waits for its READY, because
the tracker is freed when that beat leaves the buffer. The specification defines ``o_idle`` by the
trackers and port queues, so this is its specified behaviour.

Order is checked through the lengths of the bursts owed. Two reads of one ID and one length that
swap places are not told apart, because the harness has no data.

Assumptions:

* Reset is held in the first cycle, and not again.
* The host keeps AXI handshakes: a raised ARVALID, AWVALID or WVALID stays with its payload until
  READY. Writes are single beats (AWLEN 0) and reads have up to four beats. Addresses lie in the
  first four pages (bits 35 to 14 zero), with 16- to 64-byte beats aligned to 16 bytes. Bits 39
  to 36 are free, so requests at or above 64 GiB occur.
* Only port 0 carries requests. Ports 1 to 3 are in the build, idle.
* Partitions, tenant enables and shared-tracker caps are free constants (the caps at most 2).
* ``imc_hot`` completes only a request dispatched to it and not yet completed, with any response,
  replay or park reason, and a park line inside the request. A job completes only a request handed
  to it, with any response or a replay. Dispatch and park READY are free.
* Holds are requested on any page and either slot, and a job releases its hold only after the
  grant.
* The buffer ports are idle, so the proof says nothing about data.

The proof is bounded at depth 9 (cycles 0 to 8). The hand-run cover reaches two reads of one ID in
flight at cycle 3, both answered in order at cycle 8, and a B at cycle 7, so the depth holds the
shortest trace in which a same-ID pair is ordered, with a write beside it. Longer sequences, such as
a third request behind a full tracker table or a replay after a park, are not covered by the proof.
At depth 10 the last step ran 25 minutes without an answer on the shared machine.

Page locks
----------

While a job holds a page, from the grant until the release, no host request on that page is
dispatched or at the hot path, so nothing on it is answered from DRAM, and every request that was
ACTIVE on it before the grant has completed. The harness checks that no granted hold has a request
on its page in the dispatch register or dispatched and not yet completed, that a grant follows a
request, and that two holds on one page are never granted together.

The environment is that of the responses proof with whole-line beats. Hold requests name any of
the four pages and either job slot. Here a job may complete any parked request, handed over or
not, which only widens the environment.

The harness also asserts invariants of the tracker table and the response paths, read through
hierarchical references in the shell: a request at the hot path is ACTIVE and not pending
dispatch, the dispatch register holds an ACTIVE request, no ACTIVE request lies on a granted page,
the hold slots match the requests made, the search stage holds a request that is neither ACTIVE
nor parked, and each response path holds only finished trackers, each at most once. They were
written for an induction, which did not close (its counterexamples start from response-path
states that no trace reaches, and each added invariant uncovered the next one), so the proof is
bounded.

The proof is bounded at depth 12 (cycles 0 to 11). The hand-run cover reaches a grant at cycle 3, a
grant after a request on the page has left the hot path at cycle 8, and a request on the page
dispatched after the release at cycle 10. The page release command does not exist yet, so its job is
not part of the proof.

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
``reset``      Reset                           Free delays    20      The first rest state is
                                                                      in the table, and the
                                                                      checks hold for 20 cycles
``step_alloc`` Any rest state of the table,    Fixed latency  45      Every check holds until
               with an allocation or nothing                          the next rest, which is
               offered in the first cycle                             in the table again
``step_free``  Any rest state of the table,    Fixed latency  45      The same, for a free
               with a free offered in the
               first cycle
============== =============================== ============== ======= =========================

The two step tasks also assert that an operation started in the first cycle ends within 44 cycles,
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
* A job has one allocation open at a time, and frees only chunks that its tenant holds, with
  their class. Requests are for 2 KB and 4 KB chunks only.
* No reservation, flush, restore or init command is issued. Reset leaves the allocator as init
  does.

The proof does not reach chunks below 2 KB, so splits and merges of more than one level, or a
second frame, so lists of more than one chunk, pops that take the next node from a header or from
the cache, unlinks from the middle of a list and pushes in front of another chunk. Nor does it
reach error responses, commands, or free memory delays past the first 20 cycles. These are left
to ``tb_alloc`` and to the concurrent assertions in the top-level tests.

Status of the step
~~~~~~~~~~~~~~~~~~

Both step tasks passed at depth 45 when run by hand with SymbiYosys on the shared machine, at a
load average of 20 to 90 on its 8 cores. ``step_free`` took 2,985 s of wall clock
(1,050 s of processor time) and ``step_alloc`` 3,439 s (1,497 s). That is past the limit of
``make formal``, which therefore runs the ``reset`` task alone. An earlier version of the step
found a counterexample in the harness, not in the allocator (a free of the chunk handed out in
the first cycle, before the shadow map held it), which the first-cycle assumption now excludes.

The induction still has a gap, which these passes do not close. The allocator takes a new request as
soon as its FSM is idle, while the last B of the previous operation may still be outstanding, and
``o_idle`` is low until that B arrives. Operations that follow each other this closely never pass
through a rest state, so the step does not cover them. The rest states have to admit writes that
wait for their B, with the table entries, the B pipeline and the beats they name, before the
proof can be called unbounded.

Cover
~~~~~

``ownership-cover`` runs the cover task of ``formal/alloc.sby`` in cover mode, from reset with
the fixed-latency memory and one schedule of requests: tenant 0 takes a 2 KB chunk from a new
frame and frees it, which merges it with its free buddy, and tenant 1 then takes the merged 4 KB
chunk. It passes when it reaches, within 110 cycles, the first hand-out, the end of the free
(the next allocation is taken), the merge's read of the buddy's header and the hand-out of the
merged chunk. Run by ``formal/run.py --only ownership-cover`` it passed in 1,471 s, with
the first hand-out at step 29, the merge's header read at step 45, the next allocation taken at
step 66 and the merged chunk handed out at step 94.

Grant bound
-----------

The interface specification (Tenant isolation) states that while a request of tenant *t* stays
ready, some request of *t* is granted within N\ :sub:`t` cycles, and derives N\ :sub:`t` from the
weights, the quantum, the debt limit and the longest burst. The harness counts the cycles in which
a request of the watched tenant (any of the four) is ready and none of its requests is granted,
and asserts that the count stays below N\ :sub:`t`. A request is ready when a slot of its group or
a shared slot is free, its AR or AW queue has room, and a background request fits the limiter.

The proof runs on the arbiter of ``imc_memport``: both channels' request selection
(``imc_memport_issue``) and the deficit round robin (``imc_memport_drr``), wired as in
``imc_memport``. Free slots, queue room and the limiter's room are free inputs each cycle, which
covers every behaviour of the slot pools, queues and limiter. The requests of all four requesters
on both channels are free, steady until granted, of any tenant, class and background flag.

The derivation holds for any quantum unit, debt limit and burst length, so we run the proof at a
small size through the arbiter's parameters: one beat per unit of weight, a debt limit of 2
beats and single-beat bursts. With all weights at 1 that gives k = 6 and N = 87.

This proof is not decided. A bounded proof says nothing below a depth of N, and the check at a
wait of N cycles is too hard for the engines here: BMC stalled at frame N (171 at a debt limit of
4 with two-beat bursts, 87 at the size above), and PDR ran past its time limit at every size tried.
It stays in ``make formal`` as a listed known issue. With only tenants 0 and 1 sending
requests, PDR did not close within 50 minutes either.

Assertions in simulation
------------------------

``formal/sva/props.f`` adds three checker modules to the top-level testbench, each bound into
every instance of its unit. They use implications and local state, which both simulators take.

=============================== =========== ===============================================
File                            Bound into  Assertions
=============================== =========== ===============================================
``imc_ingress_props.sv``        imc_ingress ``a_r_owed``, ``a_r_length``, ``a_r_whole_burst``,
                                            ``a_r_held``, ``a_b_owed``, ``a_b_held``,
                                            ``a_idle_owes_nothing``, ``a_dispatch_once``,
                                            ``a_hold_requested``, ``a_hold_no_dispatch``,
                                            ``a_hold_none_at_hot``
``imc_alloc_props.sv``          imc_alloc   ``a_handout_clear``, ``a_free_held``,
                                            ``a_header_not_held``, ``a_record_not_held``,
                                            ``a_bytes_balance``
``imc_memport_props.sv``        imc_memport ``a_grant_bound``
=============================== =========== ===============================================

At full size the ingress checker keeps the owed bursts of all 256 IDs of every port, and the
allocator checker keeps its shadow map in an associative array over the whole data area. The
allocator checker stops after a RESTORE, whose chunks it never saw, and drops the byte balance
after a metadata error. The grant bound uses the memory port's own ready flags and the full-size
N\ :sub:`t` of the specification (3,720 cycles at equal weights).

In the simulator, ``smoke``, ``random``, ``hot_spot``, ``back_to_back``, ``withheld_wdata``,
``flush_restore``, ``overflow_reads``, ``zero_page``, ``mem_error``, ``random_init`` (random
start state), ``job_error`` and ``reset_traffic`` (seed 1 each) passed with the checkers bound, and
so did ``tb_ingress`` (seed 1) with the ingress checker alone. In Verilator, built as
``make test-top-verilator`` builds it, ``smoke``, ``back_to_back``, ``flush_restore``, ``random``
and ``mem_error`` (seed 1 each) passed with all three checkers, and ``tb_ingress`` (seed 1) with
the ingress checker. The rest of the regression has not run with the checkers in Verilator.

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
==== ============ =============================== ===============================================

Results
-------

One run of ``make formal`` (four runs at a time) inside ``.ci/run`` on the tree of this release
gave the figures below. The grant proof and its deliberate test bug F4 stop at their 600 s limit.

=========== ========================= ============= ============
Run         Outcome                   Deepest step  Wall clock
=========== ========================= ============= ============
responses   Pass                      8             99 s
locks       Pass                      11            187 s
ownership   Pass                      19            100 s
grant       Time limit (600 s), not   not known     600 s
            decided, known issue
F1          Counterexample            6             37 s
F2          Counterexample            5             32 s
F3          Counterexample            16            56 s
F4          Time limit (600 s), no    not known     600 s
            counterexample, known
            issue
=========== ========================= ============= ============

The target passed with the two known issues. Its wall clock is set by the two runs that sit at
their limit.

Known issues
------------

* The grant bound is not decided at any size tried, so the specification's N\ :sub:`t` is neither
  proved nor refuted. Its bug F4 is not caught for the same reason. Both are listed in
  ``formal/known_issues.txt``.
* The three other proofs are bounded at depths of 9 to 20 cycles, which hold only the shortest
  traces of their scenarios (see each section). Their properties at longer traces rest on the
  concurrent assertions in the top-level tests.
* The responses proof drives port 0 only and checks order through burst lengths, not data.
* The ownership proof does not reach a second allocation, a free or a merge.
* The page-lock harness reads tracker and response-path registers by hierarchical names, so
  renaming them in ``imc_ingress`` breaks the proof until the shell follows.
* In Verilator the checkers have run in five top-level tests only (see `Assertions in
  simulation`_).
