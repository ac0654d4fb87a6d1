Host ingress
============

``imc_ingress`` takes requests from the four tenant ports into 96 trackers, keeps them in order
per ID and against each other through the page lock table, and dispatches each one to the
translation cache once it is ACTIVE. Write data waits in a per-tenant write buffer until the hot
path or a migration job reads it, and read data comes back through a per-tenant read buffer. The
migration engine takes holds on pages through the same table.

=========================== =====================================================================
Module                      Job
=========================== =====================================================================
``imc_ingress_front``       Burst decode and partition check, a four-entry queue per port
``imc_ingress_decode``      Lines covered by a burst and its SLVERR cause
``imc_ingress_accept``      One acceptance per cycle, tracker budget, line reservation rings
``imc_ingress_ring``        Line reservation ring of one buffer
``imc_ingress_trackers``    Tracker table, same-ID links, dispatch, parks, completions
``imc_ingress_lock``        Conflict matrix and holds
``imc_ingress_wdata``       W channel of one port
``imc_ingress_rsp``         R and B channels of one port
``imc_ingress_bufs``        Read and write buffer RAMs and their ports
``imc_ingress_pick``        Round-robin pick among the 96 trackers, in groups of eight
=========================== =====================================================================

Pipeline
--------

A request moves through these cycles when nothing stalls it. Cycle 0 is the AR or AW handshake.

===== ============== ==============================================================================
Cycle Stage          Work
===== ============== ==============================================================================
0     Port queue     Decode, partition check, push into the port's queue
1     Acceptance     Round robin over the ports, tracker and buffer lines taken, compare with every
                     tracker for conflicts and for the same-ID tail, tracker written
2     Search         Conflict row written, link to the same-ID predecessor, ACTIVE if nothing
                     holds it back, dispatch register loaded
3                    ``o_disp_valid``
===== ============== ==============================================================================

On the way out, a read that ``imc_hot`` completes in cycle *n* is offered to its port's R channel
in that cycle if it heads its ID chain. A channel that is idle and has no other candidate takes
it at once, reads its first line from the read buffer, and RVALID is high in cycle *n* + 1. The
hot path writes the last line a cycle before it completes, so that is two cycles from the last
buffer write to RVALID. A write completed by ``imc_hot`` reaches an idle B channel the same way.
Any other completion turns the tracker DONE, and the channel's pick takes it from the table in a
later cycle.

``make test-ingress`` measures an idle read (3 cycles from the AR handshake to
``o_disp_valid`` and 2 from the last buffer write to RVALID, test ``latency``), which is the
ingress share of the latency budget in the architecture document (Latency and throughput
budget). ``make measure-latency`` runs the whole design, where an idle hot read hit adds 15
cycles to the memory model's latency against the specification's limit of 16.

Acceptance
----------

Each port decodes AR and AW into a four-entry queue that keeps the port's order, with the AW
first when both arrive in one cycle. AWREADY and ARREADY are high while the queue has room for
two and the reset is not asserted, so no host input reaches a host output combinationally. Note
that a port can therefore hand over up to three requests that then wait in its queue for a
tracker, and only after that is READY low.

The acceptance stage looks at the head of every queue and takes one per cycle, round robin over
the ports. Ports never share a page (partitions do not overlap) or an ID chain, so only each
port's own order matters, and that is the handshake order.

A head is taken when:

* its tenant holds fewer than 16 trackers, or fewer than ``i_shared_trk_cap`` of the 32 shared
  ones and a shared one is free,
* for a request that is served, its lines fit in the tenant's read or write buffer ring,
* for a write, the port's W queue has room (48 entries, more than a tenant can hold).

Each buffer is a ring of 64 lines. A request reserves its lines at the tail in acceptance order,
and ``buf_base`` is the ring index of its first line. Lines are handed back in any order and the
head passes them one per cycle, so the oldest request always finds its lines reserved.

A request with an SLVERR cause takes a tracker and joins its ID chain, but takes no buffer lines
and never enters the lock table. The causes are checked in this order, and each counts in its own
counter.

