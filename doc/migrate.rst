Migration engine
================

The migration engine (``imc_migrate``) changes the layout of a page while the page lock table
holds it. It runs two kinds of job on two 4 KB buffers. A rewrite to hot serves the requests that
parked on a page: the relayout after an exception overflow, the first nonzero write to a ZERO page
and the promotion of a COLD page. It loads the page by the type it finds under the hold, answers
the parked reads from the buffer, merges the parked writes, lays the page out hot and commits it.
A demotion, queued by the epoch scanner, loads a HOT page, compresses its four 1 KB blocks with
the cold codec and commits the page COLD if that saves space and nothing waits on the page. The
two buffers run at the same time, each on its own page, and at most one of them demotes. A
page release, the third kind, commits the ZERO entry of one page and frees its chunks without
touching the buffer.

Modules
-------

================================ ===============================================================
Module                           Job
================================ ===============================================================
``imc_migrate``                  Queue, two job engines, the cold codec and who owns each of its
                                 directions, arbiters of the shared ports, routing of answers,
                                 write order, counters
``imc_migrate_pkg``              Park record, layout record, write segment, job events, failure
                                 causes, size helpers
``imc_migrate_queue``            Input register, eight-entry job table, park lists, job start
``imc_migrate_job``              Sequencer of one buffer, the buffer RAM and its port muxes, the
                                 shared line encoder, chunk bookkeeping, completions
``imc_migrate_load``             HOT and ZERO page load: zero fill, slot reads, in-place decode,
                                 exceptions
``imc_migrate_cold_load``        COLD page load: block reads, decompressor feed, line writes
``imc_migrate_answer``           Parked reads answered from the buffer into the read buffer
``imc_migrate_feed``             Input registers of the four codec lanes
``imc_migrate_merge``            Walk of the park list, write buffer reads, masked merge
``imc_migrate_choose``           First encoding pass and the layout chooser
``imc_migrate_compress``         Demotion: compressor feed, stored words, block lengths
``imc_migrate_pack``             Second encoding pass, slots packed into staging beats
``imc_migrate_write``            Write-out of staging rows: AW back to back, W beats, B count
``imc_migrate_arb``              Round-robin arbiter that keeps an untaken grant
``imc_migrate_release``          Page release walk: command check, one release job per page
================================ ===============================================================

The line codec (``imc_hot_enc`` and ``imc_hot_dec``) is shared with the hot codec and is
instantiated once of each per buffer. The cold codec (``imc_cold``) is instantiated once.

Queue
-----

A park from the ingress or a demotion from the scanner is first registered. In the next cycle
it is compared with the job table (eight entries, by HPN).

* A park joins an entry of its page whose job has not had its hold granted yet. Otherwise it
  takes a free entry. A queued demotion that a park joins turns into a rewrite of the page,
  because the demotion would give up anyway. A demotion that has started takes no park.
* A demotion is dropped if its page has any entry, queued or running, and its page is sent to
  the scanner's hot bits so that its region stays a candidate. Otherwise it takes a free
  entry. At most four entries hold demotions, so parks always find room, and a demotion is
  taken into the input register only while that cap leaves room for it, so it never waits
  there in front of a park.

* A release takes a free entry of its own. It never joins an entry and no park joins it, and it
  does not count against the four demotion entries. The release walk keeps at most one release
  in the queue, so at most five entries hold a demotion or a release and at least three are
  always left for parks.

When no entry can take the registered request, the park or demotion waits, so nothing is
dropped except a demotion for a page that already has a job.

A park takes the input register ahead of a demotion or release that is offered in the same
cycle. The queue then gives the demotion input the next turn. When a park has been taken while
that input waited, the input takes the register at its next opening and ``o_park_ready`` stays
low in that cycle. So while a demotion or release waits at the input (a demotion only while the
cap admits it), at most one park is taken ahead of it. It enters the table no later than the
third entry that frees after it was offered, because the first two can go to the park that was
already registered and the one taken ahead of it. Without the turn, parks that wait at a full
queue would take every entry that frees, and a release would make no progress under steady host
traffic.

Releases come from the release walk (``imc_migrate_release``), which offers one page of its
range at a time on the demotion input, with a flag that marks it as a release. The next page is
offered only after the job of the previous one has released its hold, so at most one release
entry exists. A release that has been offered keeps the input until the queue takes it, and
otherwise the scanner and ``i_demote`` go first. Their demotions are offered to the queue only
while its cap admits them, so a demotion that waits for the cap never holds the input against a
release. The cap cannot close while a demotion is offered, because only the demotion input adds
demotions to the queue, so an offered demotion also keeps the input. The walk checks the command
in the cycle of the CTRL write against the tenant's enable and partition, counts the page, and
stops on a job that ends with ``job_error``, as the interface specification (Page release)
states.

Demotions come from the epoch scanner (``imc_migrate_scan``), which sits inside the engine and
shares its lookup port with the two jobs. The jobs' lookups go first, and answers with id bit 2
set go to the scanner, the others to their buffer (Epoch scanner, Sharing the job lookups). A
second demotion input at the engine's boundary (``i_demote``) is tied off in ``imc_top``. The
unit testbench queues its demotions there, and the scanner's demotions go first when both are
offered. ``o_idle`` includes the scanner's idle, so a flush also waits for the scanner's lookups
that have been sent and not yet answered.

Parks are kept in a table indexed by tracker tag (96 records of tenant, direction, line range,
buffer index and the tag of the next park). Each entry holds the head and tail of its list, so
parks are merged in the order they arrived, and the block of the first park's first line.

An entry starts when a buffer is idle and ``i_pause`` is low. The start goes round robin over the
tenants that have a startable entry, and within a tenant to its oldest. A demotion is startable
only while no buffer runs a demotion, so a rewrite never waits behind two of them. The entry stays
in the table until its job has released the hold and sent its last completion. ``o_idle`` is high
when both buffers are idle and, unless ``i_pause`` is high, the table and the input register are
empty. A flush raises the pause and then waits for ``o_idle``, and a queued job cannot start while
paused, so only the running jobs are waited for (the design review, finding 2).

