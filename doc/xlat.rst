Translation cache
=================

The translation cache (``imc_xlat``) keeps 1,024 mapping entries of 32 bytes in 128 sets of 8
ways. The set is HPN bits 6:0 and the tag HPN bits 23:7. Tags, valid and dirty bits and a 7-bit
pseudo-LRU tree per set are flops. The entries themselves sit in four single-port SRAM banks of
256 rows, one ``imc_ram_1p`` each, and the bank is the low two set bits. A row is the rest of the
set and the way.

Every request goes through one in-order pipeline, one op per cycle. An op that misses does not
stall it. The op is parked on a miss register (MSHR) and replayed through the same pipeline once
its entry is in the cache, so everything that changes an entry happens in the same place and in
arrival order.

============================ ==================================================================
Module                       Job
============================ ==================================================================
``imc_xlat``                 Pipeline registers, lookup-stage decisions, banks, answers
``imc_xlat_issue``           Port arbitration, outstanding limits, commit register, flush and
                             init sequencing
``imc_xlat_tags``            Tags, valid, dirty, pseudo-LRU trees and the victim choice
``imc_xlat_mshr``            Miss registers, waiting lists, replays and the fill reads
``imc_xlat_wb``              Write-back buffer, write channel, initialization writes
``imc_xlat_field``           Zero-bit and exception-claim updates of one entry
``imc_xlat_pkg``             Sizes, op and state types
============================ ==================================================================

Pipeline
--------

========= ======================================================================================
Stage     Work
========= ======================================================================================
Issue     Pick one op: a fill or replay from the miss registers first, then the flush sweep,
          then the four ports (host lookups, field updates, job lookups, job commits) in round
          robin.
S1        Compare the 8 tags of the set, search the 18 miss registers and the 4 write-back
          entries, choose a victim, and decide everything: hit, merge, new miss, install,
          eviction. Tags, dirty bits and trees are updated at the end of this cycle, so the
          next op sees them. The row is read from its bank in the same cycle.
S2        Take the row (or the row being written by the op one ahead), apply a field update,
          answer, and hand an evicted entry to the write-back buffer.
S3        Write the row back (updates, commits and fills only).
========= ======================================================================================

The bank address in S1 is the way that the op will use: the hit way, the victim way for a fill
or a commit that misses, or the first dirty way for the flush sweep. It comes straight from the
tag compare and the victim choice and does not wait for the decisions, so every op reads its
bank, and an op that needs no data ignores the row. The tag compare, victim choice and address
mux fit in front of the macro's address setup with room to spare (see Timing below).

Two hazards need care. The op right behind a writer reads its row in S1 before the writer's S3,
so S2 takes the data from the S3 register when bank and row match. An op two behind a writer
would read its bank in the same cycle as the S3 write, so the issue stage holds back any op
whose bank equals that of a writer in S2. Ops to the other three banks go ahead.

The way masks, the mapping table base and the partition bounds are taken through a register
at the unit's inputs, because the victim choice and the initialization adders behind them do
not fit in what is left of a cycle after a port's input budget. A new value takes effect one
cycle later, and three cycles later for the partition ends that size initialization bursts.
Initialization starts at least three cycles after ``i_init_start``, so it always sees bounds
written before the command.

Requests
--------

A host lookup that hits is answered on ``o_hot`` with the entry. A field update that hits is
applied in S2, marks the entry dirty and answers on ``o_hot_upd_rsp``:

* ``UPD_SET_ZERO`` and ``UPD_CLR_ZERO`` set or clear the zero bit of the line.
* ``UPD_CLAIM_EXC`` clears the zero bit and returns the index of the exception that already
  holds the line. Otherwise, while the count is below both the capacity and eight, it appends the
  line (``exc_line[count] = line``, count + 1) and returns the new index. Otherwise it answers
  ``overflow`` and leaves the entry unchanged, zero bit included.

