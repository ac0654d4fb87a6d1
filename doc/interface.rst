Sunstone-IMC interface specification
====================================

Sunstone-IMC is an inline memory compression controller for a CXL Type-3 memory expander. Four
tenants reach it through their own AXI4 slave ports. Every access names a 4 KB host page, which we
translate through a mapping table in DRAM to a compressed layout, and reach DRAM through one AXI4
master. This document says what is seen at the ports, in the registers and in DRAM, fully enough to
build a reference model and a DRAM image checker from it. The microarchitecture is described in
``architecture.rst``.

There is one clock (320 MHz in the reference flow) and one synchronous active-low reset,
``i_rst_n``.

Ports
-----

Host ports
~~~~~~~~~~

Each signal below is a packed array with one element per tenant. Port *t* belongs to tenant *t*.
Signals not listed (AxCACHE, AxPROT, AxQOS, AxREGION, user fields) do not exist on the block and
are assumed to be don't-care by the masters.

================ ===== ======= ==============================================
Signal           Dir   Width   Notes
================ ===== ======= ==============================================
i_s_awvalid      in    1
o_s_awready      out   1       Never asserted during reset
i_s_awid         in    8
i_s_awaddr       in    40      Byte address
i_s_awlen        in    8       Beats minus one
i_s_awsize       in    3       1 to 64 bytes per beat
i_s_awburst      in    2       INCR and WRAP served, FIXED answered SLVERR
i_s_awlock       in    1       Exclusive access, answered OKAY
i_s_wvalid       in    1
o_s_wready       out   1
i_s_wdata        in    512
i_s_wstrb        in    64
i_s_wlast        in    1
o_s_bvalid       out   1
i_s_bready       in    1
o_s_bid          out   8
o_s_bresp        out   2       OKAY or SLVERR
i_s_arvalid      in    1
o_s_arready      out   1       Never asserted during reset
i_s_arid         in    8
i_s_araddr       in    40
i_s_arlen        in    8
i_s_arsize       in    3
i_s_arburst      in    2
i_s_arlock       in    1
o_s_rvalid       out   1
i_s_rready       in    1
o_s_rid          out   8
o_s_rdata        out   512
o_s_rresp        out   2       OKAY or SLVERR, the same on every beat of a burst
o_s_rlast        out   1
================ ===== ======= ==============================================

Memory port
~~~~~~~~~~~

=============== ===== ======= ===================================================
Signal          Dir   Width   Notes
=============== ===== ======= ===================================================
o_m_awvalid     out   1
i_m_awready     in    1
o_m_awid        out   6       Write slot index (0 to 31)
o_m_awaddr      out   35      DRAM byte address, 64 B aligned
o_m_awlen       out   8       At most 15
o_m_awsize      out   3       Always 6 (64 B)
o_m_awburst     out   2       Always INCR
o_m_awuser      out   5       ``{class[1:0], background, tenant[1:0]}``
o_m_wvalid      out   1
i_m_wready      in    1
o_m_wdata       out   512
o_m_wstrb       out   64
o_m_wlast       out   1
i_m_bvalid      in    1
o_m_bready      out   1       0 during reset and in the first cycle after it, then 1
i_m_bid         in    6
i_m_bresp       in    2       SLVERR or DECERR is an error response
o_m_arvalid     out   1
i_m_arready     in    1
o_m_arid        out   6       Read slot index (0 to 63)
o_m_araddr      out   35
o_m_arlen       out   8       At most 15
o_m_arsize      out   3       Always 6
o_m_arburst     out   2       Always INCR
o_m_aruser      out   5       As AWUSER
i_m_rvalid      in    1
o_m_rready      out   1       0 during reset and in the first cycle after it, then 1
i_m_rid         in    6
i_m_rdata       in    512
i_m_rresp       in    2
i_m_rlast       in    1
=============== ===== ======= ===================================================

The class field is 0 for metadata (mapping entries, allocator lists and records), 1 for
migration data and 2 for tenant data. The background bit is set on every request caused by a
migration job, including the metadata it needs. The tenant field names the tenant whose request,
miss or job caused the access, so shares can be measured at the port. Write data follows AW order
and is never interleaved. The DRAM controller may reorder freely across IDs.

APB and interrupt
~~~~~~~~~~~~~~~~~

========== ===== ======= ==========================================
Signal     Dir   Width   Notes
========== ===== ======= ==========================================
i_psel     in    1
i_penable  in    1
i_pwrite   in    1
i_paddr    in    16      Byte address
i_pwdata   in    32
o_prdata   out   32
o_pready   out   1       Low in reset, otherwise 1 (no wait states)
o_pslverr  out   1       Unmapped address, or setup phase in reset
o_irq      out   1       Level, ``|(IRQ_STATUS & IRQ_ENABLE)``
========== ===== ======= ==========================================

Host address space
------------------

A host address is 40 bits wide. The host page number (HPN) is bits 35:12 and the line is bits
11:6. Each tenant owns one partition, the HPN range ``[PART_BASE, PART_LIMIT)``. A burst is served
when both its first and its last byte lie in the partition of its port's tenant and no address bit
above bit 35 is set. Otherwise it gets SLVERR on every beat (a read) or in its B (a write), on
that port alone, and nothing else happens. Partitions of different tenants must not overlap;
software keeps them apart, and the block does not check it.

An AXI burst never crosses a 4 KB boundary, so every burst lies in one page. A request covers the
lines its beats touch. For a WRAP burst that wraps, that is the whole wrap container.

Burst handling:

* INCR and WRAP bursts of any legal length and size are served. Narrow beats use the strobes and
  byte lanes of the AXI specification.
* An exclusive access (AxLOCK = 1) is performed as a normal access and answered OKAY, never
  EXOKAY, so the master sees the exclusive fail.
* A request that gets SLVERR touches nothing, and its read beats carry zero data. The causes
  are checked in this order, and each has its own counter: a disabled tenant (ERR_DISABLED), a
  burst the block does not serve (ERR_BURST: FIXED, AxSIZE above 6, an INCR burst that leaves
  its 4 KB page, a WRAP burst whose length is not 2, 4, 8 or 16 or whose address is not aligned
  to its size), then the partition (ERR_PARTITION). A disabled tenant's port still accepts
  every transaction. HOST_RD and HOST_WR count every request, SLVERR ones included.

Mapping table
-------------

DRAM holds one 32-byte mapping entry per HPN at ``MAP_BASE * 4096 + 32 * HPN``. A 64-byte DRAM
beat holds the entries of an even HPN (bytes 0 to 31) and the next odd one. Fields are
little-endian: byte *k* of a beat is bits ``8k+7:8k``.

Common fields
~~~~~~~~~~~~~

========== ================================================================
Bits       Field
========== ================================================================
1:0        Type: 0 ZERO, 1 HOT, 2 COLD (3 is never written)
3:2        Owner tenant
7:4        Zero
71:8       Zero bitmap, bit ``8 + i`` for line *i*; a set bit means the line
           reads as zeros and no stored byte for it is read
231:72     Layout, below
255:232    Zero
========== ================================================================

A ZERO entry is all zeros, so an all-zero entry means an all-zero page with no storage, and
initialization only needs to clear the table.

HOT layout
~~~~~~~~~~

================= ==========================================================
Bits              Field
================= ==========================================================
100:72            Chunk pointer in 64 B units (byte address = pointer * 64)
103:101           Chunk class *c*; the chunk has ``64 << c`` bytes (c = 0 to 6)
105:104           Slot size code: 0 for 0 B, 1 for 16 B, 2 for 32 B, 3 for 64 B
109:106           Exception capacity (0 to 8)
113:110           Exception count (0 to capacity)
119+6k:114+6k     Line held by exception *k*, for k below the count; 0 otherwise
231:162           Zero
================= ==========================================================

COLD layout
~~~~~~~~~~~

Block *b* (0 to 3) holds lines ``16b`` to ``16b + 15``.

================= ==========================================================
Bits              Field
================= ==========================================================
100+40b:72+40b    Chunk pointer of block *b* in 64 B units
111+40b:101+40b   Length: 0 for an all-zero block with no chunk, 1 to 512 for an
                  LZ4 block stream of that many bytes, 1024 for a raw block
================= ==========================================================

A cold block's chunk is the smallest of 64, 128, 256, 512 and 1,024 bytes that holds its length.
The stream is in the LZ4 block format with no frame, and decodes to exactly 1,024 bytes.

Hot pages
---------

With slot size *S*, line *i*'s slot is at chunk offset ``i * S``. Exception *k* is at chunk
offset ``64 * S + 64 * k`` and holds the line named by the entry raw. Line *i* of a HOT page reads
as follows:

