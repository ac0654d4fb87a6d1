Allocator
=========

The allocator (``imc_alloc``) hands out and takes back chunks of compressed
storage in the data area of DRAM. Chunks come in seven size classes, 64 B to
4 KB (class ``c`` is ``64 << c`` bytes), and are managed buddy-style inside
4 KB frames. The free lists themselves live in DRAM. Every free chunk carries
a 16 B header with the links of its doubly linked list, and every frame has a
16 B record with one free bit per node of its buddy tree. On chip we keep only
the head, the count and a few cached next nodes of each list, the frontier,
the charge and chunk bytes of each tenant and the quota reservations.

Below 4 KB the lists are per tenant. A frame that is split for a tenant only
ever serves that tenant until all of its chunks are free again and have merged
back into one 4 KB chunk. Whole free 4 KB chunks go on one shared list. Each
tenant is charged 4 KB for every frame it holds, whether it uses the frame
whole or has split it, so its quota limits the DRAM it takes away from the
others, fragmentation included.

The unit runs one operation at a time. Throughput is not specified for the
allocator, and a typical allocation costs a handful of single-beat DRAM
accesses.

Operation
---------

Allocation
~~~~~~~~~~

A request for class ``c`` from tenant ``t`` takes its chunk from the first of
these sources that has one:

1. the list of tenant ``t`` and class ``c``;
2. the smallest larger non-empty list of tenant ``t`` (classes up to 2 KB);
3. the shared 4 KB list;
4. the frontier frame, if the frontier is below the data limit.

A 4 KB request goes straight to the shared list and then the frontier. When
none has a chunk, the response carries ``ok = 0`` with ``err = 0``.

A chunk taken from a larger class is split. We keep the lower half and push
the upper half onto the tenant's list one class down, until the lower half
has the requested size. For example, a 64 B request of tenant 2 whose only
free chunk is a 2 KB one at frame offset 0x800 returns the chunk at 0x800 and
pushes 1 KB at 0xC00, 512 B at 0xA00, 256 B at 0x900 and 128 B at 0x880 onto
tenant 2's lists.

An allocation reads everything it needs before it writes anything. It first
reads the frame record of the chunk it takes, unless the frame has just been
carved. Popping the head of a list then needs its next node, which comes from
the on-chip cache if present, or else from the head's header in DRAM. A list
with one chunk needs neither. The new head then gets ``prev = 0``. Pushing
writes the pushed chunk's full header and sets ``prev`` of the old head.
Finally the record is written back once for the whole operation, or written
whole for a carved frame.

The response is held until no write that the allocator issued into the chunk
or onto the beat of its frame record is still waiting for its B (see
`Ordering`_). The tenant's chunk bytes and charge are then updated (see
`Charging`_).

Free
~~~~

A free names the tenant, the class and the chunk. We first read the frame
record. While the buddy of the chunk (the other half of its parent node) has
its free bit set, the buddy is unlinked from the tenant's list of that class,
its bit is cleared, and the chunk becomes the parent, one class up. The merged
chunk is then pushed onto the tenant's list of its class, or onto the shared
list once it is the whole 4 KB frame, and the record is written back with the
merged chunk's bit set.

Unlinking reads the buddy's header for its ``next`` and ``prev`` pointers and
writes them around it: ``next`` of the previous chunk (bytes 3 to 0) and
``prev`` of the following one (bytes 7 to 4). A buddy with ``prev = 0`` is the
head of its list, so the list's head moves to its ``next`` instead. Unlinking
from the middle of a list drops that list's cached next nodes, because the
buddy may be one of them. The list's next pops then read the headers.

For example, tenant 1 frees the 64 B chunk at frame offset 0x040 while the
64 B chunk at 0x000 and the 128 B chunk at 0x080 are on its lists and the rest
of the frame is held. The free unlinks 0x000, then 0x080, and pushes a 256 B
chunk at 0x000. The record loses bits 63 and 32 and gains bit 15.

When a free and an allocation are both offered, the free is taken first. An allocation that was
offered while a free was taken is taken before the next free, so a stream of frees delays an
allocation by one operation at most.

Charging
~~~~~~~~

We keep two figures per tenant:

.. list-table::
   :header-rows: 1

   * - Figure
     - Port and register
     - Counts
   * - Charge
     - ``o_usage``, USAGE
     - 4 KB for every frame that holds a chunk of the tenant or a free chunk
       on the tenant's own lists, which includes every 4 KB chunk it holds
   * - Chunk bytes
     - ``o_chunk_bytes``, CHUNK_BYTES
     - The bytes of the chunks allocated to the tenant

The charge is what the quota and the tenant's watermark are checked against.
It grows by 4 KB when an allocation takes its chunk from the shared list or
the frontier, whatever the class, and shrinks by 4 KB when a free of a 4 KB
chunk, or a free that merges up to a whole frame, puts a frame back on the
shared list. Allocations from the tenant's own lists and frees that leave a
split frame do not change it. The chunk bytes grow and shrink by the chunk
size on every allocation and free. The charge is never below the chunk bytes.

