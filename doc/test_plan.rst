Top-level test plan
===================

We verify imc_top from its ports and the interface specification alone. The testbench drives the
four tenant ports with AXI4 masters, programs the block over APB, and puts an AXI4 DRAM model
behind the memory port. A reference model keeps a flat memory image per tenant. It takes every
request at its AR or AW handshake, in the acceptance order that the specification defines (by
cycle, then port, then AW before AR), so a read's expected data is the image at that moment and
a write changes the image at that moment. Requests that do not conflict touch different lines, so
completion order never changes the expected outcome.

Every test ends the same way. We wait until no request is outstanding, write CTRL.FLUSH, wait for
STATUS.FLUSH_BUSY to clear, and dump the DRAM image and the model's image. STATUS.META_ERR and
MIG_ERR must be clear unless the test injected memory errors, and the USAGE registers go into the
model's image for the checker. After the simulation,
``dv/scripts/check_image.py`` decodes every mapping entry of the programmed partitions and
compares every line with the model.

Testbench
---------

=================== =============================================================================
Part                What it does
=================== =============================================================================
``tb_top``          Instantiates imc_top, the interfaces and the environment, and runs the test
                    named by ``+test=NAME`` with ``+seed=N``.
``tb_axi_master``   One per port. INCR and WRAP bursts, narrow and unaligned transfers, partial
                    strobes, exclusive and FIXED bursts, random IDs, gaps between requests, W data
                    delayed or withheld, backpressure on R and B. Checks every R beat and B:
                    data on the active lanes, RRESP the same on every beat, RLAST, per-ID order,
                    no interleaving of read bursts, no B before the last W.
``tb_dram``         Sparse memory with 64-cycle base latency plus random extra delay, responses
                    reordered across IDs and kept in order per ID, optional read interleaving,
                    AR, AW and W backpressure, write B delayed far beyond reads, error injection
                    by address range, rate or traffic class (the allocator's writes alone among
                    them), reads of an address range answered a set number of cycles after their
                    AR or that many cycles later than due, random initial content, and an image
                    dump. Read data is taken at the AR handshake and write data is committed when
                    B is sent, so an access issued before an earlier write completed sees stale
                    data.
``tb_model``        The flat image per tenant and the outcome of each request (OKAY, or SLVERR
                    for a disabled tenant, a FIXED burst, a byte outside the partition or at or
                    above 64 GiB).
``tb_bounds``       The service bounds of the interface specification (Tenant isolation) as
                    functions of the weights, R, W and U: N\ :sub:`t`, F\ :sub:`t`,
                    B\ :sub:`t`, G\ :sub:`t`, P\ :sub:`t` and the job bounds. Every test that
                    checks one of them calls these, and so does ``tb_memport``.
Interfaces          Concurrent assertions on every handshake: VALID held and payload stable until
                    READY on both sides, no READY or VALID in reset (from its second edge), no
                    EXOKAY, memory-port bursts 64 B aligned INCR inside 4 KB, AWID below 32,
                    background bursts of at most 16 beats, RREADY and BREADY high, APB phases.
Port monitors       Beats per tenant from AxUSER, background beats in every 4,096-cycle window
                    against BG_SHARE, two writes in flight to the same bytes, reads in flight,
                    and each tenant's foreground handshake cycles since its last background one.
Watchdog            A port with requests outstanding and no handshake for 40,000 cycles ends the
                    test as failed, and so does a test past its cycle limit.
=================== =============================================================================

Stimulus uses a xorshift generator seeded from ``+seed``, so a seed repeats a run exactly in one
simulator. The simulator and Verilator order concurrent threads differently, so the same seed
gives different traffic in the two. The testbench checks itself with ``make test-dv-selftest``: port 0
against an in-order memory with its own burst arithmetic, port 1 straight into the DRAM model,
one run with a corrupted read beat that must fail, a run that compares ``tb_bounds`` with the
figures that the specification gives at equal weights (with R = W = 64 where they need them),
and cases of the image checker built by hand (``dv/scripts/test_check_image.py``).
``make lint-dv`` lints the testbench together with the design in Verilator and slang. Its waivers
are in ``dv/tb/lint_waivers.vlt``, each with its reason.

DRAM image checker
------------------

For each HPN of each partition the checker reads the entry and checks its reserved bits and owner.
A ZERO entry must be all zero. For a HOT entry it checks the class, slot size, exception capacity
and count against the chunk, and decodes every line by the read rules: zero bit, exception, raw
slot or encoded slot. An encoded slot must carry the header the encoder would pick for the decoded
line, with zero bytes after the encoding. A line whose zero bit is clear may not be stored as all
zeros. For a COLD entry it decodes each 1 KB block with ``lz4.block.decompress`` (raw at 1,024 B,
no chunk at length 0). A stream must decode to exactly 1,024 bytes with nothing left over, and a
length of 513 to 1,023 or above 1,024 is malformed. The zero bits of a COLD entry must mark
exactly the all-zero lines, the block must hold zeros under each zero bit, and a block of 16
all-zero lines must be stored as length 0 with a chunk pointer of 0, never raw. A test can also
name the type (COLD or HOT) that a page must end with. Every chunk must lie in the data area, be
aligned to its size and overlap no
other. It then reads the allocator's control block (magic word, frontier, free bytes, chunk bytes,
charges, and the 25 list heads and counts) and walks every list through its chunk headers, checking next and
previous pointers, class, owner and count. Every frame below the frontier must have its carved bit
set, and its free bits must name exactly the free chunks on the lists. A frame split below 4 KB
serves one tenant only, and no two free buddies may both be on lists, since a free merges them.
The chunk bytes of each tenant, in the control block and in its CHUNK_BYTES register, must equal
the bytes of the chunks its pages hold. Its charge, in the control block and in its USAGE
register, must be 4 KB for each frame in which it holds a chunk or keeps a free chunk on its own
lists. Further, the free bytes must equal the listed chunks plus the frames beyond the frontier, and every
byte of a carved frame must be either in use or on a list. Free chunks join the overlap check.

Tests
-----

All tests run from ``make test-top`` on the seeds listed in ``dv/dv.mk``, and from
``make test-top-verilator``.

====================== ============================================================ ==========
Test                   Stimulus and checks                                          Covers
====================== ============================================================ ==========
smoke                  Whole pages and single lines written and read back on each
                       port. FLUSH_DONE must set IRQ_STATUS and, enabled, the
                       interrupt, and a W1C write must clear both.
partition              Requests before INIT with TENANT_EN set get SLVERR. Then
                       bursts below and at the partition's ends, in another
                       tenant's partition and at or above 64 GiB on port 1 while
                       the other ports run clean traffic. Then tenant 2 disabled:
                       all its requests get SLVERR and its writes leave nothing.
                       Each tenant's partition, disabled and burst error counters
                       must add up to its SLVERR count.
fixed_exclusive        FIXED bursts get SLVERR, exclusive ones OKAY with normal
                       effect.
wrap_narrow            Mostly WRAP, narrow and unaligned bursts with partial
                       strobes on six pages per port.
random                 Mixed traffic with backpressure on every channel at both
                       ends, W data up to 40 cycles behind its AW, and long DRAM
                       delays. On even seeds the DRAM model
                       interleaves the beats of read bursts with different IDs.
hot_spot               Three pages per port, up to 48 requests in flight per port,
                       whole-line writes of mostly compressible lines with one
                       in twelve random, long DRAM read and write
                       delays, so conflicts, read-modify-writes and relayouts
                       overlap all the time.
back_to_back           Write and read, two writes, or read and write of one line
                       or one page, the second 0 to 11 cycles after the first,      Finding 6
                       same and different IDs. Three same-ID reads on consecutive
                       cycles, and an AW and AR of one line in the same cycle.
withheld_wdata         Tenant 0 overflows two pages and withholds W of a later      Finding 1
                       write on each. Tenant 1's rewrite jobs and reads must finish
                       within 20,000 cycles. A read of another line of the page
                       must finish while the data is still withheld, and a read
                       of the withheld line must not.
tenant_isolation       Tenant 0 holds 48 writes without data and 48 reads whose
                       data it does not take. Tenants 1 to 3 must finish their
                       random traffic within 40,000 cycles.
mem_error              Errors on tenant-data reads, then writes. Each must reach
                       its host request as SLVERR, and at least one must be seen.
job_error              Errors on 30% of migration-class reads and writes while      Finding 4
                       pages overflow. Parked writes may end with SLVERR, the
                       pages keep consistent data, STATUS.MIG_ERR must be set.
flush_during_relayout  FLUSH while relayouts run. Each flushed image is checked     Finding 2
                       for structure (no data comparison), STATUS.JOBS_PAUSED must
                       be set, then RESUME.
flush_restore          Traffic, FLUSH with the ports idle, reset, RESTORE, then
                       every page read back and more traffic. Data must survive.
reset_traffic          Reset at a random point of random traffic, a read and a
                       write valid in the first cycle after reset (SLVERR, tenants
                       disabled), then INIT and traffic again.
random_init            DRAM of random content and a random start state of the
                       design's registers. All pages read as zero after INIT.
overflow_reads         A page laid out with no exception capacity is overwritten    Corner
                       with noise while reads of that page queue.                   case
zero_page              An all-zero page is read, written with zeros (stays ZERO),   Corner
                       then written nonzero while reads of it are in flight. The    case
                       image must show the chooser's layout (S = 0, 128 B,
                       capacity 2) and a page written with zeros only must stay
                       ZERO.
slow_writes_reuse      DRAM B delayed by 1,500 to 3,000 cycles while pages flip     Finding 3
                       between layouts, so chunks are freed and reused.
bg_window              BG_SHARE of 128 beats, rewrite jobs on two tenants and       Finding 5
                       reads on the others, slow DRAM. No 4,096-cycle window at
                       the port may hold more background beats.
fair_miss              Random single-line reads on all ports, first on 32 hot       Finding 9
                       pages per tenant, then over 8,192 pages per tenant. Each
                       tenant's share of port beats must be 25% +/- 3%. The hot
                       pages must have the chooser's layout for all-REP8 data
                       (S = 16, 1 KB, no exception capacity).
min_bg_share           BG_SHARE written as 0 must read 16. Four compressible pages  Share
                       on two tenants are overwritten with a random line each, so   below one
                       every write parks on a relayout. Every write must end OKAY   burst
                       within the watchdog, the data must read back, and no
                       4,096-cycle window may hold more than 16 background beats.
quota_refusal          Tenant 0 has a QUOTA of three frames and fills it with three Quota
                       raw pages. A first write to a ZERO page must get SLVERR and
                       the page must still read zero, while a write into a raw page
                       and tenant 1's random traffic end OKAY. USAGE, read
                       throughout, must never pass 12,288, and QUOTA_REFUSALS and
                       ERR_SPACE of tenant 0 must read 1.
space_exhausted        DATA_LIMIT four frames above DATA_BASE. Tenant 0 fills three Space
                       frames with raw pages and holds 1 KB of the fourth. A first  exhausted
                       write to a ZERO page of tenant 1 and a raw page of tenant 0
                       must get SLVERR and leave zeros, while a 64 B page of tenant
                       0 fits its own free chunks. Zeros written over a whole raw
                       page must not change CHUNK_BYTES, and tenant 1 must still be
                       refused. ERR_SPACE must count every refusal and
                       QUOTA_REFUSALS none.
low_space_irq          DATA_LIMIT 16 frames above DATA_BASE, FREE_WMARK of 12       Watermarks
                       frames, USAGE_WMARK of two frames for tenant 1 and one for
                       tenant 2, both interrupts enabled. Pages are written one at
                       a time. LOW_SPACE and USAGE_WMARK must set in IRQ_STATUS and
                       o_irq on the crossing only, WMARK_STATUS must show the live
                       conditions, W1C must clear the bit while the condition
                       holds, and a watermark written under a held condition or a
                       second tenant crossing must set the bit again.
class_empty            One frame of tenant 0 holds a 1 KB all-REP8 page and a 256 B Corner
                       page of four lines. The 1 KB page is zeroed down to four     case
                       lines and relaid out into 256 B, freeing its 1 KB. Then a
                       64 B page is written while only 512 B and larger chunks are
                       free, and a 512 B page from the freed 1 KB. USAGE must stay
                       4,096, CHUNK_BYTES must read 1,088, and the image must show
                       the chooser's layouts.
====================== ============================================================ ==========

Cases from the page lock models
-------------------------------

The counterexamples of the Murphi models of the page lock protocol each have a directed test.

