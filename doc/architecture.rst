Sunstone-IMC microarchitecture
==============================

Sunstone-IMC sits between four tenant AXI4 slave ports and one 512-bit AXI4 master towards a DDR5
controller. Every host burst lies in one 4 KB host page, and we look that page up in a mapping
table that lives in DRAM and is cached on chip. A hot page keeps its 64 lines in slots of 0, 16, 32
or 64 bytes followed by up to eight raw exception lines, so a single line can be read or written
without touching the rest of the page. A cold page is meant to be stored as four LZ4 blocks of
1 KB, which this release does not build yet. When a page has to change its layout, a job in one of
two 4 KB migration buffers rewrites it while a lock on the page keeps host accesses out. The whole
block runs on one clock (320 MHz in the ASAP7 reference flow) with one synchronous active-low
reset.

What is visible at the ports, in the registers and in DRAM is specified in the interface
specification. The unit documents (Host ingress, Translation cache, Hot line codec, Cold codec,
Migration engine, Allocator, Memory port, Registers) go further into each unit. This document
explains how the pieces fit together, and we refer to those documents instead of repeating their
tables.

Block diagram
-------------

::

             host ports 0 to 3 (AXI4 slave)                            APB, irq
                             |                                             |
      +----------------------v------------------------------------+  +-----v-------+
      | imc_ingress  port queues, 96 trackers, page lock table,   |  | imc_regs    |
      |              read and write buffers of each tenant        |  | registers,  |
      +----+------------------^----^---------------+------^-------+  | counters    |
           |                  |    |               |      |          +-------------+
           | request     done |    | buffers       | park | done, grants,
           |                  |    | port 0        | hold | buffers port 1
      +----v-------+      +---+----+-----+      +--v------+------+    +-------------+
      | imc_xlat   |----->| imc_hot      |      | imc_migrate    |--->| imc_alloc   |
      | entry      |      | line codec,  |      | park queue,    |    | buddy lists,|
      | cache      |<-----| read-modify- |      | two 4 KB job   |    | quota       |
      |            | upd  | write        |      | buffers        |    |             |
      |            |      +------+-------+      |                |    +------+------+
      |            |<------------+--------------|                |           |
      +----+-------+ job lookups | and commits  +-------+--------+           |
           | SRC_XLAT            | SRC_HOT              | SRC_MIGR           | SRC_ALLOC
      +----v---------------------v----------------------v--------------------v------+
      | imc_memport  64 read and 32 write slots, deficit round robin, limiter       |
      +--------------------------------------+--------------------------------------+
                                             | AXI4 master, 512 bits
                                             v
                                      DDR5 controller

The cold codec (``imc_cold``) sits inside ``imc_migrate``, which lends each of its two directions
to one migration buffer at a time for promotion and demotion.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 52 34

   * - Module
     - Holds
     - Scope in this release
   * - ``imc_ingress``
     - Four port front ends, 96 trackers with their ID chains, the page lock table with two hold
       slots, a 64-line read buffer and a 64-line write buffer per tenant
     - All features
   * - ``imc_xlat``
     - 1,024 mapping entries in 128 sets of 8 ways, 18 miss registers, a 4-entry write-back
       buffer, the table initialization
     - All features
   * - ``imc_hot``
     - A 64-slot request table, a read address generator per tenant, a 256-beat buffer, the line
       encoder and decoder, the write sequencer and the commit stage
     - All features
   * - ``imc_migrate``
     - An 8-entry park queue and two job engines, each with a 64-line buffer
     - Rewrite to hot for HOT and ZERO pages
   * - ``imc_cold``
     - Four compressor and four decompressor lanes, one per 1 KB block
     - Unit only
   * - ``imc_alloc``
     - Heads, counts and cached next nodes of 25 free lists, the frontier, charges, chunk bytes
       and quota reservations
     - All features
   * - ``imc_memport``
     - Slot tables, the deficit round robin, the background limiter, AR, AW and W queues
     - All features
   * - ``imc_regs``
     - Configuration registers, the command sequencer, 80 counters of 64 bits, the interrupt
     - Epoch command reserved

Shared types live in ``imc_pkg``. Common blocks (``imc_fifo``, ``imc_rr_arb``, and the RAM wrappers
``imc_ram_1p`` and ``imc_ram_1r1w``) sit in ``rtl/common``, and each unit has an internal package
of its own.