#. If its zero bit is set, it is 64 zero bytes.
#. Otherwise, if an exception below the count names it, it is the 64 bytes of that exception.
#. Otherwise, with S = 64 it is the slot as stored, and with S = 16 or 32 it is the decoded slot.

A nonzero line that is neither an exception nor fits its slot cannot occur, and S = 0 stores
only exceptions.

Line encoding
~~~~~~~~~~~~~

A line is read as eight 64-bit words W0 to W7 (word *j* is bytes ``8j`` to ``8j + 7``) or as
sixteen 32-bit words V0 to V15. An encoded slot starts with a header byte and the body follows from
byte 1. Bytes after the encoded size up to S are zero. Multi-byte fields (W0, V0 and the 2- and
3-byte deltas) are little-endian, and the deltas are sign-extended (``sext``). The sums wrap at
the word width.

======= ====== ============================================================= =====
Header  Name   Body                                                          Size
======= ====== ============================================================= =====
0x01    REP8   W0; every word equals W0                                      9
0x02    B8D1   W0, then one byte d\ :sub:`j` for j = 1 to 7, with
               W\ :sub:`j` = W0 + sext(d\ :sub:`j`)                           16
0x03    B4D1   V0, then one byte d\ :sub:`j` for j = 1 to 15, with
               V\ :sub:`j` = V0 + sext(d\ :sub:`j`)                           20
0x04    B8D2   W0, then two bytes d\ :sub:`j` for j = 1 to 7                  23
0x05    B8D3   W0, then three bytes d\ :sub:`j` for j = 1 to 7                30
======= ====== ============================================================= =====

The encoder takes the first of REP8, B8D1, B4D1, B8D2 and B8D3 that holds, which is also the
smallest. A line fits a 16 B slot if REP8 or B8D1 holds, and a 32 B slot if any of the five holds.
A 64 B slot holds the line raw with no header. A 16 B slot being decoded with a header other than
0x01 or 0x02, or a 32 B slot with a header outside 0x01 to 0x05, is a decode fault, and the read
returns SLVERR.

For example, the line of eight words 0x1000, 0x1008, ..., 0x1038 encodes as B8D1: header 0x02, the
eight bytes of 0x1000, then 0x08, 0x10, ..., 0x38. It fits a 16 B slot exactly.

Writes to a hot page
~~~~~~~~~~~~~~~~~~~~

A write first merges its strobes with the old line. Then, for each line *i* it covers:

#. A line that is all zero sets zero bit *i* and writes nothing. An exception the line holds stays
   claimed by it.
#. Otherwise zero bit *i* is cleared. A line that holds an exception is written raw there. A line
   that fits S is written into its slot, S bytes with strobes. Any other line claims the next
   exception (index = count, count + 1) and is written raw there.
#. When no exception is free, the page overflows. The write parks, and a rewrite job lays the page
   out again with the written data merged.

A line keeps its exception until the next relayout.

Layout chooser
~~~~~~~~~~~~~~

A rewrite job (relayout after an overflow, first nonzero write to a ZERO page, and promotion of a
cold page) chooses the layout from all 64 lines of the new page content. Let N be the lines that
are not all zero. For each S of 0, 16, 32 and 64, E(S) is the number of lines of N that do not fit
S (all of N for S = 0, none for S = 64). S is valid if E(S) is at most 8. It needs
``64 * S + 64 * E(S)`` bytes, and its chunk class is the smallest *c* with ``64 << c`` at least
that. The chooser takes the valid S with the smallest class, and ties go to the smaller S. The
exception capacity is ``min(8, ((64 << c) - 64 * S) / 64)``, and the exceptions hold the lines
that do not fit in ascending line order. Zero lines get their zero bit set. If N is empty, the page
becomes ZERO and holds no chunk.

Two examples: a page whose 64 lines all encode as REP8 gets S = 16 in a 1 KB chunk with no
exception capacity. A page with four nonzero lines gets S = 0 and a 256 B chunk with capacity 4.

Cold pages
----------

A COLD page is stored as four LZ4 blocks, one per 1 KB of the page, as the COLD layout above
describes. Its zero bits mark the all-zero lines, and the blocks hold those lines as zeros too.
Cold data is never read or written in place. Every host request that finds its page COLD parks,
and the page is promoted by a rewrite job under the page's hold:

#. The job reads the entry again under the hold. If the page is no longer COLD it acts on the
   type it finds, as every rewrite job does.
#. It reads the stored blocks and decompresses them into its buffer. A block of length 0 gives
   1,024 zero bytes, a block of length 1,024 is copied raw, and any other length is decoded as an
   LZ4 block stream, which must decode to exactly 1,024 bytes.
#. Every parked read is answered from the buffer as soon as the lines it covers are there, with
   OKAY, and counts every line it covers in COLD_LINE_RD, zero bit set or not.
#. The parked writes are merged in acceptance order, and the job chooses the hot layout from the
   merged page, reserves quota, allocates, writes, and commits the HOT (or ZERO) entry after every
   write has its B. The cold chunks are freed after the commit. PROMOTIONS counts the commit.

A promotion that the quota refuses, or that finds no free space, is skipped. The page stays COLD
with its entry and chunks as they were, the parked reads are still answered from the buffer with
OKAY, and every parked write completes with SLVERR and keeps its old data, because a write on a
COLD page writes nothing before it parks. PROMO_SKIPPED counts the skipped promotion, and
QUOTA_REFUSALS or ERR_SPACE count as for any rewrite.

A stored block that does not decode to exactly 1,024 bytes, or has a length outside 0 to 512 and
1,024, is a malformed block. It fails the job like an error response.

Demotion
~~~~~~~~

The scanner (below) queues demotions of HOT pages. A demotion of a page that already has a
queued or running job is dropped, and a request that parks on a page whose demotion has not
started yet turns that demotion into the page's rewrite. At most one demotion runs at a time,
so a rewrite never waits for more than one demotion. A demotion job takes the hold and reads
the entry again. It goes on only if the page is still HOT and is owned by the tenant it was
queued for, and otherwise ends with nothing changed. It reads and decodes the page and
compresses each block:

* a block of 16 all-zero lines is stored as length 0 with no chunk and a chunk pointer of 0;
* a block whose LZ4 stream is at most 512 bytes is stored as that stream, in the smallest chunk of
  64 B to 1 KB that holds it;
* any other block is stored raw, as 1,024 bytes in a 1 KB chunk.

The zero bits of the COLD entry are those of the page's all-zero lines. The demotion gives up
and leaves the page HOT if the chunks of the four blocks together are not smaller than the hot
chunk, or if a request on the page stops it (see the stop window below). Otherwise it allocates
the block chunks, writes them, commits the COLD entry after every write has its B, frees the hot
chunk, and counts DEMOTIONS. A demotion never needs quota, because it always frees more than it
takes (it reserves 0 bytes, which is always granted), and it never allocates before its size
check has passed. Its allocations are charged when they are made and its free when it is
applied, so between the two the tenant's USAGE can exceed QUOTA by the frames the demotion
carved. A rewrite of the same tenant that reserves in that window is checked against the raised
charge and may be refused, although it would fit after the demotion's free. An allocation that
finds no space also makes the demotion give up. Every demotion that gives up, and every one that
finds the page no longer HOT or owned by another tenant, counts once in DEMO_ABANDONED and leaves
the entry and chunks as they were. A demotion that the queue drops, or that a park turns into the
page's rewrite, counts in neither DEMOTIONS nor DEMO_ABANDONED.

**Stop window.** A request on the page stops the demotion if it is outstanding at any time in
the demotion's stop window. A request is outstanding from its AR or AW handshake until it has
finished its access (a read once its data has been read, a write once its data has been
written). A write whose W data has not all arrived is outstanding, although it never delays the
grant. The window opens when the hold is granted. For a demotion that writes at least one block
chunk it closes in the cycle of the last B handshake of its chunk writes at the memory port
(``i_m_bvalid`` and ``o_m_bready`` high), which is the normal case.

A demotion whose four blocks are all zero writes no chunk. Its window surely covers every request
whose handshake is no later than the last R beat that its load reads from the hot chunk. A
request whose handshake falls after that beat and before the commit may stop it or not, so the
outcome is free there, and either outcome below keeps the data right.

The hold is granted only once no request on the page is ACTIVE, and every request that arrives
later waits for the hold, so a request on the page is outstanding in the window exactly when its
handshake is no later than the closing cycle and its access had not finished when the hold was
granted. The outcomes are:

============================================= ==============================================
Request                                       Outcome
============================================= ==============================================
Access finished before the hold was granted   It is ordered before the demotion, whose COLD
                                              page holds its data.
Outstanding in the window                     The demotion gives up and counts
                                              DEMO_ABANDONED. The page stays HOT, and the
                                              request runs on it after the hold is released.
                                              Nothing is promoted.