========================== ======================================================================
Test                       Stimulus and checks
========================== ======================================================================
model_read_after_write     On ports 0 and 1, a write of line 0 with its W beat 20 cycles late and
                           a read of line 0 issued 0 to 3 cycles after the AW, on a page with
                           16 B slots and on a page stored raw. The read must return the new
                           data and no earlier than the W beat.
model_same_id_reads        Three reads with ID 5 of lines 0, 1 and 0, issued at t, t+2 and t+3,
                           while the DRAM model holds the second one's data read back by 200
                           cycles. R must come in issue order.
model_back_to_back_jobs    A job releases its hold and the next job on the page asks for one at
                           once. In six rounds a page of tenant 0 is demoted with one token, and
                           a whole-page read and a line write land 0, 2, 5, 10, 20 or 40 cycles
                           after every block write of the demotion has its B. A demotion that
                           commits must be followed by exactly one promotion, every request ends
                           OKAY with the model's data, and the watchdog must not fire.
model_repeated_parking     A request parks, replays and parks again before the rewrite starts.
                           Twelve writes and twelve reads of lines 5 to 7 of one COLD page back
                           to back, with BG_SHARE written 0 (16 beats). The page is loaded by
                           RESTORE as in promote_preloaded (see Cold pages). All must end OKAY
                           in acceptance order, and PROMOTIONS must read 1.
========================== ======================================================================

Cold pages
----------

These tests live in ``dv/tests/tb_tests_cold.sv``. They make pages COLD from the ports as the
interface specification allows: a page is written whole so that it is HOT, the next CTRL.EPOCH
only clears the access bits, and a second CTRL.EPOCH with the page's region untouched queues its
demotion, which DEMOTIONS counts. The pages are built so that LZ4 shrinks them far below their hot
chunk. A plain page repeats a 16-byte pattern that no slot encoding holds, so it is stored raw in
4 KB, and some pages have an all-zero block or a random (raw) block. A tight page is REP8 of one
word per block, 1 KB with no exception capacity, so one random line overflows it. Tenant 0 gets
its own partition of several 256 KB regions, and the other tenants' tokens are set to 0 unless a
test needs them. Where a test must place a request in a given phase of a job, it waits for that
job's traffic at the memory port (the background flag, class and direction of AR, AW and B).

========================== ============================================================ ==========
Test                       Stimulus and checks                                          Covers
========================== ============================================================ ==========
cold_read                  Four pages are demoted. A single-line read of block 2 of one Cold read
                           and a whole-page read of another must return the model's     then
                           data, then PROMOTIONS must read 2, COLD_LINE_RD 65 and       promotion
                           PROMO_SKIPPED 0. The two pages read end HOT, the other two
                           COLD and decoded by the checker.
cold_write                 Four COLD pages get a write with partial strobes, an         Writes to
                           eight-line burst, a write into an all-zero block, zeros      a cold
                           over a raw block, and narrow, WRAP and unaligned bursts,     page
                           each with reads behind it. PROMOTIONS must read 4, one per
                           page, and every page must end HOT with the model's data.
cold_queued_reads          A read of block 3 of a COLD page starts its promotion. Ten   Reads
                           random reads, a write and reads of the written line are      queued on
                           issued while it runs, then sixteen reads of every block of   a promotion
                           a second page at once. Data and per-ID order must hold and
                           PROMOTIONS must read one per page.
demote_write_phase         Seven rounds, each with its own region and one token. A      Corner
                           line write lands at the EPOCH write, at the first            case
                           background metadata read, at the first line read, 400
                           cycles into compression, at the first block write, at its
                           B, and once every block write has its B. A write that ends
                           more than 200 cycles after the demotion's first line read
                           waited under its hold. If it was also accepted before the
                           demotion's first block B, surely before its commit, the
                           demotion must not commit, and from the line read on
                           DEMO_ABANDONED must rise by 1. If a demotion commits with
                           such a write, the write must park and promote the page
                           again. The data must read back in every round.
relayout_behind_demotion   The same seven rounds on a tight page with an eight-line     Finding 7
                           random write, which overflows it. A demotion that gives up
                           must be followed by exactly one relayout, and one that
                           commits by one promotion. The image checker then finds a
                           consistent layout and allocator.
demote_tokens              DEMOTE_TOKENS of 3, 0, 16 and 16 with six, two, two and no   Token
                           candidate pages. After the second epoch TOKENS_LEFT must     budgets
                           read 0, 0, 14 and 16 and DEMOTIONS 3, 0 and 2. After the
                           third, tenant 0 demotes its other three and TOKENS_LEFT of
                           tenant 2 reads 16, so nothing was carried over.
epoch_skip                 Tenant 0 has 16 regions, so the scan is still running when   Epoch
                           the demotions of region 0 start. An EPOCH written then must  during a
                           count in EPOCH_SKIPPED and not in EPOCH_COUNT, and           scan
                           TOKENS_LEFT must stay 14. An EPOCH with the jobs paused by
                           FLUSH is skipped too. EPOCH_CYCLES of 3,000 for 12,000
                           cycles must start 3 to 5 epochs (counted or skipped), since
                           the specification leaves the timer's phase open.
both_buffers               Two COLD pages on each of tenants 0 and 1 read and written,  Both
                           a first write to a ZERO page on tenant 2 and an overflow on  buffers
                           tenant 3, all at once with slow DRAM. Every request must     busy
                           end OKAY, PROMOTIONS must read 2 on each tenant and
                           RELAYOUTS 1 on tenant 3.
flush_cold                 FLUSH while two promotions run, with that image checked for  Finding 2
                           structure, RESUME, then FLUSH while four demotions run with
                           the ports idle. Reset, RESTORE, and every page must read
                           back the model's data.
cold_job_error             A HOT page whose region has its hot bit set and its access   Finding 4
                           bit clear, with its entry evicted by tenant 1's reads, is
                           looked up by a scan with one token while every read of its
                           entry's beat gets an error response. The scan must end with
                           STATUS.META_ERR and its interrupt set, MIG_ERR clear,
                           JOB_ERRORS unchanged, nothing queued (the token left) and
                           the page still HOT. Then one error response, on a chosen
                           background burst (the first metadata read, the first and
                           third block reads, the first chunk write, the first
                           metadata write, the third metadata read), in a promotion
                           with a read and a parked write and then in a demotion. When
                           the error lands, JOB_ERRORS must rise by 1, STATUS.MIG_ERR
                           must be set, a demotion must not commit, a failed write must
                           leave its old data, and ERR_MEMORY must rise by the SLVERR
                           responses. An error on a metadata write of a job that
                           committed may have hit a free after the commit, which is not
                           specified, and is only reported. A case whose error fenced
                           the allocator must show ALLOC_FENCED with META_ERR and both
                           interrupts, and INIT with the COLD pages set up again then
                           runs before the next case. Block errors in a demotion are
                           armed before its epoch and metadata errors after the scan,
                           so the scanner's lookups never draw them, and a case whose
                           error never fires fails. Then block 0 of a COLD page is
                           overwritten with 0xFF bytes in the DRAM model: a read of it
                           must get SLVERR and count in JOB_ERRORS, and after the block
                           is put back the page reads right.
marks_during_scan          Single-line reads of a ZERO page in region 1, one per        Finding 12
                           cycle, from before the second epoch until its scan ends.
                           Only region 2 may be demoted. The third epoch must demote
                           nothing, because the marks met the clear, and the fourth
                           must demote region 1.
bg_window_cold             BG_SHARE of 256 beats, DRAM latency up to 364 cycles and AR  Finding 5
                           accepted 60% of cycles, tenants 1 to 3 reading at random as
                           fast as they can, while tenant 0 promotes eight COLD pages
                           loaded by RESTORE, then demotes all 14 HOT pages of its
                           region and promotes six of them again. No 4,096-cycle
                           window at the port may hold more background beats than
                           the share.
quota_demotion             Tenant 0 holds one raw page (4 KB) with a QUOTA of 6 KB. A   Finding 8
                           first write to a ZERO page must be refused before the page
                           is demoted. One issued during the demotion may end either
                           way, and keeps its zeros if refused. One issued after the
                           demotion must end OKAY, and USAGE must read 4,096.
promote_preloaded          Sixteen COLD pages of tenant 0 are written straight into     Cold read,
                           DRAM, one frame of 64 B blocks, with the allocator state in  writes,
                           the control block, and RESTORE loads them, so promotion is   findings
                           tested without the scanner. A single-line cold read, writes  2 and 4
                           and reads queued on a promotion, four promotions at once,
                           FLUSH during a promotion (image checked for structure), an
                           error on each job phase as in cold_job_error, a malformed
                           block, and a reset during a promotion with a read valid in
                           the first cycle after it.
promotion_skipped          Preloaded COLD pages with QUOTA at USAGE, so promotions need Skipped
                           a frame the quota refuses. A read of one line, a write and   promotion
                           a whole-page read of one page: the reads must end OKAY with
                           the page's data, the write SLVERR with its old data,
                           PROMO_SKIPPED and QUOTA_REFUSALS must count alike and
                           PROMOTIONS stay 0. Then 300 reads over 14 COLD pages, all
                           OKAY, and with QUOTA lifted a read promotes a page. The
                           first page must stay COLD in the image.
reset_mid_job              Reset during a promotion and during a demotion, each with a  Reset
                           read and a write valid in the first cycle after reset
                           (SLVERR, tenants disabled). After INIT a page is demoted
                           and promoted again.
========================== ============================================================ ==========

Epoch scanner and stop window
-----------------------------

These tests live in ``dv/tests/tb_tests_scan.sv`` and follow the interface specification's
hot bits, four lookups in flight and the demotion's stop window (Demotion, Access bits and
epochs). They build pages as the cold tests do, and they judge the scanner by DEMOTIONS,
DEMO_ABANDONED, TOKENS_LEFT, EPOCH_COUNT, EPOCH_SKIPPED and the entry types in DRAM, which a
FLUSH writes back before the test reads them. Where a test needs a job in a given state, the
DRAM model holds the B of every background migration write until the test releases it
(``hold_migr_b`` in ``tb_dram``), and it notes the cycle of the last such B handshake. Every
test ends with the usual image check.

========================== ============================================================ ==========
Test                       Stimulus and checks                                          Covers
========================== ============================================================ ==========
scan_hot_during_scan       Region 1 holds HOT page A. A whole-page write to ZERO page   Hot bits
                           B (offset 63) starts a rewrite whose chunk B is held across
                           the clearing epoch. In the next epoch it is released at the
                           scanner's first lookup in region 1, so B turns HOT while the
                           scan is in the region. After two more idle epochs DEMOTIONS
                           must read 2 and both pages must be COLD in DRAM.
scan_marks_every_cycle     Region 1 holds two HOT pages, and a ZERO page of it is read  Access
                           back to back from before the epoch until its scan ends (on   bits
                           this tree port 0 took one read about every second cycle).
                           Region 2's two HOT pages are idle. DEMOTIONS must read 2
                           after that epoch, 2 after the next (the marks met the
                           clear) and 4 after the one after.
scan_tokens_mid_region     Six HOT pages in region 1 and DEMOTE_TOKENS of 2. Each of    Hot bits,
                           three epochs must demote the next two in ascending HPN       tokens
                           order, with TOKENS_LEFT 0, and the fourth nothing, with
                           TOKENS_LEFT 2. The entry types are read after every epoch.
                           DRAM reads take 64 to 264 cycles, so lookup answers return
                           out of order.
scan_resume_point          Region 1 holds a random page at offset 3, whose demotion     Resume
                           gives up for size, and demotable pages at 9 and 17, with     points
                           one token per epoch. The four epochs must give up on the
                           random page, demote 9, demote 17 and give up on the random
                           page again, since each pass starts after the page that
                           took the last token.
scan_abandoned_candidate   Region 1 holds HOT pages P0 and P1. A write to P0 is         Hot bits,
                           accepted while P0's chunk writes wait for their B, so P0     stop
                           gives up and P1 commits. The write's mark makes the next     window
                           epoch demote nothing, and the one after must demote P0.
scan_failed_candidate      As above, with an error response on the first migration      Hot bits,
                           read instead of the write. JOB_ERRORS must rise by 1 and     errors
                           STATUS.MIG_ERR be set, P1 must commit, and the very next
                           epoch must demote P0.