How units talk
--------------

Requests between units use a valid/ready handshake that completes on a clock edge with both high,
and a sender keeps its payload stable until it is taken. The payloads are the packed structs of
``imc_pkg``:

====================================== ================ ============================================
Struct                                 Path             Carries
====================================== ================ ============================================
``host_req_t``                         ingress to xlat  Tag, tenant, direction, HPN, line range and
                                                        buffer index of a host request
``hot_req_t``                          xlat to hot      The host request, its entry, a lookup error
``req_done_t``                         hot or migrate   Tag, response, replay flag, park reason and
                                       to ingress       park line
``park_req_t``                         ingress to       A parked request with the lines still to do
                                       migrate
``hold_req_t``                         migrate to       Job (buffer) index, tenant and HPN of a hold
                                       ingress
``job_lookup_t``, ``job_entry_t``      migrate, xlat    Job entry lookups, answered by job index
``entry_upd_t``, ``entry_upd_rsp_t``   hot or migrate,  Zero-bit updates, exception claims and
                                       xlat             whole-entry commits
``alloc_req_t``, ``resv_req_t``        migrate to alloc Allocations, close requests and
                                                        reservations, and frees (``free_req_t``)
``mem_req_t`` and its data structs     requesters,      Address, length, tenant, class, background
                                       memport          flag and a 16-bit context
====================================== ================ ============================================

Answers that their receiver has room for by construction come without a ready: the completions of
``imc_hot``, job entries, update responses, allocator and reservation answers, read beats and write
responses of the memory port. A requester of the memory port asks for a read only when it can take
all its beats, and for a write only when all its beats can follow at once. Three conventions are
less usual. ``imc_xlat`` computes its host ready from the offered tenant, so ``imc_ingress`` may
withdraw a refused request and offer another tenant's in the next cycle, and ``imc_hot`` treats
the answers of ``imc_xlat`` the same way. On both of these paths the receiver also reports from a
register which tenants it has room for (``o_host_room`` of ``imc_xlat``, ``o_req_room`` of
``imc_hot``), and the sender offers only those tenants. The flags are a cycle old, so an offer can
still be refused, and the ready decides. The memory port also expects a requester to hold its
valid high back to back while it has work, because a tenant with nothing pending and no burst in
flight loses its turn.

Request flows
-------------

An idle hot read hit
~~~~~~~~~~~~~~~~~~~~

Take a one-beat read of line 5 of a HOT page with 32 B slots, whose entry is cached.

#. The AR handshake pushes the request into the port queue of ``imc_ingress``, where the burst is
   decoded and checked against the partition.
#. The acceptance stage takes it into a tracker, reserves one line of the tenant's read buffer and
   compares it with every tracker. In the next cycle its conflict row is written, it finds nothing
   in its way, goes ACTIVE and is dispatched to ``imc_xlat``.
#. ``imc_xlat`` compares the 8 tags of the set, reads the entry from its bank and hands a
   ``hot_req_t`` to ``imc_hot``.
#. The read address generator of ``imc_hot`` sees that line 5 is neither zero nor an exception and
   asks the memory port for one beat at chunk offset 5 x 32 = 160, class DATA.
#. The memory port charges the beat to the tenant's deficit, takes a shared read slot, and sends AR
   with the slot index as ARID.
#. The R beat is routed by its RID and handed to ``imc_hot``, which shifts the slot out of the
   beat, decodes it and writes the line into the read buffer.
#. ``imc_hot`` completes the request, the tracker clears its conflict column, and the R channel of
   the port sends the line from the read buffer.

A write with partial strobes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Now a write of 8 bytes into line 5 of the same page. The AW takes a tracker and one write buffer
line. The W beat is written into that line with a byte mask of the lanes its address and size give,
ANDed with its strobes. The write becomes ACTIVE only when its last W beat is in the buffer, and is
then looked up like a read.

In ``imc_hot`` the write sequencer reads the line and its mask from the write buffer. The mask is
partial, so the sequencer asks for the old line, and that read goes to the memory port ahead of
other reads. The old line comes back through the decoder and is merged under the mask. Had the zero
bit of line 5 been set, the old line would be zeros, no read would be needed, and the commit would
clear the bit with ``UPD_CLR_ZERO``. The merged line then passes the encoder, and the commit stage
applies the write rules of the interface specification (section "Writes to a hot page"). If the
line still fits 32 B, its slot is written as 32 bytes with strobes inside beat 2 of the chunk. A
line that already holds an exception is written raw there instead, and a line that fits neither
claims a new exception with ``UPD_CLAIM_EXC`` and is written raw into it. The request completes
once all its B responses and update responses are back, and only then does the port send its B.