Handshake after the closing cycle             The demotion commits COLD and counts DEMOTIONS.
                                              The request waits for the hold, finds the page
                                              COLD, parks and is served by the promotion, with
                                              the promotion's outcomes (Cold pages). A read is
                                              answered OKAY with the same data, also when the
                                              promotion is skipped. A write completes OKAY if
                                              the promotion commits, and SLVERR with its old
                                              data kept if the promotion is skipped for quota
                                              or space.
============================================= ==============================================

A testbench can aim at both edges. For the closing edge it holds back the B of the demotion's
last chunk write and presents the request with its handshake in the cycle of that B (the
demotion gives up) or in the cycle after it (the demotion commits). The grant is not seen at the
ports. Note that a request made before the scan reads its region's bits marks the region, so
the scan demotes nothing there. For the opening edge the testbench therefore uses a page whose
entry is not cached and presents the request after the scanner's read of that entry (a
background metadata read of the entry's address). A request whose access has not finished by
the demotion's first read of the hot chunk was outstanding at the grant and stops the demotion.
A write whose W data is held back until after that read is such a request. A demotion that
neither reads nor writes a chunk (slot size 0 and every line's zero bit set) has no edge at the
ports. A request accepted while it holds the page may fall on either side of it. A read sees the
same data either way, and a write that falls after it has the promotion's outcome.

Access bits and epochs
~~~~~~~~~~~~~~~~~~~~~~

Host space is divided into regions of 256 KB (64 pages, HPN bits 23:6). Each region has two
bits. Its access bit is set by every request that passes the partition check. Its hot bit is set
whenever a page of the region may have become HOT, and it is cleared by a scan that leaves no
HOT page in the region. A region whose hot bit is clear holds no HOT page, apart from pages of
running jobs and queued demotions, so a scan skips it without a lookup. A region wholly inside
one partition that was never written since INIT, or that holds only ZERO and COLD pages,
therefore costs a scan nothing but its share of one bit-word read. A region that a partition
boundary crosses may cost a lookup of its pages in every epoch (see Hot bits below), so software
that wants no such cost aligns its partitions to 256 KB.

An epoch starts when the epoch timer expires (every EPOCH_CYCLES cycles, if that register is not
0) or when software writes CTRL.EPOCH. At the start of an epoch each tenant's token count is set
to its DEMOTE_TOKENS, and the scanner makes one pass for each enabled tenant over the regions
that overlap its partition. It reads each region's two bits and clears the access bit. A region
is a candidate of the pass when its access bit was clear and its hot bit was set. For each
candidate the pass looks up the pages of the region that lie inside the tenant's own partition,
without filling the translation cache with them, and queues a demotion for each HOT page while
the tenant has a token left. A pass starts at the tenant's resume point (below), goes up in HPN
order to the end of the partition, then wraps to the partition's start and goes up to the page
below the resume point, so it comes to every page of the partition once. Up to four lookups are
in flight, and their answers may return in any order, but each tenant's demotions are queued in
ascending HPN order from its resume point, wrapping once, and its tokens are taken in that order.
The passes of different tenants may be interleaved. A lookup is sent only while its tenant has a
token left, so up to three lookups of a tenant may be sent that its tokens no longer cover, and
their answers queue nothing. A lookup that gets an error response queues nothing for its page
and sets STATUS.META_ERR and its interrupt, as any mapping entry fill does. Each queued demotion
takes one token. A tenant whose tokens run out gets no more demotions in this epoch. Tokens left
over are not carried into the next epoch.

**Resume points.** Each tenant has a resume point, the page at which its next pass starts. When a
scan takes a tenant's last token, the resume point becomes the page after the one whose
demotion took that token, or the partition's start if that page is the last of the partition.
In every other scan that makes the tenant's pass, the resume point becomes the partition's
start. So a tenant whose pages keep taking its tokens without being demoted (a demotion that
gives up for size, for example) does not keep its later candidates from being reached, because
its next pass starts after them. A tenant that a scan does not pass over keeps its resume point.
A pass whose resume point lies outside the tenant's partition when the scan starts, because
software has moved the partition, starts at the partition's start. INIT and RESTORE set every
resume point to the start of its partition, and so does reset.

**Hot bits.** A region's hot bit is set when a migration job releases the hold of one of its
pages and the page may be HOT after the job. That is every job end except one that committed a
COLD or ZERO entry, or that found the page COLD or ZERO and left it as it was. So a rewrite that
commits a HOT entry (an overflow relayout, the first nonzero write to a ZERO page or a
promotion) sets it, and so do a demotion that gives up or fails, a rewrite or release that
fails on a HOT page, and a job whose entry lookup got an error response. A demotion that the
queue drops, because its page already has a job, sets the bit in the cycle it is dropped. No
other event makes a page HOT.

The scanner clears a candidate's hot bit when the pass has looked up all 64 pages of the region
in one run, every answer came without an error, and every HOT page was queued for demotion. A
demotion that then gives up, fails or is dropped sets the bit again when it ends. A region
keeps its hot bit when the pass could not look at all of it:

* a partition boundary crosses the region, whether the other side is another tenant's
  partition or lies outside every partition. Each pass looks up only the pages inside its own
  partition, so such a region, once its bit is set, is looked up in every epoch in which its
  access bit is clear;
* the tenant's resume point lies inside the region and is not its first page, so the pass
  looks at the region in two parts, at its start and after the wrap;
* the tenant ran out of tokens before the last HOT page of the region was queued, or before the
  last page was looked up;
* a lookup got an error response. The page's type is not known, so the region stays a
  candidate and is looked up again in the next epoch whose scan finds its access bit clear.

A set of a region whose pass has started cancels the region's clear if it arrives at the scanner
before the cycle in which the clear is written to the hot bits. A set that arrives in that cycle
or later is written after the clear. So a page that becomes HOT in a region while the scan is in
it is either looked up by this scan, or its region stays a candidate for the next one. A set
that is written after the scan has read the region's word counts in the next scan.

The bits and the resume points keep their state through a pause, so a FLUSH in mid-scan stops
the scan before its next lookup, and the scan goes on after RESUME with the same candidates.
Lookups sent before the pause are still answered, and their answers are kept in the scanner and
queue their demotions in pass order as far as the queue takes them. An answer that waits behind
a demotion the queue cannot take (its four demotion entries are full, and no job starts while
paused) is kept until after RESUME. The flush waits only for the lookups that have been sent and
not yet answered. A kept answer never hides a HOT page from the hot bits, because no job starts
while the jobs are paused and a job that was already running sets the bit when it ends, and a
demotion queued from a kept answer reads the entry again under its hold like any other.

An epoch that starts while a scan runs is skipped as below and changes no bit. INIT clears every
hot bit, because every page of the programmed partitions is ZERO afterwards, and RESTORE sets
every hot bit, because the restored mapping table may hold HOT pages anywhere. Both do so by
writing the 4,096 words in ascending order from the cycle in which they start, and a scan reads
a word only after it has been written. No migration job starts during these 4,096 cycles, so the
first job after INIT or RESTORE can wait up to 4,096 cycles for its start, and no set can arrive
in them. A scan that is running when INIT or RESTORE starts clears no hot bit from then on. Reset
leaves the hot bits undefined. After reset every tenant is disabled until INIT or RESTORE, which
writes them before any scan can read them. So after RESTORE the second epoch's scan looks up
every page of every region whose access bit is clear, as far as the tokens allow, and later
scans look up only the regions that still hold HOT pages. A page that was outside every
partition at INIT and is added to one later has whatever entry DRAM held, and its region is not
a candidate until a job on it sets the bit.

**Access bits.** The bits are read and cleared in words of 64 regions (HPN bits 23:12). Every
word is read, and its access bits cleared, once in a scan, also when it holds pages of several
tenants or a resume point, whose pages come at two points of the pass. A word's access bits are
cleared whole, so a region that shares a word with a visited region is cleared too, even when
no enabled partition covers it. A request sets its access bit a few cycles after it takes its
tracker. A request that takes its tracker while a scan runs, or in the 8 cycles before an epoch
starts, counts as an access in that epoch's scan or in the next one, and always in one of them.
So a mark that arrives while the scanner clears the same region is kept, and the region counts
as accessed in the next epoch. Reset clears the access bits. Marks made before an INIT or RESTORE
say nothing about the pages after it, so the first epoch that starts after INIT or RESTORE has
started only clears the access bits and queues nothing. The scanner reads TENANT_EN and the
partitions as it goes, so software changes them only while no scan runs (STATUS.SCAN_BUSY
clear).

The epoch timer counts the cycles in which the jobs are not paused, and it restarts from 0 when
it expires and while EPOCH_CYCLES is 0. A new nonzero value takes effect without restarting the
count, so a value below the count already reached makes the timer expire at once. A CTRL.EPOCH
write in the cycle in which the timer expires starts one epoch, not two. A scan is busy from the
start of its epoch until it has handed its last demotion to the migration jobs.

An epoch that starts while the previous scan is still running, or while the jobs are paused, is
skipped and counted in EPOCH_SKIPPED, and the tokens are not refilled. The running scan goes on
unchanged. EPOCH_COUNT counts the epochs whose scan started. While the jobs are paused the scanner
stops before its next lookup. Lookups already sent are answered and may still queue their
demotions. Scanner lookups, their fill reads and the demotions are background traffic charged to
the tenant that owns the partition. A scanner lookup holds up a migration job's own lookup by at
most one turn of the translation cache's port arbitration, because the jobs' lookups go first and
always find a miss register. A job's fill is taken into the translation cache's job-class read
register before any scanner fill that the register has not taken yet, so it waits for at most
one scanner fill, the one the register already holds. The memory port gives every tenant's
background one grant cycle in every K (4) of that tenant's grant cycles while its background
waits (Memory port document, Background turn), so that scanner fill is granted within the
background bound G\ :sub:`u` of the scanner's tenant *u*, whatever the foreground of *u* does.
The Migration engine document (Epoch scanner) has the mechanism.

**Scan time.** A scan reads one bit-word per cycle, looks up the pages of its candidates at the
rate its four lookups in flight allow, and hands its demotions to the queue, which holds four
demotions while one runs. With V words overlapping enabled partitions, P enabled partitions, L
pages looked up and a lookup round trip of T cycles, the walk and the lookups take about

  V + 4P + 16 + L max(1 / r, T / 4)

cycles, where r (at most 1) is the share of cycles in which the translation cache takes a job
lookup, 1 when it is otherwise idle and at least 1/4 under full load. L is 64 for every candidate
whose pass still has tokens through it, and a pass sends no lookup once its tenant's tokens are
gone. T is about 5 cycles when the entries are cached and about 8 plus the DRAM read latency when
they are not (72 at the memory model's 64 cycles). With H demotions queued by the scan, each
running for D cycles, the queue takes the last of them after about (H - 5) D cycles when H is
above 5. The scan takes about the longer of the two. D is about 1,100 to 1,300 cycles at the
default BG_SHARE of 1,024, an estimate of one demotion's steps that no make target has measured
yet.

The uncached figures assume that the memory port grants each fill read when it is issued, so
BG_SHARE must leave room for the fills besides the demotions' own beats. With four lookups per 72
cycles the fills take about 228 beats in every 4,096 cycles. A demotion moves at most about 140
beats in its D cycles (under 530 in every 4,096 cycles), so the default of 1,024 leaves that
room.

The examples below take four tenants of 16 GiB each (V = 4,096 words, P = 4), r = 1 and 2,000
candidate regions, so the walk term V + 4P + 16 is 4,128 cycles.

* Tokens bound the scan. Every page of the candidates is HOT and DEMOTE_TOKENS is 16 for every
  tenant. Each pass spends its tokens in its first candidate and sends at most 19 lookups, so L
  is at most 76 and H is 64. The walk and the lookups take 4,128 + 95 = 4,223 cycles with cached
  entries and 4,128 + 1,368 = 5,496 cycles without. The demotions take (64 - 5) D = 59 D, which
  is 64,900 to 76,700 cycles, so the scan takes about 65,000 to 77,000 cycles (0.20 to 0.24 ms
  at 320 MHz).
* Lookups bound the scan. The candidates hold 100 HOT pages between them and every tenant has
  tokens for all of its own, so L is 128,000 and H is 100. The demotions take 95 D, which is
  104,500 to 123,500 cycles. The walk and the lookups take 4,128 + 160,000 = 164,128 cycles
  (0.51 ms) with cached entries and 4,128 + 2,304,000 = 2,308,128 cycles (7.2 ms) without, so
  the lookups bound the scan in both cases.

After RESTORE of a table that holds no HOT page, the first scan that looks up pages finds every
region with a clear access bit a candidate, up to 262,144 of them. Its tokens are never taken,
so L is 16,777,216 and H is 0, and it takes about 4,128 + 301,989,888 = 302 million cycles
(0.94 s) without cached entries. EPOCH_CYCLES should be set above the expected scan time,
because epochs that start during a scan are skipped. These figures are computed from the
formulas. ``make measure-scan`` will measure the cycles per scan for the examples above, cached
and not cached, and has not been run.

Errors on migration jobs
~~~~~~~~~~~~~~~~~~~~~~~~

Any error response on a job's traffic (entry read, block or slot read, chunk write, allocator
access, the commit) or a malformed cold block aborts the job before its commit. The job frees what
it allocated, keeps the old entry and chunks, and completes every parked read that has not been
answered yet and every parked write with SLVERR. Reads already answered keep their OKAY. It sets
STATUS.MIG_ERR and its interrupt, and counts the aborted job once in JOB_ERRORS of the job's
tenant. Each SLVERR it returns also counts in ERR_MEMORY.

An allocation refused with an error (``err`` = 1, because an allocator read failed or the
allocator is fenced) is an error response on the job's traffic, and so is a close request answered
with an error (the allocator is fenced with the image flag set, Start-up and restore). The job
aborts as above and counts JOB_ERRORS and ERR_MEMORY, never PROMO_SKIPPED or ERR_SPACE, so a
promotion refused this way is a failed job and not a skipped promotion. A demotion refused this
way also aborts as above instead of giving up, so it counts JOB_ERRORS and not DEMO_ABANDONED. An
allocation refused with ``err`` = 0 is still a lack of space or quota.

DRAM layout
-----------

The regions are placed by registers, in 4 KB units. The defaults are below.

=============== ============== ======= =============================================
Region          Register       Default Contents
=============== ============== ======= =============================================
Mapping table   MAP_BASE       0       16 Mi entries of 32 B, indexed by HPN
Frame records   REC_BASE       0x20000 16 B per 4 KB frame of the data area
Control block   CTRL_BASE      0x28000 Allocator state, written by flush
Data area       DATA_BASE      0x28001 Chunks, up to DATA_LIMIT (exclusive)
=============== ============== ======= =============================================

The allocator's formats (frame records, free chunk headers, control block) are given in
``allocator.rst``, and the register map in ``registers.rst``.

Ordering and concurrency
------------------------

Requests are ordered by acceptance. The acceptance order is the cycle of the AR or AW handshake;
within one cycle port 0 comes before port 1 and so on, and on one port the AW before the AR. A
write takes its place at its AW handshake, even though its data may arrive later.

============================================= ===================================================
Requests that meet                            Outcome
============================================= ===================================================
Same line (or overlapping lines), one a write They take effect in acceptance order. A read
                                              accepted after a write returns the written bytes,
                                              and of two writes the later one's bytes remain.
Same page, disjoint lines                     Independent; they may complete in any order.
Same page, both reads                         Independent.
Same port, direction and ID                   Responses in acceptance order. Read data of two
                                              bursts is never interleaved.
Different IDs or ports                        Responses in any order.
A page under a hold (a rewrite job)           Requests on the page wait until the job commits or
                                              gives up, then run on the new layout. The data
                                              they see is as if they ran in acceptance order.
A write that parks on overflow or a ZERO page Completes with the job. OKAY if the job commits,
                                              SLVERR if it fails (see below).
A write without its W data                    Blocks only later conflicting requests on its own
                                              lines. It never holds off a job on its page.
A request on a COLD page                      Parks and is served by the page's promotion (see
                                              Cold pages). Requests that arrive while the
                                              promotion holds the page wait and then run on the
                                              HOT page.