scan_flush_resume          One HOT page in each of 16 regions. FLUSH at the first       Flush
                           chunk read of the scan's demotions: the image is checked
                           for structure, SCAN_BUSY must still be set unless all 16
                           were demoted, and DEMOTIONS must not move for 3,000 cycles.
                           After RESUME all 16 must be demoted once.
scan_init_restore          Two HOT pages in region 15, FLUSH, reset and RESTORE, which  Init,
                           sets every hot bit. RESTORE is written 300 cycles into the   restore
                           second epoch's scan of all 16 regions, and two epochs later
                           DEMOTIONS must read 2. After another RESTORE, INIT is
                           written in such a scan. The pages must then read zero, and
                           a new page must be demoted by the second epoch after INIT.
scan_reset                 Reset while the scan of 16 candidates queues its demotions,  Reset
                           with a read and a write valid in the first cycle after
                           reset. After INIT one new HOT page must be demoted by the
                           second epoch.
scan_epoch_mid_scan        EPOCH_CYCLES of 2,000 while the scan of 16 candidates runs.  Epoch
                           EPOCH_COUNT must rise by 1, EPOCH_SKIPPED by the scan's      during a
                           length over 2,000 (plus or minus 1, because the timer's      scan
                           phase is free), TOKENS_LEFT must read 1 of its 17 and all
                           16 pages must be demoted once.
demote_window_close        Four rounds, each from its own INIT with one token. The      Stop
                           demotion's chunk B responses are held, all but one are       window,
                           answered, and the last is answered in the cycle of a         closing
                           write's or read's handshake or one cycle before it. In the   edge
                           window the demotion must give up with nothing promoted.
                           After it the demotion must commit and the request be served
                           by one promotion. The handshake cycle is checked against
                           the held write's own B, because a promotion's chunk B comes
                           later. Chunk B responses stay held until the demotion ends,
                           so a chunk write after the one aimed at stalls the round and
                           fails it. The page must read back and end HOT.
demote_window_open         Two rounds from INIT. Tenant 1 reads 2,048 other pages after Stop
                           the clearing epoch, so tenant 0's page is not cached and the window,
                           scanner reads its entry from DRAM. At that read a write is   opening
                           presented with its W data held until the demotion's first    edge
                           chunk read, and the demotion must give up with nothing
                           promoted. In the second round a read is presented there,
                           and either outcome is allowed but no promotion.
========================== ============================================================ ==========

Page release
------------

These tests drive the page release command from its registers (RELEASE_TENANT, RELEASE_FIRST,
RELEASE_LIMIT, CTRL.RELEASE) and judge it by STATUS, RELEASE_NEXT, the RELEASED_PAGES counter,
USAGE, CHUNK_BYTES, the host ports and the flushed image. The model zeroes every page of a range
at the CTRL write, since each request the tests let run on either side of the release is judged
as the specification orders it. A write whose W data is withheld until its page is released
takes effect again after the zeroing, and a read queued behind it is judged again. A read that
may fall on either side carries the page's old data as a second allowed outcome, and it must
match one of the two over its whole burst. COLD pages are loaded by RESTORE, as in
promote_preloaded, except in the demotion rounds of release_migrating, where the epoch scanner
makes them. USAGE and CHUNK_BYTES are read once STATUS.IDLE is set after a release, because the
specification does not say that the frees of the last page have reached them when RELEASE_BUSY
clears.

========================== ============================================================ ==========
Test                       Stimulus and checks                                          Covers
========================== ============================================================ ==========
release_quota              DATA_LIMIT eight frames above DATA_BASE. Tenant 0 starts     Release at
                           with 16 COLD pages loaded by RESTORE (frame 0 of 64 B        the quota
                           blocks) and writes three raw HOT pages, with QUOTA at four
                           frames. A FREE_WMARK of five frames must set LOW_SPACE in
                           WMARK_STATUS, IRQ_STATUS and o_irq. Two raw pages on ZERO
                           pages must be refused. A release of pages 0 to 23 (16 COLD,
                           two HOT, six never written) must end with RELEASE_DONE, its
                           interrupt and RELEASE_NEXT at the limit, RELEASED_PAGES 18,
                           USAGE and CHUNK_BYTES 4,096 and LOW_SPACE clear. The two
                           refused pages must then be written OKAY.
release_queued             Six raw pages. A read done before the CTRL write sees the    Ordering
                           old data. A two-line write whose W data is withheld until    on the
                           RELEASE_NEXT passes its page is ordered after the release,   page
                           and a read of its lines queued behind it must not finish
                           before the data and must see zeros and the write. Reads of
                           every page issued while the release runs must see each page
                           wholly before or wholly after it. Then a write to a
                           released page, and all pages read back. RELEASED_PAGES 6.
release_migrating          A release queued while a promotion holds a preloaded COLD    Release
                           page: the parked read gets the old data, PROMOTIONS reads 1, meets a
                           and the page ends ZERO with only the promoted chunk freed.   job
                           The other COLD pages are released. Then a release queued at
                           a demotion's first line read, and one once all its block
                           writes have their B. Either way the page ends ZERO,
                           RELEASED_PAGES rises by 1, USAGE and CHUNK_BYTES read 0.
release_zero_range         One HOT page released alone, then pages 0 to 15 with two     ZERO and
                           HOT pages, one already released, one written with zeros      unwritten
                           only and the rest never written, then the same range again,  pages
                           then
                           48 pages never written. RELEASED_PAGES must read 1, 3, 3, 3.
                           A read of a released page counts 64 in ZERO_LINE_RD.
release_flush_reset        FLUSH 0 to 300 cycles after a release of 12 raw pages. The   Flush and
                           flushed image must hold the pages below RELEASE_NEXT ZERO    reset
                           and the others HOT, RELEASE_NEXT must not move for 2,000
                           cycles, and RESUME finishes it. Then FLUSH, a release of
                           eight pages and a reset while its first page waits for
                           the closing write of the control block, whose B the DRAM
                           model holds back (RELEASE_NEXT must not have moved), with
                           requests valid in the first cycle after it. The release
                           bits, RELEASE_NEXT and RELEASED_PAGES must read 0, a
                           RELEASE before RESTORE must be refused, and after RESTORE
                           the eight pages must read back whole.
release_refused            Tenant 1 with six raw pages. RELEASE_FIRST below PART_BASE,  Refused
                           RELEASE_LIMIT above PART_LIMIT, an empty range, FIRST above  commands
                           LIMIT, tenant 2's pages, and tenant 1 disabled must each
                           set RELEASE_DONE, RELEASE_ERR and the interrupt with
                           RELEASE_NEXT at RELEASE_FIRST, and change no counter, USAGE
                           or data. A taken release of 40 pages must clear DONE and
                           ERR at once and ignore a second RELEASE, new register values
                           and TENANT_EN written while it runs. RELEASE written with
                           INIT is refused.
release_buffers            A release of 40 raw pages with 150-cycle DRAM writes, and    One buffer
                           reads of two preloaded COLD pages 100 cycles after its       left to
                           start. Both reads must end and both pages be promoted        promotions
                           before RELEASE_BUSY clears.
========================== ============================================================ ==========

The release command is not in this tree yet, so the seven tests fail here and are listed in
``dv/tests/known_issues.txt``. Against RTL that has the command, in the simulator on seed 1
(and seed 2 for release_queued, release_flush_reset and release_buffers), every test passed
except release_migrating, which stopped at its first demotion because that RTL does not demote
at the top level. Each took 23 to 63 s. The tests have not run in Verilator yet. Release errors
(an error response on the entry read, the commit or the allocator's writes) are not tested yet.

Measurements
------------

=============================== ===================== ================================================
Target                          Test                  Figure
=============================== ===================== ================================================
``make measure-latency``        measure_latency       Idle read of a hot line whose entry is cached:
                                                      cycles from the AR handshake to the first R
                                                      beat, minus the DRAM model's latency for that
                                                      read. Target 16.
``make measure-share``          measure_share         All ports read 32 hot pages each at random,
                                                      equal weights. Each tenant's share of port
                                                      beats over 100,000 cycles. Target 25% +/- 3%.
``make measure-churn-share``    measure_churn_share   The same, with tenant 0 reading 16 COLD pages
                                                      (loaded by RESTORE) and 16 HOT pages at a
                                                      QUOTA equal to its USAGE, so its promotions
                                                      are skipped. Shares of tenants
                                                      1 to 3 over 100,000 cycles. Target: each
                                                      within 5% of 25% (23.75% to 26.25%), and
                                                      above that only by what tenant 0 got below
                                                      25%, with at least one promotion skipped.
``make measure-churn-promote``  measure_churn_promote All ports read at random with equal weights.
                                                      Tenant 0 reads 8 raw pages in one of four
                                                      regions per started epoch, at a QUOTA equal to
                                                      its USAGE with all 32 pages HOT, with
                                                      EPOCH_CYCLES of 10,000 and DEMOTE_TOKENS of 9,
                                                      so each region is demoted while idle and
                                                      promoted when read again. Shares over 100,000
                                                      cycles after three epochs. Target: tenants 1
                                                      to 3 each within 5% of 25%, as for
                                                      measure-churn-share, with at least one
                                                      promotion and one demotion in the window. It
                                                      prints PROMOTIONS, DEMOTIONS, PROMO_SKIPPED
                                                      and DEMO_ABANDONED of the window.
``make measure-scan``           measure_scan          Four 16 GiB partitions (the last one page
                                                      short, as PART_LIMIT has 24 bits), 64 regions
                                                      per tenant with one HOT page each, every
                                                      DEMOTE_TOKENS 65 (so no pass moves its resume
                                                      point), a fixed 64-cycle DRAM read. The pages
                                                      have slot size 0 and every zero bit set, so
                                                      their demotions move no chunk. Cycles from the
                                                      CTRL.EPOCH write until SCAN_BUSY clears, with
                                                      the HOT pages' entries cached, with none
                                                      cached, and with all 64 entries of 8 regions
                                                      cached. Target: the specification's scan time,
                                                      the larger of V + 4P + 16 + L max(1/r, T/4)
                                                      with r = 1 and L = 64 C, and (H - 5) D. D is
                                                      measured first, from eight such demotions
                                                      queued at once in one region whose entries are
                                                      all cached. Each measured scan has a watchdog
                                                      of 1,000,000 cycles, and each clearing epoch
                                                      before it one of 60,000.
``make measure-job-rate``       measure_job_rate      A write of 64 random lines overflows a 1 KB
                                                      all-REP8 page, which a rewrite job lays out again as
                                                      a raw 4 KB page, at the default BG_SHARE with no
                                                      other traffic and a fixed 64-cycle DRAM read
                                                      latency. The figure is the write's AW-to-B time
                                                      minus that of the same write on a raw page,
                                                      which needs no job, over four pages. The test
                                                      also prints the job's background traffic from
                                                      its first request to its last beat, its R and W
                                                      beats, and the cycles that the W beats of the
                                                      new chunk (migration class) spread over. No
                                                      target.
=============================== ===================== ================================================

Each prints its figure, and all but measure-job-rate print PASS or FAIL against their target. The figures
from the integrated design are under Results below.

Isolation, error and quota tests
--------------------------------

The service bounds F\ :sub:`t` (fill of a translation miss) and B\ :sub:`t` (B of a write to a
HOT page) come from the interface specification (Tenant isolation), where

  B\ :sub:`t` = 41,615 + 363U + (1 + U)(F\ :sub:`t` + R) + 4(2N\ :sub:`t` + 1 + 31L) + W.

``tb_bounds`` computes them from the weights, with R and W taken as the longest read and write
latency of the tenant's own accesses that the DRAM model gave in the run. At equal weights
F\ :sub:`t` is 14,887 cycles, and B\ :sub:`t` is 88,250 + R + W for a write with no field update
(U = 0) and 103,500 + 2R + W for one with a single field update (U = 1). Each test prints
B\ :sub:`t` term by term with the figures it used.

====================== ============================================================ ==========
Test                   Stimulus and checks                                          Covers
====================== ============================================================ ==========
fg_behind_bg           BG_SHARE of 16, and the DRAM model answers migration reads   Isolation
                       20,000 cycles late, so the background limiter stays full.
                       Tenant 0 overflows one of twelve 1 KB all-REP8 pages every
                       2,500 cycles with a single random line, which keeps both job
                       buffers busy with relayouts, while every tenant reads single
                       lines at random over 8,192 pages (tenant 0 not its twelve),
                       three reads in flight each (one per miss register). Over
                       32,000 cycles each tenant must get 25% +/- 5% of the
                       port's beats, the fairness target
                       while one tenant churns. A fill is matched to its read by
                       tenant and mapping-table beat, and every fill of tenants 1
                       to 3 must reach AR within F\ :sub:`t` + R of the read's AR.
update_hol             Tenant 0 may allocate into one cache way and writes lines 0  Isolation
                       and 1 of 256 pages (S = 0, 128 B), each write flipping its
                       line between zero and nonzero so that each changes a zero
                       bit, with eight writes in flight. The DRAM model answers
                       tenant 0's reads 80,000 cycles late, so its field updates
                       wait behind its own miss registers. Tenants 1 to 3 flip
                       lines 0 and 1 of four all-REP8 pages each (S = 16, 1 KB)
                       between zero and REP8, one write at a time, so every line
                       fits its slot and each write needs exactly one zero-bit
                       update and no exception claim. For 90,000 cycles every
                       write of tenants 1 to 3 must get its B within
                       B\ :sub:`t` with U = 1 of its AW or last W beat,
                       whichever is later.
err_memory_two_paths   Tenant 0 reads a hot page with 16 reads in flight while 24   Counters
                       overflow writes start jobs. Every tenant-data read and every
                       migration read and write gets an error response, and the
                       DRAM model answers in 4 cycles, so a host read fails nearly
                       every cycle while the jobs fail. ERR_MEMORY of tenant 0
                       must equal the SLVERR responses on port 0, and the other
                       tenants' must read 0.
alloc_error_exact      Three jobs of tenant 0, each started from INIT: a first      Allocator
                       write that carves a frame, a first write whose 64 B chunk    errors
                       is split from a free 1 KB, and a relayout into 4 KB whose
                       free merges the old 1 KB back into a whole frame. Each runs
                       once without errors, which counts its allocator accesses,
                       then once per access with an error response on that access
                       alone. Access 0, and no other, must be the closing write of
                       the control block, because each trial flushes before its
                       job. An error on it must fail the job, set ALLOC_FENCED
                       and leave every figure as it was before the job
                       (allocator specification, Image flag). A job that fails
                       for any other access must leave free bytes (from the
                       control block after FLUSH), USAGE and CHUNK_BYTES as they
                       were and count JOB_ERRORS, not ERR_SPACE. A failed write
                       must set ALLOC_FENCED and change no figure of the clean
                       run, except that USAGE may stay up to 4 KB higher when
                       the job's free ran under the fence. A failed read in
                       a free may leave USAGE up to 4 KB higher. After each
                       failed read the flushed image must account for every
                       chunk, with the unmerged
                       chunks that the allocator specification allows.
quota_race             Three rounds from INIT. Tenant 0 has a QUOTA of two frames   Finding 8
                       and two 1 KB pages in one frame. Both pages get nine random
                       lines, 0, 20 or 40 cycles apart, so each relayout needs a
                       new 4 KB frame and only one fits. Exactly one write must
                       end OKAY and the other SLVERR with its page's old data.
                       USAGE, read throughout, must never pass QUOTA and must end
                       at it, and QUOTA_REFUSALS and ERR_SPACE must count one per
                       round.
====================== ============================================================ ==========

fg_behind_bg checks the fill bound on tenants 1 to 3 only, because tenant 0 has job writes
waiting at the memory port, which the bound excludes. Its share is checked all the same.

Held field updates
------------------

These tests live in ``dv/tests/tb_tests_held.sv``. They check that one tenant's field updates,
waiting for a fill of its own, never hold up another tenant's writes (interface specification,
Tenant isolation, Writes under another tenant's updates). The partitions have 256 pages each from
HPN 0x1000, so tenant 0's pages 5 and 133 (HPN 0x1005 and 0x1085) fall in one set of the
translation cache. A held tenant may allocate into one way only (WAY_MASK 1 for tenant 0, 2 for
tenant 2). It writes both pages whole, lines 0 to 7 random and the rest zero, so the chooser gives
each page S = 0 in 512 B with all eight exceptions taken. Tenant 1 writes its pages 64 to 79 whole
with random data (S = 64 in 4 KB). Once STATUS.IDLE is set, the held tenant reads line 0 of page 5,
which brings that entry into its way.

The DRAM model then answers reads and writes in 24 to 40 cycles, with every READY high. For
3,000 cycles tenant 1 keeps four 16-line writes of random data in flight, each on line 0 of a
random page of the sixteen. We count its W beats at the memory port in the window and take its
slowest write from AW handshake to B, after the writes have drained.

Next, the DRAM model answers every read of the held tenant's page 5 entry 6,000 cycles after its
AR. The address follows from the DRAM layout, ``MAP_BASE * 4096 + 32 * HPN``, which is 0x200A0 for
tenant 0 with MAP_BASE at 0. The held tenant reads line 0 of page 133, and once that AR is taken it
writes random data over page 5's lines 8 to 63 in seven 8-line writes. The read's fill evicts page
5's entry, so the exception claims of those zero lines (each also clears the line's zero bit)
wait for the late fill. When the fill returns, no exception is free, so the writes overflow and a
relayout lays page 5 out raw.