Job steps
---------

Every job starts with the hold (``o_hold_req``, job = buffer index) and a lookup of the entry
under it (``noalloc`` = 0). A job acts on the type it finds there, so a rewrite queued behind a
demotion of its page loads the page COLD if the demotion committed (finding 7).

=========== ====================================================================================
Step        Rewrite to hot
=========== ====================================================================================
Load        ZERO: zeros. HOT: read and decode the chunk. COLD: read and decompress the blocks.
            Parked reads are answered while the page loads.
Merge       Read every line of every parked write from the write buffer and merge it by its
            byte mask into its row.
Choose      Encode the 64 rows once and pick the layout.
Reserve     Send N, the bytes of the new chunk (0 for a page that becomes ZERO).
Allocate    The new chunk, skipped for ZERO.
Write       Pack the encoded slots into staging rows, then write them out and wait for every B.
Close       Only for a page that becomes ZERO while its old entry holds chunks, and only while
            the allocator's image flag is set: send a close request and wait for its answer.
Commit      Write the whole new entry (``UPD_WRITE_ENTRY``, tag = buffer index).
Free        The old chunk of a HOT page, or every stored block of a COLD page.
End         End the reservation, release the hold, complete every parked write with OKAY.
=========== ====================================================================================

=========== ====================================================================================
Step        Demotion
=========== ====================================================================================
Check       Give up unless the entry is HOT and owned by the demotion's tenant.
Load        Read and decode the chunk as for a rewrite.
Compress    Feed the 64 rows to the compressor lanes and collect the stored images and lengths.
Size        Give up unless the block chunks together are smaller than the hot chunk.
Reserve     Send N = 0, which is always granted, because a demotion needs no quota.
Allocate    One chunk per block that is not all zero, of the smallest class that holds it.
Write       Write every stored image from the staging rows and wait for every B.
Close       Only for an all-zero page, which allocates nothing, and only while the allocator's
            image flag is set: send a close request and wait for its answer.
Commit      Write the COLD entry.
Free        The hot chunk.
End         End the reservation and release the hold.
=========== ====================================================================================

=========== ====================================================================================
Step        Release
=========== ====================================================================================
Check       End at once, with nothing changed, for a ZERO page or one owned by another tenant.
Close       Only for an entry that holds chunks, and only while the allocator's image flag is
            set: send a close request and wait for its answer.
Commit      Write the ZERO entry.
Free        The hot chunk, or every stored block of a COLD page.
End         Release the hold. There are no parks to complete.
=========== ====================================================================================

A release reserves nothing, allocates nothing and uses no buffer row. An error on the lookup or
the commit, an error answer to its close request, or a malformed COLD entry, fails it like any
job.

The close step keeps a commit that gives up old chunks from reaching DRAM, through an eviction,
while the control block may still hold a valid image (interface specification, Start-up and
restore). A job that allocated has closed the block with its first allocation, and a job whose
old entry holds no chunk frees nothing, so neither takes the step. The job decides from the
allocator's image flag (``i_image_flag``) in the cycle it leaves the step before. While the flag
is set it sends a close request, an allocation request with ``close`` set, which shares the
allocation channel's arbitration between the two buffers and is answered by job number like an
allocation. The request stays valid until it is taken, since the flag can only fall while a job
runs. On ``ok`` the job commits. On ``err`` it fails as on any error response. A demotion
reaches the step only after its last sample of the stop window, so a request that waits on the
page stops it before it has closed the block for nothing.

A demotion notes ``i_hold_waiting`` from its grant on, through its stop window (interface
specification, Demotion). The ingress raises the flag in the cycle after the handshake of a
request on the held page, and keeps it up while any such request waits, is parked, lacks W data or
is still in its port queue, so the flag of a cycle covers every request whose handshake came
earlier. The window closes with the last B of the chunk writes at the memory port, and that B
reaches the write-out's count a fixed number of cycles later (two cycles to ``o_b_valid`` of the
memory port, then the count). So the job samples the flag delayed by that latency less one, and
stops sampling when the write-out is done. Its last sample is then the flag of the cycle after
the B's handshake. A demotion that writes no chunk stops sampling in the same way on the last R
beat of its load, delayed by the R path's latency. The job gives up when the flag was seen after
the load, after the compression and at the end of the window, and sends its commit only after the
last sample. A request whose handshake comes later waits for the hold and parks on the COLD page.
A failed allocation also makes it give up. Giving up frees the chunks it took. The block chunks
are charged by frame as they are allocated, and the hot chunk's free only after the commit, so
the tenant's charge can pass its quota in between, as the interface specification states.

When a job releases its hold it sends its page to the scanner's hot bits, unless it committed a
COLD or ZERO entry, or found the page COLD or ZERO and left it. That covers a rewrite that
commits HOT, a demotion that gives up or fails, a failed rewrite or release of a HOT page, and a
job whose lookup failed.

After the last completion the job waits until ``i_hold_granted`` has fallen before the buffer
takes its next job, so a new hold request from the same buffer always follows the release.

The buffers
-----------

Each buffer is a 128 x 512 ``imc_ram_1r1w`` with one read and one write per cycle. Rows 0 to 63
hold line *i* of the page in row *i* once the load has finished. Rows 64 to 127 are staging rows:
the stored words of block *b* during a COLD load and after a compression (rows 64 + 16b on), and
the packed beats of a new hot chunk before they are written. The 128-row RAM takes as many
register-file macros as the 64-row one did (eight of 128 x 64 instead of eight of 64 x 64).

A HOT page is loaded in three passes. The slot area (S beats of 64 B) is read into the top S rows
of the page, then decoded upwards in place. Line *i* is read from row ``64 - S + i * S / 64`` and
its decoded value is written to row *i*. That source row is never below *i*, so no row is
overwritten before it has been read. For example, with S = 16, line 50 is read from row 60 and
written to row 50, and row 50 (the slot beat of lines 8 to 11) was read long before. Lines whose
zero bit is set get zeros. The exception lines are read last, one beat each, straight into their
own rows. An exception whose line has its zero bit set is not read, because the zero bit wins.