============== ===================================================================================
Counter        Cause
============== ===================================================================================
disabled       The tenant is disabled
burst          FIXED burst, AxSIZE above 64 bytes, an INCR burst that crosses its 4 KB page, or a
               WRAP burst with a length other than 2, 4, 8 or 16 or a start not aligned to the size
partition      An address bit above bit 35 is set, or the page is outside the partition
============== ===================================================================================

``o_cnt_host_rd`` and ``o_cnt_host_wr`` pulse for every request when it takes its tracker, SLVERR
or not, and ``o_mark_valid`` only for a served one. ``o_idle`` is high when no tracker is in use
and every port queue is empty.

Trackers
--------

================ ======================================= =======================================
State            Entered                                  Left
================ ======================================= =======================================
WAIT             At acceptance, or on a replay           When ACTIVE
ACTIVE           No conflict left, no hold on the page,  On ``i_hot_done``
                 and for a write all W beats written
PARKED           ``i_hot_done`` with a park reason       On ``i_job_done``
DONE             Completed, or at acceptance with SLVERR A cycle after the response has left
================ ======================================= =======================================

Per-ID order
~~~~~~~~~~~~

Each tracker links to the youngest older tracker with the same port, direction and ID. The tail
of each chain is flagged, and the acceptance stage compares the new request with every tail. The
request accepted one cycle earlier is still in the search stage and not flagged yet, so the new
request is also compared with it directly, and that match wins (the design review, finding 6,
case A). A response may leave only once its predecessor has been freed. A freed tracker clears
the wait of its successor.

Page lock table
~~~~~~~~~~~~~~~

The conflict matrix has one row per tracker. At acceptance a request compares its page and line
range with every tracker that has not finished its access, and the row records the older ones it
overlaps where one of the two is a write. Trackers are written in the cycle they are accepted, so
the compare already sees the request accepted one cycle earlier (finding 6, case B). In the
search stage the row drops trackers that finished in between and is written. The decision to go
ACTIVE in that stage leaves out completions of the same cycle, so a request whose last conflict
finishes then goes ACTIVE a cycle later from its written row. A column is cleared
when its tracker finishes: a read once its data is in the read buffer, a write once ``imc_hot``
reports every B, and a parked request when its job completes it.

Holds
~~~~~

There are two hold slots, one per migration buffer (``i_hold_req.job``). A slot takes a new
request only when it is free, so a job's release always lands before its next request. A pending
or granted hold keeps every request on its page from going ACTIVE, and is granted once no request
on the page is ACTIVE, at the earliest one cycle after its request. Waiting and parked requests do
not hold it off, so a write whose W data never comes cannot block a job (finding 1). Two holds on
one page are granted one at a time, oldest first. ``o_hold_waiting`` is high while a request on the
held page is waiting or parked, or is still in its port queue. A request is in the queue from the
cycle after its handshake until it takes its tracker, and in the table from the cycle after that,
so ``o_hold_waiting`` in a cycle covers every request on the page whose handshake came earlier and
that has not finished. A demotion reads it before its commit and gives up if it is high.

Parks and completions
~~~~~~~~~~~~~~~~~~~~~

A parked request queues its tag for ``o_park``. The park request starts at ``park_line``, and its
``buf_base`` is moved to that line. A parked write keeps its data in the write buffer and gets its
B when ``i_job_done`` completes it. A completion with ``replay`` set sends the request back to
WAIT, and it is dispatched again once nothing holds it back. ``o_job_done_ready`` is always high
out of reset.

Data paths
----------

Each tenant has a write buffer of 64 lines, each with its 64-bit byte mask (one 64 x 576 RAM),
and a read buffer of 64 lines (64 x 512), each behind ``imc_ram_1r1w``. A W beat is written with
the mask of its byte lanes (from its address and size) ANDed with its strobes. The first beat
into a line replaces the line's mask and later beats add to it. A wrapping burst comes back to
its first line last, so that return does not count as a first beat. R beats carry the whole
buffered line.