Take a tenant that fills 7.5 GiB of frames with 2 KB chunks, two per frame,
and then frees one chunk of every pair. Its chunk bytes fall to 3.75 GiB, but
its charge stays at 7.5 GiB, because none of those frames can go back to the
shared list. At a quota of 7.5 GiB its next page that needs a new frame is
refused, and the frames that the other tenants' quotas promise them stay
free. Its own free 2 KB chunks still serve its 2 KB pages.

Commands
~~~~~~~~

Every command first waits until every allocator write has its B. A late
error response then fences the allocator before the command runs, never after
it.

Init empties every list, sets the frontier to frame 0, clears the charges and
chunk bytes, sets the free bytes to the size of the data area and clears the
fence (see `Fence`_). Its only DRAM access is the closing write of the control
block when the image flag is set (see `Image flag`_), and an error response to
that write sets the fence again. Reset leaves the allocator in the same state,
with the image flag set.

Flush writes the control block in an order that never leaves a mixed image
with a valid magic word. It first writes beat 0 with a magic word of 0 and
waits for its B. It then writes beats 1 to 4, waits until they all have their
B, and finally writes the magic word alone (a strobe of bytes 0 to 3). The
magic word is written only if the allocator is not fenced by then, so any
error response during the flush, or a fence from before it, leaves magic 0.
If the write of beat 0 itself fails, the flush ends there and writes nothing
else, because that write may not have landed, and the previous image then
stays whole. An error on any other allocator write, before or during the
flush, only fences the allocator, and the flush goes on without the magic
word. The flush completes when its last write has its B.

Restore reads the control block back. A wrong magic word, or an error
response on any of the five reads, ends the restore with ``o_restore_err``.
After a wrong magic word nothing has been loaded. After an error response the
state may be partly loaded, and software must init. A restore after the
control block was closed finds a magic word of 0 and ends the same way. A
restore that succeeds sets the image flag. While the allocator is
fenced, a restore is refused at once with ``o_restore_err`` and reads
nothing, because the lists of any earlier flush can give away a chunk that a
page has taken since. The chunk bytes and the charges are loaded together,
after the last beat. A restored list has no cached next nodes, so its first
pops read them from the headers.

Flush, restore and the closing write address the control block through a
copy of ``i_ctrl_base`` that is taken at reset and when an init, a flush or a
restore starts. Moving CTRL_BASE between a flush and a later restore makes the
restore read a different block, and the closing write still goes to the block
of the last command.

``o_init_done``, ``o_flush_done`` and ``o_restore_done`` are one-cycle pulses.
``o_restore_err`` is asserted in the same cycle as ``o_restore_done``. A
command that arrives during an operation waits for its end. Pending commands
go first in the order init, restore, flush.

Image flag
~~~~~~~~~~

A restore must never load lists that the allocator has changed since they were
saved. After a flush, a pop hands out chunks whose headers the jobs then
overwrite with page data, and a free rewrites headers and frame records, while
the saved heads still name those chunks. A job's committed entry can also
reach DRAM through an eviction before its frees. So before the first change
after a flush, we close the control block in DRAM.

One flop, the image flag, is set while the control block may hold a valid
magic word. It is set by reset, because we cannot know what DRAM holds, by a
flush when it issues its magic write, whatever the response, and by a restore
that succeeds. It is cleared only by an OKAY response to the closing write.

When the flag is set, the allocator is not fenced and it takes an allocation,
a free, an init or a close request (see `Close requests`_), it first writes a
magic word of 0 to the control block
(beat 0, strobes on bytes 0 to 3) and waits until that write has its B. The
write carries the tenant of the operation (0 for an init), so it waits on the
same grant bound as the rest of that tenant's operation. Only then does the
operation begin. The write therefore has its B before any read, record or
header write, frontier or list change of the operation, and before the
allocation response. AXI orders nothing between IDs, so it is the wait for the
B, not the issue order, that keeps a job's data writes to a new chunk behind
the closing write. No other allocator write is outstanding while the flag is
set, so the closing write waits for nothing else.

The operation reads the response of its own closing write before it starts.
On OKAY the flag is cleared and the operation runs as usual. On an error the
fence rises (see `Fence`_) and the flag stays set, because the write may not
have landed. The operation then runs fenced from its first step: an
allocation is refused with ``ok = 0`` and ``err = 1``, also one that would
carve a frame, and a free is pushed on chip with no header or record write.
The rules of `Fence`_ for an operation under way never apply to it, since it
has changed nothing when the response arrives. Nothing in DRAM outside the
control block is then written until init, so if the closing write did not
land, the saved image is still whole and a restore after reset loads it
correctly.

While the allocator is fenced no closing write is made. Fenced allocations
write nothing and fenced frees write no header or record, so the saved image
stays as it is, and the next init makes the closing write after it has
cleared the fence.