The merge reads the old row and writes the merged one two cycles after the write buffer answers.
When two answers for the same line follow each other, the second read would return the row from
before the first write, so the merged value of the previous cycle is forwarded instead.

Cold pages
----------

The COLD load reads each stored block in one burst of ``ceil(len/64)`` beats (at most 16) into
its staging rows, starting with the block of the first parked line and going round the page from
there. A block of length 0 is not read. The decompressor is started as soon as the buffer owns it,
and each lane is fed from its staging rows once a word has landed: one staging read per cycle,
round robin over the lanes, into the lane's feed register (``imc_migrate_feed``), where the word
waits until the lane takes it. The lines that come out are written to their page rows, one per
cycle, after any landing beat. The stored words and the lines never share a row, so no stored
word is overwritten before the lane has taken it, however far the output runs ahead of the input.

A block is ready when its lane has finished without an error and none of its words came back
with an error response. Lines a lane sends before it finds an error are written but never used.
The answer walk goes through the park list while the page loads. A read waits until every block
its lines touch is ready, then its lines are copied from the buffer into the tenant's read
buffer (``o_rbuf_wr``, a two-line queue in front), and it completes with OKAY before the job goes
on. So a read of the first requested block is answered while the other blocks still decompress,
and always before the commit. If the load ends with a read still waiting on a bad block, the walk
stops there, and the job completes that read and the later ones at its end with SLVERR. A HOT or
ZERO page makes every block ready at the end of its load.

A completed read frees its tracker, and the ingress may hand the same tag to a new request that
parks on another page while the promotion still runs, which overwrites the park record. So in
the cycle a read completes, the walk unlinks it: its predecessor's link (or the job's head, if it
has none) takes the read's link, and a read at the tail leaves its predecessor as the entry's
tail. The merge and the last walk of the job then never read the record of an answered read. A
job whose parks were all answered reads skips both.

A stored length outside 0, 1 to 512 and 1,024 fails the job at the lookup, before anything is
read, so the lanes only ever see valid lengths.

The compression of a demotion feeds rows 16b to 16b + 15 to lane *b* through the same feed
registers and writes every stored word to staging row 64 + 16b + index, so a raw block's lines
replace the stream words it sent before it knew it was raw. Each block's length comes with its
lane's done pulse: 0 for a zero block, the stream length, or 1,024 for a raw block. The zero bits
of the COLD entry are taken from the rows as they are read.

The codec's compressor and decompressor are each lent to one buffer at a time, from the buffer's
request until the request falls, which is after the last lane of the page is done. A start
therefore always finds every lane of its direction idle, as the codec requires. Both directions
can be busy at once, one for each buffer.

Write-out
---------

The write-out (``imc_migrate_write``) sends up to four segments, each a chunk written from
consecutive staging rows in bursts of at most 16 beats: the new hot chunk of a rewrite, or the
block chunks of a demotion in block order. It asks for the AW of every burst back to back from
its start, so the memory port keeps charging the job's tenant and never takes its deficit away
between bursts. The W beats follow from a four-beat queue that the staging rows refill at one
beat per cycle, so the W channel is never held waiting for the encoder. Slots of a hot page that
hold no line (zero lines and exception lines) are written with their strobes off.

For a rewrite the staging rows are filled first by the second encoding pass (``imc_migrate_pack``),
which packs four 16 B or two 32 B slots per beat, followed by the exception lines raw.

The two buffers share the write channel. Their AWs are arbitrated burst by burst, every granted
burst is remembered in an eight-entry queue, and the W beats are taken from the buffer at its head,
because the memory port takes W beats in AW order.

Memory traffic
--------------

Every request has class ``CLASS_MIGR``, ``bg`` = 1, the job's tenant and at most 16 beats. The
context carries the buffer index in its top bit and, for reads, the row of the first beat in its
low seven bits. A read lands directly in the buffer, so there is always room for all its beats.

The DRAM ordering rule holds as follows. The commit is sent only after every write of the job has
its B. The old chunks are freed only after the commit, and all reads of them ended during the
load. New chunks that are given up are freed only after every B of the job.

Failures
--------

A job fails on an error response (lookup answer with ``err``, an R beat or B that is not OKAY, an
allocation, close or commit answer with ``err``), on a decode fault in a stored slot, on a
malformed cold block (a lane error or a length outside the stored range), on a refused
reservation and on an allocation with ``ok`` = 0 and ``err`` = 0, which means no space. It always waits for its
outstanding reads and B responses first. It then frees the new chunks it took, ends the
reservation if it had one, leaves the entry as it was, releases the hold and completes every
parked write, and every parked read not yet answered, with SLVERR.

================================== ============== ============================== =========
Cause                              ``o_mig_err``  Counters                       Entry
================================== ============== ============================== =========
Error response (a close answer     one pulse      JOB_ERRORS once, ERR_MEMORY    unchanged
with ``err`` included), decode                    per SLVERR
fault, malformed block
Reservation refused, no space      none           ERR_SPACE per SLVERR, and      unchanged
                                                  PROMO_SKIPPED for a COLD page
Demotion gives up                  none           DEMO_ABANDONED                 unchanged
================================== ============== ============================== =========

A promotion refused for space is the skipped promotion of the interface specification: its reads
were answered during the load and keep their OKAY, its writes get SLVERR, and the page stays COLD
on its old chunks. A write that gets SLVERR on a HOT or ZERO page may have changed the lines it
wrote before it parked, as the interface specification states, and its parked lines keep their
old data.

Counters
--------

Job events are counted once per job, in the cycle the hold is released, by the job's tenant. Both
buffers can end a job in the same cycle, so these outputs carry a count of 0 to 2 per tenant.
Completions and read buffer writes leave one per cycle, so their outputs are single bits.