An overflow and its relayout
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Consider a page whose 64 nonzero lines all encode as REP8, stored with S = 16 in a 1 KB chunk with
no exception capacity. A host write puts random bytes into line 9. The line does not fit 16 B, the
claim comes back with ``overflow``, and ``imc_hot`` drops line 9 and anything after it in that
write. Once the B responses of lines it already wrote are back, it completes the request with
``PARK_OVERFLOW`` and ``park_line = 9``.

``imc_ingress`` parks the tracker, which is no longer ACTIVE, and sends a ``park_req_t`` for lines
9 onwards to ``imc_migrate``. The queue starts a job on a free buffer, and the job asks for a hold
on the page. The hold is granted as soon as nothing on the page is ACTIVE. From the request of the
hold on, no request on the page goes ACTIVE. The job then:

#. looks up the entry again under the hold and finds it HOT,
#. reads the 1 KB slot area into its buffer and decodes it in place,
#. merges line 9 from the write buffer (port 1) under its mask,
#. runs the layout chooser, which picks S = 16 with one exception in a 2 KB chunk with capacity 8,
#. reserves quota for a 2 KB chunk (a whole 4 KB frame, or nothing if a free chunk of the tenant
   can serve it) and allocates the chunk,
#. writes 16 beats of slots and one exception beat, and waits for their B responses,
#. commits the new entry in ``imc_xlat``, frees the old 1 KB chunk, ends its reservation and
   releases the hold,
#. completes the parked write with OKAY, which then gets its B.

A read of line 9 accepted after the write conflicts with it and waits until the job completes the
write, then reads the new exception. A read of line 20 that arrives during the job waits for the
release, and one that was already ACTIVE when the hold was asked for finishes first and delays the
grant.

A first write to a ZERO page
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ZERO page has an all-zero entry and no storage. A read of it returns zero lines without a DRAM
access, and a write of zeros completes with nothing written. A write with nonzero data goes through
the encoder, is recognized in the commit stage and completes with ``PARK_ZERO_WR`` from its first
line, without writing anything. The job runs as above, except that it fills its buffer with zeros
instead of reading. If the write was one nonzero line (line 3, say), the chooser picks S = 0 with
one exception in a 64 B chunk. All other zero bits are set, and the job reserves and allocates a
64 B chunk and frees nothing.

Host ingress
------------

Each port decodes AR and AW into a four-entry queue that keeps the port's order, the AW first when
both arrive together. READY depends only on the fill level of that queue (room for two), so no host
input reaches a host output within a cycle. The acceptance stage takes one request per cycle, round
robin over the port queues. Partitions do not overlap and ports share no ID chain, so only the
order within a port matters, and the cycle of acceptance is the age order from then on.

A request is accepted when its tenant has one of its 16 reserved trackers free, or a shared one
within ``SHARED_TRK_CAP``, and when its lines fit in the tenant's read or write buffer. Each buffer
is a ring of 64 lines. Lines are reserved at the tail in acceptance order and handed back in any
order, and the head passes them on one per cycle, so the oldest request always has its lines. A
request that gets SLVERR (disabled tenant, unsupported burst, outside the partition) takes a
tracker and joins its ID chain but takes no buffer line and no lock.

Each tracker links to the youngest older tracker with the same port, direction and ID, and a
response leaves only after its predecessor has been freed. Read beats of a burst leave back to back
from the read buffer. Dispatch to ``imc_xlat`` is round robin over the tenants that have room for
another lookup there, and within a tenant over its ACTIVE trackers. The unit's pipeline, its
tracker states and its buffer port rules are in the Host ingress document.

Page lock protocol
------------------

The lock table is the center of the design. It sits in ``imc_ingress`` and decides, for host
requests and for migration jobs alike, who may touch a page.

Conflicts
~~~~~~~~~