A failed allocation has closed the block as well (no space, a read error), so
a restore after it is refused although no list changed. Reservations need no
DRAM and do not close it.

The closing write costs one write latency, once, on the first operation after
a flush, a restore or reset. Every later operation finds the flag clear. The
longest operation, a free of 64 B that merges up to 4 KB, then takes 23
accesses instead of 22.

Init with the flag set makes the closing write after its drain and reports
done only after the B. The register block starts the zeroing of the mapping
table only after that report, so a reset during an init leaves either the
saved image untouched or no valid magic word. When that write is answered
with an error, the init still empties the lists on chip but reports done with
``o_fenced`` set. The register block then skips the mapping table and ends
INIT with READY clear, so the flushed image stays whole and software repeats
INIT or resets.

For example, take a flush followed by RESUME. A job of tenant 2 asks for a
1 KB chunk. The allocator writes magic 0, and when its B returns OKAY the
allocation starts as usual. If the block is reset at any point after that B, a
restore reads magic 0 and ends with ``o_restore_err``. If it is reset before
the B, nothing else has changed in DRAM, and the restore loads the flush
image, whether the closing write landed or not.

Close requests
~~~~~~~~~~~~~~

Some jobs commit an entry that gives up the page's old chunks without
allocating anything first: a page release, the demotion of an all-zero page
and a rewrite that makes the page ZERO. Their commit would reach DRAM on the
next eviction while the saved image still lists those chunks as held, so
before it the job has the block closed. The flag is an output
(``o_image_flag``), and such a job reads it when it reaches its commit. While
the flag is set it sends a close request, which is an allocation request with
``close`` set, on the same channel and under the same arbitration, answered
on the response port with its job number. A job that allocated has closed
the block with its first allocation, and a job whose old entry holds no chunk
changes no list, so neither sends one.

A close request allocates nothing and changes no list, count, charge, free
bytes or reservation. Its answer carries pointer 0 and is given as follows:

* Flag set, not fenced: the closing write as above, then ``ok`` on OKAY, or
  ``err`` on an error B, which fences the allocator as any write error does.
* Flag clear: ``ok`` at once, since the block is closed already.
* Flag set and fenced: ``err`` at once and no write, because a fenced
  allocator makes no closing write and the image may still be valid.

A job that finds the flag clear sends nothing, so it never waits behind the
other buffer's operations when there is nothing to close. The flag cannot
rise while a job runs, because flush and restore wait for the jobs first. A
request sent while the flag was set can still find it cleared by another
operation's closing write by the time it is taken, and is then answered at
once.

Quota reservations
~~~~~~~~~~~~~~~~~~

A job reserves the frames its allocations may add to the charge before it
allocates anything. In ``alloc_bytes`` it sends N, the bytes of the chunks it
will allocate, and a job that allocates nothing sends 0. The allocator reserves
R(N) for it, checked against the charge of its tenant ``t``:

* N = 0 is always granted, with R = 0.
* N is a single chunk below 4 KB (64, 128, ... 2,048 bytes), the lists of
  ``t`` hold a free chunk of that class or larger, no other job of ``t`` holds
  a reservation, and charge(t) <= quota(t). The request is granted with R = 0.
  That chunk serves the job without a new frame, and no other job can take it
  first, because any later job of ``t`` reserves frames for itself.
* Otherwise R is N rounded up to whole frames (4 KB each), and the request is
  granted when the quota is 0 (no limit) or when
  charge(t) + the reservations of the live jobs of t + R <= quota(t).

A refused request has ``o_resv_rsp_ok = 0`` and pulses
``o_cnt_quota_refusal[t]``. When an allocation of a job charges a frame, that
frame comes out of the job's reservation (R drops by 4 KB, to no less than 0),
so a frame is never counted both in the charge and in a reservation. A granted
reservation lives until ``i_resv_end_valid`` names its job, at its commit or
when it is abandoned. The job's frees have then been applied to the charge,
and whatever is left of R is released. Each job holds at most one reservation.

A run of allocations of N bytes in all carves at most N / 4 KB frames, rounded
up. A frame is carved only when the tenant has no free chunk of the requested
class or larger, and at that moment the split remainders in its frames are
all smaller than the request. So as long as every allocation of a tenant
belongs to a job with a reservation, its charge never passes its quota, and a
job whose chunks fit in the room left is never refused. This argument is not
proven formally. ``test_quota_jobs`` checks the bound on random jobs.

For example, tenant 2 has a quota of 16 KB and holds three frames (a charge
of 12,288 bytes). Its only free chunk is 1 KB.

#. Job 0 rewrites a page into a 2 KB chunk and asks for N = 2,048. There is no
   free chunk of 2 KB or larger, so R = 4,096, and 12,288 + 4,096 <= 16,384
   grants it.
#. Job 1 asks for N = 1,024. The free 1 KB chunk does not count while job 0
   holds a reservation, and 12,288 + 4,096 + 4,096 > 16,384, so it is refused.