=========================== ============ =====================================================
Output                      Width        Counts
=========================== ============ =====================================================
``o_cnt_promotions``        2 per tenant Committed rewrites of COLD pages
``o_cnt_promo_skipped``     2 per tenant Rewrites of COLD pages refused for quota or space
``o_cnt_demotions``         2 per tenant Committed demotions
``o_cnt_demo_abandoned``    2 per tenant Demotions that gave up or found the page changed
``o_cnt_relayouts``         2 per tenant Committed rewrites of HOT pages (overflow relayouts)
``o_cnt_job_errors``        2 per tenant Jobs aborted by an error or a malformed block
``o_cnt_released``          1 per tenant HOT and COLD pages turned ZERO by a release (one
                                         release job runs at a time)
``o_cnt_cold_line_rd``      1 per tenant Lines answered from a buffer
``o_cnt_err_memory``        1 per tenant SLVERR completions of jobs that failed on an error
``o_cnt_err_space``         1 per tenant SLVERR completions of jobs refused for space
=========================== ============ =====================================================

Epoch scanner
-------------

The epoch scanner (``imc_migrate_scan``, with the access bits in ``imc_migrate_access`` and the
hot bits in ``imc_migrate_hot``) finds the pages to demote. The ingress marks the 256 KB region
of every request that passes the partition check, and the jobs mark the regions in which a page
may have become HOT. At each epoch the scanner walks both bit arrays over the enabled
partitions. Only a region whose access bit stayed clear and whose hot bit is set is a candidate.
For each candidate it looks up the pages inside the tenant's partition, four lookups in flight,
and queues the HOT ones for demotion in ascending HPN order from the tenant's resume point,
wrapping once, within each tenant's tokens. The rules it follows are those of the interface
specification (Access bits and epochs).

=================== ===== ====================================================================
Port                Dir   Use
=================== ===== ====================================================================
i_mark_valid,       in    One mark per accepted request in its partition, up to one per cycle,
i_mark_hpn                never stalled
i_hot_set_valid,    in    Three set lanes, one per buffer and one for the queue. A buffer's
i_hot_set_hpn             lane carries the page of a job that released its hold with the page
                          possibly HOT. The queue's lane carries a dropped demotion.
o_hot_set_ready     out   The queue's lane only. The buffers' lanes are never stalled.
i_epoch_cycles      in    EPOCH_CYCLES
i_epoch_cmd         in    CTRL.EPOCH, one cycle
i_bits_unknown      in    One cycle at the start of INIT or RESTORE: the next scan only clears
                          the access bits, the hot bits are written whole and the resume
                          points go back to the partitions' starts
i_bits_restore      in    With ``i_bits_unknown``: 1 for RESTORE (hot bits set), 0 for INIT
                          (hot bits cleared)
i_pause             in    The jobs' pause: no epoch starts and the scan stops before its next
                          lookup
i_tenant_en,        in    Enabled tenants and their partitions, read as the scan goes
i_part_base,
i_part_limit
i_demote_tokens     in    DEMOTE_TOKENS, loaded at each started epoch
o_tokens_left       out   TOKENS_LEFT
o_epoch_started,    out   One cycle per epoch event, the cycle after it
o_epoch_skipped
o_scan_busy         out   STATUS.SCAN_BUSY
o_idle              out   No lookup in the output register or waiting for its answer and,
                          unless paused, no scan running. A slot whose answer is in counts as
                          idle.
o_lookup            out   Lookups with ``job`` = ``LOOKUP_ID_SCAN_BASE`` + slot and ``noalloc`` = 1
i_entry             in    Their answers, one per lookup, in any order, matched by id
o_demote            out   Demotions, tenant and HPN, held until taken
=================== ===== ====================================================================

Lookup ids
~~~~~~~~~~

``LOOKUP_ID_W`` is 3. Ids 0 to ``NUM_JOBS - 1`` (0 and 1) name the job buffers, and ids with bit 2
set name the scanner's slots, so slot *s* (0 to 3) uses id ``LOOKUP_ID_SCAN_BASE + s`` (4 to 7),
with ``LOOKUP_ID_SCAN_BASE`` = 4 replacing ``LOOKUP_ID_SCAN`` in ``imc_pkg``. Ids 2 and 3 are never
sent. ``job_lookup_t`` and ``job_entry_t`` keep their fields, with ``job`` one bit wider, and
``imc_xlat`` returns the id of a lookup in its answer as it does today. ``imc_migrate`` sends an
answer with bit 2 set to the scanner and the others to their buffer.

Sharing the job lookups
~~~~~~~~~~~~~~~~~~~~~~~

The two buffers and the scanner share one lookup port towards ``imc_xlat``. A buffer's lookup goes
first, the two buffers taking turns, and the scanner's lookup is offered only in cycles in which
no buffer offers one. ``imc_xlat`` computes its job-lookup ready from the offered id, as it does
for host lookups from the tenant, so a scanner lookup that it refuses may be withdrawn in the
next cycle for a buffer's. The scanner itself keeps its lookup stable until it is taken.

``imc_xlat`` gives the job class six miss registers instead of four (registers 12 to 17, 18 in
all, so the register index takes five bits), raises the job lookups' outstanding limit from four
to six and the waiting-list pool from 24 to 26 slots. It takes a scanner lookup only while at least
three registers of the job class are free, counting the op in S1. The scanner therefore never
takes the last two, and each buffer has at most one lookup outstanding, so a buffer's lookup
always finds a register and is never refused for one. With no job running, the scanner's four
slots can all miss at once. The job class's read register takes a pending register that has a
buffer's lookup on its list before any other, and among the rest the lowest as today. A buffer's
fill is therefore taken before every scanner fill that the read register has not taken yet, and
waits for at most the one scanner fill already in the read register. Scanner fills carry ``bg``
and the partition's tenant, like every job-class read, so they are background traffic of that
tenant. The memory port gives every tenant's background one grant cycle in every K (4) of the
tenant's grant cycles while its background waits (Memory port document, Background turn). The
scanner fill ahead of a buffer's fill is therefore granted within the background bound
G\ :sub:`u` of the scanner's tenant *u*, also while *u* keeps its own foreground busy.