The conflict matrix has one row and one column per tracker (96 x 96 flops). In its acceptance cycle
a request compares its HPN and line range with every tracker that has not finished its access, and
records those older ones that overlap it where at least one of the two is a write. In the next
cycle the row drops any tracker that finished in between and is written. A column is cleared when
its tracker finishes its access: a read once its data is in the read buffer, a write once
``imc_hot`` has seen all its B responses, and a parked request when its job completes it. A request
goes ACTIVE when its row is empty, no hold on its page is pending or granted, and, for a write, its
last W beat is in the buffer. Reads of the same lines run side by side, and so do writes of
disjoint lines, so a stream of single-line writes to one page is not serialized.

Acceptance bypass
~~~~~~~~~~~~~~~~~

The 96-entry compare needs a pipeline stage, so a request is still in the pipeline for a cycle
after it was compared. Trackers are written in their acceptance cycle, which lets the next
request's conflict compare see the previous one. For the same-ID link the request in the second
stage is not yet flagged as a chain tail, so the new request is compared with it directly and that
match wins. The result is the same as accepting one request per cycle with no pipeline. Without the
bypass, a read accepted one cycle after a write to its line would miss the write, and a third
same-ID read would link past the second (the design review, finding 6).

Holds
~~~~~

There are two hold slots, one per migration buffer, indexed by ``hold_req_t.job``. A slot accepts a
new request only when it is free, so a job's release always lands before its next hold request. A
pending or granted hold keeps all requests on its page from going ACTIVE. The hold is granted once
no request on the page is ACTIVE, one cycle after its request at the earliest. Waiting and parked
requests do not delay it, so a write whose W data does not arrive cannot block a job (the design
review, finding 1). Two holds on one page are granted one at a time, oldest first.
``o_hold_waiting`` tells a job that requests are waiting or parked on its page, which a demotion
uses to give up.

Parking and replay
~~~~~~~~~~~~~~~~~~

``imc_hot`` parks a request that overflows, writes nonzero data to a ZERO page, or finds its page
COLD. The tracker becomes PARKED, its first line moves up to ``park_line`` and its buffer index
moves with it, and the tracker is queued towards ``imc_migrate``. A parked request keeps its
tracker, and a parked write its data, until the job answers on ``i_job_done``. An answer with
``replay`` clear completes it with the given response. An answer with ``replay`` set sends it back
to WAIT, from where it is dispatched again and looked up afresh. Jobs of this release answer with
``replay`` clear.

Decisions of the protocol models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two Murphi models (``make model``, described in the Page lock protocol models document) checked the
protocol before its RTL was written, and left these rules. The RTL follows them wherever the
feature exists in this release:

* Age is acceptance order. Within a cycle port 0 precedes port 1, and on one port the AW precedes
  the AR. The RTL accepts one request per cycle and keeps the order within each port, which is
  equivalent because ports share no page and no ID chain.
* A conflict clears when the older request has finished its access, not when its response leaves.
* Dispatch and hold grant both look at the table as registered at the start of the cycle.
* A hold waits for ACTIVE requests only, and holds on one page are granted oldest first.
* A parked write is merged by its job and gets its B at the end of the job without a replay. A read
  attached to a rewrite of a COLD page is answered from the job buffer. Other parked or waiting
  requests replay from the lookup.
* The migration queue keeps one open entry per page (one whose hold is not yet granted), and a new
  park for that page joins it. Without that, repeated parking filled the message model's network
  and deadlocked it.
* Messages from a job to the lock table stay in order, so a release precedes the next hold request.
  The message model found a second hold on one page when a request overtook a release.
* A job commits when ``imc_xlat`` has applied its entry, and frees the old chunk only after that.
* A demotion checks for parked or waiting requests after its writes have their B and before its
  commit.

DRAM ordering
-------------

The memory port keeps no order, AXI gives none between reads and writes or across IDs, and the DRAM
controller may reorder freely. We therefore keep one rule for the whole block, that bytes pass from
one owner to the next only after all accesses to them have completed. Two outstanding accesses to
the same bytes, one of them a write, must never exist. Each unit enforces its part:

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Unit
     - What it holds back
   * - ``imc_ingress``
     - Conflicting host requests are not ACTIVE together, and the conflict column of a write
       clears only after its last B. No host request is ACTIVE on a page under a granted hold.
   * - ``imc_hot``
     - A request completes only after all its B responses and entry update responses.
   * - ``imc_migrate``
     - A job commits only after all its writes have their B, and frees the old chunk only after
       the commit. A failed job frees its new chunk only after its writes have completed.
   * - ``imc_xlat``
     - A dirty entry's HPN stays in the write-back buffer until its B, and a fill of that HPN waits
       until then. At most one write-back of an entry is in flight. A commit to an HPN with a fill
       outstanding is installed, and the fill data is dropped.
   * - ``imc_alloc``
     - A table of eight outstanding writes holds back any access to a beat with a write in
       flight, and an allocation is answered only when no write into the chunk or onto its frame
       record is still waiting for its B. A buddy is merged on a free only when no write into it
       is in flight.