#. Job 0 allocates. Its 2 KB chunk comes from a new frame, the charge becomes
   16,384, and job 0's R drops to 0. Job 0 commits and ends its reservation.
#. Job 1 asks again. The 1 KB chunk is free, no other job is live and the
   charge equals the quota, so it is granted with R = 0, and its allocation
   leaves the charge at 16,384.

Reservations are checked one at a time in a three-cycle pipeline. If the
charge, a reservation or any list changes while a check is in flight, the
check starts over, so two requests never pass on the same bytes and the
free-chunk test never uses a stale list. Allocations do not check the quota
themselves.

Watermarks
~~~~~~~~~~

Two conditions are computed from registered figures, each a level on its own
output:

* ``o_low_space`` is asserted while the bytes of whole free frames (those on
  the shared list and those beyond the frontier) are below ``i_free_wmark``.
  Free chunks below 4 KB do not count, because only their own tenant can use
  them. A watermark of 0 never asserts it.
* ``o_usage_over[t]`` is asserted while the charge of tenant ``t`` is above
  ``i_usage_wmark[t]``. A watermark of 0 turns the condition off.

Each output follows its figures by two cycles. The register block turns them
into the LOW_SPACE and USAGE_WMARK interrupts.

Ordering
--------

The memory port keeps no order, and AXI gives none between reads and writes
or between IDs. We therefore keep a table of the writes that still wait for
their B (eight entries, indexed by the request context). A command waits
while the table holds a write to the same 64 B beat, and a write also waits
for a free entry. Two accesses to the same bytes are never outstanding
together, and two read-modify-writes of one record never overlap.

The same table answers the hand-out rule. An allocation is answered only when
no entry lies inside the chunk or on the beat of its frame record. Entries for
the other three records of that beat also hold the answer back, which costs a
little latency and nothing else. The caller must free a chunk only after
every access to it has completed.

Coalescing follows the same rule. The only writes the allocator makes into a
free chunk go to its first beat (its header), and the read of a buddy's header
waits until no write to that beat is in flight, so a buddy is unlinked and
merged only when no write into it is outstanding. A merged chunk that is
handed out later passes the hand-out check over its whole size, so the header
writes of the buddies inside it and its record write all have their B first.

Errors
------

An error response on a read or a B pulses ``o_meta_err``. Whatever the error,
every chunk stays either on a list or with its owner, and the free bytes, the
chunk bytes and the charges stay exact for the chunks as they then lie.

An allocation does its reads before it changes anything. It reads the frame
record of the chunk it is about to take and, when the next node is not cached
and the list holds more than one chunk, the header of the list head. If
either read fails, the allocation answers ``ok = 0`` with ``err = 1`` and
leaves the lists, the frontier, the free bytes, the chunk bytes and the charges
as they were, and it has sent no write. The flag tells the job that its
allocation failed on DRAM rather than on space, so the job aborts as on any
other error response. A carve from the frontier reads nothing.

A free that cannot read its frame record pushes the chunk unmerged onto the
list of its own class and leaves the record unwritten. The record then lacks
the chunk's free bit, so the chunk does not merge with its buddy until it has
been allocated and freed again. A free that cannot read a buddy's header stops
merging at that level. The buddy stays on its list, the chunk is pushed at the
size it has reached, and the record is written with both their bits set. Take
the free example above: if the header read of the 128 B chunk at 0x080 fails,
0x000 has already been unlinked, so a 128 B chunk at 0x000 is pushed and the
record holds bits 31 and 32. In both cases the free counts in full. The free
bytes grow and the chunk bytes shrink by the freed chunk, and the charge drops
only if a whole frame went to the shared list.

Read errors are safe to carry on from, because nothing in DRAM has changed
and the lists on chip are exact. Write errors are not. A write answered with an
error may or may not have landed, so the header or record behind it can no
longer be trusted, and a later pop or merge could follow a stale link into a
chunk that another tenant owns.

Fence
~~~~~

An error response on any B fences the allocator. We do not send the write
again, and a closing write that fails is made again only by the next init. The cause can be permanent (a DECERR, or a failing part of the DRAM), a
retry would hold every job behind the one operation that the allocator runs,
and after any bounded number of attempts we would need the fence anyway.

The fence is raised in the second cycle after the error B is taken, and
``o_fenced`` is asserted from then on. The table entry of the failing write is
held one cycle longer than that of a good write, so a read that waited for
that write finds the fence up and is never issued. The allocator issues no read
while fenced. A read command that reaches the sequencer then is answered as
refused, without an error response, so nothing the allocator does can depend
on a write that may have been lost:

* An allocation is refused with ``ok = 0`` and ``err = 1``. It sends nothing
  and changes nothing.
* An operation whose own closing write fails runs fenced from its start (see
  `Image flag`_), and the rules for an operation under way below do not apply
  to it.
