Migration engine
================

The migration engine (``imc_migrate``) lays a page out again when its host writes no longer fit
it. In this release it runs the rewrite-to-hot job for HOT and ZERO pages: the relayout after an
exception overflow and the first nonzero write to a ZERO page. A parked write hands its remaining
lines to the engine, which takes the page's hold, rebuilds the whole page in a 4 KB buffer with
the parked data merged, writes it to a new chunk in the layout the chooser picks, and commits the
new entry. The parked writes then complete with the job and are never replayed. There are two
buffers, so two jobs run at once, each on its own page.

Promotion of COLD pages, demotion, the access bits and the epoch scanner come later. The job
engine is built so that they fit in. The page load already dispatches on the entry type it finds
under the hold, and the completion step walks a list of attached requests that will also hold
reads.

Modules
-------

================================ ===============================================================
Module                           Job
================================ ===============================================================
``imc_migrate``                  Queue, two job engines, arbiters of the shared ports, routing
                                 of answers, counters
``imc_migrate_pkg``              Park record, layout record, failure causes, helpers
``imc_migrate_queue``            Park register, eight-entry job table, park lists, job start
``imc_migrate_job``              Sequencer of one buffer, the buffer RAM and its port muxes,
                                 the shared line encoder
``imc_migrate_load``             Page load: zero fill, slot reads, in-place decode, exceptions
``imc_migrate_merge``            Walk of the park list, write buffer reads, masked merge
``imc_migrate_choose``           First encoding pass and the layout chooser
``imc_migrate_write``            Second encoding pass, beat packing, AW and W, B counting
``imc_migrate_arb``              Round-robin arbiter that keeps an untaken grant
================================ ===============================================================

The line codec (``imc_hot_enc`` and ``imc_hot_dec``) is shared with the hot codec and is
instantiated here, once of each per buffer.

Queue
-----

A park from the ingress is first registered. In the next cycle it is compared with the job table
(eight entries, by HPN). If an entry for the same page exists whose job has not yet had its hold
granted, the park joins that entry. Otherwise it takes a free entry. When the table is full and the
park does not join an entry, ``o_park_ready`` stays low, so a park is never dropped. A page
therefore has at most one open entry, and a park that arrives after the grant starts a new job
for the page, which waits for the first job's hold to be released.

Parks are kept in a table indexed by tracker tag (96 records of tenant, direction, line range,
write buffer index and the tag of the next park). Each job entry holds the head and tail of its
list, so parks are merged in the order they arrived.

An entry starts when a buffer is idle and ``i_pause`` is low. The start goes round robin over the
tenants that have a waiting entry, and within a tenant to its oldest entry. The entry stays in the
table until its job has released the hold and sent its last completion. ``o_idle`` is high when
both buffers are idle and, unless ``i_pause`` is high, the table and the park register are empty.
A flush raises the pause and then waits for ``o_idle``, and a queued job cannot start while paused,
so only the running jobs are waited for.

Job steps
---------

=========== ========================================================================================
Step        What happens
=========== ========================================================================================
Hold        Request the hold (``o_hold_req``, job = buffer index) and wait for ``i_hold_granted``.
Lookup      Read the entry again under the hold (``o_lookup``, ``noalloc`` = 0) and keep it.
Load        Fill the buffer with zeros for a ZERO page, or read and decode the chunk of a HOT
            page (see below). A COLD page cannot occur in this release, and the job fails.
Merge       Read every line of every attached write from the write buffer and merge it by its
            byte mask into its row.
Choose      Encode the 64 rows once and pick the layout.
Reserve     Tell the allocator N, the bytes the job will allocate (the new chunk's size, 0 for a
            page that becomes ZERO). The allocator turns it into the frame growth it reserves.
Allocate    Allocate the new chunk for the job's tenant and the chosen class. Skipped for ZERO.
Write       Encode the rows again, write the slots and then the exception lines, and wait for
            every B. Skipped for ZERO.