Access bits
~~~~~~~~~~~

The 64 GiB host space holds 262,144 regions. Their bits sit in words of 64, one word per 4,096
pages (HPN bits 23:12), in a 4,096 x 64 ``imc_ram_1r1w``. The wrapper builds it from 32 register
files of 128 x 64, because 262,144 bits over the 8,192 bits of one macro is 32, and the 64-bit
word is also the unit the scan reads. The 64 x 64 macro would take 64 instances and the 32 x 46
one 179, for the same bits and more area and wiring.

A mark is registered, its word's stale flag is looked up in the next cycle, and the write follows
in the cycle after, as one masked write of its bit. Marking therefore keeps up with one request
per cycle with no read of the RAM. The flag lookup is registered because the 4,096-to-1 flag
select and the fan-out of the write mask to the 32 macros did not fit one cycle together (-688.4 ps
at the slow corner in the run before the cut). The scan must also clear what it reads, and a
write of its own would compete with the marks for the macro's single write port: with a mark in
every cycle the scan would never get it. So the read clears its word by setting the word's stale
flag (4,096 flops) and never writes the RAM. A word whose flag is set reads as zero. The next
mark to a stale word writes the whole word, its own bit set and every other bit cleared, and
clears the flag. A write in the same cycle as the read of its word is written the same way and
clears the flag, so the read sees the bits from before the mark and the mark counts in the next
epoch. The flag looked up for a mark is corrected for the two events between the lookup and the
write: a read of the word in the lookup cycle makes it stale, and a write ahead of it to the same
word makes it fresh, which wins. A mark that reaches the scanner in the cycle of the epoch start is
written in the cycle of the first read at the earliest, so it counts in the next scan. Reset sets every flag, so all bits read as clear after reset whatever the RAM holds.

Hot bits
~~~~~~~~

The hot bits (``imc_migrate_hot``) are a second 4,096 x 64 ``imc_ram_1r1w`` of 32 register files
of 128 x 64, with the same word layout. The walk reads a word of each array in the same cycle at
the same address, and both go into the word FIFO. The hot bits need no stale flags, because
their writes are rare: a set is one masked write of the region's bit, and so is a clear. The
write port serves, in this order, the sweep of INIT and RESTORE, the three set registers round
robin, and the clear register.

Each set lane has a one-entry register. A buffer releases at most one hold in several cycles, so
its register is always empty again before its next set. The queue's lane holds the queue's
demotion input with ``o_hot_set_ready`` while its register is full. On arrival, in the cycle it
is offered and before its register, a set's region is compared with:

* the region of the slot that retires in the same cycle. The set is forwarded into that retire's
  decision, so a retire of the region's last page decides no clear;
* the regions of the two region records. A match marks the record kept, which also drops a
  clear that waits with the record;
* the clear that is loaded into the clear register in the same cycle, which a match drops;
* the clear register, whose clear a match drops.

So every set of a region that arrives before the cycle in which the clear register writes the
region's clear to the RAM cancels that clear. A set that arrives in that cycle or later is
written after it, because its own register is written at the earliest in the next cycle.

``i_bits_unknown`` starts the sweep, which writes the 4,096 words in ascending order, one per
cycle, with all ones for RESTORE (``i_bits_restore`` = 1) and all zeros for INIT. While it runs,
arriving sets and a clear waiting in its register are dropped, and the walk reads a word only
once the sweep has passed it. The scan that is running when the sweep starts writes no clear
until the next epoch starts. The RAM has no reset and holds no value the scanner relies on
before the first sweep, because every tenant is disabled until INIT or RESTORE, and no partition
is walked before then.

Resume points
~~~~~~~~~~~~~

Each tenant has a resume point, an HPN with a valid flag. When a scan starts, every tenant whose
partition it walks takes its start page for this scan from the resume point if the flag is set
and the HPN lies inside the partition, and from the partition's start otherwise, and its flag is
cleared. The retire that takes a tenant's last token writes the HPN after the retiring page into
the resume point and sets the flag, unless the retiring page is the last of the partition.
``i_bits_unknown`` and reset clear every flag. The start pages are kept in registers for the
whole scan, because the walk and the page stage compare against them.

A tenant's pass covers two ranges of its partition: the first range from its start page to the
partition's end, and the second from the partition's start to the page below its start page,
which is empty when the start page is the partition's start. The walk makes two rounds. The
first round covers the first ranges of all walked tenants and the second round their second
ranges, so each tenant's pages come in ascending HPN order from its start page, wrapping once.

A word may hold pages of a first range and of a second range, because it holds a start page, or
a partition edge with another tenant on the other side. Such a word is read only in the first
round, because a second read would find its access bits cleared. When the first round reads it,
the candidate masks of the tenants whose second range covers it are taken (before the token
mask) into that tenant's kept masks. A second range can share words with the first round only
at its partition's first word and at the word of its start page, so each tenant has two kept
masks of 64 bits, each with a valid flag. The second round reads no word that the first round
has read, and when it reaches such a word it puts the tenant's kept mask into the word FIFO in
its place.

Pipeline
~~~~~~~~

=========== ===========================================================================================
Stage       What happens
=========== ===========================================================================================
Timer       A 32-bit counter of the unpaused cycles against EPOCH_CYCLES minus 1, registered. An
            expiry or the command starts an epoch, unless a scan is busy or the jobs are paused,
            in which case it is skipped. A started epoch latches the start pages.
Walk        Two rounds, each over the ranges of the walked tenants in ascending order. A word
            pointer steps by one while it lies in a range's words, each word going to a read
            register, and jumps to the next range's first word in a cycle of its own. Every word
            is read once in a round, and a word that the first round read is taken from the kept
            masks in the second. One read of both arrays per cycle while fewer than four words
            wait and the sweep has passed the word.
Words       The words read wait in a four-entry FIFO of 64 access and 64 hot bits. At its head each
            word is masked per tenant with the regions of the tenant's range in this round, the
            clear access bits and the set hot bits, and only tenants with tokens left keep theirs.
            In the first round the masks of a tenant's second range go to its kept masks. The
            candidates go to the region stage, or the word is dropped at once.