* An allocation under way whose reads are not all answered is refused the
  same way, with nothing changed, because it changes nothing before its last
  read. One that has had all its reads answered, or carves a frame and reads
  nothing, completes and is answered ``ok = 1`` with its chunk, even when the
  failing B is its own, because the lists on chip give that chunk to it
  alone.
* A free reads and writes nothing. It pushes the chunk unmerged onto the list
  of its tenant and class on chip (the shared list for a 4 KB chunk), writes
  no header and leaves the frame record unwritten. So a free that
  would merge keeps its buddies apart, and the frame stays charged where a
  merge would have given it back.
* A free under way stops merging at the level it has reached, as when a
  buddy's header read fails: the chunk is pushed at the size it has reached
  and the record is written with both bits set.
* Every free counts in full. The free bytes grow and the chunk bytes shrink by
  the freed chunk, and the charge drops only for a 4 KB chunk.
* Reservations are answered as before, because they need no DRAM. A job whose
  reservation is granted is then refused at its allocation.
* A flush writes the control block with a magic word of 0, so a restore of that
  image fails.
* A restore is refused (see `Commands`_). The control block of an earlier
  flush no longer matches the lists, so the only way out of the fence is init.

Every chunk therefore stays on a list or with its owner, and the figures on
chip stay exact for the chunks as they then lie. Only init and reset clear the
fence, and an init whose own closing write fails sets it again. A further error response while fenced pulses ``o_meta_err`` and changes
nothing else. The pushes of frees taken during the fence write no header,
because no list is followed through DRAM while fenced and init empties the
lists. This also keeps DRAM outside the control block unchanged while the
image flag is set (see `Image flag`_).

An error on a B of the control block itself also fences the allocator, and
the flush leaves magic 0 or, when beat 0 failed, the previous image untouched.
When only the magic write fails, it may have landed on a block whose other
beats all have their OKAY, so that image is whole and the image flag is set
for it. A restore after reset then loads it, and an init closes it.

DRAM formats
------------

Fields are little-endian, and byte ``k`` of a 64 B beat is bits
``[8k+7:8k]``. All allocator traffic uses single-beat requests with
``mclass = CLASS_META`` and ``bg = 1``. The tenant field is the requester's
tenant. Flush and restore carry tenant 0, and the closing write carries the
tenant of the operation that makes it (0 for an init).

Data area
~~~~~~~~~

Frames of 4 KB run from ``DATA_BASE*4096`` up to ``DATA_LIMIT*4096``
(exclusive). The frame index is ``f = (address - DATA_BASE*4096) >> 12``.
Chunk pointers are in 64 B units (``address >> 6``, 29 bits), and a chunk is
aligned to its size within its frame.

Frame record
~~~~~~~~~~~~

The record of frame ``f`` is 16 B at ``REC_BASE*4096 + 16*f``, so four
records share a beat. Writes to it carry 16 byte strobes.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 126:0
     - Free bit of each node of the frame's buddy tree, in heap order. Node 0
       is the 4 KB frame, nodes 1 and 2 the 2 KB halves, 3 to 6 the 1 KB
       quarters and so on, down to nodes 63 to 126 for the 64 B chunks. The
       children of node ``n`` are ``2n+1`` and ``2n+2``. A bit is 1 while that
       node is a free chunk on a list.
   * - 127
     - Carved: the frame has left the frontier.

The node of a chunk of class ``c`` at frame offset ``o`` (in 64 B units) is
``(1 << (6 - c)) - 1 + (o >> c)``. A 256 B chunk at byte offset 0x300
(``o = 12``), for example, is node 15 + 3 = 18. Carving writes the record with bit 127 set and
only the free halves of the carving allocation marked.

Free chunk header
~~~~~~~~~~~~~~~~~

The first 16 B of every free chunk hold its header. A push writes it whole
with 16 byte strobes. A change of ``prev`` alone writes bytes 4 to 7 only.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 3:0
     - Next chunk pointer, 0 at the end of the list
   * - 7:4
     - Previous chunk pointer, 0 at the head
   * - 8
     - Class
   * - 9
     - List owner, tenant 0 to 3, or 0xFF for the shared 4 KB list
   * - 15:10
     - Zero

The contents of a chunk that has been handed out are not defined.

Lists
~~~~~

List ``L = 6*t + c`` holds the free chunks of tenant ``t`` and class ``c``
for ``c`` up to 5 (2 KB). List 24 is the shared 4 KB list. A push puts the
chunk at the head and a pop takes the head, so each list is last in, first
out.

Control block
~~~~~~~~~~~~~