Commit      Write the whole new entry (``UPD_WRITE_ENTRY``, tag = buffer index) and wait for the
            answer. The page owns the new chunk from here on.
Free        Free the old chunk, if the page was HOT.
End         End the reservation, pulse ``o_hold_release`` and complete every attached write with
            OKAY and ``replay`` = 0.
=========== ========================================================================================

After the last completion the job waits until ``i_hold_granted`` has fallen before the buffer
takes its next job, so a new hold request from the same buffer always follows the release.

The buffers
-----------

Each buffer is a 64 x 512 ``imc_ram_1r1w`` with one read and one write per cycle. Row *i* holds
line *i* of the page once the load has finished.

A HOT page is loaded in three passes. The slot area (S beats of 64 B) is read into the top S rows,
then decoded upwards in place. Line *i* is read from row ``64 - S + i * S / 64`` and its decoded
value is written to row *i*. That source row is never below *i*, so no row is overwritten before it
has been read. For example, with S = 16, line 50 is read from row 60 and written to row 50, and
row 50 (the slot beat of lines 8 to 11) was read long before. Lines whose zero bit is set get
zeros. The exception lines are read last, one beat each, straight into their own rows. An exception
whose line has its zero bit set is not read, because the zero bit wins.

The merge reads the old row and writes the merged one two cycles after the write buffer answers.
When two answers for the same line follow each other, the second read would return the row from
before the first write, so the merged value of the previous cycle is forwarded instead.

Layout and write-out
--------------------

The first encoding pass counts the nonzero lines and the lines that do not fit 16 B or 32 B
slots, and keeps the first eight of each group as the exception list of that slot size. The chooser
then applies the rule of the interface specification: the valid slot size with the smallest chunk
class wins, ties going to the smaller slot, and a page without a nonzero line becomes ZERO and is
committed as the all-zero entry.

The second pass reads the rows in order and packs the encoded slots into 64 B beats (four 16 B or
two 32 B slots per beat). A slot is written with its strobes only if its line is stored there, so
the slots of zero lines and of exception lines are left alone. The exception lines follow raw, in
ascending line order. The chunk is written from its start in bursts of at most 16 beats. Beats
wait in a four-entry queue, and a row is read only when the queue has room for the beat it
completes. An AW is raised once the queue holds the burst's first beats (all of them, up to four),
and only after the last burst's beats have all been sent. The remaining beats of the burst then
depend on nothing but ``i_mem_wdata_ready``.

Memory traffic
--------------

Every request has class ``CLASS_MIGR``, ``bg`` = 1, the job's tenant and at most 16 beats. The
context carries the buffer index in its top bit and, for reads, the row of the first beat in its
low six bits. A read lands directly in the buffer, so there is always room for all its beats.
Each buffer keeps a single read stream and a single write stream. The two buffers share the write
channel burst by burst, because the memory port takes W beats in AW order.

The DRAM ordering rule holds as follows. The commit is sent only after every write of the job has
its B. The old chunk is freed only after the commit, and all reads of it ended during the load.
A new chunk that is given up is freed only after every B of the job.

Failures
--------

A job fails on an error response (lookup answer with ``err``, an R beat or B that is not OKAY, a
commit answer with ``err``), on a decode fault in a stored slot, on a refused reservation and on an
allocation with ``ok`` = 0. It always waits for its outstanding reads and B responses first. It
then frees the new chunk if it took one, ends the reservation if it had one, leaves the entry as
it was, releases the hold and completes every attached write with SLVERR.

================================ ============== ========================= =========
Cause                            ``o_mig_err``  Counter per SLVERR        Entry
================================ ============== ========================= =========
Error response or decode fault   one pulse      ``o_cnt_err_memory[t]``   unchanged
Reservation refused, no space    none           ``o_cnt_err_space[t]``    unchanged
COLD page under the hold         none           none                      unchanged
================================ ============== ========================= =========