Four hundred cycles after the writes are issued, none of them may have finished and the DRAM model
must have seen a read of the entry. Otherwise no update waited for the fill, and the test fails
with a message saying that it does not test the rule. Tenant 1 then streams as before for another
3,000 cycles. It must keep at least 90 % of its earlier W beats, which allows for the spread of the
DRAM model's latency, and none of its writes may take more than twice its earlier slowest plus 100
cycles. The specification gives no figure for this case, because its bound B\ :sub:`t` applies to
a write accepted while its tenant has no other request in the block, so both limits are the
test's. At equal weights B\ :sub:`t` is over 56,000 cycles and would not catch the fault.

====================== ============================================================ ==========
Test                   Stimulus and checks                                          Covers
====================== ============================================================ ==========
held_updates_top       Tenant 0 is held as above while tenant 1 streams. After the  Isolation
                       second window the late fill returns, and tenant 0's read
                       and its seven writes must complete OKAY. Every page used is
                       then read back, and the usual end checks run. The image
                       checker must find page 5 raw (S = 64 in 4 KB) and the
                       other pages in the layouts they were written with.
held_updates_two       The same with tenants 0 and 2 both held, each on its own     Isolation
                       pages 5 and 133, in its own way (tenant 2 in way 1) and
                       with its own late entry read, while tenant 1 streams.
                       Tenant 2's pages share the set of tenant 0's.
held_updates_reset     As held_updates_top up to 1,500 cycles into the second       Reset
                       window, then a reset of the block and the DRAM model for
                       8 cycles, with a one-line read of tenant 1's page 64 valid
                       in the first cycle after it. Every tenant is disabled after
                       reset, so the read must get SLVERR with zero data, no burst
                       may reach the memory port, STATUS must read 0x100 (IDLE
                       alone, its reset value), tenant 1's HOST_RD and
                       ERR_DISABLED must read 1 and every HOST_WR 0. Then INIT,
                       read-backs of the pages as zeros, new whole-page writes,
                       read-backs and the usual end checks. The half window is
                       printed and not checked.
====================== ============================================================ ==========

The three tests pass on this tree. The figures of tenant 1 are these, with the test's limits in
parentheses:

================== ===== ============= ====================== =============================
Run                Seed  W beats alone W beats beside the     Slowest write alone and
                                       held updates           beside (cycles)
================== ===== ============= ====================== =============================
held_updates_top   1     1,400         1,460 (at least 1,260) 211 and 192 (at most 522)
held_updates_top   2     1,442         1,439 (at least 1,298) 222 and 238 (at most 544)
held_updates_two   1     1,385         1,416 (at least 1,247) 236 and 209 (at most 572)
================== ===== ============= ====================== =============================

They come from ``make test-top DV_REGRESSION="held_updates_top:1 held_updates_top:2
held_updates_two:1 held_updates_reset:1 held_updates_churn:1 held_updates_churn:2
held_updates_churn:3 held_stress:1 held_stress:2 held_stress_reset:1 update_hol:1 grant_waits:1"``
in the simulator. Tenant 1 moved as many beats beside the held updates as alone, within the spread
of the DRAM model's latency. In every run each held tenant's seven writes were still unfinished
after 400 cycles and its entry read had been seen, and in held_updates_top and held_updates_two its
read and writes ended OKAY once the late fill returned. In held_updates_reset tenant 1 moved 700 W
beats in the 1,500 cycles before the reset, with 4 of its writes unfinished, and the read after the
reset was taken in the first cycle after it and ended SLVERR. These tests were not run in Verilator
on this tree.

Writes held on late entry fills
-------------------------------

These tests live in ``dv/tests/tb_tests_held_stress.sv``. They load the hot unit so that a
tenant's oldest write line often waits a long time for a field update (a zero bit or an exception
claim) or for its lookup, because its page's entry has been evicted and the DRAM answers the fill
late. The danger there is in the data: a line written twice or lost, a read-modify-write on stale
old bytes, an exception claimed twice, a wrong zero bit, or a response lost or sent twice. So the
tests judge everything by the reference model, the image checker and the response checks, and
report how often a write waited on a late fill.

Each tenant may allocate into one or two translation cache ways (WAY_MASK, one or two picked per
seed, no way shared), and its weight is 1 to 3. The partitions have 2,048 pages and start at
multiples of 128 pages, so page *i* of every tenant falls in cache set *i* mod 128 (the set is
HPN bits 6:0). Every tenant works on the same three sets, with two or three more pages in each
set than it has ways. The tenants share the sets because a job may install an entry in any way,
and such an entry is evicted only by the misses of the tenants that own that way.

Every 2,000 to 6,000 cycles the test picks one or two pages of most tenants, and the DRAM model
answers every read of their entries' 64 B mapping-table beat (``MAP_BASE * 4096 + 32 * HPN``,
aligned down to 64 B) 200 to 3,000 cycles later than due. The phase also sets the DRAM's
backpressure: none, every channel ready in 70 % of cycles, AWREADY in 30 % and WREADY in 25 %, or
ARREADY in 40 %, with B delayed by up to 400 more cycles in a quarter of the phases. The host
masters take R and B in 60 to 100 % of cycles, and each tenant keeps 4 to 16 requests in flight
on IDs 0 to 3.

Each page of the working set is first written whole in one of four styles, which the chooser
lays out compressed:

* every line REP8 (16 B slots in 1 KB, no exception capacity);
* B8D1 lines with two random lines and about 10 % zero lines (16 B slots with eight exceptions);
* lines whose words differ by up to 20 bits, one random line and about 10 % zero lines (32 B
  slots);
* four random lines in an otherwise zero page (slot size 0 in 256 B).

After that 70 % of the requests are writes of 1 to 16 lines: lines that fit small slots with
every strobe set (40 % of the writes), zero lines (12 %), lines that the model holds as zero
written nonzero and the others written zero (15 %), lines of which 70 % fit no slot (8 %), and
random byte masks over fitting, random or zero data (25 %). The other 30 % are reads, half of
them of the lines of the tenant's last write. One request in about 80 moves a page of the
working set to an unused page of the same set and writes it whole again, so compressed layouts
keep overflowing.

A write counts as held when a late read of its page's entry beat was answered more than 64
cycles after the write had its AW and all its W beats, and its B came after that answer. The
ports cannot tell a lookup's fill from a field update's. The model, at issue, says which writes
need a field update: those with a line whose zero state changes, or with a nonzero line that fits
no 32 B slot (an exception claim, unless the line already holds one or the page is raw). The test
also counts the writes of the same tenant to other pages that were ready more than 64 cycles
before such an answer and got their B after it. These are the later lines that wait behind a
held one.

====================== ============================================================ ==========
Test                   Stimulus and checks                                          Covers
====================== ============================================================ ==========
held_stress            The load above, 1,500 requests per tenant after the first    Held
                       writes. Then every page used is read whole. Every request    field
                       must have been answered once with the model's response and   updates
                       data, STATUS.IDLE must be set, and the flushed image must
                       match the model. The test fails if no relayout happened or
                       no write with a field update was held.
held_stress_reset      The same load from INIT, and 3,000 to 12,000 cycles in, at   Reset
                       a random cycle while a late entry read is outstanding and    under
                       before its data is due, a reset of the block and the DRAM    traffic
                       model. A four-line read and a two-line write of that page on
                       its tenant's port, and a read on the next port, are valid in
                       the first cycle after the reset and must end SLVERR, since
                       every tenant is disabled. STATUS must then read 0x100 (IDLE
                       alone), o_irq must be low, and every register must read its
                       reset value, also those the test had written (WAY_MASK,
                       WEIGHT, the partitions, TENANT_EN, BG_SHARE, IRQ_ENABLE and
                       DEMOTE_TOKENS). Every counter must read 0 except HOST_RD,
                       HOST_WR and ERR_DISABLED, which count the three requests.
                       RESTORE must end with RESTORE_ERR, READY clear and IRQ
                       RESTORE_DONE, because no flush followed INIT. After INIT
                       every page used reads zero, and 400 requests per tenant of
                       the same load end with the checks of held_stress.