Translation cache
-----------------

``imc_xlat`` holds 1,024 entries in 128 sets of 8 ways. The set is HPN bits 6:0 and the tag bits
23:7. Tags, valid and dirty bits and a 7-bit pseudo-LRU tree per set are flops, and the entries sit
in four single-port SRAM banks selected by the low two set bits. All operations go through one
in-order pipeline of issue, tag compare with all decisions, bank read, data and field update, and
bank write. A miss does not stall it. The operation is parked on a miss register and replayed
through the same pipeline once its entry is installed, so all changes to an entry happen in one
place and in arrival order.

Of the 18 miss registers, three belong to each tenant and six to the jobs and the scanner. A
register owns one HPN, and later operations on that HPN join its waiting list. Fills are issued
round robin across the four tenants and the jobs. Each request port takes a request only while its
class can spare a register and is below its limit of outstanding requests, so the misses of one
tenant do not hold back another tenant. A miss allocates only into the ways of its tenant's mask
(``WAY_MASK``, all ways when zero). Job lookups with ``noalloc`` fetch an entry without installing
it. Flush sweeps the sets and writes back the dirty entries, which stay cached and clean. The
Translation cache document gives the stages, the states of a miss register and the bank hazards.

Hot unit
--------

A looked-up request takes a slot of the request table in ``imc_hot``, which counts its beats, B
responses and update responses until it is finished. Reads go through their tenant's address
generator, which walks one request's line range at a time. A zero line goes to a zero-line queue, an exception
becomes a one-beat read, and a run of stored slots becomes one burst of up to 16 beats, ending
before the next zero line or exception. Each tenant has its own read and write path to the memory
port, so a burst that waits for its tenant's turn there holds up no other tenant. Reads are issued
only with room for all their beats in the 256-beat buffer, so R data needs no backpressure, and
every tenant keeps a reservation of 16 beats and one burst record of its own. A beat that finds the buffer
empty goes straight to the head register, the slot is shifted out and decoded in two stages, and the line is written
into the read buffer.

Writes go through the write sequencer, one request at a time, which holds its lines in a pool of
eight entries while partial lines wait for their old contents. A tenant whose writes already wait
for its turn at the memory port, or whose commit head waits for a field update, is skipped, so the
sequencer keeps the other tenants' write paths filled. Encoded lines enter an eight-entry
commit queue against credits, so the three-stage encoder does not need to stall. Lines are encoded
oldest first. The commit stage gathers slot writes of one request that land in the same or the next
beat into bursts of up to four beats, each in a write burst entry of its tenant, and every tenant
has its own open gather. The entries are sent on the tenant's write
path, and their beats go out in the order in which the port granted them. A line that needs an
exception claim waits until its request has no other update
outstanding, so the next response carrying that tag is the claim's. The encoding and the codec
stages are in the Hot line codec document.

Migration engine
----------------

Parked requests enter an 8-entry queue with one open entry per page. A park joins the entry of its
page while that entry's hold is not yet granted, and otherwise takes a free entry. A park that
finds neither is held with ``o_park_ready`` low, so no park is dropped. Queued entries start on an
idle buffer round robin over the tenants, oldest first within a tenant, and an entry stays in the
queue until its job has finished.

A job engine runs these steps: hold request, hold grant, entry lookup under the hold, page load,
merge of the parked writes, layout choice, quota reservation, allocation, write-out, commit, free
of the old chunk, end of the reservation, release of the hold, and the completions. The load reads
a HOT page's slot area into the top rows of the buffer and decodes it upwards in place, so each row
is read before a decoded line overwrites it, and then reads the exceptions one beat each. The merge
reads the parked lines from the write buffer in arrival order and merges each by byte mask. The
chooser passes each line through the encoder once, counts the lines that miss 16 B and 32 B slots
and keeps the first eight of each as exception lists. The write-out encodes the buffer a second
time and packs the chosen slots into beats, followed by the exceptions raw, in bursts of at most 16
beats with class MIGR and the background flag set.