A request on a page under demotion            In the demotion's stop window the demotion gives
                                              up, and the request runs on the HOT page after
                                              the hold is released. After the window it parks
                                              and has the outcome of the promotion (see
                                              Demotion).
A request on a page under release             It waits for the hold and is ordered before or
                                              after the release as Page release states.
============================================= ===================================================

Trackers and buffers
~~~~~~~~~~~~~~~~~~~~

There are 96 trackers. Each tenant has 16 of its own and may take up to SHARED_TRK_CAP of the 32
shared ones. Each tenant has 64 lines of read buffer and 64 lines of write buffer, reserved when
a request takes its tracker. Each port first takes up to three requests into a small queue of
its own, and its AxREADY goes low once that queue is full, which happens while its requests wait
for a tracker or buffer lines. Another tenant's load never takes a tenant's own trackers or
buffers. Requests of one port take their trackers in handshake order. Requests of different
ports never share a page or an ID chain, so the order between ports has no visible effect.

Errors, space and quota
~~~~~~~~~~~~~~~~~~~~~~~

* An error response from the memory port on a host request's data reaches that request as
  SLVERR. Every line that a write answered SLVERR this way covers is undefined afterwards,
  including bytes the write did not strobe, because its entry update (a cleared zero bit or a
  claimed exception) may have been applied while the data write failed. Lines the write does not
  cover keep their data. On a mapping entry fill or write-back it also sets STATUS.META_ERR and its interrupt,
  and the requests waiting on that entry get SLVERR.