====================== ============================================================ ==========

Both tests pass on this tree, with every image check, in the ``make test-top`` run given under
`Held field updates`_. They were not run in Verilator on this tree.

=================== ===== ======= ======= ========== ============== ================= ========
Test                Seed  Cycles  Writes  Late fills Held writes    Writes behind     Longest
                                          answered   (with update)  them              hold
=================== ===== ======= ======= ========== ============== ================= ========
held_stress         1     234,444 4,187   185        262 (194)      520               6,604
held_stress         2     200,580 4,245   150        220 (165)      470               7,508
held_stress_reset   1     155,598 1,164   51         70 (57)        166               7,245
=================== ===== ======= ======= ========== ============== ================= ========

For held_stress_reset the late fills are counted over both rounds and the writes over the second
round, after the reset. The longest hold is counted in cycles from the write's last W beat (or
AW) to its B. In held_stress 47 % (seed 1) and 46 % (seed 2) of the host lookups missed, and
there were 204 and 186 relayouts. In held_stress_reset the three requests valid in the first
cycle after the reset were accepted in that cycle, and the late entry read cut off by the reset
was due 132 cycles after the reset was asserted.

We also checked by hand that the load and the checks find faults of the kinds above. Three
deliberate test bugs were planted, one at a time, in a copy of the DRAM model that is not kept,
and held_stress ran on seed 1 in the simulator against each. A host data write whose data was
dropped (its B still OKAY) failed the run on a read. A zero bit set in one HOT entry as it was
written back failed it on a read. A host data write re-applied with its older data 50 cycles
after a newer write of the same lines failed the run for three of five trigger points (the
2,000th, 4,000th and 5,000th data write), on a read and in the image, and passed for the other
two (the 1,000th and 3,000th), where later writes covered the stale lines before anything read
them. These probes were not repeated on this tree.

Job progress and the allocator fence
------------------------------------

These tests live in ``dv/tests/tb_tests_jobs.sv``. The two starvation tests load the block the way
the background turn of the memory port is meant for: tenant 0 keeps its own reads going while its
own jobs hold both migration buffers. The reads are single lines of eight raw pages whose entries
stay in the translation cache, on IDs that no checked request uses, with up to 48 in flight (the
16 reserved and 32 shared trackers) and a DRAM latency of 4 cycles. They go on until the checked
requests complete, or until a watchdog of 100,000 cycles from the parks fails the test and stops
the load. A job needs a few hundred cycles under this load, and the bounds below are far larger,
so the watchdog only catches a job that the tenant's own reads hold back for good.

The job bounds of the interface specification (Tenant isolation: background grants, job duration
and parked requests) are computed by the testbench in one place, from the weights, K = 4 and
H = 4,352, with R and W taken as the longest read and write latency that the DRAM model gave in
the run. At equal weights they come to about 131 million cycles for a relayout and 5.8 billion for
a parked request, far beyond any simulation, so a test can only fail on them if a job never ends.
The tests therefore also check the background turn, which the specification states per grant
cycle. We count tenant 0's foreground AR and AW handshake cycles at the memory port since its last
background one, while its jobs hold both buffers. A job without a request ready spends at most its
on-chip steps (2,048 cycles) and one response wait between two accesses, so the run may be at most
K plus twice that (about 4,250 with the latencies of the run).

The allocator test injects SLVERR on the allocator's own writes only. The DRAM model picks them
by their AWUSER (metadata class, background) and by address (frame records and the data area,
never the control block), at a rate of parts per 10,000 writes. Ownership is checked in the
simulation at points where the block is idle and has just flushed: every HOT and COLD entry of
every partition is read from the DRAM model, and, where the lists in DRAM can be trusted (before
the first write error and after INIT), every list is walked from the control block. No two of
these chunks may overlap. With the lists walked, each must lie in a carved frame and together they
must cover every carved byte. Under the fence, whose FLUSH leaves no control block to trust, each
chunk of an entry must lie in the data area.

====================== ============================================================ ==========
Test                   Stimulus and checks                                          Covers
====================== ============================================================ ==========
job_starve_other       64 pages per tenant at weight 1, pages 0 to 15 of tenants 0    Isolation
                       and 1 COLD by RESTORE, and a DRAM latency of 4 cycles.
                       Tenant 0 keeps up to 48 single-line reads of eight raw
                       pages in flight. It then parks an overflowing line on a 1 KB
                       page and a read of a COLD page, so its relayout and
                       promotion take both buffers, and 300 cycles later tenant 1
                       parks a read of its own COLD page and an overflowing line on
                       its 1 KB page. Both of tenant 1's requests must complete
                       under tenant 0's reads within the watchdog and within 19 T,
                       and tenant 0's foreground runs must stay within the limit
                       above while its jobs hold the buffers. The COLD pages must
                       end HOT.
job_starve_own         The same load. Tenant 0's second write on its relayout's     Isolation
                       page waits for the hold and must complete under the reads
                       within the watchdog and within the relayout's bound
                       (197 P + 2,048), with the same run check.
alloc_write_error      DATA_LIMIT 160 frames above DATA_BASE, pages 0 to 15 of      Allocator
                       every tenant COLD by RESTORE and five 1 KB pages each. A     fence
                       round of 60 requests per tenant (overflowing lines, first
                       writes to ZERO pages, zero lines, reads of COLD pages,
                       reads) runs without errors, and the flushed image must
                       account for every chunk. A second round fails 3% of the
                       allocator's writes. STATUS.ALLOC_FENCED and META_ERR, IRQ
                       ALLOC_FENCE and META_ERR and the interrupt line must then be
                       set, a FLUSH must write the magic word 0, and no chunk may
                       be held by two entries. With every allocator write failing,
                       an overflowing line, a first write to a ZERO page and a
                       promotion per tenant must fail: the writes end SLVERR,
                       JOB_ERRORS rises by 3 per tenant and ERR_MEMORY by the
                       SLVERR responses, USAGE and CHUNK_BYTES stay as they were,
                       MIG_ERR is set, and IRQ ALLOC_FENCE stays clear after its
                       W1C. ERR_SPACE and PROMO_SKIPPED stay 0 and
                       every page reads back. A RESTORE of the fenced flush must
                       fail with RESTORE_ERR and leave the fence, INIT must clear
                       it, and then first writes and relayouts of every tenant run
                       with no SLVERR and no job error, and the image checks clean.
====================== ============================================================ ==========