``o_cnt_relayouts[t]`` counts each committed job once. A write that gets SLVERR may have changed
the lines it wrote before it parked, as the interface specification states, and its parked lines
keep their old data.

A COLD page cannot be found under the hold before demotion exists. An assertion checks this, and
the job answers its parks with SLVERR and ``replay`` = 0 if it ever happens. Parked reads are not
expected in this release either (they come with cold pages), so the read buffer port is tied off
and an assertion checks that every park is a write or names a COLD page.

Epoch scanner
-------------

The epoch scanner (``imc_migrate_scan``, with the access bits in ``imc_migrate_access``) finds
the pages to demote. The ingress marks the 256 KB region of every request that passes the
partition check. At each epoch the scanner walks the access bits of the enabled partitions, and
for every region whose bit stayed clear it looks up each page and queues the HOT ones for
demotion, within each tenant's tokens. The rules it follows are those of the interface
specification (Access bits and epochs).

=================== ===== ====================================================================
Port                Dir   Use
=================== ===== ====================================================================
i_mark_valid,       in    One mark per accepted request in its partition, up to one per cycle,
i_mark_hpn                never stalled
i_epoch_cycles      in    EPOCH_CYCLES
i_epoch_cmd         in    CTRL.EPOCH, one cycle
i_bits_unknown      in    One cycle at the start of INIT or RESTORE: the next scan only clears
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
o_idle              out   No lookup pending or in flight and, unless paused, no scan running
o_lookup            out   Lookups with ``job`` = ``LOOKUP_ID_SCAN`` and ``noalloc`` = 1
i_entry             in    Their answers, one per lookup
o_demote            out   Demotions, tenant and HPN, held until taken
=================== ===== ====================================================================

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

Pipeline
~~~~~~~~

=========== ===========================================================================================
Stage       What happens
=========== ===========================================================================================
Timer       A 32-bit counter of the unpaused cycles against EPOCH_CYCLES minus 1, registered. An
            expiry or the command starts an epoch, unless a scan is busy or the jobs are paused,
            in which case it is skipped.
Walk        A word pointer that steps by one while it lies in an enabled partition's words, each
            word going to a read register, and jumps to the next partition's first word in a
            cycle of its own. One read per cycle while fewer than four words wait.
Words       The words read wait in a four-entry FIFO. At its head each word is masked per tenant
            with the regions of its partition, and only tenants with tokens left keep theirs.
            The clear regions go to the region stage, or the word is dropped at once.
Regions     A 64-bit mask per tenant, taken lowest region first. A region is started only while
            its tenant still has tokens and the jobs are not paused.
Pages       Pages 0 to 63 of the region, one per cycle. A page in an enabled partition whose
            tenant has a token is loaded into the lookup register, and the others are skipped.
Lookup      One lookup in flight. A HOT answer without ``err`` takes a token and fills the demote
            register. An answer with ``err`` or of another type queues nothing.
=========== ===========================================================================================

The answers carry the lookup's id but no HPN, and the scanner has one id, so only one lookup is
in flight and the next one is loaded once the answer is in and the demote register is free. A
word without a clear region therefore takes one cycle, and a page looked up takes the round trip
of its lookup plus about two cycles. Pages of tenants without tokens are not looked up, so once
every tenant is out of tokens the rest of the scan only clears, at one word per cycle.

The scan ends when the walk has passed the last word, the FIFO and the region and page stages
are empty, and no lookup or demotion is left. That is the end of ``o_scan_busy``.