* A rewrite job that sees an error response, or finds no free space (or would exceed the tenant's
  quota), leaves the page and its entry as they were, frees what it took, and completes its
  parked writes with SLVERR. It sets STATUS.MIG_ERR and its interrupt on an error response, and
  counts the SLVERR by cause. A write that completes with SLVERR this way may have changed none,
  some or all of its lines that it wrote before it parked; lines from the overflowing line on keep
  their old data.
* An error response on the allocator's own traffic (free-list headers and frame records) sets
  STATUS.META_ERR and its interrupt. An allocation whose read fails is refused with an error, and
  its job fails as on any error response (Errors on migration jobs).
* An error response on an allocator write fences the allocator. STATUS.ALLOC_FENCED and IRQ
  ALLOC_FENCE are set, and until reset or an INIT that ends with READY set every allocation is
  refused with an error and no free merges. A write that may not have landed is never read back, so no chunk is ever handed
  out from a stale header or record. Frees during the fence put their chunks on their own
  tenant's lists unmerged, so every chunk stays on a list or with its owner. A FLUSH during the
  fence leaves no control block that restores, and a RESTORE during the fence is refused with
  RESTORE_ERR, because any saved lists would hand out chunks that pages have taken since. The
  rules are in ``allocator.rst`` (Errors and Fence).
* A failed job gives back exactly what it took. Once its frees are done, and with no other
  allocation or free in between, CHUNK_BYTES and USAGE of its tenant read as before the job, and
  so do the free bytes (the control block field that the next FLUSH writes) and LOW_SPACE. The
  exceptions are an error response on a read of the allocator during those frees and a free
  made while the allocator is fenced: the freed chunk is then kept unmerged on its tenant's lists,
  CHUNK_BYTES and the free bytes are still restored, and USAGE can stay up to 4 KB per freed chunk
  above its old value. LOW_SPACE can then stay set, because a chunk kept unmerged does not give
  its frame back to the shared list.

Reset
~~~~~

Reset discards every on-chip state, including dirty mapping entries and cached list heads.
During reset no port asserts a READY, and the block issues nothing on the memory port. After
reset every tenant is disabled until software runs INIT or RESTORE and sets TENANT_EN. Reset
also clears the allocator fence (STATUS.ALLOC_FENCED), and RESTORE is then accepted. It succeeds
only if the control block has not been closed since the last completed flush (Start-up and
restore).
The DRAM controller must be reset with the block, as AXI requires of both ends of a link. Data
survives a reset only after a completed flush with the ports idle.

Flush
~~~~~

FLUSH stops the epoch timer and the scanner and pauses the migration jobs (page releases
included), waits until both
migration buffers and every allocator operation are idle, writes back every dirty mapping entry, and writes the allocator state to the control
block last. After FLUSH_DONE the DRAM image is self-consistent. Jobs, the scanner and the epoch
timer stay paused until RESUME. A scan that was under way goes on from where it stopped, and
demotions it queued run after RESUME.
Host traffic during a flush is served, but a flush is only complete for data whose requests
ended before the flush started. The allocator writes the magic word of the control block last,
alone, and only once every other beat of the block has been answered OKAY. A flush while the
allocator is fenced, or one in which an allocator write fails, therefore leaves no valid magic
word in a partly written block, so a RESTORE of it fails with RESTORE_ERR (when the first write
of the block fails, the previous block is left untouched instead). The image of a completed flush
stays restorable until the allocator closes it, by writing the magic word to 0 before the first
change that would make it wrong (Start-up and restore). A flush whose magic write is answered with
an error may still have written it, so the allocator treats its image as restorable: the fence
refuses RESTORE until reset, and the next INIT closes the control block.

Start-up and restore
~~~~~~~~~~~~~~~~~~~~

Software starts the block with INIT or RESTORE, and TENANT_EN takes effect only once one of them
has completed (STATUS.READY). INIT zeroes the mapping table of the programmed partitions and
resets the allocator, so every page reads as zeros. RESTORE loads the allocator state that the
last flush wrote to the control block: list heads and counts, the frontier, the free bytes and
the usage of every tenant. A control block without its magic word sets STATUS.RESTORE_ERR and
leaves READY clear. The control block is the one at CTRL_BASE when the last INIT, FLUSH or RESTORE
started (or at reset), so moving CTRL_BASE after a FLUSH makes a later RESTORE read a different
block.

The saved lists are only right while nothing has moved a chunk since the flush. A chunk handed
out since then holds page data over its header, a free rewrites headers and frame records, and a
mapping entry committed by a job that frees the page's old chunks can reach DRAM through an
eviction at any time. So the allocator closes the control block before the first such change
after a flush, a successful RESTORE or reset. It writes the magic word to 0 and waits for the
write's response, and only then does the change go ahead. If that response is an error, the
allocator is fenced and nothing changes in DRAM: an allocation is refused, a free stays on chip
and a job's commit is not made (the job fails as in Errors on migration jobs).

The image flag of the allocator is set from a flush, a successful RESTORE or reset until a closing
write is answered OKAY. While it is set and the allocator is not fenced, each of these makes the
closing write:

* the first allocation, free or INIT;
* the close request of a migration job that is about to commit an entry which frees the page's
  old chunks and has allocated no chunk itself: a page release of a HOT page or of a COLD page
  with stored blocks, the demotion of an all-zero page, and a rewrite that makes a HOT or COLD
  page ZERO.

A job that allocated has closed the block with its first allocation, so no committed entry moves
a chunk while the control block may hold a valid image. A job that neither allocates nor frees (a
release of a COLD page whose blocks are all empty, or a rewrite that leaves such a page or a ZERO
page ZERO) sends no close request and leaves the image restorable, because the saved lists stay
right for its new entry. While the allocator is fenced it makes no closing write, an allocation
refused under the fence included, and the next INIT makes it. Software sees these outcomes after
a completed flush and a reset:

* With no closing write since the flush, RESTORE brings back every page and every tenant's usage,
  and new chunks never land on live data. A successful RESTORE leaves the block restorable again,
  so reset and RESTORE can be repeated.
* After a closing write answered OKAY, RESTORE sets RESTORE_ERR and leaves READY clear, even if
  the change it was made for never happened (a commit answered with an error, say). The pages of
  that image cannot be brought back, and software must run INIT, which drops every page's data.
* A closing write that is in flight at the reset, or that was answered with an error, gives either
  outcome. Both are right, because nothing else has changed yet.

Host writes to pages that keep their chunks do not reach the allocator and leave the block
restorable. Lines written after the flush are undefined after RESTORE, and every page not written
since the flush reads as it was at the flush.

INIT and RESTORE first pause the jobs and wait, as FLUSH does, until no job, free, scanner
lookup or allocator write is in flight, and only then rebuild anything (the busy bits and what
software sees are in ``registers.rst``, Commands). While the allocator is fenced, RESTORE is
refused: it reads nothing, sets STATUS.RESTORE_ERR, leaves READY clear and leaves the fence set.
INIT is the only command that clears the fence, and it drops every page's data. INIT closes the
control block before the mapping table is zeroed, so a reset during INIT leaves either the flushed
image or no restorable one. If the closing write is answered with an error, INIT leaves the
mapping table as it was and ends with READY clear and STATUS.ALLOC_FENCED and META_ERR set, so
the flushed image stays whole. Software then repeats INIT or resets the block.

A host request that is outstanding when INIT starts takes effect before or after it.

Background traffic
~~~~~~~~~~~~~~~~~~

Every request caused by a migration job, including its allocator and mapping-table accesses, is
background traffic. The beats of background bursts crossing R and W in any 4,096-cycle window
stay within BG_SHARE. No background burst is longer than 16 beats, and BG_SHARE never reads
below 16, so every job can make progress at the smallest share. Migration is stopped by pausing
the jobs, never by a share of zero.

Background traffic is charged to the tenant of its job like any other traffic, so it counts in
that tenant's share of the beats. Within a tenant, foreground requests go first, but while the
tenant has background work waiting its background gets one grant cycle in every K of the tenant's
grant cycles, so a tenant that saturates its own reads cannot starve its own jobs. When the share
is used up, the background paths whose requests do not fit claim the room in turn, one path at a
time. The bounds are in Tenant isolation.