The control block is five beats at ``CTRL_BASE*4096``, written by flush after
every other allocator write has its B. The usage fields of beat 0 hold the
chunk bytes, and the charges follow list 24 in beat 4.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bytes
     - Field
   * - 0
     - 3:0
     - Magic word 0x41434D49 ("IMCA")
   * - 0
     - 7:4
     - Frontier frame index
   * - 0
     - 15:8
     - Free bytes: all bytes on lists plus the frames beyond the frontier
   * - 0
     - 47:16
     - Usage (chunk bytes) of tenants 0 to 3, 8 B each
   * - 0
     - 63:48
     - Zero
   * - 1 to 4
     - ``8L+7 : 8L`` from byte 64
     - List ``L`` (0 to 24): head pointer in bytes 0 to 3, count in bytes 4 to 7
   * - 4
     - 39:8
     - Charge of tenants 0 to 3, 8 B each

The rest of beat 4 is zero.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``imc_alloc``
     - Top level, wiring and the watermark compares
   * - ``imc_alloc_ctrl``
     - Operation FSM: plan, pop, split, merge and unlink, push, record update,
       hand-out check, flush, restore, image flag, closing write, close
       requests, frontier, free bytes and free frames
   * - ``imc_alloc_mem``
     - Single-beat read and write sequencer with the table of outstanding
       writes and its compares
   * - ``imc_alloc_lists``
     - Heads, counts and three cached next nodes of the 25 lists, in flops
       (about 3,800 bits in four arrays, each under 4,096 bits)
   * - ``imc_alloc_quota``
     - Charge and chunk bytes per tenant and the reservation pipeline

Compares against the table are registered before they are used, and the FSM
registers every command it sends, so no path goes from a table compare or a
list multiplexer straight to the memory port. The list select is decoded into
a one-hot register a cycle before any push, pop or unlink, and the restore
load is a register of its own, so the update of the 25 heads and counts
starts from flops. The record address is computed
in two registered steps, which is why the record update starts with a short
wait. A merge step picks the buddy's bit out of the registered record and
issues the header read in the same cycle. The reservation rounds the request
to frames as it is taken, so each pipeline stage has one 38-bit add at most.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``i_alloc_valid``, ``o_alloc_ready``, ``i_alloc``
     - in, out, in
     - Allocation request (job, tenant, class), or a close request with
       ``close`` set
   * - ``o_alloc_rsp_valid``, ``o_alloc_rsp``
     - out
     - Response with job, ``ok``, ``err`` and chunk pointer; no ready.
       ``err`` is 1 with ``ok = 0`` when the allocation failed on a read
       error or was refused by the fence, or when a close request met the
       fence with the image flag set
   * - ``i_free_valid``, ``o_free_ready``, ``i_free``
     - in, out, in
     - Free of a chunk (tenant, class, pointer)
   * - ``i_resv_valid``, ``o_resv_ready``, ``i_resv``
     - in, out, in
     - Quota reservation (job, tenant, growth in bytes)
   * - ``o_resv_rsp_valid``, ``o_resv_rsp_ok``, ``o_resv_rsp_job``
     - out
     - Reservation answer; no ready
   * - ``i_resv_end_valid``, ``i_resv_end_job``
     - in
     - End of a job's reservation; no ready
   * - ``o_mem_rd*``, ``i_mem_rdata*``
     - out, in
     - Read requests and data of the memory port requester ``SRC_ALLOC``
   * - ``o_mem_wr*``, ``o_mem_wdata*``, ``i_mem_b*``
     - out, in
     - Write requests, data and responses; address and data are offered
       together
   * - ``i_rec_base``, ``i_ctrl_base``, ``i_data_base``, ``i_data_limit``
     - in
     - Region bases and data limit in 4 KB units
   * - ``i_quota``
     - in
     - Quota per tenant in bytes, 0 for no limit
   * - ``i_free_wmark``
     - in
     - Free frame bytes below which ``o_low_space`` is asserted
   * - ``i_usage_wmark``
     - in
     - Charge per tenant above which ``o_usage_over`` is asserted, 0 for off
   * - ``i_init_start``, ``i_restore_start``, ``i_flush_start``
     - in
     - Command pulses
   * - ``o_init_done``, ``o_restore_done``, ``o_restore_err``, ``o_flush_done``
     - out
     - Command completion pulses
   * - ``o_idle``
     - out
     - No operation, command, reservation check or write outstanding, and
       the chunk bytes and charges of the last operation updated
   * - ``o_meta_err``
     - out
     - Pulse on an error response to allocator traffic
   * - ``o_fenced``
     - out
     - Level, from the first write error until reset or an init whose closing
       write, if it makes one, is answered OKAY
   * - ``o_image_flag``
     - out
     - Level, the image flag: the control block may hold a valid image
   * - ``o_free_bytes``
     - out
     - Free bytes, as saved in the control block
   * - ``o_usage``, ``o_chunk_bytes``
     - out
     - Charge and chunk bytes per tenant
   * - ``o_cnt_quota_refusal``
     - out
     - Pulse per refused reservation, by tenant
   * - ``o_low_space``, ``o_usage_over``
     - out
     - Watermark conditions, levels