============================= ============================================================
Port                          Rule
============================= ============================================================
Write buffer read, port 0     Always ready, data one cycle later
Write buffer read, port 1     Waits a cycle when port 0 reads the same tenant
Read buffer write, port 0     Always ready
Read buffer write, port 1     Waits a cycle when port 0 writes the same tenant
============================= ============================================================

Reads on a write buffer port return in request order with a fixed latency of one cycle. A job
must have its last read buffer write accepted no later than the cycle of its ``i_job_done``.

R beats of a burst leave back to back. Each port picks the next ready tracker round robin for its
R and its B channel, from registered tracker state only. When a burst starts, its fields are
copied into the channel's registers, so every later beat computes its address and buffer line
from those registers and not from the pick. The early response described under Pipeline reads
the completed tracker's fields once for all four ports, and a channel uses them only when its
own pick is empty. SLVERR bursts return zero data.

A tracker is freed, and its lines are handed back to the ring, one cycle after its last beat is
read from the buffer or its B is loaded. The free, the wake of the successor and the ring
release therefore start from registers. In the cycle after the free the tracker is still DONE,
so a pick of it is dropped. The successor's wait is cleared only at the end of that cycle, so
each channel also keeps the successor of the burst or B that it has just finished, and starts it
in the next cycle if it is DONE and the pick has nothing else. Two reads with one ID whose data
are both in the buffer therefore leave back to back. A successor that is not DONE by then is
woken as usual and is picked later like any other tracker.

Each channel takes a new burst or B from these sources, in this order:

1. its round-robin pick among the ready trackers of its port,
2. the successor of the burst or B that it finished in the previous cycle,
3. the request that the hot path completes in this cycle.

Dispatch is round robin over the tenants that have room in the translation cache, and within a
tenant over its ACTIVE trackers. The cache takes at most three lookups of a tenant until their
answers leave it, and it reports from a register which tenants are below that limit
(``i_host_room``). A tenant without room is passed over, so its turns go to the tenants that can
use them. The flag is a cycle old, and the cache can also refuse a tenant whose miss registers are
all busy, so the dispatch register is an offer for one cycle. An offer that is not taken goes back
to the table, and the next cycle's offer comes from another tenant. One tenant's misses therefore
never hold up another tenant's dispatch.

A request that goes ACTIVE in the search stage while no dispatch is pending in the table is offered
in the next cycle without a look at its room flag. We leave that path as it is, because a refused
offer goes back to the table like any other, and with nothing else pending no other tenant loses a
cycle to it.

The ready of the translation cache arrives late in the cycle. The next offer is therefore worked
out twice from registers (the pending trackers and the room flags), once with the tenant of the
current offer and once without it, and each is read from the tracker table. The ready then picks
between the two finished offers, so it drives only the last 2:1 select of the dispatch register
and the table updates.

Reset
-----

No READY is asserted while ``i_rst_n`` is low, and every valid and state register is reset. A
request waiting at a port through the reset is taken in the first cycle after it.

Verification
------------

``make test-ingress`` runs ``tb_ingress`` (``dv/unit/ingress``) on seeds 1 to 4 in the simulator
and in Verilator, and on seeds 5 and 6 in the simulator from a random start state of
``imc_ingress``. The testbench drives the four ports with random bursts (INCR, narrow, WRAP,
FIXED, out of partition) and random ready and W delays. Its translation cache refuses offers at
random and always those of a tenant whose room flag is clear. It models the hot path (random
delays, reads from a memory image, writes merged from the write buffer) and the migration engine
(parks on cold pages, holds, answers from a job, replays, demotion-like holds on job 1). Every
read byte is checked against the last write accepted before it, and after each test every written
byte against the memory image.

====================== ===================================================================
Test                   Checks
====================== ===================================================================
first_cycle            No READY or VALID in reset, a request taken in the first cycle after
latency                Idle read: handshake to dispatch, last buffer write to RVALID
read_after_write       Model case 1 at offsets 0 to 3 and on ports 0 and 1
same_id_reads          Model case 2, second read delayed by 200 cycles
back_to_back           Same-line and same-ID pairs of every kind at offsets 0 to 3
side_by_side           Writes to disjoint lines of a page and reads of one line run together
back_to_back_jobs      Model case 3 as two holds on one page back to back
hold_order             Two holds pending on one page: the older one alone is granted first,
                       only after the ACTIVE write on the page finished