alloc_write_error ran on seed 1 in the simulator (``make test-top DV_REGRESSION="job_starve_other:1
job_starve_own:1 alloc_write_error:1"``) on the tree that has neither the background turn nor the
fence. The two starvation tests ran on seed 1 in the simulator (``make test-top
DV_REGRESSION="job_starve_other:1 job_starve_own:1"``) on the tree without the background turn
and again on the same tree with the background turn merged in, and gave the same figures on both.
With the job bounds of the present specification (197 P + 2,048 for the relayout, 461 P + 2,048
for the promotion) the two ran again on seed 1 in the simulator (``make test-top
DV_REGRESSION="job_starve_other:1 job_starve_own:1"``) and passed, and their rows below are from
that run. None of the three has run in Verilator.

=================== ======= ==================================================================
Test                Result  Figures
=================== ======= ==================================================================
job_starve_other    PASS    Tenant 0 read 0.45 lines per cycle (0.59 port beats per cycle).
                            Tenant 1's COLD read took 493 cycles and its overflowing write 556
                            (19 T = 5,858,329,641 with R = 30 and W = 76). Tenant 0's longest
                            run of foreground grant cycles while its jobs held the buffers was
                            53 (limit 4,252). The watchdog did not fire.
job_starve_own      PASS    Tenant 0 read 0.43 lines per cycle. Its write on its relayout's
                            page took 123 cycles (relayout bound 131,761,755), and the relayout
                            itself 386. The watchdog did not fire.
alloc_write_error   FAIL    13 allocator writes failed from cycle 39,973. ALLOC_FENCED and IRQ
                            ALLOC_FENCE stayed clear, the FLUSH wrote the magic word, two pages
                            of tenant 1 held one 256 B chunk and two more had entries with
                            chunk pointer 0, four pages of tenant 1 read back wrong, the jobs
                            that need a chunk ended OKAY and changed USAGE and CHUNK_BYTES, and
                            the RESTORE of that flush succeeded. After INIT the block worked and
                            the image checked clean. Seed 2, run once outside the list, failed
                            the same way, with an entry pointing outside the carved frames.
=================== ======= ==================================================================

With the fence built, alloc_write_error passed on seed 1 in the simulator (``make test-top
DV_REGRESSION="alloc_write_error:1"``) and is no longer a known issue. It has not run in
Verilator.

Start-up, restore, APB reset and error counts
---------------------------------------------

These tests live in ``dv/tests/tb_tests_faults.sv``. Each takes one rule of the interface
specification or the register map to an edge that the other tests do not reach: a partition that
ends at the largest PART_LIMIT, a RESTORE of a control block that the allocator has changed since
its flush, a RESTORE after a job's commit was written back while its closing write waited, APB
accesses while ``i_rst_n`` is low and in the first cycle after it, the STATUS read right behind
CTRL.EPOCH, a failed mapping-entry fill, and a COLD page stored as four raw blocks.

The INIT bound is derived from the specification. INIT may overlap the 4,096-cycle walk of the hot
bits or wait for it, each table beat of the programmed partitions is given four cycles at the
memory port (AW, W and the B of its slot), and the quiesce and the command get 512 cycles. With
the partitions of init_part_limit_max (152 beats) that is 5,216 cycles. The DRAM model's write
monitor flags a beat when a strobed byte lies outside the partitions' entries, or when no byte of
the beat lies inside them, so a write of empty strobes to a wrong address counts too.

The RESTORE tests follow the rule that RESTORE refuses a control block that the allocator has
closed since the last completed flush (before its first allocation, free or job commit that
frees chunks after it) with RESTORE_ERR and READY clear, and restores one that it has not closed. Tenant 0 first writes 24
whole pages, six each of slot sizes 64, 0, 16 and 32 (random lines, four random lines and zeros,
one repeated word per line, words stepping by 0x1000), and then four random lines into six of the
slot 0, 16 and 32 pages, which overflow, so its lists hold the freed chunks. The two tests of a
commit written back before the close hold the B of every write to the control block in the DRAM
model, which never sends it and drops it at reset, so the close never lands. The model also logs
the B of every write, and the test waits until the evicted entry's write-back has been answered
(up to 4,000 cycles after the evicting read, and the test goes on if none comes).

======================= ============================================================== ==========
Test                    Stimulus and checks                                            Covers
======================= ============================================================== ==========
init_part_limit_max     Tenant 0 at [0x1000, 0x1010), tenant 1 at [0xFFFF00,           Start-up
                        0xFFFFFF), tenants 2 and 3 sixteen pages each, MAP_BASE 0,
                        CTRL.INIT. INIT_BUSY must clear within the bound above, READY
                        and IRQ INIT_DONE must be set, and no beat may be written
                        outside the partitions' entries. Both ends of tenant 1's
                        partition then read zeros and its last page takes a line.
restore_after_changes   The 24 pages and six overflows, FLUSH, RESUME, one-line first   Restore
                        writes to ten new pages and overflows of two flushed pages,
                        reset, RESTORE: RESTORE_ERR must be set and READY clear. INIT
                        must then work and every page read zeros. Then eight raw
                        pages, FLUSH, RESUME, a release of two of them, reset,
                        RESTORE: again RESTORE_ERR and READY clear, and INIT works.
restore_unchanged       The 24 pages and six overflows, FLUSH, RESUME, reads of the 24  Restore
                        pages only, reset, RESTORE: READY set, RESTORE_ERR clear,
                        USAGE and CHUNK_BYTES of every tenant as at the flush, and
                        the 24 pages read right. New pages and two overflows follow,
                        and the image checks clean.
release_close_reset     Partitions of 256 pages from HPN 0x1000 and tenant 0's         Restore
                        WAY_MASK 1. Tenant 0 writes pages 0 to 7 whole, page 5 with    after a
                        one repeated word per line (a 1 KB chunk) and the others       commit
                        raw. STATUS.IDLE, FLUSH, then the DRAM model holds the B of    written
                        every write to the control block. RESUME and a RELEASE of      back
                        page 5. Once the close is held, a one-line read of page 133
                        (the same set) evicts page 5's entry. Reset after its
                        write-back has been answered, the same partitions, RESTORE.
                        Either RESTORE_ERR is set and READY clear, and INIT follows,
                        or READY is set with USAGE, CHUNK_BYTES and every page as at
                        the flush. The final FLUSH image must have every chunk held
                        by an entry or on a list.
zero_demote_close_reset The same set-up, with page 5 written raw and then with zeros   Restore
                        in every line, so it stays HOT with every zero bit set. A      after a
                        clearing epoch, FLUSH, the control block's B held, RESUME,     demotion
                        and an epoch with one token demotes page 5. The same           written
                        eviction, reset, RESTORE and checks follow.                    back
apb_in_reset            With ``i_rst_n`` low, a write of 0x3F to IRQ_ENABLE and a read  Reset
                        of ID, each held in its access phase for four edges: PREADY
                        must stay low, and IRQ_ENABLE reads 0 after reset. Then a
                        write and a read whose access phase is held across the end of
                        reset must complete within 16 edges, either with their effect
                        (IRQ_ENABLE 0x3F, PRDATA 0x494D4301) or with PSLVERR and no
                        effect. INIT and traffic follow.
epoch_scan_busy         INIT with every tenant enabled, 4,196 cycles of quiet, then     Epochs
                        CTRL.EPOCH and a STATUS read whose setup phase is the cycle
                        after the write's access phase: SCAN_BUSY must be set.
                        EPOCH_COUNT must read 1 once the scan ends.
fill_error_count        A one-line read of an untouched page of tenant 2 whose entry   Errors
                        fill gets SLVERR, then a one-line write to another untouched
                        page likewise. Each must end SLVERR with STATUS.META_ERR set,
                        exactly one error injected, and ERR_MEMORY of tenant 2 must
                        read 1 and then 2, and 0 for the other tenants.
cold_all_raw            RESTORE of two COLD pages of tenant 0, each of four raw 1 KB    Cold
                        blocks filling one frame. A one-line read of the first page
                        and a whole-page read of the second must return the stored
                        lines with no assertion failing. COLD_LINE_RD must read 65,
                        PROMOTIONS 2 and JOB_ERRORS 0.
======================= ============================================================== ==========

All nine ran on seed 1 in the simulator (``make test-top DV_REGRESSION="NAME:1"``), and they run
in both simulators in ``make test``. Before the mends of these rules, six of the first seven
failed: INIT never finished and wrote outside the partitions from DRAM 0x0 upwards, both RESTOREs
succeeded, the APB accesses completed in reset, the STATUS read behind CTRL.EPOCH gave 0x108,
ERR_MEMORY stayed 0, and ``a_beats_expected`` failed. release_close_reset and
zero_demote_close_reset failed before the jobs closed the control block ahead of such a commit:
RESTORE succeeded with STATUS 0x108 although the page's new entry had been written back, and the
final image had the page's old chunk on no list while CHUNK_BYTES still counted it. Their figures
on this tree, seed 1:

======================= ======= ==============================================================
Test                    Result  Figures
======================= ======= ==============================================================
init_part_limit_max     PASS    INIT_BUSY clear after 213 cycles (bound 5,216), no beat outside
                                the partitions' entries and the control block's first beat,
                                which INIT's closing write takes.
restore_after_changes   PASS    Both RESTOREs refused with RESTORE_ERR and READY clear, INIT
                                then worked (52,445 cycles in all).
restore_unchanged       PASS    RESTORE ended at cycle 30,478 with STATUS 0x108, figures as at
                                the flush (50,197 cycles in all).
release_close_reset     PASS    The release's close was held from cycle 10,194, and page 5's
                                entry was not written back within 4,000 cycles of the evicting
                                read, because nothing had been committed. RESTORE succeeded
                                with STATUS 0x108, page 5 read back HOT with its data, and the
                                final image was clean (18,190 cycles in all).
zero_demote_close_reset PASS    The demotion's close was held from cycle 6,834 with DEMOTIONS
                                at 0, and no entry was written back. RESTORE succeeded with
                                STATUS 0x108 and the final image was clean (14,284 cycles in
                                all).
apb_in_reset            PASS    PREADY low in reset. The write and the read held across the
                                end of reset completed with PSLVERR and no effect.
epoch_scan_busy         PASS    The STATUS read two edges after the EPOCH write gave 0x308
                                (SCAN_BUSY set), the next 0x208.
fill_error_count        PASS    Both requests ended SLVERR with META_ERR set, and ERR_MEMORY of
                                tenant 2 read 1 and then 2 (1,419 cycles in all).
cold_all_raw            PASS    No assertion failed. The one-line read took 3,910 cycles behind
                                RESTORE's hot-bit walk, the page read 458 (7,776 cycles).
======================= ======= ==============================================================

Traces beyond the proofs
------------------------

The formal proofs run at small sizes, and the bounded ones hold only short traces (the formal
proofs document lists what each leaves out). These four tests drive the block through those
traces at its shipped sizes, with the reference model, the image checker and the checkers of
``formal/sva/`` on. COLD pages are loaded by RESTORE as in promote_preloaded, here pages 0 to 15
of every tenant, one frame per tenant. The Property column names the proof whose gap a test
fills.

============= ============================================================ ================
Test          Stimulus and checks                                          Property
============= ============================================================ ================
same_id_full  Pages 16 to 31 of each tenant written in five layouts. IDs 0 Responses
              and 1 only, 250 requests per port of at most two beats (WRAP
              bursts aside) with up to 56 outstanding, DRAM latency 100 to
              200 cycles, RREADY and BREADY high half the time. A third of
              the requests fall on COLD pages and park in the middle of an
              ID's sequence, and one in eight gets SLVERR (another
              tenant's partition, an address at or above 64 GiB, FIXED).
              Tenants 2 and 3 are disabled once, right after two 8-beat
              reads of IDs 0 and 1 have parked on a fresh COLD page, for
              24 requests that must get SLVERR behind them in ID order.
              Each port must reach as many accepted and unanswered
              requests as its trackers (16 plus SHARED_TRK_CAP, which is 8
              for every tenant on odd seeds, and 32 for tenant 0 and 0 for
              the others on even seeds), so later requests wait behind a
              full table. The error counters must add up to the SLVERR
              count.
jobs_hammer   128 pages per tenant: 16 COLD, eight 1 KB all-REP8, eight    Page locks
              ZERO, eight raw, and eight compressible pages in the second
              region. Two epochs queue two demotions per tenant there, a
              release of tenant 1's eight raw pages starts, and every port
              sends 250 requests over all those pages at once, in clusters
              of ten on one page with the fifth a write, and DRAM latency
              64 to 264 cycles. So promotions, relayouts (a single random
              line into a 1 KB page), first writes to ZERO pages,
              demotions and the release all take holds while reads of
              their pages are in flight, and more requests arrive under
              the hold. Tenant 1 writes a page of the release only once
              RELEASE_NEXT has passed it, and its reads before that may
              see the page from before the release, wholly. Every tenant
              must run a promotion, a relayout and a demotion (committed
              or given up) with no JOB_ERRORS, RELEASED_PAGES of tenant 1
              must read 8, and every page but the COLD ones is read back.
alloc_churn   DATA_LIMIT 32 frames above DATA_BASE, 8 pages per tenant,    Chunk ownership
              and every DRAM write answered 200 to 600 cycles late, so
              freed chunks are handed out again while the writes of their
              free still wait for B. Two rounds, each of which writes
              every page in one of five layouts (raw 4 KB, 1 KB all-REP8,
              compressible raw, and zeros with 2 or 9 REP8 lines) chosen
              so that most pages change size, demotes three pages per
              tenant in two epochs, promotes pages 0 to 3 with a read,
              overflows page 0, releases pages 6 and 7 of one tenant and 0
              to 2 of another, and ends with FLUSH and a structure check
              of that image. Then every page is released. USAGE and
              CHUNK_BYTES must read 0, which holds only if every freed
              chunk merged back into a whole frame, and the flushed free
              bytes must equal the data area. The pages are then written
              again into the freed space and read back.
grant_waits   4,096 pages per tenant and BG_SHARE written as 0x1FFF.       Grant bound
              Tenant 0 keeps three single-line reads in flight over pages
              beyond the translation cache, and every 2,500 cycles, once
              nothing of it is left in the block, writes 16 whole nonzero
              lines into a raw page. Tenants 1 to 3 keep 48 requests in
              flight (reads of 1 to 16 lines, writes of whole random lines
              into raw pages) and overflow a 1 KB page every 1,500 to
              3,000 cycles, so rewrite jobs run in the background. This
              runs for 15,000 cycles at weights 1, 15, 15, 15, then at
              equal weights, then at 1, 15, 15, 15 with BG_SHARE 16, where
              the jobs' requests wait at the limiter. Every fill of tenant
              0 must reach AR within F\ :sub:`t` + R of its read's AR, and
              every write of tenant 0 must get its B within B\ :sub:`t`
              with U = 0.
============= ============================================================ ================

The bounds of grant_waits come from the testbench's own computation of the interface
specification's formulas, with R and W the longest latencies of tenant 0's own accesses in the
run. At weights 1, 15, 15, 15 tenant 0 has N\ :sub:`t` = 30,600, F\ :sub:`t` = 122,407 and
B\ :sub:`t` = 410,810 + R + W, and at equal weights N\ :sub:`t` = 3,720, F\ :sub:`t` = 14,887 and
B\ :sub:`t` = 88,250 + R + W. The grant bound itself is checked
inside the memory port by ``a_grant_bound`` at the live weights, since the port's ready flags
cannot be seen from outside.

The four tests run in the regression on seed 1. The rows other than grant_waits come from runs
on an earlier tree through ``dv/scripts/run_tests.py``, where each passed in the simulator on the
seeds below, and they were not run again on this tree. Their wall clocks were taken on a shared
machine with a load average of 60 to 80 on 8 cores, at which ``smoke`` took 20 s against 4 s on
a quieter one. The grant_waits row is from this tree, from the ``make test-top`` run given under
`Held field updates`_, two tests at a time. It passed.

============= ===== ========= ========== =======================================================
Test          Seed  Cycles    Wall clock Figures
============= ===== ========= ========== =======================================================
same_id_full  1     158,320   216 s      At most 29 requests accepted and unanswered on every
                                         port (24 trackers each), 30 to 60 SLVERR per port,
                                         12 or 13 promotions per tenant, both disabled runs
                                         behind parked reads
same_id_full  2     158,331   200 s      52 on port 0 (48 trackers), 21 on the others (16)
jobs_hammer   1     122,883   339 s      2 demotions, 4 to 8 promotions and 4 to 8 relayouts
                                         per tenant, release of 8 pages in 55,521 cycles
jobs_hammer   2     117,857   161 s
alloc_churn   1     213,377   290 s      USAGE and CHUNK_BYTES 0 and 131,072 free bytes (the
                                         whole area) after the final release
alloc_churn   2     216,380   287 s      The same
grant_waits   1     148,716   30 s       Worst fill wait of tenant 0 131, 96 and 96 cycles
                                         (bounds 122,537, 15,041 and 122,530), worst write
                                         158, 160 and 158 cycles (bounds 410,962, 88,426 and
                                         410,956) in the three phases
============= ===== ========= ========== =======================================================

On the earlier tree the same five runs passed in Verilator. Its build for them had the options of
``make test-top-verilator`` but no coverage and ``-O0``, because the ``-Os`` build with coverage had
not finished after 30 minutes at that load (two compile jobs). The runs took 164 s (jobs_hammer),
209 to 211 s (same_id_full, grant_waits) and 269 s (alloc_churn) of CPU time, and 477 to 786 s of
wall clock three at a time. grant_waits ran 150,676 cycles there, with worst fill waits of 110, 106
and 103 cycles and worst writes of 75, 158 and 94 cycles, and jobs_hammer ran 123,702 cycles with
the release taking 56,631. same_id_full and alloc_churn ran the same number of cycles as in the
simulator. None of these tests was run in Verilator on this tree, and neither was update_hol.

To see whether the tests find the faults the proofs look for, the deliberate test bugs F1 to F4
of the formal proofs document were applied by hand, each to its own copy of ``rtl/`` under
``build/``, and the test of the same property was run once on seed 1 in the simulator. These are
deliberate test bugs, never switches in the product, and this run is not part of any make target.

===== ============= ===========================================================================
Bug   Test          Outcome
===== ============= ===========================================================================
F1    same_id_full  Fails: ``a_single_link`` of the tracker table, ``a_r_length`` of the bound
                    ingress checker, and wrong data and RLAST at the port
F2    jobs_hammer   Fails: ``a_hold_none_at_hot`` of the bound ingress checker and the lock
                    table's own ``a_no_active_under_hold``, early in the traffic. That
                    run had the test's final traffic but a longer read-back after it. An
                    earlier form of the test, with requests spread evenly over the pages,
                    passed with this bug.
F3    alloc_churn   Fails: the port monitor sees two writes in flight to the same bytes. The
                    test passed with this bug before the DRAM model's write responses were
                    slowed down.
F4    grant_waits   Fails: ``a_grant_bound`` of tenant 2 in the phase at BG_SHARE 16. The two
                    phases at the largest share passed with this bug.
===== ============= ===========================================================================

Tenant weights
--------------

These tests check that WEIGHT divides the memory port's beats among the tenants in proportion,
tenant data included (memory port specification, Tenant arbitration). Each test restores an image
that the testbench writes into the DRAM model: HOT pages of random lines, with 64-byte slots in a 4
KB chunk each, one frame per page, and the allocator's control block to match. The DRAM model
answers after 24 to 40 cycles and raises ARREADY (and AWREADY, with writes) only in a share of the
cycles, so the port limits every tenant. We count each tenant's R and W beats by the tenant field of
AxUSER over a window that starts after a warm-up.

The tests use two kinds of load. In the 16-line loads every tenant has 16 pages and keeps ten
16-line INCR requests in flight to lines 0 to 15 of its own pages. It takes the pages and the IDs in
turn, so the requests in flight share neither a page nor an ID and none waits behind another.
Requests on one page, or a mix of directions that differs by tenant, would stall the tenants
unevenly. Writes have every strobe set. The window is 26,000 cycles after 4,000 for reads alone and
40,000 cycles after 4,000 with writes. In the scattered loads every tenant has 64 pages and keeps
forty reads in flight, each to a random page of its own and a random line aligned to the read's
length, so it stays in its page. The IDs are taken in turn, and the window is 30,000 cycles after
5,000.

===================== ================================================================ ==========
Test                  Stimulus and checks                                              Covers
===================== ================================================================ ==========
weighted_reads        16-line reads, WEIGHT 1, 2, 3 and 4, ARREADY in 3 % of cycles,   Weights
                      seeds 1 to 4. Shares of 10, 20, 30 and 40 %.
weighted_mixed        16-line reads and full-strobe writes alternate, the same         Weights
                      weights, ARREADY and AWREADY each in 12 % of cycles. Shares of
                      10, 20, 30 and 40 % of the beats of both channels together.
weighted_lines        Scattered one-line reads, the same weights, ARREADY in 20 % of   Weights
                      cycles. Shares of 10, 20, 30 and 40 %.
weighted_short        Scattered 4-line reads, the same weights, ARREADY in 10 % of     Weights
                      cycles. Shares of 10, 20, 30 and 40 %.
weighted_lines_port   Scattered one-line reads, the same weights, ARREADY in 55 % of   Weights
                      cycles, a window of 60,000 cycles. Shares of 10, 20, 30 and
                      40 %, and an address taken in at least 95 % of the cycles with
                      ARREADY high.
weighted_lines_port70 The same with ARREADY in 70 % of cycles.                         Weights
weighted_lines_port90 The same with ARREADY in 90 % of cycles.                         Weights
weighted_lines_port95 The same with ARREADY in 95 % of cycles.                         Weights
weighted_equal        The load of weighted_reads at equal weights. Shares of 25 %.     Weights
weighted_equal_mixed  The load of weighted_mixed at equal weights. Shares of 25 %.     Weights
===================== ================================================================ ==========

Every share must lie within 3 points of the tenant's weight over the sum of the weights. That is the
requirements' band at equal weights, and we use it for the other weights too, because the
specification gives none for them. A round of the deficit round robin at weights 1 to 4 is 640
beats. The window of weighted_lines carries about 6,000 beats, nine rounds, so a turn of tenant 3
cut at an edge of the window can move its share by up to 2.6 points. The other windows hold 18
rounds or more. The tests at equal weights show that the 16-line loads themselves are fair. Each
test also checks that the port was the bottleneck. In at least half of the window's cycles ARVALID
or AWVALID must wait for its READY, or else the R or W channel must carry at least 0.9 beats per
cycle. The four weighted_lines_port tests leave ARREADY high in most cycles, so few address waits
remain to show a busy port there. They count the cycles with ARREADY high instead, and an address
must be taken in at least 95 % of them. Each prints its figures on ``measure-weights:`` lines, and
``make measure-weights`` runs them all. We ran weighted_equal by hand on a copy with ARREADY always
high and one request per tenant in flight, and the check failed as it should, with R at 0.786 beats
per cycle and no address wait.

In the mixed load the write address channel limits the port. A 16-line host write reaches the
port as about four bursts of four beats (5,436 write bursts for 1,355 host writes in the run
below), and AWVALID waits in 88 % of the cycles while ARVALID waits in 23 % and the R and W
channels each carry about 0.48 beats per cycle. The tenants therefore do not saturate both
channels, as the specification's example of the shares assumes. Each tenant's reads follow its
writes, because it has only ten requests in flight, so we expect the weighted shares of all beats
here as well. In the scattered loads the read address channel limits the port, and ARVALID waits
in 80 % (one-line reads) and 90 % (4-line reads) of the cycles.

Results on this tree, from one run of ``make measure-weights`` in the simulator. These tests
were not run in Verilator on this tree.

======================= ======== ======== ======== ======== ====== ====================
Test and seed           Tenant 0 Tenant 1 Tenant 2 Tenant 3 Beats  Address wait
======================= ======== ======== ======== ======== ====== ====================
weighted_reads:1        10.03 %  19.98 %  30.64 %  39.34 %  12,810 AR 96.9 %
weighted_reads:2        10.69 %  20.62 %  31.41 %  37.28 %  11,716 AR 97.2 %
weighted_reads:3        10.24 %  20.22 %  30.01 %  39.52 %  12,104 AR 97.1 %
weighted_reads:4        10.39 %  20.59 %  30.40 %  38.62 %  12,368 AR 97.0 %
weighted_mixed:1        10.19 %  19.72 %  30.09 %  39.99 %  38,532 AR 22.7 %, AW 87.9 %
weighted_lines:1         9.68 %  19.09 %  29.18 %  42.05 %  6,045  AR 79.9 %
weighted_short:1         9.82 %  19.53 %  30.30 %  40.35 %  12,051 AR 89.8 %
weighted_equal:1        25.00 %  25.21 %  25.08 %  24.71 %  12,886 AR 96.9 %
weighted_equal_mixed:1  25.00 %  24.98 %  24.98 %  25.03 %  38,025 AR 21.3 %, AW 88.1 %
weighted_lines_port:1    9.98 %  19.96 %  30.26 %  39.80 %  32,863 AR 45.2 %
weighted_lines_port70:1 10.70 %  19.85 %  29.91 %  39.53 %  41,993 AR 30.0 %
weighted_lines_port90:1 10.27 %  20.32 %  30.84 %  38.56 %  53,940 AR 10.1 %
weighted_lines_port95:1 11.41 %  22.62 %  33.73 %  32.24 %  57,006 AR 5.0 %
======================= ======== ======== ======== ======== ====== ====================

Every test passes except weighted_lines_port95, which fails and is listed in
``dv/tests/known_issues.txt``. In each of the four weighted_lines_port tests an address was taken
in every cycle with ARREADY high, and the R channel carried 0.548, 0.700, 0.899 and 0.950 beats
per cycle. At 0.95 beats per cycle tenants 2 and 3 leave the band, with 33.73 % at weight 3 and
32.24 % at weight 4, while tenant 3 still gets 38.56 % at 0.90 beats per cycle. The interface
specification (Tenant isolation) keeps the weights of one-line reads only up to about 0.9 beats
per cycle, because the translation cache's answer hand-over and the hot unit's read request
stages give every tenant with room an equal turn. The requirements ask for weighted round robin
without such a limit, so the test holds the shares to the weights.

weighted_reads passes on its four seeds, but tenant 3 stays below its 40 % on every one.

Writes beside another tenant's field updates
--------------------------------------------

held_updates_churn lives in ``dv/tests/tb_tests_churn_updates.sv``. It takes the rule that the
field updates, exception overflows and miss registers of one tenant never hold up another
tenant's writes (interface specification, Tenant isolation, Writes under another tenant's
updates). The specification bounds one such write by B\ :sub:`t` but gives no rate, so we compare
tenant 1 with itself, first alone and then beside tenant 0's churn.