Verification of the scanner
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_scan`` (``make test-scan``, seeds 1 to 4 in the simulator and in Verilator, and seed 5 in
the simulator from a random start state of the unit) drives marks, epochs, pause and the
configuration, and models the translation cache with random latencies (a fifth of the answers
after 60 to 90 cycles), errors on chosen pages and random ready on both ports. Page types come
from a hash of the HPN. Its model of the access bits knows, for each region, whether a mark made
before a scan must be seen by it, and treats a mark made during a scan, or in the four cycles
before its start, as seen by that scan or the next one. A mark in a region that the scan looked up must be seen by the next scan, and so must a
mark in the last busy cycle. At the end of each scan it checks every demotion against the model
(page HOT and without error, in its tenant's partition, region not marked, ascending order, no more
than the tokens, and every page of a clear region queued while tokens were left), and that
TOKENS_LEFT fell by the demotions queued. Every cycle it checks the epoch events against the busy
and pause inputs, the timer period in unpaused cycles, the token refill, and that no lookup is
raised while paused or outside a scan.

================== ===========================================================================
Test               What it checks
================== ===========================================================================
basic              Partitions with edges inside regions, two tenants sharing a region, one
                   spanning two words and one at the top of host space, marks between scans
only_clear         The first scan after ``i_bits_unknown`` makes no lookup and clears the bits
tokens             Tokens of 3, 1, 0 and 5 run out, TOKENS_LEFT reaches 0
marks_every_cycle  Design review finding 12: one region marked in every cycle of a scan is
                   not demoted by the next scan, the regions of its word are, and the scan
                   after that demotes it
mark_offsets       One mark at each of 12 offsets from the epoch start on a one-word scan
skip               Epoch commands and a 150-cycle timer during a long scan are skipped and the
                   tokens are not refilled
timer              A 2,500-cycle timer with a pause in between and a command while paused
pause              Pause in mid-scan: idle, no lookup raised, a command skipped, then the scan
                   goes on; a command while paused and no scan busy is skipped
errors             30 % of the answers with ``err``
backpressure       Lookup ready 15 %, demote ready 10 %, slow answers
reset              Reset in mid-scan, then a mark in the first cycle after it, which the next
                   scan must see
random             Six rounds of random partitions, tokens, marks in every phase, timer and
                   commands
================== ===========================================================================

As a one-off check that no make target repeats, these deliberate test bugs were each applied to
a copy of the unit in the build folder, and the testbench caught every one: the fold of a mark
into the read left out, the stale flag left set by a folded mark, a refill on a skipped epoch, the
first scan after ``i_bits_unknown`` not clearing only, errors ignored, tokens ignored, an epoch
started while paused, the pause ignored by the page stage, the stale flags reset to 0, the last
page of a region skipped, the partition limit taken as inclusive, the region mask of a word that
is not the partition's last, and the walk restarting at the partition's first word. Two faults
were not caught and cannot be seen at the ports: a region started while paused (the page stage
holds anyway) and words read while paused (a mark during a scan may count in either scan).

Synthesis of the scanner
~~~~~~~~~~~~~~~~~~~~~~~~

``make synth SYNTH_TOP=imc_migrate_scan SYNTH_TOP_LIST=rtl/imc_migrate.f`` builds the scanner
alone at the ASAP7 slow corner with the block's constraints. The last run gave:

=============================== ==========================================
Figure                          Value
=============================== ==========================================
Cells                           25,378
Registers                       5,242 (4,096 of them stale flags)
Macros                          32 register files of 128 x 64
Worst setup slack, 3,125 ps     +455.4 ps with wire loads, +787.9 ps without
=============================== ==========================================

The worst paths run from the read word register into the stale flag select and the write mask.

``make coverage-scan`` runs seeds 1 to 4 in Verilator with line coverage. The last run covered
all 214 lines and all 100 branch points of ``imc_migrate_scan`` and ``imc_migrate_access``.
The scanner is not yet instantiated by ``imc_migrate``, so it has run at unit level only.

Verification
------------

``tb_migrate`` (``make test-migrate``) runs the engine against models of the ingress side (parks,
holds granted in request order, the write buffer answering in order with random latency, and
completions), the translation cache (entries by HPN), the allocator (bump allocation, usage and
quota reservations) and a DRAM that reorders bursts, delays B responses and injects errors. Every
neighbour applies random backpressure. The testbench has its own line encoder, decoder and
chooser, written from the interface specification. After each test it decodes the page from the
DRAM image through the committed entry, compares it with the expected content, compares the entry
with its own chooser's, checks that slots of zero and exception lines were not written and that
every chunk belongs to exactly one page.