A job commit (``UPD_WRITE_ENTRY``) writes the whole entry and marks it dirty. If the entry is not
cached it is installed without a fetch (write-allocate). Commits wait in a one-entry register, and
a commit that finds no victim it may evict is retried from there. Field updates from imc_hot must
never carry ``UPD_WRITE_ENTRY``, which an assertion checks.

A job lookup answers on ``o_job_entry`` with its job number. ``hit`` is 1 when the entry came from
the cache on the first pass, and 0 for a replay or a no-allocate fetch. With ``noalloc = 1`` a
miss fetches the entry into the miss register and answers from there without installing it.

A miss allocates into the ways of its tenant's mask (``i_way_mask[t]``, all ways when zero),
and job misses and commits may use any way. Among the allowed ways an invalid one is taken
first, then the one the tree points to. Note that a tree restricted to a mask that is not a
power-of-two subtree is only approximately LRU.

Miss registers
--------------

There are 18 miss registers: 0 to 2 belong to tenant 0, 3 to 5 to tenant 1, and so on, and 12 to
17 to the job class, which serves the two migration buffers and the epoch scanner. The register
index takes five bits. A register holds one HPN, and every op for that HPN that arrives while the
register is in use (hit or miss) joins its waiting list. The waiting lists are linked lists in a
pool of 26 slots. The figures under Latency and throughput and Timing below were measured with
the earlier build of four job registers and a pool of 24 slots, and were not measured again.

============ ===================================================================================
State        Meaning
============ ===================================================================================
WAIT_WB      A write-back of the same HPN is in the buffer or waiting for its B
PEND         Ready to read, waiting for its turn
READ         Read issued (one 64 B beat at ``MAP_BASE * 4096 + 32 * HPN`` rounded down)
FILLED       Data back, waiting for the fill op that installs it
FILLING      Fill op in the pipeline
REPLAY       Entry installed (or fetched for no-allocate lookups only, or failed); waiting ops
             are replayed one per issue slot
============ ===================================================================================

Each of the five classes (four tenants and the jobs) has its own read register and its own read
path to the memory port, and loads the lowest pending register of its class whenever the register
is free. The jobs' reads carry ``bg``. A job fill held by the background limiter, or one tenant's
fill waiting for its tenant's turn in the port's round robin, therefore never holds up the fill of
another class (interface specification, Tenant isolation). The job class first loads a pending
register that has a buffer's lookup (id 0 or 1) on its list, and only then the lowest of the rest,
so a buffer's fill waits for at most the one scanner fill already in the read register. A scanner
fill carries the tenant of its partition, so it is background traffic of that tenant and is granted
within that tenant's background bound (Memory port document, Background turn). Read data of all
five paths comes back on one input, and the context names the miss register. The fill op chooses
the victim in S1. If the victim is dirty and the buffer is full, or the buffer still holds a
write-back of the victim's HPN, the fill tries again later. While a register replays, the way it
installed is pinned, so no other fill can evict it before its waiting ops have seen it. The
register is freed when its list is empty, no replay is in flight and no read is outstanding.

An error response on a fill installs nothing and pulses ``o_meta_err``. Every op on the list then
answers with ``err = 1``. An op that joins the list of a failed register before it is freed also
gets ``err = 1``.

Ordering against DRAM
---------------------