During reset ``o_alloc_ready``, ``o_free_ready`` and ``o_resv_ready`` are
low and no memory request is offered. Allocations and frees are taken from the
second cycle after reset, reservations from the first.

Verification
------------

``make test-alloc`` runs the unit testbench ``tb_alloc`` in the simulator and
in Verilator on seeds 1, 2 and 3. The testbench has a buddy model of its own
that follows the source order above and predicts the exact chunk of every
allocation. It merges a freed chunk by looking for the buddy on the tenant's
list, not through records, and it computes each charge from scratch as 4 KB
per frame in which the tenant holds a 64 B unit or lists a free chunk. Its
reservation model applies the rule above to that state. Its DRAM model answers
reads within eight cycles and lands each write 40 to 400 cycles after it is
accepted, in any order, with random backpressure on all three request
channels. The DRAM model flags a read or a write to a beat that still has a
write in flight, so no split, merge or pop touches a beat with a write
outstanding. It can answer any one numbered access with an error. A write
whose B it fails lands, or is dropped when the test asks for a lost write.

The testbench checks:

* every response against the model, including ``ok = 0`` with ``err = 0``
  when there is no space, and ``err = 1`` when a read of the allocation was
  answered with an error or the allocator is fenced;
* ``o_fenced`` against the model, which fences after every write error and
  clears the fence at init only;
* that no 64 B unit has two owners, and that every chunk lies inside the data
  area and is aligned to its size;
* after every injected error, that each 64 B unit of each carved frame lies in
  exactly one chunk, either owned or on a list;
* that no chunk is handed out while a write into it or onto its record beat
  is in flight, and that the control block is written only when no other write
  is;
* that nothing outside the control block is written, and no chunk handed out,
  while the magic word that has landed in the DRAM model is valid;
* that every buddy the model merges has its header read, and that no write
  into the whole buddy is in flight at that read;
* that a frame split for one tenant never serves another until it has merged
  back to 4 KB;
* charges, chunk bytes, free bytes and both watermark conditions against the
  model, and every reservation answer;