=================== ===============================================================================
Test                What it checks
=================== ===============================================================================
relayout            HOT page with S = 16 and its exceptions full, one exception line with its zero
                    bit set, a parked write of two lines (one partly masked) gives S = 32
tie                 S = 16 with eight exceptions and S = 32 both need 2 KB, S = 16 is chosen
zero page           First nonzero write to a ZERO page gives S = 0 with three exceptions
becomes zero        Zeros written over the only nonzero lines give the all-zero entry, old chunk freed
merge               Two overlapping parks on one page while the hold waits share one job, later wins
both buffers        Two jobs hold their pages at the same time
quota, no space     Refused reservation and failed allocation give SLVERR, entry and chunks unchanged
decode fault        A stored 16 B slot with header 0x07 fails the job like an error response
error 0 to 7        Error on the lookup, a load read, a write and the commit, with fast and slow
                    neighbours: SLVERR, ``o_mig_err``, memory counter, new chunk freed
start order         Jobs start round robin over tenants and oldest first within a tenant
pause               No hold is requested while ``i_pause`` is high, ``o_idle`` is high with only a
                    queued job, and the job runs afterwards
queue full          Twelve pages while no hold is granted: parks wait at the port, all complete
random              60 random parks over 16 pages of four tenants, both buffers busy
reset               Reset during a page load and during a write-out, then a park in the first cycle
                    after reset
=================== ===============================================================================

The testbench also checks that every request holds its valid and payload until taken, that no
handshake signal is asserted during reset, that no request is longer than 16 beats or lacks the
migration class and background flag, that the commit finds no write of its job in flight, and that
a free finds no access to its chunk in flight.

``make test-migrate`` runs seeds 1 to 4 in the simulator, one more from a random initial state of
the unit, and seeds 1 to 4 in Verilator from random initial values. All passed when this document
was written. As a one-off check that no make target repeats, eleven deliberate test bugs were
each applied to a copy of the unit in the build folder (never to the project's files), and the
testbench caught every one: no forwarding in the merge, the tie going to the larger slot, no
wait for B before the commit, zero lines not zeroed in the load, OKAY on a failed job, a park
joining a job after its grant, exceptions read over zero lines, a dropped free, a wrong slot row
in the decode, strobes on unstored slots and decode faults ignored.

Coverage
~~~~~~~~

``make coverage-migrate`` runs seeds 1 to 4 in Verilator with line coverage and sums the points
of rtl/migrate. The last run covered 673 of 677 lines and 1,033 of 1,090 branch points. The four
lines missed are the COLD branch of the lookup and the default state of the job sequencer. Most
of the branch points missed lie in the job sequencer's failure and wait branches.

Synthesis
~~~~~~~~~

``make synth-unit UNIT=migrate`` (from the synthesis include of tools/) builds the unit alone at
the ASAP7 slow corner with the block's constraints. The last run gave:

=============================== ==========================================
Figure                          Value
=============================== ==========================================
Cells                           76,414
Registers                       21,209
Macros                          16 register files of 64 x 64 (two buffers)
Worst setup slack, 3,125 ps     6.0 ps, no failing endpoint
=============================== ==========================================

The worst paths run through the first stage of the line encoder (the 64-bit word deltas). The
encoder's input is registered in each buffer, because the buffer's read data and those
subtracts did not fit one cycle together (-99.6 ps in the run before that register was added).

Not covered yet
~~~~~~~~~~~~~~~

* The COLD path, parked reads and the read buffer port, which come with promotion.
* The unit has not been placed and routed, and no hold or fast-corner timing was run.
* The write channel drops its valid between bursts while the next burst's first beats are
  encoded. By the memory port's deficit rule the job's tenant can lose a positive deficit there.
  The effect on the tenant shares has not been measured.