Tenant isolation
~~~~~~~~~~~~~~~~

The block gives every tenant three service bounds, whatever the other tenants and the migration
jobs do, and it bounds the progress of every job. They are rules of the design and hold at every
weight and every BG_SHARE. All figures are
in clock cycles and use these terms:

=================== =========================================================================
Term                Meaning
=================== =========================================================================
Q\ :sub:`t`         Quantum of tenant *t*, 64 beats times WEIGHT\ :sub:`t` (a weight of 0
                    counts as 1)
L                   Longest burst at the memory port, 16 beats (AxLEN at most 15)
D                   Debt limit of the memory port, 512 beats
k\ :sub:`t`         Turns tenant *t* needs to climb out of the deepest debt,
                    floor((D - 1 + 4L) / Q\ :sub:`t`) + 1, so 9 at weight 1 and 1 at weight 9
                    or more
R, W                Latency of the DRAM controller for a read (AR to last R beat) and a
                    write (AW to B), and every cycle in which it holds ARREADY, AWREADY or
                    WREADY low
K                   Background turn of the memory port, one grant cycle of a tenant's
                    background in every 4 of its grant cycles while it has background work
H                   Time in which the background limiter's window drains, 17 sub-windows of
                    256 cycles, so 4,352
=================== =========================================================================

A grant cycle of tenant *t* is a cycle in which at least one request of *t* is granted at the
memory port. It is a background grant cycle if one of those grants is background.

**Shares.** The memory port divides its beats, reads and writes together, among the tenants in
proportion to their weights (WEIGHT, where 0 counts as 1) while the tenants keep requests waiting
at the port. Tenants that are limited by their own requests in flight rather than by the port get
shares in proportion to what they keep in flight, not to their weights. For example, with weights
1, 2, 3 and 4, reads only, four 16-line reads in flight per tenant and the DRAM's read data
channel as the bottleneck, each tenant gets about 25 % of the beats. The same holds for writes,
because a write stays in flight until its B and the ingress frees its buffer lines only then. With
four 16-line writes per tenant and a write latency of about 500 cycles, each tenant again gets
about 25 %. While the round robin's turn stays with a tenant that has nothing but requests in
flight (``memport.rst``, Tenant arbitration), another tenant can be served by borrowing and can
leave that hold with up to D - 1 + 4L = 575 beats of debt, which it repays out of its next turns.
For example, at weights 1, 1, 1, 1, tenant 1 sends one 16-line read every 100 cycles while tenant
0 holds the turn with four writes whose B is delayed for 5,000 cycles. Tenant 1 is served at once
but reaches the debt limit after 32 reads, and once the port is the bottleneck again it gets
about 512 beats fewer than the others. Stages in front of the port bound what the tenants can
offer it. The ingress and the translation cache each pass one request per cycle to the next unit,
and only tenants that the next unit has room for take turns there, so one-line reads are bounded
at one beat per cycle and each tenant at 0.6 reads per cycle by its three lookups in the
translation cache. Near the port's full rate every tenant has room, and the equal turns at the
translation cache's hand-over and at the hot unit's read request stages then hold the weight-4
tenant below its share, so one-line reads keep their weights up to about 0.9 beats per cycle
(``memport.rst``, Tenant arbitration). The hot unit's write sequencer moves one line per cycle, and with 16 B or 32 B slots
a beat carries four or two lines, so writes to such pages can be limited by the sequencer rather
than by the port. Their shares then follow the sequencer's order, not the weights. The bounds
below hold in every case.

**Grant bound.** A request of tenant *t* is *ready* at the memory port when a read or write slot of
its class or a shared slot is free, a background request also fits the background share and finds no
other path holding the claim (Background grants), and the AR or AW queue has room. While a request
of *t* stays ready, some request of *t* is granted within

  N\ :sub:`t` = 1 + 2(4k\ :sub:`t` + 1) + sum over the other tenants *v* of
  ((k\ :sub:`t` + 1) Q\ :sub:`v` + D - 1 + 4L)

cycles. With all four weights at 1 this is 3,720 cycles. On each channel a tenant's foreground
requests are granted before its background ones, and metadata before data, except while the
tenant's background turn is due. The turn comes when the tenant has had K - 1 foreground grant
cycles while it had background work waiting, and it gives the background one grant cycle. So a
tenant's foreground metadata read is granted first, or second behind one background grant cycle
of its own tenant, whenever the tenant has no write request waiting at the port. Background
requests never hold up a foreground request anywhere between a unit and the memory port, because
the requesters that issue both classes hand them over on separate paths. The derivation is in
``memport.rst`` (Grant bound and Background turn).

BG_SHARE enters the grant bound only through readiness, because a background request that does not
fit the share is not ready. N\ :sub:`t` therefore holds at every share. It is stated for weights
that are not written during the wait. A weight written before the wait caps every credit of its
tenant at the new Q\ :sub:`t` in the next cycle, so N\ :sub:`t` of the new weights holds from then
on.

**Mapping-entry fills.** A lookup of tenant *t* that misses in the translation cache takes a miss
register of *t* and reads its entry from the mapping table. Each tenant's fills have their own path
to the memory port, so another tenant's fills, the jobs' fills and the background share never
delay them. A tenant has at most three fills outstanding. The time from the miss to the AR
handshake of its fill is at most

  F\ :sub:`t` = 4(N\ :sub:`t` + 1) + 3

cycles (14,887 with all weights at 1), provided that *t* has no write request waiting at the port
in that time and ARREADY is high. The three fills of *t* take three foreground grant cycles, and
the background turn of *t* comes at most once among them. Two cases add to it. A fill whose entry
is still being written
back waits for that write's B. A fill that finds both metadata read slots of *t* and every shared
read slot busy waits until one of *t*'s own fills returns, at most R.

**Writes under another tenant's updates.** The field updates (zero bits and exception claims), the
exception overflows and the miss registers of one tenant never hold up another tenant's writes in
the translation cache or the hot unit. Each tenant has its own answer queue towards the hot unit,
its own slots, its own share of the hot unit's write pool and commit credits, and its own commit
queue, and updates of a tenant that imc_xlat cannot take yet are set aside for other tenants'. A
tenant whose commit head waits for its field update for more than a few cycles is held. It then
gives back every line behind that head, with the pool entries and commit credits those lines
took, and issues them again once the head has gone (``hot_codec.rst``, Use in the hot unit). From
the start of a hold until one of its heads is applied without having waited, or until it has no
write left in the hot unit, it takes only its own pool entry and commit credit. So a tenant whose
updates miss keeps one credit and no shared pool entry while it waits, and the others share the
rest as if it were idle.

Take a write of tenant *t* of up to 16 full lines (every strobe set) to a HOT page, where every
line fits the page's slot size (so no exception claim is needed), accepted while *t* has no other
request in the block, and let every other tenant either have at most one request in the block or
have the head of its commit queue wait for a field update that its own miss registers hold up.
Its B follows the handshake that completes it (its AW or its last W beat, whichever is later)
within

  B\ :sub:`t` = 41,615 + 363U + (1 + U)(F\ :sub:`t` + R) + 4(2N\ :sub:`t` + 1 + 31L) + W

cycles. U is the number of field updates the write needs, one for each line whose zero bit
changes (a zero-bit clear for a line that was a zero line before, a zero-bit set for a line of
zeros written over one that was not). With all weights at 1 and no zero line this is 88,250 + R + W cycles. The
fills cover the lookup and each field update whose entry was evicted in between.

The hot unit sends the slot data of 16 lines in at most four bursts on the write path of *t*,
which carries no other tenant's bursts. Lines of *t* that go again after a hold go in the order
they were issued, and the head keeps its gather open while it waits, so the lines still reach the
bursts in address order. Each burst can find one background grant cycle of its own
tenant ahead of it, which is the factor of two. Once granted, its beats follow those of every write
granted before it, and the memory port holds at most 31 other writes of up to L beats, so each
burst adds at most 31L cycles of write data beyond the cycles counted in W. The hot unit keeps two
write burst entries for every tenant, and the beats of every granted burst are already buffered, so
another tenant's burst that waits for its own turn never holds up the bursts of *t*.

The constant covers the stages that all tenants share one line per cycle (the write sequencer and
the encoder) and the pipelines. The write sequencer works on one request at a time. A tenant whose
commit head waits for a field update is backed up, so its requests are not loaded, and a request
of it under sequencing steps aside as soon as the write of *t* can be loaded, or at once when the
tenant is held. Such a tenant issues no line while its head waits, and the lines it gives back
take no cycle of the sequencer until they go again. Every other tenant has at most one request of
up to 64 lines in the block. Each of its lines passes the sequencer once, whether the request runs
through or steps aside and resumes later, ahead of new requests or among them, and once more each
time it is given back.