Regions     A 64-bit mask per tenant, taken lowest region first. A region is started only while
            its tenant still has tokens, the jobs are not paused and a region record is free. A
            region in the masks of two tenants is started once for each, with a record of its own.
Pages       Pages 0 to 63 of the region, one per cycle. A page inside the record's tenant's range
            of this round, while the tenant has a token, waits for and takes the next lookup
            slot. The others are skipped and mark the record incomplete, so a region crossed by
            a partition boundary or by a start page never has its hot bit cleared.
Slots       Four lookup slots, used in a ring. Each holds the page, its tenant, its record and the
            answer once it is in. Lookups leave in slot order from one output register.
Retire      The oldest slot retires once its answer is in, one per cycle, also while paused. A HOT
            answer without ``err`` takes a token and fills the demote register, which must be free,
            so the slots wait behind a demotion that the queue does not take. A HOT answer whose
            tenant has no token left, and an answer with ``err``, mark the record incomplete. The
            retire of a region's last page decides its clear, and the retire that takes a
            tenant's last token writes its resume point.
=========== ===========================================================================================

Answers find their slot by id, so the four lookups may return in any order, and a hit behind a
miss waits in its slot. Retiring in slot order keeps each tenant's demotions in the order of its
pass and takes the tokens in that order, as with one lookup in flight. A slot is free again in
the cycle after it retires, so with cached entries a slot comes round about every five cycles and
the page stage sends about four lookups in five cycles.

While ``i_pause`` is high, no page is loaded into a slot, so no new lookup reaches the output
register. A lookup already in the output register stays there until it is taken, and the
answers of sent lookups come in and retire as far as the demote register drains. ``o_idle``
counts only a lookup in the output register or waiting for its answer, so slots that hold
answers behind a demotion the queue cannot take do not keep a flush waiting. They retire after
RESUME.

There are two region records, used in turn, so the page stage can start the next region while
the last slots of the previous one are in flight. A record holds the region, its tenant, and its
kept and incomplete flags. A region whose last page retires with the record neither kept nor
incomplete, and with no set of the region arriving in that cycle, has its clear put into the
clear register, which writes it as a one-bit masked write. A clear that finds the register full
waits with its record, and the record is free once the clear has entered the register. A word
without a candidate takes one cycle, and a candidate takes about 64 max(1 / r, T / 4) cycles, as
the interface specification (Access bits and epochs) gives for the scan time. ``make
measure-scan`` will measure it on the whole design and has not been run.

The scan ends when the walk has finished both rounds, the FIFO and the region and page stages are
empty, every slot is free, and no demotion is left in the demote register. That is the end of
``o_scan_busy``. A clear may still be waiting in its register then, and the next scan reads its
region as a candidate until it is written.

Verification of the scanner
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_scan`` (``make test-scan``, seeds 1 to 4 in the simulator and in Verilator, and seed 5 in
the simulator from a random start state of the unit) drives marks, hot-bit sets on the three
lanes, epochs, pause, INIT and RESTORE and the configuration. It models the translation cache
with random latencies (a fifth of the answers after 60 to 90 cycles), so the four lookups come
back in any order, with errors on chosen pages and random ready on both ports. Page types come
from a hash of the HPN.

The testbench keeps two models. Its model of the access bits knows, for each region, whether a
mark made before a scan must be seen by it, and treats a mark made during a scan, or in the four
cycles before its start, as seen by that scan or the next one. A mark in a region that the scan
looked up must be seen by the next scan, and so must a mark in the last busy cycle. Its model of
the hot bits holds each region as set, clear or undecided. INIT clears every region and RESTORE
sets every one, and reset makes them all undecided. A set while no scan runs sets the region,
and one in the eight cycles before a scan starts leaves the region undecided for that scan. A
set during a scan from the region's first lookup on must leave the region set, and an earlier
one may be cleared by the scan. After a scan the model clears a region that the tenant's pass
looked up whole, in one of its two ranges, without an error and with its tokens lasting past the
region. It leaves the region in which the tokens ran out undecided and every other looked-up
region set. The model also keeps each tenant's resume point, so it knows the order of every
pass.

At the end of each scan the testbench checks every demotion (page HOT and without error, in its
tenant's partition, region not marked and hot bit not clear, in the order of the pass, no more
than the tokens), that every HOT page of a region whose access bit was clear and whose hot bit
was set was queued while tokens were left, and that TOKENS_LEFT fell by the demotions queued.
Every cycle it checks the epoch events against the busy and pause inputs, the timer period in
unpaused cycles, the token refill, that no lookup is raised while paused or outside a scan, that
no lookup goes to a region whose hot bit is clear, that an id is never sent twice before its
answer, and that at most four lookups are out. At the end it requires that four lookups were
out at once, that answers came back out of order and that some hot bits were cleared.

================== ===========================================================================
Test               What it checks
================== ===========================================================================
basic              Partitions with edges inside regions, two tenants sharing a region, one
                   spanning two words and one at the top of host space, marks between scans
word_cross         A partition from the last region of one word into the next word
only_clear         The first scan after ``i_bits_unknown`` makes no lookup and clears the
                   access bits
tokens             Tokens of 3, 1, 0 and 5 run out, TOKENS_LEFT reaches 0
marks_every_cycle  Design review finding 12: one region marked in every cycle of a scan is
                   not demoted by the next scan, the regions of its word are, and the scan
                   after that demotes it
mark_offsets       One mark at each of 12 offsets from the epoch start on a one-word scan
skip               Epoch commands and a 150-cycle timer during a long scan are skipped and the
                   tokens are not refilled
timer              A 2,500-cycle timer with a pause in between and a command while paused,
                   exactly two timer epochs in the first 6,000 cycles
pause              Pause in mid-scan: idle, no lookup raised, a command skipped, then the scan
                   goes on; a command while paused and no scan busy is skipped