The set-up starts from INIT with four partitions of 256 pages. Tenant 0 writes its pages 5 and
133 whole, lines 0 to 7 random and the rest zero. The two share a set of the translation cache,
because HPN bits 6:0 select the set (architecture document, Translation cache) and the partitions
start on a multiple of 128 pages. Tenant 1 writes its pages 64 to 79 whole with random data. Such
a page of tenant 0 has S = 0 and all eight exceptions taken, so its first random line would
overflow it. Tenant 0 therefore writes random data and then zeros over lines 8 to 15 of both
pages, and one relayout takes each page to 64-byte slots with lines 8 to 63 zero again. The jobs
of these writes leave both entries of tenant 0 in the set, and while both are there its lookups
hit. The specification says only that WAY_MASK names the ways a tenant may allocate into, and
not whether the lookups and commits of its jobs keep to it, so we do not rely on the mask to
split the entries. We flush, reset and RESTORE, which empties the cache, set tenant 0's WAY_MASK
to 1, read tenant 1's pages once so that their entries are cached, and wait for STATUS.IDLE.

The DRAM model then answers reads and writes after 24 to 40 cycles, with every READY high. For
3,000 cycles tenant 1 keeps four 16-line full-strobe writes of random data in flight, each on
line 0 of a random page of 64 to 79. Each of the four has an ID of its own and a page that no
other has in flight, so none waits behind another. For the next 3,000 cycles tenant 1 goes on,
while tenant 0 keeps four 8-line full-strobe writes in flight over the groups of lines 8 to 63 of
its two pages, taking the pages in turn. Its lookups alternate between two entries in its one
way, so a zero-bit update often finds its entry evicted. A round of writes covers every group of
both pages with random data, and the next writes zeros over them, because a zero bit changes only
when its line turns zero or nonzero. W beats are counted at the memory port by the tenant field
of AWUSER, and a write counts in the phase in which it was issued.

Beside the churn tenant 1 must keep at least 90 % of the W beats it moved alone. Its slowest
write must take at most twice its slowest alone plus 100 cycles, measured from the handshake that
completes it (AW or last W) to B and also from issue to B. The test prints tenant 0's W beats,
writes, XLAT_MISS and entry fills for information. After the streams drain it reads back every
page, and the usual end-of-test checks follow.

The test passes on seeds 1 to 3 in the simulator, in the ``make test-top`` run given under
`Held field updates`_. It was not run in Verilator on this tree. The slowest writes are from the
completing handshake to B, and tenant 0's figures are those of the 3,000 cycles beside.

==== ========== ========== ======= ============== ======== ====== ======= =======
Seed T1 beats   T1 beats   Kept    T1 slowest     T0       T0 W   T0      T0
     alone      beside             (limit)        writes   beats  misses  fills
==== ========== ========== ======= ============== ======== ====== ======= =======
1    1,567      1,437      91.7 %  111, 137 (322) 43       235    26      35
2    1,564      1,460      93.4 %  111, 122 (322) 45       245    28      34
3    1,571      1,479      94.1 %  105, 126 (310) 39       198    23      33
==== ========== ========== ======= ============== ======== ====== ======= =======

On seed 1 the memory port carried 1,672 W beats of all tenants in the 3,000 cycles beside the
churn, against 1,567 alone, so the port was not the limit. Tenant 1's mean time from issue to B
rose from 121 to 133 cycles, and its slowest from issue to B was 177 cycles alone and 169 beside.
Tenant 0's slowest write took 714 cycles from issue to B.

Cover points
------------