A failure (no space, a quota refusal, an error response on any read, write, lookup or commit, or a
decode fault in a stored slot) skips the commit. The job first waits for its outstanding reads and
B responses, then frees the new chunk if it took one, ends its reservation, leaves the entry as it
was, releases the hold and completes its parked writes with SLVERR. An error response also sets
MIG_ERR. The two job engines share the engine's ports through round-robin arbiters, and answers
find their job by job index, by memory context or, for the write buffer, by request order.

The epoch scanner sits inside ``imc_migrate`` and queues the demotions. Each 256 KB region has
two bits: an access bit that the ingress sets for every request, and a hot bit that a job sets
when it leaves a page of the region possibly HOT. At each epoch the scanner reads both in words
of 64 regions, one word per cycle, over the enabled partitions, and clears the access bits, each
word once. Only a region whose access bit stayed clear and whose hot bit is set is looked up, with
four lookups in flight, and each tenant's pass looks up only the pages inside its own partition.
A pass starts at its tenant's resume point, the page after the last one that took a token when
the previous scan used up the tenant's tokens, and wraps once at the partition's end, so pages
that keep failing to demote do not hold back the rest of the partition. The lookups share the
jobs' port to ``imc_xlat`` and carry ids 4 to 7, the buffers keeping ids 0 and 1. The jobs'
lookups go first, and ``imc_xlat`` keeps two of the six job-class miss registers free of scanner
lookups, so a job's lookup never waits for the scanner, and it reads a buffer's fill before any
scanner fill that it has not yet taken. Answers retire in page order, so each tenant's demotions
leave in the order of its pass. A region that the pass looked up whole in one run, without an
error and with every HOT page queued, gets its hot bit cleared. A region crossed by a partition
boundary or by a resume point keeps it. INIT clears all hot bits and RESTORE sets them all,
because the restored table may hold HOT pages anywhere, and both reset the resume points. The
Migration engine document (Epoch scanner) has the pipeline.

Cold codec
----------

``imc_cold`` works on the four 1 KB blocks of a page in four independent lanes per direction. A
compressor lane takes one byte position per cycle, 4 B per cycle for the page. It hashes the next
four bytes into its own 1R1W hash table, probes 8 bytes at the candidate and parses greedily with a
minimum match of 4, keeping the end-of-block rules of the LZ4 format so that the lz4 library
decodes every stored block. A block whose stream exceeds 512 B is stored raw, and a zero block is
not stored. A decompressor lane takes a short sequence per cycle and writes at least 4 B per cycle.
Its history sits in a register file, and a 16-byte window of the latest output in flops covers the
bytes the register file cannot return yet. A malformed stream ends the block with an error instead
of hanging. The Cold codec document has the pipeline and the interface that the migration engine
will use.

Memory port
-----------

``imc_memport`` serves four units (``SRC_XLAT``, ``SRC_ALLOC``, ``SRC_MIGR``, ``SRC_HOT``) on eleven
read and seven write paths, and has 64 read and 32 write slots. The allocator and the migration
engine have one read and one write path each. The translation cache has a read path for job fills,
one for the fills of each tenant and a write path, and the hot unit has a read and a write path for
each tenant, so the round robin always sees every tenant's data and fills side by side.
Every path carries one traffic class, so a background burst held by the limiter never stands in
front of a foreground request. The slot index is the AXI ID, so a returning beat or response finds its
requester and context by ID alone. Slots are grouped by class: metadata slots for each tenant, job
metadata slots, migration slots, and a shared pool that DATA uses and any class may borrow. These
groups only keep the mapping table and the free lists reachable when tenant data fills the port.
They do not share bandwidth.

Bandwidth is shared by tenant. Each beat is charged to the tenant whose request, miss or job caused
it, and one deficit round robin over the tenants gates the requests of all classes on both
channels. When the turn reaches a tenant its deficit is raised by ``max(WEIGHT, 1) x 64`` beats,
capped at one quantum, and a grant subtracts its beats. Within a tenant, foreground goes before
background and metadata before data. A
tenant with deficit left may use a channel that the turn tenant leaves idle, and when none can, a
tenant may borrow down to 512 beats of debt, which it repays out of its next turns. Charges reach
the deficit counters one cycle after the grant, so a tenant can overdraw by the bursts of that
cycle, and the debt carries over.