errors             30 % of the answers with ``err``, and the regions of failed pages keep
                   their hot bits
backpressure       Lookup ready 15 %, demote ready 10 %, slow answers
reset              Reset in mid-scan, then a mark in the first cycle after it, which the next
                   scan must see
hot_set_timing     A set of a candidate region at the epoch start, at its first lookup, 20
                   cycles later, in the retire of its last page, in the cycle of its clear
                   decision, in the cycle after its clear is written and after the scan: from
                   the first lookup on, the next scan must look the region up again
resume             Tokens of 7 and 3 that run out in mid-region for twelve scans, with a
                   RESTORE in between: every pass resumes after its last demoted page and
                   wraps round its partition
flush_full         Pause while the demotion port takes nothing: all four slots hold answers,
                   and the scanner is idle
sweep_during_scan  INIT and RESTORE in mid-scan, two of each
sweep_during_walk  INIT and RESTORE while the walk reads a partition of 40 words, so that a
                   read meets the start of the sweep
sets               Sets on all three lanes in 30 % of the cycles during five scans, then sets
                   of a region outside every partition in half the cycles of a scan, after
                   which the regions that scan cleared must stay clear
random             Six rounds of random partitions, tokens, marks in every phase, timer and
                   commands
================== ===========================================================================

The sets of the buffers and of dropped demotions reach the unit through the same three lanes, so
``tb_scan`` covers them as sets. Which job ends send a set, and a dropped demotion's set, are
exercised in the whole design by the top-level tests that run the scanner (``demote_tokens``,
``marks_during_scan``, ``quota_demotion``, ``flush_cold``, ``cold_read``, ``epoch_skip``), and no
unit test checks them one by one. ``tb_xlat`` checks the translation cache's side: four scanner
misses held at the memory port take four job registers, buffer lookups offered behind them are
taken in the cycle they are offered, and once the fills flow the buffers' fills are read after at
most the one scanner fill already in the read register.