* after each flush, the whole DRAM image against the model: the control
  block with the charges, every list walked through its headers (next, prev,
  class, owner and count) and the record of every carved frame. After a
  fenced flush only the magic word of 0 and the control block figures are
  checked, because a header may hold a write that was lost.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``test_empty_class``
     - A 64 B request with its class empty splits the tenant's free 2 KB chunk
       and does not carve a frame
   * - ``test_tenant_frames``
     - Two tenants get different frames, and a freed 4 KB chunk is reused
       through the shared list
   * - ``test_cached_heads``
     - Four pops right after four pushes read only the four records
   * - ``test_free_with_alloc``
     - A free and an allocation offered in the same cycle. The free goes
       first, and the allocation gets the freed chunk
   * - ``test_no_space``
     - A three-frame area runs out, and a tenant with free space of its own
       can still allocate from it. A request for class 7 is refused
   * - ``test_random``
     - 2,000 random allocations and frees over four tenants and all classes
       (``+ops=N`` changes the number)
   * - ``test_flush_restore``
     - Flush with writes in flight, image check, reset, restore, more random
       traffic, and a second flush and image check
   * - ``test_bad_magic``
     - Restore from a control block with a wrong magic word
   * - ``test_quota``
     - Reservations up to and one byte past the quota, a tenant without
       quota, and the check after allocations
   * - ``test_quota_restart``
     - Another job's reservation ends while a check is in flight, one and two
       cycles after the request is taken, and the check sees it
   * - ``test_meta_error``
     - An error on a B during an allocation, which still succeeds and fences
       the allocator, on a
       read during an allocation, which fails and changes nothing, on the
       header read of a restored list, on the record read of a free, and on
       a buddy's header read, after which the lists, the records and the
       charges must still agree
   * - ``test_error_injection``
     - An error on each DRAM access in turn of an allocation (4 accesses), a
       split (6), a free (4) and a free that unlinks two buddies from the
       middle of their lists and pushes in front of another chunk (10). Each
       case checks the answer, the free bytes, chunk bytes and charges, the
       ownership of every 64 B unit and the DRAM image after a flush, then
       runs 40 random operations and checks them all again. After a write
       error these operations run fenced, and the failed write is lost on
       every other access number. A fenced merge is expected to stop at the
       first buddy whose header was not read
   * - ``test_fence``
     - With the allocator fenced by an allocation's own write error (which
       still gets its chunk), allocations of every class are refused with
       ``err = 1`` and no DRAM access, frees read and write nothing and push unmerged,
       a flush writes magic 0, a restore is refused without a read, and a
       further write error, on a fenced flush, keeps the fence. Init clears it and random traffic
       follows. Then an error on each of the six writes of a flush in turn,
       lost or landed: a lost beat 0 ends the flush with the previous image
       whole, and every other case leaves magic 0, a fence and a refused
       restore. A reset at the end must clear the fence
   * - ``test_coalesce``
     - Four rounds in which every tenant fills one frame with a random mix of
       classes and every chunk is freed in random order. Each frame must
       return whole to the shared list, uncharged, and serve another tenant
       whole. The first round also checks the image after a flush
   * - ``test_fragmentation``
     - The fragmentation case above on 24 frames with quotas of six frames:
       tenant 0 frees one 2 KB chunk per frame, keeps its charge, is refused
       a new frame but not a 2 KB page that its own free chunk serves, the
       other three tenants get all their frames, and tenant 0's frames return
       once it frees the rest
   * - ``test_frame_quota``
     - Rounding to frames, also against a quota that is not frame aligned,
       the own-chunk rule with and without another live job, a frame taken
       out of a live reservation, and a request of 0 past the quota
   * - ``test_watermarks``
     - LOW_SPACE at, below and back above FREE_WMARK, a tenant's charge at
       and above its watermark, and a watermark of 0
   * - ``test_random_quota``
     - Random reservations of any size, allocations, frees and ends, with
       every answer compared with the model (``ops / 2`` operations)
   * - ``test_quota_jobs``
     - Jobs of one chunk or up to four blocks of at most 1 KB that allocate
       exactly what they reserved, with frees in between. No tenant's charge
       may pass its quota (``ops`` operations)
   * - ``test_idle_figures``
     - Frees before and after a fence, of split chunks and of a 4 KB chunk.
       In the first cycle of ``o_idle`` after each one, the chunk bytes, the
       charges and the free bytes must already be the model's. A fenced free
       makes no write that would hold ``o_idle`` low
   * - ``test_reset_mid_op``
     - Reset with an allocation in flight, then an allocation held valid
       through reset and taken in the first cycle after it
   * - ``test_restore_after_change``
     - After a flush, one pop (whose header then holds page data), free,
       carve, merge or failed allocation. Each must leave magic 0, and a
       restore after reset is refused
   * - ``test_restore_unchanged``
     - With only a reservation since the flush, reset and restore succeed
       twice in a row with the right figures, and an allocation after the
       second restore closes the image again
   * - ``test_close_order``
     - With the closing B held 300 cycles, an allocation, a free and an init
       each end only after it. The first write after the flush is the close,
       with the tenant of the operation (0 for the init)
   * - ``test_close_error``
     - An error on the closing write of a carve (refused with ``err = 1``)
       and of a free (one write in all), landed and lost. A lost close
       restores the flush image with its figures and ownership, a landed one
       is refused
   * - ``test_magic_error``
     - The magic write of a flush answered with an error but landed. The next
       init closes it, and a restore after traffic and reset is refused
   * - ``test_init_close``
     - Init after a flush closes the block before its done, and a restore
       after it is refused. An init whose closing write fails and is lost
       ends fenced, and the flush image then restores after reset
   * - ``test_ctrl_base_moved``
     - CTRL_BASE moved after a flush. The close still goes to the flushed
       block and leaves the new one untouched
   * - ``test_close_reset``
     - Reset every third cycle from 0 to 57 into an allocation whose close is
       delayed. The restore succeeds with the flush image exactly when the
       close had not landed
   * - ``test_close_request``
     - Close requests after a flush, a restore and reset each make one
       closing write, with their own tenant, and are answered ``ok`` only
       after its B (held 300 cycles once). A second request offered while that
       write is in flight is taken after it and answered ``ok`` with no write
       of its own. With
       the flag clear, also right behind a free, the answer comes within four
       cycles with no DRAM access. An error B is answered ``err`` and fences,
       landed and lost (a lost one leaves the flush image to restore), and a
       request fenced with the flag set, also after a failed magic write, is
       answered ``err`` within four cycles without a write. Fenced with the
       flag clear it is answered ``ok`` without a write. No request changes a
       figure or the image after a flush, and a restore after one answered
       ``ok`` is refused

Not covered yet: a reservation racing an allocation for the last bytes of a
quota. The restart path is exercised through reservation ends only, and a
list change in flight restarts a check in the RTL but is not provoked by a
test. ``test-alloc`` also runs seed 1 in the simulator with ``imc_alloc``
started from a random state (``ALLOC_RANDOM_SEEDS`` sets the seeds). Seeds 2
and 3 passed that way too but are not in the target, to keep its run time
down.

Limitations
-----------

* A write answered with an error is not repeated. The allocator fences until
  init (see `Fence`_), so one failing write stops every tenant's allocations
  and only an init, which drops every page's data, gets them back.
* The own-chunk rule covers one chunk only. A job of several chunks always
  reserves whole frames, even when free chunks of its tenant would hold them.
* A demotion now reserves frames for its cold blocks like any other job and
  can be refused at the quota, because its hot chunk is freed only after it
  commits and that free may not release a frame.
* Each level a free merges costs up to three more DRAM accesses (one header
  read and up to two link writes), so a 64 B chunk that completes its frame
  costs up to 18 for its six merges and 22 in all, or 23 with a closing write,
  all one at a time.