An evicted dirty entry is written with one beat of 32 strobes (``META``, ``bg = 0``, tenant from
the entry's owner field). Its HPN stays in the write-back buffer until the B arrives. A miss to
that HPN waits in WAIT_WB, so its fill reads DRAM only after the write has completed. An entry is
evicted, or written back by flush, only when the buffer has room and holds no earlier write-back
of that HPN, so two writes of one entry are never in flight together.

A commit to an HPN with a miss register in WAIT_WB, PEND, READ or FILLED installs the entry and
turns the register to REPLAY, so the waiting ops see the committed entry. A read not yet issued is
cancelled, and data of a read already issued is dropped when it returns. A job commits when its
entry update is applied in S1, and its answer leaves from S2.

The read of a fill covers the whole 64 B beat, so it may overlap a write-back of the other entry
of the pair. We drop that half of the beat, so the overlap is harmless.

Limits, flush and initialization
--------------------------------

Each port takes a request only while its class can spare a miss register, counting the op
already in S1, and while the class is below its outstanding limit. A scanner lookup (id 4 to 7)
is taken only while at least three registers of the job class are free, counting the op in S1,
so the last two are always left to the buffers, which have at most one lookup outstanding each.
The job port's ready therefore depends on the offered id, and a refused scanner lookup may be
withdrawn for a buffer's in the next cycle. An op always finds a register and a waiting slot when
it misses, and nothing ever has to be turned back.

=================== ============ ==============================================================
Requests            Limit        Held until
=================== ============ ==============================================================
Host lookups        3 per tenant The answer is taken on ``o_hot``
Field updates       2 per tenant The answer on ``o_hot_upd_rsp``
Job lookups         6            The answer on ``o_job_entry``
Job commits         1            The answer on ``o_job_upd_rsp``
=================== ============ ==============================================================

Answers towards imc_hot wait in one queue per tenant of three entries, one per possible host
lookup of that tenant, so replays never wait for imc_hot. imc_hot admits each tenant on its own and
reports in ``i_hot_room`` which tenants it would have admitted in the cycle before. Only the heads
of tenants with room take turns at ``o_hot``, and a tenant without room is passed over, so its
turns go to the others. Because the flag is a cycle old, imc_hot can still refuse a head, which is
then withdrawn for the next tenant's in the next cycle. With no tenant that has both a head and
room, nothing is offered.

The unit reports room to imc_ingress in the same way. ``o_host_room[t]`` is a register that is set
while tenant *t* has fewer than three host lookups outstanding, counted after the handshakes and
answers of the cycle, and the ingress offers dispatches only to tenants with room. Both flags are
hints, and every ready stays exact. Note that ``o_host_ready`` depends on ``i_host.tenant`` and
``o_hot_upd_ready`` on ``i_hot_upd.tenant``: a request that is refused (for a busy miss register,
say) may be withdrawn and another tenant's offered in the next cycle, and that is how one tenant's
misses and busy miss registers stay out of another tenant's way.

For example, take weights 1 to 4 at the memory port and one-line reads from every tenant. The
reads of tenants 0 to 2 mostly wait for their turn at the port, so imc_hot lends them no shared
slot and they fill their own four. While those are full their room flags are clear, so their heads
no longer take turns that imc_hot would refuse, and tenant 3, which needs about 0.28 answers per
cycle at 0.7 beats per cycle, gets those cycles.

Flush stops taking new requests, sweeps the 128 sets and writes back every dirty entry, keeping
it cached and clean, then pulses ``o_flush_done`` once the buffer is empty and every write has its
B. Initialization waits until nothing is in flight, invalidates the whole cache (dirty entries
are dropped), and writes zeros over ``[i_part_base[t], i_part_limit[t])`` of every tenant in
bursts of up to 16 beats that never cross a 1 KB boundary. An odd bound gets a half-strobe beat.
``o_init_done`` pulses when every write has its B. Requests arriving meanwhile wait.

Latency and throughput
----------------------

All figures were measured by ``make test-xlat`` (the "hit rate" lines of the seed 1 log), with
answers taken as soon as they are offered. The testbench fails if the idle hit takes more than
3 cycles.

====================================================== ==========================================
Case                                                   Result
====================================================== ==========================================
Idle hit, request handshake to answer handshake        3 cycles
One tenant, back-to-back hits                          64 hits in 88 cycles
Four tenants, back-to-back hits                        256 hits in 265 cycles
====================================================== ==========================================

The pipeline takes one op per cycle. An idle hit is issued in the cycle of its handshake, looks
up its tags and reads its bank in S1, is pushed into the answer queue in S2, and is offered from
the queue in the next cycle, which matches the architecture's budget of 3 cycles for the lookup.
Job lookups and field updates answer from registers loaded in S2, also 3 cycles after their
handshake. A lone tenant is held to about 0.7 hits per cycle by its limit of three outstanding
lookups, each of which lives for four cycles. Misses are limited by the miss registers of their
class and the DRAM latency.

Timing
------

``make synth-unit UNIT=xlat SYNTH_THREADS=2`` synthesizes the unit at the slow corner with the
3,125 ps clock and a third of the cycle taken at every port. The unit has 136,922 cells with 34,882
registers and four ``fakeram7_256x256`` macros.

====================================================== ==========================================
Figure                                                 Result
====================================================== ==========================================
Worst setup slack, wires estimated by fan-out          +201.9 ps, no endpoint failing
Worst setup slack, without wires                       +476.3 ps
Estimate with layout wires, clock tree and buffers     met, 22 ps to spare
====================================================== ==========================================

The closest paths run from S1 into the dirty bits of the tags (+201.9 ps) and size the
initialization bursts (+238.3 ps, from the next beat through the remaining length and the 1 KB
boundary back to the next beat). The end of the partition being initialized is copied into a
register when a partition starts, and the end beat and the empty flag of every partition are
registered, so the initialization adders start from flops. A miss register's pop is taken from
the issue arbiter's one-hot grant and the register's own state, not from the issue index, so the
arbiter stays off the waiting-list update.

At unit level ``o_hot`` depends on the input ``i_hot_room``, so synthesis times it as a path from
an input to an output, with a third of the cycle for it (+346.6 ps). In the design the flag leaves
a register of imc_hot, so the hand-over starts from flops. The host room flags are registers that
the late host ready reaches through one 2:1 select, and their worst path has +1,186.9 ps.

Verification
------------

``tb_xlat`` (``make test-xlat``, seeds 1 to 4 in the simulator and in Verilator, and seed 7 from a
random register state) drives all four request ports against a DRAM model that delays reads and
writes at random and answers them in any order. Reads sample memory when accepted and writes land
when their B is sent, so a fill that overtakes a write-back returns stale data. The model also
flags two writes in flight to the same bytes. Expected entries come from a table of HPN to entry
kept by the testbench, with field updates applied as they are accepted. It runs:

* random lookups, updates, job lookups and commits from four tenants over shared and private
  sets, three times (the second with slow writes and heavy backpressure, the third after a
  reset), each followed by a flush and a comparison of every touched entry in DRAM with the
  table,
* hit latency and hit rates,
* way masks: a one-way tenant misses on every alternate lookup and never evicts another tenant,
* a dirty entry evicted and looked up again at once, on a slow write channel (design review,
  finding 3), and back-to-back fills of a one-way tenant in one set,
* commits against a fill in flight and against a fill held behind a write-back, with the entry
  evicted again while the old write-back is still in flight,
* tenant isolation: tenant 0 floods misses on a slow DRAM while tenant 1 hits and misses within
  a bound (design review, finding 9),
* room in the hot unit: tenant 0 has none while tenants 1 to 3 look up 144 hits, which must
  finish within 2,000 cycles (seed 1: 214) while tenant 0 has exactly three lookups taken and no
  answer. In the slow-writes run the room flags are drawn at random (70 %) and lag the ready by a
  cycle, as imc_hot's do, so answers are refused for a stale flag (489 in seed 1),
* job fills held at the memory port (as the limiter holds them at a small share) while tenant 1
  misses six times, which must finish within 200 cycles with no job lookup answered,
* fill errors (30 % of fills) and write-back errors during a flush,
* a reset in mid-traffic, requests offered during reset and in the first cycle after it,
* initialization with odd partition bounds, checked in DRAM.

In every cycle the testbench checks that no answer is offered for a tenant whose room flag is
clear, and that ``o_host_room`` agrees with its own count of each tenant's outstanding host
lookups. Hit and miss counter pulses are checked against the lookups sent. The testbench does not
check ``o_idle`` beyond waiting for it. It does not reach a commit that finds every way pinned,
nor a fill op that finds its entry already installed by a commit in the same cycle as its issue
(a line coverage run in Verilator by hand showed that branch at zero).