The testbench counts its cover points by name and prints them at the end of each test.
``run_tests.py`` adds them up over the regression, writes ``build/dv/cover.txt`` and lists every
point of ``dv/tests/cover_points.txt`` that no test reached. The points are:

* INCR bursts of every size from 1 to 64 B, WRAP bursts of 1 and 64 B, FIXED bursts, and WRAP
  lengths 2, 4, 8 and 16.
* Unaligned INCR starts, exclusive accesses and partial strobes.
* Each cause of SLVERR at the port: disabled tenant, FIXED, 64 GiB and partition, and a rewrite
  refused for space or quota.
* Same-ID reads and same-ID writes accepted on consecutive cycles.
* An AW and an AR of one line accepted in one cycle.
* A conflicting request on a line accepted 0 to 11 cycles after the previous one.
* A memory error reaching a host port.
* Reset with requests in flight, and a request valid in the first cycle after reset.
* A background window at three quarters of its share or more, and 32 memory reads in flight.
* A write that made a demotion give up, a promotion queued right behind a demotion's commit, an
  epoch skipped while a scan runs, and a job aborted by an error response.
* A request with its handshake in the cycle of a demotion's last chunk B and in the cycle after
  it, a page turned HOT while the scan is in its region, and a request presented at the
  scanner's read of an uncached entry.

Covering an overflow with reads waiting, a first write to a ZERO page and a page under relayout
with withheld W data would need the block's internal state. Those cases are set up by their
directed tests, and we do not count them yet.

Results
-------

These are the results of the last runs on the integrated RTL (``rtl/imc.f``), from the clean-clone
CI run that the README records, and from the measurement targets run once each on the same RTL
(commit 54639c6).

=============================== ======================================================================
Target                          Result
=============================== ======================================================================
``make test-dv-selftest``       3 simulations pass.
``make lint-dv``                Verilator ``-Wall`` with the waivers of ``dv/tb/lint_waivers.vlt`` and
                                slang: clean.
``make test-top``               All 102 runs pass, including every image check. All 50 cover points
                                are reached.
``make test-top-verilator``     The same 102 runs pass. All 50 cover points are reached.
``make coverage``               97.8 % of lines and 97.2 % of branches, 50 of 50 cover points, over
                                the 102 Verilator runs.
``make measure-latency``        15 cycles added to a 64-cycle memory read (target 16): PASS. It also
                                runs in ``make test``.
``make measure-share``          25.23, 24.92, 24.92 and 24.93 % of 39,349 beats in 100,000 cycles
                                (target 25 % +/- 3): PASS.
``make measure-weights``        On this tree all 13 runs pass except weighted_lines_port95, which
                                fails and is listed. Figures in `Tenant weights`_.
``make measure-job-rate``       404 cycles per 4 KB page (597 from AW to B, 193 without the job). The
                                job's background traffic spans 552 cycles for 17 R and 65 W beats,
                                and the 64 W beats of the new chunk take 64 cycles.
``make measure-churn-share``    Tenants 1 to 3 at 30.63, 30.09 and 30.16 %, tenant 0 at 9.12 % with
                                655 promotions skipped at its quota: PASS.
``make measure-churn-promote``  Tenants 1 to 3 at 21.75, 21.72 and 21.86 % of 47,206 beats, tenant 0
                                at 34.67 % (target at least 23.75 % each): FAIL, listed. In the
                                window tenant 0 had 25 promotions, 31 demotions, 61 promotions
                                skipped and 39 demotions given up, and its jobs moved 10,278
                                background beats. Tenants 1 to 3 got 10,255 to 10,317 beats each,
                                more than in measure-share, because the port is far from
                                saturated.
``make measure-scan``           The walk with no candidate region 4,108 cycles, 8 cached candidate
                                regions 4,539 (formula 4,768), 256 candidate regions 306,885 cached
                                and 314,904 not cached (formula 294,752 and 299,040): FAIL, listed.
=============================== ======================================================================

update_hol passes on seed 1 on this tree, in the ``make test-top`` run given under
`Held field updates`_, with 2,446 to 2,453 writes per tenant. The worst write of tenants 1 to 3
took 49 to 51 cycles to its B against bounds of 103,728 to 103,734, and tenant 0's worst took
89,983 cycles, behind its own late reads. The other four isolation, error and quota tests ran in
the simulator on seed 1 with the whole list on the RTL of the table above, and were not run on
this tree. quota_race and fg_behind_bg passed there. err_memory_two_paths failed because
ERR_MEMORY missed 9 of 5,005 errors, and alloc_error_exact because failed allocator writes failed
the job and a failed read lost a chunk. fg_behind_bg passed because no job's fill waited at the
limiter in its run (every fill of tenants 1 to 3 reached AR within 184 cycles), so the old
head-of-line block of the translation cache's requester never formed. It guards the bound and
the shares, but it does not show that block.

Earlier builds showed three faults that the later ones no longer have: FLUSH stayed busy while
relayouts were queued (flush_during_relayout), an idle hit added 17 cycles (measure_latency),
and CHUNK_BYTES read 0 (every image check).

With the scanner of hot bits, four lookups and resume points, the allocator fence and the
background turn merged, the whole regression ran in the simulator (``make -j6 test-top``; the
runs that a source change in mid-run broke were run again). Every test passes apart from the
listed known issues, including epoch_skip, relayout_behind_demotion, cold_job_error, every
scan_* test and both demote_window_* tests. demote_window_close saw the last held chunk B at cycle
15,069 with the handshake at 15,070 (the demotion commits) and the same B with the handshake in
its own cycle (the demotion gives up). measure_scan ran over four 16 GiB partitions: the walk
with no candidate region took 4,108 cycles, and the scans with 256 candidate regions took
306,885 cycles with the HOT entries cached and 314,904 without, above the formula (a listed
known issue). The Verilator runs of this tree are those of ``make test-top-verilator`` in CI.

Not covered yet
---------------

* A malformed block is made by overwriting a stored stream in the DRAM model, because no host
  stimulus can make one.
* marks_during_scan keeps marking until the scan has ended, so a mark lost between the
  scanner's read and clear of a region would be masked by the marks after it. From the ports we
  cannot place the last mark in that gap.
* SHARED_TRK_CAP other than its reset value, weights other than 1 outside the weight tests,
  grant_waits and the held_stress tests, and WAY_MASK other than in update_hol and the held tests.
* The counters other than the three port error counters, ERR_MEMORY, ERR_SPACE and
  QUOTA_REFUSALS.

Known weaknesses
----------------

* measure_scan checks the DRAM image only over the 64 pages per tenant that INIT wrote, because
  the rest of the four 16 GiB partitions was never written in the DRAM model. Its run with the
  HOT pages' entries cached still finds the other 63 entries of each candidate region uncached,
  so its formula uses the uncached round trip for them. Only 8 regions fit the cache whole.
* measure_scan takes D, the time per demotion in the scan-time formula, from its own calibration
  of eight demotions back to back, because the specification gives only an estimate for it.
* The closing edge of a demotion that writes no chunk (the last R beat of its load) is not
  tested. A page whose four blocks are all zero has every zero bit set, and we found no host
  stimulus that makes such a demotion read its hot chunk.
* scan_hot_during_scan releases the rewrite at the scanner's first read in the region, so it
  cannot tell on which side of the region's clear the set landed. It checks that the page is
  demoted by the next scan at the latest.
* The cold tests that give one token per epoch to pages in descending regions
  (demote_write_phase, relayout_behind_demotion, model_back_to_back_jobs and the demotion
  rounds of cold_job_error) assume that every pass starts at the partition's start. With the
  specification's resume points, an earlier round's HOT page above the resume point can take the
  token, unless a scan with DEMOTE_TOKENS of 0 counts as passing over the tenant, which the
  specification leaves open. We found this by reasoning. On the merged tree with resume points
  all four pass.

* held_stress and held_stress_reset judge a hold from the ports. A write that waited for another
  reason while a late fill of its page's entry was out counts as held too, and the field-update
  label comes from the model at issue, which knows neither the page's slot size nor its
  exceptions. The tests show that writes waited long on late fills and that the data stayed
  right, not how often a tenant was held in the hot unit or how many of its lines were given back
  and replayed.
* A line written a second time with older data is caught only if a read or the final read-back
  sees it before a newer write covers it. The probe in `Writes held on late entry fills`_ missed
  two of five such faults.
* The DRAM model flags two writes in flight to the same bytes, but not a read that overlaps a
  write in flight. Such a read is caught only when it returns stale data to a host.
* With memory errors injected, a write answered SLVERR makes every line it touches undefined,
  so reads of those lines are no longer compared. A read that returns old data while an older
  write of its bytes is outstanding is accepted if that write then fails.
* The chooser's layout is checked only on pages that a test leaves untouched after their last
  rewrite (zero_page and the warmed pages of fair_miss and measure_share).
* The cover points are counted by the testbench, not collected as covergroups.
* grant_waits checks B\ :sub:`t` on tenant 0's lone writes while tenants 1 to 3 keep 48 requests
  in flight each and their overflowing writes make exception claims. That is outside the bound's
  precondition on the other tenants (updates held up by their own miss registers, or at most one
  request in the block), so its write check is stricter than the specification promises, and
  only update_hol checks B\ :sub:`t` within the precondition.
* fg_behind_bg measures a fill's wait from its read's AR handshake, so the wait includes the
  ingress pipeline ahead of the miss, where F\ :sub:`t` counts from the miss. update_hol takes R
  and W of B\ :sub:`t` from the tenant's own accesses, while the DRAM model answers tenant 0's
  reads 80,000 cycles late on purpose.
* job_starve_other and job_starve_own pass on the tree without the background turn, with the
  same figures as with it, so they do not show the starvation that the turn removes. Under their
  load tenant 0's reads reach about 0.46 lines per cycle, and the block lets its jobs through
  within a few hundred cycles. Variants run by hand outside the test on the tree without the turn
  did not hold a job back either: one page with 16 reads in flight, 4-line and 16-line reads,
  ARREADY at 15% and 30%, tenants 2 and 3 saturating as well at weight 1 and 15, and half of
  tenant 0's requests 16-line writes. The longest run of foreground grant cycles between two
  background ones was 217, and no job took more than about 1,300 cycles. The load of
  err_memory_two_paths, run by hand with and without its injected errors, completed every parked
  write within 433 cycles. The end-to-end bounds cannot be reached in a simulation, and the run
  check has to allow for the jobs' on-chip steps and response waits, which the ports cannot tell
  apart from a wait at the memory port.
* alloc_error_exact checks no image after an error on an allocator write, because the header or
  record that the write carried may be stale in DRAM, as the allocator specification allows.
* The reference model keeps no account of space or charges. A directed test marks each write
  that must be refused for space or quota, and the model then expects SLVERR and unchanged
  lines. Random traffic therefore runs with no quota and far from the data limit.
* same_id_full judges order through data, lengths and responses, so two same-ID requests with
  the same outcome that swap places are not seen (two SLVERR reads of one length, say). It
  counts requests accepted and unanswered, not trackers, because the port queues also hold
  accepted requests, so reaching the count shows that the table could fill, not that it did.
* jobs_hammer cannot tell a demotion that gave up under traffic from one that committed and was
  promoted again. It judges the data and the job counters only.
* In jobs_hammer the release of tenant 1 barely moves while the ports keep parking requests. On
  seed 1 its first page took about 36,000 cycles and its second 15,600, while the last six took
  100 to 3,000 cycles each once the ports had gone quiet. An earlier form of the test, with
  requests spread evenly, held the first page for 88,000 cycles, until one port went quiet. No
  bound is specified for a release, so the test allows it 200,000 cycles and does not fail.
* The held_updates tests rely on pages 5 and 133 sharing a set of the translation cache. The
  interface specification does not say which pages share a set (the translation cache's design
  document gives HPN bits 6:0), so the eviction is checked only through its effect: the writes
  still wait after 400 cycles and the late entry read is seen.
* The bounds take R and W as the longest latencies from the AR or AW handshake that the DRAM model
  gave, without the cycles in which it held ARREADY, AWREADY or WREADY low, which the
  specification counts in R and W. Where the model holds READY low, the checks are stricter than
  the specification.
* grant_waits sees fills and B responses, not the memory port's grants. Its bounds lie far above
  the waits it sees, so it catches only a gross starvation. Tenants 1 to 3 keep many requests in
  the block, which the conditions of B\ :sub:`t` on the other tenants do not allow, so a write
  over B\ :sub:`t` there would still have to be judged against those conditions.