queued_waiting         A read on a held page that waits in its port queue for read buffer
                       lines raises ``o_hold_waiting`` from the cycle after its handshake
repeated_parking       Model case 4 on a cold page
withheld_wdata         Finding 1: a hold granted while a write withholds its data
errors                 SLVERR causes on their own port only, the error counters, a disabled
                       tenant
illegal_bursts         AxSIZE above 64 bytes, a page crossing, illegal wraps, burst type 3
tracker_caps           Reserved trackers and the shared cap of each tenant
host_room              Tenant 0 has no room in the translation cache while all four ports send
                       24 one-line reads. No tracker of tenant 0 may be offered twice meanwhile,
                       and the reads of tenants 1 to 3 must finish within 1,000 cycles
random_*               Random traffic, parks, replays and holds. In
                       ``random_span16_ready80_room60`` the room flags are drawn at random
                       (60 %), and at least one offer must be refused for want of room
reset_traffic          Reset in mid-traffic, then an access in the first cycle after it
====================== ===================================================================

On every dispatch the testbench checks that no conflicting request is ACTIVE and no hold on the
page is granted, and it checks per-ID order, RLAST and the response codes of every response.
After each test it checks the request and error counters, the access marks and ``o_idle``. The
model cases are run at unit level, with the hot path and the migration engine as models, so they
do not cover the DRAM side of the cases.

``make formal`` proves the responses property (bounded) and the page locks (by induction) on a
six-tracker build of the unit, and the top-level tests run both as bound assertions (see
doc/formal.rst). No make target measures coverage of this unit yet.

Timing
------

``make synth-unit UNIT=ingress SYNTH_THREADS=2`` synthesizes the unit at the ASAP7 slow corner
with the clock of 3,125 ps, and every input and output gets a third of the period. Its latest run
gave these figures. The rows below the first two are taken with wire loads, and the unit has
199,774 cells.

============================================== ====================================
Endpoints                                      Worst setup slack
============================================== ====================================
Whole unit, with wire loads                    +139.1 ps, none failing
Whole unit, without wire loads                 +483.8 ps, none failing
Port queues (``u_front``)                      +139.1 ps
W channel (``imc_ingress_wdata``)              +489.9 ps
Responses (``imc_ingress_rsp``)                +300.3 ps
Buffers (``u_bufs``)                           +264.3 ps
Trackers (``u_trackers``)                      +277.1 ps
Page locks (``u_lock``)                        +254.5 ps
Acceptance (``u_accept``)                      +485.3 ps
============================================== ====================================

The closest paths run from the port inputs into the port queues (``i_s_arsize`` to
``u_front``). The layout estimate meets the clock with 32 ps to spare. The worst path into the
dispatch register starts at ``i_host_room``, with a third of the cycle taken in front of it, and
has +523.0 ps. In the design the room flags leave registers of imc_xlat.

The W channel keeps the burst at the head of its queue in a register, with the burst's size,
length, wrap flag and first address copied from the tracker as it becomes the head. A burst
pushed while the head is free goes straight there, so the W channel can take a burst's first beat
in the cycle after the burst is queued, and it takes one beat per cycle across bursts. The byte lane mask of a beat is then
formed from flops. Before this cut the path from the queue's read pointer through the tracker
table read to the mask register failed by 310.4 ps with wire loads.

In the whole design (``make synth``, latest run) no endpoint of the unit fails. The path from
``imc_xlat`` into the dispatch register of the trackers failed there by 89.1 ps before the
dispatch cut (see Dispatch) and now has +315.1 ps. The byte mask has +9.4 ps.

Known weaknesses
----------------

* The conflict matrix is 9,216 flops.
* A ring hands back one line per cycle, so a burst of 64 lines takes 64 cycles to free.
* Port 1 of a buffer can wait as long as port 0 keeps using the same tenant.