Rows M039, M040, M042, M044 and M047 of the mutant table lie on the scanner's lines and run
against ``make test-scan-sim``, and the testbench kills all five. The two timer epochs of the
timer test and the last scan of the sets test are there for M044 (the timer counting only while
paused) and M047 (a region start taking another region's set write for its own).

Synthesis of the scanner
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOP=imc_migrate_scan SYNTH_TOP_LIST=rtl/imc_migrate.f SYNTH_THREADS=4``
builds the scanner alone at the ASAP7 slow corner with the block's constraints. The last run
gave:

=============================== ==========================================
Figure                          Value
=============================== ==========================================
Cells                           33,314
Registers                       7,515 (4,096 of them stale flags)
Macros                          64 register files of 128 x 64
Worst setup slack, 3,125 ps     +436.7 ps with wire loads, +749.7 ps without
Layout estimate                 +433 ps
=============================== ==========================================

The worst path runs from the access bits' read word register through the 4,096-to-1 stale flag
select. Both bit arrays are read and written from registers only. The access bits register the
scanner's read request and compare it with the mark's word a cycle early, so the write mask that
fans out to the 32 macros comes from flops, and they decode the read and write words in two
halves of six bits for the stale flags. The hot bits register their write port, and each bit of
the write data has its own net. Without these registers an earlier run of this version missed by
-436.0 ps without wire loads, on the write mask of the access bits.

In the whole engine (``make synth-unit UNIT=migrate SYNTH_THREADS=4``: 383,299 cells, 87,032
registers, 136 macros) the scanner's worst path is the same stale flag select, at +105.0 ps with
wire loads. The engine's worst path is +59.7 ps, in the cold decoder's parser, and without wire
loads the engine has +594.0 ps.

``make coverage-scan`` runs seeds 1 to 4 in Verilator with line coverage of
``imc_migrate_scan``, ``imc_migrate_access`` and ``imc_migrate_hot``. The last run covered all
442 lines and all 211 branch points of the three modules. These figures are of the unit
testbench alone.

Verification
------------

``tb_migrate`` (``make test-migrate``) runs the engine against models of the ingress side (parks,
holds granted in request order, the hold-waiting flag while a park of the held page is open or
while a test forces it, the write buffer answering in order with random latency, the read buffer
and completions), the translation cache (entries by HPN), the allocator (bump allocation, usage
and quota reservations) and a DRAM that reorders bursts, delays B responses and injects errors.
Every neighbour applies random backpressure. The real cold codec runs inside the unit.

The testbench has its own line encoder, decoder and chooser, and its own LZ4 block encoder and
decoder, all written from the interface specification. It builds COLD pages with its encoder
(zero, repeating, near-duplicate and random blocks, one test with a compressible block stored
raw) and checks every COLD page the engine writes by decoding it with its own decoder. After each
test it compares the page read through the committed entry with the expected content, compares a
HOT entry with its own chooser's, checks that slots of zero and exception lines were not written,
that every COLD block has a valid length on a chunk of the smallest class, and that every chunk
belongs to exactly one page. Every read completed with OKAY must find all its lines in the read
buffer with the content it was parked against.

===================== ===========================================================================
Test                  What it checks
===================== ===========================================================================
relayout              HOT page with S = 16 and its exceptions full, one exception line with its zero
                      bit set, a parked write of two lines (one partly masked) gives S = 32
tie                   S = 16 with eight exceptions and S = 32 both need 2 KB, S = 16 is chosen
zero page             First nonzero write to a ZERO page gives S = 0 with three exceptions
becomes zero          Zeros written over the only nonzero lines give the all-zero entry
merge                 Two overlapping parks on one page while the hold waits share one job
both buffers          Two jobs hold their pages at the same time
quota, no space       Refused reservation and failed allocation give SLVERR, entry and chunks kept
allocation error      An allocation answered with ``err`` fails the rewrite with JOB_ERRORS,
                      ERR_MEMORY and one MIG_ERR pulse, and no ERR_SPACE
decode fault          A stored 16 B slot with header 0x07 fails the job like an error response
error 0 to 7          Error on the lookup, a load read, a write and the commit, fast and slow
start order           Round robin over tenants, oldest first within a tenant
pause                 No hold while paused, idle with only a queued job, the job runs afterwards
queue full            Twelve pages while no hold is granted: parks wait at the port, all complete
random                60 random parks over 16 pages of four tenants, both buffers busy
promote               Four COLD pages, each with two parked reads and a parked write: reads OKAY
                      with the right lines before the commit, the block of the first requested
                      line read first, the page HOT with the write merged, cold chunks freed
tag reuse             Two writes to another page reuse the tag of a read that a promotion has
                      answered while the promotion still runs: both jobs merge only their own
                      writes
skipped promotion     Quota refuses the promotion: the read OKAY, the write SLVERR, entry and
                      chunks unchanged, PROMO_SKIPPED and ERR_SPACE once
promotion alloc error An allocation answered with ``err``: the read OKAY, the write SLVERR, the
                      page COLD, JOB_ERRORS and MIG_ERR once, no PROMO_SKIPPED or ERR_SPACE
promotion error 0-4   Error on the lookup, a block read, a malformed block, a write and the
                      commit: SLVERR for what was not answered, JOB_ERRORS and the interrupt once
demotion              Pages with zero, repeating, near-duplicate and random blocks become COLD,
                      also for a tenant at its quota; an all-random page gives up for size
demotion waiting 0-2  A request waits right after the grant, during the compression and during
                      the write-out: the demotion gives up and frees its chunks
demotion error 0-3    Error on the lookup, a hot read, a block write and the commit
relayout behind       A write parks while a demotion waits for its hold: the demotion gives up and
demotion              the relayout runs; a park that meets a queued demotion turns it into the
                      rewrite and only one job runs (finding 7)
one demotion buffer   Two demotions and a rewrite: the rewrite takes the second buffer
demotion cap          Six demotions offered while paused: four are queued, two wait at the
                      port, and a park offered behind them is taken
flush during job      Pause during a promotion and during a demotion: the unit is not idle until
                      the job ends, a queued job does not start, the state is consistent
                      (finding 2)
scan                  An epoch command with one marked and one clear region in a partition: the
                      first two HOT pages of the clear region are demoted within two tokens, and
                      the marked region is left alone
release range         HOT, COLD, ZERO and unwritten pages of a tenant at its quota: HOT and COLD
                      pages become ZERO with their chunks freed, ZERO pages are left alone and
                      not counted, no reservation or allocation, one done pulse, the page past
                      the limit kept
release refused       A disabled tenant, a range starting below or ending above the partition,
                      an empty range and a forced refusal take no hold; a second command while
                      one runs is ignored
release error 0-2     Error on the lookup, on the commit and, with the image flag set, on the
                      close request of the second page: the first page released, the failed page
                      and the one above unchanged, JOB_ERRORS and the interrupt once,
                      RELEASE_NEXT on the failed page
release with parks    A read and a write parked on a COLD page before the release are served by
                      the promotion, then the page is released; a read and a write parked while
                      the release holds its page run after it on the ZERO page
release paused        Pause in mid-range: the unit goes idle with the walk waiting, and the rest
                      of the range is released after the pause
release under parks   A release page waits at a full queue while 40 parks are offered every
                      cycle: at most one park is taken while the release waits, and all complete
release behind        Four demotions queued while paused and a fifth waiting at the port: a
demotions             release is still taken into the queue, and all of them complete
close release         Image flag set, a range of a COLD page of empty blocks, a HOT page and a
                      COLD page: the first is released without a close, the HOT page sends one
                      close request and nothing is committed or freed while its answer is held,
                      and the COLD page after it finds the flag clear and sends none
close zero demotion   An all-zero HOT page commits COLD only after its held close answer, and an
0-1                   ``err`` answer fails the demotion with JOB_ERRORS and the entry kept
close promotion to    Zero writes over the only nonzero lines of a COLD page: no commit while the
ZERO 0-2              close answer is held, then the ZERO entry (0); an ``err`` answer completes
                      the write with SLVERR and keeps the page COLD (1); a COLD page of empty
                      blocks sends no close and leaves the flag set (2)
reset                 Reset during a page load and a write-out, then a park in the first cycle
===================== ===========================================================================

The testbench also checks that every request holds its valid and payload until taken, that no
handshake signal is asserted during reset, that no request is longer than 16 beats or lacks the
migration class and background flag, that the commit finds no write of its job in flight and,
if it moves a chunk, the allocator model's image flag clear, that a free finds no access to its
chunk in flight, that two demotions never hold pages at once, and that the buffers never hold
two different pages of a release range at once.

``make test-migrate`` runs seeds 1 to 4 in the simulator, one more from a random initial state of
the unit, and seeds 1 to 4 in Verilator from random initial values. All of them passed when this
document was written. The Verilator build of the testbench takes long, because Verilator
inlines the testbench's functions into every caller. Loops over bytes therefore run to a
variable bound, and random draws go to variables before they index, because Verilator evaluates
an index expression more than once.

Known issues
------------

* Each buffer has its own four feed registers of 512 bits, although only the buffer that owns a
  codec direction uses them.
* The write-out of a rewrite starts only after the whole chunk is packed. A rewrite of a page
  with no host traffic took 433.0 cycles per 4 KB page, against 426.0 when the write-out
  overlapped the encoding and dropped AW valid between bursts (``make measure-job-rate``).
* ``make synth-unit UNIT=migrate`` (the scanner and the cold codec included) gave 367,792 cells,
  82,515 registers and 104 register-file macros at the ASAP7 slow corner. With estimated wire
  loads the worst setup slack is -735.0 ps, in the scanner's access bits. The worst path of the
  engine's own logic is -262.4 ps, on the first stage of the line encoder (the fan-out of word 0
  of its input register), the path the whole-design run already lists. Without wire loads that
  path has +289.0 ps, and only the scanner fails (-34.3 ps).
* Coverage and placement of this version have not been run. The last coverage figure, for the
  release without cold pages, was 673 of 677 lines (``make coverage-migrate``).