Background traffic is all that a job causes, its metadata included, and it carries ``bg = 1``. The
limiter counts background beats when they cross R or W, in 256-cycle sub-windows. A background
burst is admitted only if the last sixteen sub-windows, the current one, the beats admitted but not
yet transferred and its own beats stay within ``BG_SHARE``. So any 4,096-cycle window at the port
stays within the share, however late the DRAM answers. Background bursts are at most 16 beats and
``BG_SHARE`` reads at least 16, so a job always progresses. The room offered in a cycle also
deducts the bursts admitted in the cycle before, and one channel sees the room less one longest
burst, so a read and a write can both be admitted in every cycle without spending the same room.
The slot groups and the arbitration order are given in the Memory port document.

Allocator
---------

``imc_alloc`` manages 4 KB frames of the data area as buddy trees with seven classes, 64 B to 4 KB.
Below 4 KB the free lists are per tenant (24 lists), so a frame split for one tenant serves only
that tenant until all its chunks are free again. Whole free 4 KB chunks go on one shared list. Free
chunks are doubly linked through a 16 B header inside the chunk, and each frame has a 16 B record
in DRAM with one free bit per node of its 127-node tree and a carved bit. Frames that were never
used are handed out by a frontier pointer.

On chip we keep the head, the count and three cached next nodes of each list (about 3,800 bits of
flops), the frontier, the free bytes, and two figures per tenant. The unit runs one operation at a
time. An allocation takes the first chunk found on the tenant's list of its class, a larger list of
the tenant, the shared 4 KB list or the frontier, and splits it. It keeps the lower half and pushes
the upper halves one class down. A free reads the frame record first, and while the buddy of the
chunk is free it unlinks the buddy from its list and moves up one class. A frame that merges back
to 4 KB returns to the shared list. Each operation ends with one write of the frame record.

A tenant is charged 4 KB for every frame that holds one of its chunks or a free chunk on its lists
(USAGE), and the bytes of its chunks are counted beside that (CHUNK_BYTES). The charge is what the
quota and the usage watermark are checked against, so a tenant that fragments its frames pays for
them. A job reserves before it allocates. The allocator turns the bytes the job will allocate into
whole frames, or into nothing when a single chunk can come from the tenant's own lists, and grants
the reservation only if the charge plus all live reservations of the tenant stay within QUOTA. The
check runs in a three-cycle pipeline and starts over if a term changes meanwhile, so two jobs
cannot both pass on the same bytes. The allocator also computes two conditions, low free frame
space and a charge above a tenant's watermark, which the register block turns into the LOW_SPACE
and USAGE_WMARK interrupts. The Allocator document gives the reservation rule in full, with
examples.

Reset, init, restore and flush
------------------------------

Reset discards all on-chip state, dirty entries and cached list heads included. No port asserts
READY during reset, and nothing is issued on the memory port. After reset ``imc_regs`` keeps all
tenants disabled until INIT or RESTORE has completed and STATUS.READY is set, and TENANT_EN only
takes effect from then on. A disabled tenant's port still accepts and answers with SLVERR.

``INIT`` starts ``imc_alloc`` first. It empties its lists and sets the frontier to the first
frame, and its only write is the closing write of the control block while that may hold a valid
image. Once it reports done, ``imc_regs`` starts ``imc_xlat``, which waits until nothing is in
flight, invalidates the cache, and writes zeros over the mapping table of each partition in bursts
of up to 16 beats. READY is set when both have reported done. If the closing write was answered
with an error, the allocator reports done with its fence set, the mapping table is left as it was
and INIT ends with READY clear.

``RESTORE`` has the allocator read back the five beats of the control block that the last flush
wrote. A wrong magic word sets RESTORE_ERR and leaves READY clear. RESTORE touches only the
allocator, and after a reset the cache is empty anyway.

``FLUSH`` runs in this order:

#. The jobs are paused (STATUS.JOBS_PAUSED), so no new job starts.
#. Four cycles later ``imc_regs`` starts sampling the idle outputs of the migration engine and the
   allocator, so a job start already on its way shows up as busy.