A hold gives back at most 9 lines (four commit credits behind the head and five pool entries), or
at most 1 if it starts while its tenant takes only its own pool entry and credit. Each hold needs
a head of the tenant that waited, and each hold that starts while the tenant takes shared entries,
after its first, needs a head applied without waiting before it, because the tenant's one request
stays in the block. Each line of the request is a
head once at most. With k holds of the first kind, the request is held at most 65 - k times, so
at most 65 - 2k holds are of the second kind, k is at most 32, and the request gives back at most
9k + (65 - 2k) = 7k + 65 lines, 289 at k = 32. So at most 3 x (64 + 289) + 16 = 1,075 lines
pass the sequencer ahead of and including the last line of *t*. Until that line is issued, every
cycle of the sequencer issues one of them, stalls for a pool entry, loads a request or steps one
aside, unless *t* itself cannot be loaded. A line follows at most 16 stall cycles, a load and a
step aside. A load that issues nothing (its tenant's pool filled in the cycle before) costs up to
18 cycles and follows a load that issued a line. That gives at most 37 cycles per line, so 39,775
cycles on top of the 1,840 that cover the pipelines.

The write of *t* never backs up on its backlog, because its 16 lines stay below the limit of 18
(``hot_codec.rst``, Use in the hot unit). It needs no exception claim, so it is held at most once
for each of its U field updates. Each such hold gives back at most 9 of its lines, which pass the
sequencer again at up to 37 cycles each. The hold ends at most 30 cycles after its head has gone and
its write buffer reads have returned, once the commit stage has dropped at most 16 lines of all
tenants and the pool at most 5 of *t*, one per cycle. That is the term 363U. So *t* is kept from the
sequencer only while its own commit head waits for a field update, which the term
(1 + U)(F\ :sub:`t` + R) covers, while it is held, which the term 363U covers, or while its pool
entries wait for the grants of its own bursts, which the port term covers. A request that stepped
aside because its tenant backed up is loaded ahead of new ones once the tenant is clear, so after
such a wait *t* is loaded as soon as the request under sequencing ends or steps aside. The old-line
register of a tenant is busy only while that tenant's old-line read waits for its tenant's turn at
the memory port, so no other tenant's turn enters the wait of *t* at the sequencer. A write that
overflows its page and parks is not covered here, because it completes with its rewrite job, whose
bound follows.

**Background grants.** A tenant's background requests are held back neither by its own
foreground traffic nor for long by other background traffic. Within a tenant the background turn
gives them one grant cycle in every K. Between the background paths the limiter hands its room
round. A background path (the read paths of the translation cache's jobs, the allocator and the
migration engine, and the write paths of the allocator and the migration engine) becomes waiting
when its request does not fit the room, finds no slot or is held back by another path's claim.
The waiting paths claim the room in round robin order, a claim ends only when the claimed path
is granted, and while it is held no other background path is admitted, the claimant's own
tenant's other paths included. While tenant *t* has a background request at the memory port,
some background request of *t* is granted within

  G\ :sub:`t` = (K + 1) N\ :sub:`t` + 1 + 5 C, with C the largest C\ :sub:`v` and
  C\ :sub:`v` = max(R, W) + H + (K + 1) N\ :sub:`v` + 2

cycles. C\ :sub:`v` is the longest claim of a path whose request belongs to tenant *v*, and there
are at most five claims, its own included, before *t*'s request is granted. Each single access of
a job of *t* is answered within

  P\ :sub:`t` = 5 G\ :sub:`t` + max(R, W)

cycles after its request reaches the memory port, because each of the five background paths of a
tenant is granted once before any of them is granted twice. BG_SHARE enters only through H, which
holds at every share because no background burst is longer than 16 beats and BG_SHARE never reads
below 16. With all weights at 1 and R = W = 64, G\ :sub:`t` is 133,691 and P\ :sub:`t` is
668,519 cycles at any share. The derivation is in ``memport.rst`` (Background bound).

**Job duration.** A job runs from the grant of its hold to the release of the hold. It makes its
accesses one after another in the worst case. P is the largest P\ :sub:`v` of the two jobs'
tenants. An access on a path that two users share costs 2P, because the other user's request can
stand on the path first: the read and write paths of the migration engine serve both buffers, and
the job-fill path of the translation cache serves the jobs and the epoch scanner. So each burst
or block read or written and each lookup or commit costs 2P. Every allocator operation waits for
at most three operations of the other buffer's job (the one under way, one allocation and one
free) and takes at most 22 accesses on the allocator's own paths. The longest is a free of 64 B
that merges up to 4 KB: one record read, three accesses at each of the six levels it merges, two
for the push onto the list and one record write. So each allocator operation costs at most
4 x 22 = 88 P. A job that frees old chunks without allocating makes one close request before its
commit (Start-up and restore), and it counts as one allocator operation. For a rewrite or demotion
it stands in for the allocations that the table counts, so of the bounds below only the page
release grows by it. The first allocator operation after a flush, a RESTORE or reset also makes the
closing write of the control block, with the tenant of that operation. A flush, RESTORE or INIT
runs only with the jobs quiesced, so among the operations that one job waits for and makes, at
most one carries this write, and a job's bound grows by at most 1 P. The on-chip steps of a job that uses a buffer (merge, encoding, packing and the
cold codec) take at most 2,048 cycles. A job of tenant *t* ends within:

========================== =============== ====================================== =============
Job                        Bound           Accesses counted                       Weights 1,
                                                                                  R = W = 64
========================== =============== ====================================== =============
First write to a ZERO page 101 P + 2,048   Lookup, 1 allocation, 4 bursts           67,522,467
                                           written, commit
Overflow relayout          197 P + 2,048   Lookup, 4 bursts read, 1 allocation,    131,700,291
                                           4 bursts written, commit, 1 free
Promotion of a COLD page   461 P + 2,048   Lookup, 4 blocks read, 1 allocation,    308,189,307
                                           4 bursts written, commit, 4 frees
Demotion                   461 P + 2,048   Lookup, 4 bursts read, 4 allocations,   308,189,307
                                           4 blocks written, commit, 1 free
Page release, one page     445 P           Lookup, close, commit, 4 frees          297,490,955
========================== =============== ====================================== =============

For example, an overflow relayout counts 2P for its lookup, 8P for its four bursts read, 88P for
its allocation, 8P for its four bursts written, 2P for its commit, 88P for its free and 1P for a
closing write, 197P in all. The commit counts one access because the entry may have to be filled again. The figures in
the last column are computed from P = 668,519, not measured. The wait for the hold itself is not
included. It lasts until the requests ACTIVE on the page have completed, and those
are host requests under the bounds above.

**Parked requests.** A request that parks (a write that overflows or meets a ZERO page, or any
request on a COLD page) completes when its job ends. From the cycle in which its park is taken into
the migration engine's input register, it completes within 19 T, where T is the longest job bound of
the tenants that have jobs queued (308,189,307 cycles with all weights at 1 and R = W = 64, so
5,855,596,833, computed and not measured). The steps are these. The park enters the job table after
at most two entries have freed (one may go to the demotion or release that waits at the input),
which takes at most 2 T because two buffers run. Entries of one tenant start oldest first and the
starts go round robin over the tenants, so at most seven entries of its own tenant and three of
every other tenant per start of its own tenant start ahead of it, 31 in all, and it starts after at
most 32 jobs have ended, which takes at most 16 T on two buffers. Its own job then takes T. This
covers a park that waits for a buffer held by another tenant's jobs, because a job of any tenant
ends within its bound. A request that waits for a hold without parking runs when the job releases
it, within that job's bound.

These are worst cases in which every tenant saturates the memory port and claims the background
room in turn. They follow from the derivation and have not been measured. They assume weights
and BG_SHARE that are not written during the wait, jobs that are not paused, and a migration
engine that offers the allocator requests of its two buffers in turn.

Space per tenant
~~~~~~~~~~~~~~~~

A 4 KB frame carved for chunks smaller than 4 KB serves one tenant only, and the free lists below
4 KB are kept per tenant. Whole free 4 KB chunks are shared. One tenant's fragmentation therefore
never holds frames that another tenant's chunks could use. A tenant is charged 4 KB for every
frame it holds a chunk in or keeps a free chunk of its own in, and for every whole 4 KB chunk it
holds. The charge (USAGE) is checked against QUOTA and drives the tenant's watermark, and
CHUNK_BYTES shows the bytes of the chunks themselves. A rewrite job that would take the charge
past the quota is refused, and its parked writes get SLVERR. The rules of the reservation are
given in ``allocator.rst`` (Charging).

Page release
~~~~~~~~~~~~

