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
Responses        imc_ingress  3 trackers, all shared, port 0,  Unbounded,     smtbmc yices
                              IDs 0 and 1, 2 pages             k-induction,
                                                               depth 5
Page locks       imc_ingress  3 trackers, all shared, port 0,  Unbounded,     smtbmc yices
                              2 pages, both hold slots         k-induction,
                                                               depth 8
Chunk ownership  imc_alloc    2 frames of data area            Bounded,       smtbmc yices
                                                               depth 20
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

A chunk handed out is never handed out again, never written as free and never inside or around
another chunk held, until it is freed. The harness keeps a shadow map with one bit per 64 B
granule of the data area and checks:

* a chunk handed out lies in the data area, is aligned to its size and overlaps no held granule,
* no write that waits for its B lies in that chunk or on its frame's record beat,
* every header write goes to a granule that nobody holds,
* every record write leaves no free bit set on a node that covers a held granule, so a merge never
  takes a held buddy and no held chunk is on a free list,
* free bytes plus held bytes equal the data area whenever the allocator is idle with no request
  open,
* DRAM accesses are single beats to a header or a record.

The memory model behind the allocator's port keeps the first 16 bytes of every data beat and the
records of both frames. It takes requests with free READY, answers a read after a free delay, and
answers each write with its B after a free delay and in any order. Its contents start free, so
the allocator may never rely on DRAM starting clean.

Assumptions:

* Every DRAM response is OKAY. An error response loses a chunk by design (the allocator
  specification, Errors), so the balance does not hold after one.
* A job has one allocation open at a time, and frees only chunks that its tenant holds, with
  their class.
* No reservation, flush, restore or init command is issued. Reset leaves the allocator as init
  does.

The proof is bounded at depth 20 (cycles 0 to 19). The first chunk is handed out at cycle 17 at the
earliest, so the depth covers one allocation from the frontier with its splits, header and record
writes, the hand-out check and the response. A second allocation, a free and a merge are not
reached: the hand-run cover of the second hand-out found none within 24 cycles in 25 minutes. They
are left to ``tb_alloc`` and to the concurrent assertions in the top-level tests.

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