#. Once both are idle, ``imc_xlat`` writes back the dirty entries and reports done when each write
   has its B.
#. The allocator then writes its state to the control block, after its other writes have their B.
#. FLUSH_DONE is raised, and the jobs stay paused until ``RESUME``.

While paused, the migration engine reports idle as soon as no job is running, so a flush waits for
the running jobs only. Jobs still queued, and the writes parked on them, wait for RESUME.

Host traffic is still served during a flush, but the DRAM image covers only requests that ended
before the flush started. Software that needs a complete image stops its traffic and waits for
STATUS.IDLE (no request, job or memory access in flight) before it writes FLUSH.

Latency and throughput budget
-----------------------------

The target for a read that hits the translation cache and a hot line is at most 16 cycles added to
the memory model's latency with the controller otherwise idle. The design's budget is:

============================================================ ======
Step                                                         Cycles
============================================================ ======
AR register, tracker, partition and conflict check           2
Dispatch                                                     1
Translation lookup (tags in flops, then data)                3
Hot address, class queue, arbiter, AR register               3
R register, slot extract, decode                             3
Read buffer bypass and R register                            2
Total                                                        14
============================================================ ======

These are budget figures. ``make measure-latency`` measures the whole design on one idle read of a
hot line whose entry is cached. On the tree as it stood for this document it measured 79 cycles
from the AR handshake to the first R beat against a memory model latency of 64, so the read adds 15
cycles. The unit documents give the cycles of their own steps as their testbenches measured them,
and each names its make target.

For throughput, ``imc_ingress`` accepts and dispatches one request per cycle, the translation
pipeline takes one operation per cycle, the hot codec encodes and decodes one line per cycle, and
the memory port issues one read and one write per cycle. Random single-line reads spread far beyond
the 1,024 cached entries are limited by the tenants' 12 miss registers instead, as the interface
specification states (section "Translation ceiling").

Storage
-------

The RAM wrappers place an array of more than 4,096 bits in ASAP7 macros and build smaller ones from
flops. ``imc_ram_1p`` tiles 256-bit wide single-port SRAM macros and ``imc_ram_1r1w`` tiles 64-bit
wide register-file macros with a bit write mask.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Unit
     - Array
     - Implementation
   * - ``imc_xlat``
     - Entries, 4 banks of 256 x 256
     - 4 x ``fakeram7_256x256``
   * - ``imc_ingress``
     - Read and write buffers, 8 of 64 x 512
     - 64 x ``fakeregfile_64x64``
   * - ``imc_hot``
     - Beat buffer, 256 x 512
     - 16 x ``fakeregfile_128x64``
   * - ``imc_hot``
     - Write burst entries, 16 of 4 x 576 (data and strobes)
     - 9 x ``fakeregfile_64x64``
   * - ``imc_migrate``
     - Job buffers, 2 of 128 x 512
     - 16 x ``fakeregfile_128x64``
   * - ``imc_migrate``, scanner
     - Access bits and hot bits, 2 of 4,096 x 64
     - 64 x ``fakeregfile_128x64``
   * - ``imc_migrate``, scanner
     - Per tenant a resume point (24-bit HPN and a valid flag), the start page of the running
       scan (24 bits), and three saved access-bit words of 64 bits for a word that the walk visits
       twice
     - Flops, 4 x (49 + 3 x 64) bits
   * - ``imc_cold``, per compressor lane
     - Hash table 128 x 80, two probe copies 128 x 64, line copy 16 x 512
     - 4 x ``fakeregfile_128x64`` and 8 x ``fakeregfile_64x64`` (the line copy uses 16 of their
       64 rows)
   * - ``imc_cold``, per decompressor lane
     - Two history copies, 128 x 64
     - 2 x ``fakeregfile_128x64``

Everything else is flops. The largest flop arrays are the cache tags with their valid, dirty and
tree bits (about 20,000 bits), the 96 x 96 conflict matrix, the four write buffer masks of 64 x 64
bits (at the macro threshold), the 80 counters of 64 bits, which can all step in one cycle, and the
allocator's list state, and the 4,096 stale flags of the access bits. The hot bits need no such
flags and have no reset. INIT and RESTORE write all their words in 4,096 cycles, and no scan reads
them before, because every tenant is disabled until one of the two.