Software balloons by handing pages back. Zero writes alone cannot do that at the quota: on a COLD
page they park for a rewrite that the quota refuses, and on a HOT page they only set zero bits
while the chunk stays. The release command takes a tenant and a range of its pages and turns
every page of the range into a ZERO page with no storage.

Software writes RELEASE_TENANT, RELEASE_FIRST and RELEASE_LIMIT (the range is the HPNs
``[RELEASE_FIRST, RELEASE_LIMIT)``) and then CTRL.RELEASE. The command is checked in the cycle
of the CTRL write and refused when any of the following holds:

* the tenant is not enabled (its TENANT_EN bit is clear, or READY is clear);
* the range is empty (RELEASE_FIRST is not below RELEASE_LIMIT);
* the range is not inside the tenant's partition (RELEASE_FIRST below PART_BASE, or
  RELEASE_LIMIT above PART_LIMIT).

A refused command releases nothing and changes no page, counter or chunk. It sets
STATUS.RELEASE_ERR, STATUS.RELEASE_DONE and IRQ RELEASE_DONE, leaves RELEASE_BUSY clear and
sets RELEASE_NEXT to RELEASE_FIRST. A command that is taken clears RELEASE_DONE and RELEASE_ERR,
sets RELEASE_BUSY and RELEASE_NEXT to RELEASE_FIRST, and copies the tenant and the range, so
later writes to the three registers (and to TENANT_EN or the partition) do not change a release
that runs. A RELEASE written while RELEASE_BUSY is set is ignored.

The pages are released one at a time in ascending HPN order. For each page a migration job is
queued with the page's tenant and HPN, like a demotion, and the next page is queued only after
the job of the previous one has released its hold. The job takes the page's hold, reads the
entry under it and acts on the type it finds:

============ ======================================================================== ===========
Type found   Action                                                                   Counted
============ ======================================================================== ===========
HOT          Commit the ZERO entry, then free the hot chunk                           yes
COLD         Commit the ZERO entry, then free every block chunk (blocks of length 0   yes
             have none)
ZERO         Nothing; the entry stays as it is and nothing is freed                   no
============ ======================================================================== ===========

A page never written since INIT has the ZERO entry and so is left as it is. An entry whose owner
field names another tenant is also left as it is and not counted (this cannot happen while
partitions are kept apart). The ZERO entry is the all-zero entry of the mapping table, and the
chunks are freed only after the commit has been answered by the translation cache, as for every
job. Before the commit of a page that holds chunks, the job has the allocator close the control
block while its image flag is set (Start-up and restore). The job reserves no quota and allocates
nothing, so it is never refused for quota or space.
RELEASED_PAGES of the tenant counts each page in the "counted" column once, when its job
releases the hold. USAGE falls by the rules of the allocator (``allocator.rst``, Charging): by
4 KB for every frame that the frees leave without any chunk of the tenant. For example, a HOT page
in a 4 KB chunk and a COLD page whose four blocks are the only chunks in one carved frame each
give back 4 KB. CHUNK_BYTES falls by the bytes of every freed chunk. A release sets no access
bit, and its traffic is background traffic of the tenant, like any job's.

After the job of the last page has released its hold, RELEASE_BUSY clears, RELEASE_DONE is set,
IRQ RELEASE_DONE is set and RELEASE_NEXT equals RELEASE_LIMIT. The frees of the last page may
still be on their way to the allocator then, so USAGE and CHUNK_BYTES are final only once
STATUS.IDLE is set after RELEASE_BUSY has cleared. A rewrite or promotion that waits while a
release runs is bounded as any parked request is (Tenant isolation), and the release takes at most
one buffer. While the release runs,
RELEASE_NEXT is the HPN of the page whose job is queued or running. So the pages from
RELEASE_FIRST up to RELEASE_NEXT have been released, and the pages from RELEASE_NEXT on have not
been touched.

Buffers
  A release job runs on one of the two migration buffers and uses none of its RAM or the cold
  codec. At most one release job is queued or running at a time, so a release takes at most one
  buffer and the other buffer stays free for rewrites and promotions. A release job does not
  count against the four queue entries that demotions may take. Steady host traffic cannot keep
  it out of the queue, because parked requests and the release take turns to enter it.

Requests on the page
  Requests on a page under release wait for the hold as for any job (see the table above). A
  release is placed in the order of the requests on its page when its job requests the hold. A
  request that is ACTIVE then (it has its W data and no conflict or hold keeps it back) completes
  first, on the old content, and the hold is granted after it. Every other request on the page
  runs after the release: a read
  returns zeros and counts in ZERO_LINE_RD, and a write makes the page nonzero again as the first
  write to a ZERO page always does (it parks and a rewrite lays the page out, under the quota). So
  requests on overlapping lines keep their acceptance order, and each request sees the page
  wholly before or wholly after the release. As seen at the ports:

  * a request whose response has arrived before the CTRL write of the release is ordered before
    it;
  * a request accepted after the release of its page has finished (RELEASE_NEXT above its HPN, or
    RELEASE_BUSY clear) is ordered after it;
  * a write whose W data is withheld until the release of its page has finished is ordered after
    it, and so is every later request on lines it covers (they wait behind it);
  * any other request accepted while the release runs may fall on either side.

Parked requests
  A request that has parked on the page (a write that overflowed or met a ZERO page, or any
  request on a COLD page) is served by its own job and never by the release. A park never joins
  a release job, and a release never joins a queued job. The two jobs run one after the other
  under the hold. A job that holds the page when the release is queued runs first, and the release
  then frees what it committed. When both are queued and neither holds the page, they may run in
  either order. A rewrite or promotion that runs after the release finds the page ZERO, so a
  promotion then answers its parked reads with zeros and lays out its parked writes as the first
  write to a ZERO page, under the quota. A release queued while a demotion of its page runs waits for the
  demotion's hold, and then frees the COLD blocks if the demotion committed or the hot chunk if
  it gave up. A demotion that the scanner queues for a page whose release is queued is dropped,
  as for any page with a job.

Errors
  An error response on the entry read or the commit, an error answer to the close request, or a
  COLD entry with a block length outside 0 to 512 and 1,024, aborts the page's job as described
  in Errors on migration jobs: the entry and the chunks stay as they were, STATUS.MIG_ERR and its
  interrupt are set, and JOB_ERRORS of the tenant counts once. The failed page is not counted in
  RELEASED_PAGES. The release then stops. RELEASE_BUSY clears, RELEASE_ERR, RELEASE_DONE and IRQ
  RELEASE_DONE are set, and RELEASE_NEXT names the page that failed, so the pages below it were
  released and it and the pages above it were not. The close request is answered with an error
  only while the allocator is fenced with the image flag set, as after a FLUSH whose magic write
  was answered with an error. Until INIT or reset every RELEASE then stops this way at the first
  page of its range that holds chunks, each with its own JOB_ERRORS count and interrupt.

  An error response on the allocator's own writes for a free happens after the commit. The page
  is then released and counted, and the allocator reports the error as a metadata error
  (STATUS.META_ERR) and fences itself (STATUS.ALLOC_FENCED), as for the free of any job. The
  release goes on, and the frees of its later pages are kept unmerged on the tenant's lists. The
  image flag is clear by then, so the fence does not stop those pages.

Flush
  FLUSH pauses a release like any job. The running page's job finishes, no further page job
  starts, and the flush completes with RELEASE_BUSY still set (unless that job was the one of the
  last page). The DRAM image after FLUSH_DONE
  holds the pages below RELEASE_NEXT released and the others untouched. RESUME lets the release
  go on from RELEASE_NEXT.

Reset
  A reset ends a release at once and clears RELEASE_BUSY, RELEASE_DONE, RELEASE_ERR, RELEASE_NEXT
  and the counters like every register. As for any job, DRAM keeps a consistent image only up to
  the last completed flush. The first page of a release after that flush that holds chunks closes
  the control block before its commit. A reset before that closing write has been answered leaves
  the flushed image to RESTORE, with every page as it was at the flush. After it, RESTORE is
  refused with RESTORE_ERR, and software runs INIT. After the reset
  every tenant is disabled until INIT or RESTORE, so a RELEASE written before then is refused.

Translation ceiling
~~~~~~~~~~~~~~~~~~~

Eighteen misses can be outstanding in the translation cache, three for each tenant and six for
the migration jobs and the scanner. With random single-line reads spread over far more pages than
the 1,024 cached entries, every read first needs a fill, which holds one of its tenant's miss
registers for about 70 cycles (the 64-cycle DRAM latency plus the pipeline). Host reads use only
the twelve registers of the tenants, so at most about 12 / 70 = 0.17 such reads start per cycle,
and the memory port carries about 0.34 beats per cycle for them (one fill beat and one data beat
each). The fairness target holds within this ceiling.
